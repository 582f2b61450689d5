// =============================================================================
// kh_rr_arb.sv  Round-robin arbiter with one-hot grant
// =============================================================================

module kh_rr_arb #(
  parameter int N = 4,
  localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [N-1:0]     i_req,
  input  logic             i_advance,
  output logic [N-1:0]     o_gnt,
  output logic [IDX_W-1:0] o_gnt_idx
);

  // Requests at or above the pointer win over those below it
  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_all;

  assign masked_req = i_req & mask_r;

  // Bit i is set when any bit below i is set. The doubling spans give a
  // prefix OR of log2(N) levels, where a subtract would ripple through N bits.
  function automatic logic [N-1:0] below_any(input logic [N-1:0] vec);
    logic [N-1:0] acc;
    acc = vec << 1;
    for (int span = 1; span < N; span = span * 2) acc = acc | (acc << span);
    return acc;
  endfunction

  function automatic logic [N-1:0] lowest(input logic [N-1:0] vec);
    return vec & ~below_any(vec);
  endfunction

  assign pick_masked = lowest(masked_req);
  assign pick_all    = lowest(i_req);
  assign o_gnt       = (masked_req != '0) ? pick_masked : pick_all;

  // The grant is one-hot, so its index is an OR of the granted positions
  always_comb begin
    o_gnt_idx = '0;
    for (int i = 0; i < N; i++) begin
      o_gnt_idx = o_gnt_idx | (IDX_W'(i) & {IDX_W{o_gnt[i]}});
    end
  end

  // Next pointer is one above the winner. The bits above the lowest request
  // of a vector are those above its lowest bit alone, so the pointer is taken
  // from the requests and skips the pick.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && (i_req != '0)) begin
      mask_r <= (masked_req != '0) ? below_any(masked_req) : below_any(i_req);
    end
  end

`ifndef SYNTHESIS
  a_onehot_grant : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_gnt));
  a_grant_requested : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_gnt & ~i_req) == '0);
  a_pointer_above_grant : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_advance && (i_req != '0) |=> mask_r == below_any($past(o_gnt)));
`endif

endmodule
