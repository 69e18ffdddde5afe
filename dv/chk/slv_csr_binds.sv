// Register block checker binds

bind slv_csr slv_csr_chk #(.NUM_HOSTS(NUM_HOSTS)) u_slv_csr_chk (.*);
