// =============================================================================
// kh_sva_rr_arb.sv  Round-robin arbiter properties for simulation
// =============================================================================

module kh_sva_rr_arb #(
    parameter  int N     = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [    N-1:0] i_req,
    input logic             i_advance,
    input logic [    N-1:0] o_gnt,
    input logic [IDX_W-1:0] o_gnt_idx
);

  localparam int WAIT_W = $clog2(N + 1);

  // Grants taken by others while each requester waits
  logic [N-1:0][WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (!i_rst_n || !i_req[i] || (i_advance && o_gnt[i])) begin
        wait_r[i] <= '0;
      end else if (i_advance && (o_gnt != '0) && (wait_r[i] != WAIT_W'(N))) begin
        wait_r[i] <= wait_r[i] + 1'b1;
      end
    end
  end

  a_grant_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_gnt
  ) && ((o_gnt & ~i_req) == '0) && ((i_req == '0) || o_gnt[o_gnt_idx]))
  else $error("round-robin grant not one-hot, not requested or missing");

  for (genvar i = 0; i < N; i++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[i] <= WAIT_W'(N - 1))
    else $error("requester %0d passed over more than N-1 times", i);
  end

endmodule

bind kh_rr_arb kh_sva_rr_arb #(.N(N)) u_sva_rr_arb (.*);
