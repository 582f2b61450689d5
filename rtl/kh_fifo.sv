// =============================================================================
// kh_fifo.sv  Synchronous flop FIFO
// =============================================================================

module kh_fifo #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4,
  parameter bit REG_OUT = 1'b0,
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int CNT_W = $clog2(DEPTH + 1)
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_push,
  input  logic [WIDTH-1:0] i_data,
  input  logic             i_pop,
  output logic [WIDTH-1:0] o_data,
  output logic             o_empty,
  output logic             o_full,
  output logic [CNT_W-1:0] o_count
);

  logic [WIDTH-1:0] mem_r [DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) return '0;
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) wr_ptr_r <= next_ptr(wr_ptr_r);
      if (i_pop) rd_ptr_r <= next_ptr(rd_ptr_r);
      count_r <= count_r + CNT_W'(i_push) - CNT_W'(i_pop);
    end
  end

  // Storage is not reset, only the pointers are
  always_ff @(posedge i_clk) begin
    if (i_push) mem_r[wr_ptr_r] <= i_data;
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  // With REG_OUT the head is also held in its own register, so the reader
  // sees a flop instead of the pointer decode and read mux
  if (REG_OUT) begin : g_reg_out
    logic [WIDTH-1:0] head_r;

    always_ff @(posedge i_clk) begin
      if (i_pop && (count_r > CNT_W'(1))) begin
        head_r <= mem_r[next_ptr(rd_ptr_r)];
      end else if (i_push && ((count_r == '0) || i_pop)) begin
        head_r <= i_data;
      end
    end

    assign o_data = head_r;
  end else begin : g_mux_out
    assign o_data = mem_r[rd_ptr_r];
  end

  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == CNT_W'(DEPTH));
  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (!o_full || i_pop));
  a_no_underflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop |-> !o_empty);

  // Case equality, because a payload may carry unknown bits it never reads
  if (REG_OUT) begin : g_head_check
    a_head_matches : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_empty |-> (o_data === mem_r[rd_ptr_r]));
  end
`endif

endmodule
