// =============================================================================
// kh_sf_sweep.sv  Row and macro sequencer of a bank's background sweep
// =============================================================================

module kh_sf_sweep
  import kh_pkg::*;
  import kh_sf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic          i_start,
    input  kh_sweep_req_t i_sweep,
    input  logic          i_slot_free,
    input  logic          i_step_in_l2,
    input  logic          i_queue_empty,
    input  logic          i_lookup_go,
    input  logic          i_step_done,
    input  logic          i_step_repeat,

    output logic                        o_go,
    output logic                        o_go_if_free,
    output logic                        o_active,
    output kh_sweep_kind_e              o_kind,
    output kh_rnf_vec_t                 o_nodes,
    output logic        [SF_MACROS-1:0] o_macros,
    output logic        [ SF_ROW_W-1:0] o_row,
    output logic       [SF_MACRO_W-1:0] o_macro,
    output logic                        o_draining,
    output logic                        o_done
);

  localparam int STARVE_W = $clog2(SF_SWEEP_SLOT + 1);

  typedef logic [SF_ROW_W-1:0] row_t;

  logic                       active_r;
  logic                       active_nxt;
  kh_sweep_kind_e             kind_r;
  kh_rnf_vec_t                nodes_r;
  logic       [SF_MACROS-1:0] macros_r;
  row_t                       row_r;
  row_t                       row_nxt;
  logic      [SF_MACRO_W-1:0] macro_r;
  logic      [SF_MACRO_W-1:0] macro_nxt;
  logic      [SF_MACRO_W-1:0] first_macro_r;
  logic        [STARVE_W-1:0] starve_r;
  logic        [STARVE_W-1:0] starve_nxt;
  logic                       last;
  logic                       next_any;
  logic      [SF_MACRO_W-1:0] next_macro;
  logic      [SF_MACRO_W-1:0] first_macro;
  logic                       advance;
  logic                       evict;

  // Node and clear steps never repeat a row, so the position moves on when a
  // step is issued and the next step can follow it through the pipeline. An
  // evict step may repeat its row, so the position moves on when the step is
  // decided in L2, and the next step waits for that.
  assign evict   = (kind_r == SWEEP_EVICT);
  assign advance = evict ? (i_step_done && !i_step_repeat) : o_go;

  // ---------------------------------------------------------------------------
  // Position
  // ---------------------------------------------------------------------------

  // Next listed macro in the same row, and the first listed macro
  always_comb begin
    next_any    = 1'b0;
    next_macro  = '0;
    first_macro = '0;
    for (int m = SF_MACROS - 1; m >= 0; m--) begin
      if (macros_r[m] && (m > int'(macro_r))) begin
        next_any   = 1'b1;
        next_macro = SF_MACRO_W'(m);
      end
    end
    for (int m = SF_MACROS - 1; m >= 0; m--) begin
      if (i_sweep.macros[m]) first_macro = SF_MACRO_W'(m);
    end
  end

  // A clear step writes the row of every listed macro at once
  assign last = (row_r == row_t'(SF_ROWS - 1)) && ((kind_r == SWEEP_CLEAR) || !next_any);

  always_comb begin
    active_nxt = active_r;
    row_nxt    = row_r;
    macro_nxt  = macro_r;
    if (i_start) begin
      active_nxt = (i_sweep.macros != '0);
      row_nxt    = '0;
      macro_nxt  = first_macro;
    end else if (advance) begin
      if (last) active_nxt = 1'b0;
      if ((kind_r == SWEEP_CLEAR) || !next_any) begin
        row_nxt   = row_r + 1'b1;
        macro_nxt = first_macro_r;
      end else begin
        macro_nxt = next_macro;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      row_r    <= '0;
      macro_r  <= '0;
    end else begin
      active_r <= active_nxt;
      row_r    <= row_nxt;
      macro_r  <= macro_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      kind_r        <= i_sweep.kind;
      nodes_r       <= i_sweep.nodes;
      macros_r      <= i_sweep.macros;
      first_macro_r <= first_macro;
    end
  end

  // ---------------------------------------------------------------------------
  // Turn at the bank port
  // ---------------------------------------------------------------------------

  // Lookups that went ahead of a waiting step
  always_comb begin
    starve_nxt = starve_r;
    if (o_go || !active_r) starve_nxt = '0;
    else if (i_lookup_go && (starve_r != STARVE_W'(SF_SWEEP_SLOT))) starve_nxt = starve_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) starve_r <= '0;
    else starve_r <= starve_nxt;
  end

  assign o_go_if_free = active_r && !(evict && i_step_in_l2) &&
                        (i_queue_empty || (starve_r == STARVE_W'(SF_SWEEP_SLOT)));
  assign o_go         = i_slot_free && o_go_if_free;

  // An evict sweep is done when its last step is decided. A node or clear
  // sweep is done once its last step, issued earlier, has left L2.
  logic draining_r;
  logic draining_nxt;
  logic done_r;
  logic done_nxt;

  always_comb begin
    draining_nxt = draining_r;
    if (!evict && o_go && last) draining_nxt = 1'b1;
    else if (!i_step_in_l2) draining_nxt = 1'b0;
  end

  assign done_nxt = (evict && advance && last) || (draining_r && !i_step_in_l2) ||
                    (i_start && (i_sweep.macros == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r <= 1'b0;
      done_r     <= 1'b0;
    end else begin
      draining_r <= draining_nxt;
      done_r     <= done_nxt;
    end
  end

  assign o_active   = active_r;
  assign o_kind     = kind_r;
  assign o_nodes    = nodes_r;
  assign o_macros   = macros_r;
  assign o_row      = row_r;
  assign o_macro    = macro_r;
  assign o_draining = draining_r;
  assign o_done     = done_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r);
  a_advance_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance |-> active_r);
  a_no_repeat_but_evict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step_repeat |-> i_step_done && evict);
  a_no_starve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (starve_r == STARVE_W'(SF_SWEEP_SLOT)) && i_slot_free |-> o_go);

  // The bank's clock-gate hold check reads this, because the sequencer itself
  // only sees the gated clock
  logic state_changes;

  assign state_changes = i_start ||
      ({active_nxt, row_nxt, macro_nxt, starve_nxt, draining_nxt, done_nxt} !=
       {active_r, row_r, macro_r, starve_r, draining_r, done_r});
`endif

endmodule
