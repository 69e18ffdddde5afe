// Snoop filter way format

package slv_sf_pkg;
  import slv_pkg::*;

  // Way widths
  // Class constants cannot reach a module parameter in Verilator, so the widths are functions.
  function automatic int unsigned set_width(input int unsigned sets);
    return (sets > 1) ? $clog2(sets) : 1;
  endfunction

  // A line holds only its block and block offset bits. One of them is left out of the tag when the
  // pipeline parity covers a bit above the set index.
  function automatic int unsigned pipe_drop(input int unsigned num_pipes, input int unsigned sets,
                                            input int unsigned block_shift);
    return ((num_pipes > 1) && (set_width(sets) < block_shift - LINE_SHIFT)) ? 1 : 0;
  endfunction

  function automatic int unsigned way_tag_width(
      input int unsigned num_pipes, input int unsigned sets, input int unsigned block_shift);
    return BLOCK_IDX_W + (block_shift - LINE_SHIFT) - set_width(sets) -
        pipe_drop(num_pipes, sets, block_shift);
  endfunction

  function automatic int unsigned way_used_width(
      input int unsigned num_pipes, input int unsigned num_hosts, input int unsigned sets,
      input int unsigned block_shift);
    return way_tag_width(num_pipes, sets, block_shift) + num_hosts + 2;
  endfunction

  function automatic int unsigned way_width(input int unsigned num_pipes,
                                            input int unsigned num_hosts, input int unsigned sets,
                                            input int unsigned block_shift);
    int unsigned used;
    used = way_used_width(num_pipes, num_hosts, sets, block_shift);
    return (used > 32) ? used : 32;
  endfunction

  // Tag arithmetic of one filter half
  // The functions take the half's parameters as arguments and work on full line widths, and
  // callers cut the result to their tag width. Yosys's SystemVerilog frontend fails on static
  // functions of a parameterized class when a design holds both halves.
  function automatic logic [DPA_LINE_W-1:0] tag_bits(
      input logic [DPA_LINE_W-1:0] line, input int unsigned num_pipes, input int unsigned sets,
      input int unsigned block_shift);
    return line >> (set_width(sets) + pipe_drop(num_pipes, sets, block_shift));
  endfunction

  // The bit left out of the tag lies inside the block offset
  function automatic logic [BLOCK_IDX_W-1:0] block_of_way(
      input logic [DPA_LINE_W-1:0] tag, input logic [DPA_LINE_W-1:0] set,
      input int unsigned num_pipes, input int unsigned sets, input int unsigned block_shift);
    logic [DPA_LINE_W-1:0] line;
    line = (tag << (set_width(sets) + pipe_drop(num_pipes, sets, block_shift))) | set;
    return BLOCK_IDX_W'(line >> (block_shift - LINE_SHIFT));
  endfunction

  // Rebuild a line, recomputing the bit that the pipeline parity fixes
  function automatic logic [DPA_LINE_W-1:0] line_of_way(
      input logic [DPA_LINE_W-1:0] tag, input logic [DPA_LINE_W-1:0] set, input logic pipe,
      input int unsigned num_pipes, input int unsigned sets, input int unsigned block_shift);
    logic [DPA_LINE_W-1:0] line;
    line = (tag << (set_width(sets) + pipe_drop(num_pipes, sets, block_shift))) | set;
    if (pipe_drop(num_pipes, sets, block_shift) != 0) begin
      line[set_width(sets)] = pipe ^ pipe_of_line(line, block_shift, num_pipes);
    end
    return line;
  endfunction

  // Way record of one filter half
  /* verilator lint_off DECLFILENAME */
  // The class belongs to the filter package and is named for what it holds.
  virtual class way_format #(
      parameter int unsigned NUM_PIPES   = 2,
      parameter int unsigned NUM_HOSTS   = 8,
      parameter int unsigned SETS        = 1024,
      parameter int unsigned BLOCK_SHIFT = 28
  );
    /* verilator lint_on DECLFILENAME */
    localparam int unsigned WAY_TAG_W = way_tag_width(NUM_PIPES, SETS, BLOCK_SHIFT);

    typedef struct packed {
      logic                 mark;
      logic                 owned;
      logic [NUM_HOSTS-1:0] sharers;
      logic [WAY_TAG_W-1:0] tag;
    } way_t;
  endclass

endpackage
