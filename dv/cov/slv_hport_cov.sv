// Host port cover points

module slv_hport_cov
  import slv_pkg::*;
#(
    parameter int unsigned NUM_PIPES        = 2,
    parameter int unsigned LINK_CREDITS_MAX = 16
) (
    input logic clk,
    input logic rst_n,

    input logic       lnk_hport_req_valid,
    input logic       hport_lnk_req_ready,
    input req_msg_t   lnk_hport_req_msg,
    input logic       hport_lnk_req_credit,
    input logic       lnk_hport_rwd_valid,
    input logic       hport_lnk_rwd_ready,
    input rwd_msg_t   lnk_hport_rwd_msg,
    input logic       hport_lnk_rwd_credit,
    input logic       lnk_hport_birsp_valid,
    input logic       hport_lnk_birsp_ready,
    input logic       hport_lnk_birsp_credit,

    input logic     hport_lnk_ndr_valid,
    input logic     lnk_hport_ndr_ready,
    input ndr_msg_t hport_lnk_ndr_msg,
    input logic     lnk_hport_ndr_credit,
    input logic     hport_lnk_drs_valid,
    input logic     lnk_hport_drs_ready,
    input drs_msg_t hport_lnk_drs_msg,
    input logic     lnk_hport_drs_credit,
    input logic     hport_lnk_bisnp_valid,
    input logic     lnk_hport_bisnp_ready,
    input logic     lnk_hport_bisnp_credit,

    input logic lnk_hport_reset_req,
    input logic csr_hport_reset_req,
    input logic hport_reset_active,
    input logic init_done,

    input logic [NUM_PIPES-1:0] hport_qos_req_valid,
    input logic [NUM_PIPES-1:0] hport_qos_rwd_valid,
    input logic [NUM_PIPES-1:0] sf_hport_bisnp_valid,

    input logic trk_hport_busy,
    input logic dbuf_hport_busy,
    input logic sf_hport_busy
);

  typedef enum int {
    KIND_RDNC,
    KIND_RDS,
    KIND_RDE,
    KIND_WRNC,
    KIND_WRBACK,
    KIND_BAD_REQ,
    KIND_BAD_RWD
  } request_kind_e;

  typedef enum int {
    RESP_DATA,
    RESP_POISONED_DATA,
    RESP_OK,
    RESP_DECODE_ERR,
    RESP_ACCESS_ERR,
    RESP_OPCODE_ERR,
    RESP_WRITE_ERR,
    RESP_OTHER
  } response_e;

  // Reads against their answer
  covergroup cg_hport_read with function sample (request_kind_e kind, response_e response);
    cp_opcode: coverpoint kind {
      bins rdnc = {KIND_RDNC}; bins rds = {KIND_RDS}; bins rde = {KIND_RDE};
    }
    cp_response: coverpoint response {
      bins data = {RESP_DATA}; bins poisoned_data = {RESP_POISONED_DATA};
      bins decode_err = {RESP_DECODE_ERR}; bins access_err = {RESP_ACCESS_ERR};
    }
    opcode_x_response: cross cp_opcode, cp_response;
  endgroup

  // Writes against their NDR status
  covergroup cg_hport_write with function sample (request_kind_e kind, response_e response);
    cp_opcode: coverpoint kind {bins wrnc = {KIND_WRNC}; bins wrback = {KIND_WRBACK};}
    cp_status: coverpoint response {
      bins ok = {RESP_OK}; bins decode_err = {RESP_DECODE_ERR};
      bins access_err = {RESP_ACCESS_ERR}; bins write_err = {RESP_WRITE_ERR};
    }
    opcode_x_status: cross cp_opcode, cp_status;
  endgroup

  // Unknown opcodes on each channel
  covergroup cg_hport_unknown with function sample (request_kind_e kind, response_e response);
    cp_channel: coverpoint kind {bins req = {KIND_BAD_REQ}; bins rwd = {KIND_BAD_RWD};}
    cp_status: coverpoint response {bins opcode_err = {RESP_OPCODE_ERR};}
    channel_x_status: cross cp_channel, cp_status;
  endgroup

  // Port state when a reset request arrives
  covergroup cg_hport_reset_start with function sample (
      int source, bit idle, bit initialising, bit queued, bit in_flight, bit ndr_offered,
      bit drs_offered, bit drs_mid_line, bit rwd_mid_line, bit bisnp_offered,
      bit bisnp_waiting);
    cp_source: coverpoint source {bins link = {1}; bins software = {2}; bins both = {3};}
    cp_idle: coverpoint idle {bins yes = {1};}
    cp_initialising: coverpoint initialising {bins yes = {1};}
    cp_queued: coverpoint queued {bins yes = {1};}
    cp_in_flight: coverpoint in_flight {bins yes = {1};}
    cp_ndr_offered: coverpoint ndr_offered {bins yes = {1};}
    cp_drs_offered: coverpoint drs_offered {bins yes = {1};}
    cp_drs_mid_line: coverpoint drs_mid_line {bins yes = {1};}
    cp_rwd_mid_line: coverpoint rwd_mid_line {bins yes = {1};}
    cp_bisnp_offered: coverpoint bisnp_offered {bins yes = {1};}
    cp_bisnp_waiting: coverpoint bisnp_waiting {bins yes = {1};}
  endgroup

  // Steps seen while the reset was active
  covergroup cg_hport_reset_steps with function sample (
      bit tracker_drain, bit buffer_drain, bit filter_walk, bit bisnp_answered,
      bit request_held, bit second_source);
    cp_tracker_drain: coverpoint tracker_drain {bins yes = {1};}
    cp_buffer_drain: coverpoint buffer_drain {bins yes = {1};}
    cp_filter_walk: coverpoint filter_walk {bins yes = {1};}
    cp_bisnp_answered: coverpoint bisnp_answered {bins yes = {1};}
    cp_request_held: coverpoint request_held {bins yes = {1};}
    cp_second_source: coverpoint second_source {bins yes = {1};}
  endgroup

  // Credit counters at their limits
  covergroup cg_hport_credits with function sample (
      int req, int rwd, int birsp, int ndr, int drs, int bisnp);
    cp_req: coverpoint req {bins zero = {0}; bins max = {REQ_CREDITS};}
    cp_rwd: coverpoint rwd {bins zero = {0}; bins max = {RWD_CREDITS};}
    cp_birsp: coverpoint birsp {bins zero = {0}; bins max = {BIRSP_CREDITS};}
    cp_ndr: coverpoint ndr {bins zero = {0}; bins max = {LINK_CREDITS_MAX};}
    cp_drs: coverpoint drs {bins zero = {0}; bins max = {LINK_CREDITS_MAX};}
    cp_bisnp: coverpoint bisnp {bins zero = {0}; bins max = {LINK_CREDITS_MAX};}
  endgroup

  cg_hport_read cov_read = new();
  cg_hport_write cov_write = new();
  cg_hport_unknown cov_unknown = new();
  cg_hport_reset_start cov_reset_start = new();
  cg_hport_reset_steps cov_reset_steps = new();
  cg_hport_credits cov_credits = new();

  request_kind_e kind_of_tag[NUM_TAGS];
  bit outstanding[NUM_TAGS];
  bit drs_mid_line;
  bit rwd_mid_line;
  bit request_q;
  bit active_q;
  bit seen_tracker;
  bit seen_buffer;
  bit seen_filter;
  bit seen_bisnp;
  bit seen_second;
  bit seen_held;
  int credits_req;
  int credits_rwd;
  int credits_birsp;
  int credits_ndr;
  int credits_drs;
  int credits_bisnp;

  function automatic response_e response_of(logic [STATUS_W-1:0] status);
    case (status)
      STATUS_OK: return RESP_OK;
      STATUS_DECODE_ERR: return RESP_DECODE_ERR;
      STATUS_ACCESS_ERR: return RESP_ACCESS_ERR;
      STATUS_OPCODE_ERR: return RESP_OPCODE_ERR;
      STATUS_WRITE_ERR: return RESP_WRITE_ERR;
      default: return RESP_OTHER;
    endcase
  endfunction

  function automatic void sample_response(request_kind_e kind, response_e response);
    if (kind inside {KIND_RDNC, KIND_RDS, KIND_RDE}) cov_read.sample(kind, response);
    else if (kind inside {KIND_WRNC, KIND_WRBACK}) cov_write.sample(kind, response);
    else cov_unknown.sample(kind, response);
  endfunction

  function automatic void clear_credits();
    credits_req = 0;
    credits_rwd = 0;
    credits_birsp = 0;
    credits_ndr = 0;
    credits_drs = 0;
    credits_bisnp = 0;
  endfunction

  function automatic int outstanding_count();
    int count = 0;
    foreach (outstanding[tag]) count += int'(outstanding[tag]);
    return count;
  endfunction

  always @(posedge clk) begin
    bit request;
    request = lnk_hport_reset_req || csr_hport_reset_req;
    if (!rst_n) begin
      foreach (outstanding[tag]) outstanding[tag] = 1'b0;
      {drs_mid_line, rwd_mid_line, request_q, active_q} = '0;
      clear_credits();
    end else begin
      // Sample the port as a reset request arrives
      if (request && !request_q && !active_q) begin
        cov_reset_start.sample(
            {30'd0, csr_hport_reset_req, lnk_hport_reset_req},
            outstanding_count() == 0 && hport_qos_req_valid == '0 && hport_qos_rwd_valid == '0,
            !init_done, hport_qos_req_valid != '0 || hport_qos_rwd_valid != '0,
            outstanding_count() != 0, hport_lnk_ndr_valid, hport_lnk_drs_valid, drs_mid_line,
            rwd_mid_line, hport_lnk_bisnp_valid, sf_hport_bisnp_valid != '0);
      end

      // Collect the steps of an active reset
      if (hport_reset_active && !active_q) begin
        {seen_tracker, seen_buffer, seen_filter, seen_bisnp, seen_second, seen_held} = '0;
      end
      if (hport_reset_active) begin
        seen_tracker |= trk_hport_busy;
        seen_buffer |= dbuf_hport_busy;
        seen_filter |= sf_hport_busy;
        seen_bisnp |= sf_hport_bisnp_valid != '0;
        seen_second |= lnk_hport_reset_req && csr_hport_reset_req;
        seen_held |= request && !trk_hport_busy && !dbuf_hport_busy && !sf_hport_busy;
      end
      if (!hport_reset_active && active_q) begin
        cov_reset_steps.sample(seen_tracker, seen_buffer, seen_filter, seen_bisnp,
                               seen_held, seen_second);
      end

      // Pair requests with their responses by tag
      if (lnk_hport_req_valid && hport_lnk_req_ready && !outstanding[lnk_hport_req_msg.tag]) begin
        outstanding[lnk_hport_req_msg.tag] = 1'b1;
        case (lnk_hport_req_msg.opcode)
          REQ_RDNC: kind_of_tag[lnk_hport_req_msg.tag] = KIND_RDNC;
          REQ_RDS: kind_of_tag[lnk_hport_req_msg.tag] = KIND_RDS;
          REQ_RDE: kind_of_tag[lnk_hport_req_msg.tag] = KIND_RDE;
          default: kind_of_tag[lnk_hport_req_msg.tag] = KIND_BAD_REQ;
        endcase
      end
      if (lnk_hport_rwd_valid && hport_lnk_rwd_ready) begin
        if (!rwd_mid_line && !outstanding[lnk_hport_rwd_msg.tag]) begin
          outstanding[lnk_hport_rwd_msg.tag] = 1'b1;
          case (lnk_hport_rwd_msg.opcode)
            RWD_WRNC: kind_of_tag[lnk_hport_rwd_msg.tag] = KIND_WRNC;
            RWD_WRBACK: kind_of_tag[lnk_hport_rwd_msg.tag] = KIND_WRBACK;
            default: kind_of_tag[lnk_hport_rwd_msg.tag] = KIND_BAD_RWD;
          endcase
        end
        rwd_mid_line = !lnk_hport_rwd_msg.last;
      end
      if (hport_lnk_ndr_valid && lnk_hport_ndr_ready && outstanding[hport_lnk_ndr_msg.tag]) begin
        sample_response(kind_of_tag[hport_lnk_ndr_msg.tag], response_of(hport_lnk_ndr_msg.status));
        outstanding[hport_lnk_ndr_msg.tag] = 1'b0;
      end
      if (hport_lnk_drs_valid && lnk_hport_drs_ready) begin
        if (hport_lnk_drs_msg.last && outstanding[hport_lnk_drs_msg.tag]) begin
          sample_response(kind_of_tag[hport_lnk_drs_msg.tag],
                          hport_lnk_drs_msg.poison ? RESP_POISONED_DATA : RESP_DATA);
          outstanding[hport_lnk_drs_msg.tag] = 1'b0;
        end
        drs_mid_line = !hport_lnk_drs_msg.last;
      end

      // Count credits on both sides of the link
      credits_req += int'(hport_lnk_req_credit)
          - int'(lnk_hport_req_valid && hport_lnk_req_ready);
      credits_rwd += int'(hport_lnk_rwd_credit)
          - int'(lnk_hport_rwd_valid && hport_lnk_rwd_ready && !lnk_hport_rwd_msg.last);
      credits_birsp += int'(hport_lnk_birsp_credit)
          - int'(lnk_hport_birsp_valid && hport_lnk_birsp_ready);
      credits_ndr += int'(lnk_hport_ndr_credit) - int'(hport_lnk_ndr_valid && lnk_hport_ndr_ready);
      credits_drs += int'(lnk_hport_drs_credit)
          - int'(hport_lnk_drs_valid && lnk_hport_drs_ready && !hport_lnk_drs_msg.last);
      credits_bisnp += int'(lnk_hport_bisnp_credit)
          - int'(hport_lnk_bisnp_valid && lnk_hport_bisnp_ready);
      if (init_done && !hport_reset_active) begin
        cov_credits.sample(credits_req, credits_rwd, credits_birsp, credits_ndr, credits_drs,
                           credits_bisnp);
      end

      // A port reset abandons everything in flight and every credit
      if (hport_reset_active) begin
        foreach (outstanding[tag]) outstanding[tag] = 1'b0;
        {drs_mid_line, rwd_mid_line} = '0;
        clear_credits();
      end
      request_q = request;
      active_q = hport_reset_active;
    end
  end

endmodule
