// =============================================================================
// kh_sva_pocq_free.sv  Tracker free-list properties for simulation
// =============================================================================

module kh_sva_pocq_free
  import kh_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic      [        1:0] i_alloc_valid,
    input kh_alloc_t [        1:0] i_alloc,
    input logic      [NUM_TRK-1:0] i_release,
    input logic      [NUM_TRK-1:0] i_closing,
    input logic      [NUM_TRK-1:0] i_high,
    input logic      [NUM_TRK-1:0] i_valid,
    input kh_ctx_t   [        1:0] o_alloc_ctx,
    input logic      [NUM_TRK-1:0] o_alloc,
    input kh_alloc_t [NUM_TRK-1:0] o_alloc_data,
    input logic      [    TRK_W:0] o_free_cnt,
    input logic      [    TRK_W:0] o_low_cnt,
    input logic      [    TRK_W:0] o_closing_cnt,
    input logic      [NUM_TRK-1:0] free_r
);

  // Entries in use, counted from the allocations and releases
  logic [NUM_TRK-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= '0;
    else held_r <= (held_r | o_alloc) & ~i_release;
  end

  a_alloc_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_alloc & held_r) == '0) &&
    ($countones(
      o_alloc
  ) == int'(i_alloc_valid[0]) + int'(i_alloc_valid[1])) &&
      (!i_alloc_valid[0] ||
       (o_alloc[o_alloc_ctx[0]] && o_alloc_data[o_alloc_ctx[0]] == i_alloc[0])) && (
      !i_alloc_valid[1] || (o_alloc[o_alloc_ctx[1]] && o_alloc_data[o_alloc_ctx[1]] == i_alloc[1])))
  else $error("tracker entry allocated twice or lane without its own entry");

  a_none_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_r == ~held_r) && (int'(o_free_cnt) == $countones(
      ~held_r
  )))
  else $error("tracker entry lost from the free list");

  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (int'(o_low_cnt) == $countones(
      held_r & ~i_high
  )) && (int'(o_closing_cnt) + int'(o_free_cnt) <= NUM_TRK))
  else $error("tracker low-class or closing count wrong");

endmodule

bind kh_pocq_free kh_sva_pocq_free u_sva_pocq_free (.*);
