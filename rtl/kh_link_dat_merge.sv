// =============================================================================
// kh_link_dat_merge.sv  RN data egress routing and per-port FIFOs
// =============================================================================

module kh_link_dat_merge #(
    parameter  int DIRECT    = kh_pkg::NUM_SNF,
    parameter  int PORTS     = kh_pkg::NUM_RN,
    parameter  int DEPTH     = kh_pkg::BEATS,
    parameter  int FORWARD   = kh_pkg::NUM_RNF,
    parameter  int FWD_DEPTH = kh_pkg::FWD_DEPTH,
    localparam int CNT_W     = $clog2(DEPTH + 1)
) (
    input  logic                                                     i_clk,
    input  logic                 [  PORTS-1:0]                       i_gclk,
    input  logic                 [  PORTS-1:0]                       i_cg_en,
    input  logic                                                     i_rst_n,
    input  logic                 [  PORTS-1:0]                       i_buf_valid,
    input  kh_pkg::kh_dat_flit_t [  PORTS-1:0]                       i_buf_flit,
    output logic                 [  PORTS-1:0][CNT_W-1:0]            o_buf_count,
    input  logic                 [ DIRECT-1:0]                       i_dir_valid,
    input  kh_pkg::kh_dat_flit_t [ DIRECT-1:0]                       i_dir_flit,
    output logic                 [ DIRECT-1:0][PORTS-1:0][CNT_W-1:0] o_dir_count,
    input  logic                 [FORWARD-1:0]                       i_fwd_valid,
    input  kh_pkg::kh_dat_flit_t [FORWARD-1:0]                       i_fwd_flit,
    output logic                 [FORWARD-1:0]                       o_fwd_ready,
    output logic                 [  PORTS-1:0]                       o_fwd_pop,
    output logic                 [  PORTS-1:0]                       o_valid,
    output kh_pkg::kh_dat_flit_t [  PORTS-1:0]                       o_flit,
    output logic                 [  PORTS-1:0]                       o_reserved,
    output logic                 [  PORTS-1:0]                       o_unreserved_wait,
    input  logic                 [  PORTS-1:0]                       i_unreserved_ok,
    input  logic                 [  PORTS-1:0]                       i_pop,
    output logic                                                     o_busy,
    output logic                                                     o_cg_en
);

  import kh_pkg::*;

  localparam int FLIT_W = $bits(kh_dat_flit_t);
  localparam int QUEUES = 2 + DIRECT;
  localparam int QUEUE_W = $clog2(QUEUES);
  localparam int QUEUE_FWD = QUEUES - 1;
  localparam int FWD_W = (FORWARD > 1) ? $clog2(FORWARD) : 1;
  localparam int FWD_FILL_W = $clog2(FWD_DEPTH + 1);

  // Every source pushes only into a FIFO of its own that it has counted room
  // in, so it is never stalled by another source or by a slow port. The line
  // buffers have one input per port for the same reason. Line-buffer data
  // leaves on the port's reserved DAT credits, and memory and forwarded data
  // only while the transmit channel's registered flag says that unreserved
  // credits are spare.

  // ---------------------------------------------------------------------------
  // Routing by target
  // ---------------------------------------------------------------------------

  logic [PORTS-1:0]              port_push;
  logic [PORTS-1:0][ QUEUES-1:0] queue_valid;
  logic [PORTS-1:0][FORWARD-1:0] fwd_req;
  logic [PORTS-1:0][FORWARD-1:0] fwd_gnt;
  logic [PORTS-1:0]              fwd_push;
  logic [PORTS-1:0]              fwd_full;
  logic [PORTS-1:0][ DIRECT-1:0] dir_push;
  logic [PORTS-1:0][ DIRECT-1:0] dir_bypass;
  logic [PORTS-1:0][ DIRECT-1:0] dir_store;
  logic [PORTS-1:0][ DIRECT-1:0] dir_pop;
  logic [PORTS-1:0][ QUEUES-1:0] queue_cg_en;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int f = 0; f < FORWARD; f++) begin
        fwd_req[p][f] = i_fwd_valid[f] && (i_fwd_flit[f].tgt_id == NODE_ID_W'(p));
      end
    end
  end

  // The tracker reserves room before it forwards, so a full FIFO is only seen
  // with a stray forwarded beat, which then waits
  always_comb begin
    o_fwd_ready = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int f = 0; f < FORWARD; f++) begin
        if (fwd_gnt[p][f] && !fwd_full[p]) o_fwd_ready[f] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-port FIFOs and output arbitration
  // ---------------------------------------------------------------------------

  // Every FIFO has a clock gate of its own, open only in a cycle that pushes
  // or pops it. The output arbiter of a port is on the port's transmit clock,
  // which runs whenever the port has a beat to send.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic         [QUEUES-1:0] queue_empty;
    logic         [QUEUES-1:0] queue_gnt;
    logic         [QUEUES-1:0] queue_pop;
    kh_dat_flit_t [QUEUES-1:0] queue_head;
    logic         [QUEUES-1:0] queue_gclk;

    for (genvar q = 0; q < QUEUES; q++) begin : g_cg
      kh_clkgate u_cg (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_en     (queue_cg_en[p][q]),
          .i_test_en(1'b0),
          .o_gclk   (queue_gclk[q])
      );
    end

    // Line-buffer FIFO
    assign port_push[p]      = i_buf_valid[p];
    assign queue_cg_en[p][0] = port_push[p] || queue_pop[0];

    kh_fifo #(
        .WIDTH(FLIT_W),
        .DEPTH(DEPTH)
    ) u_fifo (
        .i_clk(queue_gclk[0]),
        .i_rst_n(i_rst_n),
        .i_push(port_push[p]),
        .i_data(i_buf_flit[p]),
        .i_pop(queue_pop[0]),
        .o_data(queue_head[0]),
        .o_empty(queue_empty[0]),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_full(),  // the line buffers count their own room
        /* verilator lint_on PINCONNECTEMPTY */
        .o_count(o_buf_count[p])
    );

