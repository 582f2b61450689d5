// =============================================================================
// kh_fv_pocq_victim.sv  Formal harness of a victim context's clock gate
// =============================================================================

module kh_fv_pocq_victim #(
    parameter string PROPERTY = "all"
) (
    input logic                  i_clk,
    input logic                  i_load,
    input kh_pkg::kh_sf_victim_t i_victim,
    input logic                  i_remove,
    input logic                  i_active,
    input kh_pkg::kh_line_t      i_line,
    input logic                  i_release_gnt,
    input logic                  i_snp_gnt,
    input logic                  i_snp_done_valid,
    input kh_pkg::kh_snp_done_t  i_snp_done,
    input logic                  i_buf_gnt,
    input logic                  i_free_gnt,
    input logic                  i_wr_gnt,
    input logic                  i_wr_evt_valid,
    input kh_pkg::kh_mem_evt_t   i_wr_evt,
    input logic                  i_sent_evt_valid,
    input kh_pkg::kh_sent_evt_t  i_sent_evt,
    input logic                  i_err_gnt
);

  import kh_pkg::*;
  import kh_pocq_pkg::*;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  logic init_r = 1'b1;
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    init_q <= init_r;
  end
  assign rst_n = !init_r;

  // ---------------------------------------------------------------------------
  // Design, every register on the free clock
  // ---------------------------------------------------------------------------

  logic          release_req;
  logic          snp_req;
  kh_snp_req_t   snp;
  logic          snp_pend;
  logic          buf_req;
  kh_buf_alloc_t buf_alloc;
  logic          free_req;
  logic          wr_req;
  kh_mem_wr_t    wr;
  logic          err_req;
  kh_err_evt_t   err;
  logic          cg_en;

  kh_pocq_victim u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_load          (i_load),
      .i_victim        (i_victim),
      .i_remove        (i_remove),
      .i_active        (i_active),
      .i_line          (i_line),
      .o_release_req   (release_req),
      .i_release_gnt   (i_release_gnt),
      .o_snp_req       (snp_req),
      .o_snp           (snp),
      .o_snp_pend      (snp_pend),
      .i_snp_gnt       (i_snp_gnt),
      .i_snp_done_valid(i_snp_done_valid),
      .i_snp_done      (i_snp_done),
      .o_buf_req       (buf_req),
      .o_buf           (buf_alloc),
      .i_buf_gnt       (i_buf_gnt),
      .o_free_req      (free_req),
      .i_free_gnt      (i_free_gnt),
      .o_wr_req        (wr_req),
      .o_wr            (wr),
      .i_wr_gnt        (i_wr_gnt),
      .i_wr_evt_valid  (i_wr_evt_valid),
      .i_wr_evt        (i_wr_evt),
      .i_sent_evt_valid(i_sent_evt_valid),
      .i_sent_evt      (i_sent_evt),
      .o_err_req       (err_req),
      .o_err           (err),
      .i_err_gnt       (i_err_gnt),
      .o_cg_en         (cg_en)
  );

  // ---------------------------------------------------------------------------
  // Grants with their requests
  // ---------------------------------------------------------------------------

  // The enable leaves the grants out, so each grant comes only with its own
  // request, as the tracker's arbiters keep it (a_cg_gnt_open)
  always_comb begin
    if (rst_n) begin
      if (i_release_gnt) assume (release_req);
      if (i_snp_gnt) assume (snp_req);
      if (i_buf_gnt) assume (buf_req);
      if (i_free_gnt) assume (free_req);
      if (i_wr_gnt) assume (wr_req);
      if (i_err_gnt) assume (err_req);
    end
  end

  // ---------------------------------------------------------------------------
  // Gated state one cycle back
  // ---------------------------------------------------------------------------

  logic            cg_en_q;
  kh_pocq_victim_t st_q;

  always_ff @(posedge i_clk) begin
    cg_en_q <= cg_en;
    st_q    <= u_dut.st_r;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // No gated register changes across an edge with the enable low
  if (PROPERTY == "all" || PROPERTY == "cg_hold") begin : g_cg_hold
    always_ff @(posedge i_clk) begin
      if (rst_n && !init_q && !cg_en_q) assert (u_dut.st_r == st_q);
    end
  end

endmodule
