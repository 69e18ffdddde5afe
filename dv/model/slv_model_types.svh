// Reference model types

typedef bit [2*BEAT_W-1:0] slv_line_t;

// Copy of a line held by a caching host
typedef enum int {
  COPY_INVALID,
  COPY_SHARED,
  COPY_EXCLUSIVE,
  COPY_MODIFIED
} copy_state_e;

function automatic string copy_name(input copy_state_e state);
  case (state)
    COPY_SHARED: return "SHARED";
    COPY_EXCLUSIVE: return "EXCLUSIVE";
    COPY_MODIFIED: return "MODIFIED";
    default: return "INVALID";
  endcase
endfunction

// Outcome mask: bit 0 is a DRS, bit 1 + status is an NDR with that status
localparam int unsigned OUTCOME_DRS = 0;

function automatic int unsigned outcome_ndr(input status_e status);
  return 1 << (1 + int'(status));
endfunction

function automatic string outcome_text(input int unsigned mask);
  string text;
  text = "";
  if (mask[OUTCOME_DRS]) text = {text, " DRS"};
  for (int status = 0; status < 8; status++) begin
    if (mask[1+status]) text = {text, $sformatf(" NDR(%0s)", status_name(status_e'(status)))};
  end
  return (text == "") ? " nothing" : text;
endfunction

function automatic string status_name(input status_e status);
  case (status)
    STATUS_OK: return "OK";
    STATUS_DECODE_ERR: return "DECODE_ERR";
    STATUS_ACCESS_ERR: return "ACCESS_ERR";
    STATUS_OPCODE_ERR: return "OPCODE_ERR";
    STATUS_WRITE_ERR: return "WRITE_ERR";
    default: return $sformatf("status %0d", int'(status));
  endcase
endfunction

function automatic string cmd_result_name(input cmd_result_e result);
  case (result)
    CMD_DONE: return "DONE";
    CMD_ERR_NOT_FREE: return "NOT_FREE";
    CMD_ERR_NOT_ASSIGNED: return "NOT_ASSIGNED";
    CMD_ERR_GROUP_BUSY: return "GROUP_BUSY";
    CMD_ERR_BAD_WAYS: return "BAD_WAYS";
    CMD_ERR_BAD_GRANULE: return "BAD_GRANULE";
    CMD_ERR_NO_OWNER: return "NO_OWNER";
    CMD_ERR_BAD_OPCODE: return "BAD_OPCODE";
    CMD_ERR_BAD_BLOCK: return "BAD_BLOCK";
    default: return $sformatf("result %0d", int'(result));
  endcase
endfunction

// Key of a channel line in the model maps
function automatic longint channel_key(input int port, input longint mem_line);
  return (longint'(port) << 40) | mem_line;
endfunction
