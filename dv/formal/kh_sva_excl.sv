// =============================================================================
// kh_sva_excl.sv  Exclusive monitor clock-gate properties for simulation
// =============================================================================

module kh_sva_excl
  import kh_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             o_cg_en,
    input kh_excl_req_t                     i_req,
    input logic                             req_valid_r,
    input kh_excl_req_t                     req_r,
    input kh_rnf_vec_t                      connected_r,
    input logic                             done_valid_r,
    input kh_excl_done_t                    done_r,
    input logic          [NUM_EXCL_MON-1:0] mon_valid_r,
    input logic                             any_r,
    input kh_line_t                         mon_line_r   [NUM_EXCL_MON]
);

  a_cg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_cg_en |=> ({req_valid_r, connected_r, done_valid_r, done_r, mon_valid_r, any_r} ==
                  $past(
      {req_valid_r, connected_r, done_valid_r, done_r, mon_valid_r, any_r}
  )))
  else $error("exclusive monitor register moved across an edge with its clock enable low");

  // Case equality, because a line is unknown until its monitor is first set.
  // The lines are copied into a packed vector outside the loop. Verilator
  // refuses $past of an unpacked port element, and takes the past value of a
  // net declared inside a generate loop from the loop's first copy.
  kh_line_t [NUM_EXCL_MON-1:0] mon_lines;

  always_comb begin
    for (int m = 0; m < NUM_EXCL_MON; m++) mon_lines[m] = mon_line_r[m];
  end

  for (genvar m = 0; m < NUM_EXCL_MON; m++) begin : g_mon
    a_cg_hold_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_cg_en |=> (mon_lines[m] === $past(mon_lines[m])))
    else $error("exclusive monitor line moved across an edge with its clock enable low");
  end

  // The request register loads on each edge of its own gate, which the
  // request valid opens, and is read only under its valid bit
  a_req_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && req_valid_r |-> $past(o_cg_en) && (req_r == $past(i_req)))
  else $error("exclusive monitor request read without its loading edge");

endmodule

bind kh_excl kh_sva_excl u_sva_excl (.*);
