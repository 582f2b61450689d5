// =============================================================================
// kh_link_rx_chan.sv  Credited receive channel with ingress buffer
// =============================================================================

module kh_link_rx_chan #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = kh_pkg::LINK_CREDITS,
    parameter  bit EVENT = 1'b0,
    parameter  bit HEAD_REG = 1'b0,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_gclk,
    input  logic             i_cg_en,
    input  logic             i_rst_n,
    input  logic             i_run,
    input  logic             i_flitv,
    input  logic [WIDTH-1:0] i_flit,
    input  logic             i_lcrd_return,
    input  logic             i_drop,
    output logic             o_lcrdv,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_flit,
    input  logic             i_ready,
    output logic             o_push,
    output logic             o_no_credit,
    output logic             o_crd_clear,
    output logic             o_busy
);

  logic [CNT_W-1:0] crd_out_r;
  logic [CNT_W-1:0] crd_out_nxt;
  logic             offer_r;
  logic             offer_nxt;
  logic             take;
  logic [CNT_W-1:0] occupancy;
  logic [CNT_W-1:0] occupancy_nxt;
  logic [  CNT_W:0] claimed_nxt;
  logic             late_release;

  // ---------------------------------------------------------------------------
  // Credit grant
  // ---------------------------------------------------------------------------

  // Gated by reset itself, so that no credit leaves in the first reset cycle
  assign o_lcrdv     = offer_r && i_run && i_rst_n;
  assign take        = i_flitv && (crd_out_r != '0);

  // A credit return or a dropped flit hands its credit back and takes no slot
  assign o_push      = take && !i_lcrd_return && !i_drop;
  assign o_no_credit = i_flitv && (crd_out_r == '0);
  assign o_crd_clear = (crd_out_r == '0);

  // A slot released by a late pop adds its credit at the last gate
  assign crd_out_nxt = crd_out_r + CNT_W'(o_lcrdv) - CNT_W'(take);
  assign claimed_nxt = (CNT_W + 1)'(crd_out_nxt) + (CNT_W + 1)'(occupancy_nxt);
  assign offer_nxt   = (claimed_nxt < (CNT_W + 1)'(DEPTH)) ||
                       (late_release && (claimed_nxt == (CNT_W + 1)'(DEPTH)));

  // The offer resets to its value for an empty channel with no credit out.
  // Reset low, it would rise in the first idle cycle after reset with the
  // clock gated off.
  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      crd_out_r <= '0;
      offer_r   <= 1'b1;
    end else begin
      crd_out_r <= crd_out_nxt;
      offer_r   <= offer_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Ingress storage
  // ---------------------------------------------------------------------------

  generate
    if (EVENT) begin : g_event
      // The consumer takes the flit in the cycle it is valid, so one stage
      // holds it and never counts against the credits.
      logic             valid_r;
      logic [WIDTH-1:0] flit_r;

      always_ff @(posedge i_gclk) begin
        if (!i_rst_n) begin
          valid_r <= 1'b0;
        end else begin
          valid_r <= o_push;
        end
      end

      always_ff @(posedge i_gclk) begin
        if (o_push) flit_r <= i_flit;
      end

      assign o_valid       = valid_r;
      assign o_flit        = flit_r;
      assign occupancy     = '0;
      assign occupancy_nxt = '0;
      assign late_release  = 1'b0;
      assign o_busy        = valid_r;

      logic unused_ready;
      assign unused_ready = i_ready;

`ifndef SYNTHESIS
      a_event_taken :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_ready);
      a_cg_hold_event :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((o_push != valid_r) || (o_push && (i_flit != flit_r))) |-> i_cg_en)
      else $error("receive event stage changes with the channel clock enable low");
`endif
    end else if (HEAD_REG) begin : g_head
      // The head has a register of its own and the other entries sit in a
      // ring behind it, so the consumer reads a flop and its ready moves
      // only the head register and the ring's read pointer.
      localparam int RING = DEPTH - 1;
      localparam int PTR_W = (RING > 1) ? $clog2(RING) : 1;

      logic [WIDTH-1:0] head_r;
      logic [WIDTH-1:0] ring_r   [RING];
      logic [PTR_W-1:0] wr_ptr_r;
      logic [PTR_W-1:0] rd_ptr_r;
      logic [CNT_W-1:0] count_r;
      logic             ring_any;
      logic             pop;
      logic             to_head;

      function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
        if (ptr == PTR_W'(RING - 1)) return '0;
        return ptr + 1'b1;
      endfunction

      assign o_valid  = (count_r != '0);
      assign o_flit   = head_r;
      assign pop      = i_ready && o_valid;
      assign ring_any = (count_r > CNT_W'(1));
      assign to_head  = (count_r == '0) || ((count_r == CNT_W'(1)) && pop);

      always_ff @(posedge i_gclk) begin
        if (!i_rst_n) begin
          count_r  <= '0;
          wr_ptr_r <= '0;
          rd_ptr_r <= '0;
        end else begin
          count_r <= count_r + CNT_W'(o_push) - CNT_W'(pop);
          if (o_push && !to_head) wr_ptr_r <= next_ptr(wr_ptr_r);
          if (pop && ring_any) rd_ptr_r <= next_ptr(rd_ptr_r);
        end
      end

      // Storage is not reset, only the count and the pointers are
      always_ff @(posedge i_gclk) begin
        if (pop && ring_any) begin
          head_r <= ring_r[rd_ptr_r];
        end else if (o_push && to_head) begin
          head_r <= i_flit;
        end
        if (o_push && !to_head) ring_r[wr_ptr_r] <= i_flit;
      end

      assign occupancy     = count_r;
      assign occupancy_nxt = count_r + CNT_W'(o_push) - CNT_W'(pop);
      assign late_release  = 1'b0;
      assign o_busy        = o_valid;

`ifndef SYNTHESIS
      a_no_overflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_push |-> ((count_r != CNT_W'(DEPTH)) || pop));
      a_valid_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_valid && !i_ready) |=> (o_valid && $stable(
          o_flit
      )));
      a_cg_hold_head :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_push || pop) |-> i_cg_en)
      else $error("receive buffer changes with the channel clock enable low");
`endif
    end else begin : g_buffer
      // The consumer's ready only sets a flag and frees the slot's credit.
      // The entries move up a place in the next cycle, when the flag is a
      // register, so the late ready reaches two flops and the head is one of
      // the first two entries, picked by the flag. A credit offered at the pop
      // brings its flit one cycle later, after the move.
      logic [WIDTH-1:0] entry_r  [DEPTH];
      logic [CNT_W-1:0] count_r;
      logic [CNT_W-1:0] count_nxt;
      logic [CNT_W-1:0] fill;
      logic             popped_r;
      logic             pop;

      assign o_valid   = count_r > CNT_W'(popped_r);
      assign o_flit    = popped_r ? entry_r[1] : entry_r[0];
      assign pop       = i_ready && o_valid;
      assign fill      = count_r - CNT_W'(popped_r);
      assign count_nxt = fill + CNT_W'(o_push);

      always_ff @(posedge i_gclk) begin
        if (!i_rst_n) begin
          count_r  <= '0;
          popped_r <= 1'b0;
        end else begin
          count_r  <= count_nxt;
          popped_r <= pop;
        end
      end

      // Storage is not reset, only the count and the flag are. Every flit
      // that takes a credit is written to the first free entry, which a
      // dropped flit or a credit return leaves free, so the late drop
      // decision reaches the count alone.
      always_ff @(posedge i_gclk) begin
        for (int e = 0; e < DEPTH; e++) begin
          if (take && (fill == CNT_W'(e))) begin
            entry_r[e] <= i_flit;
          end else if (popped_r && (e + 1 < DEPTH)) begin
            entry_r[e] <= entry_r[(e+1)%DEPTH];
          end
        end
      end

      assign occupancy     = fill;
      assign occupancy_nxt = count_nxt;
      assign late_release  = pop;
      assign o_busy        = (count_r != '0);

`ifndef SYNTHESIS
      a_no_overflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_push |-> (occupancy != CNT_W'(DEPTH)));
      a_valid_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_valid && !i_ready) |=> (o_valid && $stable(
          o_flit
      )));
      a_cg_hold_buffer :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (take || pop || popped_r) |-> i_cg_en)
      else $error("receive buffer changes with the channel clock enable low");
`endif
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((CNT_W + 1)'(crd_out_r) + (CNT_W + 1)'(occupancy)) <= (CNT_W + 1)'(DEPTH));
  a_lcrdv_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lcrdv |-> i_run);
  a_cg_hold_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((crd_out_nxt != crd_out_r) || (offer_nxt != offer_r)) |-> i_cg_en)
  else $error("receive credit count changes with the channel clock enable low");
`endif

endmodule
