// =============================================================================
// kh_fv_link_rx.sv  Formal harness of a receive link and two channels
// =============================================================================

module kh_fv_link_rx #(
    parameter string PROPERTY = "all",
    parameter int    DEPTH    = kh_pkg::LINK_CREDITS
) (
    input logic i_clk,
    input logic i_req_change,
    input logic i_hold,
    input logic [1:0] i_send,
    input logic [1:0] i_flit,
    input logic i_ready,
    input logic i_drop,
    input logic i_watch
);

  import kh_pkg::*;

  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int EVENT_DEPTH = LINK_CREDITS;
  localparam int HELD_W = $clog2(((DEPTH > EVENT_DEPTH) ? DEPTH : EVENT_DEPTH) + 1);
  localparam int WIDTH = 2;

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
  // Transmitting partner
  // ---------------------------------------------------------------------------

  // The partner raises its request only in STOP and drops it only in RUN,
  // sends a flit only on a credit it holds, and returns every held credit
  // in DEACTIVATE
  logic                  req_r;
  logic                  ack;
  logic                  run;
  logic [1:0]            crd_clear;
  logic [1:0][HELD_W-1:0] held_r;
  logic [1:0]            lcrdv;
  logic [1:0]            flitv;
  logic                  partner_run;
  logic                  partner_deact;

  assign partner_run   = req_r && ack;
  assign partner_deact = !req_r && ack;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      req_r <= 1'b0;
    end else if (i_req_change && (req_r == ack)) begin
      req_r <= !req_r;
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      flitv[c] = (held_r[c] != '0) && ((partner_run && i_send[c]) || partner_deact);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      if (!rst_n) held_r[c] <= '0;
      else held_r[c] <= held_r[c] + HELD_W'(lcrdv[c]) - HELD_W'(flitv[c]);
    end
  end

  // ---------------------------------------------------------------------------
  // Design: the link state machine, a buffered channel and an event channel
  // ---------------------------------------------------------------------------

  logic                            ctl_busy;
  logic                            stopped;
  kh_link_state_e                  state;
  logic           [1:0]            chan_busy;
  logic           [1:0]            push;
  logic           [1:0]            no_credit;
  logic           [1:0]            valid;
  logic           [1:0][WIDTH-1:0] flit_out;
  logic                            cg_en;

  // The enable holds exactly the terms the link takes from one port
  assign cg_en = ctl_busy || (chan_busy != '0) || (flitv != '0) || (lcrdv != '0);

  kh_link_rx_ctl #(
      .CHANNELS(2)
  ) u_ctl (
      .i_clk      (i_clk),
      .i_gclk     (i_clk),
      .i_cg_en    (cg_en),
      .i_rst_n    (rst_n),
      .i_req      (req_r),
      .i_hold     (i_hold),
      .i_crd_clear(crd_clear),
      .o_ack      (ack),
      .o_run      (run),
      .o_state    (state),
      .o_stopped  (stopped),
      .o_busy     (ctl_busy)
  );

  // The upper flit bit stands for the ingress bits, read from the register
  // that holds those of the older slot
  kh_link_rx_chan #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .HEAD_PAIR(1'b1),
      .TAG_W    (1)
  ) u_fifo_chan (
      .i_clk        (i_clk),
      .i_gclk       (i_clk),
      .i_cg_en      (cg_en),
      .i_rst_n      (rst_n),
      .i_run        (run),
      .i_flitv      (flitv[0]),
      .i_flit       (i_flit),
      .i_lcrd_return(partner_deact),
      .i_drop       (i_drop),
      .o_lcrdv      (lcrdv[0]),
      .o_valid      (valid[0]),
      .o_flit       (flit_out[0]),
      .i_ready      (i_ready),
      .o_push       (push[0]),
      .o_no_credit  (no_credit[0]),
      .o_crd_clear  (crd_clear[0]),
      .o_busy       (chan_busy[0])
  );

  kh_link_rx_chan #(
      .WIDTH(WIDTH),
      .DEPTH(EVENT_DEPTH),
      .EVENT(1'b1)
  ) u_event_chan (
      .i_clk        (i_clk),
      .i_gclk       (i_clk),
      .i_cg_en      (cg_en),
      .i_rst_n      (rst_n),
      .i_run        (run),
      .i_flitv      (flitv[1]),
      .i_flit       (i_flit),
      .i_lcrd_return(partner_deact),
      .i_drop       (1'b0),
      .o_lcrdv      (lcrdv[1]),
      .o_valid      (valid[1]),
      .o_flit       (flit_out[1]),
      .i_ready      (1'b1),
      .o_push       (push[1]),
      .o_no_credit  (no_credit[1]),
      .o_crd_clear  (crd_clear[1]),
      .o_busy       (chan_busy[1])
  );

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------

  logic req_q;
  logic ack_q;
  logic hold_q;
  logic clear_q;
  logic run_q;

  always_ff @(posedge i_clk) begin
    req_q   <= req_r;
    ack_q   <= ack;
    hold_q  <= i_hold;
    clear_q <= (crd_clear == '1);
    run_q   <= run;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Four-phase handshake: the acknowledge follows the request and answers
  // within a cycle when allowed. A credit can still leave in the first
  // DEACTIVATE cycle, so the acknowledge falls only after RUN has ended.
  if (PROPERTY == "all" || PROPERTY == "handshake") begin : g_handshake
    always_ff @(posedge i_clk) begin
      if (rst_n && !init_q) begin
        if (ack && !ack_q) assert (req_q);
        if (!ack && ack_q) assert (!req_q);
        if (req_q && !ack_q && !hold_q) assert (ack);
        if (!req_q && ack_q && clear_q && !run_q) assert (!ack);
        assert (run == (req_q && ack_q));
        assert (stopped == (!req_r && !ack && (crd_clear == '1)));
      end
    end
  end

  // The acknowledge falls only once every credit is back, so the partner
  // holds none in STOP
  if (PROPERTY == "all" || PROPERTY == "stop_clear") begin : g_stop_clear
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        if (!ack && !req_r) assert ((held_r == '0) && (crd_clear == '1));
      end
    end
  end

  // Credits out plus flits buffered never exceed the buffer, and a credit is
  // granted only in RUN
  if (PROPERTY == "all" || PROPERTY == "credit_bound") begin : g_credit_bound
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert ((int'(u_fifo_chan.crd_out_r) + int'(u_fifo_chan.occupancy)) <= DEPTH);
        assert (int'(u_event_chan.crd_out_r) <= EVENT_DEPTH);
        for (int c = 0; c < 2; c++) begin
          if (lcrdv[c]) assert (run);
        end
      end
    end
  end

  // Every credit granted is held by the partner or has come back, and every
  // flit sent on a credit is taken
  if (PROPERTY == "all" || PROPERTY == "credit_return") begin : g_credit_return
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert (HELD_W'(u_fifo_chan.crd_out_r) == held_r[0]);
        assert (HELD_W'(u_event_chan.crd_out_r) == held_r[1]);
        assert (no_credit == '0);
        for (int c = 0; c < 2; c++) begin
          if (flitv[c] && !partner_deact && !((c == 0) && i_drop)) assert (push[c]);
        end
      end
    end
  end

  // No register of the state machine or of a channel changes while the
  // clock enable is low
  if (PROPERTY == "all" || PROPERTY == "cg_hold") begin : g_cg_hold
    always_ff @(posedge i_clk) begin
      if (rst_n && !cg_en) begin
        assert (u_ctl.ack_nxt == u_ctl.ack_r);
        assert (u_ctl.run_nxt == u_ctl.run_r);
        assert (u_fifo_chan.crd_out_nxt == u_fifo_chan.crd_out_r);
        assert (u_fifo_chan.offer_nxt == u_fifo_chan.offer_r);
        assert (!push[0] && !(i_ready && valid[0]));
        assert (u_fifo_chan.g_pair.slot_valid_nxt == u_fifo_chan.g_pair.slot_valid_r);
        assert (u_fifo_chan.g_pair.older_nxt == u_fifo_chan.g_pair.older_r);
        assert (u_fifo_chan.g_pair.head_tag_nxt == u_fifo_chan.g_pair.head_tag_r);
        assert (u_fifo_chan.g_pair.ring_count_nxt == u_fifo_chan.g_pair.ring_count_r);
        assert (!u_fifo_chan.g_pair.fill && !u_fifo_chan.g_pair.ring_push);
        assert (u_event_chan.crd_out_nxt == u_event_chan.crd_out_r);
        assert (u_event_chan.offer_nxt == u_event_chan.offer_r);
        assert (push[1] == valid[1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watched flit
  // ---------------------------------------------------------------------------

  // The solver picks one flit as it is taken. The flits ahead of it are
  // counted down as they leave, and it must be the head when none is left.
  logic             pop;
  logic             watch_r;
  logic [WIDTH-1:0] watch_flit_r;
  logic [CNT_W-1:0] ahead_r;

  assign pop = i_ready && valid[0];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_r <= 1'b0;
      ahead_r <= '0;
    end else if (!watch_r) begin
      if (push[0] && i_watch) begin
        watch_r      <= 1'b1;
        watch_flit_r <= i_flit;
        ahead_r      <= u_fifo_chan.occupancy - CNT_W'(pop);
      end
    end else if (pop) begin
      if (ahead_r == '0) watch_r <= 1'b0;
      else ahead_r <= ahead_r - 1'b1;
    end
  end

  // Every flit taken on a credit is held until it leaves, and leaves once,
  // in arrival order
  if (PROPERTY == "all" || PROPERTY == "order") begin : g_order
    always_ff @(posedge i_clk) begin
      if (rst_n && watch_r) begin
        assert (u_fifo_chan.occupancy > ahead_r);
        if (ahead_r == '0) assert (valid[0] && (flit_out[0] == watch_flit_r));
      end
    end
  end

  // Any valid slot implies a valid older slot, and so does a flit in the
  // ring. The held ingress bits are those of the older slot, and the count
  // covers the slots and the ring.
  if (PROPERTY == "all" || PROPERTY == "invariants") begin : g_invariants
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        if (u_fifo_chan.g_pair.slot_valid_r != '0) begin
          assert (u_fifo_chan.g_pair.slot_valid_r[u_fifo_chan.g_pair.older_r]);
        end
        if (u_fifo_chan.g_pair.ring_count_r != '0) begin
          assert (u_fifo_chan.g_pair.slot_valid_r[u_fifo_chan.g_pair.older_r]);
        end
        if (u_fifo_chan.g_pair.slot_valid_r != '0) begin
          assert (u_fifo_chan.g_pair.head_tag_r ==
                  u_fifo_chan.g_pair.slot_r[u_fifo_chan.g_pair.older_r][WIDTH-1]);
        end
        assert (u_fifo_chan.g_pair.count_r ==
                CNT_W'(u_fifo_chan.g_pair.slot_valid_r[0]) +
                CNT_W'(u_fifo_chan.g_pair.slot_valid_r[1]) +
                CNT_W'(u_fifo_chan.g_pair.ring_count_r));
      end
    end
  end

endmodule
