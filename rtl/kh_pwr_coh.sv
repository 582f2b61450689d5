// =============================================================================
// kh_pwr_coh.sv  Coherency connect and disconnect of the RN-F nodes
// =============================================================================

module kh_pwr_coh
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  kh_rnf_vec_t i_syscoreq,
    output kh_rnf_vec_t o_syscoack,
    output kh_rnf_vec_t o_connected,
    input  kh_rnf_vec_t i_snp_outstanding,
    input  logic        i_sf_ready,

    output logic        o_sweep_req,
    output kh_rnf_vec_t o_sweep_nodes,
    input  logic        i_sweep_gnt,
    input  logic        i_sweep_done,

    output kh_rnf_vec_t o_disconnecting,
    output logic        o_busy
);

  typedef enum logic [1:0] {
    COH_OFF   = 2'd0,
    COH_ON    = 2'd1,
    COH_DRAIN = 2'd2
  } coh_state_e;

  coh_state_e  [NUM_RNF-1:0] state_r;
  coh_state_e  [NUM_RNF-1:0] state_nxt;
  kh_rnf_vec_t               clean_pend_r;
  kh_rnf_vec_t               clean_run_r;
  kh_rnf_vec_t               clean_start;

  // ---------------------------------------------------------------------------
  // Per-node state
  // ---------------------------------------------------------------------------

  // Presence bits are masked from the cycle the node leaves COH_ON, so the
  // clean-up sweep may start while the drain is still running. SYSCOACK
  // falls only once no snoop to the node is queued or unanswered.
  always_comb begin
    clean_start = '0;
    for (int n = 0; n < NUM_RNF; n++) begin
      state_nxt[n] = state_r[n];
      unique case (state_r[n])
        COH_OFF: begin
          if (i_syscoreq[n] && i_sf_ready && !clean_pend_r[n] && !clean_run_r[n]) begin
            state_nxt[n] = COH_ON;
          end
        end
        COH_ON: begin
          if (!i_syscoreq[n]) begin
            state_nxt[n]   = COH_DRAIN;
            clean_start[n] = 1'b1;
          end
        end
        default: begin
          if (!i_snp_outstanding[n]) state_nxt[n] = COH_OFF;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= {NUM_RNF{COH_OFF}};
      clean_pend_r <= '0;
      clean_run_r  <= '0;
    end else begin
      state_r <= state_nxt;
      if (i_sweep_gnt) begin
        clean_run_r  <= clean_pend_r;
        clean_pend_r <= clean_start;
      end else begin
        if (i_sweep_done) clean_run_r <= '0;
        clean_pend_r <= clean_pend_r | clean_start;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int n = 0; n < NUM_RNF; n++) begin
      o_syscoack[n]  = state_r[n] != COH_OFF;
      o_connected[n] = state_r[n] == COH_ON;
    end
  end

  assign o_sweep_req     = clean_pend_r != '0;
  assign o_sweep_nodes   = clean_pend_r;
  assign o_disconnecting = clean_pend_r | clean_run_r |
                           kh_rnf_vec_t'(o_syscoack & ~o_connected);
  assign o_busy          = (clean_pend_r != '0) || (clean_run_r != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ack_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> ((o_syscoack & ~$past(o_syscoack)) & (clean_pend_r | clean_run_r)) == '0);
  a_ack_falls_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> ((~o_syscoack & $past(o_syscoack)) & $past(i_snp_outstanding)) == '0);
  a_one_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_gnt |-> (clean_run_r == '0));
`endif

endmodule
