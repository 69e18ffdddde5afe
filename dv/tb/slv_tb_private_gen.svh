// Random private traffic of one host

class slv_tb_private_gen extends slv_tb_gen;
  slv_tb_rng rng;
  longint good_lines[$];
  longint decode_lines[$];
  longint access_lines[$];
  int read_percent;
  int bad_opcode_per_mille;
  int decode_per_mille;
  int access_per_mille;
  int poison_per_mille;
  int wrback_percent;
  int limit;
  int reads_issued;
  int writes_issued;
  int wrback_pending[longint];
  bit read_only[longint];

  // Alternate the pipeline of each channel's lines, so that a saturating host keeps a request
  // waiting for both pipelines
  bit alternate_pipes;
  int pipe_lines_shift;
  int next_pipe[2];

  function new(longint seed, int host);
    rng = new(seed, 100 + host);
    read_percent = 67;
    bad_opcode_per_mille = 0;
    decode_per_mille = 0;
    access_per_mille = 0;
    poison_per_mille = 0;
    wrback_percent = 0;
    limit = -1;
    reads_issued = 0;
    writes_issued = 0;
    alternate_pipes = 1'b0;
    pipe_lines_shift = 0;
    next_pipe = '{0, 0};
  endfunction

  function int pipe_of(longint line);
    int parity;
    parity = 0;
    for (int bit_index = 0; bit_index < pipe_lines_shift; bit_index++)
      parity ^= int'(line[bit_index]);
    return parity;
  endfunction

  // Pick a set of lines spread over one host block
  function void add_block(longint hpa_block, int block_shift, int count, int kind = 0);
    int lines_shift;
    lines_shift = block_shift - LINE_SHIFT;
    for (int index = 0; index < count; index++) begin
      longint line;
      if (index < count / 4) line = longint'(index);
      else line = longint'(rng.below(1 << lines_shift));
      line |= hpa_block << lines_shift;
      case (kind)
        0: good_lines.push_back(line);
        1: decode_lines.push_back(line);
        default: access_lines.push_back(line);
      endcase
    end
  endfunction

  function longint pick(ref longint lines[$], input bit write);
    longint line;
    for (int attempt = 0; attempt < 8; attempt++) begin
      line = lines[rng.below(lines.size())];
      if (!wrback_pending.exists(line) && !(write && read_only.exists(line))) return line;
    end
    return -1;
  endfunction

  virtual function slv_model_txn next(int host, bit rwd);
    slv_model_txn txn;
    longint line;
    int unsigned roll;
    if (limit >= 0 && reads_issued + writes_issued >= limit) return null;

    // Keep the read share
    if (!rwd && reads_issued * (100 - read_percent) > writes_issued * read_percent + 400) return null;
    if (rwd && writes_issued * read_percent > reads_issued * (100 - read_percent) + 400) return null;

    txn = new();
    txn.host = host;
    txn.rwd = rwd;
    roll = rng.below(1000);
    if (roll < bad_opcode_per_mille) begin
      txn.opcode = rwd ? 3'(rng.range(2, 7)) : 3'(rng.range(3, 7));
      line = pick(good_lines, rwd);
    end else if (roll < bad_opcode_per_mille + decode_per_mille && decode_lines.size() > 0) begin
      line = pick(decode_lines, rwd);
    end else if (roll < bad_opcode_per_mille + decode_per_mille + access_per_mille
                 && access_lines.size() > 0) begin
      line = pick(access_lines, rwd);
    end else begin
      line = pick(good_lines, rwd);
      for (int attempt = 0; alternate_pipes && attempt < 32 && line >= 0
           && pipe_of(line) != next_pipe[rwd]; attempt++)
        line = pick(good_lines, rwd);
      if (alternate_pipes && line >= 0 && pipe_of(line) != next_pipe[rwd]) line = -1;
    end
    if (line < 0) return null;
    if (alternate_pipes) next_pipe[rwd] = 1 - next_pipe[rwd];
    if (roll >= bad_opcode_per_mille) begin
      if (rwd) txn.opcode = rng.percent(wrback_percent) ? 3'(RWD_WRBACK) : 3'(RWD_WRNC);
      else txn.opcode = 3'(rng.below(3));
    end
    txn.addr = HPA_LINE_W'(line);
    if (rwd) begin
      txn.data = rng.line();
      if (rng.below(1000) < poison_per_mille) txn.poison_beats = 2'(rng.range(1, 3));
      if (txn.opcode == RWD_WRBACK) begin
        if (wrback_pending.exists(line)) wrback_pending[line]++;
        else wrback_pending[line] = 1;
      end
      writes_issued++;
    end else begin
      reads_issued++;
    end
    return txn;
  endfunction

  virtual function void finished(slv_model_txn txn);
    longint line;
    line = longint'(txn.addr);
    if (txn.rwd && txn.opcode == RWD_WRBACK && wrback_pending.exists(line)) begin
      wrback_pending[line]--;
      if (wrback_pending[line] == 0) wrback_pending.delete(line);
    end
  endfunction
endclass
