// =============================================================================
// tb_kh_sf.sv  Snoop-filter unit testbench with reference model
// =============================================================================

`define SF_RAM(bb, mm) dut.g_bank[bb].u_bank.g_macro[mm].u_ram

module tb_kh_sf;

  import kh_pkg::*;
  import kh_sf_pkg::kh_sf_macro_en;

  localparam int CW = SF_DATA_W + SF_ECC_W;
  localparam int NWAYS = SF_WAYS;
  localparam int PERWAY = SF_WAYS_PER_MACRO;
  localparam int LATENCY = 3;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  kh_cfg_t                                cfg;
  kh_rnf_vec_t                            connected;
  logic          [          SF_BANKS-1:0] lkup_valid;
  kh_sf_lkup_t   [          SF_BANKS-1:0] lkup;
  logic          [          SF_BANKS-1:0] lkup_ready;
  logic          [          SF_BANKS-1:0] res_valid;
  kh_sf_res_t    [          SF_BANKS-1:0] res;
  logic                                   victim_valid;
  kh_sf_victim_t                          victim;
  logic          [            NUM_VB-1:0] vb_busy;
  logic                                   vb_free_valid;
  logic          [              VB_W-1:0] vb_free;
  logic                                   sf_ready;
  logic                                   sf_busy;
  logic          [SF_BANKS*SF_MACROS-1:0] macro_ce;
  logic          [          SF_BANKS-1:0] cg_en_bank;
  logic                                   cg_en_shared;
  logic                                   err_valid;
  kh_err_evt_t                            err;
  logic          [         SF_MACROS-1:0] macro_read;
  logic          [         SF_MACROS-1:0] macro_alloc;
  kh_macro_pwr_e [         SF_MACROS-1:0] macro_pwr;
  logic                                   sweep_valid;
  kh_sweep_req_t                          sweep;
  logic                                   sweep_ready;
  logic                                   sweep_done;
  logic                                   sweep_busy;
  logic          [          SF_OCC_W-1:0] occupancy;
  logic          [SF_BANKS-1:0][     2:0] damaged_used;
  logic          [          SF_BANKS-1:0] damaged_bank;

  kh_sf dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_connected    (connected),
      .i_macro_read   (macro_read),
      .i_macro_alloc  (macro_alloc),
      .i_macro_pwr    (macro_pwr),
      .i_sweep_valid  (sweep_valid),
      .i_sweep        (sweep),
      .o_sweep_ready  (sweep_ready),
      .o_sweep_done   (sweep_done),
      .o_sweep_busy   (sweep_busy),
      .i_lkup_valid   (lkup_valid),
      .i_lkup         (lkup),
      .o_lkup_ready   (lkup_ready),
      .o_res_valid    (res_valid),
      .o_res          (res),
      .o_victim_valid (victim_valid),
      .o_victim       (victim),
      .i_vb_busy      (vb_busy),
      .i_vb_free_valid(vb_free_valid),
      .i_vb_free      (vb_free),
      .o_ready        (sf_ready),
      .o_busy         (sf_busy),
      .o_occupancy    (occupancy),
      .o_damaged_used (damaged_used),
      .o_damaged_bank (damaged_bank),
      .o_macro_ce     (macro_ce),
      .o_cg_en_bank   (cg_en_bank),
      .o_cg_en_shared (cg_en_shared),
      .o_err_valid    (err_valid),
      .o_err          (err)
  );

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [SF_TAG_W-1:0] tag;
    kh_rnf_vec_t         presence;
    logic                uniq;
  } m_entry_t;

  m_entry_t       m_way     [SF_BANKS] [SF_ROWS] [    NWAYS];
  bit       [2:0] m_top     [SF_BANKS] [SF_ROWS];
  bit       [2:0] m_inrow   [SF_BANKS] [SF_ROWS] [SF_MACROS];
  int             m_dmg_rows[SF_BANKS] [      $];
  bit             m_dmg_all [SF_BANKS];

  // Victim buffer as the model sees it, plus the tracker stand-in's view
  typedef enum int {
    VB_FREE,
    VB_WAIT,
    VB_BUSY
  } vb_state_e;
  bit                            m_vb_valid    [  NUM_VB];
  kh_line_t                      m_vb_line     [  NUM_VB];
  kh_rnf_vec_t                   m_vb_p        [  NUM_VB];
  bit                            m_vb_u        [  NUM_VB];
  vb_state_e                     vb_state      [  NUM_VB];
  int                            vb_timer      [  NUM_VB];
  bit                            vb_auto;
  bit                            sweep_victims;
  bit                            sweep_race;
  int                            leaving_hits;
  int                            last_sweep_cycles;
  kh_sf_victim_t                 swept_q       [       $];
  int                            pending_free;
  int                            vb_release_q  [       $];

  // Injected faults by macro row
  logic        [SF_ROW_BITS-1:0] m_flip        [int];
  logic        [SF_ROW_BITS-1:0] m_stuck_msk   [int];
  logic        [SF_ROW_BITS-1:0] m_stuck_val   [int];

  // Traffic
  kh_sf_lkup_t                   issue_q       [SF_BANKS] [$];
  kh_sf_lkup_t                   inflight_q    [SF_BANKS] [$];
  longint                        accept_cyc    [SF_BANKS] [$];
  bit                            rdy_prev      [SF_BANKS];
  bit                            drive_gap;
  bit                            auto_resend;
  bit                            check_latency;
  int                            next_ctx;

  kh_sf_res_t                    last_res      [int];
  kh_sf_lkup_t                   replayed_q    [       $];

  // Expected and seen events
  typedef struct packed {
    kh_err_kind_e kind;
    kh_addr_t     addr;
  } err_rec_t;
  err_rec_t err_exp [$];
  err_rec_t err_seen[$];

  longint   cycle;
  longint   ce_seen;
  longint   ce_exp;
  int       errors;

  // Coverage counts
  typedef struct {
    int lookups, hits, misses, victims, takes, swaps, replays;
    int damaged, corrected, uncorrected, bypass, full;
  } counts_t;
  counts_t n;
  counts_t total;

  // Counts of the running test are added to the totals at every reset
  function automatic void add_counts();
    total.lookups += n.lookups;
    total.hits += n.hits;
    total.misses += n.misses;
    total.victims += n.victims;
    total.takes += n.takes;
    total.swaps += n.swaps;
    total.replays += n.replays;
    total.damaged += n.damaged;
    total.corrected += n.corrected;
    total.uncorrected += n.uncorrected;
    total.bypass += n.bypass;
    total.full += n.full;
    n = '{default: 0};
  endfunction

  // Stop once the run has clearly failed, so that a broken design ends in
  // seconds rather than at the time-out
  localparam int MAX_ERRORS = 20;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) $fatal(1, "TB FAIL: %0d errors, stopping", errors);
  endfunction

  // ---------------------------------------------------------------------------
  // Model helpers
  // ---------------------------------------------------------------------------

  function automatic int n_enabled();
    case (cfg.sf_ways)
      2'd0:    return 4;
      2'd1:    return 2;
      default: return 1;
    endcase
  endfunction

  // Hamming code with the data in the non-power-of-two positions, plus parity
  function automatic logic [SF_ECC_W-1:0] m_ecc(m_entry_t e);
    logic [127:0] code;
    logic [SF_DATA_W-1:0] data;
    logic [5:0] check;
    int p, d;
    data = e;
    code = '0;
    d = 0;
    p = 1;
    while (d < SF_DATA_W) begin
      if ((p & (p - 1)) != 0) begin
        code[p] = data[d];
        d++;
      end
      p++;
    end
    check = '0;
    for (int q = 1; q < 128; q++) begin
      for (int j = 0; j < 6; j++) begin
        if (q[j]) check[j] ^= code[q];
      end
    end
    return {^{data, check}, check};
  endfunction

  function automatic int row_key(int b, int m, int row);
    return (b * SF_MACROS + m) * SF_ROWS + row;
  endfunction

  // Bit errors a read of way (m, w) will show
  function automatic int way_errors(int b, int row, int m, int w);
    logic [CW-1:0] good, stored, seen, msk, val;
    int key;
    key    = row_key(b, m, row);
    good   = {m_ecc(m_way[b][row][m*PERWAY+w]), m_way[b][row][m*PERWAY+w]};
    stored = good;
    if (m_flip.exists(key)) stored ^= m_flip[key][w*CW+:CW];
    seen = stored;
    if (m_stuck_msk.exists(key)) begin
      msk  = m_stuck_msk[key][w*CW+:CW];
      val  = m_stuck_val[key][w*CW+:CW];
      seen = (stored & ~msk) | (val & msk);
    end
    return $countones(seen ^ good);
  endfunction

  function automatic void row_written(int b, int m, int row);
    int key;
    key = row_key(b, m, row);
    if (m_flip.exists(key)) m_flip.delete(key);
  endfunction

  function automatic bit [1:0] tree_victim(bit [2:0] t);
    if (t[0] == 1'b0) return {1'b0, t[1]};
    return {1'b1, t[2]};
  endfunction

  function automatic bit [2:0] tree_touch(bit [2:0] t, bit [1:0] idx);
    bit [2:0] n;
    n = t;
    n[0] = (idx[1] == 1'b0);
    if (idx[1] == 1'b0) n[1] = (idx[0] == 1'b0);
    else n[2] = (idx[0] == 1'b0);
    return n;
  endfunction

  function automatic bit is_damaged(int b, int row);
    if (m_dmg_all[b]) return 1;
    for (int k = 0; k < m_dmg_rows[b].size(); k++) if (m_dmg_rows[b][k] == row) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Model of one lookup result
  // ---------------------------------------------------------------------------

  function automatic void model_result(int b, kh_sf_lkup_t lk, kh_sf_res_t got,
                                       ref bit victim_claimed);
    int row, tag, macros, amacros, hit_way, free_way, vic_way, take_idx, target;
    bit hit, take, damaged, dbe_any, sbe_any, alloc, need_victim, changed, keep_op, new_valid;
    kh_rnf_vec_t own, old_p, new_p;
    bit old_u, new_u;
    m_entry_t new_e;
    int nerr;
    bit [SF_MACROS-1:0] err_macros;
    kh_sf_res_t exp;

    row    = int'(kh_sf_row(lk.line));
    tag    = int'(kh_sf_tag(lk.line));
    // Reads and allocation may cover different macros while ways leave
    macros  = $countones(macro_read);
    amacros = $countones(macro_alloc);
    ce_exp += macros;
    n.lookups++;

    // Errors are found and repaired before anything else
    err_macros = '0;
    dbe_any = 0;
    sbe_any = 0;
    for (int m = 0; m < macros; m++) begin
      for (int w = 0; w < PERWAY; w++) begin
        nerr = way_errors(b, row, m, w);
        if (nerr == 1) begin
          sbe_any = 1;
          err_macros[m] = 1;
        end else if (nerr == 2) begin
          dbe_any = 1;
          err_macros[m] = 1;
          m_way[b][row][m*PERWAY+w] = '0;
        end else if (nerr > 2) begin
          fail("test set more than two bit errors in one entry");
        end
      end
    end
    if (err_macros != '0) begin
      for (int m = 0; m < macros; m++) begin
        if (err_macros[m]) begin
          ce_exp++;
          row_written(b, m, row);
        end
      end
      err_exp.push_back('{kind: dbe_any ? EVT_ERR_SF_UNCORRECTED : EVT_ERR_SF_CORRECTED,
                        addr: {lk.line, 6'b0}});
      if (dbe_any) begin
        n.uncorrected++;
        if (!is_damaged(b, row)) begin
          if (m_dmg_rows[b].size() < SF_DAMAGED_SETS) m_dmg_rows[b].push_back(row);
          else m_dmg_all[b] = 1;
        end
      end else begin
        n.corrected++;
      end
    end

    // Look the line up
    hit = 0;
    hit_way = -1;
    free_way = -1;
    for (int i = 0; i < macros * PERWAY; i++) begin
      bit live;
      live = (m_way[b][row][i].presence & connected) != 0;
      if (live && m_way[b][row][i].tag == tag) begin
        if (hit) fail($sformatf("model holds line %h twice", lk.line));
        hit = 1;
        hit_way = i;
      end
      if (!live && free_way < 0 && i < amacros * PERWAY) free_way = i;
    end

    take = 0;
    take_idx = 0;
    for (int v = 0; v < NUM_VB; v++) begin
      if (m_vb_valid[v] && !vb_busy[v] && m_vb_line[v] == lk.line) begin
        if (take) fail("two victim entries hold one line");
        take = 1;
        take_idx = v;
      end
    end

    damaged = !hit && !take && is_damaged(b, row);
    own = lk.req_is_rnf ? kh_rnf_vec_t'(1 << lk.rnf) & connected : '0;
    old_p = '0;
    old_u = 0;
    if (hit) begin
      old_p = m_way[b][row][hit_way].presence & connected;
      old_u = m_way[b][row][hit_way].uniq;
    end else if (take) begin
      old_p = m_vb_p[take_idx] & connected;
      old_u = m_vb_u[take_idx];
    end

    // State after the request, from the flow table
    new_p = old_p;
    new_u = old_u;
    case (lk.op)
      SF_OP_READ_SHARED: begin
        if (old_p == 0) begin
          new_p = own;
          new_u = 1;
        end else if (old_u && old_p == own) begin
          new_p = own;
          new_u = 1;
        end else begin
          new_p = old_p | own;
          new_u = 0;
        end
      end
      SF_OP_READ_UNIQUE, SF_OP_MAKE_UNIQUE: begin
        new_p = own;
        new_u = 1;
      end
      SF_OP_CLEAR_OWN: new_p = old_p & ~own;
      SF_OP_INVALIDATE: new_p = '0;
      default: ;
    endcase
    if (new_p == 0) new_u = 0;
    new_valid = (new_p != 0);
    new_e = new_valid ? m_entry_t'({tag[SF_TAG_W-1:0], new_p, new_u}) : '0;
    keep_op = (lk.op == SF_OP_READ_ONCE) || (lk.op == SF_OP_KEEP);
    changed = hit && !keep_op && (new_e != m_way[b][row][hit_way]);
    alloc = !hit && new_valid;
    need_victim = alloc && (free_way < 0);

    vic_way = -1;
    if (need_victim) begin
      int vm;
      case (amacros)
        4:       vm = tree_victim(m_top[b][row]);
        2:       vm = m_top[b][row][1];
        default: vm = 0;
      endcase
      vic_way = vm * PERWAY + tree_victim(m_inrow[b][row][vm]);
    end

    // Every result, replays included, returns its own lookup's line and
    // carried fields
    if (got.line != lk.line || got.carry != lk.carry)
      fail($sformatf("bank %0d ctx %0d: result line %h carry %h, expected line %h carry %h", b,
                     lk.ctx, got.line, got.carry, lk.line, lk.carry));

    // A replay is allowed only when the victim could not be placed
    if (got.replay) begin
      bit any_free;
      n.replays++;
      any_free = 0;
      foreach (m_vb_valid[v]) if (!m_vb_valid[v]) any_free = 1;
      if (!need_victim)
        fail($sformatf("bank %0d line %h replayed without needing a victim", b, lk.line));
      else if (!(victim_valid && victim.line[1:0] != b) && (take || any_free))
        fail($sformatf("bank %0d line %h replayed with room for its victim", b, lk.line));
      if (got.hit || got.took_back || got.damaged || got.presence != 0)
        fail("replayed result carries state");
      if (auto_resend) issue_q[b].push_back(lk);
      else replayed_q.push_back(lk);
      return;
    end

    exp = '0;
    exp.ctx = lk.ctx;
    exp.hit = hit || take || damaged;
    exp.presence = damaged ? connected : old_p;
    exp.uniq = damaged ? 1'b1 : old_u;
    exp.damaged = damaged;
    exp.took_back = take;
    exp.took_back_vb = take ? VB_W'(take_idx) : '0;
    exp.line = lk.line;
    exp.carry = lk.carry;
    if (got != exp) begin
      fail($sformatf(
           "bank %0d line %h op %s rnf %0d: result %p, expected %p",
           b,
           lk.line,
           lk.op.name(),
           lk.rnf,
           got,
           exp
           ));
    end

    if (hit) n.hits++;
    if (hit && hit_way >= amacros * PERWAY) leaving_hits++;
    else n.misses++;
    if (damaged) n.damaged++;
    if (take) n.takes++;

    // Victim out of the set
    if (need_victim) begin
      m_entry_t ve;
      kh_line_t vline;
      ve = m_way[b][row][vic_way];
      vline = {ve.tag, SF_ROW_W'(row), SF_BANK_W'(b)};
      n.victims++;
      if (take) n.swaps++;
      if (!victim_valid || victim.line[1:0] != b) begin
        fail($sformatf("bank %0d line %h: no victim seen", b, lk.line));
      end else begin
        victim_claimed = 1;
        if (victim.line != vline || victim.presence != (ve.presence & connected) || victim.uniq != ve.uniq)
          fail($sformatf(
               "victim %p, expected line %h presence %h uniq %0d",
               victim,
               vline,
               ve.presence & connected,
               ve.uniq
               ));
        if (take && victim.vb != take_idx) fail("swap victim not in the entry taken back");
        if (!take && m_vb_valid[victim.vb]) fail("victim placed in a busy entry");
      end
    end else if (victim_valid && victim.line[1:0] == b) begin
      fail($sformatf("bank %0d line %h: unexpected victim", b, lk.line));
    end

    // Apply the update
    target = hit ? hit_way : (free_way >= 0 ? free_way : vic_way);
    if (take && !need_victim) vb_release_q.push_back(take_idx);
    if (changed || alloc) begin
      m_way[b][row][target] = new_e;
      ce_exp++;
      row_written(b, target / PERWAY, row);
      if (new_valid)
        m_inrow[b][row][target/PERWAY] = tree_touch(
            m_inrow[b][row][target/PERWAY], target % PERWAY
        );
    end
    if (new_valid && (hit || alloc)) m_top[b][row] = tree_touch(m_top[b][row], target / PERWAY);
  endfunction

  // A sweep victim leaves the model's leaving macros in the cycle a lookup's
  // result would, since both are decided in L2
  function automatic void sweep_evicted(kh_sf_victim_t v);
    int b, row, hits;
    b    = int'(v.line[SF_BANK_W-1:0]);
    row  = int'(kh_sf_row(v.line));
    hits = 0;
    for (int i = 0; i < NWAYS; i++) begin
      if (m_way[b][row][i].presence != 0 && m_way[b][row][i].tag == kh_sf_tag(v.line)) begin
        hits++;
        if (i < $countones(macro_alloc) * PERWAY) fail($sformatf("sweep evicted %h from a kept way", v.line));
        if (m_way[b][row][i].presence != v.presence || m_way[b][row][i].uniq != v.uniq)
          fail($sformatf("sweep victim %p does not match the entry", v));
        m_way[b][row][i] = '0;
      end
    end
    if (hits != 1) fail($sformatf("sweep victim %h found %0d times in the model", v.line, hits));
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor, model update and drivers, every falling edge
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    bit victim_claimed;
    cycle++;
    if (rst_n && sf_ready) begin
      ce_seen += $countones(macro_ce);

      // Results and victims of this cycle
      victim_claimed = 0;
      for (int b = 0; b < SF_BANKS; b++) begin
        if (res_valid[b]) begin
          if (inflight_q[b].size() == 0) begin
            fail($sformatf("bank %0d: result without a lookup", b));
          end else begin
            kh_sf_lkup_t lk;
            longint acc;
            lk  = inflight_q[b].pop_front();
            acc = accept_cyc[b].pop_front();
            if (res[b].ctx != lk.ctx)
              fail($sformatf("bank %0d: result ctx %0d, expected %0d", b, res[b].ctx, lk.ctx));
            if (check_latency && cycle - acc != LATENCY)
              fail($sformatf("bank %0d: result %0d cycles after acceptance", b, cycle - acc));
            last_res[int'(lk.ctx)] = res[b];
            model_result(b, lk, res[b], victim_claimed);
          end
        end
      end
      if (victim_valid && !victim_claimed) begin
        if (sweep_victims) swept_q.push_back(victim);
        else fail("victim without a result that needs it");
        if (sweep_race) sweep_evicted(victim);
      end
      foreach (vb_release_q[i]) m_vb_valid[vb_release_q[i]] = 0;
      vb_release_q.delete();
      if (victim_valid) begin
        m_vb_valid[victim.vb] = 1;
        m_vb_line[victim.vb]  = victim.line;
        m_vb_p[victim.vb]     = victim.presence;
        m_vb_u[victim.vb]     = victim.uniq;
        vb_state[victim.vb]   = VB_WAIT;
        vb_timer[victim.vb]   = $urandom_range(40, 2);
      end
      for (int v = 0; v < NUM_VB; v++) begin
        if (!m_vb_valid[v] && vb_state[v] == VB_WAIT) vb_state[v] = VB_FREE;
      end
      if (pending_free >= 0) begin
        m_vb_valid[pending_free] = 0;
        vb_state[pending_free] = VB_FREE;
        vb_busy[pending_free] = 0;
        pending_free = -1;
      end
      if (err_valid) err_seen.push_back('{kind: err.kind, addr: err.addr});
    end

    // Tracker stand-in for the victim buffer
    vb_free_valid = 0;
    if (vb_auto) begin
      for (int v = 0; v < NUM_VB; v++) begin
        if (vb_state[v] == VB_WAIT && --vb_timer[v] <= 0) begin
          vb_state[v] = VB_BUSY;
          vb_busy[v]  = 1;
          vb_timer[v] = $urandom_range(30, 1);
        end else if (vb_state[v] == VB_BUSY && --vb_timer[v] <= 0 && !vb_free_valid) begin
          vb_free_valid = 1;
          vb_free = VB_W'(v);
          pending_free = v;
        end
      end
    end

    // Lookup drivers
    for (int b = 0; b < SF_BANKS; b++) begin
      if (lkup_valid[b] && rdy_prev[b]) begin
        inflight_q[b].push_back(issue_q[b].pop_front());
        accept_cyc[b].push_back(cycle - 1);
        lkup_valid[b] = 0;
      end
      if (lkup_valid[b] && !lkup_ready[b]) n.full++;
      if (!lkup_valid[b] && issue_q[b].size() != 0 && !(drive_gap && $urandom_range(3) == 0)) begin
        lkup_valid[b] = 1;
        lkup[b] = issue_q[b][0];
      end
      rdy_prev[b] = lkup_ready[b];
    end
  end

  // Rows forwarded from a pending write, counted for coverage
  for (genvar gb = 0; gb < SF_BANKS; gb++) begin : g_cov
    always @(negedge clk) begin
      if (rst_n && dut.g_bank[gb].u_bank.s2_valid_r && (dut.g_bank[gb].u_bank.from_bypass != '0))
        n.bypass++;
    end
  end

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------

  function automatic kh_line_t make_line(int b, int row, int tag);
    return {SF_TAG_W'(tag), SF_ROW_W'(row), SF_BANK_W'(b)};
  endfunction

  // Random carried fields, so that a result that returns another lookup's
  // fields is caught
  function automatic kh_sf_carry_t random_carry();
    logic [$bits(kh_sf_carry_t)-1:0] bits;
    for (int i = 0; i < $bits(kh_sf_carry_t); i++) bits[i] = 1'($urandom);
    return kh_sf_carry_t'(bits);
  endfunction

  function automatic int send(kh_line_t line, kh_sf_op_e op, int rnf, bit is_rnf = 1);
    kh_sf_lkup_t lk;
    lk.ctx = kh_ctx_t'(next_ctx);
    lk.line = line;
    lk.op = op;
    lk.req_is_rnf = is_rnf;
    lk.rnf = RNF_W'(rnf);
    lk.carry = random_carry();
    next_ctx = (next_ctx + 1) % NUM_CTX;
    issue_q[kh_sf_bank(line)].push_back(lk);
    return int'(lk.ctx);
  endfunction

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 4) begin
      @(posedge clk);
      quiet++;
      for (int b = 0; b < SF_BANKS; b++) begin
        if (issue_q[b].size() || inflight_q[b].size() || lkup_valid[b]) quiet = 0;
      end
    end
    repeat (3) @(posedge clk);
  endtask

  task automatic run(kh_line_t line, kh_sf_op_e op, int rnf, bit is_rnf = 1, output kh_sf_res_t r);
    int ctx;
    ctx = send(line, op, rnf, is_rnf);
    last_res.delete(ctx);
    wait_idle();
    if (!last_res.exists(ctx)) begin
      fail("lookup produced no result");
      r = '0;
    end else begin
      r = last_res[ctx];
    end
  endtask

  // Way of a line in the model, -1 when absent
  function automatic int find_way(kh_line_t line);
    int b, row;
    b   = kh_sf_bank(line);
    row = kh_sf_row(line);
    for (int i = 0; i < NWAYS; i++) begin
      if (m_way[b][row][i].presence != 0 && m_way[b][row][i].tag == kh_sf_tag(line)) return i;
    end
    return -1;
  endfunction

  function automatic int vb_of(kh_line_t line);
    for (int v = 0; v < NUM_VB; v++) if (m_vb_valid[v] && m_vb_line[v] == line) return v;
    return -1;
  endfunction

  task automatic ram_fault(int b, int m, int row, int bit_idx, bit stuck, logic value,
                           logic enable);
    int key;
    key = row_key(b, m, row);
    if (stuck) begin
      if (!m_stuck_msk.exists(key)) begin
        m_stuck_msk[key] = '0;
        m_stuck_val[key] = '0;
      end
      m_stuck_msk[key][bit_idx] = enable;
      m_stuck_val[key][bit_idx] = value;
    end else begin
      if (!m_flip.exists(key)) m_flip[key] = '0;
      m_flip[key][bit_idx] = ~m_flip[key][bit_idx];
    end
    case (b * SF_MACROS + m)
      0:
      if (stuck) `SF_RAM(0, 0).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(0, 0).inject_flip(row, bit_idx);
      1:
      if (stuck) `SF_RAM(0, 1).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(0, 1).inject_flip(row, bit_idx);
      2:
      if (stuck) `SF_RAM(0, 2).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(0, 2).inject_flip(row, bit_idx);
      3:
      if (stuck) `SF_RAM(0, 3).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(0, 3).inject_flip(row, bit_idx);
      4:
      if (stuck) `SF_RAM(1, 0).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(1, 0).inject_flip(row, bit_idx);
      5:
      if (stuck) `SF_RAM(1, 1).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(1, 1).inject_flip(row, bit_idx);
      6:
      if (stuck) `SF_RAM(1, 2).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(1, 2).inject_flip(row, bit_idx);
      7:
      if (stuck) `SF_RAM(1, 3).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(1, 3).inject_flip(row, bit_idx);
      8:
      if (stuck) `SF_RAM(2, 0).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(2, 0).inject_flip(row, bit_idx);
      9:
      if (stuck) `SF_RAM(2, 1).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(2, 1).inject_flip(row, bit_idx);
      10:
      if (stuck) `SF_RAM(2, 2).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(2, 2).inject_flip(row, bit_idx);
      11:
      if (stuck) `SF_RAM(2, 3).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(2, 3).inject_flip(row, bit_idx);
      12:
      if (stuck) `SF_RAM(3, 0).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(3, 0).inject_flip(row, bit_idx);
      13:
      if (stuck) `SF_RAM(3, 1).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(3, 1).inject_flip(row, bit_idx);
      14:
      if (stuck) `SF_RAM(3, 2).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(3, 2).inject_flip(row, bit_idx);
      default:
      if (stuck) `SF_RAM(3, 3).inject_stuck(row, bit_idx, value, enable);
      else `SF_RAM(3, 3).inject_flip(row, bit_idx);
    endcase
  endtask

  // Bit of a way in a row: data bits first, then the check bits
  function automatic int way_bit(int way_in_macro, int bit_in_word);
    return way_in_macro * CW + bit_in_word;
  endfunction

  task automatic set_busy(int v);
    @(negedge clk);
    #1;
    vb_busy[v]  = 1;
    vb_state[v] = VB_BUSY;
  endtask

  task automatic free_entry(int v);
    @(negedge clk);
    #1;
    vb_free_valid = 1;
    vb_free = VB_W'(v);
    pending_free = v;
    @(negedge clk);
    #1;
    vb_free_valid = 0;
    repeat (2) @(posedge clk);
  endtask

  task automatic check_events(string name);
    err_rec_t e;
    int idx[$];
    repeat (4) @(posedge clk);
    foreach (err_seen[i]) begin
      e   = err_seen[i];
      idx = err_exp.find_first_index(x) with (x == e);
      if (idx.size() == 0) fail($sformatf("%s: unexpected error event %p", name, e));
      else err_exp.delete(idx[0]);
    end
    foreach (err_exp[i]) fail($sformatf("%s: missing error event %p", name, err_exp[i]));
    err_seen.delete();
    err_exp.delete();
    if (ce_seen != ce_exp)
      fail($sformatf("%s: %0d macro enables, expected %0d", name, ce_seen, ce_exp));
    // Held victims keep no gate open, only work does
    if (!vb_auto && !sweep_busy && (cg_en_bank != '0 || cg_en_shared))
      fail($sformatf("%s: clock enables %b and %b high while idle", name, cg_en_bank,
                     cg_en_shared));
  endtask

  // Reset the unit and the model, then wait for the sweep
  task automatic reset_all(int ways_code, kh_rnf_vec_t conn);
    int sweep_cycles;
    rst_n = 0;
    lkup_valid = '0;
    vb_busy = '0;
    vb_free_valid = 0;
    cfg = CFG_RESET;
    cfg.sf_ways = 2'(ways_code);
    macro_read = kh_sf_macro_en(cfg.sf_ways);
    macro_alloc = macro_read;
    macro_pwr = {SF_MACROS{MACRO_ON}};
    sweep_valid = 0;
    sweep = '0;
    connected = conn;
    for (int b = 0; b < SF_BANKS; b++) begin
      issue_q[b].delete();
      inflight_q[b].delete();
      accept_cyc[b].delete();
      m_dmg_rows[b].delete();
      m_dmg_all[b] = 0;
      rdy_prev[b]  = 0;
      for (int r = 0; r < SF_ROWS; r++) begin
        m_top[b][r] = '0;
        for (int m = 0; m < SF_MACROS; m++) m_inrow[b][r][m] = '0;
        for (int i = 0; i < NWAYS; i++) m_way[b][r][i] = '0;
      end
    end
    for (int v = 0; v < NUM_VB; v++) begin
      m_vb_valid[v] = 0;
      vb_state[v]   = VB_FREE;
    end
    m_flip.delete();
    add_counts();
    pending_free = -1;
    replayed_q.delete();
    err_exp.delete();
    err_seen.delete();
    ce_seen = 0;
    ce_exp = 0;
    vb_auto = 0;
    sweep_victims = 0;
    sweep_race = 0;
    swept_q.delete();
    drive_gap = 0;
    auto_resend = 0;
    check_latency = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
    sweep_cycles = 0;
    while (!sf_ready) begin
      @(negedge clk);
      if (!sf_ready) begin
        if (lkup_ready != '0) fail("lookup accepted during the sweep");
        if (macro_ce != '1) fail("sweep does not write every macro");
        sweep_cycles++;
      end
      if (sweep_cycles > SF_ROWS + 4) begin
        fail("sweep did not finish");
        break;
      end
    end
    if (sweep_cycles != SF_ROWS) fail($sformatf("sweep took %0d cycles", sweep_cycles));
    @(posedge clk);
  endtask

  // Fill a set with distinct lines held unique by rotating requesters
  task automatic fill_set(int b, int row, int first_tag, int count);
    for (int t = 0; t < count; t++)
      void'(send(make_line(b, row, first_tag + t), SF_OP_READ_SHARED, t % NUM_RNF));
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_ops();
    kh_sf_res_t r;
    kh_line_t line;
    kh_sf_op_e ops[7];
    int tag;
    ops = '{
        SF_OP_READ_SHARED,
        SF_OP_READ_UNIQUE,
        SF_OP_READ_ONCE,
        SF_OP_MAKE_UNIQUE,
        SF_OP_CLEAR_OWN,
        SF_OP_KEEP,
        SF_OP_INVALIDATE
    };
    reset_all(0, 8'hff);
    check_latency = 1;
    tag = 100;
    // Every op against miss, shared, unique-own and unique-other, from both port kinds
    foreach (ops[k]) begin
      for (int kind = 0; kind < 4; kind++) begin
        for (int is_rnf = 0; is_rnf < 2; is_rnf++) begin
          line = make_line(tag % SF_BANKS, (tag * 7) % SF_ROWS, tag);
          tag++;
          case (kind)
            1: begin
              run(line, SF_OP_READ_SHARED, 1, 1, r);
              run(line, SF_OP_READ_SHARED, 2, 1, r);
              if (!r.hit || !r.uniq || r.presence != 8'h02)
                fail("ops: second reader did not see U at 1");
            end
            2: run(line, SF_OP_READ_UNIQUE, 5, 1, r);
            3: run(line, SF_OP_READ_SHARED, 6, 1, r);
            default: ;
          endcase
          run(line, ops[k], 5, 1'(is_rnf), r);
          if (kind == 0 && r.hit) fail("ops: miss reported as hit");
          if (kind != 0 && !r.hit) fail("ops: hit reported as miss");
          run(line, SF_OP_READ_ONCE, 0, 0, r);
        end
      end
    end
    check_events("ops");
  endtask

  task automatic test_bypass();
    kh_line_t same;
    reset_all(0, 8'hff);
    // Bursts into one row: one line re-read by every requester, others allocated
    for (int rep = 0; rep < 6; rep++) begin
      same = make_line(2, 33, 7);
      for (int k = 0; k < 8; k++) begin
        void'(send(same, k % 3 == 2 ? SF_OP_READ_UNIQUE : SF_OP_READ_SHARED, k));
        void'(send(make_line(2, 33, 50 + rep * 8 + k), SF_OP_READ_SHARED, k));
        void'(send(make_line(2, 33, 50 + rep * 8 + k), SF_OP_CLEAR_OWN, k));
      end
      wait_idle();
    end
    for (int k = 0; k < 20; k++) void'(send(make_line(1, 4, 20 + k % 3), SF_OP_READ_SHARED, k % 8));
    wait_idle();
    if (n.full == 0) fail("bypass: queue never filled");
    check_events("bypass");
  endtask

  function automatic int first_vb();
    for (int v = 0; v < NUM_VB; v++) if (m_vb_valid[v]) return v;
    return -1;
  endfunction

  task automatic test_victims();
    kh_sf_res_t r;
    kh_line_t x, y;
    int v, w;
    reset_all(0, 8'hff);
    fill_set(1, 5, 1, NWAYS);
    if (n.victims != 0) fail("victims: eviction before the set was full");

    // Seventeenth line evicts the pseudo-LRU way
    run(make_line(1, 5, 40), SF_OP_READ_SHARED, 3, 1, r);
    v = first_vb();
    if (n.victims != 1 || v < 0) fail("victims: no single eviction");
    x = m_vb_line[v];

    // Take-back into a full set swaps in the set's next victim
    run(x, SF_OP_READ_ONCE, 4, 1, r);
    if (!r.took_back || r.took_back_vb != v || n.swaps != 1) fail("victims: swap did not happen");
    if (!m_vb_valid[v] || m_vb_line[v] == x)
      fail("victims: swapped entry does not hold the new victim");

    // Take-back by an invalidating request frees the entry
    x = m_vb_line[v];
    run(x, SF_OP_INVALIDATE, 0, 0, r);
    if (!r.took_back || m_vb_valid[v]) fail("victims: invalidating take-back kept the entry");

    // Take-back into a way freed by an invalidation needs no victim
    run(make_line(1, 5, 41), SF_OP_READ_SHARED, 2, 1, r);
    v = first_vb();
    x = m_vb_line[v];
    w = 0;
    while (m_way[1][5][w].presence == 0) w++;
    y = make_line(1, 5, int'(m_way[1][5][w].tag));
    run(y, SF_OP_INVALIDATE, 0, 0, r);
    run(x, SF_OP_READ_SHARED, 6, 1, r);
    if (!r.took_back || m_vb_valid[v] || n.victims != 3) fail("victims: take-back into a free way");

    // A busy victim is never taken back
    run(make_line(1, 5, 42), SF_OP_READ_UNIQUE, 1, 1, r);
    v = first_vb();
    if (v < 0) begin
      fail("victims: no victim to mark busy");
    end else begin
      set_busy(v);
      run(m_vb_line[v], SF_OP_READ_SHARED, 7, 1, r);
      if (r.took_back || r.hit) fail("victims: busy entry taken back");
      free_entry(v);
    end
    check_events("victims");
  endtask

  task automatic test_vb_full();
    kh_sf_res_t r;
    kh_line_t x;
    int v;
    reset_all(0, 8'hff);
    fill_set(2, 7, 1, NWAYS);
    for (int t = 0; t < NUM_VB; t++)
      void'(send(make_line(2, 7, 100 + t), SF_OP_READ_UNIQUE, t % NUM_RNF));
    wait_idle();
    foreach (m_vb_valid[i]) if (!m_vb_valid[i]) fail("vb_full: buffer not full");

    // No room: the lookup comes back for replay and changes nothing
    run(make_line(2, 7, 200), SF_OP_READ_SHARED, 0, 1, r);
    if (!r.replay || replayed_q.size() != 1) fail("vb_full: no replay with a full buffer");

    // The owner of a buffered line still completes (swap into its own entry)
    x = m_vb_line[5];
    run(x, SF_OP_READ_SHARED, 3, 1, r);
    if (r.replay || !r.took_back || r.took_back_vb != 5)
      fail("vb_full: take-back with a full buffer failed");

    // Release one entry and send the replayed lookup again
    set_busy(9);
    free_entry(9);
    replayed_q.delete();
    run(make_line(2, 7, 200), SF_OP_READ_SHARED, 0, 1, r);
    if (r.replay) fail("vb_full: resent lookup replayed");
    if (!m_vb_valid[9]) fail("vb_full: victim not placed in the released entry");
    check_events("vb_full");
  endtask

  task automatic test_bank_race();
    int replays_before;
    reset_all(0, 8'hff);
    for (int b = 0; b < SF_BANKS; b++) fill_set(b, 3, 1, NWAYS);
    auto_resend = 1;
    vb_auto = 1;
    replays_before = n.replays;
    // Every bank needs a victim in the same cycle, so only one may place it
    for (int k = 0; k < 6; k++) begin
      for (int b = 0; b < SF_BANKS; b++)
      void'(send(make_line(b, 3, 300 + k), SF_OP_READ_SHARED, b));
    end
    wait_idle();
    if (n.replays == replays_before) fail("bank_race: no bank lost the victim port");
    check_events("bank_race");
  endtask

  task automatic test_ecc_single();
    kh_sf_res_t r;
    kh_line_t x, y;
    int w, wy;
    reset_all(0, 8'hff);
    fill_set(0, 9, 1, 12);
    x  = make_line(0, 9, 4);
    y  = make_line(0, 9, 10);
    w  = find_way(x);
    wy = find_way(y);
    ram_fault(0, w / PERWAY, 9, way_bit(w % PERWAY, 12), 0, 0, 0);
    run(x, SF_OP_READ_ONCE, 1, 1, r);
    run(x, SF_OP_READ_ONCE, 1, 1, r);
    // Check bit of another way, then a data bit of an empty way
    ram_fault(0, wy / PERWAY, 9, way_bit(wy % PERWAY, SF_DATA_W + 3), 0, 0, 0);
    run(x, SF_OP_READ_SHARED, 2, 1, r);
    ram_fault(0, 3, 9, way_bit(3, 0), 0, 0, 0);
    run(make_line(0, 9, 60), SF_OP_READ_SHARED, 2, 1, r);
    if (n.corrected != 3) fail($sformatf("ecc_single: %0d corrections, expected 3", n.corrected));
    check_events("ecc_single");
  endtask

  task automatic test_ecc_stuck();
    kh_sf_res_t r;
    kh_line_t   x;
    int w, bit_idx;
    logic good;
    m_entry_t e;
    reset_all(0, 8'hff);
    fill_set(3, 20, 1, 8);
    x = make_line(3, 20, 3);
    w = find_way(x);
    bit_idx = way_bit(w % PERWAY, 9);
    e = m_way[3][20][w];
    good = e[9];
    // Stuck against the stored value: every read corrects, none loops
    ram_fault(3, w / PERWAY, 20, bit_idx, 1, ~good, 1);
    for (int k = 0; k < 5; k++) void'(send(x, SF_OP_READ_SHARED, k, 1));
    void'(send(make_line(3, 20, 77), SF_OP_READ_SHARED, 6, 1));
    wait_idle();
    if (n.corrected != 6) fail($sformatf("ecc_stuck: %0d corrections, expected 6", n.corrected));
    ram_fault(3, w / PERWAY, 20, bit_idx, 1, 0, 0);
    run(x, SF_OP_READ_ONCE, 1, 1, r);
    if (n.corrected != 6) fail("ecc_stuck: error after the stuck bit was released");
    check_events("ecc_stuck");
  endtask

  task automatic test_ecc_double();
    kh_sf_res_t r;
    kh_line_t x, y;
    int w, wy;
    reset_all(0, 8'hff);
    fill_set(3, 11, 1, 10);
    void'(send(make_line(3, 11, 20), SF_OP_READ_UNIQUE, 0));
    wait_idle();
    x = make_line(3, 11, 20);
    w = find_way(x);
    // Two flips in one entry: dropped, set recorded, lookup reported damaged
    ram_fault(3, w / PERWAY, 11, way_bit(w % PERWAY, 3), 0, 0, 0);
    ram_fault(3, w / PERWAY, 11, way_bit(w % PERWAY, 20), 0, 0, 0);
    run(x, SF_OP_READ_SHARED, 1, 1, r);
    if (!r.damaged || !r.hit || !r.uniq || r.presence != 8'hff)
      fail("ecc_double: detecting lookup not damaged");
    run(make_line(3, 11, 90), SF_OP_READ_ONCE, 2, 1, r);
    if (!r.damaged) fail("ecc_double: later miss not damaged");
    run(make_line(3, 11, 5), SF_OP_READ_ONCE, 2, 1, r);
    if (r.damaged || !r.hit) fail("ecc_double: hit in a damaged set not exact");
    run(make_line(3, 12, 5), SF_OP_READ_ONCE, 2, 1, r);
    if (r.damaged) fail("ecc_double: other set damaged");

    // Error in another way while the looked-up line hits
    y  = make_line(3, 11, 6);
    wy = find_way(make_line(3, 11, 7));
    ram_fault(3, wy / PERWAY, 11, way_bit(wy % PERWAY, 0), 0, 0, 0);
    ram_fault(3, wy / PERWAY, 11, way_bit(wy % PERWAY, SF_DATA_W + 1), 0, 0, 0);
    run(y, SF_OP_READ_ONCE, 2, 1, r);
    if (r.damaged || !r.hit) fail("ecc_double: hit beside a dropped entry not exact");

    // Four more damaged sets overflow the table and damage the whole bank
    for (int s = 0; s < 4; s++) begin
      void'(send(make_line(3, 40 + s, 1), SF_OP_READ_SHARED, 1));
      wait_idle();
      wy = find_way(make_line(3, 40 + s, 1));
      ram_fault(3, wy / PERWAY, 40 + s, way_bit(wy % PERWAY, 1), 0, 0, 0);
      ram_fault(3, wy / PERWAY, 40 + s, way_bit(wy % PERWAY, 2), 0, 0, 0);
      run(make_line(3, 40 + s, 1), SF_OP_READ_ONCE, 1, 1, r);
    end
    if (!m_dmg_all[3]) fail("ecc_double: table did not overflow");
    run(make_line(3, 100, 1), SF_OP_READ_ONCE, 1, 1, r);
    if (!r.damaged) fail("ecc_double: overflowed bank miss not damaged");
    run(make_line(2, 100, 1), SF_OP_READ_ONCE, 1, 1, r);
    if (r.damaged) fail("ecc_double: other bank damaged");
    check_events("ecc_double");
  endtask

  task automatic test_ways(int ways_code);
    kh_sf_res_t r;
    longint ce_before;
    int ways, per_lookup;
    per_lookup = ways_code == 0 ? 4 : (ways_code == 1 ? 2 : 1);
    ways = per_lookup * PERWAY;
    reset_all(ways_code, 8'hff);
    fill_set(0, 1, 1, ways);
    if (n.victims != 0) fail("ways: eviction before the enabled ways were full");
    run(make_line(0, 1, 99), SF_OP_READ_SHARED, 1, 1, r);
    if (n.victims != 1) fail("ways: no eviction after the enabled ways were full");
    // Hits that change nothing cost exactly the enabled macro reads
    ce_before = ce_seen;
    for (int k = 0; k < 10; k++) void'(send(make_line(0, 1, 99), SF_OP_READ_ONCE, 2, 1));
    wait_idle();
    if (ce_seen - ce_before != 10 * per_lookup)
      fail($sformatf("ways %0d: %0d enables for 10 hits", ways, ce_seen - ce_before));
    check_events($sformatf("ways %0d", ways));
  endtask

  // ---------------------------------------------------------------------------
  // Sweeps
  // ---------------------------------------------------------------------------

  function automatic int m_occupancy();
    int count;
    count = 0;
    for (int b = 0; b < SF_BANKS; b++)
      for (int r = 0; r < SF_ROWS; r++)
        for (int i = 0; i < NWAYS; i++) if (m_way[b][r][i].presence != 0) count++;
    return count;
  endfunction

  task automatic check_occupancy(string name);
    repeat (3) @(posedge clk);
    if (int'(occupancy) != m_occupancy())
      fail($sformatf("%s: occupancy %0d, expected %0d", name, occupancy, m_occupancy()));
  endtask

  task automatic do_sweep(kh_sweep_kind_e kind, kh_rnf_vec_t nodes, logic [SF_MACROS-1:0] macros,
                          int limit);
    int cycles;
    @(negedge clk);
    sweep_valid  = 1;
    sweep.kind   = kind;
    sweep.nodes  = nodes;
    sweep.macros = macros;
    while (!sweep_ready) @(negedge clk);
    @(negedge clk);
    sweep_valid = 0;
    cycles = 0;
    while (!sweep_done && cycles < limit) begin
      @(negedge clk);
      cycles++;
    end
    if (!sweep_done) fail($sformatf("sweep %s did not finish in %0d cycles", kind.name(), limit));
    last_sweep_cycles = cycles;
    @(negedge clk);
    if (sweep_busy) fail("sweep busy after its done event");
  endtask

  // Presence of a disconnected node is removed everywhere, and nothing else
  task automatic test_sweep_nodes();
    longint ce_before;
    int writes;
    kh_rnf_vec_t gone;
    reset_all(0, 8'hff);
    for (int b = 0; b < SF_BANKS; b++) begin
      for (int t = 0; t < 6; t++) begin
        void'(send(make_line(b, 3 + b, t), SF_OP_READ_SHARED, 3));
        if (t % 2 == 0) void'(send(make_line(b, 3 + b, t), SF_OP_READ_SHARED, 5));
        void'(send(make_line(b, SF_ROWS - 1, 40 + t), SF_OP_READ_SHARED, 1));
      end
    end
    wait_idle();
    check_occupancy("nodes before");

    gone = 8'h08;
    connected = 8'hff & ~gone;
    writes = 0;
    for (int b = 0; b < SF_BANKS; b++)
      for (int r = 0; r < SF_ROWS; r++)
        for (int m = 0; m < SF_MACROS; m++) begin
          bit touched;
          touched = 0;
          for (int w = 0; w < PERWAY; w++) begin
            if ((m_way[b][r][m*PERWAY+w].presence & gone) != 0) begin
              touched = 1;
              m_way[b][r][m*PERWAY+w].presence &= ~gone;
              if (m_way[b][r][m*PERWAY+w].presence == 0) m_way[b][r][m*PERWAY+w] = '0;
            end
          end
          if (touched) writes++;
        end
    ce_before = ce_seen;
    do_sweep(SWEEP_NODES, gone, 4'b1111, 4 * SF_ROWS * SF_MACROS + 64);
    if (ce_seen - ce_before != longint'(SF_BANKS * SF_ROWS * SF_MACROS + writes))
      fail($sformatf("nodes: %0d enables, expected %0d reads and %0d writes", ce_seen - ce_before,
                     SF_BANKS * SF_ROWS * SF_MACROS, writes));
    ce_exp += ce_seen - ce_before;
    // One cycle per macro row read and one per row written, when idle
    if (last_sweep_cycles > SF_ROWS * SF_MACROS + writes + 8)
      fail($sformatf("nodes: sweep took %0d cycles", last_sweep_cycles));
    $display("node sweep: %0d cycles, %0d rows written", last_sweep_cycles, writes);
    check_occupancy("nodes after");

    // Reconnected, the node shows in no entry
    connected = 8'hff;
    for (int b = 0; b < SF_BANKS; b++)
      for (int t = 0; t < 6; t++) void'(send(make_line(b, 3 + b, t), SF_OP_READ_ONCE, 0));
    wait_idle();
    check_events("sweep nodes");
  endtask

  // Leaving macros are emptied through the victim buffer, then parked, and
  // a macro switched off is cleared before it is used again
  task automatic test_sweep_evict();
    int live;
    int found;
    kh_sf_res_t r;
    reset_all(0, 8'hff);
    for (int b = 0; b < SF_BANKS; b++) begin
      fill_set(b, 0, 1, NWAYS);
      fill_set(b, 7, 100, NWAYS);
      fill_set(b, SF_ROWS - 1, 200, NWAYS);
    end
    check_occupancy("evict before");

    live = 0;
    for (int b = 0; b < SF_BANKS; b++)
      for (int r = 0; r < SF_ROWS; r++)
        for (int i = 2 * PERWAY; i < NWAYS; i++) if (m_way[b][r][i].presence != 0) live++;

    macro_alloc   = 4'b0011;
    vb_auto       = 1;
    sweep_victims = 1;
    do_sweep(SWEEP_EVICT, '0, 4'b1100, 40 * SF_ROWS * SF_MACROS);
    wait_idle();
    while (swept_q.size() < live && first_vb() >= 0) @(posedge clk);
    if (swept_q.size() != live)
      fail($sformatf("evict: %0d victims, expected %0d", swept_q.size(), live));
    foreach (swept_q[k]) begin
      int b, row, tag;
      b = int'(swept_q[k].line[SF_BANK_W-1:0]);
      row = int'(kh_sf_row(swept_q[k].line));
      tag = int'(kh_sf_tag(swept_q[k].line));
      found = 0;
      for (int i = 2 * PERWAY; i < NWAYS; i++) begin
        if (m_way[b][row][i].presence != 0 && m_way[b][row][i].tag == SF_TAG_W'(tag) &&
            m_way[b][row][i].presence == swept_q[k].presence &&
            m_way[b][row][i].uniq == swept_q[k].uniq) begin
          found = 1;
          m_way[b][row][i] = '0;
        end
      end
      if (!found) fail($sformatf("evict: victim %p is not a live entry of a leaving macro", swept_q[k]));
    end
    for (int b = 0; b < SF_BANKS; b++)
      for (int r = 0; r < SF_ROWS; r++) begin
        for (int i = 2 * PERWAY; i < NWAYS; i++) m_way[b][r][i] = '0;
        for (int m = 2; m < SF_MACROS; m++) m_inrow[b][r][m] = '0;
      end
    ce_exp = ce_seen;
    while (first_vb() >= 0) @(posedge clk);
    vb_auto = 0;
    sweep_victims = 0;
    check_occupancy("evict after");

    // Eight ways: the leaving macros are off, and lookups miss them
    cfg.sf_ways = 2'd1;
    macro_read  = 4'b0011;
    @(negedge clk);
    macro_pwr[2] = MACRO_OFF;
    macro_pwr[3] = MACRO_OFF;
    run(make_line(0, 0, 1 + 2 * PERWAY), SF_OP_READ_ONCE, 0, 1, r);
    repeat (4) @(posedge clk);

    // Back to sixteen: power on, clear, then allow lookups and allocation
    macro_pwr[2] = MACRO_ON;
    macro_pwr[3] = MACRO_ON;
    repeat (2) @(posedge clk);
    do_sweep(SWEEP_CLEAR, '0, 4'b1100, 4 * SF_ROWS + 64);
    ce_exp = ce_seen;
    cfg.sf_ways = 2'd0;
    macro_read  = 4'b1111;
    macro_alloc = 4'b1111;
    for (int b = 0; b < SF_BANKS; b++) fill_set(b, 9, 300, NWAYS);
    for (int b = 0; b < SF_BANKS; b++)
      for (int t = 0; t < NWAYS; t++) void'(send(make_line(b, 0, 500 + t), SF_OP_READ_SHARED, 2));
    wait_idle();
    check_occupancy("after grow");
    check_events("sweep evict");
  endtask

  // Lookups run against the leaving macros while they are swept. Each lookup
  // is checked by the reference model, which sees every sweep victim in the
  // cycle it is decided.
  task automatic test_sweep_race();
    int b, row, tag, pick;
    kh_sf_op_e op;
    int rows[3];
    reset_all(0, 8'hff);
    rows = '{1, SF_ROWS / 2, SF_ROWS - 2};
    leaving_hits = 0;
    for (int bb = 0; bb < SF_BANKS; bb++) begin
      foreach (rows[r]) fill_set(bb, rows[r], 1, NWAYS);
    end
    macro_alloc   = 4'b0011;
    vb_auto       = 1;
    auto_resend   = 1;
    sweep_victims = 1;
    sweep_race    = 1;
    fork
      do_sweep(SWEEP_EVICT, '0, 4'b1100, 60 * SF_ROWS * SF_MACROS);
      for (int k = 0; k < 3000; k++) begin
        b    = $urandom_range(SF_BANKS - 1);
        row  = rows[$urandom_range(2)];
        tag  = $urandom_range(1, NWAYS + 4);
        pick = $urandom_range(99);
        if (pick < 40) op = SF_OP_READ_SHARED;
        else if (pick < 55) op = SF_OP_READ_UNIQUE;
        else if (pick < 75) op = SF_OP_READ_ONCE;
        else if (pick < 90) op = SF_OP_CLEAR_OWN;
        else op = SF_OP_KEEP;
        void'(send(make_line(b, row, tag), op, $urandom_range(NUM_RNF - 1)));
        if ($urandom_range(3) == 0) @(posedge clk);
        while (issue_q[b].size() > 6) @(posedge clk);
      end
    join
    wait_idle();
    while (first_vb() >= 0) @(posedge clk);
    for (int bb = 0; bb < SF_BANKS; bb++)
      for (int r = 0; r < SF_ROWS; r++) begin
        for (int i = 2 * PERWAY; i < NWAYS; i++) begin
          if (m_way[bb][r][i].presence != 0)
            fail($sformatf("race: bank %0d row %0d way %0d still valid after the sweep", bb, r, i));
          m_way[bb][r][i] = '0;
        end
        for (int m = 2; m < SF_MACROS; m++) m_inrow[bb][r][m] = '0;
      end
    if (swept_q.size() == 0) fail("race: no sweep victim");
    $display("sweep race: %0d sweep victims, %0d hits in leaving ways", swept_q.size(), leaving_hits);
    if (leaving_hits == 0) fail("race: no lookup hit a leaving way");
    vb_auto       = 0;
    sweep_victims = 0;
    sweep_race    = 0;
    ce_exp        = ce_seen;
    check_occupancy("race");
    check_events("sweep race");
  endtask

  // An uncorrectable entry whose raw presence bits read wrong moves the
  // running count away from the stored entries, and the next node sweep
  // recounts every bank, with lookups running beside it
  task automatic test_occupancy_recount();
    kh_sf_res_t r;
    longint res_cycle;
    int w, k, b, row, tag, pick, lag;
    kh_sf_op_e op;
    reset_all(0, 8'hff);

    // A change counts in the second cycle after its result
    void'(send(make_line(0, 2, 9), SF_OP_READ_SHARED, 1));
    while (!res_valid[0]) @(negedge clk);
    res_cycle = cycle;
    lag = -1;
    for (k = 0; k < 6 && lag < 0; k++) begin
      if (occupancy == 1) lag = int'(cycle - res_cycle);
      @(negedge clk);
    end
    if (lag != 2) fail($sformatf("recount: occupancy followed its result after %0d cycles", lag));
    wait_idle();

    // Seven lines per set, held by nodes 0 to 6, so node 7 holds nothing
    for (int bb = 0; bb < SF_BANKS; bb++) fill_set(bb, 6, 20, 7);

    // Entry held by nodes 1 and 2 with both presence bits flipped reads as
    // empty, so it is not counted out when it is dropped
    run(make_line(1, 6, 3), SF_OP_READ_SHARED, 1, 1, r);
    run(make_line(1, 6, 3), SF_OP_READ_SHARED, 2, 1, r);
    w = find_way(make_line(1, 6, 3));
    ram_fault(1, w / PERWAY, 6, way_bit(w % PERWAY, 2), 0, 0, 0);
    ram_fault(1, w / PERWAY, 6, way_bit(w % PERWAY, 3), 0, 0, 0);
    run(make_line(1, 6, 3), SF_OP_READ_ONCE, 0, 1, r);
    repeat (3) @(posedge clk);
    if (int'(occupancy) != m_occupancy() + 1)
      fail($sformatf("recount: occupancy %0d after a drop read as empty, expected %0d", occupancy,
                     m_occupancy() + 1));

    // Empty way with two presence bits flipped is counted out
    run(make_line(2, 8, 1), SF_OP_READ_SHARED, 1, 1, r);
    ram_fault(2, 0, 8, way_bit(PERWAY - 1, 2), 0, 0, 0);
    ram_fault(2, 0, 8, way_bit(PERWAY - 1, 3), 0, 0, 0);
    run(make_line(2, 8, 1), SF_OP_READ_ONCE, 0, 1, r);
    repeat (3) @(posedge clk);
    if (int'(occupancy) != m_occupancy())
      fail($sformatf("recount: occupancy %0d after both drops, expected %0d", occupancy,
                     m_occupancy()));
    // Presence bit of node 5 and a tag bit flipped: read as empty again
    w = find_way(make_line(3, 6, 25));
    ram_fault(3, w / PERWAY, 6, way_bit(w % PERWAY, 1 + 5), 0, 0, 0);
    ram_fault(3, w / PERWAY, 6, way_bit(w % PERWAY, 1 + NUM_RNF + 2), 0, 0, 0);
    run(make_line(3, 6, 2), SF_OP_READ_ONCE, 0, 1, r);
    repeat (3) @(posedge clk);
    if (int'(occupancy) != m_occupancy() + 1)
      fail($sformatf("recount: occupancy %0d before the sweep, expected %0d", occupancy,
                     m_occupancy() + 1));

    // Node sweep of a node that holds nothing, with lookups of nodes 0 to 6
    // around it in rows before and after its position
    vb_auto     = 1;
    auto_resend = 1;
    fork
      do_sweep(SWEEP_NODES, 8'h80, 4'b1111, 8 * SF_ROWS * SF_MACROS);
      for (k = 0; k < 1500; k++) begin
        b    = $urandom_range(SF_BANKS - 1);
        row  = $urandom_range(SF_ROWS - 1);
        tag  = $urandom_range(1, 5);
        pick = $urandom_range(99);
        if (pick < 45) op = SF_OP_READ_SHARED;
        else if (pick < 60) op = SF_OP_READ_UNIQUE;
        else if (pick < 85) op = SF_OP_CLEAR_OWN;
        else op = SF_OP_INVALIDATE;
        void'(send(make_line(b, row, tag), op, $urandom_range(NUM_RNF - 2)));
        repeat ($urandom_range(3)) @(posedge clk);
        while (issue_q[b].size() > 4) @(posedge clk);
      end
    join
    wait_idle();
    while (first_vb() >= 0) @(posedge clk);
    vb_auto = 0;
    ce_exp  = ce_seen;
    check_occupancy("recount after the node sweep");
    check_events("occupancy recount");
  endtask

  task automatic test_random(int ways_code, kh_rnf_vec_t conn, int count);
    kh_sf_op_e op;
    int b, row, tag, pick;
    reset_all(ways_code, conn);
    vb_auto = 1;
    auto_resend = 1;
    drive_gap = 1;
    for (int k = 0; k < count; k++) begin
      b = $urandom_range(SF_BANKS - 1);
      row = $urandom_range(2);
      tag = $urandom_range(27);
      pick = $urandom_range(99);
      if (pick < 35) op = SF_OP_READ_SHARED;
      else if (pick < 50) op = SF_OP_READ_UNIQUE;
      else if (pick < 58) op = SF_OP_READ_ONCE;
      else if (pick < 66) op = SF_OP_MAKE_UNIQUE;
      else if (pick < 84) op = SF_OP_CLEAR_OWN;
      else if (pick < 92) op = SF_OP_KEEP;
      else op = SF_OP_INVALIDATE;
      void'(send(make_line(b, row, tag), op, $urandom_range(NUM_RNF - 1), $urandom_range(9) != 0));
      if ($urandom_range(7) == 0) @(posedge clk);
      while (issue_q[b].size() > 6) @(posedge clk);
    end
    wait_idle();
    vb_auto = 0;
    check_events($sformatf("random ways %0d", ways_code));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    errors = 0;
    n = '{default: 0};
    total = '{default: 0};
    next_ctx = 0;
    cycle = 0;
    lkup = '0;
    vb_free = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    test_ops();
    test_bypass();
    test_victims();
    test_vb_full();
    test_bank_race();
    test_ecc_single();
    test_ecc_stuck();
    test_ecc_double();
    test_ways(0);
    test_ways(1);
    test_ways(2);
    test_sweep_nodes();
    test_sweep_evict();
    test_sweep_race();
    test_occupancy_recount();
    test_random(0, 8'hff, 6000);
    test_random(1, 8'hdf, 3000);
    test_random(2, 8'hff, 3000);

    add_counts();
    $display("lookups %0d hits %0d misses %0d victims %0d take-backs %0d swaps %0d replays %0d",
             total.lookups, total.hits, total.misses, total.victims, total.takes, total.swaps,
             total.replays);
    $display("damaged %0d corrected %0d uncorrected %0d bypassed %0d queue-full %0d",
             total.damaged, total.corrected, total.uncorrected, total.bypass, total.full);
    if (total.bypass == 0 || total.swaps == 0 || total.replays == 0 || total.takes == 0)
      fail("a case was never reached");
    if (errors != 0) $fatal(1, "TB FAIL: %0d errors", errors);
    $display("TB PASS");
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "TB FAIL: time-out");
  end

endmodule
