// =============================================================================
// tb_link_rx_dat.sv  Data receive buffer order, credits and gating
// =============================================================================

module tb_link_rx_dat;

  localparam int WIDTH = 24;
  localparam int CHANS = 2;
  localparam int WINDOW = 2000;
  localparam int CYCLES = 6000;

  localparam int PHASE_STREAM = 0;
  localparam int PHASE_RANDOM = 1;
  localparam int PHASE_HOLD = 2;
  localparam int PHASE_STOP = 3;

  logic i_clk = 1'b0;
  logic i_rst_n;
  int   seed;
  int   phase;
  logic run;

  always #1 i_clk = ~i_clk;

  // ---------------------------------------------------------------------------
  // One channel per buffer depth: RN data (3) and SN-F data (4)
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < CHANS; c++) begin : g_chan
    localparam int DEPTH = 3 + c;

    logic             flitv;
    logic [WIDTH-1:0] flit;
    logic             lcrd_return;
    logic             drop;
    logic             lcrdv;
    logic             valid;
    logic [WIDTH-1:0] flit_out;
    logic             ready;
    logic             push;
    logic             no_credit;
    logic             crd_clear;
    logic             busy;
    logic             cg_en;
    logic             gclk;

    int               held;
    int               fails;
    int               checks;
    int               taken;
    int               pushed;
    int               popped;
    int               dropped;
    int               returned;
    int               writes;
    int               window_pushes;
    logic [WIDTH-1:0] expect_q      [$];

    // Channel enable as the link forms it
    assign cg_en = flitv || lcrdv || busy;

    kh_clkgate u_cg (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_en     (cg_en),
        .i_test_en(1'b0),
        .o_gclk   (gclk)
    );

    kh_link_rx_chan #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk        (i_clk),
        .i_gclk       (gclk),
        .i_cg_en      (cg_en),
        .i_rst_n      (i_rst_n),
        .i_run        (run),
        .i_flitv      (flitv),
        .i_flit       (flit),
        .i_lcrd_return(lcrd_return),
        .i_drop       (drop),
        .o_lcrdv      (lcrdv),
        .o_valid      (valid),
        .o_flit       (flit_out),
        .i_ready      (ready),
        .o_push       (push),
        .o_no_credit  (no_credit),
        .o_crd_clear  (crd_clear),
        .o_busy       (busy)
    );

    // Entry clocks, counted edge by edge
    for (genvar e = 0; e < DEPTH; e++) begin : g_count
      always @(posedge u_dut.g_buffer.entry_gclk[e]) begin
        if (i_rst_n) writes++;
      end
    end

    // Partner and consumer, driven on the falling edge. The partner counts
    // a credit at the edge after it is offered and may spend it in the next
    // cycle, as a transmitter with registered credits does.
    always @(negedge i_clk) begin
      if (!i_rst_n) begin
        flitv       <= 1'b0;
        flit        <= '0;
        lcrd_return <= 1'b0;
        drop        <= 1'b0;
        ready       <= 1'b0;
      end else begin
        flit        <= WIDTH'($urandom);
        lcrd_return <= 1'b0;
        drop        <= 1'b0;
        case (phase)
          PHASE_STREAM: begin
            flitv <= held > 0;
            ready <= 1'b1;
          end
          PHASE_RANDOM: begin
            flitv <= (held > 0) && ($urandom_range(99) < 70);
            drop  <= $urandom_range(99) < 5;
            ready <= $urandom_range(99) < 60;
          end
          PHASE_HOLD: begin
            flitv <= 1'b0;
            ready <= 1'b1;
          end
          default: begin
            flitv       <= held > 0;
            lcrd_return <= 1'b1;
            ready       <= $urandom_range(99) < 50;
          end
        endcase
      end
    end

    // Scoreboard
    always @(posedge i_clk) begin
      if (i_rst_n) begin
        if (valid && ready) begin
          checks++;
          popped++;
          if (expect_q.size() == 0) begin
            fails++;
            $display("FAIL: depth %0d presents a flit with none held", DEPTH);
          end else if (flit_out !== expect_q.pop_front()) begin
            fails++;
            $display("FAIL: depth %0d flit out of order at %0t", DEPTH, $time);
          end
        end
        if (flitv && !no_credit) begin
          taken++;
          if (lcrd_return) returned++;
          else if (drop) dropped++;
        end
        if (push) begin
          pushed++;
          window_pushes++;
          expect_q.push_back(flit);
        end
        if (flitv && no_credit) begin
          fails++;
          $display("FAIL: depth %0d flit sent without a credit", DEPTH);
        end
        held = held + int'(lcrdv) - int'(flitv);
        if (held > DEPTH) begin
          fails++;
          $display("FAIL: depth %0d partner holds %0d credits", DEPTH, held);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  int fails;
  int checks;

  task automatic clear_windows();
    g_chan[0].window_pushes = 0;
    g_chan[1].window_pushes = 0;
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      fails++;
      $display("FAIL: %s", what);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    phase   = PHASE_STREAM;
    run     = 1'b0;
    i_rst_n = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    @(negedge i_clk);
    run = 1'b1;

    // Full rate: after the credits are out, one flit a cycle on each channel
    repeat (20) @(negedge i_clk);
    clear_windows();
    repeat (WINDOW) @(negedge i_clk);
    check(g_chan[0].window_pushes >= WINDOW - 1, $sformatf(
          "depth 3 carried %0d flits in %0d cycles", g_chan[0].window_pushes, WINDOW));
    check(g_chan[1].window_pushes >= WINDOW - 1, $sformatf(
          "depth 4 carried %0d flits in %0d cycles", g_chan[1].window_pushes, WINDOW));

    // Random traffic, drops and a slow consumer, then a stop in which the
    // partner returns every credit it holds. Every other stop follows a pause
    // in which the partner gathers all the credits.
    for (int round = 0; round < 4; round++) begin
      phase = PHASE_RANDOM;
      repeat (CYCLES / 4) @(negedge i_clk);
      if (round % 2 == 0) begin
        phase = PHASE_HOLD;
        repeat (20) @(negedge i_clk);
      end
      phase = PHASE_STOP;
      run   = 1'b0;
      repeat (40) @(negedge i_clk);
      check((g_chan[0].held == 0) && (g_chan[1].held == 0), "partner still holds credits");
      check(!g_chan[0].busy && !g_chan[1].busy, "a buffer still holds flits in STOP");
      check(!g_chan[0].cg_en && !g_chan[1].cg_en, "a channel enable is high while idle");
      check(g_chan[0].crd_clear && g_chan[1].crd_clear, "credits not clear in STOP");
      run   = 1'b1;
      phase = PHASE_STREAM;
      repeat (50) @(negedge i_clk);
    end

    phase = PHASE_STOP;
    run   = 1'b0;
    repeat (40) @(negedge i_clk);

    // Each flit taken on a credit, returned credits and dropped flits
    // included, opens exactly one entry gate for one edge
    for (int c = 0; c < CHANS; c++) begin
      case (c)
        0: begin
          check(g_chan[0].writes == g_chan[0].taken, $sformatf(
                "depth 3: %0d entry clock edges for %0d flits taken",
                g_chan[0].writes, g_chan[0].taken));
          check(g_chan[0].popped == g_chan[0].pushed, "depth 3: flits left behind");
          check((g_chan[0].dropped > 20) && (g_chan[0].returned >= 6), "depth 3: too few cases");
        end
        default: begin
          check(g_chan[1].writes == g_chan[1].taken, $sformatf(
                "depth 4: %0d entry clock edges for %0d flits taken",
                g_chan[1].writes, g_chan[1].taken));
          check(g_chan[1].popped == g_chan[1].pushed, "depth 4: flits left behind");
          check((g_chan[1].dropped > 20) && (g_chan[1].returned >= 8), "depth 4: too few cases");
        end
      endcase
    end

    fails  += g_chan[0].fails + g_chan[1].fails;
    checks += g_chan[0].checks + g_chan[1].checks;
    $display("data buffer unit testbench: %0d and %0d flits taken, %0d and %0d entry writes",
             g_chan[0].taken, g_chan[1].taken, g_chan[0].writes, g_chan[1].writes);
    $display("data buffer unit testbench: %0d and %0d dropped, %0d and %0d credits returned",
             g_chan[0].dropped, g_chan[1].dropped, g_chan[0].returned, g_chan[1].returned);
    $display("data buffer unit testbench: %0d checks, %0d failed", checks, fails);
    if (fails == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    if (fails != 0) $error("data buffer unit testbench failed");
    $finish;
  end

endmodule
