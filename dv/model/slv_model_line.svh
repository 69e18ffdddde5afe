// History of one device line

class slv_model_line;
  slv_model_write writes[$];
  slv_model_txn reads[$];

  function void add_write(slv_model_write record);
    writes.push_back(record);
  endfunction

  function void add_read(slv_model_txn txn);
    reads.push_back(txn);
  endfunction

  function void remove_read(slv_model_txn txn);
    foreach (reads[i]) begin
      if (reads[i] == txn) begin
        reads.delete(i);
        return;
      end
    end
  endfunction

  // Collect every value a read may legally return
  function void candidates(slv_model_txn txn, longint resp_cycle, ref slv_model_write result[$]);
    slv_model_write pool[$];
    slv_model_write killers[$];
    slv_model_write base;
    int low;
    low = (txn.alt_epoch >= 0) ? txn.alt_epoch : txn.epoch;
    base = new(0, -1, txn.epoch, '0, 1'b0, -1);
    base.base = 1'b1;
    pool.push_back(base);
    if (low != txn.epoch) begin
      base = new(0, -1, low, '0, 1'b0, -1);
      base.base = 1'b1;
      pool.push_back(base);
    end
    foreach (writes[i]) begin
      if (writes[i].overlaps(low, txn.epoch) && writes[i].issue_cycle < resp_cycle)
        pool.push_back(writes[i]);
    end

    // Drop values overwritten by a write that completed before the read was sent
    foreach (pool[i]) begin
      if (!pool[i].base && pool[i].certain && pool[i].done_cycle >= 0
          && pool[i].done_cycle < txn.issue_cycle)
        killers.push_back(pool[i]);
    end
    result.delete();
    foreach (pool[i]) begin
      bit live;
      live = 1'b1;
      foreach (killers[j]) begin
        if (pool[i].surely_before(killers[j])) live = 1'b0;
      end
      if (live) result.push_back(pool[i]);
    end
  endfunction

  function longint oldest_read(slv_model_write record);
    longint oldest;
    oldest = 64'h7fff_ffff_ffff_ffff;
    foreach (reads[i]) begin
      int low;
      low = (reads[i].alt_epoch >= 0) ? reads[i].alt_epoch : reads[i].epoch;
      if (record.overlaps(low, reads[i].epoch) && reads[i].issue_cycle < oldest)
        oldest = reads[i].issue_cycle;
    end
    return oldest;
  endfunction

  // Forget writes that no outstanding or later read can return
  function void collect(int current_epoch);
    slv_model_write keep[$];
    foreach (writes[i]) begin
      slv_model_write record;
      bit dead;
      record = writes[i];
      dead = 1'b0;
      if (record.done_cycle >= 0) begin
        longint oldest;
        oldest = oldest_read(record);
        if (record.epoch < current_epoch && oldest == 64'h7fff_ffff_ffff_ffff) dead = 1'b1;
        foreach (writes[j]) begin
          if (writes[j].certain && writes[j].done_cycle >= 0 && writes[j].done_cycle < oldest
              && record.surely_before(writes[j]))
            dead = 1'b1;
        end
      end
      if (!dead) keep.push_back(record);
    end
    writes = keep;
  endfunction
endclass
