// =============================================================================
// kh_link_rx_chan.sv  Credited receive channel with ingress buffer
// =============================================================================

module kh_link_rx_chan #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = kh_pkg::LINK_CREDITS,
    parameter  bit EVENT = 1'b0,
    parameter  bit REG_OUT = 1'b0,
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

  // ---------------------------------------------------------------------------
  // Credit grant
  // ---------------------------------------------------------------------------

  // Gated by reset itself, so that no credit leaves in the first reset cycle
  assign o_lcrdv     = offer_r && i_run && i_rst_n;
  assign take        = i_flitv && (crd_out_r != '0);
  assign o_push      = take && !i_lcrd_return;
  assign o_no_credit = i_flitv && (crd_out_r == '0);
  assign o_crd_clear = (crd_out_r == '0);

  assign crd_out_nxt = crd_out_r + CNT_W'(o_lcrdv) - CNT_W'(take);
  assign offer_nxt   = (crd_out_nxt + occupancy_nxt) < CNT_W'(DEPTH);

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
      assign o_busy        = valid_r;

      logic unused_ready;
      assign unused_ready = i_ready;

`ifndef SYNTHESIS
      a_event_taken :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_ready);
      a_cg_hold_event :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((o_push != valid_r) || (o_push && (i_flit != flit_r))) |-> i_cg_en)
      else $error("receive event stage changes with the ingress clock enable low");
`endif
    end else begin : g_fifo
      logic empty;
      logic full;
      logic pop;

      kh_fifo #(
          .WIDTH  (WIDTH),
          .DEPTH  (DEPTH),
          .REG_OUT(REG_OUT)
      ) u_fifo (
          .i_clk  (i_gclk),
          .i_rst_n(i_rst_n),
          .i_push (o_push),
          .i_data (i_flit),
          .i_pop  (pop),
          .o_data (o_flit),
          .o_empty(empty),
          .o_full (full),
          .o_count(occupancy)
      );

      assign o_valid       = !empty;
      assign pop           = i_ready && !empty;
      assign occupancy_nxt = occupancy + CNT_W'(o_push) - CNT_W'(pop);
      assign o_busy        = !empty;

      logic unused_full;
      assign unused_full = full;

`ifndef SYNTHESIS
      a_valid_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_valid && !i_ready) |=> (o_valid && $stable(
          o_flit
      )));
      a_cg_hold_fifo :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_push || pop) |-> i_cg_en)
      else $error("receive buffer changes with the ingress clock enable low");
`endif
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (crd_out_r + occupancy) <= CNT_W'(DEPTH));
  a_lcrdv_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lcrdv |-> i_run);
  a_cg_hold_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((crd_out_nxt != crd_out_r) || (offer_nxt != offer_r)) |-> i_cg_en)
  else $error("receive credit count changes with the ingress clock enable low");
`endif

endmodule
