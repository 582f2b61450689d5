// =============================================================================
// kh_sf.sv  Inclusive snoop filter: four banks and victim buffer
// =============================================================================

module kh_sf
  import kh_pkg::*;
  import kh_sf_pkg::*;
#(
    parameter int VICTIM_COPIES = 1
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input kh_rnf_vec_t                   i_connected,
    input logic          [SF_MACROS-1:0] i_macro_read,
    input logic          [SF_MACROS-1:0] i_macro_alloc,
    input kh_macro_pwr_e [SF_MACROS-1:0] i_macro_pwr,

    input  logic          i_sweep_valid,
    input  kh_sweep_req_t i_sweep,
    output logic          o_sweep_ready,
    output logic          o_sweep_done,
    output logic          o_sweep_busy,

    input  logic        [SF_BANKS-1:0] i_lkup_valid,
    input  kh_sf_lkup_t [SF_BANKS-1:0] i_lkup,
    output logic        [SF_BANKS-1:0] o_lkup_ready,
    output logic        [SF_BANKS-1:0] o_res_valid,
    output kh_sf_res_t  [SF_BANKS-1:0] o_res,

    output logic                       o_victim_valid,
    output kh_sf_victim_t              o_victim,
    output kh_line_t [VICTIM_COPIES-1:0] o_victim_line_copy,
    input  logic          [NUM_VB-1:0] i_vb_busy,
    input  logic                       i_vb_free_valid,
    input  logic          [  VB_W-1:0] i_vb_free,

    output logic                                 o_ready,
    output logic                                 o_busy,
    output logic        [          SF_OCC_W-1:0] o_occupancy,
    output logic        [  SF_BANKS-1:0][   2:0] o_damaged_used,
    output logic        [          SF_BANKS-1:0] o_damaged_bank,
    output logic        [SF_BANKS*SF_MACROS-1:0] o_macro_ce,
    output logic        [          SF_BANKS-1:0] o_cg_en_bank,
    output logic                                 o_cg_en_shared,
    output logic                                 o_err_valid,
    output kh_err_evt_t                          o_err
);

  // ---------------------------------------------------------------------------
  // Clock gate of the shared logic
  // ---------------------------------------------------------------------------

  // The victim buffer, the sweep control, the two arbiters and the registered
  // outputs serve all four banks. Their gate opens for a sweep request or a
  // running sweep, a lookup or sweep step in any bank's L2 (the only source
  // of victims and take-backs), a victim-buffer release, a pending
  // victim-buffer update, a bank error report, an output to drop and a bank
  // occupancy change in this cycle or the last. Every term comes from a flop.
  logic                gclk;
  logic [SF_BANKS-1:0] bank_l2_valid;
  logic [SF_BANKS-1:0] bank_occ_change;
  logic                occ_change_r;
  logic                vb_pending;
  logic                sweep_busy_r;
  logic                sweep_start_r;
  logic [SF_BANKS-1:0] err_valid;

  assign o_cg_en_shared = i_sweep_valid || sweep_busy_r || sweep_start_r || o_sweep_done ||
                          (bank_l2_valid != '0) || i_vb_free_valid || vb_pending ||
                          (err_valid != '0) || o_victim_valid || o_err_valid ||
                          (bank_occ_change != '0) || occ_change_r;

  kh_clkgate u_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (o_cg_en_shared),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  // ---------------------------------------------------------------------------
  // Sweep start and finish
  // ---------------------------------------------------------------------------

  kh_sweep_req_t       sweep_r;
  logic [SF_BANKS-1:0] bank_sweep_done;
  logic [SF_BANKS-1:0] sweep_left_r;

  assign o_sweep_ready = o_ready && !sweep_busy_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      sweep_busy_r  <= 1'b0;
      sweep_start_r <= 1'b0;
      sweep_left_r  <= '0;
      o_sweep_done  <= 1'b0;
    end else begin
      sweep_start_r <= i_sweep_valid && o_sweep_ready;
      o_sweep_done  <= 1'b0;
      if (i_sweep_valid && o_sweep_ready) begin
        sweep_busy_r <= 1'b1;
        sweep_left_r <= '1;
      end else if (sweep_busy_r && !sweep_start_r) begin
        sweep_left_r <= sweep_left_r & ~bank_sweep_done;
        if ((sweep_left_r & ~bank_sweep_done) == '0) begin
          sweep_busy_r <= 1'b0;
          o_sweep_done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (i_sweep_valid && o_sweep_ready) sweep_r <= i_sweep;
  end

  assign o_sweep_busy = sweep_busy_r;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  logic          [SF_BANKS-1:0] vb_lkup_valid;
  kh_line_t      [SF_BANKS-1:0] vb_lkup_line;
  kh_sf_take_t   [SF_BANKS-1:0] vb_take;
  logic          [SF_BANKS-1:0] victim_req;
  kh_sf_victim_t [SF_BANKS-1:0] victim;
  logic          [SF_BANKS-1:0] victim_gnt;
  logic          [SF_BANKS-1:0] take_done;
  kh_err_evt_t   [SF_BANKS-1:0] err;
  logic          [SF_BANKS-1:0] err_gnt;
  logic          [SF_BANKS-1:0] bank_ready;
  logic          [SF_BANKS-1:0] bank_busy;
  logic          [SF_BANKS-1:0] bank_sweep_active;
  logic [SF_BANKS-1:0][SF_OCC_W-1:0] bank_occupancy;

  for (genvar b = 0; b < SF_BANKS; b++) begin : g_bank
    kh_sf_bank #(
        .BANK(b)
    ) u_bank (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_macro_read   (i_macro_read),
        .i_macro_alloc  (i_macro_alloc),
        .i_macro_pwr    (i_macro_pwr),
        .i_connected    (i_connected),
        .i_sweep_start  (sweep_start_r),
        .i_sweep        (sweep_r),
        .o_sweep_active (bank_sweep_active[b]),
        .o_sweep_done   (bank_sweep_done[b]),
        .i_lkup_valid   (i_lkup_valid[b]),
        .i_lkup         (i_lkup[b]),
        .o_lkup_ready   (o_lkup_ready[b]),
        .o_res_valid    (o_res_valid[b]),
        .o_res          (o_res[b]),
        .o_vb_lkup_valid(vb_lkup_valid[b]),
        .o_vb_lkup_line (vb_lkup_line[b]),
        .i_vb_take      (vb_take[b]),
        .o_victim_req   (victim_req[b]),
        .o_victim       (victim[b]),
        .i_victim_gnt   (victim_gnt[b]),
        .o_take_done    (take_done[b]),
        .o_err_valid    (err_valid[b]),
        .o_err          (err[b]),
        .i_err_ack      (err_gnt[b]),
        .o_ready        (bank_ready[b]),
        .o_busy         (bank_busy[b]),
        .o_cg_en        (o_cg_en_bank[b]),
        .o_l2_valid     (bank_l2_valid[b]),
        .o_occ_change   (bank_occ_change[b]),
        .o_macro_ce     (o_macro_ce[b*SF_MACROS+:SF_MACROS]),
        .o_occupancy    (bank_occupancy[b]),
        .o_damaged_used (o_damaged_used[b]),
        .o_damaged_bank (o_damaged_bank[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Victim buffer
  // ---------------------------------------------------------------------------

  logic                          vb_has_free;
  logic          [     VB_W-1:0] vb_free_idx;
  logic          [   NUM_VB-1:0] vb_free_mask;
  logic [SF_BANKS-1:0][NUM_VB-1:0] vb_take_mask;
  logic          [   NUM_VB-1:0] victim_mask;
  logic          [   NUM_VB-1:0] vb_valid;
  logic          [ SF_BANKS-1:0] victim_eligible;
  logic          [SF_BANK_W-1:0] victim_bank;
  kh_sf_victim_t                 victim_wr;

  kh_sf_vb u_vb (
      .i_clk       (i_clk),
      .i_gclk      (gclk),
      .i_cg_en     (o_cg_en_shared),
      .i_rst_n     (i_rst_n),
      .o_pending   (vb_pending),
      .i_lkup_valid(vb_lkup_valid),
      .i_lkup_line (vb_lkup_line),
      .i_busy      (i_vb_busy),
      .o_take      (vb_take),
      .i_take_done (take_done),
      .o_has_free  (vb_has_free),
      .o_free_idx  (vb_free_idx),
      .o_free_mask (vb_free_mask),
      .o_take_mask (vb_take_mask),
      .i_wr_valid  (victim_gnt != '0),
      .i_wr        (victim_wr),
      .i_wr_mask   (victim_mask),
      .i_free_valid(i_vb_free_valid),
      .i_free      (i_vb_free),
      .i_clear_valid(sweep_start_r && (sweep_r.kind == SWEEP_NODES)),
      .i_clear_nodes(sweep_r.nodes),
      .o_valid     (vb_valid)
  );

  // A bank that takes back an entry puts its own victim there and needs no
  // free entry. This keeps a full buffer from blocking the owners of its lines.
  always_comb begin
    for (int b = 0; b < SF_BANKS; b++) begin
      victim_eligible[b] = victim_req[b] && (vb_take[b].valid || vb_has_free);
    end
  end

  kh_rr_arb #(
      .N(SF_BANKS)
  ) u_victim_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (victim_eligible),
      .i_advance(1'b1),
      .o_gnt    (victim_gnt),
      .o_gnt_idx(victim_bank)
  );

  // The victim is picked by AND-OR on the one-hot grant, which arrives late,
  // rather than through its encoded index, and its entry goes to the buffer
  // as a one-hot mask chosen before the grant, so no decoder follows it
  always_comb begin
    victim_wr   = '0;
    victim_mask = '0;
    for (int b = 0; b < SF_BANKS; b++) begin
      if (victim_gnt[b]) begin
        victim_wr    = victim_wr | victim[b];
        victim_wr.vb = victim_wr.vb | (vb_take[b].valid ? vb_take[b].idx : vb_free_idx);
        victim_mask  = victim_mask | (vb_take[b].valid ? vb_take_mask[b] : vb_free_mask);
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) o_victim_valid <= 1'b0;
    else o_victim_valid <= (victim_gnt != '0);
  end

  // Copies of the victim line for the tracker's line compares, one per group
  // of contexts, so that no flop drives the compares of every context. They
  // are kept apart from the line in o_victim, which synthesis would merge.
  (* keep *) kh_line_t [VICTIM_COPIES-1:0] victim_copy_r;

  always_ff @(posedge gclk) begin
    if (victim_gnt != '0) begin
      o_victim      <= victim_wr;
      victim_copy_r <= {VICTIM_COPIES{victim_wr.line}};
    end
  end

  assign o_victim_line_copy = victim_copy_r;

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------

  logic [SF_BANK_W-1:0] err_bank;

  kh_rr_arb #(
      .N(SF_BANKS)
  ) u_err_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (err_valid),
      .i_advance(1'b1),
      .o_gnt    (err_gnt),
      .o_gnt_idx(err_bank)
  );

  always_ff @(posedge gclk) begin
    if (!i_rst_n) o_err_valid <= 1'b0;
    else o_err_valid <= (err_valid != '0);
  end

  always_ff @(posedge gclk) begin
    if (err_valid != '0) o_err <= err[err_bank];
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  assign o_ready = &bank_ready;
  assign o_busy  = (bank_busy != '0) || (vb_valid != '0) || o_victim_valid || o_err_valid ||
                   sweep_busy_r || o_sweep_done;

  // Bank counts are summed into a register, one cycle behind
  logic [SF_OCC_W-1:0] occ_sum;

  always_comb begin
    occ_sum = '0;
    for (int b = 0; b < SF_BANKS; b++) occ_sum = occ_sum + bank_occupancy[b];
  end

  // A bank count that changes in this cycle reaches the sum in the next
  always_ff @(posedge gclk) begin
    if (!i_rst_n) occ_change_r <= 1'b0;
    else occ_change_r <= (bank_occ_change != '0);
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) o_occupancy <= '0;
    else o_occupancy <= occ_sum;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(victim_gnt));
  a_victim_bank_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (victim_gnt != '0) |-> victim_gnt[victim_bank]);
  a_victim_granted_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (victim_gnt & ~victim_req) == '0);
  // A victim comes with its lookup's result, or from an evict sweep
  a_victim_with_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_victim_valid |-> (o_res_valid[o_victim.line[SF_BANK_W-1:0]]
                        && !o_res[o_victim.line[SF_BANK_W-1:0]].replay)
                       || (sweep_busy_r && sweep_r.kind == SWEEP_EVICT));
  a_sweep_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sweep_valid && !o_sweep_ready |=> i_sweep_valid && $stable(i_sweep));
  a_bank_sweeps_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !sweep_busy_r |-> (bank_sweep_active == '0));
  a_replay_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (victim_req & ~victim_gnt) != '0 |-> (victim_gnt != '0) || !vb_has_free);
  // Clock-gate hold checks, on the free clock
  a_cg_hold_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_sweep_valid && o_sweep_ready) || sweep_busy_r || sweep_start_r || o_sweep_done)
    |-> o_cg_en_shared)
  else $error("SF sweep control changes with its clock enable low");
  a_cg_hold_arb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((victim_req != '0) || (err_valid != '0)) |-> o_cg_en_shared)
  else $error("SF victim or error arbiter changes with its clock enable low");
  a_cg_hold_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((victim_gnt != '0) || o_victim_valid || o_err_valid || (occ_sum != o_occupancy))
    |-> o_cg_en_shared)
  else $error("SF outputs change with their clock enable low");
  a_cg_hold_occ_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((bank_occ_change != '0) != occ_change_r) |-> o_cg_en_shared)
  else $error("SF occupancy change flag moves with its clock enable low");
  a_lookup_after_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ready |-> o_lkup_ready == '0);
  // The copies load with the victim, under the same enable
  a_victim_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_victim_valid |-> (victim_copy_r == {VICTIM_COPIES{o_victim.line}}));
`endif

endmodule
