// =============================================================================
// kh_sync.sv  Multi-stage synchronizer for one level signal
// =============================================================================

module kh_sync #(
    parameter int STAGES = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);

  // The layout build puts the PDK's synchronizer flops here
  logic [STAGES-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_d};
    end
  end

  assign o_q = stage_r[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    a_stages : assert (STAGES >= 2);
  end
`endif

endmodule
