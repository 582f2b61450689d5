// =============================================================================
// kh_fv_pocq_cam.sv  Formal harness of the line hazard CAM
// =============================================================================

module kh_fv_pocq_cam #(
    parameter  string PROPERTY   = "all",
    localparam int    LINE_SEL_W = 1
) (
    input logic                                                   i_clk,
    input logic            [                 1:0]                 i_alloc_valid,
    input kh_pkg::kh_ctx_t [                 1:0]                 i_alloc_ctx,
    input logic            [                 1:0][LINE_SEL_W-1:0] i_alloc_sel,
    input logic                                                   i_victim_valid,
    input kh_pkg::kh_ctx_t                                        i_victim_ctx,
    input logic            [      LINE_SEL_W-1:0]                 i_victim_sel,
    input logic            [kh_pkg::SF_BANKS-1:0]                 i_take_valid,
    input kh_pkg::kh_ctx_t [kh_pkg::SF_BANKS-1:0]                 i_take_owner,
    input kh_pkg::kh_ctx_t [kh_pkg::SF_BANKS-1:0]                 i_take_victim,
    input logic            [ kh_pkg::NUM_CTX-1:0]                 i_release
);

  import kh_pkg::*;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;
  assign rst_n = !init_r;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  // Requests and victims name one of two lines
  kh_line_t [        1:0] alloc_line;
  kh_line_t               victim_line;
  logic     [NUM_CTX-1:0] valid;
  logic     [NUM_CTX-1:0] active;
  kh_line_t [NUM_CTX-1:0] line;

  assign alloc_line[0] = kh_line_t'(i_alloc_sel[0]);
  assign alloc_line[1] = kh_line_t'(i_alloc_sel[1]);
  assign victim_line   = kh_line_t'(i_victim_sel);

  kh_pocq_cam u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_cg_en       (1'b1),
      .i_alloc_valid (i_alloc_valid),
      .i_alloc_ctx   (i_alloc_ctx),
      .i_alloc_line  (alloc_line),
      .i_victim_valid(i_victim_valid),
      .i_victim_ctx  (i_victim_ctx),
      .i_victim_line (victim_line),
      .i_victim_line_copy(victim_line),
      .i_take_valid  (i_take_valid),
      .i_take_owner  (i_take_owner),
      .i_take_victim (i_take_victim),
      .i_release     (i_release),
      .o_valid       (valid),
      .o_active      (active),
      .o_line        (line)
  );

  // ---------------------------------------------------------------------------
  // Rules the tracker keeps
  // ---------------------------------------------------------------------------

  // Requests go into free tracker entries and victims into free victim
  // contexts, only owners release, and a take-back names an owner and the
  // victim right behind it
  logic [NUM_CTX-1:0] removed;

  always_comb begin
    removed = '0;
    for (int b = 0; b < SF_BANKS; b++) begin
      if (i_take_valid[b]) removed[i_take_victim[b]] = 1'b1;
    end
  end

  // Lane 0 takes the lowest free tracker context and lane 1 the highest, as
  // the free list hands them out, and a victim takes the lowest free victim
  // context. Fixing the choice also keeps the solvers from trying every
  // renaming of the contexts.
  kh_ctx_t lowest_free;
  kh_ctx_t highest_free;
  kh_ctx_t lowest_victim;

  always_comb begin
    lowest_free   = '0;
    highest_free  = '0;
    lowest_victim = '0;
    for (int c = NUM_TRK - 1; c >= 0; c--) if (!valid[c]) lowest_free = kh_ctx_t'(c);
    for (int c = 0; c < NUM_TRK; c++) if (!valid[c]) highest_free = kh_ctx_t'(c);
    for (int c = NUM_CTX - 1; c >= NUM_TRK; c--) begin
      if (!valid[c] || removed[c]) lowest_victim = kh_ctx_t'(c);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < 2; k++) begin
        if (i_alloc_valid[k]) begin
          assume (int'(i_alloc_ctx[k]) < NUM_TRK);
          assume (!valid[i_alloc_ctx[k]]);
        end
      end
      if (i_alloc_valid[0]) assume (i_alloc_ctx[0] == lowest_free);
      if (i_alloc_valid[1]) assume (i_alloc_ctx[1] == highest_free);
      if (&i_alloc_valid) assume (i_alloc_ctx[0] != i_alloc_ctx[1]);
      if (i_victim_valid) begin
        assume ((int'(i_victim_ctx) >= NUM_TRK) && (int'(i_victim_ctx) < NUM_CTX));
        assume (!valid[i_victim_ctx] || removed[i_victim_ctx]);
        assume (i_victim_ctx == lowest_victim);
      end
      assume ((i_release & ~(valid & active)) == '0);
      for (int b = 0; b < SF_BANKS; b++) begin
        if (i_take_valid[b]) begin
          assume (int'(i_take_owner[b]) < NUM_TRK);
          assume (int'(i_take_victim[b]) >= NUM_TRK && int'(i_take_victim[b]) < NUM_CTX);
          assume (valid[i_take_owner[b]] && active[i_take_owner[b]]);
          assume (!u_dut.tail_r[i_take_owner[b]]);
          assume (u_dut.next_r[i_take_owner[b]] == i_take_victim[b]);
          assume (!i_release[i_take_owner[b]]);
          for (int o = b + 1; o < SF_BANKS; o++) begin
            if (i_take_valid[o]) begin
              assume (i_take_owner[o] != i_take_owner[b]);
              assume (i_take_victim[o] != i_take_victim[b]);
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arrival order of the requests
  // ---------------------------------------------------------------------------

  // Bit [c][d] is set while request c arrived before request d. In one cycle
  // lane 0 arrives before lane 1.
  logic [NUM_TRK-1:0][NUM_TRK-1:0] older_r;

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NUM_TRK; d++) begin
      for (int k = 0; k < 2; k++) begin
        if (i_alloc_valid[k] && (int'(i_alloc_ctx[k]) == d)) begin
          for (int c = 0; c < NUM_TRK; c++) begin
            older_r[c][d] <= valid[c] || ((k == 1) && i_alloc_valid[0] &&
                                          (int'(i_alloc_ctx[0]) == c));
            older_r[d][c] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Each property is one flag, so the proof has a single target
  logic two_active;
  logic out_of_order;
  logic bad_link;

  always_comb begin
    two_active   = 1'b0;
    out_of_order = 1'b0;
    bad_link     = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int d = c + 1; d < NUM_CTX; d++) begin
        if (valid[c] && valid[d] && active[c] && active[d] && (line[c] == line[d]))
          two_active = 1'b1;
      end
      if (valid[c] && !u_dut.tail_r[c]) begin
        if (int'(u_dut.next_r[c]) >= NUM_CTX) bad_link = 1'b1;
        else if (!valid[u_dut.next_r[c]] || active[u_dut.next_r[c]] ||
                 (line[u_dut.next_r[c]] != line[c]))
          bad_link = 1'b1;
      end
    end
    for (int c = 0; c < NUM_TRK; c++) begin
      for (int d = 0; d < NUM_TRK; d++) begin
        if (valid[c] && valid[d] && active[d] && older_r[c][d] && (line[c] == line[d]))
          out_of_order = 1'b1;
      end
    end
  end

  // Shape of the wait lists: an owner heads its list, every waiter has
  // exactly one context linked to it, and a line has at most one tail. The
  // proofs by induction take these as support.
  logic bad_shape;

  always_comb begin
    bad_shape = 1'b0;
    for (int d = 0; d < NUM_CTX; d++) begin
      int preds;
      preds = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (valid[c] && !u_dut.tail_r[c] && (int'(u_dut.next_r[c]) == d)) preds++;
        if ((c != d) && valid[c] && valid[d] && u_dut.tail_r[c] && u_dut.tail_r[d] &&
            (line[c] == line[d]))
          bad_shape = 1'b1;
      end
      if (valid[d] && active[d] && (preds != 0)) bad_shape = 1'b1;
      if (valid[d] && !active[d] && (preds != 1)) bad_shape = 1'b1;
    end
  end

  if (PROPERTY == "support") begin : g_support
    always_ff @(posedge i_clk) begin
      if (rst_n) assert (!two_active && !bad_link && !bad_shape);
    end
  end

  // At most one active context per line
  if (PROPERTY == "all" || PROPERTY == "one_active") begin : g_one_active
    always_ff @(posedge i_clk) begin
      if (rst_n) assert (!two_active);
    end
  end

  // A request becomes active only after every older request of its line
  // has left
  if (PROPERTY == "all" || PROPERTY == "arrival_order") begin : g_arrival_order
    always_ff @(posedge i_clk) begin
      if (rst_n) assert (!out_of_order);
    end
  end

  // Every waiter is linked behind a valid waiter of its own line
  if (PROPERTY == "all" || PROPERTY == "links") begin : g_links
    always_ff @(posedge i_clk) begin
      if (rst_n) assert (!bad_link);
    end
  end

endmodule
