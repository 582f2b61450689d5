// =============================================================================
// kh_sva_snp.sv  Snoop unit completion properties for simulation
// =============================================================================

module kh_sva_snp
  import kh_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    o_cg_en,
    input logic                                    o_done_valid,
    input kh_snp_done_t                            o_done,
    input logic         [NUM_CTX-1:0]              req_hit,
    input logic         [NUM_CTX-1:0]              finished,
    input logic         [NUM_CTX-1:0]              finished_r,
    input logic         [NUM_CTX-1:0]              done_gnt,
    input logic         [NUM_CTX-1:0][NUM_RNF-1:0] queued_r,
    input logic         [NUM_CTX-1:0][NUM_RNF-1:0] waiting_r,
    input logic         [NUM_CTX-1:0][NUM_RNF-1:0] queued_nxt,
    input logic         [NUM_CTX-1:0][NUM_RNF-1:0] waiting_nxt,
    input logic         [NUM_CTX-1:0]              active_r,
    input logic         [NUM_CTX-1:0]              active_nxt,
    input logic         [NUM_RNF-1:0]              queue_push,
    input logic         [NUM_RNF-1:0]              queue_pop
);

  localparam int WAIT_W = $clog2(NUM_CTX + 3);

  // Groups opened at the request port, and the cycles each has waited
  // with every answer in
  logic [NUM_CTX-1:0]             open_r;
  logic [NUM_CTX-1:0]             done_hit;
  logic [NUM_CTX-1:0][WAIT_W-1:0] ready_wait_r;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) done_hit[c] = o_done_valid && (int'(o_done.ctx) == c);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= '0;
    else open_r <= (open_r & ~done_hit) | req_hit;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!i_rst_n || !open_r[c] || !finished[c] || done_hit[c]) ready_wait_r[c] <= '0;
      else if (ready_wait_r[c] != WAIT_W'(NUM_CTX + 2)) ready_wait_r[c] <= ready_wait_r[c] + 1'b1;
    end
  end

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid |-> (open_r[o_done.ctx] && (queued_r[o_done.ctx] == '0) &&
                      (waiting_r[o_done.ctx] == '0)))
  else $error("snoop group reported twice or before every answer");

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_bound
    a_done_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_wait_r[c] != WAIT_W'(NUM_CTX + 2))
    else $error("snoop group %0d not reported in time", c);
  end

  a_cg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((queue_push != '0) || (queue_pop != '0) || (active_nxt != active_r) ||
     (queued_nxt != queued_r) || (waiting_nxt != waiting_r) ||
     ((finished & ~done_gnt) != finished_r)) |-> o_cg_en)
  else $error("snoop unit group state changes with its clock enable low");

endmodule

bind kh_snp kh_sva_snp u_sva_snp (.*);
