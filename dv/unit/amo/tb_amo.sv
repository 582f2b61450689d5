// =============================================================================
// tb_amo.sv  Atomic unit with flat ports for the testbench
// =============================================================================

module tb_amo
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_req_valid,
    input  logic [     CTX_W-1:0] i_req_ctx,
    input  logic [           4:0] i_req_opcode,
    input  logic [           2:0] i_req_amo_op,
    input  logic [           2:0] i_req_size,
    input  logic [LINE_OFS_W-1:0] i_req_offset,
    input  logic                  i_req_endian,
    output logic                  o_req_ready,

    output logic             o_rd_valid,
    output logic [CTX_W-1:0] o_rd_ctx,
    output logic [      1:0] o_rd_sel,
    output logic             o_rd_beat,
    input  logic             i_rd_ready,

    input logic                i_rd_data_valid,
    input logic [  DATA_W-1:0] i_rd_data,
    input logic [POISON_W-1:0] i_rd_poison,

    output logic                o_wr_valid,
    output logic [   CTX_W-1:0] o_wr_ctx,
    output logic [         1:0] o_wr_sel,
    output logic                o_wr_beat,
    output logic [  DATA_W-1:0] o_wr_data,
    output logic [POISON_W-1:0] o_wr_poison,
    input  logic                i_wr_ready,

    output logic             o_done_valid,
    output logic [CTX_W-1:0] o_done_ctx,
    output logic             o_busy,
    output logic             o_cg_en
);

  kh_amo_req_t  req;
  kh_buf_ref_t  rd;
  kh_buf_beat_t rd_data;
  kh_buf_ref_t  wr;
  kh_buf_beat_t wr_data;

  assign req = '{
          ctx: i_req_ctx,
          opcode: kh_req_op_e'(i_req_opcode),
          amo_op: kh_amo_op_e'(i_req_amo_op),
          size: i_req_size,
          offset: i_req_offset,
          endian: i_req_endian
      };
  assign rd_data = '{data: i_rd_data, poison: i_rd_poison};

  kh_amo u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_req_valid    (i_req_valid),
      .i_req          (req),
      .o_req_ready    (o_req_ready),
      .o_rd_valid     (o_rd_valid),
      .o_rd           (rd),
      .i_rd_ready     (i_rd_ready),
      .i_rd_data_valid(i_rd_data_valid),
      .i_rd_data      (rd_data),
      .o_wr_valid     (o_wr_valid),
      .o_wr           (wr),
      .o_wr_data      (wr_data),
      .i_wr_ready     (i_wr_ready),
      .o_done_valid   (o_done_valid),
      .o_done_ctx     (o_done_ctx),
      .o_busy         (o_busy),
      .o_cg_en        (o_cg_en)
  );

  assign o_rd_ctx    = rd.ctx;
  assign o_rd_sel    = rd.sel;
  assign o_rd_beat   = rd.beat;
  assign o_wr_ctx    = wr.ctx;
  assign o_wr_sel    = wr.sel;
  assign o_wr_beat   = wr.beat;
  assign o_wr_data   = wr_data.data;
  assign o_wr_poison = wr_data.poison;

endmodule
