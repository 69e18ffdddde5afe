// C header check

module slv_regs_header_tb;
  import "DPI-C" function int slv_regs_header_check();

  initial begin
    int mismatches;
    mismatches = slv_regs_header_check();
    if (mismatches == 0) $display("PASS regs_header: include/slv_regs.h agrees with the register reference");
    else $display("FAIL regs_header: %0d values of include/slv_regs.h differ from the register reference",
                  mismatches);
    $finish;
  end
endmodule
