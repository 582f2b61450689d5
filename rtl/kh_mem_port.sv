// =============================================================================
// kh_mem_port.sv  Requester slots and data steering for one SN-F port
// =============================================================================

module kh_mem_port
  import kh_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests routed to this port
    output logic        o_rd_room,
    output logic        o_wr_room,
    output logic        o_wr_room_nxt,
    input  logic        i_rd_take,
    input  kh_mem_rd_t  i_rd,
    input  logic        i_wr_take,
    input  kh_mem_wr_t  i_wr,
    input  logic        i_dec_valid,
    input  kh_mem_dec_t i_dec,
    output logic        o_dec_hit,

    // A request waits for a slot of this port
    input  logic        i_slot_wanted,

    // Requesters with a far atomic that returns data in a slot
    output logic [NUM_RN-1:0] o_amo_rn,

    // Events to the tracker
    output logic        o_rd_evt_valid,
    output kh_mem_evt_t o_rd_evt,
    output logic        o_wr_evt_valid,
    output kh_mem_evt_t o_wr_evt,

    // SN-F channels
    output logic         o_sn_req_valid,
    output kh_req_flit_t o_sn_req_flit,
    input  logic         i_sn_req_ready,
    input  logic         i_sn_rsp_valid,
    input  kh_rsp_flit_t i_sn_rsp_flit,
    input  logic         i_sn_dat_valid,
    input  kh_dat_flit_t i_sn_dat_flit,
    output logic         o_sn_dat_ready,

    // Read data out
    output logic          o_rn_dat_valid,
    output kh_dat_flit_t  o_rn_dat_flit,
    input  kh_dmt_count_t i_rn_dat_count,
    output logic          o_buf_wr_valid,
    output kh_dat_flit_t  o_buf_wr_flit,
    input  logic          i_buf_wr_ready,

    // Write data request to the line buffers
    output logic          o_buf_rd_valid,
    output kh_buf_sn_rd_t o_buf_rd,
    input  logic          i_buf_rd_ready,
    input  logic          i_sent_valid,
    input  kh_ctx_t       i_sent_ctx,
    output logic          o_sent_hit,

    // Errors, held until taken
    output logic        o_rsp_err_valid,
    output kh_err_evt_t o_rsp_err,
    input  logic        i_rsp_err_taken,
    output logic        o_dat_err_valid,
    output kh_err_evt_t o_dat_err,
    input  logic        i_dat_err_taken,

    output logic o_busy,
    output logic o_cg_en
);

  localparam int RD_LIMIT = SN_SLOTS - SN_WR_RESERVE;
  localparam int CNT_W = $clog2(SN_SLOTS + 1);

  localparam kh_node_id_t SN_NODE = NODE_SN_BASE + kh_node_id_t'(PORT);

  typedef logic [SLOT_W-1:0] slot_t;

  function automatic slot_t lowest_index(input logic [SN_SLOTS-1:0] vec);
    slot_t index;
    index = '0;
    for (int i = SN_SLOTS - 1; i >= 0; i--) begin
      if (vec[i]) index = slot_t'(i);
    end
    return index;
  endfunction

  function automatic logic [CNT_W-1:0] count_ones(input logic [SN_SLOTS-1:0] vec);
    logic [CNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < SN_SLOTS; i++) count = count + CNT_W'(vec[i]);
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  logic gclk;

  // Held open in reset for the synchronous reset of the gated registers
  kh_clkgate u_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (o_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------

  logic         [  SN_SLOTS-1:0] busy_r;
  logic         [  SN_SLOTS-1:0] write_r;
  logic         [  SN_SLOTS-1:0] queued_r;
  logic         [  SN_SLOTS-1:0] full_r;
  kh_buf_sel_e                   sel_r         [SN_SLOTS];

  // Read progress
  logic         [  SN_SLOTS-1:0] decided_r;
  logic         [  SN_SLOTS-1:0] dropped_r;
  logic         [  SN_SLOTS-1:0] drop_evt_r;
  logic         [     BEATS-1:0] got_r         [SN_SLOTS];
  kh_rd_dec_e                    action_r      [SN_SLOTS];

  // Write progress
  logic         [  SN_SLOTS-1:0] have_dbid_r;
  logic         [  SN_SLOTS-1:0] have_comp_r;
  logic         [  SN_SLOTS-1:0] buf_rd_pend_r;
  logic         [  SN_SLOTS-1:0] sending_r;

  // Far atomics; amo_data_r marks one that returns CompData
  logic         [  SN_SLOTS-1:0] amo_r;
  logic         [  SN_SLOTS-1:0] amo_data_r;
  kh_req_op_e                    opcode_r      [SN_SLOTS];
  kh_amo_op_e                    amo_op_r      [SN_SLOTS];
  logic         [           2:0] size_r        [SN_SLOTS];
  logic         [LINE_OFS_W-1:0] offset_r      [SN_SLOTS];
  logic         [  SN_SLOTS-1:0] endian_r;

  // Payload
  kh_ctx_t                       ctx_r         [SN_SLOTS];
  kh_line_t                      line_r        [SN_SLOTS];
  logic         [      RN_W-1:0] rn_port_r     [SN_SLOTS];
  kh_txn_id_t                    rn_txn_r      [SN_SLOTS];
  kh_txn_id_t                    dbid_r        [SN_SLOTS];
  kh_resp_t                      resp_r        [SN_SLOTS];
  kh_resp_err_e                  snp_err_r     [SN_SLOTS];

  // ---------------------------------------------------------------------------
  // Slot allocation
  // ---------------------------------------------------------------------------

  logic         [     CNT_W-1:0] read_count;
  slot_t                         alloc_slot;
  logic                          alloc;

  assign read_count = count_ones(busy_r & ~write_r);
  assign alloc_slot = lowest_index(~busy_r);
  assign alloc      = i_rd_take || i_wr_take;

  assign o_wr_room  = !(&busy_r);
  assign o_rd_room  = o_wr_room && (read_count < CNT_W'(RD_LIMIT));

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------

  slot_t head;
  logic  queue_empty;
  logic  queue_push;
  logic  queue_pop;
  logic  head_cancelled;
  logic  head_removed;
  logic  presenting_r;
  logic  bypass;
  logic  bypass_sent;

  // A read that finds the queue empty is presented in the cycle it takes its
  // slot, and queued only if the SN-F port does not take it then. This keeps
  // the registered request off the miss latency.
  assign bypass      = i_rd_take && queue_empty;
  assign bypass_sent = bypass && i_sn_req_ready;
  assign queue_push  = alloc && !bypass_sent;

  kh_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SN_SLOTS)
  ) u_req_q (
      .i_clk  (gclk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (alloc_slot),
      .i_pop  (queue_pop),
      .o_data (head),
      .o_empty(queue_empty),
      // The queue has a place for every slot, so it never fills
      /* verilator lint_off PINCONNECTEMPTY */
      .o_full (),
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // A cancelled read is removed when it reaches the head, unless it was
  // already presented there, because a presented request may not be withdrawn.
  assign head_cancelled = decided_r[head] && (action_r[head] == DEC_CANCEL);
  assign head_removed   = !queue_empty && head_cancelled && !presenting_r;
  assign o_sn_req_valid = bypass || (!queue_empty && (!head_cancelled || presenting_r));
  assign queue_pop      = (!queue_empty && o_sn_req_valid && i_sn_req_ready) || head_removed;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      presenting_r <= 1'b0;
    end else begin
      presenting_r <= o_sn_req_valid && !i_sn_req_ready;
    end
  end

  always_comb begin
    o_sn_req_flit        = '0;
    o_sn_req_flit.src_id = NODE_HN;
    o_sn_req_flit.txn_id = kh_txn_id_t'(head);
    o_sn_req_flit.addr   = {line_r[head], LINE_OFS_W'(0)};
    o_sn_req_flit.size   = 3'd6;
    if (bypass) begin
      o_sn_req_flit.txn_id = kh_txn_id_t'(alloc_slot);
      o_sn_req_flit.addr   = {i_rd.line, LINE_OFS_W'(0)};
      o_sn_req_flit.opcode = REQ_READ_NO_SNP;
    end else if (!write_r[head]) begin
      o_sn_req_flit.opcode = REQ_READ_NO_SNP;
    end else if (amo_r[head]) begin
      o_sn_req_flit.opcode = opcode_r[head];
      o_sn_req_flit.amo_op = amo_op_r[head];
      o_sn_req_flit.addr   = {line_r[head], offset_r[head]};
      o_sn_req_flit.size   = size_r[head];
      o_sn_req_flit.endian = endian_r[head];
    end else if (full_r[head]) begin
      o_sn_req_flit.opcode = REQ_WRITE_NO_SNP_FULL;
    end else begin
      o_sn_req_flit.opcode = REQ_WRITE_NO_SNP_PTL;
    end
  end

  // ---------------------------------------------------------------------------
  // Read decisions
  // ---------------------------------------------------------------------------

  logic [SN_SLOTS-1:0] dec_hit;

  always_comb begin
    for (int s = 0; s < SN_SLOTS; s++) begin
      dec_hit[s] = i_dec_valid && busy_r[s] && !write_r[s] && !decided_r[s]
                && (ctx_r[s] == i_dec.ctx);
    end
  end

  assign o_dec_hit = |dec_hit;

  // ---------------------------------------------------------------------------
  // Read data ingress
  // ---------------------------------------------------------------------------

  // Every known beat is taken as it arrives. A beat whose destination has no
  // room is parked in the slot's rows, so a requester that holds its DAT
  // credits never stalls the SN-F or the reads of other requesters.

  // Only the slot, opcode and DataID of the SN-F beat are read here
  /* verilator lint_off UNUSEDSIGNAL */
  kh_dat_flit_t dat;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t        dat_slot;
  logic         dat_known;
  logic         dat_first;
  logic         dat_deliver;
  logic         dat_take;
  logic         dat_in;
  logic         dat_drop_first;

  logic         dat_err_valid_r;
  kh_err_evt_t  dat_err_r;

  assign dat = i_sn_dat_flit;
  assign dat_slot = dat.txn_id[SLOT_W-1:0];

  assign dat_known = (dat.txn_id[TXN_ID_W-1:SLOT_W] == '0)
                  && busy_r[dat_slot] && (!write_r[dat_slot] || amo_data_r[dat_slot])
                  && !queued_r[dat_slot] && (dat.opcode == DAT_COMP_DATA)
                  && !got_r[dat_slot][dat.data_id];

  // The route is fixed by the first beat and the second beat follows it
  assign dat_first = (got_r[dat_slot] == '0);
  assign dat_deliver = dat_first ? (decided_r[dat_slot] && (action_r[dat_slot] != DEC_CANCEL))
                                 : !dropped_r[dat_slot];

  assign o_sn_dat_ready = dat_known || !dat_err_valid_r;

  assign dat_take = i_sn_dat_valid && o_sn_dat_ready;
  assign dat_in = dat_take && dat_known && dat_deliver;
  assign dat_drop_first = dat_take && dat_known && dat_first && !dat_deliver;

  // ---------------------------------------------------------------------------
  // Parking, drain and outgoing beat
  // ---------------------------------------------------------------------------

  logic         [SN_SLOTS-1:0]           slot_to_buf;
  logic         [SN_SLOTS-1:0][RN_W-1:0] slot_rn;
  logic         [SN_SLOTS-1:0]           slot_complete;
  logic         [SN_SLOTS-1:0]           slot_parked;
  slot_t                                 out_slot;
  logic                                  out_last_load;
  kh_ctx_t                               out_ctx;
  kh_txn_id_t                            out_txn;
  kh_resp_t                              out_resp;
  kh_resp_err_e                          out_snp_err;
  logic                                  out_amo;
  logic                 [SN_SLOTS-1:0]   slot_stuck;
  logic                 [SN_SLOTS-1:0]   slot_flush;
  logic                                  drain_busy;
  logic                                  rd_done;
  kh_ctx_t                               rd_done_ctx;
  logic                                  rd_done_amo;
  kh_resp_err_e                          rd_done_err;

  always_comb begin
    for (int s = 0; s < SN_SLOTS; s++) begin
      slot_to_buf[s]   = (action_r[s] == DEC_TO_BUF);
      slot_rn[s]       = rn_port_r[s];
      slot_complete[s] = &got_r[s];
    end
  end

  kh_mem_drain u_drain (
      .i_clk          (i_clk),
      .i_gclk         (gclk),
      .i_cg_en        (o_cg_en),
      .i_rst_n        (i_rst_n),
      .i_dat_taken    (dat_take && dat_known),
      .i_dat_first    (dat_first),
      .i_dat_deliver  (dat_in),
      .i_dat_flit     (i_sn_dat_flit),
      .i_slot_to_buf  (slot_to_buf),
      .i_slot_rn      (slot_rn),
      .i_slot_complete(slot_complete),
      .o_out_slot     (out_slot),
      .i_out_ctx      (out_ctx),
      .i_out_txn      (out_txn),
      .i_out_resp     (out_resp),
      .i_out_snp_err  (out_snp_err),
      .i_out_amo      (out_amo),
      .o_out_last_load(out_last_load),
      .o_slot_parked  (slot_parked),
      .o_slot_stuck   (slot_stuck),
      .i_slot_flush   (slot_flush),
      .o_done         (rd_done),
      .o_done_ctx     (rd_done_ctx),
      .o_done_amo     (rd_done_amo),
      .o_done_err     (rd_done_err),
      .o_rn_dat_valid (o_rn_dat_valid),
      .o_rn_dat_flit  (o_rn_dat_flit),
      .i_rn_dat_count (i_rn_dat_count),
      .o_buf_wr_valid (o_buf_wr_valid),
      .o_buf_wr_flit  (o_buf_wr_flit),
      .i_buf_wr_ready (i_buf_wr_ready),
      .o_busy         (drain_busy)
  );

  // Slot fields of the outgoing beat
  assign out_ctx     = ctx_r[out_slot];
  assign out_txn     = rn_txn_r[out_slot];
  assign out_resp    = resp_r[out_slot];
  assign out_snp_err = snp_err_r[out_slot];
  assign out_amo     = amo_r[out_slot];

  // ---------------------------------------------------------------------------
  // Reclaim
  // ---------------------------------------------------------------------------

  // While a request waits for a slot here, the lowest stuck read of a
  // confirmed flow gives its slot up. Its line is dropped and RD_DROPPED
  // sends the flow to read it again. A write or far atomic is never taken,
  // because the SN-F has already acted on it. The next reclaim waits until
  // the slot has retired, so one waiting request frees one slot.
  logic  [SN_SLOTS-1:0] reclaim_ok;
  logic                 reclaim;
  slot_t                reclaim_slot;
  logic                 reclaim_valid_r;
  slot_t                reclaim_slot_r;
  logic                 reclaim_retired;

  always_comb begin
    for (int s = 0; s < SN_SLOTS; s++) begin
      reclaim_ok[s] = slot_stuck[s] && busy_r[s] && !write_r[s] && decided_r[s]
                   && (action_r[s] == DEC_CONFIRM) && !dropped_r[s];
    end
  end

  assign reclaim      = i_slot_wanted && !reclaim_valid_r && (reclaim_ok != '0);
  assign reclaim_slot = lowest_index(reclaim_ok);

  always_comb begin
    slot_flush = '0;
    if (reclaim) slot_flush[reclaim_slot] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------

  // Routing and state fields of the SN-F response are not used
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rsp_flit_t rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t        rsp_slot;
  logic         rsp_is_comp;
  logic         rsp_is_dbid;
  logic         rsp_known;
  logic         rsp_comp;
  logic         rsp_dbid;

  assign rsp = i_sn_rsp_flit;
  assign rsp_slot = rsp.txn_id[SLOT_W-1:0];
  assign rsp_is_comp = (rsp.opcode == RSP_COMP) || (rsp.opcode == RSP_COMP_DBID_RESP);
  assign rsp_is_dbid = (rsp.opcode == RSP_DBID_RESP) || (rsp.opcode == RSP_COMP_DBID_RESP);

  assign rsp_known = (rsp.txn_id[TXN_ID_W-1:SLOT_W] == '0)
                  && busy_r[rsp_slot] && write_r[rsp_slot] && !queued_r[rsp_slot]
                  && (rsp_is_comp || rsp_is_dbid)
                  && !(rsp_is_comp && (have_comp_r[rsp_slot] || amo_data_r[rsp_slot]))
                  && !(rsp_is_dbid && have_dbid_r[rsp_slot]);

  assign rsp_comp = i_sn_rsp_valid && rsp_known && rsp_is_comp;
  assign rsp_dbid = i_sn_rsp_valid && rsp_known && rsp_is_dbid;

  // ---------------------------------------------------------------------------
  // Buffer read requests
  // ---------------------------------------------------------------------------

  logic          buf_rd_valid_r;
  kh_buf_sn_rd_t buf_rd_r;
  slot_t         buf_rd_pick;
  logic          buf_rd_load;

  assign buf_rd_pick = lowest_index(buf_rd_pend_r);
  assign buf_rd_load = (|buf_rd_pend_r) && (!buf_rd_valid_r || i_buf_rd_ready);

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      buf_rd_valid_r <= 1'b0;
    end else if (buf_rd_load) begin
      buf_rd_valid_r <= 1'b1;
    end else if (i_buf_rd_ready) begin
      buf_rd_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge gclk) begin
    if (buf_rd_load) begin
      buf_rd_r.ctx  <= ctx_r[buf_rd_pick];
      buf_rd_r.sel  <= sel_r[buf_rd_pick];
      buf_rd_r.dbid <= dbid_r[buf_rd_pick];
    end
  end

  assign o_buf_rd_valid = buf_rd_valid_r;
  assign o_buf_rd       = buf_rd_r;

  // ---------------------------------------------------------------------------
  // Write data sent
  // ---------------------------------------------------------------------------

  logic [SN_SLOTS-1:0] sent_hit;

  always_comb begin
    for (int s = 0; s < SN_SLOTS; s++) begin
      sent_hit[s] = i_sent_valid && sending_r[s] && (ctx_r[s] == i_sent_ctx);
    end
  end

  assign o_sent_hit = |sent_hit;

  // ---------------------------------------------------------------------------
  // Slot update
  // ---------------------------------------------------------------------------

  logic  [SN_SLOTS-1:0] retire;
  slot_t                drop_pick;
  logic                 drop_emit;
  logic                 done_valid_r;

  assign drop_pick = lowest_index(drop_evt_r);
  assign drop_emit = (|drop_evt_r) && !done_valid_r;

  // The SN-F holds a write's TxnID until every data beat has arrived, so a
  // write slot stays busy until its last beat has left the line buffers. A far
  // atomic that returns data counts its delivered CompData as its Comp.
  always_comb begin
    for (int s = 0; s < SN_SLOTS; s++) begin
      retire[s] = busy_r[s] && (write_r[s]
          ? (have_comp_r[s] && have_dbid_r[s] && !buf_rd_pend_r[s] && !sending_r[s])
          : (dropped_r[s] && (&got_r[s]) && decided_r[s] && !drop_evt_r[s]));
    end
  end

  // Busy slots of the next cycle, which also give the write room of the next
  // cycle to the request register. A read slot freed by its last beat comes
  // late from the line buffers' write grant, so it is added to the room last.
  logic [SN_SLOTS-1:0] busy_base;
  logic [SN_SLOTS-1:0] busy_nxt;
  logic                read_done;

  assign reclaim_retired = reclaim_valid_r && retire[reclaim_slot_r];

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      reclaim_valid_r <= 1'b0;
    end else if (reclaim) begin
      reclaim_valid_r <= 1'b1;
    end else if (reclaim_retired) begin
      reclaim_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge gclk) begin
    if (reclaim) reclaim_slot_r <= reclaim_slot;
  end

  always_comb begin
    busy_base = busy_r & ~retire;
    if (alloc) busy_base[alloc_slot] = 1'b1;
    if (head_removed) busy_base[head] = 1'b0;
  end

  // The outgoing slot is known ahead of the line buffers' write ready, which
  // reaches the last beat's load alone, so it is decoded first
  logic [SN_SLOTS-1:0] out_read_last;
  logic [SN_SLOTS-1:0] out_write_last;

  always_comb begin
    for (int s = 0; s < SN_SLOTS; s++) begin
      out_read_last[s]  = (out_slot == slot_t'(s)) && !write_r[s];
      out_write_last[s] = (out_slot == slot_t'(s)) && write_r[s];
    end
  end

  assign read_done = out_last_load && (out_read_last != '0);
  assign busy_nxt  = busy_base & ~(out_read_last & {SN_SLOTS{out_last_load}});

  assign o_wr_room_nxt = !(&busy_base) || read_done;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      busy_r        <= '0;
      queued_r      <= '0;
      decided_r     <= '0;
      dropped_r     <= '0;
      drop_evt_r    <= '0;
      have_dbid_r   <= '0;
      have_comp_r   <= '0;
      buf_rd_pend_r <= '0;
      sending_r     <= '0;
    end else begin
      busy_r <= busy_nxt;

      // Allocation
      if (alloc) begin
        queued_r[alloc_slot]    <= !bypass_sent;
        decided_r[alloc_slot]   <= i_wr_take || (i_rd.mode != RD_SPEC);
        dropped_r[alloc_slot]   <= 1'b0;
        have_dbid_r[alloc_slot] <= 1'b0;
        have_comp_r[alloc_slot] <= 1'b0;
      end

      // Leaving the queue
      if (queue_pop) queued_r[head] <= 1'b0;

      // Decision, taken once; a late one after a dropped first beat is answered
      for (int s = 0; s < SN_SLOTS; s++) begin
        if (dec_hit[s]) begin
          decided_r[s] <= 1'b1;
          if ((dropped_r[s] || (dat_drop_first && dat_slot == slot_t'(s)))
              && i_dec.action != DEC_CANCEL) begin
            drop_evt_r[s] <= 1'b1;
          end
        end
      end
      if (drop_emit) drop_evt_r[drop_pick] <= 1'b0;

      // Read beats
      if (dat_drop_first) dropped_r[dat_slot] <= 1'b1;
      if (reclaim) begin
        dropped_r[reclaim_slot]  <= 1'b1;
        drop_evt_r[reclaim_slot] <= 1'b1;
      end
      for (int s = 0; s < SN_SLOTS; s++) begin
        if (out_last_load && out_write_last[s]) have_comp_r[s] <= 1'b1;
      end

      // Write responses
      if (rsp_comp) have_comp_r[rsp_slot] <= 1'b1;
      if (rsp_dbid) begin
        have_dbid_r[rsp_slot]   <= 1'b1;
        buf_rd_pend_r[rsp_slot] <= 1'b1;
      end
      if (buf_rd_load) buf_rd_pend_r[buf_rd_pick] <= 1'b0;

      // Write data leaving
      sending_r <= sending_r & ~sent_hit;
      if (buf_rd_load) sending_r[buf_rd_pick] <= 1'b1;
    end
  end

  // Payload, written only by the slot owner
  always_ff @(posedge gclk) begin
    if (alloc) begin
      write_r[alloc_slot] <= i_wr_take;
      got_r[alloc_slot]   <= '0;
      if (i_wr_take) begin
        ctx_r[alloc_slot]      <= i_wr.ctx;
        line_r[alloc_slot]     <= i_wr.line;
        full_r[alloc_slot]     <= i_wr.full;
        sel_r[alloc_slot]      <= i_wr.sel;
        amo_r[alloc_slot]      <= i_wr.atomic;
        amo_data_r[alloc_slot] <= kh_mem_wr_amo_data(i_wr);
        opcode_r[alloc_slot]   <= i_wr.opcode;
        amo_op_r[alloc_slot]   <= i_wr.amo_op;
        size_r[alloc_slot]     <= i_wr.size;
        offset_r[alloc_slot]   <= i_wr.offset;
        endian_r[alloc_slot]   <= i_wr.endian;
        rn_port_r[alloc_slot]  <= i_wr.port;
        rn_txn_r[alloc_slot]   <= i_wr.txn_id;
        // A far atomic's CompData is I with the SN-F's RespErr only
        resp_r[alloc_slot]     <= '0;
        snp_err_r[alloc_slot]  <= ERR_OK;
        action_r[alloc_slot]   <= DEC_CONFIRM;
      end else begin
        ctx_r[alloc_slot]      <= i_rd.ctx;
        line_r[alloc_slot]     <= i_rd.line;
        full_r[alloc_slot]     <= 1'b1;
        amo_r[alloc_slot]      <= 1'b0;
        amo_data_r[alloc_slot] <= 1'b0;
        rn_port_r[alloc_slot]  <= i_rd.port;
        rn_txn_r[alloc_slot]   <= i_rd.txn_id;
        resp_r[alloc_slot]     <= i_rd.resp;
        snp_err_r[alloc_slot]  <= i_rd.resp_err;
        action_r[alloc_slot]   <= (i_rd.mode == RD_BUF) ? DEC_TO_BUF : DEC_CONFIRM;
      end
    end

    for (int s = 0; s < SN_SLOTS; s++) begin
      if (dec_hit[s]) begin
        action_r[s] <= i_dec.action;
        if (i_dec.action == DEC_CONFIRM) begin
          resp_r[s]    <= i_dec.resp;
          snp_err_r[s] <= i_dec.resp_err;
        end
      end
    end

    if (dat_take && dat_known) got_r[dat_slot][dat.data_id] <= 1'b1;

    // An error on a far atomic's DBIDResp reaches its requester on CompData
    if (rsp_dbid) begin
      dbid_r[rsp_slot] <= rsp.dbid;
      if (amo_data_r[rsp_slot]) begin
        snp_err_r[rsp_slot] <= kh_worst_err(snp_err_r[rsp_slot], rsp.resp_err);
      end
    end
  end

  // Far data atomics by requester
  always_comb begin
    o_amo_rn = '0;
    for (int s = 0; s < SN_SLOTS; s++) begin
      for (int n = 0; n < NUM_RN; n++) begin
        if (busy_r[s] && amo_data_r[s] && (rn_port_r[s] == RN_W'(n))) o_amo_rn[n] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  kh_mem_evt_t done_r;
  logic        wr_evt_valid_r;
  kh_mem_evt_t wr_evt_r;

  // RD_DONE or AMO_DATA goes out the cycle after delivery and RD_DROPPED
  // takes the gaps.
  // A dropped read keeps its slot until its event has gone out.
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      done_valid_r   <= 1'b0;
      wr_evt_valid_r <= 1'b0;
    end else begin
      done_valid_r   <= rd_done;
      wr_evt_valid_r <= rsp_comp;
    end
  end

  always_ff @(posedge gclk) begin
    if (rd_done) begin
      done_r.ctx      <= rd_done_ctx;
      done_r.kind     <= rd_done_amo ? MEM_EVT_AMO_DATA : MEM_EVT_RD_DONE;
      done_r.resp_err <= rd_done_err;
    end
    if (rsp_comp) begin
      wr_evt_r.ctx      <= ctx_r[rsp_slot];
      wr_evt_r.kind     <= MEM_EVT_WR_COMP;
      wr_evt_r.resp_err <= rsp.resp_err;
    end
  end

  assign o_rd_evt_valid = done_valid_r || drop_emit;

  always_comb begin
    if (done_valid_r) begin
      o_rd_evt = done_r;
    end else begin
      o_rd_evt.ctx      = ctx_r[drop_pick];
      o_rd_evt.kind     = MEM_EVT_RD_DROPPED;
      o_rd_evt.resp_err = ERR_OK;
    end
  end

  assign o_wr_evt_valid = wr_evt_valid_r;
  assign o_wr_evt       = wr_evt_r;

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------

  logic        rsp_err_valid_r;
  kh_err_evt_t rsp_err_r;
  logic        rsp_err_new;
  logic        rsp_err_load;
  logic        dat_err_new;

  // A stray beat waits at the ingress while the last one is unreported. A
  // response cannot wait, so one that finds the register full adds to its
  // count.
  // A write error is logged by the tracker, which knows whether the requester
  // already has its completion, so only strays are reported here
  assign rsp_err_new  = i_sn_rsp_valid && !rsp_known;
  assign rsp_err_load = rsp_err_new && (!rsp_err_valid_r || i_rsp_err_taken);
  assign dat_err_new  = dat_take && !dat_known;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      rsp_err_valid_r <= 1'b0;
      dat_err_valid_r <= 1'b0;
    end else begin
      if (rsp_err_load) begin
        rsp_err_valid_r <= 1'b1;
      end else if (i_rsp_err_taken) begin
        rsp_err_valid_r <= 1'b0;
      end
      if (dat_err_new) begin
        dat_err_valid_r <= 1'b1;
      end else if (i_dat_err_taken) begin
        dat_err_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (rsp_err_load) begin
      rsp_err_r.count <= ERR_CNT_W'(1);
      rsp_err_r.port  <= (RN_W + 1)'(SN_NODE);
      rsp_err_r.kind  <= EVT_ERR_STRAY_RSP;
      rsp_err_r.addr  <= '0;
    end else if (rsp_err_new) begin
      rsp_err_r.count <= rsp_err_r.count + 1'b1;
    end
    if (dat_err_new) begin
      dat_err_r.count <= ERR_CNT_W'(1);
      dat_err_r.kind  <= EVT_ERR_STRAY_DAT;
      dat_err_r.port  <= (RN_W + 1)'(SN_NODE);
      dat_err_r.addr  <= '0;
    end
  end

  assign o_rsp_err_valid = rsp_err_valid_r;
  assign o_rsp_err       = rsp_err_r;
  assign o_dat_err_valid = dat_err_valid_r;
  assign o_dat_err       = dat_err_r;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  logic pending_work;

  assign pending_work = !queue_empty || drain_busy || done_valid_r || wr_evt_valid_r
                     || (|drop_evt_r) || (|buf_rd_pend_r) || buf_rd_valid_r || (|retire)
                     || rsp_err_valid_r || dat_err_valid_r || presenting_r;

  assign o_busy = (|busy_r) || pending_work;
  assign o_cg_en = pending_work || alloc || i_dec_valid || i_sn_rsp_valid || i_sn_dat_valid
                || o_sent_hit;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_rsp_err_count_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_err_valid_r |-> (rsp_err_r.count <= ERR_CNT_W'(2 * NUM_SNF * 2)));

  logic [CNT_W-1:0] busy_count;
  assign busy_count = count_ones(busy_r);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !busy_r[alloc_slot]);
  a_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rd_take && i_wr_take));
  a_read_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_take |-> o_rd_room);
  a_write_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_take |-> o_wr_room);
  a_read_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_count <= CNT_W'(RD_LIMIT));
  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ones(queued_r) <= busy_count);
  a_queued_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (queued_r & ~busy_r) == '0);
  a_dec_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(dec_hit));
  a_sent_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sent_hit));
  a_sending_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sending_r & ~(busy_r & write_r)) == '0);
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sn_req_valid && !i_sn_req_ready |=> o_sn_req_valid && $stable(
      o_sn_req_flit
  ));
  a_sn_dat_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sn_dat_valid && dat_known |-> o_sn_dat_ready);
  a_park_read_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (slot_parked & ~(busy_r & (~write_r | amo_data_r))) == '0);
  a_atomic_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (amo_r & ~write_r & busy_r) == '0);
  a_buf_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_buf_rd_valid && !i_buf_rd_ready |=> o_buf_rd_valid && $stable(
      o_buf_rd
  ));
  a_delivered_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dat_take && dat_known && dat_deliver |-> decided_r[dat_slot]);

  // Clock-gate hold
  logic slot_write;
  assign slot_write = alloc || (retire != '0) || queue_pop || head_removed || (dec_hit != '0)
                   || drop_emit || dat_drop_first || out_last_load
                   || rsp_comp || rsp_dbid || buf_rd_load || (sent_hit != '0) || reclaim;

  // Reclaim: one in flight, of a dropped read that has not yet retired
  a_reclaim_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reclaim |-> !reclaim_valid_r)
  else $error("second reclaim while one is in flight");
  a_reclaim_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reclaim_valid_r |-> busy_r[reclaim_slot_r] && !write_r[reclaim_slot_r]
                        && dropped_r[reclaim_slot_r] && !slot_parked[reclaim_slot_r]);
  a_reclaim_flushes_stuck :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (slot_flush & ~slot_stuck) == '0 && $onehot0(slot_flush));
  a_reclaim_one_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reclaim |=> drop_evt_r[$past(reclaim_slot)] && dropped_r[$past(reclaim_slot)]);
  a_cg_hold_reclaim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reclaim || reclaim_retired |-> o_cg_en)
  else $error("memory port reclaim state changes with its clock enable low");

  a_wr_room_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_room_nxt == !(&busy_nxt));
  a_cg_hold_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_write |-> o_cg_en)
  else $error("memory port slot state changes with its clock enable low");
  a_cg_hold_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc || (dec_hit != '0) || (dat_take && dat_known) || rsp_dbid |-> o_cg_en)
  else $error("memory port slot payload written with its clock enable low");
  a_bypass_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass |-> !presenting_r);
  a_cg_hold_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc || queue_pop || ((o_sn_req_valid && !i_sn_req_ready) != presenting_r) |-> o_cg_en)
  else $error("memory port request queue changes with its clock enable low");
  a_cg_hold_buf_rd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_rd_load || (buf_rd_valid_r && i_buf_rd_ready) |-> o_cg_en)
  else $error("memory port buffer read request changes with its clock enable low");
  a_cg_hold_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_done || done_valid_r || rsp_comp || wr_evt_valid_r |-> o_cg_en)
  else $error("memory port event registers change with its clock enable low");
  a_cg_hold_errors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_err_new || dat_err_new || (rsp_err_valid_r && i_rsp_err_taken)
    || (dat_err_valid_r && i_dat_err_taken) |-> o_cg_en)
  else $error("memory port error registers change with its clock enable low");
`endif

endmodule
