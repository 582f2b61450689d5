// =============================================================================
// kh_sf_bank.sv  One snoop-filter bank: queue, macros, lookup pipeline
// =============================================================================

module kh_sf_bank
  import kh_pkg::*;
  import kh_sf_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic                        i_clk,
    input logic                          i_rst_n,
    input logic          [SF_MACROS-1:0] i_macro_read,
    input logic          [SF_MACROS-1:0] i_macro_alloc,
    input kh_macro_pwr_e [SF_MACROS-1:0] i_macro_pwr,
    input kh_rnf_vec_t                   i_connected,

    input  logic          i_sweep_start,
    input  kh_sweep_req_t i_sweep,
    output logic          o_sweep_active,
    output logic          o_sweep_done,

    input  logic        i_lkup_valid,
    input  kh_sf_lkup_t i_lkup,
    output logic        o_lkup_ready,
    output logic        o_res_valid,
    output kh_sf_res_t  o_res,

    output logic          o_vb_lkup_valid,
    output kh_line_t      o_vb_lkup_line,
    input  kh_sf_take_t   i_vb_take,
    output logic          o_victim_req,
    output kh_sf_victim_t o_victim,
    input  logic          i_victim_gnt,
    output logic          o_take_done,

    output logic        o_err_valid,
    output kh_err_evt_t o_err,
    input  logic        i_err_ack,

    output logic                 o_ready,
    output logic                 o_busy,
    output logic                 o_cg_en,
    output logic                 o_l2_valid,
    output logic                 o_occ_change,
    output logic [SF_MACROS-1:0] o_macro_ce,
    output logic [ SF_OCC_W-1:0] o_occupancy,
    output logic [           2:0] o_damaged_used,
    output logic                  o_damaged_bank
);

  localparam int WAYS_W = SF_WAYS_PER_MACRO;

  typedef logic [SF_ROW_W-1:0] row_t;
  typedef logic [SF_WAY_W-1:0] way_t;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  logic gclk;

  kh_clkgate u_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (o_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  // ---------------------------------------------------------------------------
  // Input queue
  // ---------------------------------------------------------------------------

  kh_sf_lkup_t                                q_head;
  logic                                       q_empty;
  logic                                       q_full;
  logic        [$clog2(SF_QUEUE_DEPTH+1)-1:0] q_count;
  logic                                       ready_r;
  logic                                       l1_go;
  logic                                       queue_push;

  assign o_lkup_ready = ready_r && !q_full;
  assign queue_push   = i_lkup_valid && o_lkup_ready;

  kh_fifo #(
      .WIDTH($bits(kh_sf_lkup_t)),
      .DEPTH(SF_QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (gclk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (i_lkup),
      .i_pop  (l1_go),
      .o_data (q_head),
      .o_empty(q_empty),
      .o_full (q_full),
      .o_count(q_count)
  );

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------

  row_t sweep_row_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      ready_r     <= 1'b0;
      sweep_row_r <= '0;
    end else if (!ready_r) begin
      sweep_row_r <= sweep_row_r + 1'b1;
      if (sweep_row_r == row_t'(SF_ROWS - 1)) ready_r <= 1'b1;
    end
  end

  assign o_ready = ready_r;

  // ---------------------------------------------------------------------------
  // Background sweep
  // ---------------------------------------------------------------------------

  logic                       sw_go;
  logic                       sw_go_if_free;
  logic                       sw_active_r;
  logic                       sw_draining_r;
  kh_sweep_kind_e             sw_kind_r;
  kh_rnf_vec_t                sw_nodes_r;
  logic       [SF_MACROS-1:0] sw_macros_r;
  row_t                       sw_row_r;
  logic      [SF_MACRO_W-1:0] sw_macro_r;
  logic                       sw_step;
  logic                       sw_evict;
  logic                       sw_any_live;
  logic                       sw_in_l2;
  logic                       s2_sw_r;
  logic                       l1_free;

  // A step waits until its previous step has left L2
  kh_sf_sweep u_sweep (
      .i_clk        (gclk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_sweep_start),
      .i_sweep      (i_sweep),
      .i_slot_free  (l1_free),
      .i_step_in_l2 (sw_in_l2),
      .i_queue_empty(q_empty),
      .i_lookup_go  (l1_go),
      .i_step_done  (sw_step),
      .i_step_repeat(sw_step && sw_evict && sw_any_live),
      .o_go         (sw_go),
      .o_go_if_free (sw_go_if_free),
      .o_active     (sw_active_r),
      .o_kind       (sw_kind_r),
      .o_nodes      (sw_nodes_r),
      .o_macros     (sw_macros_r),
      .o_row        (sw_row_r),
      .o_macro      (sw_macro_r),
      .o_draining   (sw_draining_r),
      .o_done       (o_sweep_done)
  );

  assign o_sweep_active = sw_active_r;

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  logic                         s2_valid_r;
  kh_sf_lkup_t                  s2_lkup_r;
  logic         [SF_MACROS-1:0] s2_mask_r;
  logic         [SF_MACROS-1:0] s2_alloc_r;
  logic        [SF_MACRO_W-1:0] s2_sw_macro_r;

  logic                         s3_valid_r;
  row_t                         s3_row_r;
  logic         [SF_MACROS-1:0] s3_mask_r;
  logic         [SF_MACROS-1:0] s3_we_r;
  kh_sf_row_t                   s3_rows_r      [SF_MACROS];
  logic         [SF_MACROS-1:0] bypass_r;
  logic         [  SF_WAYS-1:0] bypass_chg_r;
  logic         [SF_MACROS-1:0] bypass_sw_r;
  logic                         s3_chg_r;
  logic         [SF_INROW_W-1:0] s3_chg_inrow_r;
  logic         [  SF_WAYS-1:0] s3_chg_way_r;
  kh_sf_entry_t                 s3_chg_entry_r;
  logic                         s3_touch_r;
  logic                         s3_sw_r;
  // Sweep row select of the merge, one copy per way and one for the in-row
  // tree of each macro, which the victim pick reads through the bypass. A
  // single flop would drive every bit of every row.
  (* keep *) logic [SF_MACROS-1:0][WAYS_W-1:0] s3_sw_way_r;
  (* keep *) logic [SF_MACROS-1:0]             s3_sw_plru_r;
  logic                         s3_sw_zero_r;
  kh_sf_row_t                   s3_sw_row_r;
  logic          [WAYS_W-1:0]   s3_sw_fix_r;

  assign sw_in_l2 = s2_valid_r && s2_sw_r;

  // ---------------------------------------------------------------------------
  // Macros
  // ---------------------------------------------------------------------------

  logic         [SF_MACROS-1:0] ram_ce;
  logic         [SF_MACROS-1:0] ram_we;
  row_t                         ram_addr;
  kh_sf_row_t                   ram_wdata      [SF_MACROS];
  kh_sf_row_t                   ram_rdata      [SF_MACROS];
  kh_sf_row_t                   write_row      [SF_MACROS];
  logic                         l2_hold;

  // A pending write owns the bank for one cycle, so no read is issued beside it
  assign l1_free = ready_r && !s3_valid_r && !l2_hold;
  assign l1_go   = l1_free && !q_empty && !sw_go;

  always_comb begin
    ram_addr = kh_sf_row(q_head.line);
    ram_ce   = l1_go ? i_macro_read : '0;
    ram_we   = '0;
    if (sw_go) begin
      ram_addr = sw_row_r;
      ram_ce   = (sw_kind_r == SWEEP_CLEAR) ? '0 : SF_MACROS'(1) << sw_macro_r;
    end
    for (int m = 0; m < SF_MACROS; m++) ram_wdata[m] = write_row[m];
    if (!ready_r) begin
      ram_addr = sweep_row_r;
      ram_ce   = '1;
      ram_we   = '1;
      for (int m = 0; m < SF_MACROS; m++) ram_wdata[m] = '0;
    end else if (s3_valid_r) begin
      ram_addr = s3_row_r;
      ram_ce   = s3_we_r;
      ram_we   = s3_we_r;
    end
  end

  assign o_macro_ce = ram_ce;

  // Macro clock enables, one per block of rows in each macro. The chip enable
  // waits for the L2 error check, which is too late for the gate, so each
  // enable is the OR of the accesses that the bank's registers allow this
  // cycle: the initialization write, the L3 write, a sweep read and a lookup
  // waiting in the queue. The wrapper adds the macro's power state.
  localparam int RAM_BLOCK_ROWS = (SF_ROWS <= 64) ? 64 : 256;
  localparam int RAM_BLOCKS = (SF_ROWS + RAM_BLOCK_ROWS - 1) / RAM_BLOCK_ROWS;

  function automatic logic [RAM_BLOCKS-1:0] ram_block(input row_t row);
    return (RAM_BLOCKS > 1) ? RAM_BLOCKS'(1) << (32'(row) >> $clog2(RAM_BLOCK_ROWS)) : RAM_BLOCKS'(1);
  endfunction

  logic [RAM_BLOCKS-1:0] init_block;
  logic [RAM_BLOCKS-1:0] s3_block;
  logic [RAM_BLOCKS-1:0] sw_block;
  logic [RAM_BLOCKS-1:0] q_block;
  logic                  sw_reads;
  logic [RAM_BLOCKS-1:0] ram_clk_en[SF_MACROS];

  assign init_block = ready_r ? '0 : ram_block(sweep_row_r);
  assign s3_block   = s3_valid_r ? ram_block(s3_row_r) : '0;
  assign sw_block   = ram_block(sw_row_r);
  assign q_block    = q_empty ? '0 : ram_block(kh_sf_row(q_head.line));
  assign sw_reads   = sw_active_r && (sw_kind_r != SWEEP_CLEAR);

  always_comb begin
    for (int m = 0; m < SF_MACROS; m++) begin
      ram_clk_en[m] = init_block | (s3_we_r[m] ? s3_block : '0)
                    | ((sw_reads && (sw_macro_r == SF_MACRO_W'(m))) ? sw_block : '0)
                    | (i_macro_read[m] ? q_block : '0);
    end
  end

  for (genvar m = 0; m < SF_MACROS; m++) begin : g_macro
    kh_ram_sp #(
        .WIDTH(SF_ROW_BITS),
        .DEPTH(SF_ROWS)
    ) u_ram (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_clk_en(ram_clk_en[m]),
        .i_ce    (ram_ce[m]),
        .i_we    (ram_we[m]),
        .i_addr  (ram_addr),
        .i_wdata (ram_wdata[m]),
        .o_rdata (ram_rdata[m]),
        .i_retain(i_macro_pwr[m] == MACRO_RETENTION),
        .i_off   (i_macro_pwr[m] == MACRO_OFF)
    );
  end

  // ---------------------------------------------------------------------------
  // L3: encode, merge and write
  // ---------------------------------------------------------------------------

  logic [ SF_ECC_W-1:0] chg_ecc;
  logic [SF_PLRU_W-1:0] chg_plru [SF_MACROS];

  assign chg_ecc = kh_sf_ecc_encode(s3_chg_entry_r);

  // Sweep row, with every changed way encoded again
  kh_sf_row_t sw_wrow;

  always_comb begin
    sw_wrow = s3_sw_row_r;
    for (int w = 0; w < WAYS_W; w++) begin
      if (s3_sw_fix_r[w]) sw_wrow.way[w].ecc = kh_sf_ecc_encode(s3_sw_row_r.way[w].entry);
    end
    if (s3_sw_zero_r) sw_wrow = '0;
  end

  // The changed way is held one-hot, so the merge and the L2 bypass that reads
  // it start from flops rather than from a decoder
  always_comb begin
    for (int m = 0; m < SF_MACROS; m++) begin
      chg_plru[m] = s3_rows_r[m].plru;
      if (s3_touch_r) chg_plru[m] = kh_sf_plru_touch(chg_plru[m], s3_chg_inrow_r);
      write_row[m] = s3_rows_r[m];
      for (int w = 0; w < WAYS_W; w++) begin
        if (s3_chg_r && s3_chg_way_r[m*WAYS_W+w]) begin
          write_row[m].way[w]       = '{ecc: chg_ecc, entry: s3_chg_entry_r};
          write_row[m].plru         = chg_plru[m];
          write_row[m].plru_parity  = ^chg_plru[m];
        end
      end
      for (int w = 0; w < WAYS_W; w++) begin
        if (s3_sw_way_r[m][w]) write_row[m].way[w] = sw_wrow.way[w];
      end
      if (s3_sw_plru_r[m]) begin
        write_row[m].plru        = sw_wrow.plru;
        write_row[m].plru_parity = sw_wrow.plru_parity;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // L2: row view and error check
  // ---------------------------------------------------------------------------

  row_t                         s2_row;
  logic         [ SF_TAG_W-1:0] s2_tag;
  logic         [SF_MACROS-1:0] from_bypass;
  kh_sf_row_t                   view_row    [SF_MACROS];
  kh_sf_check_t                 check       [  SF_WAYS];
  logic         [  SF_WAYS-1:0] sbe;
  logic         [  SF_WAYS-1:0] dbe;
  logic                         err_any;
  logic         [SF_MACROS-1:0] err_macro;

  assign s2_row = kh_sf_row(s2_lkup_r.line);
  assign s2_tag = kh_sf_tag(s2_lkup_r.line);

  // The row being written in L3 is newer than the one the macros returned.
  // The choice is made a cycle ahead (bypass_r), because the row compare
  // would otherwise sit in front of the tag compare.
  always_comb begin
    for (int m = 0; m < SF_MACROS; m++) begin
      from_bypass[m] = bypass_r[m];
      view_row[m]    = from_bypass[m] ? write_row[m] : ram_rdata[m];
    end
  end

  // Syndromes are taken on the raw macro output, beside the tag compare
  always_comb begin
    err_macro = '0;
    for (int m = 0; m < SF_MACROS; m++) begin
      for (int w = 0; w < WAYS_W; w++) begin
        check[m*WAYS_W+w] = kh_sf_ecc_check(ram_rdata[m].way[w]);
        sbe[m*WAYS_W+w]   = s2_mask_r[m] && !from_bypass[m] && check[m*WAYS_W+w].sbe;
        dbe[m*WAYS_W+w]   = s2_mask_r[m] && !from_bypass[m] && check[m*WAYS_W+w].dbe;
        if (sbe[m*WAYS_W+w] || dbe[m*WAYS_W+w]) err_macro[m] = 1'b1;
      end
    end
  end

  // A row with an error is repaired first. L3 writes it back corrected, or with
  // the uncorrectable entry dropped, and the lookup holds L2 for one more cycle
  // to run from the bypass copy. The macro is never read again, so a stuck bit
  // cannot loop.
  assign err_any = s2_valid_r && (err_macro != '0);
  assign l2_hold = err_any;

  // ---------------------------------------------------------------------------
  // L2: sweep step
  // ---------------------------------------------------------------------------

  kh_sf_row_t        sw_view;
  kh_sf_sweep_step_t sw;
  kh_sf_row_t        sw_row_new;
  logic [WAYS_W-1:0] sw_fix;
  logic [WAYS_W-1:0] sw_gone;
  logic [SF_INROW_W-1:0] sw_first;
  logic              sw_zero;
  logic              sw_write;

  assign sw_view     = view_row[s2_sw_macro_r];
  assign sw_step     = s2_valid_r && s2_sw_r && !err_any;
  assign sw_evict    = (sw_kind_r == SWEEP_EVICT);
  assign sw          = kh_sf_sweep_row(sw_view, sw_kind_r, sw_nodes_r, i_connected);
  assign sw_row_new  = sw.row;
  assign sw_fix      = sw.fix;
  assign sw_gone     = sw.gone;
  assign sw_any_live = sw.any_live;
  assign sw_first    = sw.first;

  // An evict step with a live entry repeats the row until none is left, then
  // writes the row to zero, so no stale presence bit stays in a macro that
  // is put in retention.
  assign sw_zero = (sw_kind_r == SWEEP_CLEAR) || (sw_evict && !sw_any_live);

  // The write is decided first as if the step's victim were placed and the
  // row had no error. The error and the late victim grant join at the end.
  logic sw_write_clean;
  logic sw_write_placed;

  always_comb begin
    sw_write_clean = 1'b0;
    if (s2_valid_r && s2_sw_r) begin
      unique case (sw_kind_r)
        SWEEP_NODES: sw_write_clean = sw_fix != '0;
        SWEEP_EVICT: sw_write_clean = sw_any_live || (sw_view != '0);
        default:     sw_write_clean = 1'b1;
      endcase
    end
  end

  assign sw_write_placed = sw_write_clean && !err_any;

  // ---------------------------------------------------------------------------
  // L2: compare, free way and victim
  // ---------------------------------------------------------------------------

  kh_sf_entry_t [   SF_WAYS-1:0] way_entry;
  logic         [   SF_WAYS-1:0] live;
  logic         [   SF_WAYS-1:0] match;
  logic         [   SF_WAYS-1:0] way_enabled;
  logic         [   SF_WAYS-1:0] way_alloc;
  logic                          hit;
  way_t                          hit_idx;
  kh_sf_entry_t                  hit_entry;
  logic                          free_any;
  way_t                          free_idx;
  logic         [ SF_PLRU_W-1:0] top_plru;
  logic         [ SF_PLRU_W-1:0] inrow_plru;
  logic         [SF_MACRO_W-1:0] victim_macro;
  way_t                          victim_idx;
  kh_sf_entry_t                  victim_entry;

  // Entries for the compare take the changed way straight from its own
  // select flop, to keep the merge off the compare path
  always_comb begin
    for (int m = 0; m < SF_MACROS; m++) begin
      for (int w = 0; w < WAYS_W; w++) begin
        if (bypass_chg_r[m*WAYS_W+w]) way_entry[m*WAYS_W+w] = s3_chg_entry_r;
        else if (bypass_sw_r[m]) way_entry[m*WAYS_W+w] = sw_wrow.way[w].entry;
        else if (bypass_r[m]) way_entry[m*WAYS_W+w] = s3_rows_r[m].way[w].entry;
        else way_entry[m*WAYS_W+w] = ram_rdata[m].way[w].entry;
        way_enabled[m*WAYS_W+w] = s2_mask_r[m];
        way_alloc[m*WAYS_W+w]   = s2_alloc_r[m];
      end
    end
    for (int i = 0; i < SF_WAYS; i++) begin
      live[i]  = way_enabled[i] && ((way_entry[i].presence & i_connected) != '0);
      match[i] = live[i] && (way_entry[i].tag == s2_tag);
    end
  end

  always_comb begin
    hit       = 1'b0;
    hit_idx   = '0;
    hit_entry = '0;
    free_any  = 1'b0;
    free_idx  = '0;
    for (int i = SF_WAYS - 1; i >= 0; i--) begin
      if (match[i]) begin
        hit       = 1'b1;
        hit_idx   = way_t'(i);
        hit_entry = way_entry[i];
      end
      if (way_alloc[i] && !live[i]) begin
        free_any = 1'b1;
        free_idx = way_t'(i);
      end
    end
  end

  // Victim: the flop tree picks the macro, the in-row tree picks the way
  assign victim_macro = kh_sf_macro_victim(top_plru, s2_alloc_r);

  always_comb begin
    inrow_plru = view_row[victim_macro].plru;
    if (view_row[victim_macro].plru_parity != ^inrow_plru) inrow_plru = '0;
  end

  // A sweep names its own victim
  assign victim_idx   = s2_sw_r ? {s2_sw_macro_r, sw_first} : {victim_macro, kh_sf_plru_victim(inrow_plru)};
  assign victim_entry = way_entry[victim_idx];

  // ---------------------------------------------------------------------------
  // L2: new state and decision
  // ---------------------------------------------------------------------------

  logic                               damaged_set;
  logic                               damaged;
  logic                               take;
  kh_rnf_vec_t                        own;
  kh_sf_state_t                       old_state;
  kh_sf_state_t                       new_state;
  kh_sf_entry_t                       new_entry;
  logic                               new_valid;
  logic                               keep_op;
  logic                               hit_change;
  logic                               alloc;
  logic                               need_victim;
  logic                               l2_done;
  logic                               replay;
  logic                               commit;
  logic                               do_write;
  way_t                               target_idx;
  logic         [        SF_WAYS-1:0] target_way;
  logic                               touch;

  assign take        = i_vb_take.valid;
  // A node that is not connected gets no presence bit
  assign own = s2_lkup_r.req_is_rnf ? (kh_rnf_vec_t'(1) << s2_lkup_r.rnf) & i_connected : '0;

  always_comb begin
    old_state = '0;
    if (hit) old_state = '{presence: hit_entry.presence & i_connected, uniq: hit_entry.uniq};
    else if (take)
      old_state = '{presence: i_vb_take.presence & i_connected, uniq: i_vb_take.uniq};
  end

  assign damaged = !hit && !take && damaged_set;
  assign new_state = kh_sf_next_state(s2_lkup_r.op, own, old_state);
  assign new_valid = (new_state.presence != '0);
  assign new_entry = new_valid ?
      '{tag: s2_tag, presence: new_state.presence, uniq: new_state.uniq}
      : '0;

  assign keep_op = s2_lkup_r.op inside {SF_OP_READ_ONCE, SF_OP_KEEP};

  // The change of a hit is found for every way beside the tag compare, and
  // the match picks it. A hit's tag equals the lookup's, so only the state
  // bits are compared, against the raw presence so that a stale bit of a
  // disconnected node still counts as a change.
  kh_sf_state_t [SF_WAYS-1:0] way_old;
  kh_sf_state_t [SF_WAYS-1:0] way_next;
  logic         [SF_WAYS-1:0] way_change;

  always_comb begin
    for (int i = 0; i < SF_WAYS; i++) begin
      way_old[i]    = '{presence: way_entry[i].presence & i_connected, uniq: way_entry[i].uniq};
      way_next[i]   = kh_sf_next_state(s2_lkup_r.op, own, way_old[i]);
      way_change[i] = way_next[i] != kh_sf_state_t'{
          presence: way_entry[i].presence,
          uniq: way_entry[i].uniq
      };
    end
  end

  assign hit_change = !keep_op && ((match & way_change) != '0);
  // A miss's next state depends only on the take-back, so the victim request
  // does not wait for the hit entry's state
  kh_sf_state_t miss_state;
  /* verilator lint_off UNUSEDSIGNAL */  // only the presence decides
  kh_sf_state_t miss_new_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         miss_new_valid;

  assign miss_state     = take ? '{presence: i_vb_take.presence & i_connected, uniq: i_vb_take.uniq}
                               : '0;
  assign miss_new_state = kh_sf_next_state(s2_lkup_r.op, own, miss_state);
  assign miss_new_valid = (miss_new_state.presence != '0);

  assign alloc = !hit && miss_new_valid;
  assign need_victim = alloc && !free_any;

  // The victim grant arrives late from the arbiter that all banks share, so
  // every decision is formed as if the victim were placed, and placed is
  // ANDed in last
  logic write_placed;
  logic placed;
  logic l2_lookup;
  logic victim_req_clean;
  logic write_clean;
  logic placed_clean;

  assign l2_lookup = s2_valid_r && !s2_sw_r;
  assign l2_done = l2_lookup && !err_any;
  assign placed = !o_victim_req || i_victim_gnt;
  assign replay = need_victim && !i_victim_gnt;
  assign commit = l2_done && !replay;
  assign write_placed = (l2_done && (hit_change || alloc)) || sw_write_placed;
  assign do_write = l2_done && (hit_change || alloc) && placed;
  assign sw_write = sw_write_placed && placed;
  assign touch = commit && new_valid && (hit || alloc);

  always_comb begin
    target_idx = victim_idx;
    if (hit) target_idx = hit_idx;
    else if (free_any) target_idx = free_idx;
  end

  assign target_way = SF_WAYS'(1) << target_idx;

  assign o_vb_lkup_valid = s2_valid_r && !s2_sw_r;
  assign o_vb_lkup_line = s2_lkup_r.line;
  assign o_victim_req = victim_req_clean && !err_any;

  // The same decisions for a row without error, for the L2 bypass flags
  assign victim_req_clean = (l2_lookup && need_victim) ||
                            (s2_valid_r && s2_sw_r && sw_evict && sw_any_live);
  assign placed_clean     = !victim_req_clean || i_victim_gnt;
  assign write_clean      = (l2_lookup && (hit_change || alloc)) || sw_write_clean;
  assign o_take_done = commit && take;

  assign o_victim = '{
          vb: '0,
          line: {victim_entry.tag, s2_row, SF_BANK_W'(BANK)},
          presence: victim_entry.presence & i_connected,
          uniq: victim_entry.uniq
      };

  // ---------------------------------------------------------------------------
  // L2 to L3
  // ---------------------------------------------------------------------------

  logic s2_valid_nxt;
  logic s2_sw_nxt;
  logic s3_valid_nxt;

  // Macros that a sweep step writes
  logic [SF_MACROS-1:0] sw_we;
  logic [SF_MACROS-1:0] sw_sel_nxt;

  assign sw_we      = (sw_kind_r == SWEEP_CLEAR) ? sw_macros_r : SF_MACROS'(1) << s2_sw_macro_r;
  assign sw_sel_nxt = sw_write ? sw_we : '0;

  assign s2_valid_nxt = l1_go || sw_go || l2_hold;
  assign s2_sw_nxt    = (l1_go || sw_go) ? sw_go : s2_sw_r;
  assign s3_valid_nxt = err_any || (write_placed && placed);

  // Hits that change nothing leave the in-row tree alone to save a macro
  // write. Only the flop tree sees them.
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_sw_r    <= 1'b0;
      s3_valid_r <= 1'b0;
      s3_sw_r    <= 1'b0;
      s3_sw_way_r  <= '0;
      s3_sw_plru_r <= '0;
    end else begin
      s2_valid_r <= s2_valid_nxt;
      s2_sw_r    <= s2_sw_nxt;
      s3_valid_r <= s3_valid_nxt;
      s3_sw_r    <= sw_write;
      for (int m = 0; m < SF_MACROS; m++) s3_sw_way_r[m] <= {WAYS_W{sw_sel_nxt[m]}};
      s3_sw_plru_r <= sw_sel_nxt;
    end
  end

  always_ff @(posedge gclk) begin
    if (l1_go) begin
      s2_lkup_r  <= q_head;
      s2_mask_r  <= i_macro_read;
      s2_alloc_r <= i_macro_alloc;
    end
    if (sw_go) begin
      s2_lkup_r                              <= '0;
      s2_lkup_r.op                           <= SF_OP_KEEP;
      s2_lkup_r.line[SF_BANK_W+:SF_ROW_W]    <= sw_row_r;
      s2_lkup_r.line[SF_BANK_W-1:0]          <= SF_BANK_W'(BANK);
      s2_mask_r                              <= (sw_kind_r == SWEEP_CLEAR) ? '0 : SF_MACROS'(1) << sw_macro_r;
      s2_alloc_r                             <= '0;
      s2_sw_macro_r                          <= sw_macro_r;
    end
  end

  // Rows with an uncorrectable way dropped and a correctable one fixed. With
  // no error every flag is low, so the row is copied as it is viewed. A sweep
  // step writes its own row and never reads these copies back, so they load
  // on every valid L2 and err_any stays off their enables.
  kh_sf_row_t repaired_row[SF_MACROS];

  always_comb begin
    for (int m = 0; m < SF_MACROS; m++) begin
      repaired_row[m] = view_row[m];
      for (int w = 0; w < WAYS_W; w++) begin
        if (dbe[m*WAYS_W+w]) repaired_row[m].way[w] = '0;
        else if (sbe[m*WAYS_W+w]) repaired_row[m].way[w] = check[m*WAYS_W+w].fixed;
      end
    end
  end

  // L3 copies are taken only from a valid L2. Without the condition a change
  // of i_connected would reach them while the clock gate is closed.
  always_ff @(posedge gclk) begin
    if (s2_valid_r) begin
      s3_row_r  <= s2_row;
      s3_mask_r <= (s2_sw_r && (sw_kind_r == SWEEP_CLEAR)) ? sw_macros_r : s2_mask_r;
      for (int m = 0; m < SF_MACROS; m++) s3_rows_r[m] <= repaired_row[m];
      if (err_any) begin
        s3_we_r  <= err_macro;
        s3_chg_r <= 1'b0;
      end else if (s2_sw_r) begin
        s3_we_r      <= sw_we;
        s3_chg_r     <= 1'b0;
        s3_sw_row_r  <= sw_row_new;
        s3_sw_fix_r  <= sw_fix;
        s3_sw_zero_r <= sw_zero;
      end else begin
        s3_we_r        <= SF_MACROS'(1) << target_idx[SF_WAY_W-1-:SF_MACRO_W];
        s3_chg_r       <= 1'b1;
        s3_chg_inrow_r <= target_idx[SF_INROW_W-1:0];
        s3_chg_way_r   <= target_way;
        s3_chg_entry_r <= new_entry;
        s3_touch_r     <= new_valid;
      end
    end
  end

  // A repair is read back by the same operation. A new lookup or sweep step
  // reads the row written by the one ahead of it only if their rows match.
  // Whether a read follows and its row are found from flops, as if the L2
  // row had no error, and err_any joins the flags last. The error holds L2,
  // so no read follows it. The read's go had run through the error summary
  // and a net of some 115 loads into the way flags.
  logic [SF_MACROS-1:0] bypass_nxt;
  logic [SF_MACROS-1:0] bypass_sw_nxt;
  logic [  SF_WAYS-1:0] bypass_chg_nxt;
  logic [SF_MACROS-1:0] s3_mask_nxt;
  logic                 read_ahead;
  row_t                 read_row;
  logic                 bypass_row;
  logic                 bypass_keep;

  assign s3_mask_nxt = (s2_sw_r && (sw_kind_r == SWEEP_CLEAR)) ? sw_macros_r : s2_mask_r;
  assign read_ahead  = ready_r && !s3_valid_r && (!q_empty || sw_go_if_free);
  assign read_row    = sw_go_if_free ? sw_row_r : kh_sf_row(q_head.line);
  assign bypass_row  = read_ahead && (read_row == s2_row);
  assign bypass_keep = bypass_row && write_clean && placed_clean;

  always_comb begin
    bypass_nxt    = (err_any || bypass_keep) ? s3_mask_nxt : '0;
    bypass_sw_nxt = (!err_any && bypass_keep && s2_sw_r) ? s3_mask_nxt : '0;
    for (int m = 0; m < SF_MACROS; m++) begin
      for (int w = 0; w < WAYS_W; w++) begin
        bypass_chg_nxt[m*WAYS_W+w] = !err_any && bypass_keep && !s2_sw_r && s3_mask_nxt[m]
                                     && target_way[m*WAYS_W+w];
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      bypass_r     <= '0;
      bypass_chg_r <= '0;
      bypass_sw_r  <= '0;
    end else begin
      bypass_r     <= bypass_nxt;
      bypass_sw_r  <= bypass_sw_nxt;
      bypass_chg_r <= bypass_chg_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Flop tree and damaged sets
  // ---------------------------------------------------------------------------

  logic dbe_any;

  assign dbe_any = s2_valid_r && (dbe != '0);

  kh_sf_set_state u_set_state (
      .i_clk         (i_clk),
      .i_gclk        (gclk),
      .i_cg_en       (o_cg_en),
      .i_rst_n       (i_rst_n),
      .i_valid       (s2_valid_r),
      .i_row         (s2_row),
      .i_touch       (touch),
      .i_touch_macro (target_idx[SF_WAY_W-1-:SF_MACRO_W]),
      .i_dbe         (dbe_any),
      .o_top_plru    (top_plru),
      .o_damaged     (damaged_set),
      .o_damaged_used(o_damaged_used),
      .o_damaged_bank(o_damaged_bank)
  );

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  logic       res_valid_r;
  kh_sf_res_t res_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) res_valid_r <= 1'b0;
    else res_valid_r <= l2_done;
  end

  always_ff @(posedge gclk) begin
    if (l2_done) begin
      res_r       <= '0;
      res_r.ctx   <= s2_lkup_r.ctx;
      res_r.line  <= s2_lkup_r.line;
      res_r.carry <= s2_lkup_r.carry;
      if (replay) begin
        res_r.replay <= 1'b1;
      end else begin
        res_r.hit          <= hit || take || damaged;
        res_r.presence     <= damaged ? i_connected : old_state.presence;
        res_r.uniq         <= damaged || old_state.uniq;
        res_r.damaged      <= damaged;
        res_r.took_back    <= take;
        res_r.took_back_vb <= take ? i_vb_take.idx : '0;
      end
    end
  end

  assign o_res_valid = res_valid_r;
  assign o_res       = res_r;

  // ---------------------------------------------------------------------------
  // Error report and occupancy
  // ---------------------------------------------------------------------------

  logic                lk_old_used;
  logic                occ_inc;
  logic                occ_drop;
  logic [ SF_WAYS-1:0] occ_dbe;
  logic [  WAYS_W-1:0] occ_gone;
  logic [         1:0] err_pend_r;

  // Entries with any presence bit set, counted from the raw bits so that an
  // entry masked by a disconnect is counted until its sweep clears it. An
  // uncorrectable entry is counted out if its raw bits showed a presence.
  assign lk_old_used = way_entry[target_idx].presence != '0;
  assign occ_inc     = do_write && new_valid && !lk_old_used;
  assign occ_drop    = do_write && !new_valid && lk_old_used;

  always_comb begin
    for (int m = 0; m < SF_MACROS; m++) begin
      for (int w = 0; w < WAYS_W; w++) begin
        occ_dbe[m*WAYS_W+w] = err_any && dbe[m*WAYS_W+w]
                              && (ram_rdata[m].way[w].entry.presence != '0);
      end
    end
    for (int w = 0; w < WAYS_W; w++) begin
      occ_gone[w] = sw_write && sw_gone[w] && (sw_kind_r != SWEEP_CLEAR);
    end
  end

  // A node sweep also recounts the bank. The position of the last decided
  // step is kept, and every count event at or before it in row and macro
  // order is applied to the recount as well, since the sweep has passed it.
  logic                  rc_active_r;
  logic                  rc_any_r;
  row_t                  rc_row_r;
  logic [SF_MACRO_W-1:0] rc_macro_r;
  logic                  rc_start;
  logic                  rc_step;
  logic                  rc_lk_swept;
  logic [SF_MACROS-1:0]  rc_macro_swept;
  logic [  WAYS_W-1:0]   rc_live;
  logic [ SF_WAYS-1:0]   rc_dbe;
  logic [SF_MACRO_W-1:0] target_macro;

  assign rc_start     = i_sweep_start && (i_sweep.kind == SWEEP_NODES) && (i_sweep.macros != '0);
  assign rc_step      = sw_step && rc_active_r;
  assign target_macro = target_idx[SF_WAY_W-1-:SF_MACRO_W];

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      rc_active_r <= 1'b0;
      rc_any_r    <= 1'b0;
    end else if (rc_start) begin
      rc_active_r <= 1'b1;
      rc_any_r    <= 1'b0;
    end else if (o_sweep_done) begin
      rc_active_r <= 1'b0;
      rc_any_r    <= 1'b0;
    end else if (rc_step) begin
      rc_any_r <= 1'b1;
    end
  end

  always_ff @(posedge gclk) begin
    if (rc_step) begin
      rc_row_r   <= s2_row;
      rc_macro_r <= s2_sw_macro_r;
    end
  end

  always_comb begin
    for (int m = 0; m < SF_MACROS; m++) begin
      rc_macro_swept[m] = rc_any_r && ((s2_row < rc_row_r) ||
                          ((s2_row == rc_row_r) && (SF_MACRO_W'(m) <= rc_macro_r)));
    end
    rc_lk_swept = rc_macro_swept[target_macro];
    for (int w = 0; w < WAYS_W; w++) begin
      rc_live[w] = rc_step && (sw_row_new.way[w].entry.presence != '0);
    end
    for (int m = 0; m < SF_MACROS; m++) begin
      for (int w = 0; w < WAYS_W; w++) rc_dbe[m*WAYS_W+w] = occ_dbe[m*WAYS_W+w] && rc_macro_swept[m];
    end
  end

  kh_sf_report u_report (
      .i_clk      (i_clk),
      .i_gclk     (gclk),
      .i_cg_en    (o_cg_en),
      .i_rst_n    (i_rst_n),
      .i_line     (s2_lkup_r.line),
      .i_err      (err_any),
      .i_dbe      (dbe_any),
      .o_err_pend (err_pend_r),
      .o_err_valid(o_err_valid),
      .o_err      (o_err),
      .i_err_ack  (i_err_ack),
      .i_occ_inc  (occ_inc),
      .i_occ_drop (occ_drop),
      .i_occ_dbe  (occ_dbe),
      .i_occ_gone (occ_gone),
      .i_rc_start (rc_start),
      .i_rc_end   (o_sweep_done && rc_active_r),
      .i_rc_live  (rc_live),
      .i_rc_inc   (occ_inc && rc_lk_swept),
      .i_rc_drop  (occ_drop && rc_lk_swept),
      .i_rc_dbe   (rc_dbe),
      .o_occupancy(o_occupancy),
      .o_occ_change(o_occ_change)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  assign o_busy = !ready_r || !q_empty || s2_valid_r || s3_valid_r || res_valid_r ||
                  (err_pend_r != '0) || sw_active_r || sw_draining_r || o_sweep_done ||
                  o_occ_change;
  assign o_cg_en = o_busy || i_lkup_valid || i_sweep_start;
  assign o_l2_valid = s2_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  function automatic logic [SF_MACROS-1:0][WAYS_W-1:0] s3_sw_way_copy(
      input logic [SF_MACROS-1:0] sel);
    for (int m = 0; m < SF_MACROS; m++) s3_sw_way_copy[m] = {WAYS_W{sel[m]}};
  endfunction

  a_lkup_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lkup_valid && !o_lkup_ready |=> i_lkup_valid && $stable(
      i_lkup
  ));
  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_count <= $bits(
      q_count
  )'(SF_QUEUE_DEPTH));
  a_result_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    l2_done |=> o_res_valid && (o_res.ctx == $past(
      s2_lkup_r.ctx
  )));
  a_result_has_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid |-> $past(l2_done));
  a_sweep_select_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s3_sw_plru_r == (s3_sw_r ? s3_we_r : '0)) && (s3_sw_way_r == s3_sw_way_copy(s3_sw_plru_r)));
  a_one_repair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_any |=> s2_valid_r && !err_any);
  a_unique_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l2_done |-> $onehot0(match));
  a_hit_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    l2_done && hit |-> (hit_change == (!keep_op && (new_entry != hit_entry))));
  a_miss_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    l2_done && !hit |-> (miss_new_valid == new_valid));
  a_hit_or_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l2_done |-> !(hit && take));
  a_bypass_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> bypass_r == ({SF_MACROS{s3_valid_r && (s3_row_r == s2_row)}} & s3_mask_r));
  logic [SF_WAYS-1:0] bypass_by_way;

  always_comb begin
    for (int i = 0; i < SF_WAYS; i++) bypass_by_way[i] = bypass_r[i/WAYS_W];
  end

  a_bypass_sweep_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> bypass_sw_r == (bypass_r & {SF_MACROS{s3_sw_r}}));
  a_bypass_way_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> bypass_chg_r == (s3_chg_way_r & {SF_WAYS{s3_chg_r}} & bypass_by_way));
  // Bypass flags as formed from the read's go, the row taken and the final
  // write decision
  logic [  SF_ROW_W-1:0] next_row;
  logic                  bypass_write;
  logic [ SF_MACROS-1:0] bypass_ref;
  logic [ SF_MACROS-1:0] bypass_sw_ref;
  logic [   SF_WAYS-1:0] bypass_chg_ref;

  always_comb begin
    next_row     = sw_go ? sw_row_r : kh_sf_row(q_head.line);
    bypass_write = (l1_go || sw_go) && write_placed && (next_row == s2_row);
    if (err_any) bypass_ref = s3_mask_nxt;
    else if (bypass_write && placed) bypass_ref = s3_mask_nxt;
    else bypass_ref = '0;
    bypass_sw_ref = (!err_any && placed && bypass_write && s2_sw_r) ? s3_mask_nxt : '0;
    for (int m = 0; m < SF_MACROS; m++) begin
      for (int w = 0; w < WAYS_W; w++) begin
        bypass_chg_ref[m*WAYS_W+w] = !err_any && placed && !s2_sw_r && bypass_write
                                     && s3_mask_nxt[m] && target_way[m*WAYS_W+w];
      end
    end
  end

  a_bypass_early_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bypass_nxt == bypass_ref) && (bypass_sw_nxt == bypass_sw_ref) &&
    (bypass_chg_nxt == bypass_chg_ref));
  a_no_write_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_r && !(s3_valid_r && s3_sw_r) |-> (ram_we & ~(i_macro_read | s3_mask_r)) == '0);
  for (genvar m = 0; m < SF_MACROS; m++) begin : g_a_powered
    a_access_powered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_ce[m] |-> (i_macro_pwr[m] == MACRO_ON));
  end
  a_sweep_start_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_start |-> ready_r);
  a_no_alloc_outside_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_macro_alloc & ~i_macro_read) == '0);
  a_read_or_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_r && (ram_we != '0) |-> (ram_ce == ram_we));
  a_victim_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_victim_req |-> !free_any && !hit && (o_victim.presence != '0));

  // Clock-gate hold checks, on the free clock
  a_cg_hold_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ready_r |-> o_cg_en)
  else $error("SF bank initialization sweep runs with its clock enable low");
  a_cg_hold_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (queue_push || l1_go) |-> o_cg_en)
  else $error("SF bank queue changes with its clock enable low");
  a_cg_hold_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_sweep.state_changes |-> o_cg_en)
  else $error("SF bank sweep sequencer changes with its clock enable low");
  a_cg_hold_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ({s2_valid_nxt, s2_sw_nxt, s3_valid_nxt, sw_write, bypass_nxt, bypass_sw_nxt, bypass_chg_nxt}
     != {s2_valid_r, s2_sw_r, s3_valid_r, s3_sw_r, bypass_r, bypass_sw_r, bypass_chg_r}) ||
    (sw_sel_nxt != s3_sw_plru_r) || (s3_sw_way_r != s3_sw_way_copy(sw_sel_nxt)) |-> o_cg_en)
  else $error("SF bank pipeline control changes with its clock enable low");
  a_cg_hold_stage2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (l1_go || sw_go) |-> o_cg_en)
  else $error("SF bank L2 registers change with their clock enable low");
  a_cg_hold_stage3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> o_cg_en)
  else $error("SF bank L3 registers change with their clock enable low");
  a_cg_hold_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (l2_done || res_valid_r) |-> o_cg_en)
  else $error("SF bank result changes with its clock enable low");
`endif

endmodule
