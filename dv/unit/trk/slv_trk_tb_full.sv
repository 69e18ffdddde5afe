// Tracker testbench at full size

module slv_trk_tb_full;

  slv_trk_tb #(
      .ENTRIES      (128),
      .NUM_HOSTS    (8),
      .NUM_MPORTS   (4),
      .RWD_RESERVE  (8),
      .EVICT_RESERVE(2)
  ) u_tb ();

endmodule
