// =============================================================================
// kh_link_tx_ctl.sv  Transmit link activation state machine
// =============================================================================

module kh_link_tx_ctl (
    input  logic                   i_clk,
    input  logic                   i_gclk,
    input  logic                   i_cg_en,
    input  logic                   i_rst_n,
    input  logic                   i_stop,
    input  logic                   i_ack,
    output logic                   o_req,
    output kh_pkg::kh_link_state_e o_state,
    output logic                   o_busy
);

  import kh_pkg::*;

  logic req_r;
  logic req_nxt;

  // Activation and deactivation both run to completion before a new change
  always_comb begin
    unique case ({
      req_r, i_ack
    })
      2'b10: begin
        o_state = LINK_ACTIVATE;
        req_nxt = 1'b1;
      end
      2'b11: begin
        o_state = LINK_RUN;
        req_nxt = !i_stop;
      end
      2'b01: begin
        o_state = LINK_DEACTIVATE;
        req_nxt = 1'b0;
      end
      default: begin
        o_state = LINK_STOP;
        req_nxt = !i_stop;
      end
    endcase
  end

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      req_r <= 1'b0;
    end else begin
      req_r <= req_nxt;
    end
  end

  assign o_req  = req_r;
  assign o_busy = (req_nxt != req_r) || (req_r != i_ack);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_cg_hold_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (req_nxt != req_r) |-> i_cg_en)
  else $error("transmit link request changes with the transmit clock enable low");
`endif

endmodule
