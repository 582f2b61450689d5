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
    FLOW_MAINTENANCE  = 4'd10,
    FLOW_ATOMIC       = 4'd11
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
      REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE: return FLOW_ATOMIC;
      default:                                                    return FLOW_MAINTENANCE;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Snoop plan
  // ---------------------------------------------------------------------------

  typedef kh_snp_plan_t kh_pocq_plan_t;

  typedef struct packed {
    logic        snoop;
    kh_snp_op_e  opcode;
    kh_rnf_vec_t targets;
    logic        buffer;
    logic        fwd;
  } kh_pocq_snoop_t;

  function automatic kh_pocq_plan_t kh_pocq_plan(
      input kh_pocq_flow_e flow, input kh_req_op_e opcode, input logic [RN_W-1:0] port);
    kh_pocq_plan_t plan;
    kh_snp_op_e    op;
    plan        = '0;
    plan.others = '1;
    if (int'(port) < NUM_RNF) plan.others[port[RNF_W-1:0]] = 1'b0;
    unique case (opcode)
      REQ_CLEAN_SHARED:                        op = SNP_CLEAN_SHARED;
      REQ_CLEAN_INVALID, REQ_WRITE_UNIQUE_PTL: op = SNP_CLEAN_INVALID;
      default:                                 op = SNP_MAKE_INVALID;
    endcase
    unique case (flow)
      FLOW_READ_ONCE, FLOW_READ_SHARED: begin
        plan.on_u       = 1'b1;
        plan.op_u       = (flow == FLOW_READ_ONCE) ? SNP_ONCE : SNP_NOT_SHARED_DIRTY;
        plan.op_damaged = SNP_CLEAN_INVALID;
        plan.fwd_u      = 1'b1;
        plan.op_fwd     = (flow == FLOW_READ_ONCE) ? SNP_ONCE_FWD : SNP_NOT_SHARED_DIRTY_FWD;
        plan.buf_u      = 1'b1;
      end
      FLOW_READ_UNIQUE, FLOW_CLEAN_UNIQUE: begin
        plan.on_u       = 1'b1;
        plan.on_s       = 1'b1;
        plan.op_u       = (flow == FLOW_READ_UNIQUE) ? SNP_UNIQUE : SNP_CLEAN_INVALID;
        plan.op_s       = SNP_CLEAN_INVALID;
        plan.op_damaged = plan.op_u;
        plan.fwd_u      = flow == FLOW_READ_UNIQUE;
        plan.op_fwd     = SNP_UNIQUE_FWD;
        plan.buf_u      = 1'b1;
      end
      FLOW_MAKE_UNIQUE, FLOW_WRITE_UNIQUE, FLOW_MAINTENANCE: begin
        plan.on_any     = 1'b1;
        plan.op_u       = op;
        plan.op_s       = op;
        plan.op_damaged = op;
        plan.buf_u      = (flow == FLOW_MAINTENANCE) && (op != SNP_MAKE_INVALID);
      end
      // Every holder is snooped, the requester too, and the buffers are
      // already held
      FLOW_ATOMIC: begin
        plan.on_any     = 1'b1;
        plan.op_u       = SNP_UNIQUE;
        plan.op_s       = SNP_UNIQUE;
        plan.op_damaged = SNP_UNIQUE;
        plan.others     = '1;
      end
      default: ;
    endcase
    return plan;
  endfunction

  // Targets are the holders other than the requester. A damaged set counts as
  // a U hit held by every connected RN-F. Only the state fields of the result
  // are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic kh_pocq_snoop_t kh_pocq_snoop(input kh_pocq_plan_t plan,
                                                   input kh_sf_res_t res);
    kh_pocq_snoop_t snoop;
    kh_rnf_vec_t    others;
    logic           any_other;
    logic           u_other;
    logic           s_other;

    others = res.presence & plan.others;
    any_other = others != '0;
    u_other = res.damaged || (res.hit && res.uniq && any_other);
    s_other = !res.damaged && res.hit && !res.uniq && any_other;

    snoop.snoop = (plan.on_u && u_other) || (plan.on_s && s_other) ||
        (plan.on_any && (any_other || res.damaged));
    snoop.opcode = res.damaged ? plan.op_damaged : u_other ? plan.op_u : plan.op_s;
    snoop.targets = others;
    snoop.buffer = plan.buf_u && u_other;
    // The buffer stays, for data passed back by the owner or by a decline
    snoop.fwd = plan.fwd_u && u_other && !res.damaged;
    return snoop;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // NDERR over DERR over OK, which is the order of the codes
  function automatic logic kh_pocq_is_read(input kh_req_op_e op);
    return op inside {REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_READ_CLEAN, REQ_READ_SHARED,
                      REQ_READ_NOT_SHARED_DIRTY, REQ_READ_UNIQUE};
  endfunction

  // ---------------------------------------------------------------------------
  // Exclusive monitor use
  // ---------------------------------------------------------------------------

  // excl is honoured on RN-F reads and stores of the listed opcodes. Every
  // other request that can change the line clears its monitors.
  function automatic logic kh_pocq_excl_read(input kh_req_op_e op);
    return op inside {REQ_READ_NO_SNP, REQ_READ_CLEAN, REQ_READ_SHARED, REQ_READ_NOT_SHARED_DIRTY};
  endfunction

  function automatic logic kh_pocq_excl_store(input kh_req_op_e op);
    return op inside {REQ_CLEAN_UNIQUE, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL};
  endfunction

  function automatic logic kh_pocq_excl_clears(input kh_req_op_e op);
    return op inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_FULL,
                      REQ_WRITE_UNIQUE_PTL, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE,
                      REQ_MAKE_INVALID, REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP,
                      REQ_ATOMIC_COMPARE};
  endfunction

  // Ordered requests of RN-I streams
  function automatic logic kh_pocq_ordered_write(input kh_req_op_e op);
    return op inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_FULL,
                      REQ_WRITE_UNIQUE_PTL};
  endfunction

  function automatic logic kh_pocq_ordered_read(input kh_req_op_e op);
    return op inside {REQ_READ_NO_SNP, REQ_READ_ONCE};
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
    logic                  buf_send;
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
    logic                  ack_err_todo;
    logic [1:0]            sn_err_count;
    // atomics
    kh_amo_op_e            amo_op;
    logic [2:0]            size;
    logic                  endian;
    logic                  far_exec;
    logic                  init_in;
    kh_resp_err_e          rd_err;
    logic                  amo_todo;
    logic                  amo_wait;
    logic                  fwd_todo;
    logic                  comp_merged;
    // exclusive monitor
    kh_excl_op_e           excl_op;
    logic                  excl_todo;
    logic                  excl_wait;
    logic                  excl_ok;
    logic                  excl_seen;
    logic [LPID_W-1:0]     lp_id;
    // ordered streams
    logic                  ord_pred_valid;
    logic [TRK_W-1:0]      ord_pred;
    logic                  rcpt_todo;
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
    logic        snp_err_todo;
  } kh_pocq_victim_t;

endpackage
