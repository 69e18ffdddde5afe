// Memory port testbench with two pipelines

module slv_mport_tb_full;

  slv_mport_tb #(.NUM_PIPES(2)) u_tb ();

endmodule
