// =============================================================================
// kh_clkgate.sv  Integrated clock-gate wrapper
// =============================================================================

module kh_clkgate (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

  // The gate is held open while the synchronous reset is asserted, so that
  // every register behind it sees the reset edge whatever its enable says.
  // Call sites pass the unit enable alone.

`ifdef KH_CLKGATE_CELL

  // Cell build
  logic en_or_reset;

  assign en_or_reset = i_en || !i_rst_n;

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (en_or_reset),
      .SE  (i_test_en),
      .GCLK(o_gclk)
  );

`else

  // Latch model, transparent while the clock is low. The reset term has a
  // latch of its own, and the gated clock is the same as with one latch after
  // the OR.
  logic en_latch;
  logic reset_latch;

  always_latch begin
    if (!i_clk) en_latch = i_en || i_test_en;
  end

  always_latch begin
    if (!i_clk) reset_latch = !i_rst_n;
  end

  assign o_gclk = i_clk && (en_latch || reset_latch);

`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_enable_known :
  assert property (@(posedge i_clk) !$isunknown(i_en || !i_rst_n))
  else $error("clock-gate enable unknown at a clock edge");
`endif

endmodule
