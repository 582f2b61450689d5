// =============================================================================
// kh_fv_link_tx.sv  Formal harness of a transmit link and its channel
// =============================================================================

module kh_fv_link_tx #(
    parameter string PROPERTY = "all",
    parameter bit    RESERVE  = 1'b0
) (
    input logic                          i_clk,
    input logic                          i_stop,
    input logic                          i_ack_change,
    input logic                          i_grant,
    input logic                          i_valid,
    input logic                          i_take,
    input logic                          i_push,
    input logic [kh_pkg::CRD_BACK_W-1:0] i_back,
    input logic                          i_other,
    input logic                          i_pick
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
  logic             crd_return;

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
  logic plain_valid;

  always_ff @(posedge i_clk) begin
    valid_q <= valid;
    ready_q <= ready;
  end
  assign plain_valid = i_valid || (rst_n && !init_q && valid_q && !ready_q);

  // ---------------------------------------------------------------------------
  // Line buffers, tracker and merge of a reserved channel
  // ---------------------------------------------------------------------------

  // The tracker takes only on the room flag of one or two cycles before,
  // and at most once in three cycles. The line buffers owe BEATS beats per take,
  // move owed beats into the merge FIFO and hand back beats still owed. The
  // merge offers line-buffer data whenever it holds some, and other data
  // only on the channel's flag, picking either when both wait.
  localparam int OWED_W = CRD_W + 1;

  logic                  room;
  logic                  unreserved_ok;
  logic                  room_d1;
  logic                  room_d2;
  logic                  take;
  logic                  take_d1;
  logic                  take_d2;
  logic [    OWED_W-1:0] owed_r;
  logic [           1:0] fifo_r;
  logic                  push;
  logic [CRD_BACK_W-1:0] back;
  logic                  reserved_wait;
  logic                  other_ready;
  logic                  reserved;
  logic                  popped;

  assign take = RESERVE && rst_n && i_take && (room_d1 || room_d2) && !take_d1 && !take_d2;
  assign push = i_push && (owed_r != '0) && (fifo_r != 2'(BEATS));
  assign back = ((OWED_W'(i_back) + OWED_W'(push) <= owed_r) && (int'(i_back) <= BEATS)) ?
                i_back : '0;

  assign reserved_wait = (fifo_r != '0);
  assign other_ready   = i_other && unreserved_ok;
  assign reserved      = reserved_wait && (!other_ready || i_pick);
  assign valid         = RESERVE ? (reserved_wait || other_ready) : plain_valid;
  assign popped        = flitv && !crd_return && reserved;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      room_d1 <= 1'b0;
      room_d2 <= 1'b0;
      take_d1 <= 1'b0;
      take_d2 <= 1'b0;
      owed_r  <= '0;
      fifo_r  <= '0;
    end else begin
      room_d1 <= room;
      room_d2 <= room_d1;
      take_d1 <= take;
      take_d2 <= take_d1;
      owed_r  <= owed_r + (take ? OWED_W'(BEATS) : '0) - OWED_W'(push) - OWED_W'(back);
      fifo_r  <= fifo_r + 2'(push) - 2'(popped);
    end
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  kh_link_state_e state;
  logic           ctl_busy;
  logic           chan_busy;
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

  kh_link_tx_chan #(
      .RESERVE(RESERVE)
  ) u_chan (
      .i_clk            (i_clk),
      .i_gclk           (i_clk),
      .i_cg_en          (cg_en),
      .i_rst_n          (rst_n),
      .i_state          (state),
      .i_lcrdv          (lcrdv),
      .i_valid          (valid),
      .o_ready          (ready),
      .o_flitv          (flitv),
      .o_return         (crd_return),
      .o_crd_clear      (crd_clear),
      .o_busy           (chan_busy),
      .i_take           (take),
      .i_back           (back),
      .i_reserved       (reserved),
      .i_unreserved_wait(i_other),
      .o_unreserved_ok  (unreserved_ok),
      .o_room           (room)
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

  // ---------------------------------------------------------------------------
  // Reserved channel properties
  // ---------------------------------------------------------------------------

  // Reserved plus promised credits exceed the held credits only after a
  // credit return, until enough credits have come back
  logic lost_r;
  logic over;

  if (RESERVE) begin : g_over
    assign over = !u_chan.g_reserve.spare_min[0];
  end else begin : g_no_over
    assign over = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) lost_r <= 1'b0;
    else lost_r <= (lost_r && over) || crd_return;
  end

  // The reserved count is exactly the beats the line buffers owe and the
  // beats waiting in the merge, never wraps, and stays within the held
  // credits while no credit has been returned. Line-buffer data leaves on a
  // reservation, and other data only on spare credits.
  if (RESERVE && (PROPERTY == "all" || PROPERTY == "reserve_count")) begin : g_reserve_count
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert (OWED_W'(u_chan.g_reserve.res_r) == owed_r + OWED_W'(fifo_r));
        assert (int'(u_chan.g_reserve.res_r) <= LINK_CREDITS_MAX);
        if (!lost_r) assert (!over);
        if (flitv && !crd_return && reserved) assert (u_chan.g_reserve.res_r != '0);
        if (flitv && !crd_return && !reserved) assert (u_chan.g_reserve.spare_min[1]);
      end
    end
  end

  // The credit count itself is kept as on a plain channel
  if (RESERVE && (PROPERTY == "all" || PROPERTY == "reserve_credit")) begin : g_reserve_credit
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert (u_chan.crd_r == granted_r);
        if (flitv) assert (!crd_clear);
        if (flitv && !crd_return) assert (state == LINK_RUN);
        if ((state == LINK_DEACTIVATE) && (u_chan.state_r == LINK_DEACTIVATE) && !crd_clear)
          assert (crd_return && flitv);
      end
    end
  end

  // Every reservation register holds while the clock enable is low
  if (RESERVE && (PROPERTY == "all" || PROPERTY == "reserve_cg_hold")) begin : g_reserve_cg_hold
    always_ff @(posedge i_clk) begin
      if (rst_n && !cg_en) begin
        assert (u_chan.g_reserve.res_nxt == u_chan.g_reserve.res_r);
        assert (u_chan.g_reserve.room_nxt == u_chan.g_reserve.room_r);
        assert (u_chan.g_reserve.room_q == u_chan.g_reserve.room_r);
        assert (u_chan.g_reserve.take_q == take);
        assert (u_chan.g_reserve.open_nxt == u_chan.g_reserve.open_r);
        assert (u_chan.g_reserve.turn_nxt == u_chan.g_reserve.turn_r);
        assert (u_chan.g_reserve.given_nxt == u_chan.g_reserve.given_r);
        assert (u_chan.g_reserve.span_nxt == u_chan.g_reserve.span_r);
        assert (u_chan.crd_nxt == u_chan.crd_r);
      end
    end
  end

endmodule
