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
  // Macro choice
  // ---------------------------------------------------------------------------

  // The macro build (KH_RAM_MACROS) puts an array over MACRO_MIN_BITS into
  // one-port ASAP7 macros, 64 or 256 rows by 256 bits, split in depth and width.
  // Smaller arrays and the default build keep the flop array below.
  localparam int MACRO_MIN_BITS = 4096;
  localparam int MACRO_WIDTH    = 256;
  localparam int MACRO_DEPTH    = (DEPTH <= 64) ? 64 : 256;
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

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] read_word;
  logic [WIDTH-1:0] rdata_r;
  logic [WIDTH-1:0] array_rdata;

  wire access = i_ce && !i_retain && !i_off;

  // A plain always block, because the injection tasks also write the array
  always @(posedge i_clk) begin
    if (!USE_MACRO && access && i_we) mem_r[i_addr] <= i_wdata;
`ifndef SYNTHESIS
    if (i_off) begin
      for (int row = 0; row < DEPTH; row++) mem_r[row] <= 'x;
    end
`endif
  end

  always_ff @(posedge i_clk) begin
    if (!USE_MACRO && access && !i_we) rdata_r <= read_word;
  end

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------

  if (USE_MACRO) begin : g_macro
    logic [            SLICE_W-1:0] slice;
    logic [            SLICE_W-1:0] slice_r;
    logic [       MACRO_ADDR_W-1:0] row_addr;
    logic [MACRO_COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [MACRO_COLS*MACRO_WIDTH-1:0] rdata_wide[MACRO_ROWS];

    always_comb begin
      slice    = '0;
      row_addr = '0;
      for (int b = 0; b < ADDR_W; b++) begin
        if (b < MACRO_ADDR_W) row_addr[b] = i_addr[b];
        else if (b - MACRO_ADDR_W < SLICE_W) slice[b-MACRO_ADDR_W] = i_addr[b];
      end
    end

    assign wdata_wide = (MACRO_COLS * MACRO_WIDTH)'(i_wdata);

    // The read slice is held with the macro outputs, which keep the last read
    always_ff @(posedge i_clk) begin
      if (access && !i_we) slice_r <= slice;
    end

    for (genvar r = 0; r < MACRO_ROWS; r++) begin : g_row
      wire row_ce = access && (MACRO_ROWS == 1 || slice == SLICE_W'(r));

      for (genvar c = 0; c < MACRO_COLS; c++) begin : g_col
        if (MACRO_DEPTH == 64) begin : g_64
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(row_addr),
              .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_wide[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(row_addr),
              .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_wide[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    assign array_rdata = WIDTH'(rdata_wide[(MACRO_ROWS == 1) ? 0 : slice_r]);
  end else begin : g_flops
    assign array_rdata = rdata_r;
  end

`ifdef SYNTHESIS
  assign read_word = mem_r[i_addr];
  assign o_rdata   = array_rdata;
`else

  // ---------------------------------------------------------------------------
  // Error injection and power-state model
  // ---------------------------------------------------------------------------

  // Injection reaches the flop array only, so the macro build has no faults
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

  assign o_rdata = read_lost ? 'x : array_rdata;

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
