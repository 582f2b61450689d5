// =============================================================================
// kh_fv_snp.sv  Formal harness of the snoop unit's response counting
// =============================================================================

module kh_fv_snp #(
    parameter string PROPERTY = "all"
) (
    input logic                                       i_clk,
    input logic                                       i_req_valid,
    input kh_pkg::kh_snp_req_t                        i_req,
    input logic                 [kh_pkg::NUM_RNF-1:0] i_snp_ready,
    input logic                 [kh_pkg::NUM_RNF-1:0] i_rsp_valid,
    input kh_pkg::kh_rsp_flit_t [kh_pkg::NUM_RNF-1:0] i_rsp_flit,
    input logic                                       i_dat_evt_valid,
    input kh_pkg::kh_dat_evt_t                        i_dat_evt
);

  import kh_pkg::*;

  localparam int WAIT_W = $clog2(NUM_CTX + 3);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  logic init_r = 1'b1;
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    init_q <= init_r;
  end
  assign rst_n = !init_r;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic                       req_ready;
  logic         [NUM_RNF-1:0] snp_valid;
  kh_snp_flit_t [NUM_RNF-1:0] snp_flit;
  logic         [ NUM_RN-1:0] rsp_valid;
  kh_rsp_flit_t [ NUM_RN-1:0] rsp_flit;
  logic                       done_valid;
  kh_snp_done_t               done;
  logic         [NUM_RNF-1:0] outstanding;
  logic                       busy;
  logic                       cg_en;
  logic                       err_valid;
  kh_err_evt_t                err;

  // RN-I ports are never snooped and send no snoop response
  assign rsp_valid = {{(NUM_RN - NUM_RNF) {1'b0}}, i_rsp_valid};
  always_comb begin
    rsp_flit = '0;
    for (int n = 0; n < NUM_RNF; n++) rsp_flit[n] = i_rsp_flit[n];
  end

  kh_snp #(
      .QUEUE_DEPTH(2)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_pending      ('0),
      .i_req_valid    (i_req_valid),
      .i_req          (i_req),
      .o_req_ready    (req_ready),
      .o_snp_valid    (snp_valid),
      .o_snp_flit     (snp_flit),
      .i_snp_ready    (i_snp_ready),
      .i_rsp_valid    (rsp_valid),
      .i_rsp_flit     (rsp_flit),
      .i_dat_evt_valid(i_dat_evt_valid),
      .i_dat_evt      (i_dat_evt),
      .o_done_valid   (done_valid),
      .o_done         (done),
      .o_outstanding  (outstanding),
      .o_busy         (busy),
      .o_cg_en        (cg_en),
      .o_err_valid    (err_valid),
      .o_err          (err)
  );

  // ---------------------------------------------------------------------------
  // Groups as the tracker and the RN-F nodes see them
  // ---------------------------------------------------------------------------

  // A group opens when its request is taken. Each target owes one answer once
  // its snoop has left: a SnpResp, or two data beats with both DataIDs.
  logic                            accept;
  logic [NUM_CTX-1:0]              open_r;
  logic [NUM_CTX-1:0][NUM_RNF-1:0] unsent_r;
  logic [NUM_CTX-1:0][NUM_RNF-1:0] owed_r;
  logic [NUM_CTX-1:0][NUM_RNF-1:0] half_r;
  logic [NUM_CTX-1:0][NUM_RNF-1:0] half_id_r;
  logic [NUM_CTX-1:0][NUM_RNF-1:0] sent;
  logic [NUM_CTX-1:0][NUM_RNF-1:0] answered;
  logic [NUM_CTX-1:0][NUM_RNF-1:0] first_beat;
  logic [NUM_CTX-1:0]              done_hit;
  logic [  RNF_W-1:0]              dat_node;

  assign accept   = i_req_valid && req_ready;
  assign dat_node = i_dat_evt.port[RNF_W-1:0];

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      done_hit[c] = done_valid && (int'(done.ctx) == c);
      for (int n = 0; n < NUM_RNF; n++) begin
        sent[c][n] = snp_valid[n] && i_snp_ready[n] && (int'(snp_flit[n].txn_id) == c);
        first_beat[c][n] = i_dat_evt_valid && (int'(i_dat_evt.ctx) == c) &&
                           (int'(dat_node) == n) && !half_r[c][n];
        answered[c][n] = (i_rsp_valid[n] && (int'(i_rsp_flit[n].txn_id) == c)) ||
                         (i_dat_evt_valid && (int'(i_dat_evt.ctx) == c) &&
                          (int'(dat_node) == n) && half_r[c][n]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      open_r    <= '0;
      unsent_r  <= '0;
      owed_r    <= '0;
      half_r    <= '0;
      half_id_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (accept && (int'(i_req.ctx) == c)) begin
          open_r[c]   <= 1'b1;
          unsent_r[c] <= i_req.targets;
        end else begin
          if (done_hit[c]) open_r[c] <= 1'b0;
          unsent_r[c] <= unsent_r[c] & ~sent[c];
        end
        owed_r[c] <= (owed_r[c] | sent[c]) & ~answered[c];
        half_r[c] <= (half_r[c] | first_beat[c]) & ~answered[c];
        for (int n = 0; n < NUM_RNF; n++) begin
          if (first_beat[c][n]) half_id_r[c][n] <= i_dat_evt.data_id;
        end
      end
    end
  end

  // Requests are held until taken, name a closed group and snoop only RN-F
  // nodes. Every answer belongs to a snoop that has left, and a node answers
  // on one channel.
  logic        req_stalled_q;
  kh_snp_req_t req_q;

  always_ff @(posedge i_clk) begin
    req_stalled_q <= rst_n && i_req_valid && !req_ready;
    req_q         <= i_req;
  end

  always_comb begin
    if (rst_n) begin
      if (req_stalled_q) assume (i_req_valid && (i_req == req_q));
      if (i_req_valid) begin
        assume (int'(i_req.ctx) < NUM_CTX);
        assume (!open_r[i_req.ctx] || done_hit[i_req.ctx]);
        assume (!kh_is_fwd_snoop(i_req.opcode));
      end
      for (int n = 0; n < NUM_RNF; n++) begin
        if (i_rsp_valid[n]) begin
          assume (i_rsp_flit[n].opcode == RSP_SNP_RESP);
          assume (int'(i_rsp_flit[n].txn_id) < NUM_CTX);
          assume (owed_r[i_rsp_flit[n].txn_id][n] && !half_r[i_rsp_flit[n].txn_id][n]);
        end
      end
      if (i_dat_evt_valid) begin
        assume (i_dat_evt.opcode == DAT_SNP_RESP_DATA);
        assume (int'(i_dat_evt.port) < NUM_RNF);
        assume (int'(i_dat_evt.ctx) < NUM_CTX);
        assume (owed_r[i_dat_evt.ctx][dat_node]);
        assume (!i_rsp_valid[dat_node] || (i_rsp_flit[dat_node].txn_id != TXN_ID_W'(i_dat_evt.ctx)));
        if (half_r[i_dat_evt.ctx][dat_node]) begin
          assume (i_dat_evt.data_id != half_id_r[i_dat_evt.ctx][dat_node]);
        end
      end
    end
  end

  // Cycles a group waits with every answer in
  logic [NUM_CTX-1:0][WAIT_W-1:0] ready_wait_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!rst_n || !open_r[c] || (unsent_r[c] != '0) || (owed_r[c] != '0) || done_hit[c]) begin
        ready_wait_r[c] <= '0;
      end else if (ready_wait_r[c] != WAIT_W'(NUM_CTX + 2)) begin
        ready_wait_r[c] <= ready_wait_r[c] + 1'b1;
      end
    end
  end

  logic overdue;

  always_comb begin
    overdue = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ready_wait_r[c] == WAIT_W'(NUM_CTX + 2)) overdue = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // A group ends once, after every target has answered
  if (PROPERTY == "all" || PROPERTY == "done_once") begin : g_done_once
    always_ff @(posedge i_clk) begin
      if (rst_n && done_valid) begin
        assert (int'(done.ctx) < NUM_CTX);
        assert (open_r[done.ctx]);
        assert ((unsent_r[done.ctx] == '0) && (owed_r[done.ctx] == '0));
      end
    end
  end

  // A group with every answer in is reported within one round of the
  // completion arbiter, and two cycles more for the finished and report
  // registers
  if (PROPERTY == "all" || PROPERTY == "done_bound") begin : g_done_bound
    always_ff @(posedge i_clk) begin
      if (rst_n) assert (!overdue);
    end
  end

  // No gated register changes while the unit's clock enable is low
  if (PROPERTY == "all" || PROPERTY == "cg_hold") begin : g_cg_hold
    always_ff @(posedge i_clk) begin
      if (rst_n && !cg_en) begin
        assert ((u_dut.queue_push == '0) && (u_dut.queue_pop == '0));
        assert (u_dut.active_nxt == u_dut.active_r);
        assert (u_dut.queued_nxt == u_dut.queued_r);
        assert (u_dut.waiting_nxt == u_dut.waiting_r);
        assert (u_dut.half_nxt == u_dut.half_r);
        assert (u_dut.got_data_nxt == u_dut.got_data_r);
        assert (u_dut.pass_dirty_nxt == u_dut.pass_dirty_r);
        assert (u_dut.kept_copy_nxt == u_dut.kept_copy_r);
        assert (u_dut.fwded_nxt == u_dut.fwded_r);
        assert (u_dut.resp_err_nxt == u_dut.resp_err_r);
        assert (u_dut.dat_first == '0);
        assert (!u_dut.done_valid_nxt && !u_dut.done_valid_r);
        assert ((u_dut.finished & ~u_dut.done_gnt) == u_dut.finished_r);
        assert ((u_dut.stray_new == '0) && (u_dut.stray_pend_r == '0) && !u_dut.err_valid_r);
      end
    end
  end

endmodule
