// =============================================================================
// kh_link_dat_merge.sv  RN data egress routing and per-port FIFOs
// =============================================================================

module kh_link_dat_merge #(
    parameter int SOURCES = 3,
    parameter int PORTS   = kh_pkg::NUM_RN,
    parameter int DEPTH   = kh_pkg::BEATS
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                 [SOURCES-1:0] i_valid,
    input  kh_pkg::kh_dat_flit_t [SOURCES-1:0] i_flit,
    output logic                 [SOURCES-1:0] o_ready,
    output logic                 [  PORTS-1:0] o_valid,
    output kh_pkg::kh_dat_flit_t [  PORTS-1:0] o_flit,
    input  logic                 [  PORTS-1:0] i_pop,
    output logic                               o_busy
);

  import kh_pkg::*;

  localparam int FLIT_W = $bits(kh_dat_flit_t);
  localparam int SRC_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int CNT_W = $clog2(DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Routing by target
  // ---------------------------------------------------------------------------

  logic [PORTS-1:0][SOURCES-1:0] port_req;
  logic [PORTS-1:0][SOURCES-1:0] port_gnt;
  logic [PORTS-1:0]              port_push;
  logic [PORTS-1:0]              port_full;
  logic [PORTS-1:0]              port_empty;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int s = 0; s < SOURCES; s++) begin
        port_req[p][s] = i_valid[s] && (i_flit[s].tgt_id == NODE_ID_W'(p));
      end
    end
  end

  always_comb begin
    o_ready = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (port_gnt[p][s] && !port_full[p]) o_ready[s] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-port arbitration and FIFO
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [SRC_W-1:0] gnt_idx;
    logic [CNT_W-1:0] count;

    assign port_push[p] = (port_req[p] != '0) && !port_full[p];

    kh_rr_arb #(
        .N(SOURCES)
    ) u_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (port_req[p]),
        .i_advance(port_push[p]),
        .o_gnt    (port_gnt[p]),
        .o_gnt_idx(gnt_idx)
    );

    kh_fifo #(
        .WIDTH(FLIT_W),
        .DEPTH(DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (port_push[p]),
        .i_data (i_flit[gnt_idx]),
        .i_pop  (i_pop[p]),
        .o_data (o_flit[p]),
        .o_empty(port_empty[p]),
        .o_full (port_full[p]),
        .o_count(count)
    );

    assign o_valid[p] = !port_empty[p];

    logic unused_count;
    assign unused_count = ^count;
  end

  assign o_busy = (port_empty != '1);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar s = 0; s < SOURCES; s++) begin : g_src_check
    a_target_is_rn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[s] |-> (i_flit[s].tgt_id < NODE_ID_W'(PORTS)));
    a_valid_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid[s] && !o_ready[s]) |=> (i_valid[s] && $stable(
        i_flit[s]
    )));
  end
  for (genvar p = 0; p < PORTS; p++) begin : g_port_check
    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[p] |-> o_valid[p]);
  end
`endif

endmodule
