// =============================================================================
// kh_clkgate.sv  Latch-based clock gate model
// =============================================================================

module kh_clkgate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

  // The one latch of the design. Synthesis keeps this module as a black box
  // and the layout build puts the PDK's integrated clock-gate cell here.
  logic en_latch;

  always_latch begin
    if (!i_clk) en_latch = i_en || i_test_en;
  end

  assign o_gclk = i_clk && en_latch;

endmodule
