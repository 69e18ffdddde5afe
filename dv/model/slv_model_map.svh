// Channel interleave mapping

class slv_model_map;
  int num_mports;
  int block_shift;
  slv_model_blocks blocks;

  function new(int num_mports, int block_shift, slv_model_blocks blocks);
    this.num_mports = num_mports;
    this.block_shift = block_shift;
    this.blocks = blocks;
  endfunction

  function longint granule_bytes(int group);
    return longint'(256) << blocks.group_granule[group];
  endfunction

  // Device line to channel and channel byte address
  function void to_channel(longint dpa_line, output int port, output longint channel_addr);
    longint block;
    longint offset;
    longint group;
    longint within_group;
    longint set_byte;
    longint granule_index;
    longint granule;
    longint ways;
    block = dpa_line >> (block_shift - LINE_SHIFT);
    offset = (dpa_line << LINE_SHIFT) & ((longint'(1) << block_shift) - 1);
    group = block / num_mports;
    within_group = block % num_mports;
    ways = blocks.ways_count(blocks.group_ways[group]);
    granule = granule_bytes(int'(group));
    set_byte = (within_group % ways) * (longint'(1) << block_shift) + offset;
    granule_index = set_byte / granule;
    port = int'((within_group - within_group % ways) + (granule_index % ways));
    channel_addr = group * (longint'(1) << block_shift) + (granule_index / ways) * granule
                   + set_byte % granule;
  endfunction

  // Channel byte address back to the device line
  function longint to_device(int port, longint channel_addr);
    longint group;
    longint within_channel;
    longint ways;
    longint granule;
    longint granule_index;
    longint set_byte;
    longint block;
    group = channel_addr >> block_shift;
    within_channel = channel_addr & ((longint'(1) << block_shift) - 1);
    ways = blocks.ways_count(blocks.group_ways[group]);
    granule = granule_bytes(int'(group));
    granule_index = (within_channel / granule) * ways + (port % ways);
    set_byte = granule_index * granule + within_channel % granule;
    block = group * num_mports + (port - port % ways) + (set_byte >> block_shift);
    return (block << (block_shift - LINE_SHIFT))
           | ((set_byte & ((longint'(1) << block_shift) - 1)) >> LINE_SHIFT);
  endfunction
endclass
