// =============================================================================
// kh_dbuf_rd.sv  Line buffer reads, data out and sent events
// =============================================================================

module kh_dbuf_rd
  import kh_pkg::*;
#(
    parameter  int                 LEVEL_W     = 2,
    parameter  logic [LEVEL_W-1:0] LEVEL_DIRTY = 2'd2,
    localparam int                 ROWS        = NUM_DBUF * BEATS,
    localparam int                 ROW_W       = $clog2(ROWS)
) (
    input logic i_clk,
    input logic i_gclk,
    input logic i_cg_en,
    input logic i_rst_n,

    // Read commands
    input  logic                        i_send_valid,
    input  kh_buf_send_t                i_send,
    output logic                        o_send_ready,
    output logic          [ NUM_RN-1:0] o_send_room,
    input  logic          [NUM_SNF-1:0] i_sn_rd_valid,
    input  kh_buf_sn_rd_t [NUM_SNF-1:0] i_sn_rd,
    output logic          [NUM_SNF-1:0] o_sn_rd_ready,

    // Buffer map and line state
    input logic        [    NUM_DBUF-1:0] i_used,
    input kh_ctx_t                        i_buf_ctx    [NUM_DBUF],
    input kh_buf_sel_e                    i_buf_sel    [NUM_DBUF],
    input logic        [BE_W*LEVEL_W-1:0] i_line_level [    ROWS],
    input logic        [    POISON_W-1:0] i_line_poison[    ROWS],

    // Merge stage and read port
    input  logic                 i_merge_valid,
    input  kh_ctx_t              i_merge_ctx,
    input  logic                 i_merge_read,
    input  logic                 i_amo_read,
    output logic                 o_rd_go,
    output logic                 o_rd_pending,
    output logic    [ ROW_W-1:0] o_rd_row,
    input  logic                 i_ram_we,
    input  logic    [ ROW_W-1:0] i_ram_waddr,
    input  logic    [DATA_W-1:0] i_ram_rdata,
    input  logic    [DATA_W-1:0] i_last_data,

    // Data out and sent events
    output logic          [ NUM_RN-1:0] o_rn_dat_valid,
    output kh_dat_flit_t  [ NUM_RN-1:0] o_rn_dat_flit,
    input  kh_dmt_count_t               i_rn_dat_count,
    output logic                        o_rn_push,
    output logic          [ DBUF_W-1:0] o_rn_push_buf,
    output logic          [NUM_SNF-1:0] o_sn_dat_valid,
    output kh_dat_flit_t  [NUM_SNF-1:0] o_sn_dat_flit,
    input  logic          [NUM_SNF-1:0] i_sn_dat_ready,
    output logic                        o_sent_evt_valid,
    output kh_sent_evt_t                o_sent_evt,

    output logic o_busy,
    output logic o_cg_en
);

  localparam int NUM_RD = NUM_RN + NUM_SNF;
  localparam int RD_W = $clog2(NUM_RD);
  localparam int SEND_DEPTH = 2;
  localparam int SEND_CNT_W = $clog2(SEND_DEPTH + 1);
  localparam int OUT_DEPTH = 2;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int OUT_W = CTX_W + $bits(kh_dat_flit_t);
  localparam int CHUNK_BYTES = BE_W / POISON_W;

  typedef struct packed {
    logic [DBUF_W-1:0] buf_id;
    kh_ctx_t           ctx;
    kh_txn_id_t        txn_id;
    kh_resp_t          resp;
    kh_resp_err_e      resp_err;
  } send_cmd_t;

  typedef struct packed {
    logic [DBUF_W-1:0] buf_id;
    kh_ctx_t           ctx;
    kh_txn_id_t        dbid;
  } sn_cmd_t;

  function automatic logic [DBUF_W-1:0] find_buf(
      input logic [NUM_DBUF-1:0] used, input kh_ctx_t buf_ctx[NUM_DBUF],
      input kh_buf_sel_e buf_sel[NUM_DBUF], input kh_ctx_t ctx, input kh_buf_sel_e sel);
    logic [DBUF_W-1:0] index;
    index = '0;
    for (int b = 0; b < NUM_DBUF; b++) begin
      if (used[b] && (buf_ctx[b] == ctx) && (buf_sel[b] == sel)) index = index | DBUF_W'(b);
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Send register and per-port send queues
  // ---------------------------------------------------------------------------

  // Each RN port has a queue of its own, so a requester that holds its DAT
  // credits only stops its own lines. A send is registered before its buffer
  // is looked up and counts against its port's room while it waits there.
  logic                          send_valid_r;
  logic         [    NUM_RN-1:0] send_port_r;
  kh_buf_send_t                  send_r;
  send_cmd_t                     send_cmd;
  send_cmd_t    [    NUM_RN-1:0] send_head;
  logic         [    NUM_RN-1:0] send_empty;
  logic         [    NUM_RN-1:0] send_pop;
  logic         [SEND_CNT_W-1:0] send_count     [NUM_RN];
  logic         [    NUM_RN-1:0] send_port_nxt;
  logic         [    NUM_RN-1:0] send_room_r;
  logic         [    NUM_RN-1:0] send_room_keep;
  logic         [    NUM_RN-1:0] send_room_pop;

  logic                          send_valid_nxt;
  logic         [    NUM_RN-1:0] send_room_nxt;
  logic                          send_cg_en;
  logic                          send_gclk;

  // The send register and the room change only while a send arrives or is
  // registered, or while a queued send can leave
  assign send_cg_en = i_send_valid || send_valid_r || !(&send_empty);

  kh_clkgate u_send_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (send_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (send_gclk)
  );

  // The port is decoded as the send is loaded, which keeps the compare off the
  // room and ready path into the tracker's send arbiter
  assign send_valid_nxt = i_send_valid && o_send_ready;
  assign send_port_nxt  = send_valid_nxt ? (NUM_RN'(1) << i_send.port) : '0;

  always_ff @(posedge send_gclk) begin
    if (!i_rst_n) begin
      send_valid_r <= 1'b0;
      send_port_r  <= '0;
    end else begin
      send_valid_r <= send_valid_nxt;
      send_port_r  <= send_port_nxt;
    end
  end

  // The payload is taken whenever the gate is open and read only behind
  // send_valid_r
  always_ff @(posedge send_gclk) begin
    send_r <= i_send;
  end

  always_comb begin
    send_cmd.buf_id   = find_buf(i_used, i_buf_ctx, i_buf_sel, send_r.ctx, send_r.sel);
    send_cmd.ctx      = send_r.ctx;
    send_cmd.txn_id   = send_r.txn_id;
    send_cmd.resp     = send_r.resp;
    send_cmd.resp_err = send_r.resp_err;
  end

  for (genvar n = 0; n < NUM_RN; n++) begin : g_send_q
    kh_fifo #(
        .WIDTH($bits(send_cmd_t)),
        .DEPTH(SEND_DEPTH)
    ) u_send_q (
        .i_clk(i_gclk),
        .i_rst_n(i_rst_n),
        .i_push(send_port_r[n]),
        .i_data(send_cmd),
        .i_pop(send_pop[n]),
        .o_data(send_head[n]),
        .o_empty(send_empty[n]),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_full(),  // room is counted with the registered send
        /* verilator lint_on PINCONNECTEMPTY */
        .o_count(send_count[n])
    );

    // Room of the next cycle, with and without a pop, which the late read
    // grant picks
    assign send_room_keep[n] =
        (32'(send_count[n]) + 32'(send_port_r[n]) + 32'(send_port_nxt[n])) < SEND_DEPTH;
    assign send_room_pop[n] =
        (32'(send_count[n]) + 32'(send_port_r[n]) + 32'(send_port_nxt[n])) < SEND_DEPTH + 1;
  end

  // The room is registered, so the tracker's send arbiter starts at a flop
  assign send_room_nxt = (send_pop & send_room_pop) | (~send_pop & send_room_keep);

  always_ff @(posedge send_gclk) begin
    if (!i_rst_n) begin
      send_room_r <= '1;
    end else begin
      send_room_r <= send_room_nxt;
    end
  end

  assign o_send_room = send_room_r;

  // Port numbers past the last RN have no room
  logic [2**RN_W-1:0] send_room_all;

  assign send_room_all = (2 ** RN_W)'(o_send_room);
  assign o_send_ready  = send_room_all[i_send.port];

  // ---------------------------------------------------------------------------
  // Memory write commands
  // ---------------------------------------------------------------------------

  sn_cmd_t [NUM_SNF-1:0] sn_cmd;
  sn_cmd_t [NUM_SNF-1:0] sn_head;
  logic    [NUM_SNF-1:0] sn_empty;
  logic    [NUM_SNF-1:0] sn_full;
  logic    [NUM_SNF-1:0] sn_pop;

  for (genvar p = 0; p < NUM_SNF; p++) begin : g_sn_q
    assign sn_cmd[p].buf_id = find_buf(
        i_used, i_buf_ctx, i_buf_sel, i_sn_rd[p].ctx, i_sn_rd[p].sel
    );
    assign sn_cmd[p].ctx = i_sn_rd[p].ctx;
    assign sn_cmd[p].dbid = i_sn_rd[p].dbid;

    kh_fifo #(
        .WIDTH($bits(sn_cmd_t)),
        .DEPTH(2)
    ) u_sn_rd_q (
        .i_clk(i_gclk),
        .i_rst_n(i_rst_n),
        .i_push(i_sn_rd_valid[p] && o_sn_rd_ready[p]),
        .i_data(sn_cmd[p]),
        .i_pop(sn_pop[p]),
        .o_data(sn_head[p]),
        .o_empty(sn_empty[p]),
        .o_full(sn_full[p]),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_count()  // only full is needed
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign o_sn_rd_ready[p] = !sn_full[p];
  end

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------

  logic         [   NUM_RD-1:0] cmd_empty;
  logic         [   NUM_RD-1:0] cmd_pop;
  logic         [   NUM_RD-1:0] cmd_beat_r;
  kh_ctx_t                      rd_ctx       [ NUM_RD];
  logic         [   DBUF_W-1:0] rd_buf       [ NUM_RD];
  logic         [   NUM_RD-1:0] rd_room;
  logic         [   NUM_RD-1:0] rd_hazard;
  logic         [   NUM_RD-1:0] rd_wait;
  logic         [   NUM_RD-1:0] rd_req;
  logic         [   NUM_RD-1:0] rd_gnt;
  logic         [     RD_W-1:0] rd_pick;
  logic                         rd_go;
  logic                         rd_port_free;
  logic         [   NUM_RD-1:0] rd_used;
  logic         [    ROW_W-1:0] rd_sel_row;
  kh_ctx_t                      rd_sel_ctx;
  kh_dat_flit_t                 rd_sel_hdr;
  logic         [   NUM_RD-1:0] sent_pend_r;

  logic         [OUT_CNT_W-1:0] out_count    [NUM_SNF];
  logic                         rd_valid_r;
  logic         [     RD_W-1:0] rd_dest_r;
  logic                         rd_last_r;
  logic                         rd_bypass_r;
  logic         [   DBUF_W-1:0] rd_buf_r;
  kh_ctx_t                      rd_ctx_r;
  kh_dat_flit_t                 rd_hdr_r;

  always_comb begin
    for (int n = 0; n < NUM_RN; n++) begin
      cmd_empty[n] = send_empty[n];
      rd_ctx[n]    = send_head[n].ctx;
      rd_buf[n]    = send_head[n].buf_id;
    end
    for (int p = 0; p < NUM_SNF; p++) begin
      cmd_empty[NUM_RN+p] = sn_empty[p];
      rd_ctx[NUM_RN+p]    = sn_head[p].ctx;
      rd_buf[NUM_RN+p]    = sn_head[p].buf_id;
    end
  end

  // A requester's beat is read only when its egress FIFO has room for it, so
  // it never waits after the read. A read waits while a beat of its context
  // is in the merge stage, and a write in the same cycle is bypassed, so it
  // always sees the merged line.
  always_comb begin
    for (int d = 0; d < NUM_RD; d++) begin
      if (d < NUM_RN) begin
        rd_room[d] = (32'(i_rn_dat_count[d]) + 32'(rd_valid_r && (rd_dest_r == RD_W'(d))))
                   < DMT_DEPTH;
        // The last beat of a line waits until the sent event of the one before
        // it has gone
        rd_wait[d] = cmd_beat_r[d] && sent_pend_r[d];
      end else begin
        rd_room[d] = (32'(out_count[d-NUM_RN]) + 32'(rd_valid_r && (rd_dest_r == RD_W'(d))))
                   < OUT_DEPTH;
        rd_wait[d] = 1'b0;
      end
      rd_hazard[d] = i_merge_valid && (i_merge_ctx == rd_ctx[d]);
      rd_req[d]    = !cmd_empty[d] && rd_room[d] && !rd_hazard[d] && !rd_wait[d];
    end
  end

  kh_rr_arb #(
      .N(NUM_RD)
  ) u_rd_arb (
      .i_clk    (i_gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (rd_req),
      .i_advance(rd_port_free),
      .o_gnt    (rd_gnt),
      .o_gnt_idx(rd_pick)
  );

  // Command fields of the granted reader, selected by the one-hot grant
  kh_ctx_t                sel_ctx;
  logic      [DBUF_W-1:0] sel_buf;
  logic                   sel_beat;
  logic                   sel_sn;
  send_cmd_t              sel_send;
  sn_cmd_t                sel_sn_cmd;
  logic      [ SNF_W-1:0] sel_sn_port;

  always_comb begin
    sel_ctx     = '0;
    sel_buf     = '0;
    sel_beat    = 1'b0;
    sel_send    = '0;
    sel_sn_cmd  = '0;
    sel_sn_port = '0;
    for (int d = 0; d < NUM_RD; d++) begin
      sel_ctx  = sel_ctx | (rd_ctx[d] & {CTX_W{rd_gnt[d]}});
      sel_buf  = sel_buf | (rd_buf[d] & {DBUF_W{rd_gnt[d]}});
      sel_beat = sel_beat | (cmd_beat_r[d] & rd_gnt[d]);
    end
    for (int n = 0; n < NUM_RN; n++) begin
      sel_send = sel_send | (send_head[n] & {$bits(send_cmd_t) {rd_gnt[n]}});
    end
    for (int p = 0; p < NUM_SNF; p++) begin
      sel_sn_cmd  = sel_sn_cmd | (sn_head[p] & {$bits(sn_cmd_t) {rd_gnt[NUM_RN+p]}});
      sel_sn_port = sel_sn_port | (SNF_W'(p) & {SNF_W{rd_gnt[NUM_RN+p]}});
    end
  end

  assign sel_sn       = (rd_gnt[NUM_RD-1:NUM_RN] != '0);
  assign rd_sel_row   = {sel_buf, sel_beat};
  assign rd_sel_ctx   = sel_ctx;

  // The grant is made without the merge stage's read, which comes late in the
  // cycle, and is dropped when that read or the atomic unit takes the port.
  assign rd_port_free = !i_merge_read && !i_amo_read;
  assign rd_go        = (|rd_gnt) && rd_port_free;
  assign rd_used      = rd_go ? rd_gnt : '0;
  assign cmd_pop      = rd_used & cmd_beat_r;
  assign send_pop     = cmd_pop[NUM_RN-1:0];
  assign sn_pop       = cmd_pop[NUM_RD-1:NUM_RN];
  assign o_rd_go      = rd_go;
  assign o_rd_pending = !(&cmd_empty);
  assign o_rd_row     = rd_sel_row;

  // Beat header. Poison and byte enables are read from the line in the next
  // cycle, where the row comes from flops.
  always_comb begin
    rd_sel_hdr          = '0;
    rd_sel_hdr.src_id   = NODE_HN;
    rd_sel_hdr.home_nid = NODE_HN;
    rd_sel_hdr.data_id  = sel_beat;
    if (sel_sn) begin
      rd_sel_hdr.opcode = DAT_NCB_WR_DATA;
      rd_sel_hdr.tgt_id = kh_sn_node(sel_sn_port);
      rd_sel_hdr.txn_id = sel_sn_cmd.dbid;
    end else begin
      rd_sel_hdr.opcode   = DAT_COMP_DATA;
      rd_sel_hdr.tgt_id   = kh_node_id_t'(rd_pick);
      rd_sel_hdr.txn_id   = sel_send.txn_id;
      rd_sel_hdr.dbid     = kh_txn_id_t'(sel_send.ctx);
      rd_sel_hdr.resp     = sel_send.resp;
      rd_sel_hdr.resp_err = sel_send.resp_err;
    end
  end

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      cmd_beat_r <= '0;
    end else begin
      rd_valid_r <= rd_go;
      cmd_beat_r <= cmd_beat_r ^ rd_used;
    end
  end

  always_ff @(posedge i_gclk) begin
    if (|rd_gnt) begin
      rd_dest_r   <= rd_pick;
      rd_last_r   <= sel_beat;
      rd_bypass_r <= i_ram_we && (i_ram_waddr == rd_sel_row);
      rd_buf_r    <= sel_buf;
      rd_ctx_r    <= rd_sel_ctx;
      rd_hdr_r    <= rd_sel_hdr;
    end
  end

  // ---------------------------------------------------------------------------
  // Data out
  // ---------------------------------------------------------------------------

  kh_dat_flit_t               rd_beat;
  kh_dat_flit_t               sn_beat;
  logic         [ NUM_RN-1:0] rn_push;
  logic         [  OUT_W-1:0] out_head  [NUM_SNF];
  kh_dat_flit_t [NUM_SNF-1:0] out_flit;
  kh_ctx_t                    out_ctx   [NUM_SNF];
  logic         [NUM_SNF-1:0] out_empty;
  logic         [NUM_SNF-1:0] out_valid;
  logic         [NUM_SNF-1:0] out_pop;
  kh_ctx_t                    sent_ctx_r[ NUM_RD];

  // The line read has no merge of its context in the cycle of the grant, so
  // its levels and poison still hold in the cycle after it. Memory data and
  // clean snoop data are never written to memory.
  logic [ROW_W-1:0] rd_row_r;
  logic             rd_to_sn;

  assign rd_row_r = {rd_buf_r, rd_last_r};
  assign rd_to_sn = 32'(rd_dest_r) >= NUM_RN;

  always_comb begin
    rd_beat        = rd_hdr_r;
    rd_beat.data   = rd_bypass_r ? i_last_data : i_ram_rdata;
    rd_beat.poison = i_line_poison[rd_row_r];
    for (int b = 0; b < BE_W; b++) begin
      rd_beat.be[b] = !rd_to_sn || (i_line_level[rd_row_r][b*LEVEL_W+:LEVEL_W] >= LEVEL_DIRTY);
    end
  end

  // A chunk with no byte written carries no poison to the SN-F
  always_comb begin
    sn_beat = rd_beat;
    for (int c = 0; c < POISON_W; c++) begin
      sn_beat.poison[c] = rd_beat.poison[c] && (|rd_beat.be[c*CHUNK_BYTES+:CHUNK_BYTES]);
    end
  end

  // Requester beats go straight into their port's egress FIFO, and each pays
  // one of its buffer's held credits
  for (genvar n = 0; n < NUM_RN; n++) begin : g_rn_out
    assign rn_push[n]        = rd_valid_r && (rd_dest_r == RD_W'(n));
    assign o_rn_dat_valid[n] = rn_push[n];
    assign o_rn_dat_flit[n]  = rd_beat;
  end

  assign o_rn_push     = rd_valid_r && (32'(rd_dest_r) < NUM_RN);
  assign o_rn_push_buf = rd_buf_r;

  for (genvar p = 0; p < NUM_SNF; p++) begin : g_sn_out
    kh_fifo #(
        .WIDTH(OUT_W),
        .DEPTH(OUT_DEPTH)
    ) u_out_q (
        .i_clk(i_gclk),
        .i_rst_n(i_rst_n),
        .i_push(rd_valid_r && (rd_dest_r == RD_W'(NUM_RN + p))),
        .i_data({rd_ctx_r, sn_beat}),
        .i_pop(out_pop[p]),
        .o_data(out_head[p]),
        .o_empty(out_empty[p]),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_full(),  // room is counted with the read in flight
        /* verilator lint_on PINCONNECTEMPTY */
        .o_count(out_count[p])
    );

    assign {out_ctx[p], out_flit[p]} = out_head[p];

    // A last beat waits until the sent event of the one before it has gone
    assign out_valid[p] = !out_empty[p]
                       && !(out_flit[p].data_id == BEAT_W'(BEATS - 1) && sent_pend_r[NUM_RN+p]);
    assign out_pop[p] = out_valid[p] && i_sn_dat_ready[p];
  end

  assign o_sn_dat_valid = out_valid;
  assign o_sn_dat_flit  = out_flit;

  // ---------------------------------------------------------------------------
  // Sent events
  // ---------------------------------------------------------------------------

  logic [NUM_RD-1:0] sent_set;
  logic [NUM_RD-1:0] sent_gnt;
  logic [  RD_W-1:0] sent_pick;

  always_comb begin
    for (int n = 0; n < NUM_RN; n++) sent_set[n] = rn_push[n] && rd_last_r;
    for (int p = 0; p < NUM_SNF; p++) begin
      sent_set[NUM_RN+p] = out_pop[p] && (out_flit[p].data_id == BEAT_W'(BEATS - 1));
    end
  end

  kh_rr_arb #(
      .N(NUM_RD)
  ) u_sent_arb (
      .i_clk    (i_gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (sent_pend_r),
      .i_advance(1'b1),
      .o_gnt    (sent_gnt),
      .o_gnt_idx(sent_pick)
  );

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      sent_pend_r <= '0;
    end else begin
      sent_pend_r <= (sent_pend_r & ~sent_gnt) | sent_set;
    end
  end

  // Only the last beat names the line, since a first beat of the next line
  // may leave while this event still waits for the arbiter
  always_ff @(posedge i_gclk) begin
    for (int n = 0; n < NUM_RN; n++) begin
      if (sent_set[n]) sent_ctx_r[n] <= rd_ctx_r;
    end
    for (int p = 0; p < NUM_SNF; p++) begin
      if (sent_set[NUM_RN+p]) sent_ctx_r[NUM_RN+p] <= out_ctx[p];
    end
  end

  assign o_sent_evt_valid = |sent_pend_r;
  always_comb begin
    o_sent_evt.ctx = '0;
    for (int d = 0; d < NUM_RD; d++) begin
      o_sent_evt.ctx = o_sent_evt.ctx | (sent_ctx_r[d] & {CTX_W{sent_gnt[d]}});
    end
  end

  assign o_sent_evt.dest = (32'(sent_pick) < NUM_RN) ? SENT_TO_RN : SENT_TO_SN;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  assign o_busy = send_valid_r || !(&cmd_empty) || rd_valid_r || !(&out_empty) || (|sent_pend_r);
  assign o_cg_en = o_busy || (i_sn_rd_valid != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [NUM_DBUF-1:0] send_hit;
  logic [  NUM_RN-1:0] send_room_ref;

  // Room as a count plus the pending push
  always_comb begin
    for (int n = 0; n < NUM_RN; n++) begin
      send_room_ref[n] = (32'(send_count[n]) + 32'(send_valid_r && (send_r.port == RN_W'(n))))
                       < SEND_DEPTH;
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_DBUF; b++) begin
      send_hit[b] = i_used[b] && (i_buf_ctx[b] == send_r.ctx) && (i_buf_sel[b] == send_r.sel);
    end
  end

  a_send_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_valid_r |-> $onehot(send_hit));
  a_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_go |-> i_used[sel_buf] && (i_buf_ctx[sel_buf] == rd_sel_ctx));
  a_send_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_send_valid |-> (32'(i_send.port) < NUM_RN));
  a_send_port_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_port_r == (send_valid_r ? (NUM_RN'(1) << send_r.port) : '0));
  a_send_room_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_send_room == send_room_ref);
  a_send_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_send_valid && !o_send_ready |=> i_send_valid && $stable(
      i_send
  ));
  a_rn_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_valid_r && (32'(rd_dest_r) < NUM_RN)
    |-> (32'(i_rn_dat_count[rd_dest_r]) < DMT_DEPTH));
  // The line read late is the one seen at the grant
  logic [BE_W*LEVEL_W-1:0] grant_level_q;
  logic [    POISON_W-1:0] grant_poison_q;

  always_ff @(posedge i_clk) begin
    grant_level_q  <= i_line_level[rd_sel_row];
    grant_poison_q <= i_line_poison[rd_sel_row];
  end

  a_read_line_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_valid_r |-> (i_line_poison[rd_row_r] == grant_poison_q) &&
      (i_line_level[rd_row_r] == grant_level_q))
  else $error("line buffer levels or poison of a read row changed after its grant");
  a_sent_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sent_set & sent_pend_r & ~sent_gnt) == '0);

  // Clock-gate hold
  a_cg_hold_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_valid_r || (send_pop != '0) || ((i_sn_rd_valid & o_sn_rd_ready) != '0) || (sn_pop != '0)
    || (out_pop != '0) |-> i_cg_en)
  else $error("line buffer send and write queues change with the shared clock enable low");
  a_cg_hold_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_gnt != '0) || rd_valid_r |-> i_cg_en)
  else $error("line buffer read stage changes with the shared clock enable low");
  a_cg_hold_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sent_set != '0) || (sent_pend_r != '0) |-> i_cg_en)
  else $error("line buffer sent events change with the shared clock enable low");
  a_cg_hold_send :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_valid_nxt || (send_valid_nxt != send_valid_r) || (send_port_nxt != send_port_r)
    || (send_room_nxt != send_room_r) |-> send_cg_en)
  else $error("line buffer send register or room changes with its clock enable low");

  for (genvar p = 0; p < NUM_SNF; p++) begin : g_sn_check
    a_sn_rd_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sn_rd_valid[p] && o_sn_rd_ready[p] |-> i_used[sn_cmd[p].buf_id]
      && (i_buf_ctx[sn_cmd[p].buf_id] == i_sn_rd[p].ctx));
    a_sn_rd_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sn_rd_valid[p] && !o_sn_rd_ready[p] |=> i_sn_rd_valid[p] && $stable(
        i_sn_rd[p]
    ));
    a_sn_dat_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sn_dat_valid[p] && !i_sn_dat_ready[p]
      |=> o_sn_dat_valid[p] && $stable(
        o_sn_dat_flit[p]
    ));
  end
`endif

endmodule
