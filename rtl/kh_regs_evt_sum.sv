// =============================================================================
// kh_regs_evt_sum.sv  Pipelined count of event bits per cycle
// =============================================================================

module kh_regs_evt_sum #(
    parameter int N = 8,
    parameter int OUT_W = $clog2(N + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_enable,
    input  logic             i_flush,
    input  logic [    N-1:0] i_evt,
    output logic [OUT_W-1:0] o_sum
);

  localparam int SUM_W = $clog2(N + 1);
  localparam int GROUP = 8;
  localparam int GROUPS = (N + GROUP - 1) / GROUP;
  localparam int GROUP_W = $clog2(GROUP + 1);
  localparam int PAD_W = GROUPS * GROUP;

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

  // Three stages: sample, count each group of eight, add the groups. A
  // single group skips the last stage. A flush empties every stage, so
  // events sampled before it are not added.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      evt_r <= '0;
    end else begin
      evt_r <= i_enable ? PAD_W'(i_evt) : '0;
    end
  end

  if (GROUPS == 1) begin : g_one_group
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        o_sum <= '0;
      end else begin
        o_sum <= OUT_W'(ones(evt_r));
      end
    end
  end else begin : g_groups
    logic [GROUPS-1:0][GROUP_W-1:0] group_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        group_r <= '0;
        o_sum   <= '0;
      end else begin
        for (int g = 0; g < GROUPS; g++) group_r[g] <= ones(evt_r[g*GROUP+:GROUP]);
        o_sum <= OUT_W'(sum_groups(group_r));
      end
    end
  end

`ifndef SYNTHESIS
  a_sum_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sum <= OUT_W'(N));
`endif

endmodule
