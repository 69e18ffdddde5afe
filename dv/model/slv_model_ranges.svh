// Decoder ranges of every host

class slv_model_ranges;
  int num_hosts;
  int block_shift;
  range_t ranges[MAX_HOSTS][RANGES_PER_HOST];

  function new(int num_hosts, int block_shift);
    this.num_hosts = num_hosts;
    this.block_shift = block_shift;
    clear();
  endfunction

  function void clear();
    foreach (ranges[host, index]) ranges[host][index] = '0;
  endfunction

  function void write(int host, int index, range_t value);
    ranges[host][index] = value;
  endfunction

  // Translate a host line address to a device line
  function bit translate(int host, bit [HPA_LINE_W-1:0] addr, output longint dpa_line,
                         output int block);
    longint hpa_block;
    longint offset;
    int lines_shift;
    lines_shift = block_shift - LINE_SHIFT;
    hpa_block = longint'(addr >> lines_shift);
    offset = longint'(addr) & ((longint'(1) << lines_shift) - 1);
    dpa_line = 0;
    block = 0;
    for (int index = 0; index < RANGES_PER_HOST; index++) begin
      range_t range;
      range = ranges[host][index];
      if (range.enable && hpa_block >= longint'(range.hpa_base)
          && hpa_block <= longint'(range.hpa_limit)) begin
        block = int'(longint'(range.dpa_base) + hpa_block - longint'(range.hpa_base));
        dpa_line = (longint'(block) << lines_shift) | offset;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
endclass
