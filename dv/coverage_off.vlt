// Coverage scope of make coverage
`verilator_config

// Leave the testbenches, checkers and reference model without line and branch counters
// Only rtl/ is measured, and these counters added about 20 MB of C++ to the full-size top-level
// model. Cover properties and the cover points of dv/cov are kept.
coverage_off -file "dv/chk/*"
coverage_off -file "dv/tb/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/unit/*"
