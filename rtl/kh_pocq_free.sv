// =============================================================================
// kh_pocq_free.sv  Tracker free list and occupancy counts
// =============================================================================

module kh_pocq_free
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cg_en,

    input logic      [1:0] i_alloc_valid,
    input kh_alloc_t [1:0] i_alloc,

    input logic [NUM_TRK-1:0] i_release,
    input logic [NUM_TRK-1:0] i_closing,
    input logic [NUM_TRK-1:0] i_high,
    input logic [NUM_TRK-1:0] i_valid,

    output kh_ctx_t   [        1:0] o_alloc_ctx,
    output logic      [NUM_TRK-1:0] o_alloc,
    output kh_alloc_t [NUM_TRK-1:0] o_alloc_data,

    output logic [TRK_W:0] o_free_cnt,
    output logic [TRK_W:0] o_low_cnt,
    output logic [TRK_W:0] o_closing_cnt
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

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------

  logic [NUM_TRK-1:0] free_r;
  logic [NUM_TRK-1:0] free_nxt;
  logic [  TRK_W-1:0] first_free_r;
  logic [  TRK_W-1:0] last_free_r;
  logic [  TRK_W-1:0] first_free_nxt;
  logic [  TRK_W-1:0] last_free_nxt;
  logic [    TRK_W:0] free_cnt_r;
  logic [    TRK_W:0] low_cnt_r;
  logic [    TRK_W:0] free_cnt_nxt;
  logic [    TRK_W:0] low_cnt_nxt;

  // Lane 0 takes the lowest free entry and lane 1 the highest, so two
  // allocations in one cycle never collide while two entries are free
  assign o_alloc_ctx[0] = kh_ctx_t'(first_free_r);
  assign o_alloc_ctx[1] = kh_ctx_t'(last_free_r);

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      o_alloc[i]      = 1'b0;
      o_alloc_data[i] = i_alloc[0];
      if (i_alloc_valid[0] && first_free_r == TRK_W'(i)) o_alloc[i] = 1'b1;
      if (i_alloc_valid[1] && last_free_r == TRK_W'(i)) begin
        o_alloc[i]      = 1'b1;
        o_alloc_data[i] = i_alloc[1];
      end
    end
  end

  always_comb begin
    free_nxt       = (free_r & ~o_alloc) | i_release;
    first_free_nxt = '0;
    last_free_nxt  = '0;
    for (int i = NUM_TRK - 1; i >= 0; i--) begin
      if (free_nxt[i]) first_free_nxt = TRK_W'(i);
    end
    for (int i = 0; i < NUM_TRK; i++) begin
      if (free_nxt[i]) last_free_nxt = TRK_W'(i);
    end
  end

  // ---------------------------------------------------------------------------
  // Free and low-class counts
  // ---------------------------------------------------------------------------

  // Counts move by this cycle's allocations and releases, so the allocation
  // only adds a small term after the release counts
  logic [TRK_W:0] released;
  logic [TRK_W:0] released_low;
  logic [    1:0] allocated;
  logic [    1:0] allocated_low;

  always_comb begin
    released     = '0;
    released_low = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      released     = released + (TRK_W + 1)'(i_release[i]);
      released_low = released_low + (TRK_W + 1)'(i_release[i] && !i_high[i]);
    end
    allocated     = 2'(i_alloc_valid[0]) + 2'(i_alloc_valid[1]);
    allocated_low = 2'(i_alloc_valid[0] && !i_alloc[0].high) +
                    2'(i_alloc_valid[1] && !i_alloc[1].high);
    free_cnt_nxt  = free_cnt_r + released - (TRK_W + 1)'(allocated);
    low_cnt_nxt   = low_cnt_r + (TRK_W + 1)'(allocated_low) - released_low;
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      free_r       <= '1;
      first_free_r <= '0;
      last_free_r  <= TRK_W'(NUM_TRK - 1);
      free_cnt_r   <= (TRK_W + 1)'(NUM_TRK);
      low_cnt_r    <= '0;
    end else begin
      free_r       <= free_nxt;
      first_free_r <= first_free_nxt;
      last_free_r  <= last_free_nxt;
      free_cnt_r   <= free_cnt_nxt;
      low_cnt_r    <= low_cnt_nxt;
    end
  end

  assign o_free_cnt = free_cnt_r;
  assign o_low_cnt  = low_cnt_r;

  // ---------------------------------------------------------------------------
  // Closing count
  // ---------------------------------------------------------------------------

  // Closing entries, counted from the same state as the free count so that an
  // entry released this cycle is counted once, as free
  logic [TRK_W:0] closing_cnt_r;
  logic [TRK_W:0] closing_cnt_nxt;

  always_comb begin
    closing_cnt_nxt = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      closing_cnt_nxt = closing_cnt_nxt + (TRK_W + 1)'(i_closing[i] && !i_release[i]);
    end
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) closing_cnt_r <= '0;
    else closing_cnt_r <= closing_cnt_nxt;
  end

  assign o_closing_cnt = closing_cnt_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_alloc_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(free_cnt_r) >= int'(i_alloc_valid[0]) + int'(i_alloc_valid[1]));
  a_alloc_entries_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_alloc & ~free_r) == '0);
  a_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & free_r) == '0);
  a_closing_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(closing_cnt_r) + int'(free_cnt_r) <= NUM_TRK);
  a_free_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(free_cnt_r) == $countones(free_r));
  a_low_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(low_cnt_r) == $countones(~free_r & ~i_high));
  a_free_list_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r == ~i_valid);
  c_entry_reused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_release[0] ##1 o_alloc[0]);

  // Gated registers hold while the enable is low
  a_cg_hold_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ({free_nxt, first_free_nxt, last_free_nxt, free_cnt_nxt, low_cnt_nxt, closing_cnt_nxt} !=
     {free_r, first_free_r, last_free_r, free_cnt_r, low_cnt_r, closing_cnt_r}) |-> i_cg_en)
  else $error("tracker free list changes with its clock enable low");
`endif

endmodule
