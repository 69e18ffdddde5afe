// Grant stage testbench at full size

module slv_qos_tb_full;

  slv_qos_tb #(
      .NUM_HOSTS    (8),
      .NUM_PIPES    (2),
      .TRK_ENTRIES  (256),
      .DBUF_SLOTS   (256),
      .RWD_RESERVE  (8),
      .EVICT_RESERVE(2)
  ) u_tb ();

endmodule
