// =============================================================================
// kh_sva_link_rx_dat.sv  Data receive buffer properties for simulation
// =============================================================================

module kh_sva_link_rx_dat #(
    parameter  int WIDTH     = 8,
    parameter  int DEPTH     = 4,
    parameter  bit EVENT     = 1'b0,
    parameter  bit HEAD_PAIR = 1'b0,
    localparam int CNT_W     = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_cg_en,
    input logic             i_run,
    input logic             i_flitv,
    input logic [WIDTH-1:0] i_flit,
    input logic             i_lcrd_return,
    input logic             i_drop,
    input logic             i_ready,
    input logic             o_lcrdv,
    input logic             o_valid,
    input logic [WIDTH-1:0] o_flit,
    input logic             o_push,
    input logic             take,
    input logic [CNT_W-1:0] crd_out_r,
    input logic [CNT_W-1:0] crd_out_nxt,
    input logic             offer_r,
    input logic             offer_nxt
);

  // The buffer's own signals are reached by name from its generate block,
  // which only the data channels have
  if (!EVENT && !HEAD_PAIR) begin : g_check
    localparam int IDX_W = $clog2(DEPTH);

    logic [DEPTH-1:0]            rd_sel_r;
    logic [DEPTH-1:0]            rd_sel_nxt;
    logic [DEPTH-1:0]            wr_sel_r;
    logic [DEPTH-1:0]            wr_sel_nxt;
    logic [CNT_W-1:0]            count_r;
    logic [CNT_W-1:0]            count_nxt;
    logic [DEPTH-1:0]            entry_write;
    logic [DEPTH-1:0]            entry_cg_en;
    logic [DEPTH-1:0][WIDTH-1:0] entry_flit;

    assign rd_sel_r    = kh_link_rx_chan.g_buffer.rd_sel_r;
    assign rd_sel_nxt  = kh_link_rx_chan.g_buffer.rd_sel_nxt;
    assign wr_sel_r    = kh_link_rx_chan.g_buffer.wr_sel_r;
    assign wr_sel_nxt  = kh_link_rx_chan.g_buffer.wr_sel_nxt;
    assign count_r     = kh_link_rx_chan.g_buffer.count_r;
    assign count_nxt   = kh_link_rx_chan.g_buffer.count_nxt;
    assign entry_write = kh_link_rx_chan.g_buffer.entry_write;
    assign entry_cg_en = kh_link_rx_chan.g_buffer.entry_cg_en;

    for (genvar e = 0; e < DEPTH; e++) begin : g_entry
      assign entry_flit[e] = kh_link_rx_chan.g_buffer.entry_flit[e];
    end

    // -------------------------------------------------------------------------
    // Reference ring
    // -------------------------------------------------------------------------

    logic                        pop;
    logic [IDX_W-1:0]            rd_idx_r;
    logic [IDX_W-1:0]            wr_idx_r;
    logic [CNT_W-1:0]            ref_count_r;
    logic [DEPTH-1:0][WIDTH-1:0] ref_flit_r;
    logic [DEPTH-1:0]            live;
    logic [  CNT_W:0]            held_r;
    logic                        pointers_onehot;
    logic [DEPTH-1:0]            entry_known;
    logic [DEPTH-1:0][WIDTH-1:0] entry_flit_q;

    assign pop = i_ready && (ref_count_r != '0);

    function automatic logic [IDX_W-1:0] next_idx(input logic [IDX_W-1:0] idx);
      if (idx == IDX_W'(DEPTH - 1)) return '0;
      return idx + 1'b1;
    endfunction

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_idx_r    <= '0;
        wr_idx_r    <= '0;
        ref_count_r <= '0;
        held_r      <= '0;
      end else begin
        if (pop) rd_idx_r <= next_idx(rd_idx_r);
        if (o_push) wr_idx_r <= next_idx(wr_idx_r);
        ref_count_r <= ref_count_r + CNT_W'(o_push) - CNT_W'(pop);
        held_r      <= held_r + (CNT_W + 1)'(o_lcrdv) - (CNT_W + 1)'(take);
      end
    end

    always_ff @(posedge i_clk) begin
      if (o_push) ref_flit_r[wr_idx_r] <= i_flit;
    end

    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        live[e]        = ((e + DEPTH - int'(rd_idx_r)) % DEPTH) < int'(ref_count_r);
        entry_known[e] = !$isunknown(entry_flit[e]);
      end
    end

    assign pointers_onehot = $onehot(rd_sel_r) && $onehot(wr_sel_r);

    always_ff @(posedge i_clk) begin
      entry_flit_q <= entry_flit;
    end

    // -------------------------------------------------------------------------
    // Properties
    // -------------------------------------------------------------------------

    a_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((int'(crd_out_r) + int'(count_r)) <= DEPTH) && (!o_lcrdv || i_run))
    else $error("data buffer credits out exceed its free entries");

    a_credit_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((CNT_W + 1)'(crd_out_r) == held_r) &&
      (o_push == (take && !i_lcrd_return && !i_drop)))
    else $error("data buffer credit lost or flit on a credit not pushed");

    a_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid == (ref_count_r != '0)) && (!o_valid || (o_flit === ref_flit_r[rd_idx_r])))
    else $error("data buffer presents a flit out of arrival order");

    a_write_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (entry_write == (take ? (DEPTH'(1) << wr_idx_r) : '0)) && ((entry_cg_en & live) == '0))
    else $error("data buffer entry written other than once per flit");

    a_cg_hold_buffer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((crd_out_nxt != crd_out_r) || (offer_nxt != offer_r) || (rd_sel_nxt != rd_sel_r) ||
       (wr_sel_nxt != wr_sel_r) || (count_nxt != count_r)) |-> i_cg_en)
    else $error("data buffer changes with the channel clock enable low");

    a_invariants :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pointers_onehot && (rd_sel_r == (DEPTH'(1) << rd_idx_r)) && (wr_sel_r == (DEPTH'(1) << wr_idx_r)) &&
      (count_r == ref_count_r) && (int'(count_r) <= DEPTH))
    else $error("data buffer pointers or count disagree with the reference");

    for (genvar e = 0; e < DEPTH; e++) begin : g_entry_check
      a_cg_hold_entry :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (entry_write[e] |-> entry_cg_en[e]) and
        ((live[e] || (!entry_cg_en[e] && entry_known[e])) |=> (entry_flit[e] === entry_flit_q[e])))
      else $error("data buffer entry changes with its clock enable low or while live");
    end
  end

endmodule

bind kh_link_rx_chan kh_sva_link_rx_dat #(
    .WIDTH    (WIDTH),
    .DEPTH    (DEPTH),
    .EVENT    (EVENT),
    .HEAD_PAIR(HEAD_PAIR)
) u_sva_link_rx_dat (.*);
