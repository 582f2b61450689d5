// =============================================================================
// kh_pocq_order.sv  RN-I ordered write stream links
// =============================================================================

module kh_pocq_order
  import kh_pkg::*;
  import kh_pocq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      [        1:0] i_alloc_valid,
    input kh_alloc_t [        1:0] i_alloc,
    input kh_ctx_t   [        1:0] i_alloc_ctx,
    input logic      [NUM_TRK-1:0] i_entry_alloc,

    input logic [NUM_TRK-1:0]            i_release,
    input logic [NUM_TRK-1:0][TRK_W-1:0] i_entry_pred,
    input logic [NUM_TRK-1:0]            i_wr_done,
    input logic [NUM_TRK-1:0]            i_comp_done,

    output logic [NUM_TRK-1:0]            o_alloc_pred_valid,
    output logic [NUM_TRK-1:0][TRK_W-1:0] o_alloc_pred,
    output logic [NUM_TRK-1:0]            o_pred_wr_done,
    output logic [NUM_TRK-1:0]            o_pred_comp_done,
    output logic [NUM_TRK-1:0]            o_pred_release
);

  localparam int RNI_W        = $clog2(NUM_RNI);
  localparam int NUM_STREAMS  = NUM_RNI << STREAM_W;
  localparam int STREAM_IDX_W = RNI_W + STREAM_W;

  // ---------------------------------------------------------------------------
  // Stream tails
  // ---------------------------------------------------------------------------

  // The last ordered write allocated in each RN-I stream, which the next one
  // of the stream follows. Releases are seen a cycle late to keep them off
  // the CompAck path. A released entry is free and reports nothing done in
  // that cycle, so a follower only waits one cycle longer.
  logic [ NUM_STREAMS-1:0] tail_valid_r;
  logic [       TRK_W-1:0] tail_r          [NUM_STREAMS];
  logic [ NUM_STREAMS-1:0] tail_valid_nxt;
  logic [             1:0] lane_ordered;
  logic [STREAM_IDX_W-1:0] lane_stream     [2];
  logic [             1:0] lane_pred_valid;
  logic [       TRK_W-1:0] lane_pred       [2];
  logic [     NUM_TRK-1:0] release_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) release_r <= '0;
    else release_r <= i_release;
  end

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      lane_ordered[l] = i_alloc_valid[l] && int'(i_alloc[l].port) >= NUM_RNF &&
                        i_alloc[l].req.order && kh_pocq_ordered_write(i_alloc[l].req.opcode);
      lane_stream[l] = {RNI_W'(i_alloc[l].port - RN_W'(NUM_RNF)), i_alloc[l].req.stream_id};
      lane_pred[l] = tail_r[lane_stream[l]];
      lane_pred_valid[l] = lane_ordered[l] && tail_valid_r[lane_stream[l]] &&
                           !release_r[tail_r[lane_stream[l]]];
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      tail_valid_nxt[s] = tail_valid_r[s] && !release_r[tail_r[s]];
    end
    for (int l = 0; l < 2; l++) begin
      if (lane_ordered[l]) tail_valid_nxt[lane_stream[l]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_valid_r <= '0;
    end else begin
      tail_valid_r <= tail_valid_nxt;
    end
  end

  // Ordered writes arrive on lane 0 only (a_ordered_lane0)
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < 2; l++) begin
      if (lane_ordered[l]) tail_r[lane_stream[l]] <= i_alloc_ctx[l][TRK_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Predecessors
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      o_alloc_pred_valid[i] = 1'b0;
      o_alloc_pred[i]       = '0;
      for (int l = 0; l < 2; l++) begin
        if (i_entry_alloc[i] && lane_pred_valid[l] && i_alloc_ctx[l] == kh_ctx_t'(i)) begin
          o_alloc_pred_valid[i] = 1'b1;
          o_alloc_pred[i]       = lane_pred[l];
        end
      end
      o_pred_wr_done[i]   = i_wr_done[i_entry_pred[i]];
      o_pred_comp_done[i] = i_comp_done[i_entry_pred[i]];
      o_pred_release[i]   = release_r[i_entry_pred[i]];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ordered_lane0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lane_ordered[1]);
`endif

endmodule
