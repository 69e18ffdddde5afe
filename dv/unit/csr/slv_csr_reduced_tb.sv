// Register block testbench at the reduced size

module slv_csr_reduced_tb;

  slv_csr_smoke_tb #(
      .NUM_HOSTS    (2),
      .NUM_MPORTS   (2),
      .NUM_PIPES    (2),
      .TRK_ENTRIES  (64),
      .DBUF_SLOTS   (64),
      .RWD_RESERVE  (4),
      .EVICT_RESERVE(2)
  ) u_tb ();

endmodule
