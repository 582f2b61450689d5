// =============================================================================
// kh_mem_drain.sv  Read beat parking, drain and output stage
// =============================================================================

module kh_mem_drain
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_gclk,
    input logic i_cg_en,
    input logic i_rst_n,

    // Beat taken from the SN-F
    input logic         i_dat_taken,
    input logic         i_dat_first,
    input logic         i_dat_deliver,
    input kh_dat_flit_t i_dat_flit,

    // Slot table
    input  logic         [SN_SLOTS-1:0]           i_slot_to_buf,
    input  logic         [SN_SLOTS-1:0][RN_W-1:0] i_slot_rn,
    input  logic         [SN_SLOTS-1:0]           i_slot_complete,
    output logic         [  SLOT_W-1:0]           o_out_slot,
    input  kh_ctx_t                               i_out_ctx,
    input  kh_txn_id_t                            i_out_txn,
    input  kh_resp_t                              i_out_resp,
    input  kh_resp_err_e                          i_out_snp_err,
    input  logic                                  i_out_amo,
    output logic                                  o_out_last_load,
    output logic         [SN_SLOTS-1:0]           o_slot_parked,

    // Lines of a starved requester, and their reclaim
    output logic         [SN_SLOTS-1:0]           o_slot_stuck,
    input  logic         [SN_SLOTS-1:0]           i_slot_flush,

    // Last beat of a read sent
    output logic         o_done,
    output kh_ctx_t      o_done_ctx,
    output logic         o_done_amo,
    output kh_resp_err_e o_done_err,

    // Read data out
    output logic          o_rn_dat_valid,
    output kh_dat_flit_t  o_rn_dat_flit,
    input  kh_dmt_count_t i_rn_dat_count,
    output logic          o_buf_wr_valid,
    output kh_dat_flit_t  o_buf_wr_flit,
    input  logic          i_buf_wr_ready,

    output logic o_busy
);

  typedef logic [SLOT_W-1:0] slot_t;

  // Requesters that own any of the slots in a set
  function automatic logic [NUM_RN-1:0] rn_of_slots(input logic [SN_SLOTS-1:0] slots,
                                                    input logic [SN_SLOTS-1:0][RN_W-1:0] slot_rn);
    logic [NUM_RN-1:0] rns;
    rns = '0;
    for (int s = 0; s < SN_SLOTS; s++) begin
      for (int n = 0; n < NUM_RN; n++) rns[n] = rns[n] || (slots[s] && (slot_rn[s] == RN_W'(n)));
    end
    return rns;
  endfunction

  // Routing fields of the SN-F beat are not used
  /* verilator lint_off UNUSEDSIGNAL */
  kh_dat_flit_t dat;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t        dat_slot;
  logic         dat_to_buf;

  assign dat        = i_dat_flit;
  assign dat_slot   = dat.txn_id[SLOT_W-1:0];
  assign dat_to_buf = i_slot_to_buf[dat_slot];

  // ---------------------------------------------------------------------------
  // Parked beat state
  // ---------------------------------------------------------------------------

  logic         [   BEATS-1:0] parked_r       [SN_SLOTS];
  logic         [  BEAT_W-1:0] first_id_r     [SN_SLOTS];
  kh_resp_err_e                err_r          [SN_SLOTS];
  kh_resp_err_e                beat_err_r     [SN_SLOTS] [BEATS];
  logic         [POISON_W-1:0] beat_poison_r  [SN_SLOTS] [BEATS];

  // ---------------------------------------------------------------------------
  // Requester room
  // ---------------------------------------------------------------------------

  logic                        out_valid_r;
  logic                        out_to_buf_r;
  logic         [    RN_W-1:0] out_rn_r;
  logic                        drain_valid_r;
  logic                        drain_to_buf_r;
  logic         [    RN_W-1:0] drain_rn_r;
  logic         [  NUM_RN-1:0] rn_room_r;
  logic         [  NUM_RN-1:0] rn_room_nxt;
  logic         [ 2**RN_W-1:0] rn_room;
  logic         [  NUM_RN-1:0] rn_line_r;
  logic         [  NUM_RN-1:0] rn_line_nxt;
  logic         [ 2**RN_W-1:0] rn_line;
  logic         [  NUM_RN-1:0] rn_half_r;
  logic         [  NUM_RN-1:0] rn_new;
  logic         [  NUM_RN-1:0] rn_new_second;
  logic                        room_cg_en;
  logic                        room_gclk;

  // The room of an RN port is registered, from its FIFO count and the beats
  // picked for it up to the last cycle. A beat the FIFO sent in that cycle is
  // counted a cycle late, which only delays the next beat, so a beat sent to
  // the egress is still always accepted. Port numbers past the last RN have
  // no room.
  // The held beats are summed from registers and the FIFO count, and both
  // outcomes of the pick are compared ahead of it. A beat picked in this
  // cycle comes last through the arbiter, so it only chooses between them.
  // The first beat of a line also needs its requester to have no line half
  // sent on the port, which a beat picked in this cycle sets or clears.
  logic [NUM_RN-1:0] rn_held_below;
  logic [NUM_RN-1:0] rn_held_spare;

  always_comb begin
    for (int n = 0; n < NUM_RN; n++) begin
      logic [31:0] held;
      held = 32'(i_rn_dat_count[n])
           + 32'(out_valid_r && !out_to_buf_r && (out_rn_r == RN_W'(n)))
           + 32'(drain_valid_r && !drain_to_buf_r && (drain_rn_r == RN_W'(n)));
      rn_held_below[n] = held < DMT_DEPTH;
      rn_held_spare[n] = (held + 32'd1) < DMT_DEPTH;
      rn_room_nxt[n]   = rn_new[n] ? rn_held_spare[n] : rn_held_below[n];
      rn_line_nxt[n]   = rn_new[n] ? (rn_new_second[n] && rn_held_spare[n])
                                   : (rn_held_below[n] && !rn_half_r[n]);
    end
  end

  // The FIFOs drain while the port's gate is shut, so the room has a gate of
  // its own that also opens while any room is low. The room for a first beat
  // is low whenever the room for a beat is, so its term covers both. With the
  // port idle no beat is pushed, the counts only fall, and a room that is high
  // stays high. A starve count is above zero only while a beat is parked, or
  // in the drain stage in the cycle after, and the port's enable is high then.
  assign room_cg_en = i_cg_en || (rn_line_r != '1);

  kh_clkgate u_room_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (room_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (room_gclk)
  );

  always_ff @(posedge room_gclk) begin
    if (!i_rst_n) begin
      rn_room_r <= '1;
      rn_line_r <= '1;
    end else begin
      rn_room_r <= rn_room_nxt;
      rn_line_r <= rn_line_nxt;
    end
  end

  assign rn_room = (2 ** RN_W)'(rn_room_r);
  assign rn_line = (2 ** RN_W)'(rn_line_r);

  // A beat passing straight through sees the exact room, which counts a beat
  // the FIFO sent in the last cycle. Nothing is in the drain stage then.
  logic [2**RN_W-1:0] rn_room_now;
  logic [2**RN_W-1:0] rn_line_now;

  always_comb begin
    rn_room_now = '0;
    rn_line_now = '0;
    for (int n = 0; n < NUM_RN; n++) begin
      logic [31:0] held;
      held = 32'(i_rn_dat_count[n])
           + 32'(out_valid_r && !out_to_buf_r && (out_rn_r == RN_W'(n)));
      rn_room_now[n] = held < DMT_DEPTH;
      rn_line_now[n] = rn_room_now[n] && !rn_half_r[n];
    end
  end

  // ---------------------------------------------------------------------------
  // Parking and drain
  // ---------------------------------------------------------------------------

  // Poison stays in flops beside the beat's RespErr, so the rows are exactly
  // as wide as the RAM macros
  localparam int ROW_W = SLOT_W + BEAT_W;

  logic  [SN_SLOTS-1:0] slot_parked;
  logic  [SN_SLOTS-1:0] slot_ready;
  logic                 drain_want;
  logic                 drain_free;
  logic                 drain_load;
  logic                 drain_pick;
  slot_t                drain_slot;
  logic  [  BEAT_W-1:0] drain_beat;
  logic                 drain_last;
  logic                 out_free;
  logic                 out_taken;
  logic                 cut;
  logic                 park;

  slot_t                drain_slot_r;
  logic  [  BEAT_W-1:0] drain_beat_r;
  logic                 drain_last_r;
  logic  [  DATA_W-1:0] park_rdata;

  logic  [SN_SLOTS-1:0] slot_beat;

  // A slot with one beat gone has its half_r flag set. A first beat waits
  // while its requester has a line half sent on the port, so each requester
  // holds at most one such line, which a reclaim cannot drop.
  logic  [SN_SLOTS-1:0] half_r;

  // Each slot's next beat is known before the pick, so the grant selects it.
  // The line room is looked up beside the beat room, and the slot's half_r
  // chooses between them, one mux level ahead of the pick.
  always_comb begin
    for (int s = 0; s < SN_SLOTS; s++) begin
      slot_parked[s] = (parked_r[s] != '0);
      slot_ready[s]  = slot_parked[s]
                    && (i_slot_to_buf[s] || (half_r[s] ? rn_room[i_slot_rn[s]] : rn_line[i_slot_rn[s]]));
      slot_beat[s]   = parked_r[s][first_id_r[s]] ? first_id_r[s] : ~first_id_r[s];
    end
  end

  // While a parked beat can go, the output is fed from the parking rows
  // alone and new beats park behind it, so the backlog drains at full rate.
  // Slots take turns, so a busy low slot cannot hold back a high one.
  logic [SN_SLOTS-1:0] drain_gnt;

  assign drain_want = (slot_ready != '0);
  assign drain_free = !drain_valid_r || drain_load;
  assign drain_pick = drain_want && drain_free;

  // The drain arbiter is round-robin over the slots, with the pick formed
  // in groups of eight: the lowest group with a request, then the lowest
  // request in it. Its grant reaches the requester room in the same cycle,
  // so the pick is kept to a few gates instead of a prefix across all slots.
  localparam int GROUP = 8;
  localparam int GROUPS = SN_SLOTS / GROUP;

  function automatic logic [SN_SLOTS-1:0] lowest_grouped(input logic [SN_SLOTS-1:0] vec);
    logic [GROUPS-1:0]   group_any;
    logic [GROUPS-1:0]   group_first;
    logic [SN_SLOTS-1:0] pick;
    for (int g = 0; g < GROUPS; g++) group_any[g] = |vec[g*GROUP+:GROUP];
    for (int g = 0; g < GROUPS; g++) begin
      group_first[g] = group_any[g];
      for (int h = 0; h < g; h++) group_first[g] = group_first[g] && !group_any[h];
    end
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < GROUP; i++) begin
        pick[g*GROUP+i] = vec[g*GROUP+i] && group_first[g];
        for (int j = 0; j < i; j++) pick[g*GROUP+i] = pick[g*GROUP+i] && !vec[g*GROUP+j];
      end
    end
    return pick;
  endfunction

  // Bit i is set when any bit below i is set
  function automatic logic [SN_SLOTS-1:0] below_any(input logic [SN_SLOTS-1:0] vec);
    logic [SN_SLOTS-1:0] acc;
    acc = vec << 1;
    for (int span = 1; span < SN_SLOTS; span = span * 2) acc = acc | (acc << span);
    return acc;
  endfunction

  logic [SN_SLOTS-1:0] drain_mask_r;
  logic [SN_SLOTS-1:0] drain_masked;

  assign drain_masked = slot_ready & drain_mask_r;
  assign drain_gnt    = (drain_masked != '0) ? lowest_grouped(drain_masked)
                                             : lowest_grouped(slot_ready);

  always_comb begin
    drain_slot = '0;
    for (int s = 0; s < SN_SLOTS; s++) drain_slot = drain_slot | (slot_t'(s) & {SLOT_W{drain_gnt[s]}});
  end

  // Requests above the winner win next time. The bits above the lowest
  // request are taken from the requests, off the pick.
  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      drain_mask_r <= '1;
    end else if (drain_pick) begin
      drain_mask_r <= (drain_masked != '0) ? below_any(drain_masked) : below_any(slot_ready);
    end
  end

  // Fields of the granted slot, selected by the one-hot grant
  logic            drain_to_buf;
  logic [RN_W-1:0] drain_rn;
  logic            drain_half;

  always_comb begin
    drain_beat   = '0;
    drain_last   = 1'b0;
    drain_to_buf = 1'b0;
    drain_rn     = '0;
    drain_half   = 1'b0;
    for (int s = 0; s < SN_SLOTS; s++) begin
      drain_beat   = drain_beat | (drain_gnt[s] & slot_beat[s]);
      drain_last   = drain_last | (drain_gnt[s] & i_slot_complete[s] & !parked_r[s][~slot_beat[s]]);
      drain_to_buf = drain_to_buf | (drain_gnt[s] & i_slot_to_buf[s]);
      drain_rn     = drain_rn | ({RN_W{drain_gnt[s]}} & i_slot_rn[s]);
      drain_half   = drain_half | (drain_gnt[s] & half_r[s]);
    end
  end


  // The line buffers' write ready comes late through their source arbiter. A
  // beat for a requester always leaves, so the ready decides only whether a
  // beat for a buffer leaves, and it enters every load below at its last gate.
  logic out_free_early;
  logic cut_want;

  assign out_free_early = !out_valid_r || !out_to_buf_r;
  assign out_taken      = out_valid_r && (!out_to_buf_r || i_buf_wr_ready);
  assign out_free       = out_free_early || i_buf_wr_ready;
  assign drain_load     = drain_valid_r && out_free;

  // A beat passes straight through only behind every parked beat of its
  // slot, and with nothing parked a slot without a beat gone takes a first
  assign cut_want = i_dat_deliver && !drain_want && !drain_valid_r && !slot_parked[dat_slot]
                 && (dat_to_buf || (half_r[dat_slot] ? rn_room_now[i_slot_rn[dat_slot]]
                                                     : rn_line_now[i_slot_rn[dat_slot]]));
  assign cut      = cut_want && out_free;

  // Beats picked or passed through for each RN port in this cycle, and
  // those that end a half-sent line
  logic [SN_SLOTS-1:0] drain_to_rn;
  logic [  NUM_RN-1:0] cut_to_rn;

  assign drain_to_rn = drain_gnt & ~i_slot_to_buf & {SN_SLOTS{drain_pick}};

  always_comb begin
    for (int n = 0; n < NUM_RN; n++) begin
      cut_to_rn[n] = cut && !dat_to_buf && (i_slot_rn[dat_slot] == RN_W'(n));
    end
  end

  assign rn_new        = rn_of_slots(drain_to_rn, i_slot_rn) | cut_to_rn;
  assign rn_new_second = rn_of_slots(drain_to_rn & half_r, i_slot_rn)
                       | (cut_to_rn & {NUM_RN{half_r[dat_slot]}});

  assign park = i_dat_deliver && !cut;

  // ---------------------------------------------------------------------------
  // Half-sent lines
  // ---------------------------------------------------------------------------

  // A slot's beats leave one at a time, by the drain or straight through, so
  // half_r toggles on each. Every slot ends with both beats gone or none.
  logic [SN_SLOTS-1:0] slot_leave;
  logic                leave;
  logic                leave_half;
  logic [    RN_W-1:0] leave_rn;

  always_comb begin
    for (int s = 0; s < SN_SLOTS; s++) begin
      slot_leave[s] = (drain_pick && drain_gnt[s]) || (cut && (dat_slot == slot_t'(s)));
    end
  end

  assign leave      = (drain_pick && !drain_to_buf) || (cut && !dat_to_buf);
  assign leave_half = drain_pick ? drain_half : half_r[dat_slot];
  assign leave_rn   = drain_pick ? drain_rn : i_slot_rn[dat_slot];

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      half_r    <= '0;
      rn_half_r <= '0;
    end else begin
      half_r <= half_r ^ slot_leave;
      for (int n = 0; n < NUM_RN; n++) begin
        if (leave && (leave_rn == RN_W'(n))) rn_half_r[n] <= !leave_half;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Starved requesters
  // ---------------------------------------------------------------------------

  // A requester starves while it has a first beat parked that may not leave.
  // Its count saturates, and a line of a saturated requester with both beats
  // parked is stuck. A stuck slot is never ready, because both read the same
  // registered line room.
  localparam int STARVE_W = $clog2(SN_STARVE_CYCLES + 1);

  logic [  NUM_RN-1:0]               rn_first_parked;
  logic [  NUM_RN-1:0][STARVE_W-1:0] starve_r;
  logic [  NUM_RN-1:0][STARVE_W-1:0] starve_nxt;
  logic [ 2**RN_W-1:0]               rn_starved;

  assign rn_first_parked = rn_of_slots(slot_parked & ~half_r & ~i_slot_to_buf, i_slot_rn);

  always_comb begin
    rn_starved = '0;
    for (int n = 0; n < NUM_RN; n++) begin
      if (!rn_first_parked[n] || rn_line_r[n]) starve_nxt[n] = '0;
      else if (starve_r[n] == STARVE_W'(SN_STARVE_CYCLES)) starve_nxt[n] = starve_r[n];
      else starve_nxt[n] = starve_r[n] + 1'b1;
      rn_starved[n] = (starve_r[n] == STARVE_W'(SN_STARVE_CYCLES));
    end
  end

  always_ff @(posedge room_gclk) begin
    if (!i_rst_n) starve_r <= '0;
    else starve_r <= starve_nxt;
  end

  always_comb begin
    for (int s = 0; s < SN_SLOTS; s++) begin
      o_slot_stuck[s] = (parked_r[s] == '1) && !i_slot_to_buf[s]
                     && rn_starved[i_slot_rn[s]] && !rn_line[i_slot_rn[s]];
    end
  end

  // Parking RAM gates: a read needs a parked beat and a write a delivered one
  logic park_rclk_en;

  assign park_rclk_en = (slot_parked != '0);

  kh_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(SN_SLOTS * BEATS)
  ) u_park (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rclk_en(park_rclk_en),
      .i_re     (drain_pick),
      .i_raddr  (ROW_W'({drain_slot, drain_beat})),
      .o_rdata  (park_rdata),
      .i_wclk_en(i_dat_deliver),
      .i_we     (park),
      .i_waddr  (ROW_W'({dat_slot, dat.data_id})),
      .i_wdata  (dat.data)
  );

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      parked_r <= '{default: '0};
    end else begin
      if (park) parked_r[dat_slot][dat.data_id] <= 1'b1;
      for (int s = 0; s < SN_SLOTS; s++) begin
        if (drain_pick && drain_gnt[s]) parked_r[s][slot_beat[s]] <= 1'b0;
        if (i_slot_flush[s]) parked_r[s] <= '0;
      end
    end
  end

  always_ff @(posedge i_gclk) begin
    if (i_dat_taken && i_dat_first) begin
      err_r[dat_slot]      <= dat.resp_err;
      first_id_r[dat_slot] <= dat.data_id;
    end
    if (park) begin
      beat_err_r[dat_slot][dat.data_id]    <= dat.resp_err;
      beat_poison_r[dat_slot][dat.data_id] <= dat.poison;
    end
  end

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      drain_valid_r <= 1'b0;
    end else if (drain_pick) begin
      drain_valid_r <= 1'b1;
    end else if (drain_load) begin
      drain_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_gclk) begin
    if (drain_pick) begin
      drain_slot_r   <= drain_slot;
      drain_beat_r   <= drain_beat;
      drain_last_r   <= drain_last;
      drain_to_buf_r <= drain_to_buf;
      drain_rn_r     <= drain_rn;
    end
  end

  assign o_slot_parked = slot_parked;

  // ---------------------------------------------------------------------------
  // Outgoing beat
  // ---------------------------------------------------------------------------

  logic                        out_load;
  slot_t                       out_slot;
  logic                        out_last;
  logic         [  BEAT_W-1:0] out_beat;
  kh_resp_err_e                out_beat_err;
  logic         [  DATA_W-1:0] out_data;
  logic         [POISON_W-1:0] out_poison;
  kh_resp_err_e                out_done_err;
  kh_dat_flit_t                out_flit_nxt;

  logic                        out_last_r;
  logic                        out_amo_r;
  kh_ctx_t                     out_ctx_r;
  kh_resp_err_e                out_err_r;
  kh_dat_flit_t                out_flit_r;

  // The source of the outgoing beat is the drain stage whenever it holds one,
  // because a beat passes straight through only with that stage empty. The
  // fields are thus selected ahead of the buffers' ready.
  logic out_want;
  logic out_last_want;

  assign out_want      = drain_valid_r || cut_want;
  assign out_last_want = drain_valid_r ? drain_last_r : (cut_want && !i_dat_first);
  assign out_load      = out_want && out_free;

  always_comb begin
    if (drain_valid_r) begin
      out_slot     = drain_slot_r;
      out_last     = drain_last_r;
      out_beat     = drain_beat_r;
      out_beat_err = beat_err_r[drain_slot_r][drain_beat_r];
      out_poison   = beat_poison_r[drain_slot_r][drain_beat_r];
      out_data     = park_rdata;
    end else begin
      out_slot     = dat_slot;
      out_last     = !i_dat_first;
      out_beat     = dat.data_id;
      out_beat_err = dat.resp_err;
      out_poison   = dat.poison;
      out_data     = dat.data;
    end
  end

  // The first beat to arrive with an error names the error of the read
  assign out_done_err = (out_last && (err_r[out_slot] != ERR_OK)) ? err_r[out_slot] : out_beat_err;

  always_comb begin
    out_flit_nxt          = '0;
    out_flit_nxt.src_id   = NODE_HN;
    out_flit_nxt.opcode   = DAT_COMP_DATA;
    out_flit_nxt.home_nid = NODE_HN;
    out_flit_nxt.resp_err = out_beat_err;
    out_flit_nxt.data_id  = out_beat;
    out_flit_nxt.be       = '1;
    out_flit_nxt.data     = out_data;
    out_flit_nxt.poison   = out_poison | {POISON_W{out_beat_err == ERR_DERR}};
    if (i_slot_to_buf[out_slot]) begin
      out_flit_nxt.tgt_id = NODE_HN;
      out_flit_nxt.txn_id = kh_txn_id_t'(i_out_ctx);
    end else begin
      out_flit_nxt.tgt_id = kh_node_id_t'(i_slot_rn[out_slot]);
      out_flit_nxt.txn_id = i_out_txn;
      out_flit_nxt.dbid = kh_txn_id_t'(i_out_ctx);
      out_flit_nxt.resp = i_out_resp;
      // A snoop error of the flow outranks a clean memory response
      out_flit_nxt.resp_err = kh_worst_err(out_beat_err, i_out_snp_err);
    end
  end

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= 1'b1;
    end else if (out_taken) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_gclk) begin
    if (out_load) begin
      out_to_buf_r <= i_slot_to_buf[out_slot];
      out_rn_r     <= i_slot_rn[out_slot];
      out_last_r   <= out_last;
      out_amo_r    <= i_out_amo;
      out_ctx_r    <= i_out_ctx;
      out_err_r    <= out_done_err;
      out_flit_r   <= out_flit_nxt;
    end
  end

  assign o_out_slot      = out_slot;
  assign o_out_last_load = out_last_want && out_free;

  assign o_rn_dat_valid  = out_valid_r && !out_to_buf_r;
  assign o_buf_wr_valid  = out_valid_r && out_to_buf_r;
  assign o_rn_dat_flit   = out_flit_r;
  assign o_buf_wr_flit   = out_flit_r;

  assign o_done          = out_taken && out_last_r;
  assign o_done_ctx      = out_ctx_r;
  assign o_done_amo      = out_amo_r;
  assign o_done_err      = out_err_r;

  assign o_busy          = out_valid_r || (slot_parked != '0) || drain_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_rn_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rn_dat_valid |-> i_rn_dat_count[out_rn_r] < DMT_CNT_W'(DMT_DEPTH));
  a_drain_beat_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_pick |-> parked_r[drain_slot][drain_beat]);
  a_park_free_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park |-> !parked_r[dat_slot][dat.data_id]);
  a_park_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_pick && park |-> (drain_slot != dat_slot) || (drain_beat != dat.data_id));
  a_drain_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(drain_gnt) && ((drain_gnt & ~slot_ready) == '0) &&
    ((drain_gnt != '0) == drain_want) &&
    (((drain_masked != '0) ? (drain_masked & ~below_any(drain_masked))
                           : (slot_ready & ~below_any(slot_ready))) == drain_gnt))
  else $error("drain grant differs from the round-robin pick");
  // One half-sent line per requester, and a first beat only without one
  logic [NUM_RN-1:0] half_count_ok;

  always_comb begin
    for (int n = 0; n < NUM_RN; n++) begin
      int count;
      count = 0;
      for (int s = 0; s < SN_SLOTS; s++) begin
        if (half_r[s] && !i_slot_to_buf[s] && (i_slot_rn[s] == RN_W'(n))) count++;
      end
      half_count_ok[n] = (count <= 1) && ((count == 1) == rn_half_r[n]);
    end
  end

  a_one_half_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) half_count_ok == '1)
  else $error("a requester has more than one line half sent on this port");
  a_first_beat_line_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    leave && !leave_half |-> (drain_pick ? rn_line[leave_rn] : rn_line_now[leave_rn]));
  a_slot_leave_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_leave));

  // Stuck slots and their flush
  a_stuck_not_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drain_gnt & o_slot_stuck) == '0)
  else $error("drain picked a stuck slot");
  a_flush_stuck :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(i_slot_flush) && ((i_slot_flush & ~o_slot_stuck) == '0))
  else $error("flush of a slot that is not stuck");
  a_flush_no_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park |-> !i_slot_flush[dat_slot]);

  a_drain_one_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(drain_load && cut));
  a_out_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_load == (drain_load || cut)) && (o_out_last_load == (out_load && out_last)));
  a_buf_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_buf_wr_valid && !i_buf_wr_ready |=> o_buf_wr_valid && $stable(
      o_buf_wr_flit
  ));

  // Clock-gate hold
  a_cg_hold_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dat_taken && i_dat_first |-> i_cg_en)
  else $error("memory port first-beat record written with its clock enable low");
  a_cg_hold_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park || drain_pick || drain_load |-> i_cg_en)
  else $error("memory port parking rows change with its clock enable low");
  a_cg_hold_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_load || out_taken |-> i_cg_en)
  else $error("memory port outgoing beat changes with its clock enable low");
  a_cg_hold_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rn_room_nxt != rn_room_r) || (rn_line_nxt != rn_line_r) || (starve_nxt != starve_r)
    |-> room_cg_en)
  else $error("memory port requester room changes with its clock enable low");
  a_cg_hold_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (slot_leave != '0) || leave || (i_slot_flush != '0) |-> i_cg_en)
  else $error("memory port half-sent lines or parked rows change with its clock enable low");
`endif

endmodule
