// Snoop filter testbench with one pipeline

module slv_sf_tb_single;

  slv_sf_tb #(
      .PIPE         (0),
      .NUM_PIPES    (1),
      .NUM_HOSTS    (2),
      .SETS         (64),
      .WAYS         (8),
      .BIT_ENTRIES  (8),
      .EVICT_RESERVE(2),
      .TRK_ENTRIES  (64),
      .BLOCK_SHIFT  (28)
  ) u_tb ();

endmodule
