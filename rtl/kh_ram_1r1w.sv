// =============================================================================
// kh_ram_1r1w.sv  Two-port RAM wrapper, one read and one write
// =============================================================================

module kh_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int BLOCKS = (DEPTH + 63) / 64
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [BLOCKS-1:0] i_rclk_en,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic [BLOCKS-1:0] i_wclk_en,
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
  localparam int MACRO_ROWS     = BLOCKS;
  localparam int MACRO_COLS     = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int SLICE_W        = (MACRO_ROWS > 1) ? $clog2(MACRO_ROWS) : 1;
`ifdef KH_RAM_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
  localparam bit USE_MACRO = MACRO_BUILD && (WIDTH * DEPTH > MACRO_MIN_BITS);

  // ---------------------------------------------------------------------------
  // Block clock gates
  // ---------------------------------------------------------------------------

  // Each macro row has a read gate and a write gate, in both builds
  logic [     SLICE_W-1:0] rslice;
  logic [     SLICE_W-1:0] wslice;
  logic [MACRO_ADDR_W-1:0] rrow;
  logic [MACRO_ADDR_W-1:0] wrow;
  logic [      BLOCKS-1:0] block_re;
  logic [      BLOCKS-1:0] block_we;
  logic [      BLOCKS-1:0] block_rgclk;
  logic [      BLOCKS-1:0] block_wgclk;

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

  for (genvar r = 0; r < BLOCKS; r++) begin : g_block
    assign block_re[r] = i_re && (BLOCKS == 1 || rslice == SLICE_W'(r));
    assign block_we[r] = i_we && (BLOCKS == 1 || wslice == SLICE_W'(r));

    kh_clkgate u_rcg (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_en     (i_rclk_en[r]),
        .i_test_en(1'b0),
        .o_gclk   (block_rgclk[r])
    );

    kh_clkgate u_wcg (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_en     (i_wclk_en[r]),
        .i_test_en(1'b0),
        .o_gclk   (block_wgclk[r])
    );
  end

  // The read block is held with the outputs, on the free clock, because a
  // read of any block loads it
  logic [SLICE_W-1:0] rslice_r;

  if (BLOCKS > 1) begin : g_slice
    always_ff @(posedge i_clk) begin
      if (i_re) rslice_r <= rslice;
    end
  end else begin : g_no_slice
    assign rslice_r = '0;
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] array_rdata;

  if (USE_MACRO) begin : g_macro
    logic [MACRO_COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [MACRO_COLS*MACRO_WIDTH-1:0] rdata_wide[MACRO_ROWS];

    assign wdata_wide = (MACRO_COLS * MACRO_WIDTH)'(i_wdata);

    for (genvar r = 0; r < MACRO_ROWS; r++) begin : g_row
      for (genvar c = 0; c < MACRO_COLS; c++) begin : g_col
        fakeregfile_64x64 u_macro (
            .rclk     (block_rgclk[r]),
            .wclk     (block_wgclk[r]),
            .ren_in   (block_re[r]),
            .raddr_in (rrow),
            .rdata_out(rdata_wide[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (block_we[r]),
            .waddr_in (wrow),
            .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    assign array_rdata = WIDTH'(rdata_wide[(MACRO_ROWS == 1) ? 0 : rslice_r]);
  end else begin : g_flops
    logic [WIDTH-1:0] rdata_r[BLOCKS];

    for (genvar r = 0; r < BLOCKS; r++) begin : g_block
      logic [WIDTH-1:0] mem_r[MACRO_DEPTH];

      always_ff @(posedge block_wgclk[r]) begin
        if (block_we[r]) mem_r[wrow] <= i_wdata;
      end

      always_ff @(posedge block_rgclk[r]) begin
        if (block_re[r]) rdata_r[r] <= mem_r[rrow];
      end
    end

    assign array_rdata = rdata_r[(BLOCKS == 1) ? 0 : rslice_r];
  end

`ifdef SYNTHESIS
  assign o_rdata = array_rdata;
`else

  // ---------------------------------------------------------------------------
  // Simulation model
  // ---------------------------------------------------------------------------

  // The macro leaves a read of the row being written undefined, so the model
  // returns X and a user that relies on it fails in simulation. A read with
  // its gate closed returns X as well.
  logic read_collided;
  logic read_unclocked;

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      read_collided  <= i_we && (i_waddr == i_raddr);
      read_unclocked <= !i_rclk_en[rslice];
    end
  end

  assign o_rdata = (read_collided || read_unclocked) ? 'x : array_rdata;
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar r = 0; r < BLOCKS; r++) begin : g_check
    a_cg_hold_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) block_we[r] |-> i_wclk_en[r])
    else $error("RAM block written with its write clock gate closed");
    a_cg_hold_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) block_re[r] |-> i_rclk_en[r])
    else $error("RAM block read with its read clock gate closed");
  end
`endif

endmodule
