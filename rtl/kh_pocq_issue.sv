// =============================================================================
// kh_pocq_issue.sv  Entry request arbiters for lookups, memory and responses
// =============================================================================

module kh_pocq_issue
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cg_en,

    input  logic        [ NUM_TRK-1:0] i_lkup_req,
    input  kh_sf_lkup_t [ NUM_TRK-1:0] i_lkup_pay,
    input  kh_line_t    [ NUM_TRK-1:0] i_line,
    output logic        [ NUM_TRK-1:0] o_lkup_gnt,
    output logic        [SF_BANKS-1:0] o_sf_lkup_valid,
    output kh_sf_lkup_t [SF_BANKS-1:0] o_sf_lkup,
    input  logic        [SF_BANKS-1:0] i_sf_lkup_ready,

    input  logic       [NUM_TRK-1:0] i_rd_req,
    input  kh_mem_rd_t [NUM_TRK-1:0] i_rd_pay,
    output logic       [NUM_TRK-1:0] o_rd_gnt,
    output logic                     o_mem_rd_valid,
    output kh_mem_rd_t               o_mem_rd,
    input  logic                     i_mem_rd_ready,

    input  logic        [NUM_TRK-1:0] i_dec_req,
    input  kh_mem_dec_t [NUM_TRK-1:0] i_dec_pay,
    output logic        [NUM_TRK-1:0] o_dec_gnt,
    output logic                      o_mem_dec_valid,
    output kh_mem_dec_t               o_mem_dec,

    input  logic       [NUM_CTX-1:0] i_wr_req,
    input  kh_mem_wr_t [NUM_CTX-1:0] i_wr_pay,
    output logic       [NUM_CTX-1:0] o_wr_gnt,
    output logic                     o_mem_wr_valid,
    output kh_mem_wr_t               o_mem_wr,
    input  logic                     i_mem_wr_ready,

    input  logic         [NUM_TRK-1:0] i_send_req,
    input  kh_buf_send_t [NUM_TRK-1:0] i_send_pay,
    output logic         [NUM_TRK-1:0] o_send_gnt,
    output logic                       o_buf_send_valid,
    output kh_buf_send_t               o_buf_send,
    input  logic                       i_buf_send_ready,
    input  logic         [ NUM_RN-1:0] i_buf_send_room,

    input  logic        [NUM_TRK-1:0] i_amo_req,
    input  kh_amo_req_t [NUM_TRK-1:0] i_amo_pay,
    output logic        [NUM_TRK-1:0] o_amo_gnt,
    output logic                      o_amo_req_valid,
    output kh_amo_req_t               o_amo_req,
    input  logic                      i_amo_req_ready,

    input  logic         [NUM_TRK-1:0] i_excl_req,
    input  kh_excl_req_t [NUM_TRK-1:0] i_excl_pay,
    output logic         [NUM_TRK-1:0] o_excl_gnt,
    output logic         [NUM_TRK-1:0] o_excl_skip,
    output logic                       o_excl_req_valid,
    output kh_excl_req_t               o_excl_req,
    input  logic                       i_excl_any,

    input  logic         [NUM_TRK-1:0]           i_rsp_req,
    input  logic         [NUM_TRK-1:0][RN_W-1:0] i_rsp_port,
    input  kh_rsp_flit_t [NUM_TRK-1:0]           i_rsp_pay,
    output logic         [NUM_TRK-1:0]           o_rsp_gnt,
    output logic         [ NUM_RN-1:0]           o_rsp_valid,
    output kh_rsp_flit_t [ NUM_RN-1:0]           o_rsp_flit,
    input  logic         [ NUM_RN-1:0]           i_rsp_ready,

    output logic o_busy
);

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  logic gclk;

  kh_clkgate u_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  // ---------------------------------------------------------------------------
  // Snoop filter lookups
  // ---------------------------------------------------------------------------

  logic [SF_BANKS-1:0][NUM_TRK-1:0] lkup_bank_gnt;

  for (genvar b = 0; b < SF_BANKS; b++) begin : g_lkup
    logic [NUM_TRK-1:0] bank_req;
    logic [  TRK_W-1:0] bank_idx;

    always_comb begin
      for (int i = 0; i < NUM_TRK; i++) begin
        bank_req[i] = i_lkup_req[i] && kh_sf_bank(i_line[i]) == SF_BANK_W'(b);
      end
    end

    kh_pocq_arb #(
        .N(NUM_TRK)
    ) u_arb (
        .i_clk    (gclk),
        .i_rst_n  (i_rst_n),
        .i_req    (bank_req),
        .i_first  ('0),
        .i_ready  (i_sf_lkup_ready[b]),
        .o_valid  (o_sf_lkup_valid[b]),
        .o_gnt    (lkup_bank_gnt[b]),
        .o_gnt_idx(bank_idx)
    );

    // One-hot select on the grant, which keeps the index encoder off the path
    always_comb begin
      o_sf_lkup[b] = '0;
      for (int i = 0; i < NUM_TRK; i++) begin
        if (lkup_bank_gnt[b][i]) o_sf_lkup[b] = o_sf_lkup[b] | i_lkup_pay[i];
      end
    end

`ifndef SYNTHESIS
    a_lkup_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sf_lkup_valid[b] |-> (o_sf_lkup[b] == i_lkup_pay[bank_idx]));
`endif
  end

  always_comb begin
    o_lkup_gnt = '0;
    for (int b = 0; b < SF_BANKS; b++) begin
      if (i_sf_lkup_ready[b]) o_lkup_gnt = o_lkup_gnt | lkup_bank_gnt[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Memory requests
  // ---------------------------------------------------------------------------

  logic [NUM_TRK-1:0] rd_arb_gnt;
  logic [  TRK_W-1:0] rd_idx;
  logic [NUM_TRK-1:0] dec_arb_gnt;
  logic [  TRK_W-1:0] dec_idx;
  logic [NUM_CTX-1:0] wr_arb_gnt;
  logic [  CTX_W-1:0] wr_idx;
  logic               dec_any;
  logic               wr_load;
  logic               wr_any;
  logic               wr_valid_r;
  kh_mem_wr_t         wr_r;
  kh_mem_wr_t         wr_pick;

  kh_pocq_arb #(
      .N(NUM_TRK)
  ) u_rd_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_rd_req),
      .i_first  ('0),
      .i_ready  (i_mem_rd_ready),
      .o_valid  (o_mem_rd_valid),
      .o_gnt    (rd_arb_gnt),
      .o_gnt_idx(rd_idx)
  );

  always_comb begin
    o_mem_rd = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (rd_arb_gnt[i]) o_mem_rd = o_mem_rd | i_rd_pay[i];
    end
  end

  assign o_rd_gnt = i_mem_rd_ready ? rd_arb_gnt : '0;

  kh_pocq_arb #(
      .N   (NUM_TRK),
      .HOLD(1'b0)
  ) u_dec_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_dec_req),
      .i_first  ('0),
      .i_ready  (1'b1),
      .o_valid  (dec_any),
      .o_gnt    (dec_arb_gnt),
      .o_gnt_idx(dec_idx)
  );

  // Decisions leave from a register. A decision is never needed before the
  // first SN-F beat, which is many cycles away.
  logic        dec_valid_r;
  kh_mem_dec_t dec_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) dec_valid_r <= 1'b0;
    else dec_valid_r <= dec_any;
  end

  always_ff @(posedge gclk) begin
    if (dec_any) dec_r <= i_dec_pay[dec_idx];
  end

  assign o_mem_dec_valid = dec_valid_r;
  assign o_mem_dec       = dec_r;
  assign o_dec_gnt       = dec_arb_gnt;

  // Writes leave from a register, which the arbiter refills in the cycle it
  // empties
  assign wr_load = !wr_valid_r || i_mem_wr_ready;

  kh_pocq_arb #(
      .N   (NUM_CTX),
      .HOLD(1'b0)
  ) u_wr_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (wr_load ? i_wr_req : '0),
      .i_first  ('0),
      .i_ready  (1'b1),
      .o_valid  (wr_any),
      .o_gnt    (wr_arb_gnt),
      .o_gnt_idx(wr_idx)
  );

  always_comb begin
    wr_pick = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (wr_arb_gnt[c]) wr_pick = wr_pick | i_wr_pay[c];
    end
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) wr_valid_r <= 1'b0;
    else if (wr_load) wr_valid_r <= wr_any;
  end

  always_ff @(posedge gclk) begin
    if (wr_any) wr_r <= wr_pick;
  end

  assign o_mem_wr_valid = wr_valid_r;
  assign o_mem_wr       = wr_r;
  assign o_wr_gnt       = wr_arb_gnt;

  // ---------------------------------------------------------------------------
  // Line buffer reads
  // ---------------------------------------------------------------------------

  // A send is granted only while its requester's queue in the line buffers
  // has room for a whole line, so a requester that holds back its DAT
  // credits delays only its own sends. The send in the output register is
  // not yet counted in that room, so its port waits until it has left.
  logic [NUM_TRK-1:0] send_arb_gnt;
  logic [  TRK_W-1:0] send_idx;
  logic [NUM_TRK-1:0] send_ok;
  logic [ NUM_RN-1:0] room;
  logic [2**RN_W-1:0] send_room;
  logic               send_load;
  logic               send_any;
  logic               send_take;
  logic               send_valid_r;
  kh_buf_send_t       send_r;
  kh_buf_send_t       send_pick;
  logic [ NUM_RN-1:0] send_port_r;

  assign send_load = !send_valid_r || i_buf_send_ready;

  assign room = i_buf_send_room & ~send_port_r;

  // Port numbers past the last RN never occur. Their entries repeat ports 8
  // to 11, which keeps the select as short as that of twelve entries.
  always_comb begin
    send_room = {room[NUM_RN-1-:(2**RN_W-NUM_RN)], room};
    for (int i = 0; i < NUM_TRK; i++) begin
      send_ok[i] = i_send_req[i] && send_room[i_send_pay[i].port];
    end
  end

  // The ready comes late from the line buffers, so it is kept out of the
  // requests. It only advances the pointer and takes the grant.
  kh_rr_arb #(
      .N(NUM_TRK)
  ) u_send_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (send_ok),
      .i_advance(send_load),
      .o_gnt    (send_arb_gnt),
      .o_gnt_idx(send_idx)
  );

  assign send_any  = send_ok != '0;
  assign send_take = send_any && send_load;

  always_comb begin
    send_pick = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (send_arb_gnt[i]) send_pick = send_pick | i_send_pay[i];
    end
  end

  // The port of the registered send, one-hot, for the room check
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      send_valid_r <= 1'b0;
      send_port_r  <= '0;
    end else if (send_load) begin
      send_valid_r <= send_any;
      send_port_r  <= send_any ? (NUM_RN'(1) << send_pick.port) : '0;
    end
  end

  always_ff @(posedge gclk) begin
    if (send_take) send_r <= send_pick;
  end

  assign o_buf_send_valid = send_valid_r;
  assign o_buf_send       = send_r;
  assign o_send_gnt       = send_load ? send_arb_gnt : '0;

  assign o_busy = dec_valid_r || wr_valid_r || send_valid_r;

  // ---------------------------------------------------------------------------
  // Atomic unit requests
  // ---------------------------------------------------------------------------

  logic [NUM_TRK-1:0] amo_arb_gnt;
  logic [  TRK_W-1:0] amo_idx;

  kh_pocq_arb #(
      .N(NUM_TRK)
  ) u_amo_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_amo_req),
      .i_first  ('0),
      .i_ready  (i_amo_req_ready),
      .o_valid  (o_amo_req_valid),
      .o_gnt    (amo_arb_gnt),
      .o_gnt_idx(amo_idx)
  );

  assign o_amo_req = i_amo_pay[amo_idx];
  assign o_amo_gnt = i_amo_req_ready ? amo_arb_gnt : '0;

  // ---------------------------------------------------------------------------
  // Exclusive monitor requests
  // ---------------------------------------------------------------------------

  // With no monitor set a clear has nothing to do, so it finishes at once
  // and the monitor sees no traffic
  logic [NUM_TRK-1:0] excl_arb_req;
  logic [  TRK_W-1:0] excl_idx;

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      o_excl_skip[i] = i_excl_req[i] && (i_excl_pay[i].op == EXCL_CLEAR) && !i_excl_any;
    end
  end

  assign excl_arb_req = i_excl_req & ~o_excl_skip;

  kh_pocq_arb #(
      .N   (NUM_TRK),
      .HOLD(1'b0)
  ) u_excl_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (excl_arb_req),
      .i_first  ('0),
      .i_ready  (1'b1),
      .o_valid  (o_excl_req_valid),
      .o_gnt    (o_excl_gnt),
      .o_gnt_idx(excl_idx)
  );

  assign o_excl_req = i_excl_pay[excl_idx];

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  logic [NUM_RN-1:0][NUM_TRK-1:0] rsp_port_gnt;

  for (genvar p = 0; p < NUM_RN; p++) begin : g_rsp
    logic [NUM_TRK-1:0] port_req;
    logic [  TRK_W-1:0] port_idx;

    always_comb begin
      for (int i = 0; i < NUM_TRK; i++) begin
        port_req[i] = i_rsp_req[i] && i_rsp_port[i] == RN_W'(p);
      end
    end

    kh_pocq_arb #(
        .N(NUM_TRK)
    ) u_arb (
        .i_clk    (gclk),
        .i_rst_n  (i_rst_n),
        .i_req    (port_req),
        .i_first  ('0),
        .i_ready  (i_rsp_ready[p]),
        .o_valid  (o_rsp_valid[p]),
        .o_gnt    (rsp_port_gnt[p]),
        .o_gnt_idx(port_idx)
    );

    always_comb begin
      o_rsp_flit[p] = '0;
      for (int i = 0; i < NUM_TRK; i++) begin
        if (rsp_port_gnt[p][i]) o_rsp_flit[p] = o_rsp_flit[p] | i_rsp_pay[i];
      end
    end

`ifndef SYNTHESIS
    a_rsp_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid[p] |-> (o_rsp_flit[p] == i_rsp_pay[port_idx]));
`endif
  end

  always_comb begin
    o_rsp_gnt = '0;
    for (int p = 0; p < NUM_RN; p++) begin
      if (i_rsp_ready[p]) o_rsp_gnt = o_rsp_gnt | rsp_port_gnt[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar b = 0; b < SF_BANKS; b++) begin : g_hold_assert
    a_lkup_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sf_lkup_valid[b] && !i_sf_lkup_ready[b]) |=> (o_sf_lkup_valid[b] && $stable(
        o_sf_lkup[b]
    )));
  end
  a_rd_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_rd_valid |-> (o_mem_rd == i_rd_pay[rd_idx]));
  a_wr_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_any |-> (wr_pick == i_wr_pay[wr_idx]));
  a_send_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_any |-> i_buf_send_room[i_send_pay[send_idx].port] &&
    (send_pick == i_send_pay[send_idx]));
  a_send_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_port_r == (send_valid_r ? (NUM_RN'(1) << send_r.port) : '0));
  a_rd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mem_rd_valid && !i_mem_rd_ready) |=> (o_mem_rd_valid && $stable(
      o_mem_rd
  )));
  a_wr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mem_wr_valid && !i_mem_wr_ready) |=> (o_mem_wr_valid && $stable(
      o_mem_wr
  )));
  a_send_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_buf_send_valid && !i_buf_send_ready) |=> (o_buf_send_valid && $stable(
      o_buf_send
  )));
  for (genvar p = 0; p < NUM_RN; p++) begin : g_rsp_assert
    a_rsp_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rsp_valid[p] && !i_rsp_ready[p]) |=> (o_rsp_valid[p] && $stable(
        o_rsp_flit[p]
    )));
  end
  // Round robin per bank: while a lookup waits, every other entry of its bank
  // is granted at most once
  logic [TRK_W-1:0] lkup_passed_r[NUM_TRK];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (!i_rst_n || !i_lkup_req[i] || o_lkup_gnt[i]) begin
        lkup_passed_r[i] <= '0;
      end else if (i_sf_lkup_ready[kh_sf_bank(i_line[i])]) begin
        lkup_passed_r[i] <= lkup_passed_r[i] + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < NUM_TRK; i++) begin : g_lkup_assert
    a_lkup_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lkup_req[i] && !o_lkup_gnt[i] && i_sf_lkup_ready[kh_sf_bank(i_line[i])]) |->
        (lkup_passed_r[i] != TRK_W'(NUM_TRK - 1)));
  end

  // An arbiter moves only with a request, and an output register only while
  // it or its arbiter is valid
  a_cg_hold_arb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (((i_lkup_req | i_rd_req | i_dec_req | i_send_req | i_amo_req | i_excl_req | i_rsp_req) !=
      '0) || (i_wr_req != '0)) |-> i_cg_en)
  else $error("tracker request arbiters move with their clock enable low");
  a_cg_hold_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dec_valid_r || wr_valid_r || send_valid_r) |-> i_cg_en)
  else $error("tracker output registers change with their clock enable low");
`endif

endmodule