`ifndef SYNTHESIS
    a_buf_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_push[p] |-> o_buf_count[p] < CNT_W'(DEPTH));
`endif

    // Direct FIFOs
    for (genvar d = 0; d < DIRECT; d++) begin : g_direct
      kh_dat_flit_t stored_head;
      logic         stored_empty;

      assign dir_push[p][d]   = i_dir_valid[d] && (i_dir_flit[d].tgt_id == NODE_ID_W'(p));

      // A beat reaching an empty FIFO is offered to the egress in the same
      // cycle and stored only if the egress does not take it. Read data
      // comes from kh_mem's output register, so the bypass starts at a flop.
      assign dir_bypass[p][d] = stored_empty && dir_push[p][d];
      assign queue_empty[1+d] = stored_empty && !dir_push[p][d];
      assign queue_head[1+d]  = stored_empty ? i_dir_flit[d] : stored_head;
      assign dir_store[p][d]  = dir_push[p][d] && !(dir_bypass[p][d] && queue_pop[1+d]);
      assign dir_pop[p][d]    = queue_pop[1+d] && !dir_bypass[p][d];

      assign queue_cg_en[p][1+d] = dir_store[p][d] || dir_pop[p][d];

      kh_fifo #(
          .WIDTH(FLIT_W),
          .DEPTH(DEPTH)
      ) u_dir_fifo (
          .i_clk(queue_gclk[1+d]),
          .i_rst_n(i_rst_n),
          .i_push(dir_store[p][d]),
          .i_data(i_dir_flit[d]),
          .i_pop(dir_pop[p][d]),
          .o_data(stored_head),
          .o_empty(stored_empty),
          /* verilator lint_off PINCONNECTEMPTY */
          .o_full(),  // the source counts its own room
          /* verilator lint_on PINCONNECTEMPTY */
          .o_count(o_dir_count[d][p])
      );

