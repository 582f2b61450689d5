// =============================================================================
// kh_fv_rr_arb.sv  Formal harness of the round-robin arbiter
// =============================================================================

module kh_fv_rr_arb #(
    parameter string PROPERTY = "all",
    parameter int    N        = 4
) (
    input logic         i_clk,
    input logic [N-1:0] i_req,
    input logic         i_advance
);

  localparam int IDX_W = $clog2(N);
  localparam int WAIT_W = $clog2(N + 1);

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

  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;

  kh_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_req    (i_req),
      .i_advance(i_advance),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx)
  );

  // ---------------------------------------------------------------------------
  // Grants taken by others while each requester waits
  // ---------------------------------------------------------------------------

  logic [N-1:0][WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !i_req[i] || (i_advance && gnt[i])) begin
        wait_r[i] <= '0;
      end else if (i_advance && (gnt != '0) && (wait_r[i] != WAIT_W'(N))) begin
        wait_r[i] <= wait_r[i] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  if (PROPERTY == "all" || PROPERTY == "grant_legal") begin : g_grant_legal
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert ((gnt & (gnt - 1'b1)) == '0);
        assert ((gnt & ~i_req) == '0);
        assert ((i_req == '0) || (gnt != '0));
        assert ((gnt == '0) || (gnt[gnt_idx]));
      end
    end
  end

  // A waiting requester sees at most N-1 grants to the others
  if (PROPERTY == "all" || PROPERTY == "wait_bound") begin : g_wait_bound
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        for (int i = 0; i < N; i++) assert (wait_r[i] <= WAIT_W'(N - 1));
      end
    end
  end

endmodule
