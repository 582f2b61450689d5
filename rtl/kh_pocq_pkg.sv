// =============================================================================
// kh_pocq_pkg.sv  Tracker flow classes and context state
// =============================================================================

package kh_pocq_pkg;

  import kh_pkg::*;

  // ---------------------------------------------------------------------------
  // Flow classes
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    FLOW_READ_NO_SNP  = 4'd0,
    FLOW_READ_ONCE    = 4'd1,
    FLOW_READ_SHARED  = 4'd2,
    FLOW_READ_UNIQUE  = 4'd3,
    FLOW_CLEAN_UNIQUE = 4'd4,
    FLOW_MAKE_UNIQUE  = 4'd5,
    FLOW_EVICT        = 4'd6,
    FLOW_COPY_BACK    = 4'd7,
    FLOW_WRITE_NO_SNP = 4'd8,
    FLOW_WRITE_UNIQUE = 4'd9,
    FLOW_MAINTENANCE  = 4'd10
  } kh_pocq_flow_e;

  function automatic kh_pocq_flow_e kh_pocq_flow(input kh_req_op_e op);
    unique case (op)
      REQ_READ_NO_SNP:                                            return FLOW_READ_NO_SNP;
      REQ_READ_ONCE:                                              return FLOW_READ_ONCE;
      REQ_READ_CLEAN, REQ_READ_SHARED, REQ_READ_NOT_SHARED_DIRTY: return FLOW_READ_SHARED;
      REQ_READ_UNIQUE:                                            return FLOW_READ_UNIQUE;
      REQ_CLEAN_UNIQUE:                                           return FLOW_CLEAN_UNIQUE;
      REQ_MAKE_UNIQUE:                                            return FLOW_MAKE_UNIQUE;
      REQ_EVICT:                                                  return FLOW_EVICT;
      REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL:                  return FLOW_COPY_BACK;
      REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL:                return FLOW_WRITE_NO_SNP;
      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL:                return FLOW_WRITE_UNIQUE;
      default:                                                    return FLOW_MAINTENANCE;
    endcase
  endfunction

  function automatic logic kh_pocq_is_read(input kh_req_op_e op);
    return op inside {REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_READ_CLEAN, REQ_READ_SHARED,
                      REQ_READ_NOT_SHARED_DIRTY, REQ_READ_UNIQUE};
  endfunction

  // ---------------------------------------------------------------------------
  // Tracker entry state
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                  valid;
    kh_pocq_flow_e flow;
    kh_req_op_e            opcode;
    logic [RN_W-1:0]       port;
    kh_txn_id_t            txn_id;
    logic [LINE_OFS_W-1:0] offset;
    logic                  high;
    // lookup
    logic                  lkup_todo;
    logic                  lkup_wait;
    logic                  replay_wait;
    // memory read
    logic                  rd_todo;
    kh_rd_mode_e           rd_mode;
    kh_cstate_e            rd_state;
    logic                  rd_spec_out;
    logic                  rd_done_wait;
    logic                  dec_todo;
    kh_rd_dec_e            dec_action;
    // snoop
    logic                  snp_todo;
    kh_snp_op_e            snp_opcode;
    kh_rnf_vec_t           snp_targets;
    logic                  snp_wait;
    logic                  snp_dirty;
    kh_resp_err_e          snp_err;
    // line buffer
    logic                  buf_todo;
    logic                  buf_reserve;
    logic                  buf_held;
    logic                  send_todo;
    logic                  send_wait;
    kh_resp_t              send_resp;
    // memory write
    logic                  wr_todo;
    logic                  wr_sent_wait;
    logic                  wr_comp_wait;
    kh_resp_err_e          wr_err;
    // requester data and responses
    logic [BEATS-1:0]      beats_left;
    logic                  dbid_todo;
    logic                  comp_todo;
    kh_cstate_e            comp_state;
    logic                  ack_wait;
    logic                  err_todo;
    kh_err_kind_e          err_kind;
  } kh_pocq_entry_t;

  // ---------------------------------------------------------------------------
  // Victim context state
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic        valid;
    kh_rnf_vec_t presence;
    logic        snp_todo;
    logic        snp_wait;
    logic        buf_todo;
    logic        buf_held;
    logic        wr_todo;
    logic        wr_sent_wait;
    logic        wr_comp_wait;
    logic        err_todo;
  } kh_pocq_victim_t;

endpackage
