// Memory R beat order monitor bind

bind slv_mport_read slv_equiv_mem_r_legal u_equiv_mem_r_legal (
    .clk    (clk),
    .rst_n  (rst_n),
    .r_valid(mem_mport_r_valid),
    .r_ready(mport_mem_r_ready),
    .r      (mem_mport_r),
    .legal  ()
);