`ifndef SYNTHESIS
      a_dir_room :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dir_push[p][d] |-> o_dir_count[d][p] < CNT_W'(DEPTH));
`endif
    end

    // Forwarded data, one owner a cycle, each owner's beats in order
    logic         [     FWD_W-1:0] fwd_idx;
    logic         [FWD_FILL_W-1:0] fwd_count;
    kh_dat_flit_t                  fwd_in;

    assign fwd_push[p] = (fwd_req[p] != '0) && !fwd_full[p];

    // The forward arbiter moves only on a push, so it shares the FIFO's gate
    assign queue_cg_en[p][QUEUE_FWD] = fwd_push[p] || queue_pop[QUEUE_FWD];

    kh_rr_arb #(
        .N(FORWARD)
    ) u_fwd_arb (
        .i_clk    (queue_gclk[QUEUE_FWD]),
        .i_rst_n  (i_rst_n),
        .i_req    (fwd_req[p]),
        .i_advance(fwd_push[p]),
        .o_gnt    (fwd_gnt[p]),
        .o_gnt_idx(fwd_idx)
    );

    always_comb begin
      fwd_in = '0;
      for (int f = 0; f < FORWARD; f++) begin
        if (fwd_gnt[p][f]) fwd_in = fwd_in | i_fwd_flit[f];
      end
    end

    kh_fifo #(
        .WIDTH(FLIT_W),
        .DEPTH(FWD_DEPTH)
    ) u_fwd_fifo (
        .i_clk  (queue_gclk[QUEUE_FWD]),
        .i_rst_n(i_rst_n),
        .i_push (fwd_push[p]),
        .i_data (fwd_in),
        .i_pop  (queue_pop[QUEUE_FWD]),
        .o_data (queue_head[QUEUE_FWD]),
        .o_empty(queue_empty[QUEUE_FWD]),
        .o_full (fwd_full[p]),
        .o_count(fwd_count)
    );

    logic unused_fwd;
    assign unused_fwd = ^{fwd_idx, fwd_count};
    assign o_fwd_pop[p] = queue_pop[QUEUE_FWD];

    // Output
    logic [ QUEUES-1:0] queue_req;
    logic [QUEUE_W-1:0] queue_pick;

    assign queue_valid[p] = ~queue_empty;
    assign queue_req      = queue_valid[p] & {{(QUEUES - 1){i_unreserved_ok[p]}}, 1'b1};

    kh_rr_arb #(
        .N(QUEUES)
    ) u_out_arb (
        .i_clk    (i_gclk[p]),
        .i_rst_n  (i_rst_n),
        .i_req    (queue_req),
        .i_advance(i_pop[p]),
        .o_gnt    (queue_gnt),
        .o_gnt_idx(queue_pick)
    );

    logic unused_pick;
    assign unused_pick = ^queue_pick;

    always_comb begin
      o_flit[p] = '0;
      for (int q = 0; q < QUEUES; q++) begin
        if (queue_gnt[q]) o_flit[p] = o_flit[p] | queue_head[q];
      end
    end

    assign queue_pop            = i_pop[p] ? queue_gnt : '0;
    assign o_valid[p]           = (queue_req != '0);
    assign o_reserved[p]        = queue_gnt[0];
    assign o_unreserved_wait[p] = (queue_valid[p][QUEUES-1:1] != '0);
  end

  always_comb begin
    o_busy = 1'b0;
    for (int p = 0; p < PORTS; p++) o_busy = o_busy || (queue_valid[p] != '0);
  end

  assign o_cg_en = queue_cg_en != '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar p = 0; p < PORTS; p++) begin : g_buf_check
    a_buf_target :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_buf_valid[p] |-> (i_buf_flit[p].tgt_id == NODE_ID_W'(p)));
  end
  for (genvar d = 0; d < DIRECT; d++) begin : g_dir_check
    a_dir_target_is_rn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dir_valid[d] |-> (i_dir_flit[d].tgt_id < NODE_ID_W'(PORTS)));
  end
  c_dir_bypass_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (dir_bypass & ~dir_store) != '0);
  c_dir_bypass_stored :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (dir_bypass & dir_store) != '0);
  for (genvar f = 0; f < FORWARD; f++) begin : g_fwd_check
    a_fwd_target_is_rn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fwd_valid[f] |-> (i_fwd_flit[f].tgt_id < NODE_ID_W'(PORTS)));
  end
  for (genvar p = 0; p < PORTS; p++) begin : g_port_check
    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[p] |-> o_valid[p]);
    a_pop_unreserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pop[p] && !o_reserved[p]) |-> i_unreserved_ok[p])
    else $error("memory or forwarded data leaves without spare unreserved credits");
    c_reserved_passes :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop[p] && o_reserved[p] && o_unreserved_wait[p] && !i_unreserved_ok[p]);

    // Each FIFO moves only on its own push or pop, the forward arbiter on a
    // forward push and the output arbiter on a pop
    a_cg_hold_buf :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (port_push[p] || g_port[p].queue_pop[0]) |-> queue_cg_en[p][0])
    else $error("line-buffer egress FIFO changes with its clock enable low");
    a_cg_hold_fwd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fwd_push[p] || g_port[p].queue_pop[QUEUE_FWD]) |-> queue_cg_en[p][QUEUE_FWD])
    else $error("forward egress FIFO or arbiter changes with its clock enable low");
    a_cg_hold_out_arb :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[p] |-> i_cg_en[p])
    else $error("egress output arbiter moves with the port's transmit clock enable low");
    for (genvar d = 0; d < DIRECT; d++) begin : g_dir_hold
      a_cg_hold_dir :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (dir_store[p][d] || dir_pop[p][d]) |-> queue_cg_en[p][1+d])
      else $error("direct egress FIFO changes with its clock enable low");
    end
  end
`endif

endmodule
