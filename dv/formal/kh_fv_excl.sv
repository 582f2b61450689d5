// =============================================================================
// kh_fv_excl.sv  Formal harness of the exclusive monitor's clock gate
// =============================================================================

module kh_fv_excl #(
    parameter string PROPERTY = "all"
) (
    input logic                 i_clk,
    input logic                 i_req_valid,
    input kh_pkg::kh_excl_req_t i_req,
    input kh_pkg::kh_rnf_vec_t  i_connected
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
  // Design, every register on the free clock
  // ---------------------------------------------------------------------------

  logic          done_valid;
  kh_excl_done_t done;
  logic          any_valid;
  logic          cg_en;

  kh_excl u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_req_valid (i_req_valid),
      .i_req       (i_req),
      .i_req_set   (i_req_valid && (i_req.op == EXCL_SET)),
      .o_done_valid(done_valid),
      .o_done      (done),
      .i_connected (i_connected),
      .o_any_valid (any_valid),
      .o_cg_en     (cg_en)
  );

  // ---------------------------------------------------------------------------
  // Gated registers one cycle back
  // ---------------------------------------------------------------------------

  logic          cg_en_q;
  logic          req_valid_q;
  kh_excl_req_t  req_q;
  kh_excl_req_t  req_in_q;
  kh_rnf_vec_t   connected_q;
  logic          done_valid_q;
  kh_excl_done_t done_q;
  logic          any_q;
  logic [NUM_EXCL_MON-1:0] mon_valid_q;
  kh_line_t      mon_line_q [NUM_EXCL_MON];

  always_ff @(posedge i_clk) begin
    cg_en_q      <= cg_en;
    req_valid_q  <= u_dut.req_valid_r;
    req_q        <= u_dut.req_r;
    req_in_q     <= i_req;
    connected_q  <= u_dut.connected_r;
    done_valid_q <= u_dut.done_valid_r;
    done_q       <= u_dut.done_r;
    any_q        <= u_dut.any_r;
    mon_valid_q  <= u_dut.mon_valid_r;
    mon_line_q   <= u_dut.mon_line_r;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // No gated register changes across an edge with the enable low
  if (PROPERTY == "all" || PROPERTY == "cg_hold") begin : g_cg_hold
    always_ff @(posedge i_clk) begin
      if (rst_n && !init_q && !cg_en_q) begin
        assert (u_dut.req_valid_r == req_valid_q);
        assert (u_dut.connected_r == connected_q);
        assert (u_dut.done_valid_r == done_valid_q);
        assert (u_dut.done_r == done_q);
        assert (u_dut.mon_valid_r == mon_valid_q);
        assert (u_dut.any_r == any_q);
        for (int m = 0; m < NUM_EXCL_MON; m++) assert (u_dut.mon_line_r[m] == mon_line_q[m]);
      end

      // The flag agrees with the monitors and a set in the request register.
      // It holds from the first cycle out of reset, which the induction
      // needs as a hypothesis for the hold check of the flag.
      if (rst_n) begin
        assert (u_dut.any_r == ((u_dut.mon_valid_r != '0) || u_dut.set));
      end

      // The request register loads on each edge of its own gate, which the
      // request valid opens, and is read only under its valid bit
      if (rst_n && !init_q && u_dut.req_valid_r) begin
        assert (cg_en_q);
        assert (u_dut.req_r == req_in_q);
      end
    end
  end

endmodule
