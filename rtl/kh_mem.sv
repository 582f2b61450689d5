// =============================================================================
// kh_mem.sv  Memory requester for the SN-F ports
// =============================================================================

module kh_mem
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Tracker requests
    input  logic        i_rd_valid,
    input  kh_mem_rd_t  i_rd,
    output logic        o_rd_ready,
    input  logic        i_dec_valid,
    input  kh_mem_dec_t i_dec,
    input  logic        i_wr_valid,
    input  kh_mem_wr_t  i_wr,
    output logic        o_wr_ready,

    // Tracker events
    output logic        [NUM_SNF-1:0] o_rd_evt_valid,
    output kh_mem_evt_t [NUM_SNF-1:0] o_rd_evt,
    output logic        [NUM_SNF-1:0] o_wr_evt_valid,
    output kh_mem_evt_t [NUM_SNF-1:0] o_wr_evt,

    // SN-F channels
    output logic         [NUM_SNF-1:0] o_sn_req_valid,
    output kh_req_flit_t [NUM_SNF-1:0] o_sn_req_flit,
    input  logic         [NUM_SNF-1:0] i_sn_req_ready,
    input  logic         [NUM_SNF-1:0] i_sn_rsp_valid,
    input  kh_rsp_flit_t [NUM_SNF-1:0] i_sn_rsp_flit,
    input  logic         [NUM_SNF-1:0] i_sn_dat_valid,
    input  kh_dat_flit_t [NUM_SNF-1:0] i_sn_dat_flit,
    output logic         [NUM_SNF-1:0] o_sn_dat_ready,

    // Direct memory transfer
    output logic          [NUM_SNF-1:0] o_rn_dat_valid,
    output kh_dat_flit_t  [NUM_SNF-1:0] o_rn_dat_flit,
    input  kh_dmt_count_t [NUM_SNF-1:0] i_rn_dat_count,

    // Line buffers
    output logic          [NUM_SNF-1:0] o_buf_wr_valid,
    output kh_dat_flit_t  [NUM_SNF-1:0] o_buf_wr_flit,
    input  logic          [NUM_SNF-1:0] i_buf_wr_ready,
    output logic          [NUM_SNF-1:0] o_buf_rd_valid,
    output kh_buf_sn_rd_t [NUM_SNF-1:0] o_buf_rd,
    input  logic          [NUM_SNF-1:0] i_buf_rd_ready,
    input  logic                        i_sent_evt_valid,
    input  kh_sent_evt_t                i_sent_evt,

    // Requesters with a far atomic that returns data in a register or slot
    output logic        [ NUM_RN-1:0] o_amo_busy,

    output logic                      o_busy,
    output logic        [NUM_SNF-1:0] o_cg_en,
    output logic                      o_cg_en_shared,
    output logic                      o_err_valid,
    output kh_err_evt_t               o_err
);

  localparam int NUM_ERR = 2 * NUM_SNF;
  localparam int ERR_W = $clog2(NUM_ERR);

  // ---------------------------------------------------------------------------
  // Request registers
  // ---------------------------------------------------------------------------

  // Tracker requests are registered before they are steered to a port. A
  // decision can overtake its read here, so it is applied to a waiting read as
  // well as to the slots.
  logic        req_gclk;
  logic        req_cg_en;
  logic        rd_valid_r;
  kh_mem_rd_t  rd_r;
  logic        wr_valid_r;
  kh_mem_wr_t  wr_r;
  logic        wr_ready_r;
  logic        dec_valid_r;
  kh_mem_dec_t dec_r;

  logic        rd_leave;
  logic        wr_leave;
  logic        wr_load;
  logic        wr_load_nxt;
  logic        rd_dec_hit;
  logic        rd_cancelled;
  kh_mem_rd_t  rd_eff;

  // The write ready is registered from the next state of the write register
  // and of the port slots, so it equals this cycle's load and is still a flop.
  // The slot check behind a leaving write would otherwise reach the tracker's
  // write arbiter in the same cycle.
  assign o_rd_ready = !rd_valid_r || rd_leave;
  assign o_wr_ready = wr_ready_r;
  assign wr_load    = !wr_valid_r || wr_leave;

  // The gate stays open while a register holds a request, so that a taken
  // request clears its valid and a decision reaches the read it overtook.
  // The decision and write valids leave tracker registers, and the read
  // valid is the OR of the entries' read requests.
  assign req_cg_en = i_rd_valid || rd_valid_r ||
                     i_wr_valid || wr_valid_r ||
                     i_dec_valid || dec_valid_r;

  kh_clkgate u_req_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (req_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (req_gclk)
  );

  always_ff @(posedge req_gclk) begin
    if (!i_rst_n) begin
      rd_valid_r  <= 1'b0;
      wr_valid_r  <= 1'b0;
      wr_ready_r  <= 1'b1;
      dec_valid_r <= 1'b0;
    end else begin
      if (o_rd_ready) rd_valid_r <= i_rd_valid;
      if (wr_load) wr_valid_r <= i_wr_valid;
      wr_ready_r  <= wr_load_nxt;
      dec_valid_r <= i_dec_valid;
    end
  end

  // The read payload loads on the ready alone, which comes from flops. A
  // payload taken without its valid is never read.
  always_ff @(posedge req_gclk) begin
    if (o_rd_ready) begin
      rd_r <= i_rd;
    end else if (rd_dec_hit) begin
      rd_r <= rd_eff;
    end
    if (wr_load && i_wr_valid) wr_r <= i_wr;
    dec_r <= i_dec;
  end

  // ---------------------------------------------------------------------------
  // Decision of a waiting read
  // ---------------------------------------------------------------------------

  assign rd_dec_hit = dec_valid_r && rd_valid_r && (rd_r.mode == RD_SPEC)
                   && (rd_r.ctx == dec_r.ctx);
  assign rd_cancelled = rd_dec_hit && (dec_r.action == DEC_CANCEL);

  // A cancelled read that never reached a slot is simply dropped, as a
  // cancelled read still queued at a port is
  always_comb begin
    rd_eff = rd_r;
    if (rd_dec_hit) begin
      unique case (dec_r.action)
        DEC_CONFIRM: begin
          rd_eff.mode     = RD_DMT;
          rd_eff.resp     = dec_r.resp;
          rd_eff.resp_err = dec_r.resp_err;
        end
        DEC_TO_BUF: rd_eff.mode = RD_BUF;
        default:    rd_eff.mode = RD_SPEC;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Port steering
  // ---------------------------------------------------------------------------

  // A read and a write for the same port in one cycle would need two slots
  // there, so the write goes first and the read waits a cycle.
  logic [  SNF_W-1:0] rd_port;
  logic [  SNF_W-1:0] wr_port;
  logic [NUM_SNF-1:0] rd_room;
  logic [NUM_SNF-1:0] wr_room;
  logic [NUM_SNF-1:0] rd_take;
  logic [NUM_SNF-1:0] wr_take;
  logic [NUM_SNF-1:0] dec_hit;
  logic [NUM_SNF-1:0] sent_hit;
  logic [NUM_SNF-1:0] busy;
  logic               sent_to_sn;
  logic               dec_to_port;

  // The sent event names no SN-F port. A context writes a single line, so
  // exactly one port holds a write waiting on it.
  assign sent_to_sn = i_sent_evt_valid && (i_sent_evt.dest == SENT_TO_SN);

  assign rd_port = kh_sn_port(rd_r.line);
  assign wr_port = kh_sn_port(wr_r.line);

  assign dec_to_port = dec_valid_r && !rd_dec_hit;

  always_comb begin
    for (int p = 0; p < NUM_SNF; p++) begin
      wr_take[p] = wr_valid_r && wr_room[p] && (wr_port == SNF_W'(p));
      rd_take[p] = rd_valid_r && !rd_cancelled && rd_room[p] && (rd_port == SNF_W'(p))
                && !wr_take[p];
    end
  end

  assign rd_leave = (rd_take != '0) || rd_cancelled;
  assign wr_leave = (wr_take != '0);

  // A request that waits for room at its port lets the port reclaim a slot
  logic [NUM_SNF-1:0] rd_wanted;
  logic [NUM_SNF-1:0] wr_wanted;
  logic [NUM_SNF-1:0] slot_wanted;

  always_comb begin
    for (int p = 0; p < NUM_SNF; p++) begin
      rd_wanted[p] = rd_valid_r && !rd_cancelled && !rd_room[p] && (rd_port == SNF_W'(p));
      wr_wanted[p] = wr_valid_r && !wr_room[p] && (wr_port == SNF_W'(p));
    end
  end

  assign slot_wanted = rd_wanted | wr_wanted;

  // Load of the next cycle: the register will be empty, or its write will
  // find room at its port
  logic               wr_valid_nxt;
  logic [  SNF_W-1:0] wr_port_nxt;
  logic [NUM_SNF-1:0] wr_room_nxt;

  assign wr_valid_nxt = wr_load ? i_wr_valid : wr_valid_r;
  assign wr_port_nxt  = wr_load ? kh_sn_port(i_wr.line) : wr_port;
  assign wr_load_nxt  = !wr_valid_nxt || wr_room_nxt[wr_port_nxt];

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  logic        [NUM_ERR-1:0] err_valid;
  kh_err_evt_t [NUM_ERR-1:0] err;
  logic        [NUM_ERR-1:0] err_taken;
  logic        [ NUM_RN-1:0] amo_rn [NUM_SNF];

  for (genvar p = 0; p < NUM_SNF; p++) begin : g_port
    kh_mem_port #(
        .PORT(p)
    ) u_port (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .o_rd_room      (rd_room[p]),
        .o_wr_room      (wr_room[p]),
        .o_wr_room_nxt  (wr_room_nxt[p]),
        .i_rd_take      (rd_take[p]),
        .i_rd           (rd_eff),
        .i_wr_take      (wr_take[p]),
        .i_wr           (wr_r),
        .i_dec_valid    (dec_to_port),
        .i_dec          (dec_r),
        .o_dec_hit      (dec_hit[p]),
        .i_slot_wanted  (slot_wanted[p]),
        .o_amo_rn       (amo_rn[p]),
        .o_rd_evt_valid (o_rd_evt_valid[p]),
        .o_rd_evt       (o_rd_evt[p]),
        .o_wr_evt_valid (o_wr_evt_valid[p]),
        .o_wr_evt       (o_wr_evt[p]),
        .o_sn_req_valid (o_sn_req_valid[p]),
        .o_sn_req_flit  (o_sn_req_flit[p]),
        .i_sn_req_ready (i_sn_req_ready[p]),
        .i_sn_rsp_valid (i_sn_rsp_valid[p]),
        .i_sn_rsp_flit  (i_sn_rsp_flit[p]),
        .i_sn_dat_valid (i_sn_dat_valid[p]),
        .i_sn_dat_flit  (i_sn_dat_flit[p]),
        .o_sn_dat_ready (o_sn_dat_ready[p]),
        .o_rn_dat_valid (o_rn_dat_valid[p]),
        .o_rn_dat_flit  (o_rn_dat_flit[p]),
        .i_rn_dat_count (i_rn_dat_count[p]),
        .o_buf_wr_valid (o_buf_wr_valid[p]),
        .o_buf_wr_flit  (o_buf_wr_flit[p]),
        .i_buf_wr_ready (i_buf_wr_ready[p]),
        .o_buf_rd_valid (o_buf_rd_valid[p]),
        .o_buf_rd       (o_buf_rd[p]),
        .i_buf_rd_ready (i_buf_rd_ready[p]),
        .i_sent_valid   (sent_to_sn),
        .i_sent_ctx     (i_sent_evt.ctx),
        .o_sent_hit     (sent_hit[p]),
        .o_rsp_err_valid(err_valid[2*p]),
        .o_rsp_err      (err[2*p]),
        .i_rsp_err_taken(err_taken[2*p]),
        .o_dat_err_valid(err_valid[2*p+1]),
        .o_dat_err      (err[2*p+1]),
        .i_dat_err_taken(err_taken[2*p+1]),
        .o_busy         (busy[p]),
        .o_cg_en        (o_cg_en[p])
    );
  end

  assign o_busy = (|busy) || rd_valid_r || wr_valid_r || dec_valid_r;

  // ---------------------------------------------------------------------------
  // Far data atomics
  // ---------------------------------------------------------------------------

  // A requester is flagged while a far atomic that returns data is on the
  // tracker's write register, in the write register here or in a slot. The
  // flag is a cycle late, which the tracker covers by holding the
  // requester's next data atomic for a cycle after it picks one.
  function automatic logic [NUM_RN-1:0] amo_data_of(input logic valid, input kh_mem_wr_t wr);
    logic [NUM_RN-1:0] flags;
    for (int n = 0; n < NUM_RN; n++) begin
      flags[n] = valid && kh_mem_wr_amo_data(wr) && (wr.port == RN_W'(n));
    end
    return flags;
  endfunction

  logic [NUM_RN-1:0] amo_now;
  logic [NUM_RN-1:0] amo_busy_r;
  logic              amo_cg_en;
  logic              amo_gclk;

  always_comb begin
    amo_now = amo_data_of(i_wr_valid, i_wr) | amo_data_of(wr_valid_r, wr_r);
    for (int p = 0; p < NUM_SNF; p++) amo_now = amo_now | amo_rn[p];
  end

  // A slot takes its atomic from the write register, so a flag can only rise
  // while the request gate is open, and it falls while a flag is up
  assign amo_cg_en = req_cg_en || (amo_busy_r != '0);

  kh_clkgate u_amo_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (amo_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (amo_gclk)
  );

  always_ff @(posedge amo_gclk) begin
    if (!i_rst_n) amo_busy_r <= '0;
    else amo_busy_r <= amo_now;
  end

  assign o_amo_busy = amo_busy_r;

  // ---------------------------------------------------------------------------
  // Error report
  // ---------------------------------------------------------------------------

  logic [ERR_W-1:0] err_pick;
  logic             err_gclk;

  // Both ports share this arbiter, so it has a gate of its own. Its pointer
  // moves only while a report is held, and every report is held in a flop.
  assign o_cg_en_shared = (err_valid != '0);

  kh_clkgate u_err_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (o_cg_en_shared),
      .i_test_en(1'b0),
      .o_gclk   (err_gclk)
  );

  kh_rr_arb #(
      .N(NUM_ERR)
  ) u_err_arb (
      .i_clk    (err_gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (err_valid),
      .i_advance(1'b1),
      .o_gnt    (err_taken),
      .o_gnt_idx(err_pick)
  );

  assign o_err_valid = |err_valid;
  assign o_err       = err[err_pick];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid && !o_rd_ready |=> i_rd_valid && $stable(
      i_rd
  ));
  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && !o_wr_ready |=> i_wr_valid && $stable(
      i_wr
  ));
  a_wr_ready_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_ready == wr_load);
  a_rd_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> i_rd.mode inside {RD_SPEC, RD_DMT, RD_BUF});
  a_dec_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_valid_r |-> $onehot(
      {rd_dec_hit, dec_hit}
  ));
  a_sent_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sent_to_sn |-> $onehot(sent_hit));
  a_cg_hold_err_arb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (err_valid != '0) |-> o_cg_en_shared)
  else $error("memory error arbiter moves with its clock enable low");
  // Request registers: valids and write ready, then the payloads by their
  // load condition
  a_cg_hold_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_ready && (i_rd_valid != rd_valid_r)) || (wr_load && (i_wr_valid != wr_valid_r))
    || (wr_load_nxt != wr_ready_r) || (i_dec_valid != dec_valid_r) |-> req_cg_en)
  else $error("memory request valid bits change with their clock enable low");
  a_cg_hold_request_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_ready && i_rd_valid) || rd_dec_hit || (wr_load && i_wr_valid) || i_dec_valid
    |-> req_cg_en)
  else $error("memory request payload loaded with its clock enable low");
  a_amo_busy_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> o_amo_busy == $past(amo_now))
  else $error("far data atomic flags differ from the registers and slots of the last cycle");
  a_cg_hold_amo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (amo_now != amo_busy_r) |-> amo_cg_en)
  else $error("far data atomic flags change with their clock enable low");
  a_slot_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((rd_wanted & rd_take) | (wr_wanted & wr_take)) == '0);
  a_take_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rd_take) && $onehot0(wr_take));
`endif

endmodule
