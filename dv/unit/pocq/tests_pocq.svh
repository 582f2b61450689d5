// =============================================================================
// tests_pocq.svh  Directed and random cases of the tracker testbench
// =============================================================================

int    tests_run;
int    tests_failed;
int    test_fails_before;
string test_name;

// A test is counted when the next one starts, so that the checks made after
// the tracker drained count towards it
task automatic close_test();
  if (test_name != "") begin
    tests_run++;
    if (fails != test_fails_before) begin
      tests_failed++;
      $display("    %s FAILED", test_name);
    end
  end
  test_name = "";
endtask

task automatic begin_test(input string name);
  close_test();
  reset_all();
  test_fails_before = fails;
  test_name         = name;
  $display("--- %s", name);
endtask

task automatic end_test(input string name);
  wait_idle(name);
endtask

task automatic inject_victim(input int vb, input kh_line_t line, input kh_rnf_vec_t presence,
                             input bit uniq);
  ev_t ev;
  ev = '{default: 0};
  ev.kind            = EV_VICTIM;
  ev.due             = cycle + 1;
  ev.victim.vb       = VB_W'(vb);
  ev.victim.line     = line;
  ev.victim.presence = presence;
  ev.victim.uniq     = uniq;
  schedule(ev);
  repeat (2) @(posedge i_clk);
endtask

task automatic send_ack(input int txn);
  ev_t ev;
  ev = '{default: 0};
  ev.kind = EV_ACK;
  ev.ctx  = txns[txn].ctx;
  ev.port = txns[txn].port;
  ev.due  = cycle + 1;
  foreach (ctx_txn[c]) if (ctx_txn[c] == txn) ev.ctx = c;
  schedule(ev);
  repeat (2) @(posedge i_clk);
endtask

function automatic int ctx_of(input int txn);
  foreach (ctx_txn[c]) if (ctx_txn[c] == txn) return c;
  return -1;
endfunction

function automatic kh_rnf_vec_t bit_of(input int n);
  return kh_rnf_vec_t'(1) << n;
endfunction

// -----------------------------------------------------------------------------
// Reads
// -----------------------------------------------------------------------------

