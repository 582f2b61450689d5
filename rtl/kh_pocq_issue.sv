// =============================================================================
// kh_pocq_issue.sv  Entry request arbiters for lookups, memory and responses
// =============================================================================

module kh_pocq_issue
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cg_en,

    input  logic        [ NUM_TRK-1:0] i_lkup_req,
    input  kh_sf_lkup_t [ NUM_TRK-1:0] i_lkup_pay,
    input  kh_line_t    [ NUM_TRK-1:0] i_line,
    output logic        [ NUM_TRK-1:0] o_lkup_gnt,
    output logic        [SF_BANKS-1:0] o_sf_lkup_valid,
    output kh_sf_lkup_t [SF_BANKS-1:0] o_sf_lkup,
    input  logic        [SF_BANKS-1:0] i_sf_lkup_ready,

    input  logic       [NUM_TRK-1:0] i_rd_req,
    input  kh_mem_rd_t [NUM_TRK-1:0] i_rd_pay,
    output logic       [NUM_TRK-1:0] o_rd_gnt,
    output logic                     o_mem_rd_valid,
    output kh_mem_rd_t               o_mem_rd,
    input  logic                     i_mem_rd_ready,

    input  logic        [NUM_TRK-1:0] i_dec_req,
    input  kh_mem_dec_t [NUM_TRK-1:0] i_dec_pay,
    output logic        [NUM_TRK-1:0] o_dec_gnt,
    output logic                      o_mem_dec_valid,
    output kh_mem_dec_t               o_mem_dec,

    input  logic       [NUM_CTX-1:0] i_wr_req,
    input  kh_mem_wr_t [NUM_CTX-1:0] i_wr_pay,
    output logic       [NUM_CTX-1:0] o_wr_gnt,
    output logic                     o_mem_wr_valid,
    output kh_mem_wr_t               o_mem_wr,
    input  logic                     i_mem_wr_ready,

    input  logic         [NUM_TRK-1:0] i_send_req,
    input  kh_buf_send_t [NUM_TRK-1:0] i_send_pay,
    output logic         [NUM_TRK-1:0] o_send_gnt,
    output logic                       o_buf_send_valid,
    output kh_buf_send_t               o_buf_send,
    input  logic                       i_buf_send_ready,
    input  logic         [ NUM_RN-1:0] i_buf_send_room,
    input  logic         [ NUM_RN-1:0] i_dat_room,
    input  logic         [ NUM_RN-1:0] i_amo_busy,

    input  logic        [NUM_TRK-1:0] i_amo_req,
    input  kh_amo_req_t [NUM_TRK-1:0] i_amo_pay,
    output logic        [NUM_TRK-1:0] o_amo_gnt,
    output logic                      o_amo_req_valid,
    output kh_amo_req_t               o_amo_req,
    input  logic                      i_amo_req_ready,

    input  logic         [NUM_TRK-1:0] i_excl_req,
    input  kh_excl_req_t [NUM_TRK-1:0] i_excl_pay,
    output logic         [NUM_TRK-1:0] o_excl_gnt,
    output logic         [NUM_TRK-1:0] o_excl_skip,
    output logic                       o_excl_req_valid,
    output kh_excl_req_t               o_excl_req,
    output logic                       o_excl_set,
    input  logic                       i_excl_any,

    input  logic         [NUM_TRK-1:0]           i_rsp_req,
    input  logic         [NUM_TRK-1:0][RN_W-1:0] i_rsp_port,
    input  kh_rsp_flit_t [NUM_TRK-1:0]           i_rsp_pay,
    output logic         [NUM_TRK-1:0]           o_rsp_gnt,
    output logic         [ NUM_RN-1:0]           o_rsp_valid,
    output kh_rsp_flit_t [ NUM_RN-1:0]           o_rsp_flit,
    input  logic         [ NUM_RN-1:0]           i_rsp_ready,

    output logic o_busy
);

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  logic gclk;

  kh_clkgate u_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  // ---------------------------------------------------------------------------
  // Two-level round robin
  // ---------------------------------------------------------------------------

  // The wide arbiters pick in groups of eight entries. Every group offers
  // its own candidate while the groups are ranked, so a payload select per
  // group runs beside the group pick and the wide select waits only for it.
  // Where any request lies at or above the pointer, the winning group holds
  // one, so a group with such a request offers the lowest of them and any
  // other group its lowest request. The grant and the next pointer are those
  // of one round-robin arbiter over all entries. The pointer is taken from
  // the requests rather than from the grant.
  localparam int PICK_GROUP  = 8;
  localparam int PICK_GROUPS = (NUM_CTX + PICK_GROUP - 1) / PICK_GROUP;
  localparam int PICK_SLOTS  = PICK_GROUPS * PICK_GROUP;

  typedef struct packed {
    logic [PICK_GROUPS-1:0]                 group;
    logic [PICK_GROUPS-1:0][PICK_GROUP-1:0] member;
    logic [PICK_SLOTS-1:0]                  above;
    logic [PICK_SLOTS-1:0]                  grant;
  } pick_t;

  function automatic logic [PICK_GROUP-1:0] below_in_group(input logic [PICK_GROUP-1:0] vec);
    logic [PICK_GROUP-1:0] below;
    below = vec << 1;
    for (int s = 1; s < PICK_GROUP; s = s * 2) below = below | (below << s);
    return below;
  endfunction

  function automatic logic [PICK_GROUPS-1:0] below_group(input logic [PICK_GROUPS-1:0] vec);
    logic [PICK_GROUPS-1:0] below;
    below = vec << 1;
    for (int s = 1; s < PICK_GROUPS; s = s * 2) below = below | (below << s);
    return below;
  endfunction

  function automatic pick_t rr_pick(input logic [PICK_SLOTS-1:0] req,
                                    input logic [PICK_SLOTS-1:0] mask);
    pick_t                                  pick;
    logic  [PICK_SLOTS-1:0]                 high;
    logic  [PICK_GROUPS-1:0]                any_req;
    logic  [PICK_GROUPS-1:0]                any_high;
    logic  [PICK_GROUPS-1:0]                source;
    logic  [PICK_GROUPS-1:0]                source_below;
    logic  [PICK_GROUPS-1:0][PICK_GROUP-1:0] member_below;

    high = req & mask;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      any_req[g]      = req[g*PICK_GROUP+:PICK_GROUP] != '0;
      any_high[g]     = high[g*PICK_GROUP+:PICK_GROUP] != '0;
      member_below[g] = any_high[g] ? below_in_group(high[g*PICK_GROUP+:PICK_GROUP]) :
                                      below_in_group(req[g*PICK_GROUP+:PICK_GROUP]);
      pick.member[g]  = (any_high[g] ? high[g*PICK_GROUP+:PICK_GROUP] :
                                       req[g*PICK_GROUP+:PICK_GROUP]) & ~member_below[g];
    end

    source       = (any_high != '0) ? any_high : any_req;
    source_below = below_group(source);
    pick.group   = source & ~source_below;

    for (int g = 0; g < PICK_GROUPS; g++) begin
      for (int k = 0; k < PICK_GROUP; k++) begin
        pick.above[g*PICK_GROUP+k] = source_below[g] || (pick.group[g] && member_below[g][k]);
        pick.grant[g*PICK_GROUP+k] = pick.group[g] && pick.member[g][k];
      end
    end
    return pick;
  endfunction

  // ---------------------------------------------------------------------------
  // Requester ports
  // ---------------------------------------------------------------------------

  // Port numbers past the last RN never occur. Their entries repeat ports 8
  // to 11, which keeps a select by port as short as that of twelve entries.
  function automatic logic [2**RN_W-1:0] pad_ports(input logic [NUM_RN-1:0] per_port);
    return {per_port[NUM_RN-1-:(2**RN_W-NUM_RN)], per_port};
  endfunction

  // ---------------------------------------------------------------------------
  // Snoop filter lookups
  // ---------------------------------------------------------------------------

  logic [SF_BANKS-1:0][NUM_TRK-1:0] lkup_bank_gnt;

  for (genvar b = 0; b < SF_BANKS; b++) begin : g_lkup
    logic [NUM_TRK-1:0] bank_req;
    logic [  TRK_W-1:0] bank_idx;

    always_comb begin
      for (int i = 0; i < NUM_TRK; i++) begin
        bank_req[i] = i_lkup_req[i] && kh_sf_bank(i_line[i]) == SF_BANK_W'(b);
      end
    end

    kh_pocq_arb #(
        .N(NUM_TRK)
    ) u_arb (
        .i_clk    (gclk),
        .i_rst_n  (i_rst_n),
        .i_req    (bank_req),
        .i_first  ('0),
        .i_ready  (i_sf_lkup_ready[b]),
        .o_valid  (o_sf_lkup_valid[b]),
        .o_gnt    (lkup_bank_gnt[b]),
        .o_gnt_idx(bank_idx),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_held   ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    // One-hot select on the grant, which keeps the index encoder off the path
    always_comb begin
      o_sf_lkup[b] = '0;
      for (int i = 0; i < NUM_TRK; i++) begin
        if (lkup_bank_gnt[b][i]) o_sf_lkup[b] = o_sf_lkup[b] | i_lkup_pay[i];
      end
    end

`ifndef SYNTHESIS
    a_lkup_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sf_lkup_valid[b] |-> (o_sf_lkup[b] == i_lkup_pay[bank_idx]));
`endif
  end

  always_comb begin
    o_lkup_gnt = '0;
    for (int b = 0; b < SF_BANKS; b++) begin
      if (i_sf_lkup_ready[b]) o_lkup_gnt = o_lkup_gnt | lkup_bank_gnt[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Memory requests
  // ---------------------------------------------------------------------------

  logic [NUM_TRK-1:0] rd_arb_gnt;
  logic [  TRK_W-1:0] rd_idx;
  logic [NUM_TRK-1:0] rd_ok;
  logic [NUM_CTX-1:0] wr_ok;
  logic [NUM_TRK-1:0] dec_arb_gnt;
  logic [NUM_CTX-1:0] wr_arb_gnt;
  logic               dec_any;
  logic               wr_load;
  logic               wr_any;
  logic               wr_valid_r;
  kh_mem_wr_t         wr_r;
  kh_mem_wr_t         wr_pick;

  // A decided read waits while its requester has no DAT room, and a far
  // atomic that returns data waits while its requester already has one
  // between this arbiter and the SN-F. Each mask selects a registered
  // per-port flag by the entry's own port and mode, which are registers
  // too, so it settles early and adds one AND gate ahead of the arbiter.
  logic [2**RN_W-1:0] dat_room;
  logic [2**RN_W-1:0] amo_free;
  logic [ NUM_RN-1:0] amo_pick_r;
  logic [ NUM_RN-1:0] amo_pick_nxt;
  logic [NUM_TRK-1:0] rd_held;

  assign dat_room = pad_ports(i_dat_room);
  assign amo_free = pad_ports(~(i_amo_busy | amo_pick_r));

  // A read held at the arbiter's output keeps its request
  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      rd_ok[i] = i_rd_req[i] &&
                 ((i_rd_pay[i].mode != RD_DMT) || dat_room[i_rd_pay[i].port] || rd_held[i]);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      wr_ok[c] = i_wr_req[c] && (!kh_mem_wr_amo_data(i_wr_pay[c]) || amo_free[i_wr_pay[c].port]);
    end
  end

  // The memory requester's busy flag covers a pick from the second cycle
  // after it, so the pick itself stands in for it in the first
  assign amo_pick_nxt = (wr_any && kh_mem_wr_amo_data(wr_pick)) ? (NUM_RN'(1) << wr_pick.port) : '0;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) amo_pick_r <= '0;
    else amo_pick_r <= amo_pick_nxt;
  end

  kh_pocq_arb #(
      .N(NUM_TRK)
  ) u_rd_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (rd_ok),
      .i_first  ('0),
      .i_ready  (i_mem_rd_ready),
      .o_valid  (o_mem_rd_valid),
      .o_gnt    (rd_arb_gnt),
      .o_gnt_idx(rd_idx),
      .o_held   (rd_held)
  );

  always_comb begin
    o_mem_rd = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (rd_arb_gnt[i]) o_mem_rd = o_mem_rd | i_rd_pay[i];
    end
  end

  assign o_rd_gnt = i_mem_rd_ready ? rd_arb_gnt : '0;

  // Decisions leave from a register. A decision is never needed before the
  // first SN-F beat, which is many cycles away.
  logic        [    NUM_TRK-1:0] dec_mask_r;
  pick_t                         dec_pick;
  kh_mem_dec_t [PICK_GROUPS-1:0] dec_group_pay;
  kh_mem_dec_t                   dec_sel;
  logic                          dec_valid_r;
  kh_mem_dec_t                   dec_r;

  assign dec_any  = i_dec_req != '0;
  assign dec_pick = rr_pick(PICK_SLOTS'(i_dec_req), PICK_SLOTS'(dec_mask_r));

  always_comb begin
    dec_sel = '0;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      dec_group_pay[g] = '0;
      for (int k = 0; k < PICK_GROUP; k++) begin
        if (g * PICK_GROUP + k < NUM_TRK && dec_pick.member[g][k]) begin
          dec_group_pay[g] = dec_group_pay[g] | i_dec_pay[g*PICK_GROUP+k];
        end
      end
      if (dec_pick.group[g]) dec_sel = dec_sel | dec_group_pay[g];
    end
  end

  assign dec_arb_gnt = dec_pick.grant[NUM_TRK-1:0];

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
      dec_mask_r  <= '1;
    end else begin
      dec_valid_r <= dec_any;
      if (dec_any) dec_mask_r <= dec_pick.above[NUM_TRK-1:0];
    end
  end

  always_ff @(posedge gclk) begin
    if (dec_any) dec_r <= dec_sel;
  end

  assign o_mem_dec_valid = dec_valid_r;
  assign o_mem_dec       = dec_r;
  assign o_dec_gnt       = dec_arb_gnt;

  // Writes leave from a register, which the arbiter refills in the cycle it
  // empties. The ready comes late from the memory requester, so it only
  // takes the grant and moves the pointer.
  logic       [    NUM_CTX-1:0] wr_mask_r;
  pick_t                        wr_arb_pick;
  kh_mem_wr_t [PICK_GROUPS-1:0] wr_group_pay;

  assign wr_load     = !wr_valid_r || i_mem_wr_ready;
  assign wr_any      = wr_load && (wr_ok != '0);
  assign wr_arb_pick = rr_pick(PICK_SLOTS'(wr_ok), PICK_SLOTS'(wr_mask_r));

  always_comb begin
    wr_pick = '0;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      wr_group_pay[g] = '0;
      for (int k = 0; k < PICK_GROUP; k++) begin
        if (g * PICK_GROUP + k < NUM_CTX && wr_arb_pick.member[g][k]) begin
          wr_group_pay[g] = wr_group_pay[g] | i_wr_pay[g*PICK_GROUP+k];
        end
      end
      if (wr_arb_pick.group[g]) wr_pick = wr_pick | wr_group_pay[g];
    end
  end

  assign wr_arb_gnt = wr_load ? wr_arb_pick.grant[NUM_CTX-1:0] : '0;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_mask_r  <= '1;
    end else if (wr_load) begin
      wr_valid_r <= wr_any;
      if (wr_ok != '0) wr_mask_r <= wr_arb_pick.above[NUM_CTX-1:0];
    end
  end

  always_ff @(posedge gclk) begin
    if (wr_any) wr_r <= wr_pick;
  end

  assign o_mem_wr_valid = wr_valid_r;
  assign o_mem_wr       = wr_r;
  assign o_wr_gnt       = wr_arb_gnt;

  // ---------------------------------------------------------------------------
  // Line buffer reads
  // ---------------------------------------------------------------------------

  // A send is granted only while its requester's queue in the line buffers
  // has room for a whole line, so a requester that holds back its DAT
  // credits delays only its own sends. The send in the output register is
  // not yet counted in that room, so its port waits until it has left.
  logic [NUM_TRK-1:0] send_arb_gnt;
  logic [NUM_TRK-1:0] send_ok;
  logic [2**RN_W-1:0] send_room;
  logic               send_load;
  logic               send_any;
  logic               send_take;
  logic               send_valid_r;
  kh_buf_send_t       send_r;
  kh_buf_send_t       send_pick;
  logic [ NUM_RN-1:0] send_port_r;

  assign send_load = !send_valid_r || i_buf_send_ready;

  assign send_room = pad_ports(i_buf_send_room & ~send_port_r);

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      send_ok[i] = i_send_req[i] && send_room[i_send_pay[i].port];
    end
  end

  // The ready comes late from the line buffers, so it is kept out of the
  // requests. It only advances the pointer and takes the grant.
  logic         [    NUM_TRK-1:0] send_mask_r;
  pick_t                          send_arb_pick;
  kh_buf_send_t [PICK_GROUPS-1:0] send_group_pay;

  assign send_arb_pick = rr_pick(PICK_SLOTS'(send_ok), PICK_SLOTS'(send_mask_r));
  assign send_any      = send_ok != '0;
  assign send_take     = send_any && send_load;

  always_comb begin
    send_pick = '0;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      send_group_pay[g] = '0;
      for (int k = 0; k < PICK_GROUP; k++) begin
        if (g * PICK_GROUP + k < NUM_TRK && send_arb_pick.member[g][k]) begin
          send_group_pay[g] = send_group_pay[g] | i_send_pay[g*PICK_GROUP+k];
        end
      end
      if (send_arb_pick.group[g]) send_pick = send_pick | send_group_pay[g];
    end
  end

  assign send_arb_gnt = send_arb_pick.grant[NUM_TRK-1:0];

  always_ff @(posedge gclk) begin
    if (!i_rst_n) send_mask_r <= '1;
    else if (send_take) send_mask_r <= send_arb_pick.above[NUM_TRK-1:0];
  end

  // The port of the registered send, one-hot, for the room check
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      send_valid_r <= 1'b0;
      send_port_r  <= '0;
    end else if (send_load) begin
      send_valid_r <= send_any;
      send_port_r  <= send_any ? (NUM_RN'(1) << send_pick.port) : '0;
    end
  end

  always_ff @(posedge gclk) begin
    if (send_take) send_r <= send_pick;
  end

  assign o_buf_send_valid = send_valid_r;
  assign o_buf_send       = send_r;
  assign o_send_gnt       = send_load ? send_arb_gnt : '0;

  assign o_busy = dec_valid_r || wr_valid_r || send_valid_r;

  // ---------------------------------------------------------------------------
  // Atomic unit requests
  // ---------------------------------------------------------------------------

  // A grant that the atomic unit does not take is held by keeping only its
  // own request for the next pick, which a one-hot request wins whatever the
  // pointer. The hold then costs one AND gate ahead of the arbiter instead of
  // a select behind the grant.
  logic        [    NUM_TRK-1:0] amo_arb_req;
  logic        [    NUM_TRK-1:0] amo_arb_gnt;
  logic        [    NUM_TRK-1:0] amo_mask_r;
  logic        [    NUM_TRK-1:0] amo_keep_r;
  logic        [    NUM_TRK-1:0] amo_keep_nxt;
  logic                          amo_hold_r;
  logic                          amo_hold_nxt;
  pick_t                         amo_arb_pick;
  kh_amo_req_t [PICK_GROUPS-1:0] amo_group_pay;

  assign amo_arb_req     = i_amo_req & amo_keep_r;
  assign amo_arb_pick    = rr_pick(PICK_SLOTS'(amo_arb_req), PICK_SLOTS'(amo_mask_r));
  assign o_amo_req_valid = i_amo_req != '0;

  always_comb begin
    o_amo_req = '0;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      amo_group_pay[g] = '0;
      for (int k = 0; k < PICK_GROUP; k++) begin
        if (g * PICK_GROUP + k < NUM_TRK && amo_arb_pick.member[g][k]) begin
          amo_group_pay[g] = amo_group_pay[g] | i_amo_pay[g*PICK_GROUP+k];
        end
      end
      if (amo_arb_pick.group[g]) o_amo_req = o_amo_req | amo_group_pay[g];
    end
  end

  assign amo_arb_gnt = amo_arb_pick.grant[NUM_TRK-1:0];

  // Pointer moves when a pick is first offered
  assign amo_hold_nxt = o_amo_req_valid && !i_amo_req_ready;
  assign amo_keep_nxt = amo_hold_nxt ? amo_arb_gnt : '1;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      amo_mask_r <= '1;
      amo_keep_r <= '1;
      amo_hold_r <= 1'b0;
    end else begin
      if (o_amo_req_valid && !amo_hold_r) amo_mask_r <= amo_arb_pick.above[NUM_TRK-1:0];
      amo_keep_r <= amo_keep_nxt;
      amo_hold_r <= amo_hold_nxt;
    end
  end

  assign o_amo_gnt = i_amo_req_ready ? amo_arb_gnt : '0;

  // ---------------------------------------------------------------------------
  // Exclusive monitor requests
  // ---------------------------------------------------------------------------

  // With no monitor set a clear has nothing to do, so it finishes at once
  // and the monitor sees no traffic
  logic         [    NUM_TRK-1:0] excl_arb_req;
  logic         [    NUM_TRK-1:0] excl_is_set;
  logic         [    NUM_TRK-1:0] excl_mask_r;
  pick_t                          excl_pick;
  kh_excl_req_t [PICK_GROUPS-1:0] excl_group_pay;
  logic         [PICK_GROUPS-1:0] excl_group_set;

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      o_excl_skip[i] = i_excl_req[i] && (i_excl_pay[i].op == EXCL_CLEAR) && !i_excl_any;
      excl_is_set[i] = i_excl_pay[i].op == EXCL_SET;
    end
  end

  assign excl_arb_req     = i_excl_req & ~o_excl_skip;
  assign excl_pick        = rr_pick(PICK_SLOTS'(excl_arb_req), PICK_SLOTS'(excl_mask_r));
  assign o_excl_req_valid = excl_arb_req != '0;

  // The set flag is decoded per entry beside the arbiter, for the monitor's
  // any flag, which cannot wait for the payload select
  always_comb begin
    o_excl_req = '0;
    o_excl_set = 1'b0;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      excl_group_pay[g] = '0;
      excl_group_set[g] = 1'b0;
      for (int k = 0; k < PICK_GROUP; k++) begin
        if (g * PICK_GROUP + k < NUM_TRK && excl_pick.member[g][k]) begin
          excl_group_pay[g] = excl_group_pay[g] | i_excl_pay[g*PICK_GROUP+k];
          excl_group_set[g] = excl_group_set[g] | excl_is_set[g*PICK_GROUP+k];
        end
      end
      if (excl_pick.group[g]) begin
        o_excl_req = o_excl_req | excl_group_pay[g];
        o_excl_set = o_excl_set | excl_group_set[g];
      end
    end
  end

  assign o_excl_gnt = excl_pick.grant[NUM_TRK-1:0];

  always_ff @(posedge gclk) begin
    if (!i_rst_n) excl_mask_r <= '1;
    else if (excl_arb_req != '0) excl_mask_r <= excl_pick.above[NUM_TRK-1:0];
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  logic [NUM_RN-1:0][NUM_TRK-1:0] rsp_port_gnt;

  for (genvar p = 0; p < NUM_RN; p++) begin : g_rsp
    logic [NUM_TRK-1:0] port_req;
    logic [  TRK_W-1:0] port_idx;

    always_comb begin
      for (int i = 0; i < NUM_TRK; i++) begin
        port_req[i] = i_rsp_req[i] && i_rsp_port[i] == RN_W'(p);
      end
    end

    kh_pocq_arb #(
        .N(NUM_TRK)
    ) u_arb (
        .i_clk    (gclk),
        .i_rst_n  (i_rst_n),
        .i_req    (port_req),
        .i_first  ('0),
        .i_ready  (i_rsp_ready[p]),
        .o_valid  (o_rsp_valid[p]),
        .o_gnt    (rsp_port_gnt[p]),
        .o_gnt_idx(port_idx),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_held   ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    always_comb begin
      o_rsp_flit[p] = '0;
      for (int i = 0; i < NUM_TRK; i++) begin
        if (rsp_port_gnt[p][i]) o_rsp_flit[p] = o_rsp_flit[p] | i_rsp_pay[i];
      end
    end

`ifndef SYNTHESIS
    a_rsp_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid[p] |-> (o_rsp_flit[p] == i_rsp_pay[port_idx]));
`endif
  end

  always_comb begin
    o_rsp_gnt = '0;
    for (int p = 0; p < NUM_RN; p++) begin
      if (i_rsp_ready[p]) o_rsp_gnt = o_rsp_gnt | rsp_port_gnt[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The two-level picks grant as one round-robin arbiter over all entries
  logic               excl_ref_valid;
  logic [NUM_TRK-1:0] excl_ref_gnt;
  logic [  TRK_W-1:0] excl_ref_idx;
  logic               dec_ref_valid;
  logic [NUM_TRK-1:0] dec_ref_gnt;
  logic [  TRK_W-1:0] dec_ref_idx;
  logic               wr_ref_valid;
  logic [NUM_CTX-1:0] wr_ref_gnt;
  logic [  CTX_W-1:0] wr_ref_idx;
  logic [NUM_TRK-1:0] send_ref_gnt;
  logic [  TRK_W-1:0] send_idx;

  kh_pocq_arb #(
      .N   (NUM_TRK),
      .HOLD(1'b0)
  ) u_dec_ref (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_dec_req),
      .i_first  ('0),
      .i_ready  (1'b1),
      .o_valid  (dec_ref_valid),
      .o_gnt    (dec_ref_gnt),
      .o_gnt_idx(dec_ref_idx),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_held   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  kh_pocq_arb #(
      .N   (NUM_CTX),
      .HOLD(1'b0)
  ) u_wr_ref (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (wr_load ? wr_ok : '0),
      .i_first  ('0),
      .i_ready  (1'b1),
      .o_valid  (wr_ref_valid),
      .o_gnt    (wr_ref_gnt),
      .o_gnt_idx(wr_ref_idx),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_held   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  kh_rr_arb #(
      .N(NUM_TRK)
  ) u_send_ref (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (send_ok),
      .i_advance(send_load),
      .o_gnt    (send_ref_gnt),
      .o_gnt_idx(send_idx)
  );

  a_dec_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dec_any == dec_ref_valid) && (dec_arb_gnt == dec_ref_gnt) &&
    (!dec_any || (dec_sel == i_dec_pay[dec_ref_idx])))
  else $error("memory decision grant differs from the round-robin order");
  a_wr_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_any == wr_ref_valid) && (wr_arb_gnt == wr_ref_gnt))
  else $error("memory write grant differs from the round-robin order");
  a_send_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (send_arb_gnt == send_ref_gnt) && (send_mask_r == u_send_ref.mask_r))
  else $error("line buffer send grant differs from the round-robin order");

  logic               amo_ref_valid;
  logic [NUM_TRK-1:0] amo_ref_gnt;
  logic [  TRK_W-1:0] amo_ref_idx;

  kh_pocq_arb #(
      .N(NUM_TRK)
  ) u_amo_ref (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_amo_req),
      .i_first  ('0),
      .i_ready  (i_amo_req_ready),
      .o_valid  (amo_ref_valid),
      .o_gnt    (amo_ref_gnt),
      .o_gnt_idx(amo_ref_idx),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_held   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  a_amo_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_amo_req_valid == amo_ref_valid) && (amo_arb_gnt == (amo_ref_valid ? amo_ref_gnt : '0)) &&
    (amo_mask_r == u_amo_ref.mask_r) && (amo_hold_r == u_amo_ref.hold_r))
  else $error("atomic request grant differs from the held round-robin order");
  a_amo_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_amo_req_valid |-> (o_amo_req == i_amo_pay[amo_ref_idx]));
  a_amo_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    amo_keep_r == (amo_hold_r ? amo_ref_gnt : '1));
  a_amo_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_amo_req_valid && !i_amo_req_ready) |=> (o_amo_req_valid && $stable(
      o_amo_req
  )));

  kh_pocq_arb #(
      .N   (NUM_TRK),
      .HOLD(1'b0)
  ) u_excl_ref (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (excl_arb_req),
      .i_first  ('0),
      .i_ready  (1'b1),
      .o_valid  (excl_ref_valid),
      .o_gnt    (excl_ref_gnt),
      .o_gnt_idx(excl_ref_idx),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_held   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  a_excl_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_excl_req_valid == excl_ref_valid) && (o_excl_gnt == excl_ref_gnt))
  else $error("monitor request grant differs from the round-robin order");
  a_excl_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_excl_req_valid |-> (o_excl_req == i_excl_pay[excl_ref_idx]));
  a_excl_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_excl_set == (o_excl_req_valid && (o_excl_req.op == EXCL_SET)));

  for (genvar b = 0; b < SF_BANKS; b++) begin : g_hold_assert
    a_lkup_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sf_lkup_valid[b] && !i_sf_lkup_ready[b]) |=> (o_sf_lkup_valid[b] && $stable(
        o_sf_lkup[b]
    )));
  end
  a_rd_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_rd_valid |-> (o_mem_rd == i_rd_pay[rd_idx]));
  a_wr_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_any |-> (wr_pick == i_wr_pay[wr_ref_idx]));
  a_send_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_any |-> i_buf_send_room[i_send_pay[send_idx].port] &&
    (send_pick == i_send_pay[send_idx]));
  a_send_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_port_r == (send_valid_r ? (NUM_RN'(1) << send_r.port) : '0));
  a_rd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mem_rd_valid && !i_mem_rd_ready) |=> (o_mem_rd_valid && $stable(
      o_mem_rd
  )));
  a_wr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mem_wr_valid && !i_mem_wr_ready) |=> (o_mem_wr_valid && $stable(
      o_mem_wr
  )));
  a_send_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_buf_send_valid && !i_buf_send_ready) |=> (o_buf_send_valid && $stable(
      o_buf_send
  )));
  for (genvar p = 0; p < NUM_RN; p++) begin : g_rsp_assert
    a_rsp_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rsp_valid[p] && !i_rsp_ready[p]) |=> (o_rsp_valid[p] && $stable(
        o_rsp_flit[p]
    )));
  end
  // Round robin per bank: while a lookup waits, every other entry of its bank
  // is granted at most once
  logic [TRK_W-1:0] lkup_passed_r[NUM_TRK];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (!i_rst_n || !i_lkup_req[i] || o_lkup_gnt[i]) begin
        lkup_passed_r[i] <= '0;
      end else if (i_sf_lkup_ready[kh_sf_bank(i_line[i])]) begin
        lkup_passed_r[i] <= lkup_passed_r[i] + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < NUM_TRK; i++) begin : g_lkup_assert
    a_lkup_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lkup_req[i] && !o_lkup_gnt[i] && i_sf_lkup_ready[kh_sf_bank(i_line[i])]) |->
        (lkup_passed_r[i] != TRK_W'(NUM_TRK - 1)));
  end

  // An arbiter moves only with a request, and an output register only while
  // it or its arbiter is valid
  a_cg_hold_arb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (((i_lkup_req | i_rd_req | i_dec_req | i_send_req | i_amo_req | i_excl_req | i_rsp_req) !=
      '0) || (i_wr_req != '0)) |-> i_cg_en)
  else $error("tracker request arbiters move with their clock enable low");
  a_cg_hold_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dec_valid_r || wr_valid_r || send_valid_r) |-> i_cg_en)
  else $error("tracker output registers change with their clock enable low");
  a_cg_hold_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((amo_pick_nxt != amo_pick_r) || (amo_keep_nxt != amo_keep_r) ||
     (amo_hold_nxt != amo_hold_r)) |-> i_cg_en)
  else $error("issue mask registers change with their clock enable low");

  // Issue masks
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_wr_assert
    // The write mask takes a write marked atomic with any opcode but
    // AtomicLoad, AtomicSwap and AtomicCompare for an AtomicStore
    a_wr_atomic_opcode :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_req[c] && i_wr_pay[c].atomic) |-> kh_is_atomic(i_wr_pay[c].opcode))
    else $error("atomic memory write of context %0d without an atomic opcode", c);
  end
  a_rd_dmt_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mem_rd_valid && (o_mem_rd.mode == RD_DMT)) |->
      (i_dat_room[o_mem_rd.port] || ((rd_held & rd_arb_gnt) != '0)))
  else $error("decided read offered without its requester's DAT room");

  // Far atomics that return data, per requester, counted from the pick until
  // the memory requester's busy flag falls
  logic [NUM_RN-1:0][1:0] amo_count_r;
  logic [NUM_RN-1:0]      amo_busy_q;
  logic [NUM_RN-1:0]      amo_busy_fall;

  assign amo_busy_fall = amo_busy_q & ~i_amo_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      amo_count_r <= '0;
      amo_busy_q  <= '0;
    end else begin
      amo_busy_q <= i_amo_busy;
      for (int p = 0; p < NUM_RN; p++) begin
        amo_count_r[p] <= amo_count_r[p] + 2'(amo_pick_nxt[p]) - 2'(amo_busy_fall[p]);
      end
    end
  end

  for (genvar p = 0; p < NUM_RN; p++) begin : g_amo_assert
    a_amo_one_per_requester :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) amo_count_r[p] <= 2'd1)
    else $error("two far atomics that return data of requester %0d are past the arbiter", p);
    a_amo_busy_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      amo_busy_fall[p] |-> (amo_count_r[p] != '0))
    else $error("busy flag of requester %0d fell with no far atomic picked", p);
  end
`endif

endmodule
