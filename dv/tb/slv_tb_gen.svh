// Traffic source of one host

virtual class slv_tb_gen;
  // Next message for the REQ (rwd = 0) or RWD channel, or null
  pure virtual function slv_model_txn next(int host, bit rwd);

  // Called when a transaction ends, answered or abandoned
  virtual function void finished(slv_model_txn txn);
  endfunction
endclass
