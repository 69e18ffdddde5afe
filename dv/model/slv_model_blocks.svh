// Block table and fabric manager commands

class slv_model_blocks;
  int num_hosts;
  int num_mports;
  int lines_per_block;
  int next_epoch;

  block_state_e state[NUM_BLOCKS];
  bit [MAX_HOSTS-1:0] owners[NUM_BLOCKS];
  bit coherent[NUM_BLOCKS];
  bit sanitized[NUM_BLOCKS];
  int epoch[NUM_BLOCKS];
  ways_e group_ways[NUM_BLOCKS];
  bit [GRANULE_W-1:0] group_granule[NUM_BLOCKS];

  // Command in progress on a block
  bit busy[NUM_BLOCKS];
  block_state_e busy_state[NUM_BLOCKS];
  bit [MAX_HOSTS-1:0] busy_owners[NUM_BLOCKS];
  bit busy_coherent[NUM_BLOCKS];
  int busy_epoch[NUM_BLOCKS];

  // Command queued behind the one in progress on the same block, whose outcome becomes the
  // middle state
  bit chained[NUM_BLOCKS];
  bit chain_sanitize[NUM_BLOCKS];
  block_state_e mid_state[NUM_BLOCKS];
  bit [MAX_HOSTS-1:0] mid_owners[NUM_BLOCKS];
  bit mid_coherent[NUM_BLOCKS];
  int mid_epoch[NUM_BLOCKS];

  // Sanitize writes seen, counted per line because a queued command may start its own pass
  // before the result of the running one has been read
  bit sanitize_open[NUM_BLOCKS];
  bit sanitize_needed[NUM_BLOCKS];
  int sanitize_count[NUM_BLOCKS];
  int sanitize_seen[int][];

  function new(int num_hosts, int num_mports, int block_shift);
    this.num_hosts = num_hosts;
    this.num_mports = num_mports;
    this.lines_per_block = 1 << (block_shift - LINE_SHIFT);
    next_epoch = 1;
    foreach (epoch[block]) epoch[block] = 0;
    reset();
  endfunction

  function void reset();
    foreach (state[block]) begin
      state[block] = BLOCK_FREE;
      owners[block] = '0;
      coherent[block] = 1'b0;
      sanitized[block] = 1'b0;
      busy[block] = 1'b0;
      chained[block] = 1'b0;
      sanitize_open[block] = 1'b0;
      sanitize_needed[block] = 1'b0;
      sanitize_count[block] = 0;
    end
    foreach (group_ways[group]) begin
      group_ways[group] = WAYS_1;
      group_granule[group] = '0;
    end
    sanitize_seen.delete();
  endfunction

  function int group_of(int block);
    return block / num_mports;
  endfunction

  function int ways_count(ways_e ways);
    case (ways)
      WAYS_1: return 1;
      WAYS_2: return 2;
      WAYS_4: return 4;
      default: return 0;
    endcase
  endfunction

  function bit valid_owners(bit [MAX_HOSTS-1:0] owner_set);
    return (owner_set & ((1 << num_hosts) - 1)) != '0;
  endfunction

  // State that a new command will find, after every command queued before it
  function block_state_e next_state(int block);
    return busy[block] ? busy_state[block] : state[block];
  endfunction

  // Predict the result of a command from the table, checks in the order of the register map
  function cmd_result_e predict(dcm_cmd_t command);
    int group;
    if (command.opcode > CMD_SET_INTERLEAVE) return CMD_ERR_BAD_OPCODE;
    if (int'(command.block) >= NUM_BLOCKS) return CMD_ERR_BAD_BLOCK;
    if ((command.opcode == CMD_ADD || command.opcode == CMD_MOVE) && !valid_owners(command.owners))
      return CMD_ERR_NO_OWNER;
    case (command.opcode)
      CMD_ADD: begin
        if (next_state(command.block) != BLOCK_FREE) return CMD_ERR_NOT_FREE;
      end
      CMD_RELEASE, CMD_MOVE: begin
        if (next_state(command.block) != BLOCK_ASSIGNED) return CMD_ERR_NOT_ASSIGNED;
      end
      default: begin
        if (ways_count(command.ways) == 0 || ways_count(command.ways) > num_mports)
          return CMD_ERR_BAD_WAYS;
        if (command.granule > GRANULE_MAX) return CMD_ERR_BAD_GRANULE;
        group = group_of(command.block);
        for (int block = group * num_mports; block < (group + 1) * num_mports; block++) begin
          if (next_state(block) != BLOCK_FREE) return CMD_ERR_GROUP_BUSY;
        end
      end
    endcase
    return CMD_DONE;
  endfunction

  // Open the window in which a request may see either state
  function void start(dcm_cmd_t command);
    int block;
    block = command.block;
    if (command.opcode == CMD_SET_INTERLEAVE) return;

    // Behind a running command, whose outcome becomes the middle state
    if (busy[block]) begin
      chained[block] = 1'b1;
      chain_sanitize[block] = (command.opcode != CMD_ADD);
      mid_state[block] = busy_state[block];
      mid_owners[block] = busy_owners[block];
      mid_coherent[block] = busy_coherent[block];
      mid_epoch[block] = busy_epoch[block];
    end else begin
      busy_epoch[block] = epoch[block];
    end
    busy[block] = 1'b1;
    case (command.opcode)
      CMD_ADD, CMD_MOVE: begin
        busy_state[block] = BLOCK_ASSIGNED;
        busy_owners[block] = command.owners & ((1 << num_hosts) - 1);
        busy_coherent[block] = command.coherent;
        busy_epoch[block] = next_epoch++;
      end
      default: begin
        busy_state[block] = BLOCK_FREE;
        busy_owners[block] = '0;
        busy_coherent[block] = 1'b0;
      end
    endcase
    if (chained[block]) return;
    sanitize_open[block] = 1'b1;
    sanitize_needed[block] = (command.opcode != CMD_ADD) || !sanitized[block];
    sanitize_count[block] = 0;
    sanitize_seen[block] = new[lines_per_block];
    foreach (sanitize_seen[block][line]) sanitize_seen[block][line] = 0;
  endfunction

  // Close the window with the new state
  function void finish(dcm_cmd_t command);
    int block;
    int group;
    block = command.block;
    if (command.opcode == CMD_SET_INTERLEAVE) begin
      group = group_of(block);
      group_ways[group] = command.ways;
      group_granule[group] = command.granule;
      mark_group(group);
      return;
    end

    // The queued command keeps the window open and keeps the sanitize writes of a second pass
    if (chained[block]) begin
      state[block] = mid_state[block];
      owners[block] = mid_owners[block];
      coherent[block] = mid_coherent[block];
      epoch[block] = mid_epoch[block];
      sanitized[block] = 1'b1;
      chained[block] = 1'b0;
      sanitize_needed[block] = chain_sanitize[block];
      sanitize_count[block] = 0;
      foreach (sanitize_seen[block][line]) begin
        if (sanitize_seen[block][line] > 0) sanitize_seen[block][line]--;
        if (sanitize_seen[block][line] > 0) sanitize_count[block]++;
      end
      return;
    end
    state[block] = busy_state[block];
    owners[block] = busy_owners[block];
    coherent[block] = busy_coherent[block];
    epoch[block] = busy_epoch[block];
    busy[block] = 1'b0;
    sanitized[block] = 1'b1;
    sanitize_open[block] = 1'b0;
    sanitize_seen.delete(block);
  endfunction

  // Mark every block of a group unsanitized when one of them is. A new interleave maps each
  // block onto channel lines of the others, so the device must sanitize it again before an ADD.
  function void mark_group(int group);
    bit stale;
    stale = 1'b0;
    for (int block = group * num_mports; block < (group + 1) * num_mports; block++)
      if (!sanitized[block]) stale = 1'b1;
    if (!stale) return;
    for (int block = group * num_mports; block < (group + 1) * num_mports; block++)
      sanitized[block] = 1'b0;
  endfunction

  // Drop the window of a command that was refused
  function void abort(dcm_cmd_t command);
    if (command.opcode == CMD_SET_INTERLEAVE) return;
    if (chained[command.block]) begin
      chained[command.block] = 1'b0;
      return;
    end
    busy[command.block] = 1'b0;
    sanitize_open[command.block] = 1'b0;
    sanitize_seen.delete(command.block);
  endfunction

  // Access check of one state
  function bit access_ok(block_state_e block_state, bit [MAX_HOSTS-1:0] owner_set,
                         bit block_coherent, int host, op_e op);
    if (!owner_set[host]) return 1'b0;
    if (op == OP_WRNC && block_coherent) return 1'b0;
    return block_state == BLOCK_ASSIGNED;
  endfunction
endclass
