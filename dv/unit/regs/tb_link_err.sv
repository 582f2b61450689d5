// =============================================================================
// tb_link_err.sv  Error merging of the link error collector
// =============================================================================

module tb_link_err;

  import kh_pkg::*;

  localparam int N = 40;
  localparam int S = 3;
  localparam int CYCLES = 400;

  logic i_clk = 1'b0;
  logic i_rst_n;

  always #1 i_clk = ~i_clk;

  `include "kh_tb_offsets.svh"

  logic        [N-1:0]         evt;
  logic        [N-1:0]         src_id;
  logic        [N-1:0][RN_W:0] port;
  kh_addr_t    [N-1:0]         addr;
  logic        [S-1:0]         stray;
  logic        [S-1:0][RN_W:0] stray_port;
  logic                        err_valid;
  kh_err_evt_t                 err;
  logic                        busy;

  kh_link_err #(
      .N(N),
      .S(S)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_evt       (evt),
      .i_src_id    (src_id),
      .i_port      (port),
      .i_addr      (addr),
      .i_stray     (stray),
      .i_stray_port(stray_port),
      .o_err_valid (err_valid),
      .o_err       (err),
      .o_busy      (busy)
  );

  // Errors raised and not yet reported, oldest first, per input and kind. A
  // report of count c must carry the address of the oldest and covers the c
  // oldest, whatever order the collector serves its inputs in.
  kh_addr_t waiting[N][2][$];
  int       stray_waiting[S];
  int       raised;
  int       reported;
  int       strays;

  always_comb begin
    for (int i = 0; i < N; i++) port[i] = (RN_W + 1)'(i % 16);
    for (int j = 0; j < S; j++) stray_port[j] = (RN_W + 1)'(2 * j + 1);
  end

  // The low address byte names the input. Stray data carries no address, so
  // its report is matched by port.
  always @(posedge i_clk) begin
    if (i_rst_n && err_valid && err.kind == EVT_ERR_STRAY_DAT) begin
      int stray_index;
      stray_index = -1;
      for (int j = 0; j < S; j++) if (err.port == stray_port[j]) stray_index = j;
      checks++;
      if (stray_index < 0 || err.count == '0 || err.addr != '0 ||
          int'(err.count) > stray_waiting[stray_index]) begin
        fails++;
        $display("FAIL: stray report %p matches no held stray data", err);
      end else begin
        stray_waiting[stray_index] -= int'(err.count);
        reported += int'(err.count);
      end
    end else if (i_rst_n && err_valid) begin
      int input_index;
      int kind;
      input_index = int'(err.addr[7:0]);
      kind        = (err.kind == EVT_ERR_SRC_ID) ? 1 : 0;
      checks++;
      if (input_index >= N || !(err.kind inside {EVT_ERR_SRC_ID, EVT_ERR_NO_CREDIT}) ||
          err.count == '0 || int'(err.count) > waiting[input_index][kind].size()) begin
        fails++;
        $display("FAIL: report %p matches no held errors", err);
      end else begin
        if (err.port != port[input_index]) begin
          fails++;
          $display("FAIL: input %0d reported with port %0d", input_index, err.port);
        end
        if (err.addr != waiting[input_index][kind][0]) begin
          fails++;
          $display("FAIL: input %0d kind %0d report is not the oldest held error", input_index,
                   kind);
        end
        repeat (int'(err.count)) void'(waiting[input_index][kind].pop_front());
        reported += int'(err.count);
      end
    end
  end

  // Errors left unreported are dropped once counted, so the next case starts
  // clean
  task automatic check_drained();
    for (int i = 0; i < N; i++) begin
      for (int k = 0; k < 2; k++) begin
        check(waiting[i][k].size() == 0,
              $sformatf("input %0d kind %0d has %0d errors never reported", i, k,
                        waiting[i][k].size()));
        waiting[i][k].delete();
      end
    end
    for (int j = 0; j < S; j++) begin
      check(stray_waiting[j] == 0,
            $sformatf("stray input %0d has %0d errors never reported", j, stray_waiting[j]));
      stray_waiting[j] = 0;
    end
  endtask

  task automatic note_raised();
    @(posedge i_clk);
    for (int j = 0; j < S; j++) begin
      if (stray[j]) begin
        stray_waiting[j]++;
        raised++;
        strays++;
      end
    end
    for (int i = 0; i < N; i++) begin
      if (evt[i]) begin
        waiting[i][src_id[i] ? 1 : 0].push_back(addr[i]);
        raised++;
      end
    end
  endtask

  task automatic drive(input int cycles, input int percent);
    for (int c = 0; c < cycles; c++) begin
      @(negedge i_clk);
      for (int i = 0; i < N; i++) begin
        evt[i]    = ($urandom_range(99) < percent);
        src_id[i] = 1'($urandom_range(1));
        addr[i]   = {20'(c), 16'($urandom), 8'(i)};
      end
      for (int j = 0; j < S; j++) stray[j] = ($urandom_range(99) < percent);
      note_raised();
    end
    @(negedge i_clk);
    evt   = '0;
    stray = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Two errors at every offset
  // ---------------------------------------------------------------------------

  // One error of a pair: a credit or source ID error of an input, or stray data
  typedef struct {
    bit stray;
    int index;
    bit src_id;
  } raise_t;

  task automatic raise_now(input raise_t r, input int step);
    if (r.stray) begin
      stray[r.index] = 1'b1;
    end else begin
      evt[r.index]    = 1'b1;
      src_id[r.index] = r.src_id;
      addr[r.index]   = {20'(step), 16'($urandom), 8'(r.index)};
    end
  endtask

  // Error a in step 6 and error b in step 6 + offset. With load, every other
  // input raises a credit error in step 4, so both wait behind a full round.
  task automatic pair(input raise_t a, input raise_t b, input int offset, input bit load,
                      output bit ok);
    int fails_before;
    fails_before = fails;
    for (int step = 0; step < 12; step++) begin
      @(negedge i_clk);
      evt   = '0;
      stray = '0;
      if (load && step == 4) begin
        for (int i = 0; i < N; i++) begin
          if ((a.stray || i != a.index) && (b.stray || i != b.index)) begin
            raise_now('{stray: 1'b0, index: i, src_id: 1'b0}, step);
          end
        end
      end
      if (step == 6) raise_now(a, step);
      if (step == 6 + offset) raise_now(b, step);
      note_raised();
    end
    @(negedge i_clk);
    evt   = '0;
    stray = '0;
    repeat (2 * (2 * N + S) + 4) @(negedge i_clk);
    check(!busy, "collector still busy after the drain");
    check_drained();
    ok = (fails == fails_before);
  endtask

  // Kept as variables, since Verilator faults on a parameter array of structs
  raise_t pair_a[6] = '{
      '{1'b0, 3, 1'b0},
      '{1'b0, 3, 1'b0},
      '{1'b0, 3, 1'b0},
      '{1'b0, N - 1, 1'b1},
      '{1'b1, 0, 1'b0},
      '{1'b1, 1, 1'b0}
  };
  raise_t pair_b[6] = '{
      '{1'b0, 17, 1'b1},
      '{1'b0, 3, 1'b1},
      '{1'b0, 3, 1'b0},
      '{1'b1, S - 1, 1'b0},
      '{1'b1, 2, 1'b0},
      '{1'b1, 1, 1'b0}
  };

  // One flit a cycle on an input, and one stray a cycle on a stray input
  function automatic bit can_share_cycle(input int index);
    return pair_a[index].stray != pair_b[index].stray || pair_a[index].index != pair_b[index].index;
  endfunction

  task automatic offset_case(input int index, input int offset, input int variant, output bit ok);
    pair(pair_a[index], pair_b[index], offset, variant[0], ok);
  endtask

  initial begin
    bench_start();
    raised   = 0;
    reported = 0;
    strays   = 0;
    evt      = '0;
    stray    = '0;
    for (int j = 0; j < S; j++) stray_waiting[j] = 0;
    src_id  = '0;
    addr    = '0;
    i_rst_n = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;

    // A flood on every input, then a sparse stream, then a drain
    drive(CYCLES, 90);
    drive(CYCLES, 5);
    repeat (4 * N) @(negedge i_clk);
    sweep_offsets("two errors",
                  '{
                      "two inputs",
                      "one input, both kinds",
                      "one input twice",
                      "input, stray",
                      "two strays",
                      "one stray twice"
                  },
                  2);

    check_drained();
    check(strays >= CYCLES * S / 2, $sformatf("only %0d stray errors raised", strays));
    check(raised == reported && raised >= CYCLES * N / 2,
          $sformatf("%0d errors raised, %0d reported", raised, reported));
    bench_finish("link error");
  end

endmodule
