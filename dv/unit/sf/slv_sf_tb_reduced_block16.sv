// Snoop filter testbench at reduced size with 64 KB blocks

module slv_sf_tb_reduced_block16;

  slv_sf_tb #(
      .PIPE         (0),
      .NUM_PIPES    (2),
      .NUM_HOSTS    (2),
      .SETS         (64),
      .WAYS         (8),
      .BIT_ENTRIES  (4),
      .EVICT_RESERVE(2),
      .TRK_ENTRIES  (32),
      .BLOCK_SHIFT  (16)
  ) u_tb ();

endmodule