task automatic t_read_no_snp();
  int a;
  begin_test("read_no_snp");
  issue(1, REQ_READ_NO_SNP, 8, line_of(16), 1'b0);
  a = txns[1].alloc_cycle;
  end_test("read_no_snp");
  check(lkup_log.size() == 0, "ReadNoSnp looked up");
  check(rd_log.size() == 1 && rd_log[0].mode == RD_DMT && rd_log[0].state == CS_I,
        "ReadNoSnp read is not DMT I");
  check(rd_log.size() == 1 && rd_log[0].cyc == a + 1,
        $sformatf("ReadNoSnp read in cycle %0d after allocation in %0d", rd_log[0].cyc, a));
  check(dec_log.size() == 0 && snp_log.size() == 0, "ReadNoSnp decision or snoop");
endtask

task automatic t_read_once_miss();
  int a;
  begin_test("read_once_miss");
  issue(2, REQ_READ_ONCE, 9, line_of(17), 1'b0);
  a = txns[2].alloc_cycle;
  end_test("read_once_miss");
  check(lkup_log.size() == 1 && lkup_log[0].op == SF_OP_READ_ONCE && lkup_log[0].cyc == a + 1,
        "ReadOnce lookup");
  check(rd_log.size() == 1 && rd_log[0].mode == RD_SPEC && rd_log[0].cyc == a + 1,
        "ReadOnce speculative read");
  check(dec_log.size() == 1 && dec_log[0].action == DEC_CONFIRM && dec_log[0].state == CS_I,
        "ReadOnce not confirmed as I");
  check(snp_log.size() == 0, "ReadOnce miss snooped");
endtask

// Requests issued from a loop on consecutive cycles are each allocated once
task automatic t_back_to_back();
  localparam int COUNT = 6;
  begin_test("back_to_back");
  for (int t = 0; t < COUNT; t++) issue(80 + t, REQ_READ_NO_SNP, 8, line_of(400 + t), 1'b0);
  end_test("back_to_back");
  for (int t = 1; t < COUNT; t++) begin
    check(txns[80 + t].alloc_cycle == txns[80].alloc_cycle + t,
          "back_to_back: requests not issued on consecutive cycles");
  end
  check(rd_log.size() == COUNT, $sformatf("back_to_back: %0d reads for %0d requests",
                                          rd_log.size(), COUNT));
  foreach (rd_log[i]) begin
    check(rd_log[i].line == line_of(400 + i), "back_to_back: reads out of order");
  end
endtask

task automatic t_read_shared(input string name, input kh_req_op_e op, input kh_rnf_vec_t pres,
                             input bit uniq, input kh_cstate_e want);
  kh_line_t l;
  begin_test(name);
  l = line_of(18);
  if (pres != '0) begin
    sf_presence[l] = pres;
    sf_uniq[l]     = uniq;
  end
  issue(3, op, 1, l);
  end_test(name);
  check(lkup_log.size() == 1 && lkup_log[0].op == SF_OP_READ_SHARED, {name, ": lookup"});
  check(dec_log.size() == 1 && dec_log[0].action == DEC_CONFIRM && dec_log[0].state == want,
        {name, ": confirmed state"});
  check(snp_log.size() == 0 && buf_log.size() == 0, {name, ": snoop or buffer"});
  check(ack_log.size() == 1, {name, ": CompAck"});
endtask

task automatic t_read_shared_u_other(input bit got, input bit dirty);
  kh_line_t l;
  string    name;
  name = $sformatf("read_shared_u_other_data%0d_dirty%0d", got, dirty);
  begin_test(name);
  l = line_of(19);
  sf_presence[l] = bit_of(3);
  sf_uniq[l]     = 1'b1;
  snp_got[l]     = got;
  snp_dirty[l]   = dirty;
  issue(4, REQ_READ_NOT_SHARED_DIRTY, 1, l);
  end_test(name);
  check(snp_log.size() == 1 && snp_log[0].op == SNP_NOT_SHARED_DIRTY_FWD &&
        snp_log[0].targets == bit_of(3), {name, ": snoop"});
  check(buf_log.size() == 1 && snp_log.size() == 1 && buf_log[0].cyc == snp_log[0].cyc,
        {name, ": buffer not bound with the snoop"});
  check(res_log.size() == 1 && snp_log.size() == 1 && snp_log[0].cyc == res_log[0].cyc + 1,
        {name, ": snoop not sent in the cycle after the lookup result"});
  check(dec_log.size() == 1 && dec_log[0].action == (got ? DEC_CANCEL : DEC_CONFIRM),
        {name, ": decision"});
  check(send_log.size() == (got ? 1 : 0), {name, ": buffer send"});
  check(txns[4].state == CS_SC, {name, ": state given"});
  check(wr_log.size() == ((got && dirty) ? 1 : 0), {name, ": memory write"});
  check(free_log.size() == 1, {name, ": buffer freed"});
  check(buf_log.size() == 1 && buf_log[0].send, {name, ": buffer allocated without send"});
  // Without data the read frees its buffer and its credits before it
  // confirms the read for DMT, one cycle ahead of the registered decision
  if (!got) begin
    check(free_cyc.size() == 1 && dec_log.size() == 1 && free_cyc[0] + 1 < dec_log[0].cyc,
          {name, ": read confirmed before its buffer was freed"});
  end
endtask

task automatic t_read_unique_s();
  kh_line_t l;
  begin_test("read_unique_s");
  l = line_of(20);
  sf_presence[l] = bit_of(0) | bit_of(2) | bit_of(5);
  sf_uniq[l]     = 1'b0;
  issue(5, REQ_READ_UNIQUE, 2, l);
  end_test("read_unique_s");
  check(lkup_log.size() == 1 && lkup_log[0].op == SF_OP_READ_UNIQUE, "lookup op");
  check(snp_log.size() == 1 && snp_log[0].op == SNP_CLEAN_INVALID &&
        snp_log[0].targets == (bit_of(0) | bit_of(5)), "SnpCleanInvalid to the others");
  check(buf_log.size() == 0, "buffer for a clean snoop");
  check(dec_log.size() == 1 && snp_log.size() == 1 && dec_log[0].cyc > snp_log[0].cyc + SNP_LAT - 1
        && dec_log[0].action == DEC_CONFIRM && dec_log[0].state == CS_UC,
        "confirmed UC after the responses");
endtask

task automatic t_read_unique_u(input bit dirty);
  kh_line_t l;
  string    name;
  name = $sformatf("read_unique_u_other_dirty%0d", dirty);
  begin_test(name);
  l = line_of(21);
  sf_presence[l] = bit_of(4);
  sf_uniq[l]     = 1'b1;
  snp_got[l]     = 1'b1;
  snp_dirty[l]   = dirty;
  issue(6, REQ_READ_UNIQUE, 1, l);
  end_test(name);
  check(snp_log.size() == 1 && snp_log[0].op == SNP_UNIQUE_FWD && snp_log[0].targets == bit_of(4),
        {name, ": SnpUniqueFwd, declined"});
  check(dec_log.size() == 1 && dec_log[0].action == DEC_CANCEL, {name, ": cancel"});
  check(send_log.size() == 1 && send_log[0].resp.state == (dirty ? CS_UD : CS_UC) &&
        send_log[0].resp.pass_dirty == dirty, {name, ": data state"});
  check(wr_log.size() == 0, {name, ": memory written"});
endtask

task automatic t_read_once_u_other();
  kh_line_t l;
  begin_test("read_once_u_other");
  l = line_of(22);
  sf_presence[l] = bit_of(3);
  sf_uniq[l]     = 1'b1;
  snp_got[l]     = 1'b1;
  snp_dirty[l]   = 1'b1;
  issue(7, REQ_READ_ONCE, 6, l);
  end_test("read_once_u_other");
  check(snp_log.size() == 1 && snp_log[0].op == SNP_ONCE_FWD && snp_log[0].targets == bit_of(3),
        "SnpOnceFwd, declined");
  check(send_log.size() == 1 && send_log[0].resp.state == CS_I, "CompData I from the buffer");
  check(wr_log.size() == 1 && wr_log[0].full, "dirty data written");
  check(dec_log.size() == 1 && dec_log[0].action == DEC_CANCEL, "speculative read cancelled");
  check(sf_presence[l] == bit_of(3) && sf_uniq[l], "ReadOnce changed the filter");
endtask

task automatic t_damaged();
  kh_line_t l;
  begin_test("damaged_set_read");
  l = line_of(23);
  sf_damaged[l] = 1'b1;
  issue(8, REQ_READ_SHARED, 1, l);
  end_test("damaged_set_read");
  check(snp_log.size() == 1 && snp_log[0].op == SNP_CLEAN_INVALID &&
        snp_log[0].targets == ~bit_of(1), "SnpCleanInvalid to every other RN-F");
  check(buf_log.size() == 1, "no buffer for a damaged-set snoop");
  check(dec_log.size() == 1 && dec_log[0].action == DEC_CONFIRM && dec_log[0].state == CS_UC,
        "damaged miss without data confirmed UC");
endtask

task automatic t_spec_drop();
  kh_line_t l;
  begin_test("speculative_read_dropped");
  l = line_of(24);
  mem_drop[l] = 1;
  issue(9, REQ_READ_SHARED, 1, l);
  end_test("speculative_read_dropped");
  check(rd_log.size() == 2 && rd_log[0].mode == RD_SPEC && rd_log[1].mode == RD_DMT &&
        rd_log[1].state == CS_UC, "no fresh decided read after the drop");
endtask

task automatic t_replay();
  kh_line_t l;
  begin_test("lookup_replay");
  l = line_of(25);
  sf_replay[l] = 2;
  issue(10, REQ_READ_SHARED, 2, l);
  end_test("lookup_replay");
  check(lkup_log.size() == 3, "replayed lookup not re-sent twice");
  check(dec_log.size() == 1 && dec_log[0].state == CS_UC, "replayed read not confirmed");
endtask

// After reset and with no victim free, each replay finds the replay tick at
// zero and waits eight cycles. Another entry is held open first, so a tick
// that also counted cycles with no lookup waiting would wake the replay early.
task automatic t_replay_tick(input int held);
  localparam int REPLAYS = 2;
  localparam int TICK_STEPS = 8;
  string    name;
  kh_line_t l;
  int       c;
  int       result_cycle;
  int       waits [$];
  bit       waiting;
  name = $sformatf("replay_tick_held%0d", held);
  begin_test(name);
  hold_ack[41] = 1'b1;
  issue(41, REQ_READ_UNIQUE, 3, line_of(41));
  repeat (held) @(posedge i_clk);

  l = line_of(42);
  sf_replay[l] = REPLAYS;
  issue(42, REQ_READ_SHARED, 2, l);
  #0.1;
  c = ctx_of(42);
  check(c >= 0, {name, ": no entry for the replayed read"});

  // Cycles from each replay result to the rise of the entry's lookup bit
  waiting = 1'b0;
  for (int n = 0; n < 200 && c >= 0 && waits.size() < REPLAYS; n++) begin
    @(posedge i_clk);
    #0.1;
    if (waiting && lkup_req[c]) begin
      waits.push_back(cycle - result_cycle - 1);
      waiting = 1'b0;
    end
    for (int b = 0; b < SF_BANKS; b++) begin
      if (sf_res_valid[b] && int'(sf_res[b].ctx) == c && sf_res[b].replay) begin
        result_cycle = cycle;
        waiting      = 1'b1;
      end
    end
  end
  check(vb_log.size() == 0, {name, ": a victim entry freed"});
  check(waits.size() == REPLAYS, {name, ": replayed lookup not asked again"});
  foreach (waits[i]) begin
    check(waits[i] == TICK_STEPS,
          $sformatf("%s: replay %0d waited %0d cycles, not %0d", name, i, waits[i], TICK_STEPS));
  end

  send_ack(41);
  end_test(name);
  check(lkup_log.size() == REPLAYS + 2, {name, ": lookups"});
endtask

// -----------------------------------------------------------------------------
// Direct snoop path
// -----------------------------------------------------------------------------

// The first snoop leaves in the cycle after the lookup result only when its
// buffer can be bound then and the snoop unit takes it. Otherwise the engine sends
// it later, still after the buffer and exactly once.
task automatic t_direct_fallback(input bit no_buffer);
  kh_line_t l;
  string    name;
  int       held;
  name = no_buffer ? "direct_snoop_without_buffer" : "direct_snoop_not_taken";
  begin_test(name);
  l = line_of(19);
  sf_presence[l] = bit_of(3);
  sf_uniq[l]     = 1'b1;
  snp_got[l]     = 1'b1;
  snp_dirty[l]   = 1'b0;
  if (no_buffer) begin
    // Victims waiting on their snoops and writes waiting for data hold every
    // buffer but the reserve
    dat_stall  = 1'b1;
    done_stall = 1'b1;
    held       = 0;
    for (int v = 0; v < NUM_VB && held < NUM_DBUF - DBUF_RESERVE; v++) begin
      inject_victim(v, line_of(200 + v), bit_of(6), 1'b1);
      held++;
    end
    for (int w = 0; held < NUM_DBUF - DBUF_RESERVE; w++) begin
      issue(60 + w, REQ_WRITE_NO_SNP_FULL, NUM_RNF + w % NUM_RNI, line_of(300 + w), 1'b0);
      held++;
    end
    repeat (8) @(posedge i_clk);
    check(held_bufs == NUM_DBUF - DBUF_RESERVE, {name, ": buffers not all held"});
  end else begin
    snp_stall = 1'b1;
  end
  issue(40, REQ_READ_SHARED, 1, l);
  repeat (12) @(posedge i_clk);
  check(res_log.size() >= 1 && res_log[res_log.size() - 1].ctx == ctx_of(40),
        {name, ": no lookup result"});
  foreach (snp_log[i]) check(snp_log[i].line != l, {name, ": snoop sent while it could not be"});
  foreach (buf_log[i]) if (buf_log[i].ctx == ctx_of(40)) check(!no_buffer,
        {name, ": buffer bound while none is free"});
  dat_stall  = 1'b0;
  done_stall = 1'b0;
  snp_stall  = 1'b0;
  end_test(name);
  begin
    int s;
    int b;
    int r;
    s = -1;
    b = -1;
    r = -1;
    foreach (snp_log[i]) if (snp_log[i].line == l) s = snp_log[i].cyc;
    foreach (buf_log[i]) if (buf_log[i].ctx == ctx_of(40)) b = buf_log[i].cyc;
    foreach (res_log[i]) if (res_log[i].ctx == ctx_of(40)) r = res_log[i].cyc;
    check(s > r && b >= 0 && b <= s, {name, ": snoop order"});
    if (!no_buffer) check(b == r + 1, {name, ": buffer not bound after the result"});
  end
  check(send_log.size() >= 1 && send_log[send_log.size() - 1].resp.state == CS_SC,
        {name, ": CompData SC"});
endtask

// Two results in one cycle that both need a snoop and a buffer: one takes the
// direct path and the other the engine
task automatic t_direct_two_results();
  kh_line_t la;
  kh_line_t lb;
  begin_test("direct_two_results");
  la = line_of(48);
  lb = line_of(49);
  sf_presence[la] = bit_of(3);
  sf_uniq[la]     = 1'b1;
  sf_presence[lb] = bit_of(5);
  sf_uniq[lb]     = 1'b1;
  snp_got[la]     = 1'b1;
  snp_got[lb]     = 1'b1;
  snp_dirty[lb]   = 1'b1;
  issue_pair(41, REQ_READ_UNIQUE, 1, la, 42, REQ_CLEAN_UNIQUE, 2, lb);
  end_test("direct_two_results");
  check(res_log.size() == 2 && res_log[0].cyc == res_log[1].cyc, "results not in one cycle");
  check(snp_log.size() == 2 && buf_log.size() == 2, "two snoops and two buffers");
  if (snp_log.size() == 2 && res_log.size() == 2) begin
    check(snp_log[0].cyc == res_log[0].cyc + 1 && snp_log[1].cyc > snp_log[0].cyc,
          "one direct snoop, then the engine one");
    foreach (snp_log[i]) begin
      foreach (buf_log[j]) begin
        if (buf_log[j].ctx == snp_log[i].ctx)
          check(buf_log[j].cyc <= snp_log[i].cyc, "snoop before its buffer");
      end
    end
  end
  check(wr_log.size() == 1 && wr_log[0].line == lb, "CleanUnique dirty data not written");
endtask

// A snoop held at the snoop unit keeps its grant. The result that arrives
// meanwhile binds its buffer at once and sends its snoop after the held one.
task automatic t_direct_behind_held();
  kh_line_t la;
  kh_line_t lb;
  int       c;
  begin_test("direct_behind_held_snoop");
  la = line_of(51);
  lb = line_of(52);
  sf_presence[lb] = bit_of(3);
  sf_uniq[lb]     = 1'b1;
  snp_got[lb]     = 1'b1;
  snp_stall       = 1'b1;
  inject_victim(1, la, bit_of(2), 1'b0);
  issue(49, REQ_READ_SHARED, 1, lb);
  repeat (12) @(posedge i_clk);
  check(snp_log.size() == 0, "snoop sent while the snoop unit is stalled");
  snp_stall = 1'b0;
  end_test("direct_behind_held_snoop");
  c = ctx_of(49);
  check(snp_log.size() == 2 && snp_log[0].ctx == NUM_TRK + 1 && snp_log[1].ctx == c &&
        snp_log[1].cyc > snp_log[0].cyc, "held snoop did not go first");
  check(buf_log.size() == 1 && res_log.size() == 1 && buf_log[0].cyc == res_log[0].cyc + 1,
        "buffer not bound after the result");
  check(send_log.size() == 1 && send_log[0].resp.state == CS_SC, "CompData SC");
endtask

// Victims waiting on their snoops and writes waiting for their data hold the
// given number of line buffers. Each holder is released by its own line. The
// writes need no credits and come from every RN-I in turn.
task automatic hold_buffers(input string name, input int count, input int victims = NUM_VB);
  int held;
  held = 0;
  for (int v = 0; v < victims && held < count; v++) begin
    done_hold[line_of(200 + v)] = 1'b1;
    inject_victim(v, line_of(200 + v), bit_of(6), 1'b1);
    held++;
  end
  for (int w = 0; held < count; w++) begin
    dat_hold[line_of(300 + w)] = 1'b1;
    issue(60 + w, REQ_WRITE_NO_SNP_FULL, NUM_RNF + w % NUM_RNI, line_of(300 + w), 1'b0);
    held++;
  end
  repeat (8) @(posedge i_clk);
  check(held_bufs == count, $sformatf("%s: %0d buffers held, not %0d", name, held_bufs, count));
endtask

// Latest record of a context or line, because a freed entry is reused
function automatic int buf_alloc_at(input int ctx);
  int k;
  k = -1;
  foreach (buf_log[i]) if (buf_log[i].ctx == ctx) k = i;
  return k;
endfunction

function automatic int snoop_at(input kh_line_t l);
  int k;
  k = -1;
  foreach (snp_log[i]) if (snp_log[i].line == l) k = i;
  return k;
endfunction

function automatic int result_of(input int ctx);
  int k;
  k = -1;
  foreach (res_log[i]) if (res_log[i].ctx == ctx && !res_log[i].replay) k = i;
  return k;
endfunction

function automatic int find_send(input int ctx);
  foreach (send_log[i]) if (send_log[i].ctx == ctx) return i;
  return -1;
endfunction

function automatic int find_free(input int ctx);
  foreach (free_log[i]) if (free_log[i] == ctx) return i;
  return -1;
endfunction

// With 24 buffers in use, the engine grants an atomic its three buffers in
// the cycle the direct path decides a read's snoop. The direct buffer one
// cycle later is the 28th in use, the last outside the reserve, and is
// granted.
task automatic t_direct_buffer_limit_atomic();
  // Room for the atomic's three buffers and the direct one
  localparam int HELD = NUM_DBUF - DBUF_RESERVE - 4;
  // Issue cycles from the read to the atomic that put the atomic's buffer
  // grant in the cycle of the read's lookup result
  localparam int ATOMIC_GAP = 2;
  string     name;
  kh_line_t  l;
  kh_line_t  la;
  kh_alloc_t a;
  int        r;
  int        cr;
  int        ca;
  int        br;
  int        ba;
  int        s;
  name = "direct_buffer_limit_atomic";
  begin_test(name);
  l  = line_of(19);
  la = line_of(90);
  sf_presence[l] = bit_of(3);
  sf_uniq[l]     = 1'b1;
  snp_got[l]     = 1'b1;
  hold_buffers(name, HELD);

  issue(40, REQ_READ_SHARED, 1, l);
  repeat (ATOMIC_GAP - 1) @(posedge i_clk);
  note_txn(41, REQ_ATOMIC_LOAD, 2, la, 1'b0);
  a          = make_req(41, REQ_ATOMIC_LOAD, 2, la, 1'b0);
  a.req.size = 3'd3;
  alloc_staged[0]       = a;
  alloc_staged_valid[0] = 1'b1;
  @(posedge i_clk);
  txns[41].alloc_cycle = cycle;

  // Counted in the cycle after the direct allocation
  r = -1;
  for (int n = 0; n < 20; n++) begin
    @(posedge i_clk);
    #0.1;
    r = result_of(ctx_of(40));
    if (r >= 0 && cycle - 1 > res_log[r].cyc) break;
  end
  cr = ctx_of(40);
  ca = ctx_of(41);
  br = buf_alloc_at(cr);
  ba = buf_alloc_at(ca);
  s  = snoop_at(l);
  check(r >= 0, {name, ": no lookup result for the read"});
  check(ba >= 0 && buf_log[ba].count == 3, {name, ": atomic not granted three buffers"});
  if (r >= 0 && ba >= 0) begin
    check(buf_log[ba].cyc == res_log[r].cyc,
          $sformatf("%s: atomic buffers in cycle %0d, read result in cycle %0d", name,
                    buf_log[ba].cyc, res_log[r].cyc));
  end
  check(br >= 0 && r >= 0 && buf_log[br].cyc == res_log[r].cyc + 1 && buf_log[br].count == 1 &&
        !buf_log[br].reserve, {name, ": direct buffer not granted after the result"});
  check(s >= 0 && r >= 0 && snp_log[s].cyc == res_log[r].cyc + 1 && snp_log[s].ctx == cr,
        {name, ": snoop not sent on the direct path"});
  check(br >= 0 && s >= 0 && buf_log[br].cyc == snp_log[s].cyc,
        {name, ": buffer not bound with the snoop"});
  check(free_log.size() == 0, {name, ": a buffer freed before the count was read"});
  check(held_bufs == NUM_DBUF - DBUF_RESERVE,
        $sformatf("%s: %0d buffers in use, not %0d", name, held_bufs, NUM_DBUF - DBUF_RESERVE));

  dat_hold.delete();
  done_hold.delete();
  end_test(name);
  check(find_send(cr) >= 0 && send_log[find_send(cr)].resp.state == CS_SC,
        {name, ": read not given CompData SC"});
  check(find_send(ca) >= 0 && send_log[find_send(ca)].resp.state == CS_I,
        {name, ": atomic not given CompData I"});
endtask

// With 25 buffers in use the direct path stands aside and the read's snoop
// and buffer go through the engine. A free that brings the count to 24 lets
// the next read take the direct path again.
task automatic t_direct_buffer_limit_refused();
  localparam int HELD = NUM_DBUF - DBUF_RESERVE - 3;
  string    name;
  kh_line_t la;
  kh_line_t lb;
  int       ca;
  int       cb;
  int       cw;
  int       r;
  int       b;
  int       s;
  int       n;
  name = "direct_buffer_limit_refused";
  begin_test(name);
  la = line_of(19);
  lb = line_of(20);
  sf_presence[la] = bit_of(3);
  sf_uniq[la]     = 1'b1;
  snp_got[la]     = 1'b1;
  sf_presence[lb] = bit_of(5);
  sf_uniq[lb]     = 1'b1;
  snp_got[lb]     = 1'b1;
  hold_buffers(name, HELD);

  // Refused with 25 in use
  issue(40, REQ_READ_SHARED, 1, la);
  @(posedge i_clk);
  #0.1;
  ca = ctx_of(40);
  n  = 0;
  while (find_free(ca) < 0 && n < 200) begin
    @(posedge i_clk);
    n++;
  end
  #0.1;
  r = result_of(ca);
  b = buf_alloc_at(ca);
  s = snoop_at(la);
  check(r >= 0, {name, ": no lookup result for the first read"});
  check(s >= 0 && r >= 0 && snp_log[s].cyc > res_log[r].cyc + 1,
        {name, ": direct snoop sent with 25 in use"});
  check(b >= 0 && s >= 0 && buf_log[b].cyc < snp_log[s].cyc,
        {name, ": first read's buffer not taken through the engine"});
  check(find_free(ca) >= 0, {name, ": first read kept its buffer"});
  repeat (2) @(posedge i_clk);
  check(held_bufs == HELD,
        $sformatf("%s: %0d buffers in use after the first read", name, held_bufs));

  // One write gets its data and frees its buffer
  cw = ctx_of(60);
  dat_hold.delete(line_of(300));
  n = 0;
  while (find_free(cw) < 0 && n < 200) begin
    @(posedge i_clk);
    n++;
  end
  @(posedge i_clk);
  #0.1;
  check(find_free(cw) >= 0, {name, ": released write did not free its buffer"});
  check(held_bufs == HELD - 1,
        $sformatf("%s: %0d buffers in use after the free", name, held_bufs));

  // Accepted with 24 in use
  issue(41, REQ_READ_SHARED, 2, lb);
  repeat (8) @(posedge i_clk);
  #0.1;
  cb = ctx_of(41);
  r  = result_of(cb);
  b  = buf_alloc_at(cb);
  s  = snoop_at(lb);
  check(r >= 0, {name, ": no lookup result for the second read"});
  check(b >= 0 && r >= 0 && buf_log[b].cyc == res_log[r].cyc + 1 && !buf_log[b].reserve,
        {name, ": direct buffer not taken after the free"});
  check(s >= 0 && r >= 0 && snp_log[s].cyc == res_log[r].cyc + 1,
        {name, ": direct snoop not sent after the free"});
  check(b >= 0 && s >= 0 && buf_log[b].cyc == snp_log[s].cyc,
        {name, ": buffer not bound with the snoop after the free"});

  dat_hold.delete();
  done_hold.delete();
  end_test(name);
endtask

// An RN-I's atomic waits behind a read of its line, and six writes of the
// same RN-I to the line wait behind the atomic. Only the request active on a
// line asks for buffers, so the waiting writes hold none, and the atomic
// takes its three once the read releases. Every request completes.
task automatic t_same_line_waiters();
  string     name;
  kh_line_t  l;
  kh_alloc_t a;
  int        b;
  name = "same_line_waiters";
  begin_test(name);
  l = line_of(23);
  hold_ack[19] = 1'b1;
  issue(19, REQ_READ_SHARED, 0, l);
  repeat (20) @(posedge i_clk);
  note_txn(41, REQ_ATOMIC_LOAD, NUM_RNF, l, 1'b0);
  a          = make_req(41, REQ_ATOMIC_LOAD, NUM_RNF, l, 1'b0);
  a.req.size = 3'd3;
  alloc_staged[0]       = a;
  alloc_staged_valid[0] = 1'b1;
  @(posedge i_clk);
  txns[41].alloc_cycle = cycle;
  for (int w = 0; w < 6; w++) issue(42 + w, REQ_WRITE_UNIQUE_PTL, NUM_RNF, l, 1'b0);
  repeat (20) @(posedge i_clk);
  #0.1;
  check(held_bufs == 0,
        $sformatf("%s: %0d buffers held by requests waiting for their line", name, held_bufs));
  send_ack(19);
  end_test(name);
  b = -1;
  foreach (buf_log[i]) begin
    if (buf_log[i].ctx == ctx_of(41) && buf_log[i].count == 3) b = i;
  end
  check(b >= 0, {name, ": atomic not granted three buffers"});
endtask

// -----------------------------------------------------------------------------
// Credit room and first waiter
// -----------------------------------------------------------------------------

// Presents one atomic on lane 0 for one cycle
task automatic issue_atomic(input int txn, input kh_req_op_e op, input int port,
                            input kh_line_t line, input bit far = 1'b0);
  kh_alloc_t a;
  note_txn(txn, op, port, line, 1'b0);
  txns[txn].far = far;
  a              = make_req(txn, op, port, line, 1'b0);
  a.req.size     = 3'd3;
  a.far_exec     = far;
  alloc_staged[0]       = a;
  alloc_staged_valid[0] = 1'b1;
  @(posedge i_clk);
  txns[txn].alloc_cycle = cycle;
endtask

function automatic int count_refused(input int ctx);
  int n;
  n = 0;
  foreach (refused[i]) if (refused[i] == ctx) n++;
  return n;
endfunction

// Waits until the context's allocation is refused or granted
task automatic wait_offer(input int ctx, input int limit = 40);
  int n;
  n = 0;
  while (count_refused(ctx) == 0 && buf_alloc_at(ctx) < 0 && n < limit) begin
    @(posedge i_clk);
    n++;
  end
  #0.1;
endtask

task automatic wait_granted(input int ctx, input int limit = 200);
  int n;
  n = 0;
  while (buf_alloc_at(ctx) < 0 && n < limit) begin
    @(posedge i_clk);
    n++;
  end
  #0.1;
endtask

function automatic bit waiter_is(input int ctx);
  return u_dut.u_direct.wait_any_r && (ctx >= 0) && (ctx < NUM_TRK) &&
         (u_dut.u_direct.wait_ctx_r == (NUM_TRK)'(1) << ctx);
endfunction

// Writes hold 26 buffers, which leaves two outside the reserve, with victims
// in their place where the tracker has too few entries. An atomic of RN-F 1
// is refused and becomes the first waiter. Two writes and a read that follow
// are never offered, although a buffer is free. A CopyBack takes one from
// the reserve while the victims hold fewer than DBUF_RESERVE, and waits
// otherwise. Two frees let the atomic in ahead of the others, and every
// request completes.
task automatic t_waiter_order();
  localparam int HELD    = NUM_DBUF - DBUF_RESERVE - 2;
  localparam int VICTIMS = (HELD > NUM_TRK - 6) ? HELD - (NUM_TRK - 6) : 0;
  string    name;
  kh_line_t lr;
  int       ca;
  int       late [3];
  int       b;
  name = "first_waiter_order";
  begin_test(name);
  lr = line_of(93);
  sf_presence[lr] = bit_of(3);
  sf_uniq[lr]     = 1'b1;
  snp_got[lr]     = 1'b1;
  hold_buffers(name, HELD, VICTIMS);

  issue_atomic(41, REQ_ATOMIC_LOAD, 1, line_of(90));
  #0.1;
  ca = ctx_of(41);
  wait_offer(ca);
  check(count_refused(ca) > 0 && buf_alloc_at(ca) < 0, {name, ": atomic not refused"});
  @(posedge i_clk);
  #0.1;
  check(waiter_is(ca), {name, ": refused atomic is not the waiter"});

  issue(42, REQ_WRITE_NO_SNP_FULL, NUM_RNF + 1, line_of(91), 1'b0);
  issue(43, REQ_WRITE_UNIQUE_PTL, NUM_RNF + 2, line_of(92), 1'b0);
  issue(45, REQ_READ_SHARED, 2, lr);
  issue(46, REQ_WRITE_BACK_FULL, 5, line_of(94));
  repeat (24) @(posedge i_clk);
  #0.1;
  late = '{ctx_of(42), ctx_of(43), ctx_of(45)};
  foreach (late[i]) begin
    check(buf_alloc_at(late[i]) < 0 && count_refused(late[i]) == 0,
          $sformatf("%s: context %0d offered while the atomic waits", name, late[i]));
  end
  check(snoop_at(lr) < 0, {name, ": read snooped while the atomic waits"});
  b = buf_alloc_at(ctx_of(46));
  if (VICTIMS < DBUF_RESERVE) begin
    check(b >= 0 && buf_log[b].reserve, {name, ": CopyBack not given the reserve"});
  end else begin
    check(b < 0, {name, ": CopyBack given a buffer past the victims' reserve share"});
  end
  check(buf_alloc_at(ca) < 0 && waiter_is(ca), {name, ": atomic lost its place"});

  // Two writes free their buffers
  dat_hold.delete(line_of(300));
  dat_hold.delete(line_of(301));
  wait_granted(ca);
  b = buf_alloc_at(ca);
  check(b >= 0 && buf_log[b].count == 3 && buf_log[b].send,
        {name, ": atomic not granted three send buffers"});
  foreach (late[i]) begin
    int k;
    k = buf_alloc_at(late[i]);
    check(k < 0 || (b >= 0 && buf_log[k].cyc > buf_log[b].cyc),
          $sformatf("%s: context %0d granted before the waiter", name, late[i]));
  end

  dat_hold.delete();
  done_hold.delete();
  end_test(name);
  check(find_send(ca) >= 0, {name, ": atomic returned no data"});
endtask

// An atomic of RN-F 1 waits for buffers as the first waiter. When RN-F 1's
// credit room falls, the atomic gives up its place and an RN-I's write takes
// the free buffer. With the room back the atomic is refused again, waits
// again, and is granted once enough buffers are freed.
task automatic t_waiter_credit_loss();
  localparam int HELD = NUM_DBUF - DBUF_RESERVE - 2;
  string name;
  int    ca;
  int    cw;
  int    refusals;
  name = "first_waiter_credit_loss";
  begin_test(name);
  hold_buffers(name, HELD);
  issue_atomic(41, REQ_ATOMIC_LOAD, 1, line_of(90));
  #0.1;
  ca = ctx_of(41);
  wait_offer(ca);
  @(posedge i_clk);
  #0.1;
  check(waiter_is(ca), {name, ": refused atomic is not the waiter"});

  issue(42, REQ_WRITE_NO_SNP_FULL, NUM_RNF, line_of(91), 1'b0);
  #0.1;
  cw = ctx_of(42);
  repeat (12) @(posedge i_clk);
  #0.1;
  check(buf_alloc_at(cw) < 0, {name, ": write granted past the waiter"});

  // RN-F 1 withholds its credits
  crd_total[1] = 0;
  wait_granted(cw, 20);
  check(buf_alloc_at(cw) >= 0, {name, ": write not granted after the waiter left"});
  check(!u_dut.u_direct.wait_any_r, {name, ": waiter kept without credit room"});
  check(buf_alloc_at(ca) < 0, {name, ": atomic granted without credit room"});
  refusals = count_refused(ca);

  // Credits return while the write still holds its buffer
  crd_total[1] = CRD_DEFAULT;
  repeat (16) @(posedge i_clk);
  #0.1;
  check(count_refused(ca) > refusals && waiter_is(ca), {name, ": atomic not waiting again"});
  dat_hold.delete(line_of(300));
  wait_granted(ca);
  check(buf_alloc_at(ca) >= 0, {name, ": atomic not granted after the free"});

  dat_hold.delete();
  done_hold.delete();
  end_test(name);
endtask

// Writes, and victims where the tracker has too few entries, hold 26
// buffers, and an atomic of RN-F 1 becomes the first waiter. CopyBacks of
// RN-F 2 to 7 then stream in while the earlier holders free one at a time.
// The reserve users never take a buffer with DBUF_RESERVE held while the
// atomic waits, which the monitor checks at every grant. The atomic is
// granted soon after the earlier holders leave room for it beside a full
// reserve, and the CopyBacks go on meanwhile where the victims left them
// room.
task automatic t_waiter_copy_back_stream();
  localparam int HELD       = NUM_DBUF - DBUF_RESERVE - 2;
  localparam int VICTIMS    = (HELD > NUM_TRK - 6) ? HELD - (NUM_TRK - 6) : 0;
  localparam int WRITES     = HELD - VICTIMS;
  localparam int COPY_BACKS = 80;
  localparam int GAP        = 12;
  localparam int SETTLE     = 24;
  localparam int LIMIT      = 2500;
  string name;
  int    ca;
  int    holders [$];
  int    released;
  int    next_release;
  int    issued;
  int    fit_cyc;
  int    gnt_cyc;
  int    wait_grants;
  int    earlier;
  int    n;
  name = "first_waiter_copy_back_stream";
  begin_test(name);
  hold_buffers(name, HELD, VICTIMS);
  for (int w = 0; w < WRITES; w++) holders.push_back(ctx_of(60 + w));
  for (int v = 0; v < VICTIMS; v++) holders.push_back(NUM_TRK + v);

  issue_atomic(41, REQ_ATOMIC_LOAD, 1, line_of(90));
  #0.1;
  ca = ctx_of(41);
  wait_offer(ca);
  @(posedge i_clk);
  #0.1;
  check(waiter_is(ca), {name, ": refused atomic is not the waiter"});

  for (int k = 0; k < COPY_BACKS; k++) begin
    kh_line_t l;
    l              = line_of(400 + k);
    sf_presence[l] = bit_of(2 + k % 6);
    sf_uniq[l]     = 1'b1;
    cb_resp[l]     = '{pass_dirty: 1'b1, state: CS_UD};
  end

  released     = 0;
  next_release = cycle + GAP;
  issued       = 0;
  fit_cyc      = -1;
  gnt_cyc      = -1;
  wait_grants  = 0;
  n            = 0;
  while ((issued < COPY_BACKS || released < holders.size()) && n < LIMIT) begin
    if (issued < COPY_BACKS && int'(free_cnt) >= 2) begin
      int port;
      port = 2 + issued % 6;
      note_txn(100 + issued, REQ_WRITE_BACK_FULL, port, line_of(400 + issued), 1'b0);
      alloc_staged[1]       = make_req(100 + issued, REQ_WRITE_BACK_FULL, port,
                                       line_of(400 + issued), 1'b0);
      alloc_staged_valid[1] = 1'b1;
      issued++;
    end
    if (cycle >= next_release && released < holders.size()) begin
      if (holders[released] >= NUM_TRK) done_hold.delete(line_of(200 + holders[released] - NUM_TRK));
      else dat_hold.delete(line_of(300 + released));
      released++;
      next_release = cycle + GAP;
    end
    @(posedge i_clk);
    #0.1;
    n++;
    // Buffers the earlier holders still own
    earlier = 0;
    foreach (holders[i]) begin
      if (buf_held.exists(holders[i]) && buf_held[holders[i]]) earlier += buf_count[holders[i]];
    end
    if (fit_cyc < 0 && earlier + DBUF_RESERVE + 3 <= NUM_DBUF - DBUF_RESERVE) fit_cyc = cycle;
    if (gnt_cyc < 0 && buf_alloc_at(ca) >= 0) gnt_cyc = buf_log[buf_alloc_at(ca)].cyc;
    if (gnt_cyc < 0 && buf_log.size() > 0 && buf_log[buf_log.size() - 1].cyc == cycle - 1 &&
        buf_log[buf_log.size() - 1].reserve && buf_log[buf_log.size() - 1].ctx < NUM_TRK) begin
      wait_grants++;
    end
  end
  check(n < LIMIT, {name, ": stream did not finish"});
  check(gnt_cyc >= 0, {name, ": atomic never granted"});
  check(fit_cyc >= 0 && gnt_cyc >= 0 && gnt_cyc <= fit_cyc + SETTLE,
        $sformatf("%s: atomic granted in cycle %0d, room beside a full reserve from cycle %0d",
                  name, gnt_cyc, fit_cyc));
  if (VICTIMS < DBUF_RESERVE) begin
    check(wait_grants > 0, {name, ": no CopyBack granted while the atomic waited"});
  end
  end_test(name);
  check(find_send(ca) >= 0, {name, ": atomic returned no data"});
endtask

// RN-F 1 has no DAT credits free. Its read that needs a buffer takes none
// and sends no snoop, while its write and a read of RN-F 2 take buffers at
// once, the read on the direct path with a forwarding snoop. When credits
// return, the first read takes its buffer through the engine and sends the
// non-forwarding snoop.
task automatic t_credit_room_gating();
  string    name;
  kh_line_t la;
  kh_line_t lb;
  int       c0;
  int       c2;
  int       r;
  int       b;
  int       s;
  name = "credit_room_gating";
  begin_test(name);
  la = line_of(19);
  lb = line_of(20);
  sf_presence[la] = bit_of(3);
  sf_uniq[la]     = 1'b1;
  snp_got[la]     = 1'b1;
  sf_presence[lb] = bit_of(4);
  sf_uniq[lb]     = 1'b1;
  snp_got[lb]     = 1'b1;
  crd_total[1]    = 0;
  repeat (2) @(posedge i_clk);

  issue(40, REQ_READ_SHARED, 1, la);
  issue(41, REQ_WRITE_UNIQUE_PTL, 1, line_of(21), 1'b0);
  issue(42, REQ_READ_SHARED, 2, lb);
  repeat (20) @(posedge i_clk);
  #0.1;
  c0 = ctx_of(40);
  c2 = ctx_of(42);
  check(result_of(c0) >= 0, {name, ": no lookup result for RN-F 1's read"});
  check(buf_alloc_at(c0) < 0 && snoop_at(la) < 0,
        {name, ": read took a buffer or snooped without credit room"});
  b = buf_alloc_at(ctx_of(41));
  check(b >= 0 && !buf_log[b].send, {name, ": write held back by credit room"});
  r = result_of(c2);
  b = buf_alloc_at(c2);
  s = snoop_at(lb);
  check(r >= 0 && b >= 0 && s >= 0 && buf_log[b].cyc == res_log[r].cyc + 1 &&
        snp_log[s].cyc == buf_log[b].cyc && snp_log[s].op == SNP_NOT_SHARED_DIRTY_FWD,
        {name, ": RN-F 2's read not on the direct path"});

  crd_total[1] = CRD_DEFAULT;
  end_test(name);
  r = result_of(c0);
  b = buf_alloc_at(c0);
  s = snoop_at(la);
  check(b >= 0 && r >= 0 && buf_log[b].cyc > res_log[r].cyc + 1 && buf_log[b].send,
        {name, ": buffer not taken through the engine"});
  check(s >= 0 && b >= 0 && snp_log[s].cyc > buf_log[b].cyc &&
        snp_log[s].op == SNP_NOT_SHARED_DIRTY,
        {name, ": forwarding snoop chosen without credit room"});
  check(find_send(c0) >= 0 && send_log[find_send(c0)].resp.state == CS_SC,
        {name, ": read not given CompData SC"});
endtask

// RN-F 1 has credits for one line from the line buffers at a time. Four of
// its reads of lines held dirty by other RN-Fs take their buffers one after
// another, each after the one before freed its buffer and credits, and every
// read is served from its buffer.
task automatic t_credit_room_spacing();
  localparam int READS = 4;
  string name;
  name = "credit_room_one_line";
  begin_test(name);
  crd_total[1] = BEATS;
  for (int i = 0; i < READS; i++) begin
    sf_presence[line_of(120 + i)] = bit_of(3 + i);
    sf_uniq[line_of(120 + i)]     = 1'b1;
    snp_got[line_of(120 + i)]     = 1'b1;
  end
  for (int i = 0; i < READS; i++) issue(50 + i, REQ_READ_SHARED, 1, line_of(120 + i));
  end_test(name);
  check(send_log.size() == READS, {name, ": reads not all served from buffers"});
  // Each grant follows every earlier free of the port
  for (int i = 1; i < buf_log.size(); i++) begin
    check(free_cyc.size() >= i && free_cyc[i - 1] < buf_log[i].cyc,
          $sformatf("%s: grant %0d before the free of the one before", name, i));
  end
  check(buf_log.size() == READS, {name, ": buffers"});
endtask

// An atomic takes its three buffers with send set only when they return its
// data: a near AtomicLoad, AtomicSwap or AtomicCompare. A far atomic's data
// comes from the SN-F.
task automatic t_atomic_send(input kh_req_op_e op, input bit far);
  string name;
  int    ca;
  int    b;
  bit    want;
  name = $sformatf("atomic_send_%s_far%0d", op.name(), far);
  begin_test(name);
  want = (op != REQ_ATOMIC_STORE) && !far;
  issue_atomic(30, op, NUM_RNF + 1, line_of(95), far);
  #0.1;
  ca = ctx_of(30);
  end_test(name);
  b = buf_alloc_at(ca);
  check(b >= 0 && buf_log[b].count == 3 && buf_log[b].send == want, {name, ": send flag"});
  check(send_log.size() == (want ? 1 : 0), {name, ": data from the buffers"});
  check(free_log.size() == 1, {name, ": buffers freed"});
endtask

// -----------------------------------------------------------------------------
// Memory issue masks
// -----------------------------------------------------------------------------

// RN-I 9 and RN-F 1 withhold their DAT credits. RN-I 9's ReadNoSnp, decided
// from the start, is not sent to memory until its credits return. RN-F 1's
// ReadShared sends its speculative read at once and is confirmed. The SN-F
// drops that read, and the decided read that follows waits for RN-F 1's
// credits too.
task automatic t_dmt_room();
  localparam int WAIT = 30;
  string    name;
  kh_line_t la;
  kh_line_t lb;
  int       c9;
  int       c1;
  int       at;
  name = "dmt_read_waits_for_dat_room";
  begin_test(name);
  la = line_of(130);
  lb = line_of(131);
  mem_drop[lb] = 1;
  crd_total[NUM_RNF + 1] = 0;
  crd_total[1]           = 0;
  repeat (2) @(posedge i_clk);

  issue(70, REQ_READ_NO_SNP, NUM_RNF + 1, la, 1'b0);
  issue(71, REQ_READ_SHARED, 1, lb);
  #0.1;
  c9 = ctx_of(70);
  c1 = ctx_of(71);
  repeat (WAIT) @(posedge i_clk);
  #0.1;
  check(rd_log.size() == 1 && rd_log[0].ctx == c1 && rd_log[0].mode == RD_SPEC,
        {name, ": speculative read held back or decided read sent without room"});
  check(dec_log.size() == 1 && dec_log[0].ctx == c1 && dec_log[0].action == DEC_CONFIRM,
        {name, ": speculative read not confirmed"});

  crd_total[NUM_RNF + 1] = CRD_DEFAULT;
  at = cycle;
  repeat (8) @(posedge i_clk);
  #0.1;
  check(rd_log.size() == 2 && rd_log[1].ctx == c9 && rd_log[1].mode == RD_DMT &&
        rd_log[1].cyc <= at + 4, {name, ": ReadNoSnp not sent when its credits returned"});
  repeat (WAIT) @(posedge i_clk);
  #0.1;
  check(rd_log.size() == 2, {name, ": RN-F 1's decided read sent without room"});

  crd_total[1] = CRD_DEFAULT;
  at = cycle;
  end_test(name);
  check(rd_log.size() == 3 && rd_log[2].ctx == c1 && rd_log[2].mode == RD_DMT &&
        rd_log[2].cyc <= at + 4, {name, ": RN-F 1's decided read not sent when its credits returned"});
endtask

// RN-I 8 sends two far AtomicLoads of different lines and RN-I 9 one, with a
// slow SN-F. RN-I 8's second atomic goes to memory only after the memory
// requester has sent the first one's CompData and dropped its busy flag.
// RN-I 9's atomic is not held back by them.
task automatic t_amo_busy();
  string name;
  int    ca;
  int    cb;
  int    cc;
  int    wa;
  int    wb;
  int    wc;
  name = "far_atomic_waits_for_busy";
  begin_test(name);
  wr_comp_lat = 60;
  issue_atomic(80, REQ_ATOMIC_LOAD, NUM_RNF, line_of(140), 1'b1);
  issue_atomic(81, REQ_ATOMIC_LOAD, NUM_RNF, line_of(141), 1'b1);
  issue_atomic(82, REQ_ATOMIC_SWAP, NUM_RNF + 1, line_of(142), 1'b1);
  #0.1;
  ca = ctx_of(80);
  cb = ctx_of(81);
  cc = ctx_of(82);
  end_test(name);
  wa = -1;
  wb = -1;
  wc = -1;
  foreach (wr_log[i]) begin
    if (wr_log[i].ctx == ca && wa < 0) wa = wr_log[i].cyc;
    if (wr_log[i].ctx == cb && wb < 0) wb = wr_log[i].cyc;
    if (wr_log[i].ctx == cc && wc < 0) wc = wr_log[i].cyc;
  end
  check(wa >= 0 && wb >= 0 && wc >= 0, {name, ": atomics not all sent to memory"});
  check(amo_data_cyc.exists(ca) && amo_data_cyc.exists(cb) && amo_data_cyc.exists(cc),
        {name, ": CompData of the atomics not all seen"});
  if (wa >= 0 && wb >= 0) begin
    int first;
    int second;
    first  = (wa < wb) ? ca : cb;
    second = (wa < wb) ? wb : wa;
    check(amo_data_cyc.exists(first) && second > amo_data_cyc[first],
          $sformatf("%s: second atomic of RN-I 8 sent in cycle %0d before the first's CompData",
                    name, second));
  end
  check(wa >= 0 && wb >= 0 && wc >= 0 && wc < ((wa > wb) ? wa : wb),
        {name, ": RN-I 9's atomic held back by RN-I 8's"});
endtask

// RN-F 0's WriteNoSnp leaves for memory while its far AtomicLoad waits for
// its CompData, because only atomics that return data are held per requester
task automatic t_amo_busy_write();
  string name;
  int    ca;
  int    cw;
  int    wa;
  int    ww;
  int    waited;
  name = "plain_write_beside_busy_atomic";
  begin_test(name);
  wr_comp_lat = 60;
  issue_atomic(83, REQ_ATOMIC_LOAD, 0, line_of(143), 1'b1);
  #0.1;
  ca     = ctx_of(83);
  waited = 0;
  while (waited < 200 && !amo_busy[0]) begin
    @(posedge i_clk);
    waited++;
  end
  check(amo_busy[0], {name, ": the atomic never made RN-F 0 busy"});
  issue(84, REQ_WRITE_NO_SNP_FULL, 0, line_of(144), 1'b0);
  #0.1;
  cw = ctx_of(84);
  end_test(name);
  wa = -1;
  ww = -1;
  foreach (wr_log[i]) begin
    if (wr_log[i].ctx == ca && wa < 0) wa = wr_log[i].cyc;
    if (wr_log[i].ctx == cw && ww < 0) ww = wr_log[i].cyc;
  end
  check(wa >= 0 && ww >= 0, {name, ": atomic or write not sent to memory"});
  check(amo_data_cyc.exists(ca), {name, ": CompData of the atomic not seen"});
  if (ww >= 0 && amo_data_cyc.exists(ca)) begin
    check(ww < amo_data_cyc[ca],
          $sformatf("%s: WriteNoSnp sent in cycle %0d, after the atomic's CompData in cycle %0d",
                    name, ww, amo_data_cyc[ca]));
  end
endtask

// RN-I 8 sends two far AtomicLoads and RN-I 9 one, with a slow SN-F. The
// second atomic of RN-I 8 is granted its buffers only after the entry of the
// first has been released, and RN-I 9's atomic is granted at once.
task automatic t_amo_buffers();
  localparam int AT_ONCE = 8;
  string name;
  int    ctx   [3];
  int    gnt   [3];
  int    rel   [3];
  int    first;
  int    second;
  int    n;
  name = "far_atomic_buffers_one_per_port";
  begin_test(name);
  wr_comp_lat = 60;
  issue_atomic(83, REQ_ATOMIC_LOAD, NUM_RNF, line_of(143), 1'b1);
  issue_atomic(84, REQ_ATOMIC_LOAD, NUM_RNF, line_of(144), 1'b1);
  issue_atomic(85, REQ_ATOMIC_LOAD, NUM_RNF + 1, line_of(145), 1'b1);
  #0.1;
  for (int i = 0; i < 3; i++) begin
    ctx[i] = ctx_of(83 + i);
    gnt[i] = -1;
    rel[i] = -1;
  end
  check(ctx[0] >= 0 && ctx[1] >= 0 && ctx[2] >= 0, {name, ": atomics not all allocated"});

  // Grant and release cycles
  n = 0;
  while ((rel[0] < 0 || rel[1] < 0 || rel[2] < 0) && n < 2000) begin
    @(posedge i_clk);
    #0.1;
    n++;
    for (int i = 0; i < 3; i++) begin
      if (ctx[i] >= 0 && gnt[i] < 0 && buf_alloc_at(ctx[i]) >= 0) begin
        gnt[i] = buf_log[buf_alloc_at(ctx[i])].cyc;
      end
      if (ctx[i] >= 0 && gnt[i] >= 0 && rel[i] < 0 && !u_dut.entry_valid[ctx[i]]) rel[i] = cycle;
    end
  end
  end_test(name);

  check(gnt[0] >= 0 && gnt[1] >= 0 && gnt[2] >= 0, {name, ": atomics not all granted buffers"});
  check(rel[0] >= 0 && rel[1] >= 0 && rel[2] >= 0, {name, ": atomics not all released"});
  if (gnt[0] >= 0 && gnt[1] >= 0 && rel[0] >= 0 && rel[1] >= 0) begin
    first  = (gnt[0] < gnt[1]) ? 0 : 1;
    second = 1 - first;
    check(gnt[second] > rel[first],
          $sformatf("%s: second atomic of RN-I 8 granted in cycle %0d, first released in %0d",
                    name, gnt[second], rel[first]));
  end
  check(gnt[2] >= 0 && gnt[2] <= txns[85].alloc_cycle + AT_ONCE,
        $sformatf("%s: RN-I 9's atomic granted in cycle %0d, allocated in %0d", name, gnt[2],
                  txns[85].alloc_cycle));
endtask

// -----------------------------------------------------------------------------
// Memory write response order
// -----------------------------------------------------------------------------

// The SN-F Comp reaches the tracker before the write data has left, and the
// CompData from the same buffer finishes after the write. The entry must
// still release and hand the line to its waiters.
task automatic t_comp_before_data();
  kh_line_t l;
  int       c;
  begin_test("write_comp_before_data");
  l = line_of(22);
  sf_presence[l] = bit_of(3);
  sf_uniq[l]     = 1'b1;
  snp_got[l]     = 1'b1;
  snp_dirty[l]   = 1'b1;
  wr_comp_lat    = 1;
  wr_sent_lat    = 8;
  send_stall     = 1'b1;
  issue(43, REQ_READ_ONCE, 11, l, 1'b0);
  issue(44, REQ_READ_NOT_SHARED_DIRTY, 0, l);
  issue(45, REQ_CLEAN_INVALID, 1, l, 1'b0);
  issue(46, REQ_READ_UNIQUE, 5, l);
  repeat (40) @(posedge i_clk);
  check(wr_log.size() == 1 && send_log.size() == 0, "write not issued ahead of the CompData");
  send_stall = 1'b0;
  end_test("write_comp_before_data");
  check(lkup_log.size() == 4, "waiters did not get the line");
  c = ctx_of(43);
  foreach (send_log[i]) begin
    if (send_log[i].ctx == c && wr_log.size() >= 1)
      check(send_log[i].cyc > wr_log[0].cyc + wr_sent_lat, "CompData not after the write");
  end
endtask

task automatic t_write_comp_first(input bit victim);
  kh_line_t l;
  string    name;
  int       c;
  int       d;
  name = victim ? "victim_comp_before_data" : "write_no_snp_comp_before_data";
  begin_test(name);
  l = line_of(50);
  wr_comp_lat = 1;
  wr_sent_lat = 6;
  snp_got[l]   = 1'b1;
  snp_dirty[l] = 1'b1;
  if (victim) begin
    inject_victim(4, l, bit_of(6), 1'b1);
    issue(47, REQ_READ_SHARED, 2, l);
  end else begin
    issue(47, REQ_WRITE_NO_SNP_FULL, 9, l, 1'b0);
    issue(48, REQ_READ_NO_SNP, 10, l, 1'b0);
  end
  end_test(name);
  check(wr_log.size() == 1, {name, ": one write"});
  if (victim) begin
    check(vb_log.size() == 1 && wr_log.size() == 1 &&
          vb_log[0].cyc > wr_log[0].cyc + wr_sent_lat, {name, ": victim freed before its data left"});
    check(lkup_log.size() == 1 && vb_log.size() == 1 && lkup_log[0].cyc >= vb_log[0].cyc - 1,
          {name, ": waiter looked up before the victim handed on"});
  end else begin
    d = find_rsp(47, RSP_DBID_RESP);
    c = find_rsp(47, RSP_COMP);
    check(d >= 0 && c > d, {name, ": DBIDResp then Comp"});
    check(rd_log.size() == 1 && wr_log.size() == 1 &&
          rd_log[0].cyc > wr_log[0].cyc + wr_sent_lat, {name, ": read passed the write data"});
  end
endtask

// -----------------------------------------------------------------------------
// Dataless requests
// -----------------------------------------------------------------------------

task automatic t_clean_unique(input bit u_other);
  kh_line_t l;
  int       c;
  string    name;
  name = $sformatf("clean_unique_u_other%0d", u_other);
  begin_test(name);
  l = line_of(26);
  if (u_other) begin
    sf_presence[l] = bit_of(5);
    sf_uniq[l]     = 1'b1;
    snp_got[l]     = 1'b1;
    snp_dirty[l]   = 1'b1;
  end else begin
    sf_presence[l] = bit_of(1) | bit_of(2);
  end
  issue(11, REQ_CLEAN_UNIQUE, 1, l, 1'b1, 1);
  end_test(name);
  check(lkup_log.size() == 1 && lkup_log[0].op == SF_OP_MAKE_UNIQUE, {name, ": lookup op"});
  check(snp_log.size() == 1 && snp_log[0].op == SNP_CLEAN_INVALID &&
        snp_log[0].targets == (u_other ? bit_of(5) : bit_of(2)), {name, ": snoop"});
  check(buf_log.size() == (u_other ? 1 : 0), {name, ": buffer"});
  check(wr_log.size() == (u_other ? 1 : 0), {name, ": dirty data write"});
  c = find_rsp(11, RSP_COMP);
  check(c >= 0 && rsp_log[c].flit.resp.state == CS_UC, {name, ": Comp UC"});
  if (u_other && c >= 0 && wr_log.size() == 1)
    check(rsp_log[c].cyc >= wr_log[0].cyc + wr_comp_lat, {name, ": Comp before the write Comp"});
  check(ack_log.size() == 1, {name, ": CompAck"});
endtask

task automatic t_make_unique();
  int c;
  begin_test("make_unique");
  sf_presence[line_of(27)] = bit_of(0) | bit_of(3);
  issue(12, REQ_MAKE_UNIQUE, 0, line_of(27), 1'b1, 1);
  end_test("make_unique");
  check(snp_log.size() == 1 && snp_log[0].op == SNP_MAKE_INVALID && snp_log[0].targets == bit_of(3),
        "SnpMakeInvalid");
  c = find_rsp(12, RSP_COMP);
  check(c >= 0 && rsp_log[c].flit.resp.state == CS_UC, "Comp UC");
  check(buf_log.size() == 0, "buffer for SnpMakeInvalid");
endtask

task automatic t_evict();
  int c;
  begin_test("evict");
  sf_presence[line_of(28)] = bit_of(4);
  sf_uniq[line_of(28)]     = 1'b1;
  issue(13, REQ_EVICT, 4, line_of(28), 1'b0, 1);
  end_test("evict");
  check(lkup_log.size() == 1 && lkup_log[0].op == SF_OP_CLEAR_OWN, "Evict lookup op");
  c = find_rsp(13, RSP_COMP);
  check(c >= 0 && rsp_log[c].flit.resp.state == CS_I && rsp_log[c].flit.dbid ==
        kh_txn_id_t'(txns[13].ctx), "Comp I");
  check(sf_presence[line_of(28)] == '0, "own bit not cleared");
endtask

task automatic t_maintenance(input kh_req_op_e op, input kh_snp_op_e want, input bit dirty);
  kh_line_t l;
  int       c;
  string    name;
  name = $sformatf("%s_dirty%0d", op.name(), dirty);
  begin_test(name);
  l = line_of(29);
  sf_presence[l] = bit_of(2);
  sf_uniq[l]     = 1'b1;
  snp_got[l]     = dirty;
  snp_dirty[l]   = dirty;
  issue(14, op, 9, l, 1'b0);
  end_test(name);
  check(snp_log.size() == 1 && snp_log[0].op == want && snp_log[0].targets == bit_of(2),
        {name, ": snoop"});
  check(wr_log.size() == ((dirty && op != REQ_MAKE_INVALID) ? 1 : 0), {name, ": write"});
  c = find_rsp(14, RSP_COMP);
  check(c >= 0 && rsp_log[c].flit.resp.state == CS_I, {name, ": Comp I"});
endtask

// -----------------------------------------------------------------------------
// Writes
// -----------------------------------------------------------------------------

task automatic t_copy_back(input kh_req_op_e op, input kh_cstate_e state, input bit pd,
                           input bit want_write);
  kh_line_t l;
  int       c;
  string    name;
  name = $sformatf("%s_%s_pd%0d", op.name(), state.name(), pd);
  begin_test(name);
  l = line_of(30);
  sf_presence[l] = bit_of(2);
  sf_uniq[l]     = 1'b1;
  cb_resp[l]     = '{pass_dirty: pd, state: state};
  issue(15, op, 2, l, 1'b0, 1);
  end_test(name);
  check(lkup_log.size() == 1 && lkup_log[0].op ==
        ((op == REQ_WRITE_BACK_FULL) ? SF_OP_CLEAR_OWN : SF_OP_KEEP), {name, ": lookup op"});
  c = find_rsp(15, RSP_COMP_DBID_RESP);
  check(c >= 0 && int'(rsp_log[c].flit.dbid) == txns[15].ctx, {name, ": CompDBIDResp"});
  check(find_rsp(15, RSP_COMP) < 0 && find_rsp(15, RSP_DBID_RESP) < 0, {name, ": extra response"});
  check(buf_log.size() == 1 && buf_log[0].reserve, {name, ": reserve buffer"});
  check(wr_log.size() == (want_write ? 1 : 0), {name, ": memory write"});
  if (want_write) check(wr_log.size() == 1 && wr_log[0].full, {name, ": full write"});
endtask

task automatic t_write_no_snp(input bit full, input kh_resp_err_e sn_err);
  kh_line_t l;
  int       d;
  int       c;
  string    name;
  name = $sformatf("write_no_snp_full%0d_err%0d", full, sn_err);
  begin_test(name);
  l = line_of(31);
  mem_wr_err[l] = sn_err;
  issue(16, full ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL, 10, l, 1'b0);
  end_test(name);
  check(lkup_log.size() == 0, {name, ": looked up"});
  d = find_rsp(16, RSP_DBID_RESP);
  c = find_rsp(16, RSP_COMP);
  check(d >= 0 && c > d, {name, ": DBIDResp then Comp"});
  check(wr_log.size() == 1 && wr_log[0].full == full, {name, ": write size"});
  if (c >= 0 && wr_log.size() == 1) begin
    check(rsp_log[c].cyc >= wr_log[0].cyc + wr_comp_lat, {name, ": Comp before the SN-F Comp"});
    check(rsp_log[c].flit.resp_err == sn_err, {name, ": SN-F error not passed on"});
  end
endtask

task automatic t_write_unique(input bit full, input bit dirty);
  kh_line_t l;
  int       c;
  string    name;
  name = $sformatf("write_unique_full%0d_dirty%0d", full, dirty);
  begin_test(name);
  l = line_of(32);
  if (dirty) begin
    sf_presence[l] = bit_of(3);
    sf_uniq[l]     = 1'b1;
  end else begin
    sf_presence[l] = bit_of(3) | bit_of(4);
  end
  snp_got[l]   = dirty && !full;
  snp_dirty[l] = dirty && !full;
  issue(17, full ? REQ_WRITE_UNIQUE_FULL : REQ_WRITE_UNIQUE_PTL, 8, l, 1'b0);
  end_test(name);
  check(lkup_log.size() == 1 && lkup_log[0].op == SF_OP_INVALIDATE, {name, ": lookup op"});
  check(snp_log.size() == 1 && snp_log[0].op == (full ? SNP_MAKE_INVALID : SNP_CLEAN_INVALID) &&
        snp_log[0].targets == sf_presence_before(dirty), {name, ": snoop"});
  check(find_rsp(17, RSP_DBID_RESP) >= 0, {name, ": DBIDResp"});
  c = find_rsp(17, RSP_COMP);
  check(c > find_rsp(17, RSP_DBID_RESP), {name, ": Comp after DBIDResp"});
  check(wr_log.size() == 1 && wr_log[0].full == (full || dirty), {name, ": write size"});
  if (c >= 0 && wr_log.size() == 1)
    check(rsp_log[c].cyc >= wr_log[0].cyc + wr_comp_lat, {name, ": Comp before the SN-F Comp"});
  check(sf_presence[l] == '0, {name, ": filter not invalid"});
endtask

function automatic kh_rnf_vec_t sf_presence_before(input bit dirty);
  return dirty ? bit_of(3) : (bit_of(3) | bit_of(4));
endfunction

// An SN-F write error after the requester has its completion is logged with
// the SN-F node as port and the line address
task automatic t_sn_write_error(input bit victim);
  kh_line_t l;
  string    name;
  name = victim ? "victim_write_error_logged" : "copy_back_write_error_logged";
  begin_test(name);
  l = line_of(45);
  mem_wr_err[l] = ERR_DERR;
  cb_resp[l]    = '{pass_dirty: 1'b1, state: CS_UD};
  snp_got[l]    = 1'b1;
  snp_dirty[l]  = 1'b1;
  if (victim) begin
    inject_victim(2, l, bit_of(4), 1'b1);
  end else begin
    sf_presence[l] = bit_of(2);
    sf_uniq[l]     = 1'b1;
    issue(70, REQ_WRITE_BACK_FULL, 2, l, 1'b0, 1);
  end
  end_test(name);
  check(wr_log.size() == 1, {name, ": no memory write"});
  check(err_log.size() == 1 && err_log[0].evt.kind == EVT_ERR_SN_RESP &&
        int'(err_log[0].evt.port) == int'(NODE_SN_BASE) + int'(kh_sn_port(l)) &&
        err_log[0].evt.addr == {l, 6'd0}, {name, ": error event"});
endtask

// The worst snoop RespErr reaches the requester's Comp, and a back-invalidation
// logs it with the home node as port
task automatic t_snoop_error(input kh_req_op_e op, input bit dirty, input kh_resp_err_e e);
  kh_line_t l;
  string    name;
  int       c;
  name = $sformatf("snoop_error_%s_dirty%0d", op.name(), dirty);
  begin_test(name);
  l = line_of(46);
  sf_presence[l] = bit_of(2);
  sf_uniq[l]     = 1'b1;
  snp_got[l]     = dirty;
  snp_dirty[l]   = dirty;
  snp_err[l]     = e;
  issue(71, op, 9, l, 1'b0);
  end_test(name);
  c = find_rsp(71, RSP_COMP);
  check(c >= 0 && rsp_log[c].flit.resp_err == e, {name, ": Comp RespErr"});
  check(wr_log.size() == (dirty ? 1 : 0), {name, ": memory write"});
  check(err_log.size() == 0, {name, ": error logged"});
endtask

task automatic t_victim_snoop_error();
  kh_line_t l;
  begin_test("victim_snoop_error_logged");
  l = line_of(47);
  snp_err[l] = ERR_NDERR;
  inject_victim(6, l, bit_of(3) | bit_of(5), 1'b0);
  end_test("victim_snoop_error_logged");
  check(err_log.size() == 1 && err_log[0].evt.kind == EVT_ERR_SN_RESP &&
        err_log[0].evt.port == (RN_W + 1)'(NODE_HN) && err_log[0].evt.addr == {l, 6'd0},
        "back-invalidation snoop error event");
  check(vb_log.size() == 1, "victim not freed");
endtask

// -----------------------------------------------------------------------------
// Completion acknowledgement
// -----------------------------------------------------------------------------

task automatic t_no_comp_ack();
  begin_test("missing_comp_ack");
  issue(18, REQ_READ_SHARED, 5, line_of(33), 1'b0);
  end_test("missing_comp_ack");
  check(err_log.size() == 1 && err_log[0].evt.kind == EVT_ERR_NO_COMP_ACK &&
        int'(err_log[0].evt.port) == 5, "EVT_ERR_NO_COMP_ACK not logged");
  check(ack_log.size() == 0, "CompAck sent");
endtask

task automatic t_comp_ack_wait();
  begin_test("comp_ack_wait");
  hold_ack[19] = 1'b1;
  issue(19, REQ_READ_UNIQUE, 3, line_of(34));
  repeat (40) @(posedge i_clk);
  check(txns[19].completions == 1, "read not completed");
  check(free_cnt == (TRK_W + 1)'(NUM_TRK - 1), "entry released before CompAck");
  check(closing_cnt == 1, "entry waiting only for CompAck not counted as closing");
  send_ack(19);
  repeat (2) @(posedge i_clk);
  check(closing_cnt == 0, "released entry still counted as closing");
  end_test("comp_ack_wait");
endtask

// The requester may hold its CompAck for any time, and the entry must wait
// for it however long that is
task automatic t_comp_ack_late();
  localparam int ACK_DELAY = 5000;
  string name;
  name = "comp_ack_after_5000_cycles";
  begin_test(name);
  hold_ack[40] = 1'b1;
  issue(40, REQ_READ_SHARED, 0, line_of(41));
  repeat (ACK_DELAY) @(posedge i_clk);
  check(txns[40].completions == 1, {name, ": read not completed"});
  check(free_cnt == (TRK_W + 1)'(NUM_TRK - 1), {name, ": entry released before CompAck"});
  send_ack(40);
  end_test(name);
  check(ack_log.size() == 1 && ack_log[0].cyc - txns[40].alloc_cycle > ACK_DELAY,
        {name, ": CompAck not held"});
endtask

// ReadOnces of the RN-I ports to one line with a slow SN-F. The last one
// waits behind the others for far longer than any one read takes.
task automatic t_slow_memory_queue();
  localparam int READS = 12;
  localparam int LATENCY = 500;
  string    name;
  kh_line_t l;
  int       n;
  name = "read_once_queue_slow_memory";
  begin_test(name);
  l       = line_of(42);
  mem_lat = LATENCY;
  for (int k = 0; k < READS; k++) issue(50 + k, REQ_READ_ONCE, NUM_RNF + k % NUM_RNI, l);
  n = 0;
  while (n < READS * (LATENCY + 40) && rd_log.size() < READS) begin
    @(posedge i_clk);
    n++;
  end
  end_test(name);
  check(rd_log.size() == READS, {name, ": reads"});
  check(ack_log.size() == READS, {name, ": CompAcks"});
  check(ack_log.size() == READS && ack_log[READS-1].cyc - txns[50].alloc_cycle > READS * LATENCY,
        {name, ": reads overlapped on the line"});
endtask

// WriteNoSnpFull to one line with a slow SN-F Comp. The last write waits
// behind the others with no message of its own outstanding.
task automatic t_slow_write_queue();
  localparam int WRITES = 12;
  localparam int LATENCY = 500;
  string    name;
  kh_line_t l;
  int       n;
  int       last;
  name = "write_no_snp_queue_slow_comp";
  begin_test(name);
  l           = line_of(43);
  wr_comp_lat = LATENCY;
  for (int k = 0; k < WRITES; k++) begin
    issue(70 + k, REQ_WRITE_NO_SNP_FULL, NUM_RNF + k % NUM_RNI, l, 1'b0);
  end
  n = 0;
  while (n < WRITES * (LATENCY + 40) && wr_log.size() < WRITES) begin
    @(posedge i_clk);
    n++;
  end
  end_test(name);
  check(wr_log.size() == WRITES, {name, ": writes"});
  last = find_rsp(70 + WRITES - 1, RSP_COMP);
  check(last >= 0 && rsp_log[last].cyc - txns[70 + WRITES - 1].alloc_cycle > WRITES * LATENCY,
        {name, ": writes overlapped on the line"});
endtask

// Two ordered writes of one RN-I stream whose Comps meet a port that takes
// one response and then stalls. The second Comp is held while the first
// write releases, and its request must stay up through the release.
task automatic t_ordered_comp_held();
  kh_line_t l0;
  kh_line_t l1;
  int       port;
  int       c0;
  int       c1;
  string    name;
  name = "ordered_comp_held";
  begin_test(name);
  port = NUM_RNF;
  l0   = line_of(60);
  l1   = line_of(61);
  for (int t = 0; t < 2; t++) begin
    note_txn(40 + t, REQ_WRITE_NO_SNP_FULL, port, t == 0 ? l0 : l1, 1'b0);
    alloc_staged[0]               = make_req(40 + t, REQ_WRITE_NO_SNP_FULL, port,
                                             t == 0 ? l0 : l1, 1'b0);
    alloc_staged[0].req.order     = 1'b1;
    alloc_staged[0].req.stream_id = '0;
    alloc_staged_valid[0]         = 1'b1;
    @(posedge i_clk);
    txns[40 + t].alloc_cycle = cycle;
  end

  // Stall from the second DBIDResp until both SN-F Comps are in
  while (find_rsp(41, RSP_DBID_RESP) < 0) @(posedge i_clk);
  rsp_stall[port] = 1'b1;
  while (wr_log.size() < 2) @(posedge i_clk);
  repeat (wr_comp_lat + 6) @(posedge i_clk);

  // One response taken, then two cycles without
  rsp_stall[port] = 1'b0;
  @(posedge i_clk);
  rsp_stall[port] = 1'b1;
  repeat (3) @(posedge i_clk);
  rsp_stall[port] = 1'b0;
  end_test(name);

  c0 = find_rsp(40, RSP_COMP);
  c1 = find_rsp(41, RSP_COMP);
  check(c0 >= 0 && c1 > c0, {name, ": Comps out of stream order"});
  check(wr_log.size() == 2 && wr_log[0].line == l0, {name, ": writes out of stream order"});
endtask

// -----------------------------------------------------------------------------
// Same-line ordering
// -----------------------------------------------------------------------------

task automatic t_collision_order();
  kh_line_t l;
  int       ca;
  int       cb;
  int       cc;
  begin_test("collision_order");
  l = line_of(35);
  hold_ack[20] = 1'b1;
  issue_pair(20, REQ_READ_SHARED, 1, l, 21, REQ_CLEAN_UNIQUE, 2, l);
  issue(22, REQ_READ_UNIQUE, 3, l);
  repeat (30) @(posedge i_clk);
  check(lkup_log.size() == 1, "waiters looked up while the owner holds the line");
  send_ack(20);
  end_test("collision_order");
  ca = ctx_of(20);
  cb = ctx_of(21);
  cc = ctx_of(22);
  check(lkup_log.size() == 3 && lkup_log[0].ctx == ca && lkup_log[1].ctx == cb &&
        lkup_log[2].ctx == cc, "lookups out of arrival order");
  check(rd_log.size() >= 2 && rd_log[0].ctx == ca && rd_log[1].ctx == cc,
        "waiting read issued its speculative read early");
  check(ack_log.size() == 3 && lkup_log.size() == 3 && lkup_log[1].cyc > ack_log[0].cyc &&
        lkup_log[2].cyc > ack_log[1].cyc, "line handed on before CompAck");
endtask

// -----------------------------------------------------------------------------
// Victims
// -----------------------------------------------------------------------------

task automatic t_victim_owner();
  kh_line_t l;
  begin_test("victim_as_owner");
  l = line_of(36);
  snp_got[l]   = 1'b1;
  snp_dirty[l] = 1'b1;
  inject_victim(3, l, bit_of(2), 1'b1);
  check(vb_busy[3], "back-invalidation not started");
  end_test("victim_as_owner");
  check(snp_log.size() == 1 && snp_log[0].ctx == NUM_TRK + 3 && snp_log[0].op == SNP_CLEAN_INVALID
        && snp_log[0].targets == bit_of(2) && snp_log[0].line == l, "back-invalidation snoop");
  check(buf_log.size() == 1 && buf_log[0].reserve && buf_log[0].ctx == NUM_TRK + 3,
        "victim buffer");
  check(wr_log.size() == 1 && wr_log[0].ctx == NUM_TRK + 3 && wr_log[0].full, "victim write");
  check(vb_log.size() == 1 && vb_log[0].vb == 3 && wr_log.size() == 1 &&
        vb_log[0].cyc > wr_log[0].cyc + wr_comp_lat, "victim freed before its write Comp");
endtask

task automatic t_victim_behind_owner();
  kh_line_t l;
  int       vs;
  begin_test("victim_behind_owner");
  l = line_of(37);
  hold_ack[23] = 1'b1;
  issue(23, REQ_READ_SHARED, 1, l);
  issue(24, REQ_READ_SHARED, 2, l);
  repeat (20) @(posedge i_clk);
  inject_victim(5, l, bit_of(1), 1'b1);
  repeat (20) @(posedge i_clk);
  check(snp_log.size() == 0 && !vb_busy[5], "victim started while the owner holds the line");
  send_ack(23);
  end_test("victim_behind_owner");
  vs = -1;
  foreach (snp_log[i]) if (snp_log[i].ctx == NUM_TRK + 5) vs = i;
  check(vs >= 0, "victim never back-invalidated");
  check(lkup_log.size() == 2 && vb_log.size() == 1 && lkup_log[1].cyc > vb_log[0].cyc - 1,
        "waiter looked up before the victim handed the line on");
  check(vs >= 0 && snp_log[vs].cyc > ack_log[0].cyc, "victim snoop before the owner released");
endtask

task automatic t_victim_same_cycle();
  kh_line_t l;
  int       vs;
  begin_test("victim_same_cycle_as_waiter");
  l = line_of(38);
  hold_ack[28] = 1'b1;
  issue(28, REQ_READ_SHARED, 1, l);
  repeat (20) @(posedge i_clk);
  begin
    ev_t ev;
    ev = '{default: 0};
    ev.kind            = EV_VICTIM;
    ev.due             = cycle + 1;
    ev.victim.vb       = VB_W'(2);
    ev.victim.line     = l;
    ev.victim.presence = bit_of(1);
    ev.victim.uniq     = 1'b1;
    schedule(ev);
  end
  issue(29, REQ_READ_SHARED, 2, l);
  repeat (20) @(posedge i_clk);
  check(victim_cycles.size() == 1 && victim_cycles[0] == txns[29].alloc_cycle,
        "victim and request not presented in one cycle");
  send_ack(28);
  end_test("victim_same_cycle_as_waiter");
  vs = -1;
  foreach (snp_log[i]) if (snp_log[i].ctx == NUM_TRK + 2) vs = i;
  check(vs >= 0 && lkup_log.size() == 2 && lkup_log[1].cyc > snp_log[vs].cyc,
        "same-cycle waiter went ahead of the victim");
endtask

task automatic t_take_back(input bit swap, input bit swap_owner);
  kh_line_t l;
  kh_line_t l2;
  string    name;
  int       vs;
  name = $sformatf("take_back_swap%0d_owner%0d", swap, swap_owner);
  begin_test(name);
  l  = line_of(40);
  l2 = line_of(44);
  cb_resp[l]   = '{pass_dirty: 1'b1, state: CS_UD};
  snp_got[l2]   = 1'b1;
  snp_dirty[l2] = 1'b1;
  if (swap_owner) begin
    hold_ack[27] = 1'b1;
    issue(27, REQ_READ_SHARED, 5, l2);
    repeat (20) @(posedge i_clk);
  end
  sf_hold = 1'b1;
  issue(25, REQ_WRITE_BACK_FULL, 1, l, 1'b0, 1);
  issue(26, REQ_READ_SHARED, 2, l);
  inject_victim(7, l, bit_of(1), 1'b1);
  sf_take[l] = 7;
  if (swap) begin
    sf_swap_valid[l] = 1'b1;
    sf_swap[l]       = '{vb: VB_W'(7), line: l2, presence: bit_of(4), uniq: 1'b1};
  end
  repeat (5) @(posedge i_clk);
  sf_hold = 1'b0;
  repeat (30) @(posedge i_clk);
  if (swap_owner) begin
    check(!vb_busy[7], "swapped victim started ahead of the owner of its line");
    send_ack(27);
  end
  end_test(name);
  vs = -1;
  foreach (snp_log[i]) if (snp_log[i].ctx == NUM_TRK + 7) vs = i;
  if (!swap) begin
    check(vs < 0 && vb_log.size() == 0, {name, ": taken-back victim still ran"});
  end else begin
    check(vs >= 0 && snp_log[vs].line == l2 && snp_log[vs].targets == bit_of(4),
          {name, ": swapped victim not back-invalidated on its new line"});
    check(vb_log.size() == 1 && vb_log[0].vb == 7, {name, ": swapped victim not freed"});
    if (swap_owner && vs >= 0)
      check(snp_log[vs].cyc > ack_log[0].cyc, {name, ": victim ran before the owner released"});
  end
  check(lkup_log.size() == (swap_owner ? 3 : 2), {name, ": lookups"});
  foreach (wr_log[i]) if (wr_log[i].line == l) check(wr_log[i].ctx == ctx_of(25),
        {name, ": line written by the victim"});
endtask

// Victims waiting behind held reads of their lines and victims running their
// back-invalidation both hold their entries. Only the running ones are busy,
// so that a waiting one can still be taken back.
task automatic t_victims_in_use(input int waiting);
  string    name;
  kh_line_t l;
  name = $sformatf("victims_in_use_%0d_waiting", waiting);
  begin_test(name);
  for (int v = 0; v < waiting; v++) begin
    l = line_of(300 + v);
    hold_ack[60 + v] = 1'b1;
    issue(60 + v, REQ_READ_SHARED, v % NUM_RNF, l);
  end
  repeat (20) @(posedge i_clk);
  done_stall = 1'b1;
  for (int v = 0; v < NUM_VB; v++) begin
    l = line_of((v < waiting) ? 300 + v : 400 + v);
    inject_victim(v, l, bit_of((v + 1) % NUM_RNF), 1'b0);
  end
  repeat (20) @(posedge i_clk);
  check($countones(vb_busy) == NUM_VB - waiting, {name, ": running victims"});
  check($countones(vb_used) == NUM_VB, {name, ": victim entries in use"});
  check(busy, {name, ": tracker idle with victims held"});
  done_stall = 1'b0;
  repeat (40) @(posedge i_clk);
  check($countones(vb_used) == waiting, {name, ": entries of finished victims still in use"});
  for (int v = 0; v < waiting; v++) send_ack(60 + v);
  end_test(name);
  check(vb_used == '0, {name, ": victim entries in use after the drain"});
  check(vb_log.size() == NUM_VB, {name, ": victims not all freed"});
endtask

// -----------------------------------------------------------------------------
// Exclusive monitor across a disconnect
// -----------------------------------------------------------------------------

// An exclusive ReadNoSnp of RN-F 2 waits behind a held read of its line, and
// the node's connected bit falls a set number of cycles after the first
// cycle in which the read is active. The node's exclusive WriteNoSnpFull then passes only if the
// monitor was kept: always when the read became active in or after the first
// cycle with SYSCOREQ low (one cycle before the connected bit falls), never
// when it became active NUM_TRK or more cycles before that cycle.
task automatic t_excl_across_disconnect(input int fall_after, input bit kept);
  string    name;
  kh_line_t l;
  kh_alloc_t a;
  int       c;
  int       s;
  name = $sformatf("excl_read_connected_falls_%0d_after_active", fall_after);
  begin_test(name);
  l = line_of(500);
  hold_ack[80] = 1'b1;
  issue(80, REQ_READ_SHARED, 1, l);
  repeat (20) @(posedge i_clk);
  note_txn(81, REQ_READ_NO_SNP, 2, l, 1'b0);
  a = make_req(81, REQ_READ_NO_SNP, 2, l, 1'b0);
  a.req.excl  = 1'b1;
  a.req.lp_id = LPID_W'(5);
  alloc_staged[0]       = a;
  alloc_staged_valid[0] = 1'b1;
  @(posedge i_clk);
  repeat (10) @(posedge i_clk);
  c = ctx_of(81);
  check(c >= 0 && !u_dut.ctx_active[c], {name, ": exclusive read not waiting"});
  // The CompAck is scheduled without waiting, so that the watch below sees
  // the first cycle in which the read is active. Sampled and driven at the
  // falling edge, a fall after zero cycles lands in that cycle.
  begin
    ev_t ev;
    ev = '{default: 0};
    ev.kind = EV_ACK;
    ev.ctx  = ctx_of(80);
    ev.port = 1;
    ev.due  = cycle + 1;
    schedule(ev);
  end
  @(negedge i_clk);
  check(!u_dut.ctx_active[c], {name, ": exclusive read active before the CompAck"});
  while (!u_dut.ctx_active[c]) @(negedge i_clk);
  repeat (fall_after) @(negedge i_clk);
  connected[2] = 1'b0;
  repeat (100) @(posedge i_clk);
  connected[2] = 1'b1;
  repeat (20) @(posedge i_clk);
  note_txn(82, REQ_WRITE_NO_SNP_FULL, 2, l, 1'b0);
  a = make_req(82, REQ_WRITE_NO_SNP_FULL, 2, l, 1'b0);
  a.req.excl  = 1'b1;
  a.req.lp_id = LPID_W'(5);
  alloc_staged[0]       = a;
  alloc_staged_valid[0] = 1'b1;
  @(posedge i_clk);
  end_test(name);
  s = find_rsp(82, RSP_COMP);
  check(s >= 0 && rsp_log[s].flit.resp_err == (kept ? ERR_EXOK : ERR_OK),
        {name, kept ? ": exclusive store failed" : ": exclusive store passed"});
  check((wr_log.size() == 1) == kept, {name, ": memory write"});
endtask

// -----------------------------------------------------------------------------
// Lookup fairness
// -----------------------------------------------------------------------------

// Per waiting lookup: cycles waited and grants of its bank to other entries
int lkup_waited [NUM_TRK];
int lkup_passed [NUM_TRK];
int lkup_waited_max;
int lkup_passed_max;

always @(posedge i_clk) begin
  if (!i_rst_n) begin
    foreach (lkup_waited[i]) begin
      lkup_waited[i] = 0;
      lkup_passed[i] = 0;
    end
    lkup_waited_max = 0;
    lkup_passed_max = 0;
  end else begin
    for (int i = 0; i < NUM_TRK; i++) begin
      bit taken;
      taken = 1'b0;
      for (int b = 0; b < SF_BANKS; b++) begin
        if (sf_lkup_valid[b] && sf_lkup_ready[b] && int'(sf_lkup[b].ctx) == i) taken = 1'b1;
      end
      if (lkup_req[i] && !taken) begin
        lkup_waited[i]++;
        if (sf_lkup_ready[kh_sf_bank(u_dut.ctx_line[i])]) lkup_passed[i]++;
      end else begin
        if (lkup_waited[i] > lkup_waited_max) lkup_waited_max = lkup_waited[i];
        if (lkup_passed[i] > lkup_passed_max) lkup_passed_max = lkup_passed[i];
        lkup_waited[i] = 0;
        lkup_passed[i] = 0;
      end
    end
  end
end

// Every entry asks the same bank at once while the bank is slow, and each
// lookup is replayed a few times so that served entries ask again. No lookup
// may see another entry granted twice while it waits.
task automatic t_lookup_fairness();
  localparam int REPLAYS = 3;
  string name;
  name = "lookup_fairness";
  begin_test(name);
  sf_hold = 1'b1;
  for (int k = 0; k < NUM_TRK; k++) begin
    sf_replay[line_of(4 * (k + 8))] = REPLAYS;
    issue(100 + k, REQ_EVICT, k % NUM_RNF, line_of(4 * (k + 8)), 1'b0, 1);
  end
  repeat (2) @(posedge i_clk);
  check(lkup_req == '1, {name, ": not every entry waits for a lookup"});
  check(closing_cnt == 0, {name, ": entries with a lookup to do counted as closing"});
  ready_pct = 30;
  sf_hold   = 1'b0;
  end_test(name);
  $display("    lookup wait: at most %0d cycles, %0d other grants ahead", lkup_waited_max,
           lkup_passed_max);
  check(lkup_passed_max <= NUM_TRK - 1, {name, ": a lookup was passed over more than once"});
  check(lkup_passed_max >= NUM_TRK / 2, {name, ": lookups did not compete"});
  check(lkup_log.size() == NUM_TRK * (REPLAYS + 1), {name, ": lookups"});
endtask

// -----------------------------------------------------------------------------
// Random traffic
// -----------------------------------------------------------------------------

task automatic t_random(input int count, input int pct);
  kh_req_op_e rnf_ops [$] = '{REQ_READ_ONCE, REQ_READ_CLEAN, REQ_READ_SHARED,
                              REQ_READ_NOT_SHARED_DIRTY, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE,
                              REQ_MAKE_UNIQUE, REQ_EVICT, REQ_WRITE_BACK_FULL,
                              REQ_WRITE_CLEAN_FULL, REQ_WRITE_UNIQUE_PTL, REQ_CLEAN_SHARED,
                              REQ_ATOMIC_LOAD};
  kh_req_op_e rni_ops [$] = '{REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_WRITE_NO_SNP_FULL,
                              REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_FULL,
                              REQ_WRITE_UNIQUE_PTL, REQ_CLEAN_INVALID, REQ_MAKE_INVALID,
                              REQ_ATOMIC_SWAP, REQ_ATOMIC_STORE};
  // Some ports have credits for one or two lines from the line buffers
  int         crd_pick [3] = '{BEATS, 2 * BEATS, CRD_DEFAULT};
  string name;
  int    issued;
  int    victims;
  int    stalled;
  name = $sformatf("random_%0d_ready%0d", count, pct);
  begin_test(name);
  ready_pct = pct;
  issued    = 0;
  victims   = 0;
  stalled   = 0;
  for (int p = 0; p < NUM_RN; p++) crd_total[p] = crd_pick[$urandom % 3];
  while (issued < count) begin
    kh_alloc_t a [2];
    bit        v [2];
    // Cycle watchdog: a tracker that frees no entry stops the case
    stalled = (int'(free_cnt) >= 4) ? 0 : stalled + 1;
    if (stalled >= TIMEOUT) begin
      check(1'b0, $sformatf("%s: no entry freed for %0d cycles", name, TIMEOUT));
      break;
    end
    v[0] = 1'b0;
    v[1] = 1'b0;
    if (int'(free_cnt) >= 4) begin
      for (int k = 0; k < 2; k++) begin
        if (issued < count && ($urandom % 100) < 40) begin
          int         port;
          kh_req_op_e op;
          kh_line_t   l;
          port = $urandom % NUM_RN;
          op   = (port < NUM_RNF) ? rnf_ops[$urandom % rnf_ops.size()] :
                                    rni_ops[$urandom % rni_ops.size()];
          if (kh_is_lane1(op) != (k == 1)) continue;
          l = line_of(64 + ($urandom % 6));
          note_txn(issued + 1, op, port, l, port < NUM_RNF);
          a[k] = make_req(issued + 1, op, port, l, port < NUM_RNF);
          v[k] = 1'b1;
          if (kh_pocq_pkg::kh_pocq_flow(op) == kh_pocq_pkg::FLOW_ATOMIC) begin
            a[k].req.size     = 3'd3;
            a[k].req.exp_comp_ack = 1'b0;
            a[k].far_exec     = $urandom % 2;
            txns[issued + 1].far = a[k].far_exec;
            txns[issued + 1].ack = 1'b0;
          end
          if (($urandom % 4) == 0) begin
            snp_got[l]   = 1'b1;
            snp_dirty[l] = $urandom % 2;
          end else begin
            snp_got[l]   = 1'b0;
            snp_dirty[l] = 1'b0;
          end
          cb_resp[l] = '{pass_dirty: $urandom % 2, state: kh_cstate_e'($urandom % 4)};
          if (($urandom % 20) == 0) sf_replay[l] = 1;
          if (($urandom % 20) == 0) mem_drop[l] = 1;
          issued++;
        end
      end
    end
    alloc_staged[0]    = a[0];
    alloc_staged[1]    = a[1];
    alloc_staged_valid = {v[1], v[0]};
    if (($urandom % 40) == 0 && vb_busy == '0 && victims < NUM_VB) begin
      ev_t ev;
      ev = '{default: 0};
      ev.kind            = EV_VICTIM;
      ev.due             = cycle + 1;
      ev.victim.vb       = VB_W'(victims);
      ev.victim.line     = line_of(64 + ($urandom % 6));
      ev.victim.presence = kh_rnf_vec_t'($urandom);
      ev.victim.uniq     = $urandom % 2;
      schedule(ev);
      victims++;
    end
    @(posedge i_clk);
  end
  end_test(name);
  check(vb_log.size() == victims, {name, ": victims not all freed"});
endtask

// -----------------------------------------------------------------------------
// Test list
// -----------------------------------------------------------------------------

task automatic run_all();
  t_read_no_snp();
  t_read_once_miss();
  t_back_to_back();
  t_read_shared("read_shared_miss", REQ_READ_SHARED, '0, 1'b0, CS_UC);
  t_read_shared("read_clean_s", REQ_READ_CLEAN, bit_of(0) | bit_of(2), 1'b0, CS_SC);
  t_read_shared("read_shared_u_own", REQ_READ_SHARED, bit_of(1), 1'b1, CS_UC);
  t_read_shared_u_other(1'b1, 1'b1);
  t_read_shared_u_other(1'b1, 1'b0);
  t_read_shared_u_other(1'b0, 1'b0);
  t_read_unique_s();
  t_read_unique_u(1'b1);
  t_read_unique_u(1'b0);
  t_read_once_u_other();
  t_direct_fallback(1'b1);
  t_direct_fallback(1'b0);
  t_direct_two_results();
  t_direct_behind_held();
  t_direct_buffer_limit_atomic();
  t_direct_buffer_limit_refused();
  t_same_line_waiters();
  t_waiter_order();
  t_waiter_credit_loss();
  t_waiter_copy_back_stream();
  t_credit_room_gating();
  t_credit_room_spacing();
  t_atomic_send(REQ_ATOMIC_LOAD, 1'b0);
  t_atomic_send(REQ_ATOMIC_STORE, 1'b0);
  t_atomic_send(REQ_ATOMIC_SWAP, 1'b1);
  t_atomic_send(REQ_ATOMIC_STORE, 1'b1);
  t_dmt_room();
  t_amo_busy();
  t_amo_busy_write();
  t_amo_buffers();
  t_comp_before_data();
  t_write_comp_first(1'b0);
  t_write_comp_first(1'b1);
  t_damaged();
  t_spec_drop();
  t_replay();
  t_replay_tick(0);
  t_replay_tick(5);
  t_clean_unique(1'b0);
  t_clean_unique(1'b1);
  t_make_unique();
  t_evict();
  t_maintenance(REQ_CLEAN_SHARED, SNP_CLEAN_SHARED, 1'b1);
  t_maintenance(REQ_CLEAN_INVALID, SNP_CLEAN_INVALID, 1'b1);
  t_maintenance(REQ_CLEAN_INVALID, SNP_CLEAN_INVALID, 1'b0);
  t_maintenance(REQ_MAKE_INVALID, SNP_MAKE_INVALID, 1'b0);
  t_copy_back(REQ_WRITE_BACK_FULL, CS_UD, 1'b1, 1'b1);
  t_copy_back(REQ_WRITE_BACK_FULL, CS_UC, 1'b0, 1'b0);
  t_copy_back(REQ_WRITE_BACK_FULL, CS_I, 1'b0, 1'b0);
  t_copy_back(REQ_WRITE_CLEAN_FULL, CS_UC, 1'b1, 1'b1);
  t_write_no_snp(1'b1, ERR_OK);
  t_write_no_snp(1'b0, ERR_NDERR);
  t_write_unique(1'b0, 1'b1);
  t_write_unique(1'b0, 1'b0);
  t_write_unique(1'b1, 1'b1);
  t_sn_write_error(1'b0);
  t_sn_write_error(1'b1);
  t_snoop_error(REQ_CLEAN_INVALID, 1'b1, ERR_DERR);
  t_snoop_error(REQ_MAKE_INVALID, 1'b0, ERR_NDERR);
  t_snoop_error(REQ_CLEAN_SHARED, 1'b1, ERR_NDERR);
  t_victim_snoop_error();
  t_no_comp_ack();
  t_comp_ack_wait();
  t_comp_ack_late();
  t_slow_memory_queue();
  t_slow_write_queue();
  t_ordered_comp_held();
  t_collision_order();
  t_victim_owner();
  t_victim_behind_owner();
  t_victim_same_cycle();
  t_take_back(1'b0, 1'b0);
  t_take_back(1'b1, 1'b0);
  t_take_back(1'b1, 1'b1);
  t_victims_in_use(4);
  t_victims_in_use(NUM_VB);
  t_excl_across_disconnect(0, 1'b1);
  t_excl_across_disconnect(1, 1'b1);
  t_excl_across_disconnect(NUM_TRK + 1, 1'b0);
  t_lookup_fairness();
  t_random(250, 100);
  t_random(250, 60);
  close_test();
endtask
