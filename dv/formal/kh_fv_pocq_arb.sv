// =============================================================================
// kh_fv_pocq_arb.sv  Formal harness of the tracker's held-grant arbiter
// =============================================================================

module kh_fv_pocq_arb #(
    parameter string PROPERTY = "all",
    parameter int    N        = 6,
    parameter bit    HOLD     = 1'b1
) (
    input logic         i_clk,
    input logic [N-1:0] i_req,
    input logic [N-1:0] i_first,
    input logic         i_ready
);

  localparam int IDX_W = $clog2(N);
  localparam int WAIT_W = $clog2(N + 1);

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
  // Design and the rules its users keep
  // ---------------------------------------------------------------------------

  logic             valid;
  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic [    N-1:0] held;
  logic             ready;

  // Arbiters without a hold are always taken
  assign ready = HOLD ? i_ready : 1'b1;

  kh_pocq_arb #(
      .N   (N),
      .HOLD(HOLD)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_req    (i_req),
      .i_first  (i_first),
      .i_ready  (ready),
      .o_valid  (valid),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx),
      .o_held   (held)
  );

  always_comb begin
    if (rst_n) begin
      assume ((i_first & (i_first - 1'b1)) == '0);
      if (u_dut.hold_r) assume ((i_first == '0) && ((i_req & u_dut.hold_gnt_r) != '0));
    end
  end

  // ---------------------------------------------------------------------------
  // Round-robin decisions taken by others while each requester waits
  // ---------------------------------------------------------------------------

  logic                     decision;
  logic [N-1:0][WAIT_W-1:0] wait_r;

  assign decision = (i_req != '0) && !u_dut.hold_r && (i_first == '0);

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !i_req[i] || (decision && gnt[i])) begin
        wait_r[i] <= '0;
      end else if (decision && (wait_r[i] != WAIT_W'(N))) begin
        wait_r[i] <= wait_r[i] + 1'b1;
      end
    end
  end

  logic [N-1:0] gnt_q;
  logic         waiting_q;

  always_ff @(posedge i_clk) begin
    gnt_q     <= gnt;
    waiting_q <= valid && !ready;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  if (PROPERTY == "all" || PROPERTY == "grant_legal") begin : g_grant_legal
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert (valid == ((i_req | i_first) != '0));
        if (valid) assert ((gnt != '0) && ((gnt & (gnt - 1'b1)) == '0) && gnt[gnt_idx]);
        assert ((gnt & ~(i_req | i_first)) == '0);
      end
    end
  end

  // A grant that was not taken is offered again, unchanged
  if (PROPERTY == "all" || PROPERTY == "grant_held") begin : g_grant_held
    always_ff @(posedge i_clk) begin
      if (rst_n && !init_q && waiting_q) assert (gnt == gnt_q);
    end
  end

  // The held-grant output names the grant offered again, and nothing else
  if (PROPERTY == "all" || PROPERTY == "held_output") begin : g_held_output
    always_ff @(posedge i_clk) begin
      if (rst_n && !init_q) assert (held == (waiting_q ? gnt_q : '0));
    end
  end

  // A waiting requester sees at most N-1 round-robin decisions for others
  if (PROPERTY == "all" || PROPERTY == "wait_bound") begin : g_wait_bound
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        for (int i = 0; i < N; i++) assert (wait_r[i] <= WAIT_W'(N - 1));
      end
    end
  end

endmodule
