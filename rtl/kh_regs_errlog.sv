// =============================================================================
// kh_regs_errlog.sv  First-error capture and per-kind error counts
// =============================================================================

module kh_regs_errlog
  import kh_pkg::*;
#(
    parameter int COUNT_W = 32
) (
    input  logic i_clk,
    input  logic i_gclk,
    input  logic i_cg_en,
    input  logic i_rst_n,
    output logic o_active,

    input logic        [NUM_ERR_SRC-1:0] i_err_valid,
    input kh_err_evt_t [NUM_ERR_SRC-1:0] i_err,

    input logic                 i_first_clear,
    input logic [ERR_KINDS-1:0] i_count_clear,

    output logic                                      o_first_valid,
    output kh_err_kind_e                              o_first_kind,
    output logic         [       RN_W:0]              o_first_port,
    output kh_addr_t                                  o_first_addr,
    output logic         [ERR_KINDS-1:0][COUNT_W-1:0] o_count,
    output logic         [ERR_KINDS-1:0]              o_seen
);

  // Seven sources of up to ERR_CNT_W bits each
  localparam int SUM_W = ERR_CNT_W + $clog2(NUM_ERR_SRC);

  // ---------------------------------------------------------------------------
  // Sampled events
  // ---------------------------------------------------------------------------

  logic        [NUM_ERR_SRC-1:0] in_valid_r;
  kh_err_evt_t [NUM_ERR_SRC-1:0] in_r;

  // The valid gate opens for an arriving event and for a valid still set, so
  // that a sampled valid clears in the next cycle
  logic                          valid_en;
  logic                          valid_gclk;

  assign valid_en = (i_err_valid != '0) || (in_valid_r != '0);

  kh_clkgate u_valid_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (valid_en),
      .i_test_en(1'b0),
      .o_gclk   (valid_gclk)
  );

  always_ff @(posedge valid_gclk) begin
    if (!i_rst_n) begin
      in_valid_r <= '0;
    end else begin
      in_valid_r <= i_err_valid;
    end
  end

  // Each payload is loaded by its own valid and read only where its sampled
  // valid is set, so it needs no reset
  logic [NUM_ERR_SRC-1:0] payload_en;
  logic [NUM_ERR_SRC-1:0] payload_gclk;

  assign payload_en = i_err_valid;

  for (genvar s = 0; s < NUM_ERR_SRC; s++) begin : g_payload
    kh_err_evt_t payload_r;

    kh_clkgate u_payload_cg (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_en     (payload_en[s]),
        .i_test_en(1'b0),
        .o_gclk   (payload_gclk[s])
    );

    always_ff @(posedge payload_gclk[s]) begin
      payload_r <= i_err[s];
    end

    assign in_r[s] = payload_r;
  end

  // Sampled events, and the cycle in which their sum reaches the counts
  logic active_r;

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) active_r <= 1'b0;
    else active_r <= (in_valid_r != '0);
  end

  assign o_active = (in_valid_r != '0) || active_r;

  // ---------------------------------------------------------------------------
  // Sum per kind
  // ---------------------------------------------------------------------------

  logic [ERR_KINDS-1:0][SUM_W-1:0] sum;
  logic [ERR_KINDS-1:0][SUM_W-1:0] sum_r;

  always_comb begin
    for (int k = 0; k < ERR_KINDS; k++) begin
      sum[k] = '0;
      for (int s = 0; s < NUM_ERR_SRC; s++) begin
        if (in_valid_r[s] && (in_r[s].kind == kh_err_kind_e'(k))) begin
          sum[k] = sum[k] + SUM_W'(in_r[s].count);
        end
      end
    end
  end

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      sum_r  <= '0;
      o_seen <= '0;
    end else begin
      sum_r <= sum;
      for (int k = 0; k < ERR_KINDS; k++) o_seen[k] <= (sum[k] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // First error
  // ---------------------------------------------------------------------------

  // Of errors reported in the same cycle, the lowest-numbered source is first
  logic                  first_take;
  kh_err_kind_e          first_kind;
  logic         [RN_W:0] first_port;
  kh_addr_t              first_addr;

  always_comb begin
    first_kind = in_r[0].kind;
    first_port = in_r[0].port;
    first_addr = in_r[0].addr;
    for (int s = NUM_ERR_SRC - 1; s >= 0; s--) begin
      if (in_valid_r[s]) begin
        first_kind = in_r[s].kind;
        first_port = in_r[s].port;
        first_addr = in_r[s].addr;
      end
    end
  end

  assign first_take = (in_valid_r != '0) && (!o_first_valid || i_first_clear);

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      o_first_valid <= 1'b0;
      o_first_kind  <= EVT_ERR_SF_CORRECTED;
      o_first_port  <= '0;
      o_first_addr  <= '0;
    end else if (first_take) begin
      o_first_valid <= 1'b1;
      o_first_kind  <= first_kind;
      o_first_port  <= first_port;
      o_first_addr  <= first_addr;
    end else if (i_first_clear) begin
      o_first_valid <= 1'b0;
      o_first_kind  <= EVT_ERR_SF_CORRECTED;
      o_first_port  <= '0;
      o_first_addr  <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Saturating counts
  // ---------------------------------------------------------------------------

  function automatic logic [COUNT_W-1:0] add_saturate(input logic [COUNT_W-1:0] count,
                                                      input logic [SUM_W-1:0] add);
    logic [COUNT_W:0] total;
    total = {1'b0, count} + (COUNT_W + 1)'(add);
    return total[COUNT_W] ? '1 : total[COUNT_W-1:0];
  endfunction

  // Errors that reach this stage in the cycle of a clearing write are kept
  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      o_count <= '0;
    end else begin
      for (int k = 0; k < ERR_KINDS; k++) begin
        if (i_count_clear[k]) begin
          o_count[k] <= COUNT_W'(sum_r[k]);
        end else begin
          o_count[k] <= add_saturate(o_count[k], sum_r[k]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [ERR_KINDS-1:0] seen_nxt;

  always_comb begin
    for (int k = 0; k < ERR_KINDS; k++) seen_nxt[k] = (sum[k] != '0);
  end

  // Clearing writes arrive from the APB, which the enable covers outside
  a_cg_hold_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((sum != sum_r) || (seen_nxt != o_seen) || (sum_r != '0)) |-> i_cg_en)
  else $error("Error log sums change with their clock enable low");
  a_cg_hold_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (first_take || i_first_clear) |-> i_cg_en)
  else $error("First-error capture changes with its clock enable low");
  a_cg_hold_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_count_clear != '0) |-> i_cg_en)
  else $error("Error counts cleared with their clock enable low");
  a_cg_hold_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (active_r != (in_valid_r != '0)) |-> i_cg_en)
  else $error("Error log activity changes with its clock enable low");
  a_cg_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_err_valid != in_valid_r) |-> valid_en)
  else $error("Error valids change with their clock enable low");

  for (genvar s = 0; s < NUM_ERR_SRC; s++) begin : g_check
    a_cg_hold_payload :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_err_valid[s] |=> (in_valid_r[s] && (in_r[s] === $past(
        i_err[s]
    ))))
    else $error("Error payload not loaded with its valid");
    a_event_counts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_err_valid[s] |-> (i_err[s].count != '0));
    a_event_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_err_valid[s] |-> (int'(i_err[s].kind) < ERR_KINDS));
  end
`endif

endmodule
