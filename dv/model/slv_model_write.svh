// Write record of one line

class slv_model_write;
  int unsigned serial;
  int host;
  int epoch;
  int alt_epoch;
  bit base;
  slv_line_t data;
  bit poison;
  longint issue_cycle;
  longint done_cycle;
  bit certain;
  bit mem_written;
  bit mem_error;
  int port;
  longint mem_line;

  function new(int unsigned serial, int host, int epoch, slv_line_t data, bit poison,
               longint issue_cycle);
    this.serial = serial;
    this.host = host;
    this.epoch = epoch;
    this.alt_epoch = epoch;
    this.base = 1'b0;
    this.data = data;
    this.poison = poison;
    this.issue_cycle = issue_cycle;
    this.done_cycle = -1;
    this.certain = 1'b1;
    this.mem_written = 1'b0;
    this.mem_error = 1'b0;
  endfunction

  // Allocation order that every legal execution agrees on
  function bit surely_before(slv_model_write later);
    if (this == later) return 1'b0;
    if (later.base) return 1'b0;
    if (this.base) return this.epoch <= later.alt_epoch;

    // Epochs first, where a write of two possible epochs is ordered by both
    if (this.epoch < later.alt_epoch) return 1'b1;
    if (later.epoch < this.alt_epoch) return 1'b0;
    if (this.done_cycle >= 0 && this.done_cycle < later.issue_cycle) return 1'b1;
    return (this.host == later.host) && (this.issue_cycle < later.issue_cycle);
  endfunction

  function bit overlaps(int low, int high);
    return alt_epoch <= high && epoch >= low;
  endfunction

  function string describe();
    if (base) return $sformatf("zeros of epoch %0d", epoch);
    return $sformatf("write #%0d of host %0d (issued %0d, done %0d%s%s)", serial, host,
                     issue_cycle, done_cycle, poison ? ", poisoned" : "",
                     certain ? "" : ", may not have taken effect");
  endfunction
endclass
