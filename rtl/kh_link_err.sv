// =============================================================================
// kh_link_err.sv  Link error collection, one report per cycle
// =============================================================================

module kh_link_err #(
    parameter int N = 2,
    parameter int S = 1,
    localparam int SLOTS = 2 * N + S,
    localparam int IDX_W = $clog2(SLOTS)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                [N-1:0]                 i_evt,
    input  logic                [N-1:0]                 i_src_id,
    input  logic                [N-1:0][kh_pkg::RN_W:0] i_port,
    input  kh_pkg::kh_addr_t    [N-1:0]                 i_addr,
    input  logic                [S-1:0]                 i_stray,
    input  logic                [S-1:0][kh_pkg::RN_W:0] i_stray_port,
    output logic                                        o_err_valid,
    output kh_pkg::kh_err_evt_t                         o_err,
    output logic                                        o_busy
);

  import kh_pkg::*;

  // Slot i holds credit errors of input i, slot N + i its source ID errors
  // and slot 2N + j the stray data of stray input j.
  // A later error on a held slot only adds to its count, so every error is
  // counted and the report keeps the address of the first.
  logic     [    SLOTS-1:0] slot_evt;
  logic     [    SLOTS-1:0] pending_r;
  logic     [ERR_CNT_W-1:0] count_r   [SLOTS];
  kh_addr_t [    SLOTS-1:0] addr_r;
  logic     [    SLOTS-1:0] gnt;
  /* verilator lint_off UNUSEDSIGNAL */  // the report is taken from the one-hot grant
  logic     [    IDX_W-1:0] gnt_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     report;

  assign slot_evt = {i_stray, i_evt & i_src_id, i_evt & ~i_src_id};
  assign report   = (pending_r != '0);

  kh_rr_arb #(
      .N(SLOTS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (pending_r),
      .i_advance(report),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx)
  );

  // ---------------------------------------------------------------------------
  // Held errors
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      for (int s = 0; s < SLOTS; s++) count_r[s] <= '0;
    end else begin
      pending_r <= (pending_r & ~gnt) | slot_evt;
      for (int s = 0; s < SLOTS; s++) begin
        if (gnt[s]) count_r[s] <= ERR_CNT_W'(slot_evt[s]);
        else if (slot_evt[s]) count_r[s] <= count_r[s] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_evt[s] && !(pending_r[s] && !gnt[s])) begin
        addr_r[s] <= (s < 2 * N) ? i_addr[s%N] : '0;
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

  // The grant is one-hot, so the report is an OR of the granted slot
  kh_err_evt_t report_evt;

  always_comb begin
    report_evt = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (gnt[s]) begin
        report_evt.count = report_evt.count | count_r[s];
        if (s >= 2 * N) begin
          report_evt.kind = EVT_ERR_STRAY_DAT;
          report_evt.port = report_evt.port | i_stray_port[s-2*N];
        end else begin
          report_evt.kind = (s >= N) ? EVT_ERR_SRC_ID : EVT_ERR_NO_CREDIT;
          report_evt.port = report_evt.port | i_port[s%N];
        end
        report_evt.addr  = report_evt.addr | addr_r[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (report) o_err <= report_evt;
  end

  // Busy until the report register has dropped again
  assign o_busy = report || o_err_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Round robin serves a held slot within SLOTS cycles, one error a cycle each
  for (genvar s = 0; s < SLOTS; s++) begin : g_check
    a_count_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r[s] |-> (count_r[s] <= ERR_CNT_W'(SLOTS)));
  end
`endif

endmodule
