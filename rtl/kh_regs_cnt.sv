// =============================================================================
// kh_regs_cnt.sv  Event counters with pipelined per-cycle sums
// =============================================================================

module kh_regs_cnt
  import kh_pkg::*;
#(
    parameter  int COUNT_W = 32,
    localparam int NUM_CNT = 9
) (
    input  logic i_clk,
    input  logic i_gclk,
    input  logic i_cg_en,
    input  logic i_rst_n,
    input  logic i_enable,
    input  logic i_clear,
    input  logic i_ctrl_write,
    output logic o_active,

    input logic [                   1:0] i_evt_req,
    input logic [            NUM_RN-1:0] i_evt_retry,
    input logic [           NUM_RNF-1:0] i_evt_snp,
    input logic [SF_BANKS*SF_MACROS-1:0] i_evt_sf_ce,
    input logic                          i_evt_way_change,
    input logic [           NUM_CTX-1:0] i_evt_cg_trk,
    input logic [          NUM_DBUF-1:0] i_evt_cg_buf,
    input logic [       NUM_PIPE_CG-1:0] i_evt_cg_pipe,

    output logic [NUM_CNT-1:0][COUNT_W-1:0] o_count
);

  // Counter order follows the register map
  localparam int CNT_CYCLES = 0;
  localparam int CNT_REQ = 1;
  localparam int CNT_RETRY = 2;
  localparam int CNT_SNP = 3;
  localparam int CNT_SF_CE = 4;
  localparam int CNT_WAY_CHANGE = 5;
  localparam int CNT_CG_TRK = 6;
  localparam int CNT_CG_BUF = 7;
  localparam int CNT_CG_PIPE = 8;

  localparam int SUM_MAX = (NUM_CTX > NUM_DBUF) ? NUM_CTX : NUM_DBUF;
  localparam int SUM_W = $clog2(SUM_MAX + 1);

  // CNT_CYCLES and CNT_CG_PIPE sit behind a gate of their own, the count
  // gate. The first changes in every counting cycle, and the second counts the
  // register enable, which would hold that gate open if it counted itself.
  localparam logic [NUM_CNT-1:0] COUNT_GATE = NUM_CNT'((1 << CNT_CYCLES) | (1 << CNT_CG_PIPE));

  logic [NUM_CNT-1:0][SUM_W-1:0] sum;
  logic [NUM_CNT-1:0]            any;

  // ---------------------------------------------------------------------------
  // Count gate
  // ---------------------------------------------------------------------------

  // Open while counting is enabled, for one cycle after it stops, while the
  // CNT_CG_PIPE sum stages still hold events, and for the access phase of a
  // write to CNT_CTRL, so that a clear written while counting is stopped
  // reaches both counters. The stages are tracked by flags rather than by
  // their contents, because synthesis keeps constant stage bits that feed
  // their own gate.
  logic                          enable_r;
  logic                          clear_r;
  logic                          take;
  logic [        1:0]            pipe_held_r;
  logic                          count_en;
  logic                          count_gclk;

  assign count_en = i_enable || enable_r || clear_r || i_ctrl_write || (pipe_held_r != '0);

  kh_clkgate u_count_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (count_en),
      .i_test_en(1'b0),
      .o_gclk   (count_gclk)
  );

  // ---------------------------------------------------------------------------
  // Enable and clear, registered beside the sampled events
  // ---------------------------------------------------------------------------

  always_ff @(posedge count_gclk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      clear_r  <= 1'b0;
    end else begin
      enable_r <= i_enable;
      clear_r  <= i_clear;
    end
  end

  always_ff @(posedge count_gclk) begin
    if (!i_rst_n) pipe_held_r <= '0;
    else pipe_held_r <= {pipe_held_r[0], take && any[CNT_CG_PIPE]};
  end

  assign take = enable_r && !clear_r;

  // ---------------------------------------------------------------------------
  // Per-cycle sums
  // ---------------------------------------------------------------------------

  // The cycle count needs no sum, so it is added directly. It counts the
  // same cycles as the others and is read with less delay.
  assign sum[CNT_CYCLES] = SUM_W'(i_enable);

  kh_regs_evt_sum #(
      .N    (2),
      .OUT_W(SUM_W)
  ) u_sum_req (
      .i_clk  (i_clk),
      .i_gclk (i_gclk),
      .i_cg_en(i_cg_en),
      .i_rst_n(i_rst_n),
      .i_take (take),
      .i_flush(i_clear),
      .i_evt  (i_evt_req),
      .o_any  (any[CNT_REQ]),
      .o_sum  (sum[CNT_REQ])
  );

  kh_regs_evt_sum #(
      .N    (NUM_RN),
      .OUT_W(SUM_W)
  ) u_sum_retry (
      .i_clk  (i_clk),
      .i_gclk (i_gclk),
      .i_cg_en(i_cg_en),
      .i_rst_n(i_rst_n),
      .i_take (take),
      .i_flush(i_clear),
      .i_evt  (i_evt_retry),
      .o_any  (any[CNT_RETRY]),
      .o_sum  (sum[CNT_RETRY])
  );

  kh_regs_evt_sum #(
      .N    (NUM_RNF),
      .OUT_W(SUM_W)
  ) u_sum_snp (
      .i_clk  (i_clk),
      .i_gclk (i_gclk),
      .i_cg_en(i_cg_en),
      .i_rst_n(i_rst_n),
      .i_take (take),
      .i_flush(i_clear),
      .i_evt  (i_evt_snp),
      .o_any  (any[CNT_SNP]),
      .o_sum  (sum[CNT_SNP])
  );

  kh_regs_evt_sum #(
      .N    (SF_BANKS * SF_MACROS),
      .OUT_W(SUM_W)
  ) u_sum_sf_ce (
      .i_clk  (i_clk),
      .i_gclk (i_gclk),
      .i_cg_en(i_cg_en),
      .i_rst_n(i_rst_n),
      .i_take (take),
      .i_flush(i_clear),
      .i_evt  (i_evt_sf_ce),
      .o_any  (any[CNT_SF_CE]),
      .o_sum  (sum[CNT_SF_CE])
  );

  kh_regs_evt_sum #(
      .N    (1),
      .OUT_W(SUM_W)
  ) u_sum_way_change (
      .i_clk  (i_clk),
      .i_gclk (i_gclk),
      .i_cg_en(i_cg_en),
      .i_rst_n(i_rst_n),
      .i_take (take),
      .i_flush(i_clear),
      .i_evt  (i_evt_way_change),
      .o_any  (any[CNT_WAY_CHANGE]),
      .o_sum  (sum[CNT_WAY_CHANGE])
  );

  kh_regs_evt_sum #(
      .N    (NUM_CTX),
      .OUT_W(SUM_W)
  ) u_sum_cg_trk (
      .i_clk  (i_clk),
      .i_gclk (i_gclk),
      .i_cg_en(i_cg_en),
      .i_rst_n(i_rst_n),
      .i_take (take),
      .i_flush(i_clear),
      .i_evt  (i_evt_cg_trk),
      .o_any  (any[CNT_CG_TRK]),
      .o_sum  (sum[CNT_CG_TRK])
  );

  kh_regs_evt_sum #(
      .N    (NUM_DBUF),
      .OUT_W(SUM_W)
  ) u_sum_cg_buf (
      .i_clk  (i_clk),
      .i_gclk (i_gclk),
      .i_cg_en(i_cg_en),
      .i_rst_n(i_rst_n),
      .i_take (take),
      .i_flush(i_clear),
      .i_evt  (i_evt_cg_buf),
      .o_any  (any[CNT_CG_BUF]),
      .o_sum  (sum[CNT_CG_BUF])
  );

  kh_regs_evt_sum #(
      .N    (NUM_PIPE_CG),
      .OUT_W(SUM_W)
  ) u_sum_cg_pipe (
      .i_clk  (i_clk),
      .i_gclk (count_gclk),
      .i_cg_en(count_en),
      .i_rst_n(i_rst_n),
      .i_take (take),
      .i_flush(i_clear),
      .i_evt  (i_evt_cg_pipe),
      .o_any  (any[CNT_CG_PIPE]),
      .o_sum  (sum[CNT_CG_PIPE])
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  // Counters wrap. A clear also flushes the sums, so only events from the
  // cycle after the clearing write are counted.
  logic [NUM_CNT-1:0][COUNT_W-1:0] count_nxt;

  always_comb begin
    for (int c = 0; c < NUM_CNT; c++) begin
      count_nxt[c] = i_clear ? '0 : o_count[c] + COUNT_W'(sum[c]);
    end
  end

  for (genvar c = 0; c < NUM_CNT; c++) begin : g_count
    logic [COUNT_W-1:0] count_r;

    if (COUNT_GATE[c]) begin : g_count_gate
      always_ff @(posedge count_gclk) begin
        if (!i_rst_n) count_r <= '0;
        else count_r <= count_nxt[c];
      end
    end else begin : g_gated
      always_ff @(posedge i_gclk) begin
        if (!i_rst_n) count_r <= '0;
        else count_r <= count_nxt[c];
      end
    end

    assign o_count[c] = count_r;
  end

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------

  // Events sampled in this cycle, and the two cycles in which their sums
  // still reach the gated counters
  logic [1:0] active_r;
  logic       sampled;

  assign any[CNT_CYCLES] = 1'b0;
  assign sampled         = ((any & ~COUNT_GATE) != '0);

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) active_r <= '0;
    else active_r <= {active_r[0], sampled};
  end

  assign o_active = sampled || (active_r != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [NUM_CNT-1:0] count_change;

  always_comb begin
    for (int c = 0; c < NUM_CNT; c++) count_change[c] = (count_nxt[c] != o_count[c]);
  end

  a_cg_hold_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_change & ~COUNT_GATE) != '0 |-> i_cg_en)
  else $error("Event counters change with their clock enable low");
  a_cg_hold_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ({active_r[0], sampled} != active_r) |-> i_cg_en)
  else $error("Counter activity changes with its clock enable low");
  a_cg_hold_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (((count_change & COUNT_GATE) != '0) || (i_enable != enable_r) || (i_clear != clear_r) ||
     ({pipe_held_r[0], take && any[CNT_CG_PIPE]} != pipe_held_r)) |-> count_en)
  else $error("Cycle and pipeline counters change with their count gate closed");
`endif

endmodule
