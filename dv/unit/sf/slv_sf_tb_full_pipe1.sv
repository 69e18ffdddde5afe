// Snoop filter testbench at full size, second pipeline

module slv_sf_tb_full_pipe1;

  slv_sf_tb #(
      .PIPE         (1),
      .NUM_PIPES    (2),
      .NUM_HOSTS    (8),
      .SETS         (1024),
      .WAYS         (8),
      .BIT_ENTRIES  (16),
      .EVICT_RESERVE(2),
      .TRK_ENTRIES  (128),
      .BLOCK_SHIFT  (28)
  ) u_tb ();

endmodule
