// Grant stage testbench at proof size

module slv_qos_tb_proof;

  slv_qos_tb #(
      .NUM_HOSTS    (2),
      .NUM_PIPES    (1),
      .TRK_ENTRIES  (4),
      .DBUF_SLOTS   (4),
      .RWD_RESERVE  (1),
      .EVICT_RESERVE(1)
  ) u_tb ();

endmodule
