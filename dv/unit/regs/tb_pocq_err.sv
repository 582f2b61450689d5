// =============================================================================
// tb_pocq_err.sv  Tracker error reports at every offset
// =============================================================================

module tb_pocq_err;

  import kh_pkg::*;

  localparam int BUSY_PORT = NUM_RN - 1;
  localparam int DRAIN = 4 * NUM_CTX + 4 * NUM_RN;

  logic i_clk = 1'b0;
  logic i_rst_n;

  always #1 i_clk = ~i_clk;

  `include "kh_tb_offsets.svh"

  logic        [ NUM_RN-1:0] stray;
  logic        [NUM_CTX-1:0] err_req;
  kh_err_evt_t [NUM_CTX-1:0] err_pay;
  logic        [NUM_CTX-1:0] err_gnt;
  logic                      err_valid;
  kh_err_evt_t               err;
  logic                      busy;
  logic                      cg_en;

  // The tracker's enable covers every CompAck and every valid context, of
  // which these are the terms that bear on the error report
  assign cg_en = (stray != '0) || (err_req != '0) || busy;

  kh_pocq_err u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cg_en         (cg_en),
      .i_comp_ack_stray(stray),
      .i_err_req       (err_req),
      .i_err_pay       (err_pay),
      .o_err_gnt       (err_gnt),
      .o_err_valid     (err_valid),
      .o_err           (err),
      .o_busy          (busy)
  );

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------

  // Each context holds one report of its kind. An error raised while the
  // report waits is merged into it, and one raised in the cycle of its grant
  // starts a new report. The address names the context.
  logic [NUM_CTX-1:0] raise;
  int                 waiting[NUM_CTX];

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      err_req[c]       = (waiting[c] != 0);
      err_pay[c]       = '0;
      err_pay[c].count = ERR_CNT_W'(waiting[c]);
      err_pay[c].kind  = EVT_ERR_SN_RESP;
      err_pay[c].port  = (RN_W + 1)'(NODE_SN_BASE + (c % 2));
      err_pay[c].addr  = kh_addr_t'({16'hA000 + 16'(c), 6'd0});
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!i_rst_n) waiting[c] <= 0;
      else waiting[c] <= (err_gnt[c] ? 0 : waiting[c]) + int'(raise[c]);
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  int merged;
  int raised_ctx   [NUM_CTX];
  int reported_ctx [NUM_CTX];
  int raised_port  [NUM_RN];
  int reported_port[NUM_RN];

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) raised_ctx[c] += int'(raise[c]);
      for (int p = 0; p < NUM_RN; p++) raised_port[p] += int'(stray[p]);
      if (err_valid && err.kind == EVT_ERR_STRAY_RSP) begin
        check(err_gnt == '0, "no context granted beside a stray CompAck report");
        check(int'(err.port) < NUM_RN && err.count != '0 && err.addr == '0, $sformatf(
              "stray CompAck report %p", err));
        if (int'(err.port) < NUM_RN) reported_port[err.port] += int'(err.count);
      end else if (err_valid) begin
        int c;
        c = int'(err.addr[21:6]) - 'hA000;
        check(c >= 0 && c < NUM_CTX && err_gnt == (NUM_CTX'(1) << c), $sformatf(
              "report %p goes with the grant %h", err, err_gnt));
        if (c >= 0 && c < NUM_CTX) begin
          check(err == err_pay[c], $sformatf("report %p is context %0d's", err, c));
          reported_ctx[c] += int'(err.count);
          if (err.count > 1) merged++;
        end
      end else begin
        check(err_gnt == '0, "no grant without a report");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  typedef enum {
    SRC_CTX_A,
    SRC_CTX_B,
    SRC_PORT_A,
    SRC_PORT_B
  } src_e;

  // Contexts and ports of a case: the first and last context, a victim
  // context and a middle entry, and the lowest and a middle port
  int ctx_pick [2];
  int port_pick[2];

  task automatic reset_dut();
    @(negedge i_clk);
    raise   = '0;
    stray   = '0;
    i_rst_n = 1'b0;
    repeat (3) @(negedge i_clk);
    i_rst_n = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      raised_ctx[c]   = 0;
      reported_ctx[c] = 0;
    end
    for (int p = 0; p < NUM_RN; p++) begin
      raised_port[p]   = 0;
      reported_port[p] = 0;
    end
  endtask

  task automatic drive(input src_e src);
    unique case (src)
      SRC_CTX_A:  raise[ctx_pick[0]] = 1'b1;
      SRC_CTX_B:  raise[ctx_pick[1]] = 1'b1;
      SRC_PORT_A: stray[port_pick[0]] = 1'b1;
      default:    stray[port_pick[1]] = 1'b1;
    endcase
  endtask

  // Source a raises its error in step 8 and source b in step 8 + offset. A
  // busy case first raises an error in every other context, and a stray
  // CompAck every cycle on the last port, so both errors meet waiting reports.
  task automatic pair(input src_e a, input src_e b, input int offset, input bit load,
                      output bit ok);
    int fails_before;
    fails_before = fails;
    reset_dut();
    for (int s = 0; s < 16; s++) begin
      @(negedge i_clk);
      raise = '0;
      stray = '0;
      if (load) begin
        if (s < 12) stray[BUSY_PORT] = 1'b1;
        if (s == 4) begin
          for (int c = 0; c < NUM_CTX; c++) raise[c] = (c != ctx_pick[0]) && (c != ctx_pick[1]);
        end
      end
      if (s == 8) drive(a);
      if (s == 8 + offset) drive(b);
    end
    @(negedge i_clk);
    raise = '0;
    stray = '0;
    repeat (DRAIN) @(negedge i_clk);
    check(err_req == '0 && !busy && !err_valid, "every report has left after the drain");
    for (int c = 0; c < NUM_CTX; c++) begin
      check(reported_ctx[c] == raised_ctx[c], $sformatf(
            "context %0d: %0d errors raised, %0d reported", c, raised_ctx[c], reported_ctx[c]));
    end
    for (int p = 0; p < NUM_RN; p++) begin
      check(reported_port[p] == raised_port[p], $sformatf(
            "port %0d: %0d stray CompAcks, %0d reported", p, raised_port[p], reported_port[p]));
    end
    ok = (fails == fails_before);
  endtask

  localparam src_e PAIR_A[5] = '{SRC_CTX_A, SRC_CTX_A, SRC_CTX_A, SRC_PORT_A, SRC_PORT_A};
  localparam src_e PAIR_B[5] = '{SRC_CTX_B, SRC_CTX_A, SRC_PORT_A, SRC_PORT_B, SRC_PORT_A};

  // A context or a port raises one error a cycle
  function automatic bit can_share_cycle(input int index);
    return PAIR_A[index] != PAIR_B[index];
  endfunction

  // Variants 0 to 3 start at a different first context and port, and 4 to 7
  // repeat them busy
  task automatic offset_case(input int index, input int offset, input int variant, output bit ok);
    ctx_pick[0]  = (variant % 4 == 0) ? 0 : (variant % 4 == 1) ? NUM_CTX - 1 :
                   (variant % 4 == 2) ? NUM_TRK : NUM_TRK / 2;
    ctx_pick[1] = (ctx_pick[0] + 1 + $urandom_range(NUM_CTX - 2)) % NUM_CTX;
    port_pick[0] = (variant % 2) ? NUM_RN / 2 : 0;
    port_pick[1] = (port_pick[0] + 1 + $urandom_range(NUM_RN - 3)) % (NUM_RN - 1);
    pair(PAIR_A[index], PAIR_B[index], offset, variant >= 4, ok);
  endtask

  initial begin
    bench_start();
    merged  = 0;
    raise   = '0;
    stray   = '0;
    i_rst_n = 1'b0;

    sweep_offsets("tracker error report",
                  '{
                      "context, context",
                      "one context twice",
                      "context, stray",
                      "stray, stray",
                      "one port twice"
                  },
                  8);

    // The busy cases must have made some errors meet a waiting report
    check(merged > 0, "no report stood for more than one error");
    $display("    %0d reports stood for more than one error", merged);
    bench_finish("tracker error report");
  end

endmodule
