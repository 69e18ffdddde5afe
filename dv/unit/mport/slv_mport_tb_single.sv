// Memory port testbench with one pipeline

module slv_mport_tb_single;

  slv_mport_tb #(.NUM_PIPES(1)) u_tb ();

endmodule
