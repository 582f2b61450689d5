// =============================================================================
// kh_ram_1r1w.sv  Two-port RAM wrapper, one read and one write
// =============================================================================

module kh_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  // Arrays over 4,096 bits are replaced here by an ASAP7 fakeregfile macro in
  // the layout build. The array below models both the flops and the macro.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_we) mem_r[i_waddr] <= i_wdata;
  end

  always_ff @(posedge i_clk) begin
    if (i_re) rdata_r <= mem_r[i_raddr];
  end

`ifdef SYNTHESIS
  assign o_rdata = rdata_r;
`else

  // ---------------------------------------------------------------------------
  // Simulation model
  // ---------------------------------------------------------------------------

  // The macro leaves a read of the row being written undefined, so the model
  // returns X and a user that relies on it fails in simulation.
  logic read_collided;

  always_ff @(posedge i_clk) begin
    if (i_re) read_collided <= i_we && (i_waddr == i_raddr);
  end

  assign o_rdata = read_collided ? 'x : rdata_r;
`endif

endmodule
