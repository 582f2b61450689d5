// =============================================================================
// kh_sva_pocq_arb.sv  Held-grant arbiter properties for simulation
// =============================================================================

module kh_sva_pocq_arb #(
    parameter  int N     = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [    N-1:0] i_req,
    input logic [    N-1:0] i_first,
    input logic             i_ready,
    input logic             o_valid,
    input logic [    N-1:0] o_gnt,
    input logic [IDX_W-1:0] o_gnt_idx,
    input logic             hold_r
);

  localparam int WAIT_W = $clog2(N + 1);

  // Round-robin decisions taken by others while each requester waits
  logic                     decision;
  logic [N-1:0][WAIT_W-1:0] wait_r;

  assign decision = (i_req != '0) && !hold_r && (i_first == '0);

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (!i_rst_n || !i_req[i] || (decision && o_gnt[i])) begin
        wait_r[i] <= '0;
      end else if (decision && (wait_r[i] != WAIT_W'(N))) begin
        wait_r[i] <= wait_r[i] + 1'b1;
      end
    end
  end

  a_grant_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid == ((i_req | i_first) != '0)) && ((o_gnt & ~(i_req | i_first)) == '0) &&
    (!o_valid || ($onehot(
      o_gnt
  ) && o_gnt[o_gnt_idx])))
  else $error("tracker grant not one-hot, not requested or missing");

  // Arbiters without a hold are always taken, so this holds for them too
  a_grant_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_gnt == $past(
      o_gnt
  )))
  else $error("tracker grant withdrawn before it was taken");

  for (genvar i = 0; i < N; i++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[i] <= WAIT_W'(N - 1))
    else $error("requester %0d passed over more than N-1 times", i);
  end

endmodule

bind kh_pocq_arb kh_sva_pocq_arb #(.N(N)) u_sva_pocq_arb (.*);
