// =============================================================================
// kh_link_rx_ctl.sv  Receive link activation state machine
// =============================================================================

module kh_link_rx_ctl #(
    parameter int CHANNELS = 1
) (
    input  logic                                  i_clk,
    input  logic                                  i_gclk,
    input  logic                                  i_cg_en,
    input  logic                                  i_rst_n,
    input  logic                                  i_req,
    input  logic                                  i_hold,
    input  logic                   [CHANNELS-1:0] i_crd_clear,
    output logic                                  o_ack,
    output logic                                  o_run,
    output kh_pkg::kh_link_state_e                o_state,
    output logic                                  o_stopped,
    output logic                                  o_busy
);

  import kh_pkg::*;

  logic ack_r;
  logic ack_nxt;
  logic run_r;
  logic run_nxt;
  logic all_clear;

  assign all_clear = &i_crd_clear;

  // Ack falls only once every credit granted on every channel has come back.
  // While held, a new activation is not acknowledged.
  always_comb begin
    unique case ({
      i_req, ack_r
    })
      2'b10:   ack_nxt = !i_hold;
      2'b01:   ack_nxt = !all_clear || run_r;
      2'b11:   ack_nxt = 1'b1;
      default: ack_nxt = 1'b0;
    endcase
  end

  // Credits follow the registered RUN state, so no port input reaches lcrdv
  // through logic. A credit given in the first DEACTIVATE cycle is returned
  // by the partner like any other unused credit.
  assign run_nxt = i_req && ack_r;

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      ack_r <= 1'b0;
      run_r <= 1'b0;
    end else begin
      ack_r <= ack_nxt;
      run_r <= run_nxt;
    end
  end

  // RUN is entered one cycle after the handshake completes, so the clock is
  // kept for that cycle too
  assign o_ack  = ack_r;
  assign o_run  = run_r;
  assign o_busy = (i_req != ack_r) || (run_nxt != run_r);
  always_comb begin
    unique case ({
      i_req, ack_r
    })
      2'b10:   o_state = LINK_ACTIVATE;
      2'b11:   o_state = LINK_RUN;
      2'b01:   o_state = LINK_DEACTIVATE;
      default: o_state = LINK_STOP;
    endcase
  end

  assign o_stopped = !i_req && !ack_r && all_clear;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_stop_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!ack_r && !i_req) |-> all_clear);
  a_no_ack_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold && !ack_r |=> !ack_r);
  a_ack_follows_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_req && ack_r && !all_clear) |=> ack_r);
  a_cg_hold_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((ack_nxt != ack_r) || (run_nxt != run_r)) |-> i_cg_en)
  else $error("receive link state changes with the channel clock enable low");
`endif

endmodule
