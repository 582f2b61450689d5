// =============================================================================
// kh_pocq_arb.sv  Round-robin grant held until accepted
// =============================================================================

module kh_pocq_arb #(
    parameter int N    = 4,
    parameter bit HOLD = 1'b1,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic [    N-1:0] i_first,
    // Only a held grant looks at the ready
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             i_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             o_valid,
    output logic [    N-1:0] o_gnt,
    output logic [IDX_W-1:0] o_gnt_idx,
    // The grant held from the last cycle, whose request must stay up
    output logic [    N-1:0] o_held
);

  logic [    N-1:0] mask_r;
  logic [    N-1:0] rr_gnt;
  logic [IDX_W-1:0] rr_idx;
  logic [IDX_W-1:0] first_idx;
  logic             first_any;
  logic             hold_r;
  logic [    N-1:0] hold_gnt_r;
  logic [IDX_W-1:0] hold_idx_r;

  // Lowest set bit through a prefix OR, so the depth grows with log N
  function automatic logic [N-1:0] lowest(input logic [N-1:0] vec);
    logic [N-1:0] below;
    below = vec << 1;
    for (int s = 1; s < N; s = s * 2) below = below | (below << s);
    return vec & ~below;
  endfunction

  function automatic logic [IDX_W-1:0] index_of(input logic [N-1:0] onehot);
    logic [IDX_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < N; i++) idx = idx | (onehot[i] ? IDX_W'(i) : '0);
    return idx;
  endfunction

  // ---------------------------------------------------------------------------
  // Round robin
  // ---------------------------------------------------------------------------

  // Requests at or above the pointer win over those below it
  logic [N-1:0] masked_req;

  assign masked_req = i_req & mask_r;
  assign rr_gnt     = (masked_req != '0) ? lowest(masked_req) : lowest(i_req);
  assign rr_idx     = index_of(rr_gnt);

  // The pointer moves when a round-robin grant is first presented, not when it
  // is accepted. A grant that waits is held below, so the order is the same,
  // and the ready stays off the pointer path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if ((i_req != '0) && !hold_r && !first_any) begin
      for (int i = 0; i < N; i++) mask_r[i] <= i > int'(rr_idx);
    end
  end

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------

  // A first request wins over the round-robin order, but never over a held grant
  assign first_any = i_first != '0;
  assign first_idx = index_of(i_first);
  assign o_valid   = (i_req | i_first) != '0;

  always_comb begin
    if (hold_r) begin
      o_gnt     = hold_gnt_r;
      o_gnt_idx = hold_idx_r;
    end else if (first_any) begin
      o_gnt     = i_first;
      o_gnt_idx = first_idx;
    end else begin
      o_gnt     = rr_gnt;
      o_gnt_idx = rr_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // Grant hold
  // ---------------------------------------------------------------------------

  if (HOLD) begin : g_hold
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_r     <= 1'b0;
        hold_gnt_r <= '0;
        hold_idx_r <= '0;
      end else begin
        hold_r <= o_valid && !i_ready;
        if (o_valid) begin
          hold_gnt_r <= o_gnt;
          hold_idx_r <= o_gnt_idx;
        end
      end
    end
  end else begin : g_no_hold
    assign hold_r     = 1'b0;
    assign hold_gnt_r = '0;
    assign hold_idx_r = '0;
  end

  assign o_held = hold_r ? hold_gnt_r : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_held_request_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> ((i_req & hold_gnt_r) != '0));
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot(o_gnt));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~(i_req | i_first)) == '0);
  a_first_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_first));
  a_first_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_any |-> !hold_r);
`endif

endmodule
