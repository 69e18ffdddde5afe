// Snoop filter testbench with sixteen sets

module slv_sf_tb_tiny;

  slv_sf_tb #(
      .PIPE         (1),
      .NUM_PIPES    (2),
      .NUM_HOSTS    (2),
      .SETS         (16),
      .WAYS         (8),
      .BIT_ENTRIES  (4),
      .EVICT_RESERVE(2),
      .TRK_ENTRIES  (32),
      .BLOCK_SHIFT  (28)
  ) u_tb ();

endmodule
