// Snoop filter testbench at reduced size

module slv_sf_tb_reduced;

  slv_sf_tb #(
      .PIPE         (0),
      .NUM_PIPES    (2),
      .NUM_HOSTS    (2),
      .SETS         (64),
      .WAYS         (8),
      .BIT_ENTRIES  (4),
      .EVICT_RESERVE(2),
      .TRK_ENTRIES  (32),
      .BLOCK_SHIFT  (28)
  ) u_tb ();

endmodule
