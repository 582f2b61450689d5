// =============================================================================
// kh_tb_offsets.svh  Two-event offset sweep for unit testbenches
// =============================================================================

// Included in a testbench module after its clock. The module supplies the
// task offset_case (one case of a pair at one offset) and the function
// can_share_cycle (whether the pair's two events may fall in one cycle).

localparam int OFFSET_MAX = 3;
localparam int OFFSET_SPAN = 2 * OFFSET_MAX + 1;
localparam int MAX_PAIRS = 8;
localparam int LABEL_WIDTH = 24;

int seed;
int cycle;
int checks;
int fails;

always @(posedge i_clk) cycle <= cycle + 1;

// ---------------------------------------------------------------------------
// Checks
// ---------------------------------------------------------------------------

task automatic check(input bit ok, input string what);
  checks++;
  if (!ok) begin
    fails++;
    $display("    FAIL at cycle %0d: %s", cycle, what);
  end
endtask

task automatic bench_start();
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  checks = 0;
  fails  = 0;
  cycle  = 0;
endtask

task automatic bench_finish(input string name);
  $display("%s unit testbench: %0d checks, %0d failed", name, checks, fails);
  if (fails == 0) $display("1 passed, 0 failed");
  else $display("0 passed, 1 failed");
  if (fails != 0) $error("%s unit testbench failed", name);
  $finish;
endtask

// ---------------------------------------------------------------------------
// Sweep
// ---------------------------------------------------------------------------

// Every pair at every offset, each in the given number of variants. The
// closing table gives the failed cases per pair and offset. A dash marks a
// cell where no case ran, so an offset left out shows as a dash and never as
// a clean zero.
task automatic sweep_offsets(input string title, input string names[$], input int variants);
  int    failed[MAX_PAIRS][OFFSET_SPAN];
  int    ran   [MAX_PAIRS][OFFSET_SPAN];
  int    cases;
  int    bad;
  bit    ok;
  string row;

  if (names.size() > MAX_PAIRS)
    $fatal(1, "%s: %0d pairs, at most %0d", title, names.size(), MAX_PAIRS);
  cases = 0;
  bad   = 0;
  for (int pair = 0; pair < names.size(); pair++) begin
    for (int offset = -OFFSET_MAX; offset <= OFFSET_MAX; offset++) begin
      failed[pair][offset+OFFSET_MAX] = 0;
      ran[pair][offset+OFFSET_MAX]    = 0;
      if (offset == 0 && !can_share_cycle(pair)) continue;
      for (int variant = 0; variant < variants; variant++) begin
        offset_case(pair, offset, variant, ok);
        cases++;
        ran[pair][offset+OFFSET_MAX]++;
        if (!ok) begin
          failed[pair][offset+OFFSET_MAX]++;
          bad++;
        end
      end
    end
  end

  $display("%s: %0d cases, %0d failed; failed per pair, offsets -%0d to +%0d:", title, cases, bad,
           OFFSET_MAX, OFFSET_MAX);
  for (int pair = 0; pair < names.size(); pair++) begin
    row = {"  ", names[pair]};
    while (row.len() < LABEL_WIDTH) row = {row, " "};
    for (int offset = -OFFSET_MAX; offset <= OFFSET_MAX; offset++) begin
      if (ran[pair][offset+OFFSET_MAX] == 0) row = {row, "  -"};
      else row = {row, $sformatf(" %2d", failed[pair][offset+OFFSET_MAX])};
    end
    $display("%s", row);
  end
endtask
