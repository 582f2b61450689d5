// =============================================================================
// kh_clkgate.sv  Integrated clock-gate wrapper
// =============================================================================

module kh_clkgate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

`ifdef KH_CLKGATE_CELL

  // Cell build
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_en),
      .SE  (i_test_en),
      .GCLK(o_gclk)
  );

`else

  // Latch model, transparent while the clock is low
  logic en_latch;

  always_latch begin
    if (!i_clk) en_latch = i_en || i_test_en;
  end

  assign o_gclk = i_clk && en_latch;

`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_enable_known :
  assert property (@(posedge i_clk) !$isunknown(i_en))
  else $error("clock-gate enable unknown at a clock edge");
`endif

endmodule
