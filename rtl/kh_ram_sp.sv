// =============================================================================
// kh_ram_sp.sv  Single-port RAM wrapper with power states
// =============================================================================

module kh_ram_sp #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_retain,
    input  logic              i_off
);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  // Arrays over 4,096 bits are replaced here by an ASAP7 fakeram macro in the
  // layout build. The array below models both the flops and the macro.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] read_word;
  logic [WIDTH-1:0] rdata_r;

  wire access = i_ce && !i_retain && !i_off;

  // A plain always block, because the injection tasks also write the array
  always @(posedge i_clk) begin
    if (access && i_we) mem_r[i_addr] <= i_wdata;
`ifndef SYNTHESIS
    if (i_off) begin
      for (int row = 0; row < DEPTH; row++) mem_r[row] <= 'x;
    end
`endif
  end

  always_ff @(posedge i_clk) begin
    if (access && !i_we) rdata_r <= read_word;
  end

`ifdef SYNTHESIS
  assign read_word = mem_r[i_addr];
  assign o_rdata   = rdata_r;
`else

  // ---------------------------------------------------------------------------
  // Error injection and power-state model
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] stuck_mask [DEPTH];
  logic [WIDTH-1:0] stuck_value[DEPTH];
  logic             read_lost;

  initial begin
    for (int row = 0; row < DEPTH; row++) begin
      stuck_mask[row]  = '0;
      stuck_value[row] = '0;
    end
  end

  assign read_word = (mem_r[i_addr] & ~stuck_mask[i_addr])
                   | (stuck_value[i_addr] & stuck_mask[i_addr]);

  always_ff @(posedge i_clk) begin
    if (i_ce && !i_we) read_lost <= i_retain || i_off;
  end

  assign o_rdata = read_lost ? 'x : rdata_r;

  // The tasks take int arguments, so the bits above the row and bit range go unused
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic inject_flip(input int row, input int bit_idx);
    mem_r[row][bit_idx] = ~mem_r[row][bit_idx];
  endtask

  task automatic inject_stuck(input int row, input int bit_idx, input logic value,
                              input logic enable);
    stuck_mask[row][bit_idx]  = enable;
    stuck_value[row][bit_idx] = value;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
