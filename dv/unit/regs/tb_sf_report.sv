// =============================================================================
// tb_sf_report.sv  SF bank error report at every offset
// =============================================================================

module tb_sf_report;

  import kh_pkg::*;
  import kh_sf_pkg::*;

  logic i_clk = 1'b0;
  logic i_rst_n;

  always #1 i_clk = ~i_clk;

  `include "kh_tb_offsets.svh"

  kh_line_t                   line;
  logic                       err;
  logic                       dbe;
  logic        [         1:0] err_pend;
  logic                       err_valid;
  kh_err_evt_t                err_evt;
  logic                       ack;
  logic                       hold;
  logic        [SF_OCC_W-1:0] occupancy;
  logic                       occ_change;
  logic                       gclk;
  logic                       cg_en;

  // The bank arbiter acknowledges the report it takes, and holds it off
  // while another bank's report goes first
  assign ack   = err_valid && !hold;
  assign cg_en = err || (err_pend != '0) || ack;

  kh_clkgate u_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (cg_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  kh_sf_report u_dut (
      .i_clk       (i_clk),
      .i_gclk      (gclk),
      .i_cg_en     (cg_en),
      .i_rst_n     (i_rst_n),
      .i_line      (line),
      .i_err       (err),
      .i_dbe       (dbe),
      .o_err_pend  (err_pend),
      .o_err_valid (err_valid),
      .o_err       (err_evt),
      .i_err_ack   (ack),
      .i_occ_inc   (1'b0),
      .i_occ_drop  (1'b0),
      .i_occ_dbe   ('0),
      .i_occ_gone  ('0),
      .i_rc_start  (1'b0),
      .i_rc_end    (1'b0),
      .i_rc_live   ('0),
      .i_rc_inc    (1'b0),
      .i_rc_drop   (1'b0),
      .i_rc_dbe    ('0),
      .o_occupancy (occupancy),
      .o_occ_change(occ_change)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  // Lines of the errors raised and not yet reported, oldest first, per kind.
  // A report of count c carries the oldest line and covers the c oldest.
  kh_line_t waiting[2][$];
  int       merged;

  always @(posedge i_clk) begin
    if (i_rst_n && err) waiting[int'(dbe)].push_back(line);
    if (i_rst_n && ack) begin
      int kind;
      kind = (err_evt.kind == EVT_ERR_SF_UNCORRECTED) ? 1 : 0;
      check(
          err_evt.kind inside {EVT_ERR_SF_CORRECTED, EVT_ERR_SF_UNCORRECTED} &&
            err_evt.port == (RN_W + 1)'(NODE_HN) && err_evt.count != '0 &&
            int'(err_evt.count) <= waiting[kind].size(),
          $sformatf("report %p matches held errors", err_evt));
      if (waiting[kind].size() != 0) begin
        check(err_evt.addr == {waiting[kind][0], 6'd0}, $sformatf(
              "report %p carries the oldest line %h", err_evt, waiting[kind][0]));
      end
      if (err_evt.count > 1) merged++;
      repeat (int'(err_evt.count)) if (waiting[kind].size() != 0) void'(waiting[kind].pop_front());
    end
  end

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  task automatic reset_dut();
    @(negedge i_clk);
    err     = 1'b0;
    dbe     = 1'b0;
    hold    = 1'b0;
    line    = '0;
    i_rst_n = 1'b0;
    repeat (3) @(negedge i_clk);
    i_rst_n = 1'b1;
    waiting[0].delete();
    waiting[1].delete();
  endtask

  // Error a in step 4 and error b in step 4 + offset, each a corrected or an
  // uncorrectable entry. With load the acknowledge is held off from step 3 to
  // step 9, so later errors meet waiting reports.
  task automatic pair(input bit a_dbe, input bit b_dbe, input int offset, input bit load,
                      output bit ok);
    int fails_before;
    fails_before = fails;
    reset_dut();
    for (int step = 0; step < 12; step++) begin
      @(negedge i_clk);
      err  = 1'b0;
      dbe  = 1'b0;
      line = kh_line_t'({$urandom, $urandom});
      hold = load && step >= 3 && step < 10;
      if (step == 4 || step == 4 + offset) begin
        err = 1'b1;
        dbe = (step == 4) ? a_dbe : b_dbe;
      end
    end
    @(negedge i_clk);
    err  = 1'b0;
    hold = 1'b0;
    repeat (8) @(negedge i_clk);
    check(err_pend == '0 && !err_valid, "every report has left");
    check(waiting[0].size() == 0 && waiting[1].size() == 0, $sformatf(
          "%0d corrected and %0d uncorrectable errors never reported",
          waiting[0].size(),
          waiting[1].size()
          ));
    ok = (fails == fails_before);
  endtask

  // Pairs: corrected twice, corrected then uncorrectable, uncorrectable twice.
  // A bank reports one lookup a cycle, so two errors never share a cycle.
  function automatic bit can_share_cycle(input int index);
    return 1'b0;
  endfunction

  task automatic offset_case(input int index, input int offset, input int variant, output bit ok);
    pair(index == 2, index >= 1, offset, variant[0], ok);
  endtask

  initial begin
    bench_start();
    merged  = 0;
    err     = 1'b0;
    dbe     = 1'b0;
    hold    = 1'b0;
    line    = '0;
    i_rst_n = 1'b0;

    sweep_offsets("SF bank error report",
                  '{"corrected twice", "corrected, uncorr.", "uncorrectable twice"}, 2);

    check(merged > 0, "no report stood for more than one error");
    $display("    %0d reports stood for more than one error", merged);
    bench_finish("SF bank error report");
  end

endmodule
