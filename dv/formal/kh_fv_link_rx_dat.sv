// =============================================================================
// kh_fv_link_rx_dat.sv  Formal harness of the data receive channel
// =============================================================================

module kh_fv_link_rx_dat #(
    parameter string PROPERTY = "all",
    parameter int    DEPTH    = 3
) (
    input logic       i_clk,
    input logic       i_req_change,
    input logic       i_hold,
    input logic       i_send,
    input logic [1:0] i_flit,
    input logic       i_ready,
    input logic       i_drop,
    input logic       i_watch
);

  import kh_pkg::*;

  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int IDX_W = $clog2(DEPTH);
  localparam int WIDTH = 2;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  logic init_r = 1'b1;
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    init_q <= init_r;
  end
  assign rst_n = !init_r;

  // ---------------------------------------------------------------------------
  // Transmitting partner
  // ---------------------------------------------------------------------------

  // The partner raises its request only in STOP and drops it only in RUN,
  // sends a flit only on a credit it holds, and returns every held credit
  // in DEACTIVATE
  logic             req_r;
  logic             ack;
  logic             run;
  logic             crd_clear;
  logic [CNT_W-1:0] held_r;
  logic             lcrdv;
  logic             flitv;
  logic             partner_run;
  logic             partner_deact;

  assign partner_run   = req_r && ack;
  assign partner_deact = !req_r && ack;
  assign flitv         = (held_r != '0) && ((partner_run && i_send) || partner_deact);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      req_r <= 1'b0;
    end else if (i_req_change && (req_r == ack)) begin
      req_r <= !req_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) held_r <= '0;
    else held_r <= held_r + CNT_W'(lcrdv) - CNT_W'(flitv);
  end

  // ---------------------------------------------------------------------------
  // Design: the link state machine and the data channel
  // ---------------------------------------------------------------------------

  logic                       ctl_busy;
  logic                       stopped;
  kh_link_state_e             state;
  logic                       chan_busy;
  logic                       push;
  logic                       no_credit;
  logic                       valid;
  logic           [WIDTH-1:0] flit_out;
  logic                       cg_en;

  // The enable holds exactly the terms the link takes from one port
  assign cg_en = ctl_busy || chan_busy || flitv || lcrdv;

  kh_link_rx_ctl #(
      .CHANNELS(1)
  ) u_ctl (
      .i_clk      (i_clk),
      .i_gclk     (i_clk),
      .i_cg_en    (cg_en),
      .i_rst_n    (rst_n),
      .i_req      (req_r),
      .i_hold     (i_hold),
      .i_crd_clear(crd_clear),
      .o_ack      (ack),
      .o_run      (run),
      .o_state    (state),
      .o_stopped  (stopped),
      .o_busy     (ctl_busy)
  );

  // The upper flit bit is held in the head register, the lower one is read
  // through the read select
  kh_link_rx_chan #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .HEAD_MASK(2'b10)
  ) u_chan (
      .i_clk        (i_clk),
      .i_gclk       (i_clk),
      .i_cg_en      (cg_en),
      .i_rst_n      (rst_n),
      .i_run        (run),
      .i_flitv      (flitv),
      .i_flit       (i_flit),
      .i_lcrd_return(partner_deact),
      .i_drop       (i_drop),
      .o_lcrdv      (lcrdv),
      .o_valid      (valid),
      .o_flit       (flit_out),
      .i_ready      (i_ready),
      .o_push       (push),
      .o_no_credit  (no_credit),
      .o_crd_clear  (crd_clear),
      .o_busy       (chan_busy)
  );

  // Buffer internals
  logic [DEPTH-1:0]            rd_sel;
  logic [DEPTH-1:0]            wr_sel;
  logic [CNT_W-1:0]            count;
  logic [DEPTH-1:0]            entry_write;
  logic [DEPTH-1:0]            entry_cg_en;
  logic [DEPTH-1:0][WIDTH-1:0] entry_flit;

  assign rd_sel      = u_chan.g_buffer.rd_sel_r;
  assign wr_sel      = u_chan.g_buffer.wr_sel_r;
  assign count       = u_chan.g_buffer.count_r;
  assign entry_write = u_chan.g_buffer.entry_write;
  assign entry_cg_en = u_chan.g_buffer.entry_cg_en;

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    assign entry_flit[e] = u_chan.g_buffer.entry_flit[e];
  end

  // ---------------------------------------------------------------------------
  // Reference ring
  // ---------------------------------------------------------------------------

  // Read and write indices kept apart from the design, moved by its push and
  // by the consumer's ready on a non-empty reference
  logic             pop;
  logic [IDX_W-1:0] rd_idx_r;
  logic [IDX_W-1:0] wr_idx_r;
  logic [CNT_W-1:0] ref_count_r;
  logic [DEPTH-1:0] live;

  assign pop = i_ready && (ref_count_r != '0);

  function automatic logic [IDX_W-1:0] next_idx(input logic [IDX_W-1:0] idx);
    if (idx == IDX_W'(DEPTH - 1)) return '0;
    return idx + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rd_idx_r    <= '0;
      wr_idx_r    <= '0;
      ref_count_r <= '0;
    end else begin
      if (pop) rd_idx_r <= next_idx(rd_idx_r);
      if (push) wr_idx_r <= next_idx(wr_idx_r);
      ref_count_r <= ref_count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // An entry is live from the push that writes it to the pop that reads it
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      live[e] = ((e + DEPTH - int'(rd_idx_r)) % DEPTH) < int'(ref_count_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------

  logic                        rst_q;
  logic [DEPTH-1:0]            live_q;
  logic [DEPTH-1:0]            entry_cg_en_q;
  logic [DEPTH-1:0][WIDTH-1:0] entry_flit_q;

  always_ff @(posedge i_clk) begin
    rst_q         <= rst_n;
    live_q        <= live;
    entry_cg_en_q <= entry_cg_en;
    entry_flit_q  <= entry_flit;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Credits out plus flits buffered never exceed the buffer, and a credit is
  // granted only in RUN
  if (PROPERTY == "all" || PROPERTY == "credit_bound") begin : g_credit_bound
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert ((int'(u_chan.crd_out_r) + int'(count)) <= DEPTH);
        if (lcrdv) assert (run);
      end
    end
  end

  // Every credit granted is held by the partner or has come back, every flit
  // sent on a credit is taken, and the acknowledge falls only once every
  // credit is back
  if (PROPERTY == "all" || PROPERTY == "credit_return") begin : g_credit_return
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert (u_chan.crd_out_r == held_r);
        assert (!no_credit);
        if (flitv && !partner_deact && !i_drop) assert (push);
        if (flitv && (partner_deact || i_drop)) assert (!push);
        if (!ack && !req_r) assert ((held_r == '0) && crd_clear);
      end
    end
  end

  // Exactly one entry is written for each flit taken, at the write index, and
  // never a live one. A live entry keeps its flit.
  if (PROPERTY == "all" || PROPERTY == "write_once") begin : g_write_once
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert (entry_write == (u_chan.take ? (DEPTH'(1) << wr_idx_r) : '0));
        assert ((entry_write & live) == '0);
        assert ((entry_cg_en & live) == '0);
      end
      if (rst_n && rst_q) begin
        for (int e = 0; e < DEPTH; e++) begin
          if (live_q[e]) assert (entry_flit[e] == entry_flit_q[e]);
        end
      end
    end
  end

  // No register of the state machine or of the channel changes while the
  // channel enable is low, and no entry while its own enable is low
  if (PROPERTY == "all" || PROPERTY == "cg_hold") begin : g_cg_hold
    always_ff @(posedge i_clk) begin
      if (rst_n && !cg_en) begin
        assert (u_ctl.ack_nxt == u_ctl.ack_r);
        assert (u_ctl.run_nxt == u_ctl.run_r);
        assert (u_chan.crd_out_nxt == u_chan.crd_out_r);
        assert (u_chan.offer_nxt == u_chan.offer_r);
        assert (u_chan.g_buffer.rd_sel_nxt == rd_sel);
        assert (u_chan.g_buffer.wr_sel_nxt == wr_sel);
        assert (u_chan.g_buffer.count_nxt == count);
        assert (!u_chan.g_buffer.head_load);
        assert (!push && !(i_ready && valid));
      end
      if (rst_n) begin
        for (int e = 0; e < DEPTH; e++) begin
          if (entry_write[e]) assert (entry_cg_en[e]);
        end
      end
      if (rst_n && rst_q) begin
        for (int e = 0; e < DEPTH; e++) begin
          if (!entry_cg_en_q[e]) assert (entry_flit[e] == entry_flit_q[e]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watched flit
  // ---------------------------------------------------------------------------

  // The solver picks one flit as it is taken. The flits ahead of it are
  // counted down as they leave, and it must be the head when none is left.
  logic             watch_r;
  logic [WIDTH-1:0] watch_flit_r;
  logic [CNT_W-1:0] ahead_r;
  logic             chan_pop;

  assign chan_pop = i_ready && valid;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_r <= 1'b0;
      ahead_r <= '0;
    end else if (!watch_r) begin
      if (push && i_watch) begin
        watch_r      <= 1'b1;
        watch_flit_r <= i_flit;
        ahead_r      <= count - CNT_W'(chan_pop);
      end
    end else if (chan_pop) begin
      if (ahead_r == '0) watch_r <= 1'b0;
      else ahead_r <= ahead_r - 1'b1;
    end
  end

  // Every flit taken on a credit is held until it leaves, and leaves once,
  // in arrival order
  if (PROPERTY == "all" || PROPERTY == "order") begin : g_order
    always_ff @(posedge i_clk) begin
      if (rst_n && watch_r) begin
        assert (count > ahead_r);
        if (ahead_r == '0) assert (valid && (flit_out == watch_flit_r));
      end
    end
  end

  // Both pointers are one-hot and sit at the reference indices, the count
  // matches the reference, and the pointers meet only when the buffer is
  // empty or full. The held head bit is that of the head entry.
  if (PROPERTY == "all" || PROPERTY == "invariants") begin : g_invariants
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert ((rd_sel != '0) && ((rd_sel & (rd_sel - 1'b1)) == '0));
        assert ((wr_sel != '0) && ((wr_sel & (wr_sel - 1'b1)) == '0));
        assert (rd_sel == (DEPTH'(1) << rd_idx_r));
        assert (wr_sel == (DEPTH'(1) << wr_idx_r));
        assert ((count == ref_count_r) && (count <= CNT_W'(DEPTH)));
        assert (valid == (count != '0));
        if (valid) assert (u_chan.g_buffer.head_r[1] == entry_flit[rd_idx_r][1]);
        assert ((rd_sel == wr_sel) == ((count == '0) || (count == CNT_W'(DEPTH))));
      end
    end
  end

endmodule
