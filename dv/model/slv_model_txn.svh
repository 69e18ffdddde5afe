// Host transaction

class slv_model_txn;
  // Request as sent
  int host;
  bit [TAG_W-1:0] tag;
  bit rwd;
  bit [OPCODE_W-1:0] opcode;
  bit [HPA_LINE_W-1:0] addr;
  slv_line_t data;
  bit [1:0] poison_beats;
  bit dup;
  bit overrun;
  int want_tag;
  bit generated;
  bit coherent;

  // Prediction
  int unsigned id;
  int unsigned allowed;
  bit decoded;
  longint dpa_line;
  int block;
  int port;
  longint mem_line;
  bit coherent_block;
  int epoch;
  int alt_epoch;
  bit maybe_ok;
  bit read_error;
  slv_model_write record;

  // Result
  longint issue_cycle;
  longint resp_cycle;
  longint first_beat_cycle;
  bit issued;
  bit done;
  bit abandoned;
  bit resp_drs;
  status_e resp_status;
  slv_line_t resp_data;
  bit resp_poison;
  bit [LOAD_CLASS_W-1:0] resp_load_class;
  longint resp_offer_cycle;

  function new();
    issued = 1'b0;
    done = 1'b0;
    abandoned = 1'b0;
    dup = 1'b0;
    overrun = 1'b0;
    want_tag = -1;
    generated = 1'b0;
    coherent = 1'b0;
    coherent_block = 1'b0;
    epoch = -1;
    alt_epoch = -1;
    poison_beats = 2'b00;
    data = '0;
    record = null;
  endfunction

  function bit is_read();
    return !rwd;
  endfunction

  function string describe();
    return $sformatf("host %0d tag %0d %0s opcode %0d line 0x%0h", host, tag,
                     rwd ? "RWD" : "REQ", opcode, addr);
  endfunction
endclass
