// =============================================================================
// tb_link_fwd.sv  Outstanding forwards and stray CompData
// =============================================================================

module tb_link_fwd;

  import kh_pkg::*;

  localparam int SLOTS = FWD_DEPTH;
  localparam int CYCLES = 4000;

  localparam int FATE_DATA = 0;
  localparam int FATE_RSP = 1;
  localparam int FATE_DAT = 2;

  logic i_clk = 1'b0;
  logic i_rst_n;

  always #1 i_clk = ~i_clk;

  logic         [NUM_RNF-1:0] snp_valid;
  logic         [NUM_RNF-1:0] snp_sent;
  kh_snp_flit_t [NUM_RNF-1:0] snp_flit;
  logic         [NUM_RNF-1:0] dat_take;
  kh_dat_flit_t [NUM_RNF-1:0] dat_flit;
  logic         [NUM_RNF-1:0] dat_stray;
  logic         [NUM_RNF-1:0] rsp_take;
  kh_rsp_flit_t [NUM_RNF-1:0] rsp_flit;

  kh_link_fwd u_dut (
      .i_clk      (i_clk),
      .i_gclk     (i_clk),
      .i_cg_en    (1'b1),
      .i_rst_n    (i_rst_n),
      .i_snp_valid(snp_valid),
      .i_snp_sent (snp_sent),
      .i_snp_flit (snp_flit),
      .i_dat_take (dat_take),
      .i_dat_flit (dat_flit),
      .o_dat_stray(dat_stray),
      .i_rsp_take (rsp_take),
      .i_rsp_flit (rsp_flit)
  );

  // ---------------------------------------------------------------------------
  // Forwards held by the model
  // ---------------------------------------------------------------------------

  // Each forward is given its fate when its snoop is sent: two CompData
  // beats, or a decline on the owner's RSP or DAT channel
  bit         held     [NUM_RN][SLOTS];
  int         owner    [NUM_RN][SLOTS];
  kh_txn_id_t txn      [NUM_RN][SLOTS];
  kh_txn_id_t snp_txn  [NUM_RN][SLOTS];
  int         fate     [NUM_RN][SLOTS];
  int         beats    [NUM_RN][SLOTS];
  int         born     [NUM_RN][SLOTS];

  bit         expect_stray [NUM_RNF];
  bit         dat_data     [NUM_RNF];
  int         dat_r        [NUM_RNF];
  int         dat_s        [NUM_RNF];
  int         rsp_r        [NUM_RNF];
  int         rsp_s        [NUM_RNF];

  int         cycle;
  int         fails;
  int         checks;
  int         seed;
  int         sent_fwd;
  int         done_fwd;
  int         declined_rsp;
  int         declined_dat;
  int         strays;
  int         shared_cycle;
  int         deep_cycle;
  kh_txn_id_t snp_count;

  function automatic bit outstanding(input int n, input int r, input kh_txn_id_t t);
    for (int s = 0; s < SLOTS; s++) begin
      if (held[r][s] && owner[r][s] == n && txn[r][s] == t) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Snoop TxnIDs name tracker contexts, so an owner never holds two forwards
  // with the same one
  function automatic kh_txn_id_t next_snp_txn(input int n);
    bit used;

    do begin
      snp_count++;
      used = 1'b0;
      for (int r = 0; r < NUM_RN; r++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (held[r][s] && owner[r][s] == n && snp_txn[r][s] == snp_count) used = 1'b1;
        end
      end
    end while (used);
    return snp_count;
  endfunction

  function automatic bit txn_used(input int r, input kh_txn_id_t t);
    for (int s = 0; s < SLOTS; s++) begin
      if (held[r][s] && txn[r][s] == t) return 1'b1;
    end
    for (int n = 0; n < NUM_RNF; n++) begin
      if (snp_valid[n] && kh_is_fwd_snoop(snp_flit[n].opcode) &&
          int'(snp_flit[n].fwd_nid) == r && snp_flit[n].fwd_txn_id == t) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Forward FIFO places of a requester held by its offered and outstanding
  // forwards. A beat returns its place as soon as it is taken, the earliest
  // the tracker can see it leave, so the slots are pressed hardest.
  function automatic int places(input int r);
    int count;

    count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (held[r][s]) count += fate[r][s] == FATE_DATA ? BEATS - beats[r][s] : BEATS;
    end
    for (int n = 0; n < NUM_RNF; n++) begin
      if (snp_valid[n] && kh_is_fwd_snoop(snp_flit[n].opcode) && int'(snp_flit[n].fwd_nid) == r) begin
        count += BEATS;
      end
    end
    return count;
  endfunction

  function automatic int held_count(input int r);
    int count;

    count = 0;
    for (int s = 0; s < SLOTS; s++) count += int'(held[r][s]);
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // A snoop stays offered until it leaves, which it does in a cycle with a
  // chance of two in three, as a link without credit would hold it
  task automatic stimulate(input int percent, input bit new_forwards);
    int taken_dat[NUM_RN][SLOTS];
    int taken_rsp[NUM_RN][SLOTS];

    snp_valid = snp_valid & ~snp_sent;
    snp_sent  = '0;
    dat_take  = '0;
    rsp_take  = '0;
    for (int r = 0; r < NUM_RN; r++) begin
      for (int s = 0; s < SLOTS; s++) begin
        taken_dat[r][s] = 0;
        taken_rsp[r][s] = 0;
      end
    end

    for (int n = 0; n < NUM_RNF; n++) begin
      dat_flit[n] = '0;
      rsp_flit[n] = '0;
      expect_stray[n] = 1'b0;
      dat_data[n] = 1'b0;
      dat_r[n] = -1;
      rsp_r[n] = -1;

      // A forwarding snoop, or now and then a plain one
      if (!snp_valid[n] && new_forwards && $urandom_range(99) < percent) begin
        int r;

        r = $urandom_range(NUM_RN - 1);
        if (places(r) + BEATS <= FWD_DEPTH && r != n) begin
          kh_txn_id_t t;

          do t = kh_txn_id_t'($urandom); while (txn_used(r, t));
          snp_flit[n]            = '0;
          snp_flit[n].opcode     = kh_snp_op_e'(SNP_ONCE_FWD + $urandom_range(2));
          snp_flit[n].fwd_nid    = kh_node_id_t'(r);
          snp_flit[n].fwd_txn_id = t;
          snp_flit[n].txn_id     = next_snp_txn(n);
          snp_valid[n]           = 1'b1;
        end else if ($urandom_range(3) == 0) begin
          snp_flit[n]        = '0;
          snp_flit[n].opcode = SNP_SHARED;
          snp_flit[n].txn_id = next_snp_txn(n);
          snp_valid[n]       = 1'b1;
        end
      end
      snp_sent[n] = snp_valid[n] && ($urandom_range(2) != 0);

      // DAT: a beat or decline of one of its forwards, or a stray beat
      if ($urandom_range(99) < percent) begin
        int pick_r;
        int pick_s;

        pick_r = -1;
        pick_s = -1;
        for (int r = 0; r < NUM_RN; r++) begin
          for (int s = 0; s < SLOTS; s++) begin
            if (held[r][s] && owner[r][s] == n && born[r][s] < cycle && fate[r][s] != FATE_RSP &&
                !taken_dat[r][s] && (pick_r < 0 || $urandom_range(1) == 0)) begin
              pick_r = r;
              pick_s = s;
            end
          end
        end
        if (pick_r >= 0 && $urandom_range(4) != 0) begin
          taken_dat[pick_r][pick_s] = 1;
          dat_take[n]               = 1'b1;
          dat_r[n]                  = pick_r;
          dat_s[n]                  = pick_s;
          if (fate[pick_r][pick_s] == FATE_DATA) begin
            dat_flit[n].opcode  = DAT_COMP_DATA;
            dat_flit[n].tgt_id  = kh_node_id_t'(pick_r);
            dat_flit[n].txn_id  = txn[pick_r][pick_s];
            dat_flit[n].data_id = BEAT_W'(beats[pick_r][pick_s]);
            dat_data[n]         = 1'b1;
          end else begin
            dat_flit[n].opcode = DAT_SNP_RESP_DATA;
            dat_flit[n].tgt_id = NODE_HN;
            dat_flit[n].txn_id = snp_txn[pick_r][pick_s];
          end
        end else begin
          // A stray: an unknown TxnID, or another owner's forward
          int r;
          kh_txn_id_t t;

          r = $urandom_range(NUM_RN - 1);
          t = kh_txn_id_t'($urandom);
          for (int s = 0; s < SLOTS; s++) begin
            if (held[r][s] && owner[r][s] != n && $urandom_range(1) == 0) t = txn[r][s];
          end
          if (!outstanding(n, r, t)) begin
            dat_take[n]        = 1'b1;
            dat_flit[n].opcode = DAT_COMP_DATA;
            dat_flit[n].tgt_id = kh_node_id_t'(r);
            dat_flit[n].txn_id = t;
            expect_stray[n]    = 1'b1;
          end
        end
      end

      // RSP: a decline, or a Fwded response that ends nothing
      if ($urandom_range(99) < percent) begin
        for (int r = 0; r < NUM_RN; r++) begin
          for (int s = 0; s < SLOTS; s++) begin
            if (!rsp_take[n] && held[r][s] && owner[r][s] == n && born[r][s] < cycle &&
                !taken_dat[r][s] && !taken_rsp[r][s] && $urandom_range(2) == 0) begin
              rsp_take[n]        = 1'b1;
              rsp_flit[n].txn_id = snp_txn[r][s];
              if (fate[r][s] == FATE_RSP) begin
                rsp_flit[n].opcode = RSP_SNP_RESP;
                rsp_r[n]           = r;
                rsp_s[n]           = s;
                taken_rsp[r][s]    = 1;
              end else begin
                rsp_flit[n].opcode = RSP_SNP_RESP_FWDED;
              end
            end
          end
        end
      end
    end

    for (int r = 0; r < NUM_RN; r++) begin
      int leaving;

      leaving = 0;
      for (int n = 0; n < NUM_RNF; n++) begin
        if (snp_sent[n] && kh_is_fwd_snoop(snp_flit[n].opcode) && int'(snp_flit[n].fwd_nid) == r) begin
          leaving++;
        end
      end
      if (leaving > 1) shared_cycle++;
      if (held_count(r) > FWD_DEPTH / BEATS) deep_cycle++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Check and model update at each edge
  // ---------------------------------------------------------------------------

  task automatic check_and_update();
    for (int n = 0; n < NUM_RNF; n++) begin
      if (dat_take[n] && (dat_flit[n].opcode == DAT_COMP_DATA)) begin
        checks++;
        if (dat_stray[n] != expect_stray[n]) begin
          fails++;
          $display("FAIL: cycle %0d owner %0d CompData to %0d txn %0d stray %0b, expected %0b",
                   cycle, n, dat_flit[n].tgt_id, dat_flit[n].txn_id, dat_stray[n],
                   expect_stray[n]);
        end
        if (expect_stray[n]) strays++;
      end else if (dat_take[n] || dat_stray[n]) begin
        checks++;
        if (dat_stray[n]) begin
          fails++;
          $display("FAIL: cycle %0d owner %0d opcode %0d called stray", cycle, n,
                   dat_flit[n].opcode);
        end
      end
    end

    @(posedge i_clk);

    for (int n = 0; n < NUM_RNF; n++) begin
      if (dat_r[n] >= 0) begin
        int r;
        int s;

        r = dat_r[n];
        s = dat_s[n];
        if (dat_data[n]) begin
          beats[r][s]++;
          if (beats[r][s] == BEATS) begin
            held[r][s] = 1'b0;
            done_fwd++;
          end
        end else begin
          held[r][s] = 1'b0;
          declined_dat++;
        end
      end
      if (rsp_r[n] >= 0) begin
        held[rsp_r[n]][rsp_s[n]] = 1'b0;
        declined_rsp++;
      end
    end

    for (int n = 0; n < NUM_RNF; n++) begin
      if (snp_sent[n] && kh_is_fwd_snoop(snp_flit[n].opcode)) begin
        int r;
        bit placed;

        r = int'(snp_flit[n].fwd_nid);
        placed = 1'b0;
        for (int s = 0; s < SLOTS; s++) begin
          if (!placed && !held[r][s]) begin
            placed        = 1'b1;
            held[r][s]    = 1'b1;
            owner[r][s]   = n;
            txn[r][s]     = snp_flit[n].fwd_txn_id;
            snp_txn[r][s] = snp_flit[n].txn_id;
            fate[r][s]    = $urandom_range(5) < 4 ? FATE_DATA : 1 + $urandom_range(1);
            beats[r][s]   = 0;
            born[r][s]    = cycle;
          end
        end
        if (!placed) begin
          fails++;
          $display("FAIL: cycle %0d forward from %0d to %0d finds no slot in the model", cycle, n, r);
        end
        sent_fwd++;
      end
    end
    cycle++;
  endtask

  // ---------------------------------------------------------------------------
  // Directed case: a third forward while two others wait for their last beat
  // ---------------------------------------------------------------------------

  task automatic quiet();
    snp_valid = '0;
    snp_sent  = '0;
    dat_take  = '0;
    rsp_take  = '0;
    for (int n = 0; n < NUM_RNF; n++) begin
      dat_flit[n]     = '0;
      rsp_flit[n]     = '0;
      expect_stray[n] = 1'b0;
      dat_data[n]     = 1'b0;
      dat_r[n]        = -1;
      rsp_r[n]        = -1;
    end
  endtask

  task automatic offer(input int n, input int r, input kh_txn_id_t t);
    snp_flit[n]            = '0;
    snp_flit[n].opcode     = SNP_UNIQUE_FWD;
    snp_flit[n].fwd_nid    = kh_node_id_t'(r);
    snp_flit[n].fwd_txn_id = t;
    snp_flit[n].txn_id     = next_snp_txn(n);
    snp_valid[n]           = 1'b1;
    snp_sent[n]            = 1'b1;
  endtask

  task automatic send_beat(input int n, input int r, input kh_txn_id_t t);
    for (int s = 0; s < SLOTS; s++) begin
      if (held[r][s] && owner[r][s] == n && txn[r][s] == t) begin
        fate[r][s]          = FATE_DATA;
        dat_take[n]         = 1'b1;
        dat_r[n]            = r;
        dat_s[n]            = s;
        dat_data[n]         = 1'b1;
        dat_flit[n].opcode  = DAT_COMP_DATA;
        dat_flit[n].tgt_id  = kh_node_id_t'(r);
        dat_flit[n].txn_id  = t;
        dat_flit[n].data_id = BEAT_W'(beats[r][s]);
      end
    end
  endtask

  // Inputs change only after the falling edge, clear of the rising one
  task automatic begin_cycle();
    @(negedge i_clk);
    quiet();
  endtask

  task automatic end_cycle();
    #0.5;
    check_and_update();
  endtask

  // Forwards A (owner 1) and B (owner 2) fill the four places of requester 0.
  // Their first beats return two places, so the tracker may send forward C
  // (owner 3) while A and B still wait for their last beats.
  task automatic third_forward();
    int fails_start;

    fails_start = fails;
    begin_cycle();
    offer(1, 0, 'h11);
    offer(2, 0, 'h22);
    end_cycle();
    for (int s = 0; s < SLOTS; s++) if (held[0][s]) fate[0][s] = FATE_DATA;
    begin_cycle();
    send_beat(1, 0, 'h11);
    send_beat(2, 0, 'h22);
    end_cycle();
    checks++;
    if (places(0) + BEATS > FWD_DEPTH) begin
      fails++;
      $display("FAIL: directed forward case leaves no place for a third forward");
    end
    begin_cycle();
    offer(3, 0, 'h33);
    end_cycle();
    for (int s = 0; s < SLOTS; s++) if (held[0][s] && owner[0][s] == 3) fate[0][s] = FATE_DATA;
    for (int beat = 0; beat < BEATS; beat++) begin
      begin_cycle();
      send_beat(3, 0, 'h33);
      end_cycle();
    end
    begin_cycle();
    send_beat(1, 0, 'h11);
    send_beat(2, 0, 'h22);
    end_cycle();
    begin_cycle();
    end_cycle();
    checks++;
    if (held_count(0) != 0) begin
      fails++;
      $display("FAIL: directed forward case leaves %0d forwards outstanding", held_count(0));
    end
    if (fails != fails_start) $display("FAIL: third forward behind two half-done forwards");
    else $display("third forward behind two half-done forwards: done");
  endtask

  task automatic run(input int cycles, input int percent, input bit new_forwards);
    for (int c = 0; c < cycles; c++) begin
      @(negedge i_clk);
      stimulate(percent, new_forwards);
      #0.5;
      check_and_update();
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fails        = 0;
    checks       = 0;
    cycle        = 0;
    sent_fwd     = 0;
    done_fwd     = 0;
    declined_rsp = 0;
    declined_dat = 0;
    strays       = 0;
    shared_cycle = 0;
    deep_cycle   = 0;
    snp_count    = '0;
    for (int r = 0; r < NUM_RN; r++) begin
      for (int s = 0; s < SLOTS; s++) held[r][s] = 1'b0;
    end
    snp_valid = '0;
    snp_sent = '0;
    dat_take = '0;
    rsp_take = '0;
    snp_flit = '0;
    dat_flit = '0;
    rsp_flit = '0;
    i_rst_n  = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;

    third_forward();

    // Busy traffic, light traffic, then a drain with strays only at the end
    run(CYCLES, 60, 1'b1);
    run(CYCLES, 10, 1'b1);
    run(CYCLES, 50, 1'b0);

    checks++;
    for (int r = 0; r < NUM_RN; r++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (held[r][s]) begin
          fails++;
          $display("FAIL: forward to %0d slot %0d never ended in the model", r, s);
        end
      end
    end
    checks++;
    if (done_fwd < 200 || declined_rsp < 20 || declined_dat < 20 || strays < 200 ||
        shared_cycle < 5 || deep_cycle < 20) begin
      fails++;
      $display("FAIL: too few cases: %0d forwards, %0d and %0d declines, %0d strays, %0d shared, %0d deep",
               done_fwd, declined_rsp, declined_dat, strays, shared_cycle, deep_cycle);
    end
    $display("forward unit testbench: %0d forwards sent, %0d completed, %0d declined, %0d strays",
             sent_fwd, done_fwd, declined_rsp + declined_dat, strays);
    $display("forward unit testbench: %0d checks, %0d failed", checks, fails);
    if (fails == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    if (fails != 0) $error("forward unit testbench failed");
    $finish;
  end

endmodule
