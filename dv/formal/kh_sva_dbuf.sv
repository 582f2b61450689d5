// =============================================================================
// kh_sva_dbuf.sv  Line buffer allocation and credit properties for simulation
// =============================================================================

module kh_sva_dbuf
  import kh_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input kh_buf_alloc_t                i_alloc,
    input logic                         o_alloc_gnt,
    input logic                         i_free_valid,
    input kh_ctx_t                      i_free_ctx,
    input logic          [  NUM_RN-1:0] o_crd_take,
    input kh_crd_back_t                 o_crd_back,
    input logic          [  NUM_RN-1:0] o_rn_dat_valid,
    input kh_dat_flit_t  [  NUM_RN-1:0] o_rn_dat_flit,
    input logic          [NUM_DBUF-1:0] alloc_mask,
    input logic          [NUM_DBUF-1:0] free_mask,
    input logic          [NUM_DBUF-1:0] used_r
);

  // Buffers each context holds, counted from the grants and releases
  logic [ NUM_CTX-1:0][NUM_DBUF-1:0] held_r;
  logic [NUM_DBUF-1:0]               held_any;
  logic                              shared;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!i_rst_n) held_r[c] <= '0;
      else if (o_alloc_gnt && (int'(i_alloc.ctx) == c)) held_r[c] <= alloc_mask;
      else if (i_free_valid && (int'(i_free_ctx) == c)) held_r[c] <= '0;
    end
  end

  always_comb begin
    held_any = '0;
    shared   = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if ((held_any & held_r[c]) != '0) shared = 1'b1;
      held_any = held_any | held_r[c];
    end
  end

  a_alloc_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_gnt |-> (((alloc_mask & used_r) == '0) && ($countones(
      alloc_mask
  ) == int'(i_alloc.count))))
  else $error("line buffer granted twice or in the wrong number");

  a_none_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (used_r == held_any) && !shared && (!i_free_valid || (free_mask == held_r[i_free_ctx])))
  else $error("line buffer lost, shared or freed for the wrong context");

  // ---------------------------------------------------------------------------
  // Held DAT credits, from the ports alone
  // ---------------------------------------------------------------------------

  // Each context's owed beats and port follow its grant, the CompData beats
  // sent for it (named by their DBID) and its free. A take is expected in the
  // cycle after its grant and a free's leftover two cycles after the free.
  int                owed_m     [NUM_CTX];
  int                port_m     [NUM_CTX];
  logic              push_bad_r;
  logic [NUM_RN-1:0] take_exp_r;
  kh_crd_back_t      back_exp_r [2];

  always_ff @(posedge i_clk) begin
    kh_crd_back_t back_exp;
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        owed_m[c] <= 0;
        port_m[c] <= 0;
      end
      push_bad_r <= 1'b0;
      take_exp_r <= '0;
      back_exp_r <= '{default: '0};
    end else begin
      int owed [NUM_CTX];
      owed       = owed_m;
      push_bad_r <= 1'b0;
      for (int n = 0; n < NUM_RN; n++) begin
        if (o_rn_dat_valid[n]) begin
          int c;
          c = int'(o_rn_dat_flit[n].dbid);
          if (c >= NUM_CTX || owed[c] == 0 || port_m[c] != n) begin
            push_bad_r <= 1'b1;
          end else begin
            owed[c]--;
          end
        end
      end
      back_exp = '0;
      if (i_free_valid && int'(i_free_ctx) < NUM_CTX) begin
        back_exp[port_m[i_free_ctx]] = CRD_BACK_W'(owed[i_free_ctx]);
        owed[i_free_ctx] = 0;
      end
      take_exp_r <= '0;
      if (o_alloc_gnt && int'(i_alloc.ctx) < NUM_CTX) begin
        owed[i_alloc.ctx]   = i_alloc.send ? BEATS : 0;
        port_m[i_alloc.ctx] <= int'(i_alloc.port);
        if (i_alloc.send) take_exp_r <= NUM_RN'(1) << i_alloc.port;
      end
      owed_m        <= owed;
      back_exp_r[0] <= back_exp;
      back_exp_r[1] <= back_exp_r[0];
    end
  end

  a_crd_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_crd_take == take_exp_r)
  else $error("line buffer credit take differs from the granted send allocations");

  a_crd_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_crd_back == back_exp_r[1])
  else $error("line buffer credits handed back differ from the beats left unsent");

  a_crd_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !push_bad_r)
  else $error("line-buffer beat sent for a context with no held credit left");

endmodule

bind kh_dbuf kh_sva_dbuf u_sva_dbuf (.*);
