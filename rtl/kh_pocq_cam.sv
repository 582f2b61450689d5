// =============================================================================
// kh_pocq_cam.sv  Line hazard CAM and same-line wait lists
// =============================================================================

module kh_pocq_cam
  import kh_pkg::*;
#(
    parameter int VICTIM_COPIES = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cg_en,

    input logic     [1:0] i_alloc_valid,
    input kh_ctx_t  [1:0] i_alloc_ctx,
    input kh_line_t [1:0] i_alloc_line,

    input logic     i_victim_valid,
    input kh_ctx_t  i_victim_ctx,
    input kh_line_t i_victim_line,
    input kh_line_t [VICTIM_COPIES-1:0] i_victim_line_copy,

    input logic    [SF_BANKS-1:0] i_take_valid,
    input kh_ctx_t [SF_BANKS-1:0] i_take_owner,
    input kh_ctx_t [SF_BANKS-1:0] i_take_victim,

    input logic [NUM_CTX-1:0] i_release,

    output logic     [NUM_CTX-1:0] o_valid,
    output logic     [NUM_CTX-1:0] o_active,
    output kh_line_t [NUM_CTX-1:0] o_line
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

  logic     [ NUM_CTX-1:0] valid_r;
  logic     [ NUM_CTX-1:0] active_r;
  logic     [ NUM_CTX-1:0] tail_r;
  kh_ctx_t  [ NUM_CTX-1:0] next_r;
  kh_line_t [ NUM_CTX-1:0] line_r;

  logic     [ NUM_CTX-1:0] valid_nxt;
  logic     [ NUM_CTX-1:0] active_nxt;
  logic     [ NUM_CTX-1:0] tail_nxt;
  kh_ctx_t  [ NUM_CTX-1:0] next_nxt;

  // ---------------------------------------------------------------------------
  // Take-back
  // ---------------------------------------------------------------------------

  // The owner that took a victim back inherits the victim's link, so the
  // waiters behind the victim stay in order behind the owner
  logic     [ NUM_CTX-1:0] removed;
  logic     [ NUM_CTX-1:0] live;
  logic     [ NUM_CTX-1:0] link_tail;
  kh_ctx_t  [ NUM_CTX-1:0] link_next;
  kh_ctx_t  [SF_BANKS-1:0] take_next;
  logic     [SF_BANKS-1:0] take_tail;

  always_comb begin
    for (int b = 0; b < SF_BANKS; b++) begin
      take_next[b] = '0;
      take_tail[b] = 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_take_victim[b] == kh_ctx_t'(c)) begin
          take_next[b] = next_r[c];
          take_tail[b] = tail_r[c];
        end
      end
    end
  end

  always_comb begin
    removed   = '0;
    link_next = next_r;
    link_tail = tail_r;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int b = 0; b < SF_BANKS; b++) begin
        if (i_take_valid[b] && i_take_victim[b] == kh_ctx_t'(c)) removed[c] = 1'b1;
        if (i_take_valid[b] && i_take_owner[b] == kh_ctx_t'(c)) begin
          link_next[c] = take_next[b];
          link_tail[c] = take_tail[b];
        end
      end
    end
    live = valid_r & ~removed;
  end

  // ---------------------------------------------------------------------------
  // Victim insertion
  // ---------------------------------------------------------------------------

  logic    [NUM_CTX-1:0] victim_owner;
  logic                  victim_has_owner;
  logic                  victim_owner_release;
  logic                  victim_owner_tail;
  kh_ctx_t               victim_owner_next;
  logic                  victim_at_tail;

  // Each group of contexts compares against its own copy of the victim line
  always_comb begin
    victim_owner_next = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      victim_owner[c] = i_victim_valid && live[c] && active_r[c] &&
                        line_r[c] == i_victim_line_copy[c*VICTIM_COPIES/NUM_CTX];
      if (victim_owner[c]) victim_owner_next = link_next[c];
    end
    victim_has_owner     = |victim_owner;
    victim_owner_release = |(victim_owner & i_release);
    victim_owner_tail    = |(victim_owner & link_tail);
    victim_at_tail       = !victim_has_owner || victim_owner_tail;
  end

  // ---------------------------------------------------------------------------
  // Allocation search
  // ---------------------------------------------------------------------------

  // Same-cycle order on one line: the victim, then lane 0, then lane 1
  logic [1:0][NUM_CTX-1:0] tail_hit;
  logic [1:0][NUM_CTX-1:0] pred;
  logic [1:0]              after_victim;
  logic                    lane1_after_lane0;
  logic [1:0]              lane_wait;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        tail_hit[k][c] = i_alloc_valid[k] && live[c] && link_tail[c] &&
                         line_r[c] == i_alloc_line[k];
      end
    end

    lane1_after_lane0 = &i_alloc_valid && i_alloc_line[0] == i_alloc_line[1];
    after_victim[0] = i_victim_valid && i_alloc_valid[0] && victim_at_tail &&
                      i_alloc_line[0] == i_victim_line;
    after_victim[1] = i_victim_valid && i_alloc_valid[1] && victim_at_tail &&
                      !lane1_after_lane0 && i_alloc_line[1] == i_victim_line;

    // A tail that releases in this cycle has no successor, so the new
    // request takes the line instead of queueing behind it
    pred[0] = after_victim[0] ? '0 : (tail_hit[0] & ~i_release);
    pred[1] = (after_victim[1] || lane1_after_lane0) ? '0 : (tail_hit[1] & ~i_release);

    lane_wait[0] = after_victim[0] || (pred[0] != '0);
    lane_wait[1] = after_victim[1] || lane1_after_lane0 || (pred[1] != '0);
  end

  // ---------------------------------------------------------------------------
  // Hand-over
  // ---------------------------------------------------------------------------

  // A releasing owner with a victim inserted behind it in the same cycle
  // hands the line to the victim, which is activated below
  logic [NUM_CTX-1:0] handover;

  always_comb begin
    handover = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_release[c] && !tail_r[c] && !victim_owner[c]) begin
        for (int d = 0; d < NUM_CTX; d++) begin
          if (next_r[c] == kh_ctx_t'(d)) handover[d] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  always_comb begin
    valid_nxt  = live & ~i_release;
    active_nxt = (active_r & ~i_release) | handover;
    tail_nxt   = link_tail;
    next_nxt   = link_next;

    for (int c = 0; c < NUM_CTX; c++) begin
      if (victim_owner[c]) begin
        next_nxt[c] = i_victim_ctx;
        tail_nxt[c] = 1'b0;
      end
      for (int k = 0; k < 2; k++) begin
        if (pred[k][c]) begin
          next_nxt[c] = i_alloc_ctx[k];
          tail_nxt[c] = 1'b0;
        end
      end
    end

    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_victim_valid && i_victim_ctx == kh_ctx_t'(c)) begin
        valid_nxt[c]  = 1'b1;
        active_nxt[c] = !victim_has_owner || victim_owner_release;
        tail_nxt[c]   = victim_has_owner ? victim_owner_tail : 1'b1;
        next_nxt[c]   = victim_owner_next;
        if (after_victim[0]) begin
          next_nxt[c] = i_alloc_ctx[0];
          tail_nxt[c] = 1'b0;
        end else if (after_victim[1]) begin
          next_nxt[c] = i_alloc_ctx[1];
          tail_nxt[c] = 1'b0;
        end
      end
    end

    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_alloc_valid[0] && i_alloc_ctx[0] == kh_ctx_t'(c)) begin
        valid_nxt[c]  = 1'b1;
        active_nxt[c] = !lane_wait[0];
        tail_nxt[c]   = !lane1_after_lane0;
        next_nxt[c]   = i_alloc_ctx[1];
      end
      if (i_alloc_valid[1] && i_alloc_ctx[1] == kh_ctx_t'(c)) begin
        valid_nxt[c]  = 1'b1;
        active_nxt[c] = !lane_wait[1];
        tail_nxt[c]   = 1'b1;
        next_nxt[c]   = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      active_r <= '0;
      tail_r   <= '0;
      next_r   <= '0;
    end else begin
      valid_r  <= valid_nxt;
      active_r <= active_nxt & valid_nxt;
      tail_r   <= tail_nxt;
      next_r   <= next_nxt;
    end
  end

  // Line addresses are qualified by valid and need no reset
  always_ff @(posedge gclk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_victim_valid && i_victim_ctx == kh_ctx_t'(c)) line_r[c] <= i_victim_line;
      for (int k = 0; k < 2; k++) begin
        if (i_alloc_valid[k] && i_alloc_ctx[k] == kh_ctx_t'(c)) line_r[c] <= i_alloc_line[k];
      end
    end
  end

  assign o_valid  = valid_r;
  assign o_active = active_r;
  assign o_line   = line_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // One owner per line, every waiter reachable from its owner, and each
  // link between two contexts of the same line
  logic two_owners;
  logic bad_link;
  logic unreachable;

  always_comb begin
    int      reached;
    kh_ctx_t walk;
    walk       = '0;
    two_owners = 1'b0;
    bad_link   = 1'b0;
    reached    = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int d = c + 1; d < NUM_CTX; d++) begin
        if (valid_r[c] && valid_r[d] && active_r[c] && active_r[d] && line_r[c] == line_r[d])
          two_owners = 1'b1;
      end
      if (valid_r[c] && !tail_r[c]) begin
        if (int'(next_r[c]) >= NUM_CTX) bad_link = 1'b1;
        else if (!valid_r[next_r[c]] || active_r[next_r[c]] || line_r[next_r[c]] != line_r[c])
          bad_link = 1'b1;
      end
      if (valid_r[c] && active_r[c]) begin
        walk = kh_ctx_t'(c);
        reached++;
        for (int n = 0; n < NUM_CTX; n++) begin
          if (!tail_r[walk] && int'(next_r[walk]) < NUM_CTX) begin
            walk = next_r[walk];
            reached++;
          end
        end
      end
    end
    unreachable = (reached != $countones(valid_r)) && !bad_link;
  end

  a_one_owner_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !two_owners);
  a_links_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_link);
  a_lists_acyclic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !unreachable);
  a_victim_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_victim_valid |-> (i_victim_line_copy == {VICTIM_COPIES{i_victim_line}}));
  a_alloc_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_alloc_valid[0] || !valid_r[i_alloc_ctx[0]]) &&
    (!i_alloc_valid[1] || !valid_r[i_alloc_ctx[1]]));
  a_victim_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_victim_valid |-> (!valid_r[i_victim_ctx] || removed[i_victim_ctx]));
  a_release_only_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_release & ~(valid_r & active_r)) == '0);
  for (genvar b = 0; b < SF_BANKS; b++) begin : g_take_assert
    a_take_back_behind_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take_valid[b] |-> (valid_r[i_take_owner[b]] && active_r[i_take_owner[b]] &&
                           !tail_r[i_take_owner[b]] && next_r[i_take_owner[b]] == i_take_victim[b] &&
                           !i_release[i_take_owner[b]]));
  end

  // Gated registers hold while the enable is low
  a_cg_hold_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ({valid_nxt, active_nxt & valid_nxt, tail_nxt, next_nxt} !=
     {valid_r, active_r, tail_r, next_r}) |-> i_cg_en)
  else $error("tracker CAM state changes with its clock enable low");
  a_cg_hold_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_victim_valid || (i_alloc_valid != '0)) |-> i_cg_en)
  else $error("tracker CAM line loads with its clock enable low");
`endif

endmodule
