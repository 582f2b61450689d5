// =============================================================================
// kh_regs_evt_sum.sv  Pipelined count of event bits per cycle
// =============================================================================

module kh_regs_evt_sum #(
    parameter int N = 8,
    parameter int OUT_W = $clog2(N + 1)
) (
    input  logic             i_clk,
    input  logic             i_gclk,
    input  logic             i_cg_en,
    input  logic             i_rst_n,
    input  logic             i_take,
    input  logic             i_flush,
    input  logic [    N-1:0] i_evt,
    output logic             o_any,
    output logic [OUT_W-1:0] o_sum
);

  localparam int SUM_W = $clog2(N + 1);
  localparam int GROUP = 8;
  localparam int GROUPS = (N + GROUP - 1) / GROUP;
  localparam int GROUP_W = $clog2(GROUP + 1);
  localparam int PAD_W = GROUPS * GROUP;

  logic [    N-1:0] sample_r;
  logic [PAD_W-1:0] evt_r;

  function automatic logic [GROUP_W-1:0] ones(input logic [GROUP-1:0] bits);
    logic [GROUP_W-1:0] total;
    total = '0;
    for (int i = 0; i < GROUP; i++) total = total + GROUP_W'(bits[i]);
    return total;
  endfunction

  function automatic logic [SUM_W-1:0] sum_groups(input logic [GROUPS-1:0][GROUP_W-1:0] group);
    logic [SUM_W-1:0] total;
    total = '0;
    for (int g = 0; g < GROUPS; g++) total = total + SUM_W'(group[g]);
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample
  // ---------------------------------------------------------------------------

  // The sample gate opens for an arriving event and for a sample still set,
  // so that a sampled event clears in the next cycle. The counting enable and
  // the flush are applied at the next stage, by i_take, which the caller
  // registers alongside.
  logic sample_en;
  logic sample_gclk;

  assign sample_en = (i_evt != '0) || o_any;

  kh_clkgate u_sample_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (sample_en),
      .i_test_en(1'b0),
      .o_gclk   (sample_gclk)
  );

  always_ff @(posedge sample_gclk) begin
    if (!i_rst_n) sample_r <= '0;
    else sample_r <= i_evt;
  end

  assign evt_r = PAD_W'(sample_r);
  assign o_any = (sample_r != '0);

  // ---------------------------------------------------------------------------
  // Count each group of eight, then add the groups
  // ---------------------------------------------------------------------------

  // A single group skips the last stage. A flush empties every stage, so
  // events sampled before it are not added.
  logic [OUT_W-1:0] sum_nxt;
  logic             stage_change;

  if (GROUPS == 1) begin : g_one_group
    always_comb begin
      sum_nxt = '0;
      if (i_take && !i_flush) sum_nxt = OUT_W'(ones(evt_r));
    end

    assign stage_change = (sum_nxt != o_sum);
  end else begin : g_groups
    logic [GROUPS-1:0][GROUP_W-1:0] group_r;
    logic [GROUPS-1:0][GROUP_W-1:0] group_nxt;

    always_comb begin
      group_nxt = '0;
      sum_nxt   = '0;
      if (!i_flush) begin
        if (i_take) begin
          for (int g = 0; g < GROUPS; g++) group_nxt[g] = ones(evt_r[g*GROUP+:GROUP]);
        end
        sum_nxt = OUT_W'(sum_groups(group_r));
      end
    end

    always_ff @(posedge i_gclk) begin
      if (!i_rst_n) group_r <= '0;
      else group_r <= group_nxt;
    end

    assign stage_change = (group_nxt != group_r) || (sum_nxt != o_sum);
  end

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) o_sum <= '0;
    else o_sum <= sum_nxt;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_sum_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sum <= OUT_W'(N));

  a_cg_hold_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_change |-> i_cg_en)
  else $error("Event sum stages change with their clock enable low");
  a_cg_hold_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_evt != sample_r) |-> sample_en)
  else $error("Event samples change with their clock enable low");
`endif

endmodule
