// =============================================================================
// kh_pocq_order.sv  RN-I ordered write stream links
// =============================================================================

module kh_pocq_order
  import kh_pkg::*;
  import kh_pocq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cg_en,

    input logic      [      1:0] i_alloc_valid,
    input kh_alloc_t [      1:0] i_alloc,
    input logic      [TRK_W-1:0] i_alloc_idx,

    input logic [NUM_TRK-1:0]            i_release,
    input logic [NUM_TRK-1:0][TRK_W-1:0] i_entry_pred,
    input logic [NUM_TRK-1:0]            i_wr_done,
    input logic [NUM_TRK-1:0]            i_comp_done,

    output logic [NUM_TRK-1:0]            o_alloc_pred_valid,
    output logic [NUM_TRK-1:0][TRK_W-1:0] o_alloc_pred,
    output logic [NUM_TRK-1:0]            o_pred_wr_done,
    output logic [NUM_TRK-1:0]            o_pred_comp_done,
    output logic [NUM_TRK-1:0]            o_pred_release,

    output logic o_busy
);

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  logic gclk;

  kh_clkgate u_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  localparam int RNI_W        = $clog2(NUM_RNI);
  localparam int NUM_STREAMS  = NUM_RNI << STREAM_W;
  localparam int STREAM_IDX_W = RNI_W + STREAM_W;

  function automatic logic ordered_write(input logic valid, input logic [RN_W-1:0] port,
                                         input logic order, input kh_req_op_e opcode);
    return valid && int'(port) >= NUM_RNF && order && kh_pocq_ordered_write(opcode);
  endfunction

  // ---------------------------------------------------------------------------
  // Stream tails
  // ---------------------------------------------------------------------------

  // The last ordered write allocated in each RN-I stream, which the next one
  // of the stream follows. Releases are seen a cycle late to keep them off
  // the CompAck path. A released entry is free and reports nothing done in
  // that cycle, so its registered release counts as done. A follower's write
  // and Comp requests then never fall while a held grant waits.
  logic [ NUM_STREAMS-1:0] tail_valid_r;
  logic [       TRK_W-1:0] tail_r         [NUM_STREAMS];
  logic [ NUM_STREAMS-1:0] tail_valid_nxt;
  logic                    ordered;
  logic [STREAM_IDX_W-1:0] stream;
  logic                    pred_valid;
  logic [       TRK_W-1:0] pred;
  logic [     NUM_TRK-1:0] release_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) release_r <= '0;
    else release_r <= i_release;
  end

  assign o_busy = release_r != '0;

  // Lane 1 is not decoded because ordered writes arrive on lane 0 only
  // (a_ordered_lane0)
  always_comb begin
    ordered    = ordered_write(i_alloc_valid[0], i_alloc[0].port, i_alloc[0].req.order,
                               i_alloc[0].req.opcode);
    stream     = {RNI_W'(i_alloc[0].port - RN_W'(NUM_RNF)), i_alloc[0].req.stream_id};
    pred       = tail_r[stream];
    pred_valid = ordered && tail_valid_r[stream] && !release_r[tail_r[stream]];
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      tail_valid_nxt[s] = tail_valid_r[s] && !release_r[tail_r[s]];
    end
    if (ordered) tail_valid_nxt[stream] = 1'b1;
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      tail_valid_r <= '0;
    end else begin
      tail_valid_r <= tail_valid_nxt;
    end
  end

  always_ff @(posedge gclk) begin
    if (ordered) tail_r[stream] <= i_alloc_idx;
  end

  // ---------------------------------------------------------------------------
  // Predecessors
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      o_alloc_pred_valid[i] = pred_valid && (i_alloc_idx == TRK_W'(i));
      o_alloc_pred[i]       = o_alloc_pred_valid[i] ? pred : '0;
      o_pred_release[i]     = release_r[i_entry_pred[i]];
      o_pred_wr_done[i]     = i_wr_done[i_entry_pred[i]] || o_pred_release[i];
      o_pred_comp_done[i]   = i_comp_done[i_entry_pred[i]] || o_pred_release[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ordered_lane0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ordered_write(i_alloc_valid[1], i_alloc[1].port, i_alloc[1].req.order, i_alloc[1].req.opcode));

  // Gated registers hold while the enable is low
  a_cg_hold_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_release != release_r) || (tail_valid_nxt != tail_valid_r) || ordered) |-> i_cg_en)
  else $error("ordered stream state changes with its clock enable low");
`endif

endmodule
