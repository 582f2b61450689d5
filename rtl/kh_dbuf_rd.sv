// =============================================================================
// kh_dbuf_rd.sv  Line buffer reads, data out and sent events
// =============================================================================

module kh_dbuf_rd
  import kh_pkg::*;
#(
    parameter  int                 MAX_BUFS    = 3,
    parameter  int                 LEVEL_W     = 2,
    parameter  logic [LEVEL_W-1:0] LEVEL_EMPTY = '0,
    localparam int                 ROWS        = NUM_DBUF * BEATS,
    localparam int                 ROW_W       = $clog2(ROWS),
    localparam int                 COUNT_W     = $clog2(MAX_BUFS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read commands
    input  logic                        i_send_valid,
    input  kh_buf_send_t                i_send,
    output logic                        o_send_ready,
    input  logic          [NUM_SNF-1:0] i_sn_rd_valid,
    input  kh_buf_sn_rd_t [NUM_SNF-1:0] i_sn_rd,
    output logic          [NUM_SNF-1:0] o_sn_rd_ready,

    // Buffer map and line state
    input logic    [     COUNT_W-1:0] i_ctx_count  [NUM_CTX],
    input logic    [      DBUF_W-1:0] i_ctx_buf    [NUM_CTX][MAX_BUFS],
    input logic    [    NUM_DBUF-1:0] i_used,
    input logic                       i_free_valid,
    input kh_ctx_t                    i_free_ctx,
    input logic    [BE_W*LEVEL_W-1:0] i_line_level [   ROWS],
    input logic    [    POISON_W-1:0] i_line_poison[   ROWS],

    // Merge stage and read port
    input  logic                 i_merge_valid,
    input  kh_ctx_t              i_merge_ctx,
    input  logic                 i_merge_read,
    input  logic                 i_amo_read,
    output logic                 o_rd_go,
    output logic    [ ROW_W-1:0] o_rd_row,
    input  logic                 i_ram_we,
    input  logic    [ ROW_W-1:0] i_ram_waddr,
    input  logic    [DATA_W-1:0] i_ram_rdata,
    input  logic    [DATA_W-1:0] i_last_data,

    // Data out and sent events
    output logic                       o_rn_dat_valid,
    output kh_dat_flit_t               o_rn_dat_flit,
    input  logic                       i_rn_dat_ready,
    output logic         [NUM_SNF-1:0] o_sn_dat_valid,
    output kh_dat_flit_t [NUM_SNF-1:0] o_sn_dat_flit,
    input  logic         [NUM_SNF-1:0] i_sn_dat_ready,
    output logic                       o_sent_evt_valid,
    output kh_sent_evt_t               o_sent_evt,

    output logic o_busy
);

  localparam int NUM_RD = 1 + NUM_SNF;
  localparam int RD_W = $clog2(NUM_RD);
  localparam int OUT_DEPTH = 2;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int OUT_W = CTX_W + $bits(kh_dat_flit_t);

  // ---------------------------------------------------------------------------
  // Read commands
  // ---------------------------------------------------------------------------

  kh_buf_send_t                send_head;
  kh_buf_sn_rd_t [NUM_SNF-1:0] sn_head;
  logic          [ NUM_RD-1:0] cmd_empty;
  logic          [ NUM_RD-1:0] cmd_full;
  logic          [ NUM_RD-1:0] cmd_pop;
  logic          [ NUM_RD-1:0] cmd_beat_r;

  kh_fifo #(
      .WIDTH($bits(kh_buf_send_t)),
      .DEPTH(2)
  ) u_send_q (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(i_send_valid && o_send_ready),
      .i_data(i_send),
      .i_pop(cmd_pop[0]),
      .o_data(send_head),
      .o_empty(cmd_empty[0]),
      .o_full(cmd_full[0]),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()  // only full is needed
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_send_ready = !cmd_full[0];

  for (genvar p = 0; p < NUM_SNF; p++) begin : g_sn_q
    kh_fifo #(
        .WIDTH($bits(kh_buf_sn_rd_t)),
        .DEPTH(2)
    ) u_sn_rd_q (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_push(i_sn_rd_valid[p] && o_sn_rd_ready[p]),
        .i_data(i_sn_rd[p]),
        .i_pop(cmd_pop[1+p]),
        .o_data(sn_head[p]),
        .o_empty(cmd_empty[1+p]),
        .o_full(cmd_full[1+p]),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_count()  // only full is needed
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign o_sn_rd_ready[p] = !cmd_full[1+p];
  end

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------

  kh_ctx_t                      rd_ctx       [NUM_RD];
  kh_buf_sel_e                  rd_sel       [NUM_RD];
  logic         [    ROW_W-1:0] rd_row       [NUM_RD];
  kh_dat_flit_t                 rd_hdr       [NUM_RD];
  logic         [   NUM_RD-1:0] rd_room;
  logic         [   NUM_RD-1:0] rd_hazard;
  logic         [   NUM_RD-1:0] rd_req;
  logic         [   NUM_RD-1:0] rd_gnt;
  logic         [     RD_W-1:0] rd_pick;
  logic                         rd_go;
  logic                         rd_port_free;
  logic         [   NUM_RD-1:0] rd_used;
  logic         [    ROW_W-1:0] rd_sel_row;
  kh_ctx_t                      rd_sel_ctx;
  kh_dat_flit_t                 rd_sel_hdr;

  logic         [OUT_CNT_W-1:0] out_count    [NUM_RD];
  logic                         rd_valid_r;
  logic         [     RD_W-1:0] rd_dest_r;
  logic                         rd_bypass_r;
  kh_ctx_t                      rd_ctx_r;
  kh_dat_flit_t                 rd_hdr_r;

  always_comb begin
    rd_ctx[0] = send_head.ctx;
    rd_sel[0] = send_head.sel;
    for (int p = 0; p < NUM_SNF; p++) begin
      rd_ctx[1+p] = sn_head[p].ctx;
      rd_sel[1+p] = sn_head[p].sel;
    end
  end

  // A read waits while a beat of its context is in the merge stage, and a
  // write in the same cycle is bypassed, so it always sees the merged line.
  always_comb begin
    for (int d = 0; d < NUM_RD; d++) begin
      rd_row[d]    = {i_ctx_buf[rd_ctx[d]][rd_sel[d]], cmd_beat_r[d]};
      rd_room[d]   = (32'(out_count[d]) + 32'(rd_valid_r && (rd_dest_r == RD_W'(d))))
                   < OUT_DEPTH;
      rd_hazard[d] = i_merge_valid && (i_merge_ctx == rd_ctx[d]);
      rd_req[d]    = !cmd_empty[d] && rd_room[d] && !rd_hazard[d];
    end
  end

  kh_rr_arb #(
      .N(NUM_RD)
  ) u_rd_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (rd_req),
      .i_advance(rd_port_free),
      .o_gnt    (rd_gnt),
      .o_gnt_idx(rd_pick)
  );

  always_comb begin
    rd_sel_row = '0;
    rd_sel_ctx = '0;
    rd_sel_hdr = '0;
    for (int d = 0; d < NUM_RD; d++) begin
      if (rd_gnt[d]) begin
        rd_sel_row = rd_row[d];
        rd_sel_ctx = rd_ctx[d];
        rd_sel_hdr = rd_hdr[d];
      end
    end
  end

  // The grant is made without the merge stage's read, which comes late in the
  // cycle, and is dropped when that read or the atomic unit takes the port.
  // The header path then starts at the command heads alone.
  assign rd_port_free = !i_merge_read && !i_amo_read;
  assign rd_go        = (|rd_gnt) && rd_port_free;
  assign rd_used      = rd_go ? rd_gnt : '0;
  assign cmd_pop      = rd_used & cmd_beat_r;
  assign o_rd_go      = rd_go;
  assign o_rd_row     = rd_sel_row;

  // Beat headers
  always_comb begin
    for (int d = 0; d < NUM_RD; d++) begin
      rd_hdr[d]          = '0;
      rd_hdr[d].src_id   = NODE_HN;
      rd_hdr[d].home_nid = NODE_HN;
      rd_hdr[d].data_id  = cmd_beat_r[d];
      rd_hdr[d].poison   = i_line_poison[rd_row[d]];
    end

    rd_hdr[0].opcode   = DAT_COMP_DATA;
    rd_hdr[0].tgt_id   = kh_node_id_t'(send_head.port);
    rd_hdr[0].txn_id   = send_head.txn_id;
    rd_hdr[0].dbid     = kh_txn_id_t'(send_head.ctx);
    rd_hdr[0].resp     = send_head.resp;
    rd_hdr[0].resp_err = send_head.resp_err;
    rd_hdr[0].be       = '1;

    for (int p = 0; p < NUM_SNF; p++) begin
      rd_hdr[1+p].opcode = DAT_NCB_WR_DATA;
      rd_hdr[1+p].tgt_id = kh_sn_node(SNF_W'(p));
      rd_hdr[1+p].txn_id = sn_head[p].dbid;
      for (int b = 0; b < BE_W; b++) begin
        rd_hdr[1+p].be[b] = (i_line_level[rd_row[1+p]][b*LEVEL_W+:LEVEL_W] != LEVEL_EMPTY);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      cmd_beat_r <= '0;
    end else begin
      rd_valid_r <= rd_go;
      cmd_beat_r <= cmd_beat_r ^ rd_used;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|rd_gnt) begin
      rd_dest_r   <= rd_pick;
      rd_bypass_r <= i_ram_we && (i_ram_waddr == rd_sel_row);
      rd_ctx_r    <= rd_sel_ctx;
      rd_hdr_r    <= rd_sel_hdr;
    end
  end

  // ---------------------------------------------------------------------------
  // Data out
  // ---------------------------------------------------------------------------

  kh_dat_flit_t              rd_beat;
  logic         [ OUT_W-1:0] out_head    [NUM_RD];
  kh_dat_flit_t [NUM_RD-1:0] out_flit;
  kh_ctx_t                   out_ctx     [NUM_RD];
  logic         [NUM_RD-1:0] out_empty;
  logic         [NUM_RD-1:0] out_valid;
  logic         [NUM_RD-1:0] out_ready;
  logic         [NUM_RD-1:0] out_pop;
  logic         [NUM_RD-1:0] sent_pend_r;
  kh_ctx_t                   sent_ctx_r  [NUM_RD];

  always_comb begin
    rd_beat      = rd_hdr_r;
    rd_beat.data = rd_bypass_r ? i_last_data : i_ram_rdata;
  end

  assign out_ready = {i_sn_dat_ready, i_rn_dat_ready};

  for (genvar d = 0; d < NUM_RD; d++) begin : g_out
    kh_fifo #(
        .WIDTH(OUT_W),
        .DEPTH(OUT_DEPTH)
    ) u_out_q (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_push(rd_valid_r && (rd_dest_r == RD_W'(d))),
        .i_data({rd_ctx_r, rd_beat}),
        .i_pop(out_pop[d]),
        .o_data(out_head[d]),
        .o_empty(out_empty[d]),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_full(),  // room is counted with the read in flight
        /* verilator lint_on PINCONNECTEMPTY */
        .o_count(out_count[d])
    );

    assign {out_ctx[d], out_flit[d]} = out_head[d];

    // A last beat waits until the sent event of the one before it has gone
    assign out_valid[d] = !out_empty[d]
                       && !(out_flit[d].data_id == BEAT_W'(BEATS - 1) && sent_pend_r[d]);
    assign out_pop[d] = out_valid[d] && out_ready[d];
  end

  assign o_rn_dat_valid = out_valid[0];
  assign o_rn_dat_flit  = out_flit[0];
  assign o_sn_dat_valid = out_valid[NUM_RD-1:1];
  assign o_sn_dat_flit  = out_flit[NUM_RD-1:1];

  // ---------------------------------------------------------------------------
  // Sent events
  // ---------------------------------------------------------------------------

  logic [NUM_RD-1:0] sent_gnt;
  logic [  RD_W-1:0] sent_pick;

  kh_rr_arb #(
      .N(NUM_RD)
  ) u_sent_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (sent_pend_r),
      .i_advance(1'b1),
      .o_gnt    (sent_gnt),
      .o_gnt_idx(sent_pick)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_pend_r <= '0;
    end else begin
      for (int d = 0; d < NUM_RD; d++) begin
        if (out_pop[d] && out_flit[d].data_id == BEAT_W'(BEATS - 1)) begin
          sent_pend_r[d] <= 1'b1;
        end else if (sent_gnt[d]) begin
          sent_pend_r[d] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NUM_RD; d++) begin
      // Only the last beat names the line, since a first beat of the next
      // line may leave while this event still waits for the arbiter
      if (out_pop[d] && out_flit[d].data_id == BEAT_W'(BEATS - 1)) sent_ctx_r[d] <= out_ctx[d];
    end
  end

  assign o_sent_evt_valid = |sent_pend_r;
  always_comb begin
    o_sent_evt.ctx = '0;
    for (int d = 0; d < NUM_RD; d++) begin
      if (sent_gnt[d]) o_sent_evt.ctx = sent_ctx_r[d];
    end
  end

  assign o_sent_evt.dest = (sent_pick == '0) ? SENT_TO_RN : SENT_TO_SN;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  assign o_busy = !(&cmd_empty) || rd_valid_r || !(&out_empty) || (|sent_pend_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_go |-> (i_ctx_count[rd_sel_ctx] != '0) && i_used[rd_sel_row[ROW_W-1:BEAT_W]]);
  a_read_sel_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_go |-> (i_ctx_count[rd_sel_ctx] > COUNT_W'(rd_sel[rd_pick])));
  a_send_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_send_valid && !o_send_ready |=> i_send_valid && $stable(
      i_send
  ));
  a_rn_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rn_dat_valid && !i_rn_dat_ready |=> o_rn_dat_valid && $stable(
      o_rn_dat_flit
  ));
  a_free_not_sending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid && !cmd_empty[0] |-> send_head.ctx != i_free_ctx);

  for (genvar p = 0; p < NUM_SNF; p++) begin : g_sn_check
    a_free_not_writing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid && !cmd_empty[1+p] |-> sn_head[p].ctx != i_free_ctx);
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
