// =============================================================================
// kh_sf_vb.sv  Snoop-filter victim buffer with take-back compare
// =============================================================================

module kh_sf_vb
  import kh_pkg::*;
  import kh_sf_pkg::*;
(
    input  logic i_clk,
    input  logic i_gclk,
    input  logic i_cg_en,
    input  logic i_rst_n,
    output logic o_pending,

    input  logic        [SF_BANKS-1:0] i_lkup_valid,
    input  kh_line_t    [SF_BANKS-1:0] i_lkup_line,
    input  logic        [  NUM_VB-1:0] i_busy,
    output kh_sf_take_t [SF_BANKS-1:0] o_take,
    input  logic        [SF_BANKS-1:0] i_take_done,

    output logic                     o_has_free,
    output logic          [VB_W-1:0] o_free_idx,
    output logic        [NUM_VB-1:0] o_free_mask,
    output logic [SF_BANKS-1:0][NUM_VB-1:0] o_take_mask,
    input  logic                     i_wr_valid,
    input  kh_sf_victim_t            i_wr,
    input  logic        [NUM_VB-1:0] i_wr_mask,

    input logic            i_free_valid,
    input logic [VB_W-1:0] i_free,

    input logic        i_clear_valid,
    input kh_rnf_vec_t i_clear_nodes,

    output logic [NUM_VB-1:0] o_valid
);

  logic        [  NUM_VB-1:0]             stored_r;
  logic        [  NUM_VB-1:0]             taken_r;
  logic        [  NUM_VB-1:0]             valid_r;
  kh_line_t                               line_r    [NUM_VB];
  kh_rnf_vec_t                            presence_r[NUM_VB];
  logic        [  NUM_VB-1:0]             uniq_r;

  // The victim's line, presence and state are written a cycle after its grant,
  // which arrives late from the banks' L2 stages. Until then the compare and
  // the take-back read the pending copy.
  logic                                   pend_r;
  logic        [  NUM_VB-1:0]             pend_entry_r;
  kh_sf_victim_t                          pend_wr_r;

  // ---------------------------------------------------------------------------
  // Take-back compare
  // ---------------------------------------------------------------------------

  // Entries whose back-invalidation has started are out of reach
  logic        [SF_BANKS-1:0][NUM_VB-1:0] match;
  logic        [SF_BANKS-1:0]             pend_match;
  logic                                   line_equal;
  kh_rnf_vec_t                            entry_presence;
  logic                                   entry_uniq;

  always_comb begin
    for (int b = 0; b < SF_BANKS; b++) begin
      pend_match[b] = pend_r && (pend_wr_r.line == i_lkup_line[b]);
      o_take[b]     = '0;
      for (int v = 0; v < NUM_VB; v++) begin
        line_equal     = pend_entry_r[v] ? pend_match[b] : (line_r[v] == i_lkup_line[b]);
        entry_presence = pend_entry_r[v] ? pend_wr_r.presence : presence_r[v];
        entry_uniq     = pend_entry_r[v] ? pend_wr_r.uniq : uniq_r[v];
        match[b][v]    = i_lkup_valid[b] && valid_r[v] && !i_busy[v] && line_equal;
        if (match[b][v]) begin
          o_take[b].valid    = 1'b1;
          o_take[b].idx      = VB_W'(v);
          o_take[b].presence = entry_presence;
          o_take[b].uniq     = entry_uniq;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation and release
  // ---------------------------------------------------------------------------

  logic [NUM_VB-1:0] take_free;
  logic [NUM_VB-1:0] done_free;
  logic [NUM_VB-1:0] write_mask;

  always_comb begin
    o_has_free  = 1'b0;
    o_free_idx  = '0;
    o_free_mask = '0;
    for (int v = NUM_VB - 1; v >= 0; v--) begin
      if (!valid_r[v]) begin
        o_has_free  = 1'b1;
        o_free_idx  = VB_W'(v);
        o_free_mask = NUM_VB'(1) << v;
      end
    end
  end

  assign o_take_mask = match;

  always_comb begin
    take_free  = '0;
    write_mask = i_wr_mask;
    done_free  = i_free_valid ? NUM_VB'(1) << i_free : '0;
    for (int b = 0; b < SF_BANKS; b++) begin
      if (i_take_done[b]) take_free[o_take[b].idx] = 1'b1;
    end
  end

  // A swap rewrites the entry it takes back, so the write wins over the release
  // The grant and the take-back arrive late, so they are registered first
  // (pend_entry_r, taken_r) and folded into the stored bits a cycle later.
  // valid_r is the current view, equal to applying them at once.
  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      stored_r <= '0;
      taken_r  <= '0;
    end else begin
      stored_r <= (stored_r & ~taken_r & ~done_free) | pend_entry_r;
      taken_r  <= take_free;
    end
  end

  assign valid_r = (stored_r & ~taken_r) | pend_entry_r;

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      pend_r       <= 1'b0;
      pend_entry_r <= '0;
    end else begin
      pend_r       <= i_wr_valid;
      pend_entry_r <= write_mask;
    end
  end

  always_ff @(posedge i_gclk) begin
    if (i_wr_valid) pend_wr_r <= i_wr;
  end

  // A node clean-up also removes the nodes from the held victims, so that a
  // take-back after the node reconnects brings back none of its old bits
  always_ff @(posedge i_gclk) begin
    for (int v = 0; v < NUM_VB; v++) begin
      if (pend_r && (pend_wr_r.vb == VB_W'(v))) begin
        presence_r[v] <= pend_wr_r.presence & ~(i_clear_valid ? i_clear_nodes : '0);
      end else if (i_clear_valid) begin
        presence_r[v] <= presence_r[v] & ~i_clear_nodes;
      end
    end
    if (pend_r) begin
      line_r[pend_wr_r.vb] <= pend_wr_r.line;
      uniq_r[pend_wr_r.vb] <= pend_wr_r.uniq;
    end
  end

  assign o_valid = valid_r;

  // Updates registered here that still have to be folded in
  assign o_pending = pend_r || (taken_r != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar b = 0; b < SF_BANKS; b++) begin : g_check
    a_one_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match[b]));
  end

  a_write_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_mask == (i_wr_valid ? NUM_VB'(1) << i_wr.vb : '0));
  a_write_free_or_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> !valid_r[i_wr.vb] || take_free[i_wr.vb]);
  a_pending_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_r |-> valid_r[pend_wr_r.vb] && (pend_entry_r == (NUM_VB'(1) << pend_wr_r.vb)));
  a_no_release_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done_free & pend_entry_r) == '0);
  a_release_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> valid_r[i_free] && i_busy[i_free]);
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take_free & done_free) == '0);
  // Clock-gate hold check, on the free clock
  a_cg_hold_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr_valid || pend_r || i_clear_valid || (take_free != '0) || (taken_r != '0) ||
     (done_free != '0)) |-> i_cg_en)
  else $error("SF victim buffer changes with its clock enable low");
  a_population :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 $countones(
      valid_r
  ) == $past(
      $countones(valid_r)
  ) + $past(
      $countones(write_mask & ~valid_r)
  ) - $past(
      $countones((take_free | done_free) & ~write_mask)
  ));
`endif

endmodule
