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
  // Macro choice
  // ---------------------------------------------------------------------------

  // The macro build (KH_RAM_MACROS) puts an array over MACRO_MIN_BITS into
  // 64-row by 64-bit ASAP7 register-file macros, split in depth and width.
  localparam int MACRO_MIN_BITS = 4096;
  localparam int MACRO_WIDTH    = 64;
  localparam int MACRO_DEPTH    = 64;
  localparam int MACRO_ADDR_W   = $clog2(MACRO_DEPTH);
  localparam int MACRO_ROWS     = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int MACRO_COLS     = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int SLICE_W        = (MACRO_ROWS > 1) ? $clog2(MACRO_ROWS) : 1;
`ifdef KH_RAM_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
  localparam bit USE_MACRO = MACRO_BUILD && (WIDTH * DEPTH > MACRO_MIN_BITS);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] array_rdata;

  if (USE_MACRO) begin : g_macro
    logic [                 SLICE_W-1:0] rslice;
    logic [                 SLICE_W-1:0] rslice_r;
    logic [                 SLICE_W-1:0] wslice;
    logic [            MACRO_ADDR_W-1:0] rrow;
    logic [            MACRO_ADDR_W-1:0] wrow;
    logic [MACRO_COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [MACRO_COLS*MACRO_WIDTH-1:0] rdata_wide[MACRO_ROWS];

    always_comb begin
      rslice = '0;
      wslice = '0;
      rrow   = '0;
      wrow   = '0;
      for (int b = 0; b < ADDR_W; b++) begin
        if (b < MACRO_ADDR_W) begin
          rrow[b] = i_raddr[b];
          wrow[b] = i_waddr[b];
        end else if (b - MACRO_ADDR_W < SLICE_W) begin
          rslice[b-MACRO_ADDR_W] = i_raddr[b];
          wslice[b-MACRO_ADDR_W] = i_waddr[b];
        end
      end
    end

    assign wdata_wide = (MACRO_COLS * MACRO_WIDTH)'(i_wdata);

    always_ff @(posedge i_clk) begin
      if (i_re) rslice_r <= rslice;
    end

    for (genvar r = 0; r < MACRO_ROWS; r++) begin : g_row
      wire row_re = i_re && (MACRO_ROWS == 1 || rslice == SLICE_W'(r));
      wire row_we = i_we && (MACRO_ROWS == 1 || wslice == SLICE_W'(r));

      for (genvar c = 0; c < MACRO_COLS; c++) begin : g_col
        fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (row_re),
            .raddr_in (rrow),
            .rdata_out(rdata_wide[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (row_we),
            .waddr_in (wrow),
            .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    assign array_rdata = WIDTH'(rdata_wide[(MACRO_ROWS == 1) ? 0 : rslice_r]);
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) mem_r[i_waddr] <= i_wdata;
    end

    always_ff @(posedge i_clk) begin
      if (i_re) rdata_r <= mem_r[i_raddr];
    end

    assign array_rdata = rdata_r;
  end

`ifdef SYNTHESIS
  assign o_rdata = array_rdata;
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

  assign o_rdata = read_collided ? 'x : array_rdata;
`endif

endmodule
