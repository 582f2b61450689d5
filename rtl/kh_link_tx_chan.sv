// =============================================================================
// kh_link_tx_chan.sv  Transmit channel credits and reserved DAT credits
// =============================================================================

module kh_link_tx_chan #(
    parameter bit RESERVE = 1'b0
) (
    input  logic                          i_clk,
    input  logic                          i_gclk,
    input  logic                          i_cg_en,
    input  logic                          i_rst_n,
    input  kh_pkg::kh_link_state_e        i_state,
    input  logic                          i_lcrdv,
    input  logic                          i_valid,
    output logic                          o_ready,
    output logic                          o_flitv,
    output logic                          o_return,
    output logic                          o_crd_clear,
    output logic                          o_busy,
    input  logic                          i_take,
    input  logic [kh_pkg::CRD_BACK_W-1:0] i_back,
    input  logic                          i_reserved,
    input  logic                          i_unreserved_wait,
    output logic                          o_unreserved_ok,
    output logic                          o_room
);

  import kh_pkg::*;

  logic [CRD_W-1:0]      crd_r;
  logic [CRD_W-1:0]      crd_nxt;
  logic                  have_credit;
  kh_link_state_e        state_r;
  logic                  beat;
  logic                  reserve_busy;

  assign have_credit = (crd_r != '0);

  // Real flits only in RUN, credit returns only in DEACTIVATE. A return is
  // decided from the state at the last edge, so the partner's acknowledge
  // falling in the cycle of the last return does not withdraw that return.
  // The flit valid is gated by reset itself. At power-up the gate's latch
  // holds an unknown enable until the first low clock phase, so the first
  // reset edge may not reach the registers.
  assign o_ready     = have_credit && (i_state == LINK_RUN);
  assign o_return    = have_credit && (state_r == LINK_DEACTIVATE);
  assign o_flitv     = ((i_valid && o_ready) || o_return) && i_rst_n;
  assign o_crd_clear = !have_credit;
  assign beat        = o_flitv && !o_return;

  // The state at the last edge trails the link state by one cycle, so the
  // channel stays busy until the two agree
  assign crd_nxt = crd_r + CRD_W'(i_lcrdv) - CRD_W'(o_flitv);
  assign o_busy  = (i_state != state_r) || reserve_busy;

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      crd_r   <= '0;
      state_r <= LINK_STOP;
    end else begin
      crd_r   <= crd_nxt;
      state_r <= i_state;
    end
  end

  // ---------------------------------------------------------------------------
  // Reserved credits
  // ---------------------------------------------------------------------------

  // Line-buffer data leaves on credits reserved for it, every other flit on
  // the credits left over. The room flag offers a reservation of BEATS
  // credits. A take may follow the flag of one or two cycles before, and
  // takes of one port are at least three cycles apart, so at most one take
  // can still follow from the flags of the last two cycles. Its credits are
  // kept free as if reserved.
  if (RESERVE) begin : g_reserve
    localparam int SUM_W    = CRD_W + 2;
    localparam int FITS     = BEATS + 2;
    localparam int SPAN_MAX = 3;
    localparam int GIVEN_W  = $clog2(BEATS << SPAN_MAX);

    logic [  CRD_W-1:0] res_r;
    logic [  CRD_W-1:0] res_nxt;
    logic [  CRD_W-1:0] res_up;
    logic [  CRD_W-1:0] res_down;
    logic               room_r;
    logic               room_q;
    logic               room_nxt;
    logic               take_q;
    logic               open_r;
    logic               open_nxt;
    logic               turn_r;
    logic               turn_nxt;
    logic [GIVEN_W-1:0] given_r;
    logic [GIVEN_W-1:0] given_nxt;
    logic [        1:0] span_r;
    logic [        1:0] span_nxt;
    logic               held_beat;
    logic               other_beat;
    logic               promised;
    logic [  SUM_W-1:0] committed;
    logic [     FITS:0] spare_min;
    logic [   FITS-1:0] left_min;
    logic [        2:0] settle;
    logic               promised_idle;
    logic [  SUM_W-1:0] committed_idle;
    logic [   FITS-1:0] spare_idle_min;
    logic               handover;
    logic               run;

    assign held_beat  = beat && i_reserved;
    assign other_beat = beat && !i_reserved;

    // Credits spoken for: reserved, taken in this cycle, or promised
    assign promised  = !i_take && ((room_q && !take_q) || room_r);
    assign committed = SUM_W'(res_r) + (i_take ? SUM_W'(BEATS) : '0) +
                       (promised ? SUM_W'(BEATS) : '0);

    // Spare credits at least k, before and after an unreserved flit of this
    // cycle. The flit only selects between the two, to keep the output
    // arbiter off the compares.
    always_comb begin
      for (int k = 0; k <= FITS; k++) begin
        spare_min[k] = SUM_W'(crd_r) >= committed + SUM_W'(k);
      end
      for (int k = 0; k < FITS; k++) begin
        left_min[k] = other_beat ? spare_min[k+1] : spare_min[k];
      end
    end

    // Room flag and unreserved data share the spare credits. The flag costs
    // BEATS unless a take it could make is promised already. While credits
    // are short, the flag has its turn after BEATS unreserved flits have left
    // without it, keeps it until it has been up for two cycles or a take
    // arrives, and holds unreserved data back meanwhile so that credits
    // gather for it. A turn that brought no take doubles the flits to the
    // next one, up to eight times, and a take resets the count, so memory
    // data of a port with few credits is not held for a tracker that asks
    // for nothing.
    function automatic logic [2:0] choose(input logic [FITS-1:0] fits, input logic running,
                                          input logic promise, input logic take,
                                          input logic wait_data, input logic room_now,
                                          input logic turn_now);
      logic fit_room;
      logic fit_both;
      logic room;
      logic open;
      logic turn;
      fit_room = promise ? fits[0] : fits[BEATS];
      fit_both = promise ? fits[1] : fits[BEATS+1];
      room     = running && fit_room && (turn_now || !wait_data || fit_both);
      open     = room ? fit_both : (fits[1] && !turn_now);
      turn     = turn_now && !(room_now && room) && !take;
      return {room, open, turn};
    endfunction

    assign run      = (i_state == LINK_RUN);
    assign handover = other_beat && !room_r && (given_r == GIVEN_W'((BEATS << span_r) - 1));

    always_comb begin
      {room_nxt, open_nxt, turn_nxt} = choose(left_min, run, promised, i_take, i_unreserved_wait,
                                              room_r, turn_r);
      turn_nxt  = turn_nxt || handover;
      given_nxt = (turn_r || handover) ? '0 : given_r + GIVEN_W'(other_beat && !room_r);
      span_nxt  = span_r;
      if (i_take) span_nxt = '0;
      else if (turn_r && !turn_nxt && (span_r != 2'(SPAN_MAX))) span_nxt = span_r + 2'd1;
    end

    // Reservations taken, handed back and spent
    assign res_up   = res_r + (i_take ? CRD_W'(BEATS) : '0);
    assign res_down = CRD_W'(i_back) + CRD_W'(held_beat);
    assign res_nxt  = res_up - res_down;

    always_ff @(posedge i_gclk) begin
      if (!i_rst_n) begin
        res_r   <= '0;
        room_r  <= 1'b0;
        room_q  <= 1'b0;
        take_q  <= 1'b0;
        open_r  <= 1'b0;
        turn_r  <= 1'b0;
        given_r <= '0;
        span_r  <= '0;
      end else begin
        res_r   <= res_nxt;
        room_r  <= room_nxt;
        room_q  <= room_r;
        take_q  <= i_take;
        open_r  <= open_nxt;
        turn_r  <= turn_nxt;
        given_r <= given_nxt;
        span_r  <= span_nxt;
      end
    end

    assign o_room          = room_r;
    assign o_unreserved_ok = open_r;

    // A flit that leaves opens the gate through its valid, and a take or a
    // back through the terms below, so the flags are watched here as they
    // settle without any of them. The take stays off these compares, which
    // reach the clock gate.
    assign promised_idle  = (room_q && !take_q) || room_r;
    assign committed_idle = SUM_W'(res_r) + (promised_idle ? SUM_W'(BEATS) : '0);

    always_comb begin
      for (int k = 0; k < FITS; k++) begin
        spare_idle_min[k] = SUM_W'(crd_r) >= committed_idle + SUM_W'(k);
      end
    end

    assign settle = choose(spare_idle_min, run, promised_idle, 1'b0, i_unreserved_wait, room_r,
                           turn_r) ^ {room_r, open_r, turn_r};
    assign reserve_busy = i_take || take_q || (i_back != '0) || (room_q != room_r) ||
                          (settle != '0);

`ifndef SYNTHESIS
    a_take_on_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take |-> ($past(room_r, 1) || $past(room_r, 2)) && !$past(i_take, 1) &&
                 !$past(i_take, 2))
    else $error("credit take without the room flag just before, or within three cycles of a take");
    a_reserve_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(res_r) + (i_take ? BEATS : 0) <= LINK_CREDITS_MAX) &&
      (int'(res_r) + (i_take ? BEATS : 0) >= int'(i_back) + int'(held_beat)))
    else $error("reserved credit count wraps");
    a_reserve_backed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !spare_min[0] |-> $past(!spare_min[0] || o_return))
    else $error("reserved and promised credits exceed the credits held, with none returned");
    a_reserved_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_beat |-> (res_r != '0))
    else $error("line-buffer flit sent with no reserved credit");
    a_unreserved_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) other_beat |-> spare_min[1])
    else $error("unreserved flit sent on a reserved or promised credit");
    a_turn_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) turn_r |-> (given_r == '0))
    else $error("unreserved flits counted during the room flag's turn");
    a_cg_hold_reserve :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((res_nxt != res_r) || (room_nxt != room_r) || (room_q != room_r) || (take_q != i_take) ||
       (open_nxt != open_r) || (turn_nxt != turn_r) || (given_nxt != given_r) ||
       (span_nxt != span_r)) |-> i_cg_en)
    else $error("reserved credit state changes with the transmit clock enable low");

    c_room_at_limit :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      room_nxt && !promised && (SUM_W'(crd_r) == committed + SUM_W'(BEATS)));
    c_take_at_limit :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && (SUM_W'(crd_r) == committed));
    c_room_turn_holds :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      turn_r && i_unreserved_wait && spare_min[1] && !open_r);
    c_reserve_over :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_state == LINK_RUN) && (res_r > crd_r));
`endif
  end else begin : g_plain
    logic unused_reserve;

    assign unused_reserve  = ^{i_take, i_back, i_reserved, i_unreserved_wait, beat};
    assign reserve_busy    = 1'b0;
    assign o_room          = 1'b0;
    assign o_unreserved_ok = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_credit_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lcrdv |-> (crd_r != CRD_W'(LINK_CREDITS_MAX)) || o_flitv);
  a_send_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flitv |-> have_credit);
  a_return_not_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_return |-> (i_state != LINK_RUN));
  // A reserved channel may withdraw unreserved data outside RUN, as its
  // credits go back
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && !o_ready && (!RESERVE || (i_state == LINK_RUN))) |=> i_valid);
  a_cg_hold_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((crd_nxt != crd_r) || (i_state != state_r)) |-> i_cg_en)
  else $error("transmit channel state changes with the transmit clock enable low");
`endif

endmodule
