// =============================================================================
// tb_excl.sv  Exclusive monitor with flat ports for the testbench
// =============================================================================

module tb_excl
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_req_valid,
    input logic [      CTX_W-1:0] i_req_ctx,
    input logic [            1:0] i_req_op,
    input logic [ EXCL_MON_W-1:0] i_req_monitor,
    input logic [LINE_ADDR_W-1:0] i_req_line,

    output logic             o_done_valid,
    output logic [CTX_W-1:0] o_done_ctx,
    output logic             o_done_pass,

    input  logic [NUM_RNF-1:0] i_connected,
    output logic               o_any_valid,
    output logic               o_cg_en
);

  kh_excl_req_t  req;
  kh_excl_done_t done;

  assign req = '{
          ctx: i_req_ctx,
          op: kh_excl_op_e'(i_req_op),
          monitor: i_req_monitor,
          line: i_req_line
      };

  kh_excl u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (i_req_valid),
      .i_req       (req),
      .i_req_set   (i_req_valid && (req.op == EXCL_SET)),
      .o_done_valid(o_done_valid),
      .o_done      (done),
      .i_connected (i_connected),
      .o_any_valid (o_any_valid),
      .o_cg_en     (o_cg_en)
  );

  assign o_done_ctx  = done.ctx;
  assign o_done_pass = done.pass;

endmodule
