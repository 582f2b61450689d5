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
    input  logic             i_ready,
    output logic             o_valid,
    output logic [    N-1:0] o_gnt,
    output logic [IDX_W-1:0] o_gnt_idx
);

  logic [    N-1:0] rr_gnt;
  logic [IDX_W-1:0] rr_idx;
  logic             hold_r;
  logic [    N-1:0] hold_gnt_r;
  logic [IDX_W-1:0] hold_idx_r;
  logic [IDX_W-1:0] first_idx;
  logic             first_any;

  // A held or first grant is not advanced on acceptance, so the pointer stays
  // where the round-robin order last left it
  kh_rr_arb #(
      .N(N)
  ) u_rr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_req),
      .i_advance(o_valid && i_ready && !hold_r && !first_any),
      .o_gnt    (rr_gnt),
      .o_gnt_idx(rr_idx)
  );

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------

  // A first request wins over the round-robin order, but never over a held grant
  assign first_any = i_first != '0;

  always_comb begin
    first_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (i_first[i]) first_idx = IDX_W'(i);
    end
  end

  assign o_valid = (i_req | i_first) != '0;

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
        hold_r     <= o_valid && !i_ready;
        hold_gnt_r <= o_gnt;
        hold_idx_r <= o_gnt_idx;
      end
    end
  end else begin : g_no_hold
    assign hold_r     = 1'b0;
    assign hold_gnt_r = '0;
    assign hold_idx_r = '0;
  end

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
`endif

endmodule
