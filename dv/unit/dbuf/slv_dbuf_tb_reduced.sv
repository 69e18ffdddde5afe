// Data buffer testbench at reduced size

module slv_dbuf_tb_reduced;

  slv_dbuf_tb #(
      .DBUF_SLOTS(64),
      .DBUF_BANKS(2),
      .NUM_PIPES (2),
      .NUM_HOSTS (2),
      .NUM_MPORTS(2)
  ) u_tb ();

endmodule
