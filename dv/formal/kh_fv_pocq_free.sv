// =============================================================================
// kh_fv_pocq_free.sv  Formal harness of the tracker free list
// =============================================================================

module kh_fv_pocq_free #(
    parameter string PROPERTY = "all"
) (
    input logic                                    i_clk,
    input logic              [                1:0] i_alloc_valid,
    input kh_pkg::kh_alloc_t [                1:0] i_alloc,
    input logic              [kh_pkg::NUM_TRK-1:0] i_release,
    input logic              [kh_pkg::NUM_TRK-1:0] i_closing
);

  import kh_pkg::*;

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
  // Entries in use, as the tracker sees them
  // ---------------------------------------------------------------------------

  logic      [NUM_TRK-1:0] held_r;
  logic      [NUM_TRK-1:0] high_r;
  logic      [NUM_TRK-1:0] alloc;
  kh_ctx_t   [        1:0] alloc_ctx;
  kh_alloc_t [NUM_TRK-1:0] alloc_data;
  logic      [    TRK_W:0] free_cnt;
  logic      [    TRK_W:0] low_cnt;
  logic      [    TRK_W:0] closing_cnt;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= (held_r | alloc) & ~i_release;
    end
    for (int i = 0; i < NUM_TRK; i++) begin
      if (alloc[i]) high_r[i] <= alloc_data[i].high;
    end
  end

  // Only entries in use release or close, and an allocation needs room
  always_comb begin
    if (rst_n) begin
      assume ((i_release & ~held_r) == '0);
      assume ((i_closing & ~held_r) == '0);
      assume (int'(free_cnt) >= int'(i_alloc_valid[0]) + int'(i_alloc_valid[1]));
    end
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  kh_pocq_free u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_cg_en      (1'b1),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc      (i_alloc),
      .i_release    (i_release),
      .i_closing    (i_closing),
      .i_high       (high_r),
      .i_valid      (held_r),
      .o_alloc_ctx  (alloc_ctx),
      .o_alloc      (alloc),
      .o_alloc_data (alloc_data),
      .o_free_cnt   (free_cnt),
      .o_low_cnt    (low_cnt),
      .o_closing_cnt(closing_cnt)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Every entry not in use is on the free list and counted there, and the
  // two lanes point at the lowest and the highest free entry. Each of the
  // other properties is proved together with this one, which makes it
  // inductive.
  logic [TRK_W-1:0] lowest_free;
  logic [TRK_W-1:0] highest_free;

  always_comb begin
    lowest_free  = '0;
    highest_free = '0;
    for (int i = NUM_TRK - 1; i >= 0; i--) if (!held_r[i]) lowest_free = TRK_W'(i);
    for (int i = 0; i < NUM_TRK; i++) if (!held_r[i]) highest_free = TRK_W'(i);
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      assert (u_dut.free_r == ~held_r);
      assert (int'(free_cnt) == $countones(~held_r));
      assert (u_dut.first_free_r == lowest_free);
      assert (u_dut.last_free_r == highest_free);
    end
  end

  // An allocation takes a free entry, one per lane, never the same twice
  if (PROPERTY == "all" || PROPERTY == "alloc_unique") begin : g_alloc_unique
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert ((alloc & held_r) == '0);
        assert ($countones(alloc) == int'(i_alloc_valid[0]) + int'(i_alloc_valid[1]));
        for (int k = 0; k < 2; k++) begin
          if (i_alloc_valid[k]) begin
            assert (alloc[alloc_ctx[k]]);
            assert (alloc_data[alloc_ctx[k]] == i_alloc[k]);
          end
        end
      end
    end
  end

  // The low-class and closing counts match the entries behind them
  if (PROPERTY == "all" || PROPERTY == "counts") begin : g_counts
    logic [NUM_TRK-1:0] closing_r;
    always_ff @(posedge i_clk) closing_r <= i_closing & ~i_release;
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert (int'(low_cnt) == $countones(held_r & ~high_r));
        assert (int'(closing_cnt) + int'(free_cnt) <= NUM_TRK);
        if (!init_q) begin
          assert ((closing_r & ~held_r) == '0);
          assert (int'(closing_cnt) == $countones(closing_r));
        end
      end
    end
  end

endmodule
