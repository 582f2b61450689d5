// =============================================================================
// kh_sva_pocq_cam.sv  Line hazard CAM properties for simulation
// =============================================================================

module kh_sva_pocq_cam
  import kh_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic     [        1:0] i_alloc_valid,
    input kh_ctx_t  [        1:0] i_alloc_ctx,
    input logic     [NUM_CTX-1:0] o_valid,
    input logic     [NUM_CTX-1:0] o_active,
    input kh_line_t [NUM_CTX-1:0] o_line,
    input logic     [NUM_CTX-1:0] tail_r,
    input kh_ctx_t  [NUM_CTX-1:0] next_r
);

  // Bit [c][d] is set while request c arrived before request d. In one cycle
  // lane 0 arrives before lane 1.
  logic [NUM_TRK-1:0][NUM_TRK-1:0] older_r;

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NUM_TRK; d++) begin
      for (int k = 0; k < 2; k++) begin
        if (i_alloc_valid[k] && (int'(i_alloc_ctx[k]) == d)) begin
          for (int c = 0; c < NUM_TRK; c++) begin
            older_r[c][d] <= o_valid[c] || ((k == 1) && i_alloc_valid[0] &&
                                            (int'(i_alloc_ctx[0]) == c));
            older_r[d][c] <= 1'b0;
          end
        end
      end
    end
  end

  logic two_active;
  logic out_of_order;
  logic bad_link;

  always_comb begin
    two_active   = 1'b0;
    out_of_order = 1'b0;
    bad_link     = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int d = c + 1; d < NUM_CTX; d++) begin
        if (o_valid[c] && o_valid[d] && o_active[c] && o_active[d] && (o_line[c] == o_line[d]))
          two_active = 1'b1;
      end
      if (o_valid[c] && !tail_r[c]) begin
        if (int'(next_r[c]) >= NUM_CTX) bad_link = 1'b1;
        else if (!o_valid[next_r[c]] || o_active[next_r[c]] || (o_line[next_r[c]] != o_line[c]))
          bad_link = 1'b1;
      end
    end
    for (int c = 0; c < NUM_TRK; c++) begin
      for (int d = 0; d < NUM_TRK; d++) begin
        if (o_valid[c] && o_valid[d] && o_active[d] && older_r[c][d] && (o_line[c] == o_line[d]))
          out_of_order = 1'b1;
      end
    end
  end

  a_one_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !two_active)
  else $error("two active contexts on one line");

  a_arrival_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_of_order)
  else $error("request active ahead of an older request of its line");

  a_links :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_link)
  else $error("wait-list link to a context that is not a waiter of the line");

endmodule

bind kh_pocq_cam kh_sva_pocq_cam u_sva_pocq_cam (.*);
