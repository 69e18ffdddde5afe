// Device cover points: error cases and fabric manager commands

module slv_top_cov
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS  = 8,
    parameter int unsigned NUM_MPORTS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic     [NUM_HOSTS-1:0] slv_lnk_ndr_valid,
    input logic     [NUM_HOSTS-1:0] lnk_slv_ndr_ready,
    input ndr_msg_t [NUM_HOSTS-1:0] slv_lnk_ndr_msg,

    input logic [NUM_HOSTS-1:0][PORT_ERROR_KINDS-1:0] hport_csr_error_pulse,

    input logic    [NUM_MPORTS-1:0] slv_mem_aw_valid,
    input logic    [NUM_MPORTS-1:0] mem_slv_aw_ready,
    input axi_ax_t [NUM_MPORTS-1:0] slv_mem_aw,
    input logic    [NUM_MPORTS-1:0] mem_slv_b_valid,
    input logic    [NUM_MPORTS-1:0] slv_mem_b_ready,
    input axi_b_t  [NUM_MPORTS-1:0] mem_slv_b,
    input logic    [NUM_MPORTS-1:0] mem_slv_r_valid,
    input logic    [NUM_MPORTS-1:0] slv_mem_r_ready,
    input axi_r_t  [NUM_MPORTS-1:0] mem_slv_r,

    input logic          ras_csr_error_valid,
    input error_record_t ras_csr_error,
    input logic          csr_ras_error_pop,
    input logic [15:0]   ras_csr_error_overflow,

    input logic     csr_dcm_cmd_valid,
    input dcm_cmd_t csr_dcm_cmd,
    input logic     dcm_csr_cmd_ready,
    input logic     dcm_csr_event_valid,
    input event_t   dcm_csr_event,

    input logic                  apb_slv_psel,
    input logic                  apb_slv_penable,
    input logic                  apb_slv_pwrite,
    input logic [APB_ADDR_W-1:0] apb_slv_paddr,
    input logic [APB_DATA_W-1:0] apb_slv_pwdata,
    input logic [APB_DATA_W-1:0] slv_apb_prdata,
    input logic                  slv_apb_pready,
    input logic                  slv_apb_pslverr
);

  localparam logic [APB_ADDR_W-1:0] REG_CMD = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_EVENT = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] REG_EVENT_OVERFLOW = 16'h0050;
  localparam int unsigned CMD_QUEUE_DEPTH = 4;

  typedef enum int {
    ROW_DECODE_ERR,
    ROW_OPCODE_ERR,
    ROW_REQ_DUP_TAG,
    ROW_RWD_DUP_TAG,
    ROW_REQ_OVERRUN,
    ROW_RWD_OVERRUN,
    ROW_BIRSP_OVERRUN,
    ROW_BAD_BIRSP,
    ROW_READ_SLVERR_BEAT0,
    ROW_READ_SLVERR_BEAT1,
    ROW_READ_DECERR_BEAT0,
    ROW_READ_DECERR_BEAT1,
    ROW_POISONED_WRITE,
    ROW_BRESP_SLVERR,
    ROW_BRESP_DECERR,
    ROW_SCRUB_ERROR,
    ROW_ERROR_QUEUE_FULL,
    ROW_EVENT_LOG_FULL
  } error_row_e;

  // Rows of the error table that show at the device's ports
  covergroup cg_error_case with function sample (error_row_e row);
    cp_row: coverpoint row {
      bins decode_err = {ROW_DECODE_ERR};
      bins opcode_err = {ROW_OPCODE_ERR};
      bins req_dup_tag = {ROW_REQ_DUP_TAG};
      bins rwd_dup_tag = {ROW_RWD_DUP_TAG};
      bins req_overrun = {ROW_REQ_OVERRUN};
      bins rwd_overrun = {ROW_RWD_OVERRUN};
      bins birsp_overrun = {ROW_BIRSP_OVERRUN};
      bins bad_birsp = {ROW_BAD_BIRSP};
      bins read_slverr_beat0 = {ROW_READ_SLVERR_BEAT0};
      bins read_slverr_beat1 = {ROW_READ_SLVERR_BEAT1};
      bins read_decerr_beat0 = {ROW_READ_DECERR_BEAT0};
      bins read_decerr_beat1 = {ROW_READ_DECERR_BEAT1};
      bins poisoned_write = {ROW_POISONED_WRITE};
      bins bresp_slverr = {ROW_BRESP_SLVERR};
      bins bresp_decerr = {ROW_BRESP_DECERR};
      bins scrub_error = {ROW_SCRUB_ERROR};
      bins error_queue_full = {ROW_ERROR_QUEUE_FULL};
      bins event_log_full = {ROW_EVENT_LOG_FULL};
    }
  endgroup

  // Every command against every result
  covergroup cg_fm_command with function sample (int opcode, int result);
    cp_opcode: coverpoint opcode {
      bins add = {CMD_ADD}; bins release_block = {CMD_RELEASE}; bins move = {CMD_MOVE};
      bins set_interleave = {CMD_SET_INTERLEAVE}; bins unknown = {[4:7]};
    }
    cp_result: coverpoint result {
      bins done = {CMD_DONE};
      bins not_free = {CMD_ERR_NOT_FREE};
      bins not_assigned = {CMD_ERR_NOT_ASSIGNED};
      bins group_busy = {CMD_ERR_GROUP_BUSY};
      bins bad_ways = {CMD_ERR_BAD_WAYS};
      bins bad_granule = {CMD_ERR_BAD_GRANULE};
      bins no_owner = {CMD_ERR_NO_OWNER};
      bins bad_opcode = {CMD_ERR_BAD_OPCODE};
      bins bad_block = {CMD_ERR_BAD_BLOCK};
      bins queue_full = {CMD_ERR_QUEUE_FULL};
    }
    opcode_x_result: cross cp_opcode, cp_result;
  endgroup

  cg_error_case cov_error = new();
  cg_fm_command cov_command = new();

  int taken_opcodes[$];
  int refused_opcodes[$];
  int queued;
  logic [15:0] error_overflow_q;
  bit [NUM_MPORTS-1:0] second_beat;

  always @(posedge clk) begin
    bit apb_access;
    apb_access = apb_slv_psel && apb_slv_penable && slv_apb_pready;
    if (!rst_n) begin
      taken_opcodes.delete();
      refused_opcodes.delete();
      queued = 0;
      error_overflow_q = '0;
      second_beat = '0;
    end else begin
      // Host port responses and protocol errors
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (slv_lnk_ndr_valid[host] && lnk_slv_ndr_ready[host]) begin
          if (slv_lnk_ndr_msg[host].status == STATUS_DECODE_ERR) cov_error.sample(ROW_DECODE_ERR);
          if (slv_lnk_ndr_msg[host].status == STATUS_OPCODE_ERR) cov_error.sample(ROW_OPCODE_ERR);
        end
        if (hport_csr_error_pulse[host][PORT_ERR_REQ_DUP]) cov_error.sample(ROW_REQ_DUP_TAG);
        if (hport_csr_error_pulse[host][PORT_ERR_RWD_DUP]) cov_error.sample(ROW_RWD_DUP_TAG);
        if (hport_csr_error_pulse[host][PORT_ERR_REQ_OVERRUN]) cov_error.sample(ROW_REQ_OVERRUN);
        if (hport_csr_error_pulse[host][PORT_ERR_RWD_OVERRUN]) cov_error.sample(ROW_RWD_OVERRUN);
        if (hport_csr_error_pulse[host][PORT_ERR_BIRSP_OVERRUN]) begin
          cov_error.sample(ROW_BIRSP_OVERRUN);
        end
        if (hport_csr_error_pulse[host][PORT_ERR_BIRSP_BAD]) cov_error.sample(ROW_BAD_BIRSP);
      end

      // Memory responses and poisoned writes
      for (int mport = 0; mport < NUM_MPORTS; mport++) begin
        if (mem_slv_r_valid[mport] && slv_mem_r_ready[mport]) begin
          if (mem_slv_r[mport].resp == AXI_RESP_SLVERR) begin
            cov_error.sample(second_beat[mport] ? ROW_READ_SLVERR_BEAT1 : ROW_READ_SLVERR_BEAT0);
          end
          if (mem_slv_r[mport].resp == AXI_RESP_DECERR) begin
            cov_error.sample(second_beat[mport] ? ROW_READ_DECERR_BEAT1 : ROW_READ_DECERR_BEAT0);
          end
          second_beat[mport] = !mem_slv_r[mport].last;
        end
        if (slv_mem_aw_valid[mport] && mem_slv_aw_ready[mport] && slv_mem_aw[mport].user[0]) begin
          cov_error.sample(ROW_POISONED_WRITE);
        end
        if (mem_slv_b_valid[mport] && slv_mem_b_ready[mport]) begin
          if (mem_slv_b[mport].resp == AXI_RESP_SLVERR) cov_error.sample(ROW_BRESP_SLVERR);
          if (mem_slv_b[mport].resp == AXI_RESP_DECERR) cov_error.sample(ROW_BRESP_DECERR);
        end
      end

      // Error records and the two logs
      if (ras_csr_error_valid && csr_ras_error_pop && ras_csr_error.code == ERR_SCRUB) begin
        cov_error.sample(ROW_SCRUB_ERROR);
      end
      if (ras_csr_error_overflow != error_overflow_q) cov_error.sample(ROW_ERROR_QUEUE_FULL);
      error_overflow_q = ras_csr_error_overflow;
      if (apb_access && !apb_slv_pwrite && apb_slv_paddr == REG_EVENT_OVERFLOW
          && slv_apb_prdata[15:0] != '0) begin
        cov_error.sample(ROW_EVENT_LOG_FULL);
      end

      // Commands the manager ran, paired with their results in order
      if (csr_dcm_cmd_valid && dcm_csr_cmd_ready) begin
        taken_opcodes.push_back(int'(csr_dcm_cmd.opcode));
        queued--;
      end
      if (dcm_csr_event_valid && dcm_csr_event.code == EVT_CMD_RESULT
          && taken_opcodes.size() != 0) begin
        cov_command.sample(taken_opcodes.pop_front(), int'(dcm_csr_event.info[14:11]));
      end

      // Commands written to a full queue, paired with their refusals as software reads them
      if (apb_access && apb_slv_pwrite && apb_slv_paddr == REG_CMD && !slv_apb_pslverr) begin
        if (queued >= CMD_QUEUE_DEPTH) refused_opcodes.push_back(int'(apb_slv_pwdata[14:12]));
        else queued++;
      end
      if (apb_access && !apb_slv_pwrite && apb_slv_paddr == REG_EVENT && slv_apb_prdata[31]
          && slv_apb_prdata[30:27] == EVT_CMD_RESULT
          && slv_apb_prdata[14:11] == CMD_ERR_QUEUE_FULL && refused_opcodes.size() != 0) begin
        cov_command.sample(refused_opcodes.pop_front(), int'(CMD_ERR_QUEUE_FULL));
      end
    end
  end

endmodule
