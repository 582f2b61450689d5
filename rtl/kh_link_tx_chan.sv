// =============================================================================
// kh_link_tx_chan.sv  Transmit channel credit counter
// =============================================================================

module kh_link_tx_chan (
    input  logic                   i_clk,
    input  logic                   i_gclk,
    input  logic                   i_cg_en,
    input  logic                   i_rst_n,
    input  kh_pkg::kh_link_state_e i_state,
    input  logic                   i_lcrdv,
    input  logic                   i_valid,
    output logic                   o_ready,
    output logic                   o_flitv,
    output logic                   o_return,
    output logic                   o_crd_clear,
    output logic                   o_busy
);

  import kh_pkg::*;

  logic [CRD_W-1:0]      crd_r;
  logic [CRD_W-1:0]      crd_nxt;
  logic                  have_credit;
  kh_link_state_e        state_r;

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

  // The state at the last edge trails the link state by one cycle, so the
  // channel stays busy until the two agree
  assign crd_nxt = crd_r + CRD_W'(i_lcrdv) - CRD_W'(o_flitv);
  assign o_busy  = (i_state != state_r);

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
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && !o_ready) |=> i_valid);
  a_cg_hold_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((crd_nxt != crd_r) || (i_state != state_r)) |-> i_cg_en)
  else $error("transmit channel state changes with the transmit clock enable low");
`endif

endmodule
