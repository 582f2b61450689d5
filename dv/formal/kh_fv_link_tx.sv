// =============================================================================
// kh_fv_link_tx.sv  Formal harness of a transmit link and its channel
// =============================================================================

module kh_fv_link_tx #(
    parameter string PROPERTY = "all"
) (
    input logic i_clk,
    input logic i_stop,
    input logic i_ack_change,
    input logic i_grant,
    input logic i_valid
);

  import kh_pkg::*;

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
  // Receiving partner
  // ---------------------------------------------------------------------------

  // The partner acknowledges an activation when it likes, grants credits
  // only in RUN and up to the channel's maximum, and drops its acknowledge
  // only once every credit it granted has come back
  logic             req;
  logic             ack_r;
  logic [CRD_W-1:0] granted_r;
  logic             lcrdv;
  logic             flitv;

  assign lcrdv = i_grant && req && ack_r && (granted_r != CRD_W'(LINK_CREDITS_MAX));

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ack_r     <= 1'b0;
      granted_r <= '0;
    end else begin
      if (i_ack_change && req && !ack_r) ack_r <= 1'b1;
      if (i_ack_change && !req && ack_r && (granted_r == '0)) ack_r <= 1'b0;
      granted_r <= granted_r + CRD_W'(lcrdv) - CRD_W'(flitv);
    end
  end

  // A waiting flit stays offered until it is sent
  logic valid;
  logic valid_q;
  logic ready;
  logic ready_q;

  always_ff @(posedge i_clk) begin
    valid_q <= valid;
    ready_q <= ready;
  end
  assign valid = i_valid || (rst_n && !init_q && valid_q && !ready_q);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  kh_link_state_e state;
  logic           ctl_busy;
  logic           chan_busy;
  logic           crd_return;
  logic           crd_clear;
  logic           cg_en;

  // The enable holds exactly the terms the link takes from one port
  assign cg_en = ctl_busy || chan_busy || crd_return || lcrdv || valid;

  kh_link_tx_ctl u_ctl (
      .i_clk  (i_clk),
      .i_gclk (i_clk),
      .i_cg_en(cg_en),
      .i_rst_n(rst_n),
      .i_stop (i_stop),
      .i_ack  (ack_r),
      .o_req  (req),
      .o_state(state),
      .o_busy (ctl_busy)
  );

  kh_link_tx_chan u_chan (
      .i_clk      (i_clk),
      .i_gclk     (i_clk),
      .i_cg_en    (cg_en),
      .i_rst_n    (rst_n),
      .i_state    (state),
      .i_lcrdv    (lcrdv),
      .i_valid    (valid),
      .o_ready    (ready),
      .o_flitv    (flitv),
      .o_return   (crd_return),
      .o_crd_clear(crd_clear),
      .o_busy     (chan_busy)
  );

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------

  logic req_q;
  logic ack_q;
  logic stop_q;

  always_ff @(posedge i_clk) begin
    req_q  <= req;
    ack_q  <= ack_r;
    stop_q <= i_stop;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Four-phase handshake: the request changes only once the acknowledge has
  // followed it, and the state names the pair
  if (PROPERTY == "all" || PROPERTY == "handshake") begin : g_handshake
    always_ff @(posedge i_clk) begin
      if (rst_n && !init_q) begin
        if (req != req_q) assert (req_q == ack_q);
        if (req && !req_q) assert (!stop_q);
        if (!req_q && !ack_q && !stop_q) assert (req);
        if (req_q && ack_q && stop_q) assert (!req);
        case ({
          req, ack_r
        })
          2'b00:   assert (state == LINK_STOP);
          2'b10:   assert (state == LINK_ACTIVATE);
          2'b11:   assert (state == LINK_RUN);
          default: assert (state == LINK_DEACTIVATE);
        endcase
      end
    end
  end

  // The credit count equals the credits the partner granted and has not
  // seen back, and a flit leaves only on a credit
  if (PROPERTY == "all" || PROPERTY == "credit_count") begin : g_credit_count
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert (u_chan.crd_r == granted_r);
        assert (u_chan.crd_r <= CRD_W'(LINK_CREDITS_MAX));
        if (flitv) assert (!crd_clear);
        if (flitv && !crd_return) assert (state == LINK_RUN);
        if (crd_return) assert (state != LINK_RUN);
      end
    end
  end

  // Every held credit goes back, one a cycle, once DEACTIVATE is seen
  if (PROPERTY == "all" || PROPERTY == "credit_return") begin : g_credit_return
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        if ((state == LINK_DEACTIVATE) && (u_chan.state_r == LINK_DEACTIVATE) && !crd_clear)
          assert (crd_return && flitv);
        if (state == LINK_STOP) assert (crd_clear);
      end
    end
  end

  // No register changes while the clock enable is low
  if (PROPERTY == "all" || PROPERTY == "cg_hold") begin : g_cg_hold
    always_ff @(posedge i_clk) begin
      if (rst_n && !cg_en) begin
        assert (u_ctl.req_nxt == u_ctl.req_r);
        assert (u_chan.crd_nxt == u_chan.crd_r);
        assert (state == u_chan.state_r);
      end
    end
  end

endmodule
