// Snoop filter testbench at full size with 64 KB blocks

module slv_sf_tb_block16;

  slv_sf_tb #(
      .PIPE         (0),
      .NUM_PIPES    (2),
      .NUM_HOSTS    (8),
      .SETS         (1024),
      .WAYS         (8),
      .BIT_ENTRIES  (16),
      .EVICT_RESERVE(2),
      .TRK_ENTRIES  (128),
      .BLOCK_SHIFT  (16)
  ) u_tb ();

endmodule
