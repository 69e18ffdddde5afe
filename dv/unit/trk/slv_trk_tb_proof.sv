// Tracker testbench at proof size

module slv_trk_tb_proof;

  slv_trk_tb #(
      .ENTRIES      (4),
      .NUM_HOSTS    (2),
      .NUM_MPORTS   (2),
      .RWD_RESERVE  (1),
      .EVICT_RESERVE(1)
  ) u_tb ();

endmodule
