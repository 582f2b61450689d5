// =============================================================================
// kh_link_err.sv  Link error collection, one report per cycle
// =============================================================================

module kh_link_err #(
    parameter int N = 2,
    parameter int S = 1,
    localparam int SLOTS = 2 * N + S,
    localparam int IDX_W = $clog2(SLOTS),
    localparam int GROUP = 16,
    localparam int COPIES = (2 * N + GROUP - 1) / GROUP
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
  kh_addr_t [    2*N-1:0]   addr_r;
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
  // Address enables
  // ---------------------------------------------------------------------------

  // Each group of slots with an address takes its enables from a copy of the
  // held flags and an arbiter of its own, so that no flag drives the enables
  // of every address. The copies load the flags' next value in every cycle,
  // so they match them from reset on, and are kept apart in synthesis.
  (* keep *) logic [COPIES-1:0][SLOTS-1:0] pending_copy_r;
  logic [COPIES-1:0][SLOTS-1:0] copy_gnt;
  logic [    2*N-1:0]           addr_load;

  for (genvar g = 0; g < COPIES; g++) begin : g_copy
    /* verilator lint_off UNUSEDSIGNAL */  // each copy serves its own group
    logic [IDX_W-1:0] copy_idx;
    /* verilator lint_on UNUSEDSIGNAL */

    kh_rr_arb #(
        .N(SLOTS)
    ) u_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (pending_copy_r[g]),
        .i_advance(pending_copy_r[g] != '0),
        .o_gnt    (copy_gnt[g]),
        .o_gnt_idx(copy_idx)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_copy_r[g] <= '0;
      end else begin
        pending_copy_r[g] <= (pending_copy_r[g] & ~copy_gnt[g]) | slot_evt;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < 2 * N; s++) begin
      addr_load[s] = slot_evt[s] && !(pending_copy_r[s/GROUP][s] && !copy_gnt[s/GROUP][s]);
    end
  end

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

  // Stray data carries no address
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2 * N; s++) begin
      if (addr_load[s]) addr_r[s] <= i_addr[s%N];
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
          report_evt.addr = report_evt.addr | addr_r[s];
        end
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

  // The copies move only on a new error or a report, which the ingress
  // clock enable covers
  for (genvar g = 0; g < COPIES; g++) begin : g_copy_check
    a_copy_agrees :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pending_copy_r[g] == pending_r) && (copy_gnt[g] == gnt))
    else $error("link error flag copy differs from the held flags");
    a_copy_moves_on_error :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$stable(pending_copy_r[g]) |-> $past((slot_evt != '0) || report));
  end
`endif

endmodule
