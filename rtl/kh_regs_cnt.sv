// =============================================================================
// kh_regs_cnt.sv  Event counters with pipelined per-cycle sums
// =============================================================================

module kh_regs_cnt
  import kh_pkg::*;
#(
    parameter  int COUNT_W = 32,
    localparam int NUM_CNT = 9
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic i_clear,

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

  logic [NUM_CNT-1:0][SUM_W-1:0] sum;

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
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_flush (i_clear),
      .i_evt   (i_evt_req),
      .o_sum   (sum[CNT_REQ])
  );

  kh_regs_evt_sum #(
      .N    (NUM_RN),
      .OUT_W(SUM_W)
  ) u_sum_retry (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_flush (i_clear),
      .i_evt   (i_evt_retry),
      .o_sum   (sum[CNT_RETRY])
  );

  kh_regs_evt_sum #(
      .N    (NUM_RNF),
      .OUT_W(SUM_W)
  ) u_sum_snp (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_flush (i_clear),
      .i_evt   (i_evt_snp),
      .o_sum   (sum[CNT_SNP])
  );

  kh_regs_evt_sum #(
      .N    (SF_BANKS * SF_MACROS),
      .OUT_W(SUM_W)
  ) u_sum_sf_ce (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_flush (i_clear),
      .i_evt   (i_evt_sf_ce),
      .o_sum   (sum[CNT_SF_CE])
  );

  kh_regs_evt_sum #(
      .N    (1),
      .OUT_W(SUM_W)
  ) u_sum_way_change (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_flush (i_clear),
      .i_evt   (i_evt_way_change),
      .o_sum   (sum[CNT_WAY_CHANGE])
  );

  kh_regs_evt_sum #(
      .N    (NUM_CTX),
      .OUT_W(SUM_W)
  ) u_sum_cg_trk (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_flush (i_clear),
      .i_evt   (i_evt_cg_trk),
      .o_sum   (sum[CNT_CG_TRK])
  );

  kh_regs_evt_sum #(
      .N    (NUM_DBUF),
      .OUT_W(SUM_W)
  ) u_sum_cg_buf (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_flush (i_clear),
      .i_evt   (i_evt_cg_buf),
      .o_sum   (sum[CNT_CG_BUF])
  );

  kh_regs_evt_sum #(
      .N    (NUM_PIPE_CG),
      .OUT_W(SUM_W)
  ) u_sum_cg_pipe (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_flush (i_clear),
      .i_evt   (i_evt_cg_pipe),
      .o_sum   (sum[CNT_CG_PIPE])
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  // Counters wrap. A clear also flushes the sums, so only events from the
  // cycle after the clearing write are counted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_count <= '0;
    end else begin
      for (int c = 0; c < NUM_CNT; c++) o_count[c] <= o_count[c] + COUNT_W'(sum[c]);
    end
  end

endmodule
