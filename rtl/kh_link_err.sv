// =============================================================================
// kh_link_err.sv  Link error collection, one report per cycle
// =============================================================================

module kh_link_err #(
    parameter int N = 2,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                [N-1:0]                 i_evt,
    input  logic                [N-1:0]                 i_src_id,
    input  logic                [N-1:0][kh_pkg::RN_W:0] i_port,
    input  kh_pkg::kh_addr_t    [N-1:0]                 i_addr,
    output logic                                        o_err_valid,
    output kh_pkg::kh_err_evt_t                         o_err,
    output logic                                        o_busy
);

  import kh_pkg::*;

  logic     [    N-1:0] pending_r;
  logic     [    N-1:0] src_id_r;
  kh_addr_t [    N-1:0] addr_r;
  logic     [    N-1:0] gnt;
  logic     [IDX_W-1:0] gnt_idx;
  logic                 report;

  assign report = (pending_r != '0);

  kh_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (pending_r),
      .i_advance(report),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx)
  );

  // ---------------------------------------------------------------------------
  // Pending events
  // ---------------------------------------------------------------------------

  // A second event on an input whose first is still pending is not reported.
  // Only the first syndrome of a burst reaches the log.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= (pending_r & ~gnt) | i_evt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (i_evt[i] && !(pending_r[i] && !gnt[i])) begin
        src_id_r[i] <= i_src_id[i];
        addr_r[i]   <= i_addr[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
    end else begin
      o_err_valid <= report;
    end
  end

  always_ff @(posedge i_clk) begin
    if (report) begin
      o_err.kind <= src_id_r[gnt_idx] ? EVT_ERR_SRC_ID : EVT_ERR_NO_CREDIT;
      o_err.port <= i_port[gnt_idx];
      o_err.addr <= addr_r[gnt_idx];
    end
  end

  assign o_busy = report;

endmodule
