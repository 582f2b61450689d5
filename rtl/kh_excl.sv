// =============================================================================
// kh_excl.sv  Exclusive monitors of the RN-F logical processors
// =============================================================================

module kh_excl
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic          i_req_valid,
    input  kh_excl_req_t  i_req,
    input  logic          i_req_set,
    output logic          o_done_valid,
    output kh_excl_done_t o_done,

    input  kh_rnf_vec_t i_connected,
    output logic        o_any_valid,

    output logic o_cg_en
);

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------

  logic         req_valid_r;
  kh_excl_req_t req_r;
  kh_rnf_vec_t  connected_r;
  logic         gclk;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      connected_r <= '0;
    end else begin
      req_valid_r <= i_req_valid;
      connected_r <= i_connected;
    end
  end

  // The request register has a gate of its own, opened by the request
  // valid, which leaves the tracker early. The request itself arrives late
  // from the monitor arbiter's select, so it meets no load mux here.
  logic req_gclk;

  kh_clkgate u_req_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_req_valid),
      .i_test_en(1'b0),
      .o_gclk   (req_gclk)
  );

  always_ff @(posedge req_gclk) begin
    req_r <= i_req;
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  // Every monitor is compared with the registered request line in one stage,
  // and the result is registered into the monitors and the done flop. There
  // is no other path through the compares.
  logic     [NUM_EXCL_MON-1:0] mon_valid_r;
  logic     [NUM_EXCL_MON-1:0] mon_valid_nxt;
  kh_line_t                    mon_line_r    [NUM_EXCL_MON];
  logic     [NUM_EXCL_MON-1:0] match;
  logic     [NUM_EXCL_MON-1:0] own;
  kh_rnf_vec_t                 leaving;
  logic     [NUM_EXCL_MON-1:0] departed;
  logic                        pass;
  logic                        set;

  // A node leaves in the first cycle in which it is no longer connected
  assign leaving = connected_r & ~i_connected;

  always_comb begin
    own = '0;
    own[req_r.monitor] = 1'b1;
    for (int m = 0; m < NUM_EXCL_MON; m++) begin
      match[m]    = mon_valid_r[m] && (mon_line_r[m] == req_r.line);
      departed[m] = leaving[m>>LPID_W];
    end
  end

  // A store decided in the cycle of its node's clear sees the cleared monitor
  assign pass = req_valid_r && (req_r.op == EXCL_STORE) && match[req_r.monitor] &&
                !departed[req_r.monitor];
  assign set  = req_valid_r && (req_r.op == EXCL_SET);

  // The clear of a leaving node comes ahead of the update decided in the
  // same cycle, so a set decided then stands
  always_comb begin
    mon_valid_nxt = mon_valid_r & ~departed;
    if (set) mon_valid_nxt = mon_valid_nxt | own;
    if (pass) mon_valid_nxt = mon_valid_nxt & ~(match & ~own);
    if (req_valid_r && (req_r.op == EXCL_CLEAR)) mon_valid_nxt = mon_valid_nxt & ~match;
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      mon_valid_r <= '0;
    end else begin
      mon_valid_r <= mon_valid_nxt;
    end
  end

  // Lines are written only with their valid bit, so they need no reset
  always_ff @(posedge gclk) begin
    for (int m = 0; m < NUM_EXCL_MON; m++) begin
      if (set && own[m]) mon_line_r[m] <= req_r.line;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  logic          done_valid_r;
  kh_excl_done_t done_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
      done_r       <= '0;
    end else begin
      done_valid_r <= req_valid_r;
      if (req_valid_r) begin
        done_r.ctx  <= req_r.ctx;
        done_r.pass <= pass;
      end
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done       = done_r;

  // ---------------------------------------------------------------------------
  // Any monitor set
  // ---------------------------------------------------------------------------

  // Registered from the next monitor state and the incoming set, to keep
  // the request decode of this unit off the tracker's clear skip and monitor
  // arbiter. The flag still covers a set waiting in the request register,
  // which a clear must not skip. The incoming set is decoded by the tracker
  // ahead of its payload select (i_req_set), because the select arrives late.
  logic any_nxt;
  logic any_r;

  assign any_nxt = (mon_valid_nxt != '0) || i_req_set;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      any_r <= 1'b0;
    end else begin
      any_r <= any_nxt;
    end
  end

  assign o_any_valid = any_r;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  // Monitors change only on a registered request or in the cycle in which a
  // node leaves, so the enable needs none of the line compares
  assign o_cg_en = i_req_valid || req_valid_r || done_valid_r || (i_connected != connected_r);

  kh_clkgate u_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (o_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_done_follows_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid_r |=> o_done_valid);
  a_done_only_for_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> $past(req_valid_r));
  a_store_passes_on_own_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass |-> mon_valid_r[req_r.monitor] && (mon_line_r[req_r.monitor] == req_r.line));
  a_leaving_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    leaving != '0 |=> (mon_valid_r & $past(departed & ~(set ? own : '0))) == '0);
  a_leaving_set_stands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    set && departed[req_r.monitor] |=> mon_valid_r[$past(req_r.monitor)]);
  a_only_leaving_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !req_valid_r |=> mon_valid_r == ($past(mon_valid_r) & ~$past(departed)));
  a_passing_store_alone_on_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass |=> (mon_valid_r & $past(match)) == $past(own));
  a_cg_hold_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_req_valid || req_valid_r || (i_connected != connected_r)) |-> o_cg_en)
  else $error("exclusive monitor request stage changes with its clock enable low");
  a_cg_hold_monitors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((mon_valid_nxt != mon_valid_r) || set) |-> o_cg_en)
  else $error("exclusive monitors change with their clock enable low");
  a_cg_hold_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (any_nxt != any_r) |-> o_cg_en)
  else $error("exclusive monitor any flag changes with its clock enable low");
  a_req_set_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_set == (i_req_valid && (i_req.op == EXCL_SET)))
  else $error("exclusive monitor set flag differs from the request");
  a_any_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_any_valid == ((mon_valid_r != '0) || set));
  // Loads exactly with a request. Case equality, because the register is
  // unknown until the first request.
  a_cg_hold_request_reg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    1'b1 |=> req_r === $past(i_req_valid ? i_req : req_r))
  else $error("exclusive monitor request register does not follow its request valid");
  a_cg_hold_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (req_valid_r || done_valid_r) |-> o_cg_en)
  else $error("exclusive monitor result changes with its clock enable low");
  c_store_passes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pass);
  c_store_fails :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid_r && req_r.op == EXCL_STORE && !pass);
`endif

endmodule
