// Seeded random generator

class slv_tb_rng;
  bit [63:0] state;

  function new(longint seed, int stream);
    state = 64'h9E37_79B9_7F4A_7C15 ^ seed ^ (longint'(stream) << 32) ^ longint'(stream);
    if (state == 0) state = 64'h1;
    repeat (4) void'(next());
  endfunction

  function bit [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return int'(next() % 64'(limit));
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction

  function bit percent(int unsigned chance);
    return below(100) < chance;
  endfunction

  function slv_line_t line();
    slv_line_t value;
    for (int word = 0; word < 8; word++) value[64*word+:64] = next();
    return value;
  endfunction
endclass
