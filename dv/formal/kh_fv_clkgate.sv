// =============================================================================
// kh_fv_clkgate.sv  Clock-gate stand-in for proofs, clock passed through
// =============================================================================

// The proofs run every register on the free clock and show instead that no
// gated register would change while its enable is low
module kh_clkgate (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

  logic unused_en;

  assign unused_en = i_en || i_test_en || !i_rst_n;
  assign o_gclk    = i_clk;

endmodule
