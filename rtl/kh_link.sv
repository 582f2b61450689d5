// =============================================================================
// kh_link.sv  Port links, credited channels and egress merge
// =============================================================================

module kh_link
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ---------------------------------------------------------------------------
    // RN ports
    // ---------------------------------------------------------------------------

    input  logic [NUM_RN-1:0] i_rn_rxlinkactivereq,
    output logic [NUM_RN-1:0] o_rn_rxlinkactiveack,
    output logic [NUM_RN-1:0] o_rn_txlinkactivereq,
    input  logic [NUM_RN-1:0] i_rn_txlinkactiveack,

    input  logic         [NUM_RN-1:0] i_rn_rxreq_flitv,
    input  kh_req_flit_t [NUM_RN-1:0] i_rn_rxreq_flit,
    output logic         [NUM_RN-1:0] o_rn_rxreq_lcrdv,
    input  logic         [NUM_RN-1:0] i_rn_rxrsp_flitv,
    input  kh_rsp_flit_t [NUM_RN-1:0] i_rn_rxrsp_flit,
    output logic         [NUM_RN-1:0] o_rn_rxrsp_lcrdv,
    input  logic         [NUM_RN-1:0] i_rn_rxdat_flitv,
    input  kh_dat_flit_t [NUM_RN-1:0] i_rn_rxdat_flit,
    output logic         [NUM_RN-1:0] o_rn_rxdat_lcrdv,

    output logic         [NUM_RN-1:0] o_rn_txrsp_flitv,
    output kh_rsp_flit_t [NUM_RN-1:0] o_rn_txrsp_flit,
    input  logic         [NUM_RN-1:0] i_rn_txrsp_lcrdv,
    output logic         [NUM_RN-1:0] o_rn_txdat_flitv,
    output kh_dat_flit_t [NUM_RN-1:0] o_rn_txdat_flit,
    input  logic         [NUM_RN-1:0] i_rn_txdat_lcrdv,

    output logic         [NUM_RNF-1:0] o_rnf_txsnp_flitv,
    output kh_snp_flit_t [NUM_RNF-1:0] o_rnf_txsnp_flit,
    input  logic         [NUM_RNF-1:0] i_rnf_txsnp_lcrdv,

    // ---------------------------------------------------------------------------
    // SN-F ports
    // ---------------------------------------------------------------------------

    output logic [NUM_SNF-1:0] o_sn_txlinkactivereq,
    input  logic [NUM_SNF-1:0] i_sn_txlinkactiveack,
    input  logic [NUM_SNF-1:0] i_sn_rxlinkactivereq,
    output logic [NUM_SNF-1:0] o_sn_rxlinkactiveack,

    output logic         [NUM_SNF-1:0] o_sn_txreq_flitv,
    output kh_req_flit_t [NUM_SNF-1:0] o_sn_txreq_flit,
    input  logic         [NUM_SNF-1:0] i_sn_txreq_lcrdv,
    output logic         [NUM_SNF-1:0] o_sn_txdat_flitv,
    output kh_dat_flit_t [NUM_SNF-1:0] o_sn_txdat_flit,
    input  logic         [NUM_SNF-1:0] i_sn_txdat_lcrdv,
    input  logic         [NUM_SNF-1:0] i_sn_rxrsp_flitv,
    input  kh_rsp_flit_t [NUM_SNF-1:0] i_sn_rxrsp_flit,
    output logic         [NUM_SNF-1:0] o_sn_rxrsp_lcrdv,
    input  logic         [NUM_SNF-1:0] i_sn_rxdat_flitv,
    input  kh_dat_flit_t [NUM_SNF-1:0] i_sn_rxdat_flit,
    output logic         [NUM_SNF-1:0] o_sn_rxdat_lcrdv,

    // ---------------------------------------------------------------------------
    // Ingress toward the core
    // ---------------------------------------------------------------------------

    output logic         [ NUM_RN-1:0] o_req_valid,
    output kh_req_flit_t [ NUM_RN-1:0] o_req_flit,
    output kh_req_tag_t  [ NUM_RN-1:0] o_req_tag,
    input  logic         [ NUM_RN-1:0] i_req_ready,
    output logic         [ NUM_RN-1:0] o_rsp_valid,
    output kh_rsp_flit_t [ NUM_RN-1:0] o_rsp_flit,
    output logic         [ NUM_RN-1:0] o_dat_valid,
    output kh_dat_flit_t [ NUM_RN-1:0] o_dat_flit,
    input  logic         [ NUM_RN-1:0] i_dat_ready,
    output logic         [NUM_SNF-1:0] o_sn_rsp_valid,
    output kh_rsp_flit_t [NUM_SNF-1:0] o_sn_rsp_flit,
    output logic         [NUM_SNF-1:0] o_sn_dat_valid,
    output kh_dat_flit_t [NUM_SNF-1:0] o_sn_dat_flit,
    input  logic         [NUM_SNF-1:0] i_sn_dat_ready,

    // ---------------------------------------------------------------------------
    // Egress from the core
    // ---------------------------------------------------------------------------

    input  logic         [ NUM_RN-1:0] i_admit_rsp_valid,
    input  kh_rsp_flit_t [ NUM_RN-1:0] i_admit_rsp_flit,
    output logic         [ NUM_RN-1:0] o_admit_rsp_ready,
    input  logic         [ NUM_RN-1:0] i_pocq_rsp_valid,
    input  kh_rsp_flit_t [ NUM_RN-1:0] i_pocq_rsp_flit,
    output logic         [ NUM_RN-1:0] o_pocq_rsp_ready,
    input  logic         [NUM_SNF-1:0] i_mem_dat_valid,
    input  kh_dat_flit_t [NUM_SNF-1:0] i_mem_dat_flit,
    output kh_dmt_count_t [NUM_SNF-1:0] o_mem_dat_count,
    output logic          [ NUM_RN-1:0] o_fwd_pop,
    input  logic          [NUM_RN-1:0] i_buf_dat_valid,
    input  kh_dat_flit_t  [NUM_RN-1:0] i_buf_dat_flit,
    output kh_dmt_count_t              o_buf_dat_count,
    input  logic          [NUM_RN-1:0] i_buf_crd_take,
    input  kh_crd_back_t               i_buf_crd_back,
    output logic          [NUM_RN-1:0] o_buf_crd_room,
    input  logic         [NUM_RNF-1:0] i_snp_valid,
    input  kh_snp_flit_t [NUM_RNF-1:0] i_snp_flit,
    output logic         [NUM_RNF-1:0] o_snp_ready,
    input  logic         [NUM_SNF-1:0] i_sn_req_valid,
    input  kh_req_flit_t [NUM_SNF-1:0] i_sn_req_flit,
    output logic         [NUM_SNF-1:0] o_sn_req_ready,
    input  logic         [NUM_SNF-1:0] i_sn_dat_valid,
    input  kh_dat_flit_t [NUM_SNF-1:0] i_sn_dat_flit,
    output logic         [NUM_SNF-1:0] o_sn_dat_ready,

    // ---------------------------------------------------------------------------
    // Configuration, status and errors
    // ---------------------------------------------------------------------------

    input  logic         [  QOS_W-1:0] i_qos_high_min,
    input  logic                     i_quiesce,
    output kh_link_state_e [NUM_RN-1:0]  o_rn_rx_link,
    output kh_link_state_e [NUM_RN-1:0]  o_rn_tx_link,
    output kh_link_state_e [NUM_SNF-1:0] o_sn_rx_link,
    output kh_link_state_e [NUM_SNF-1:0] o_sn_tx_link,
    output logic                     o_rx_stopped,
    output logic                     o_tx_stopped,
    output logic        [NUM_RN-1:0] o_rn_rx_run,
    output logic                     o_links_stopped,
    output logic                     o_idle,
    output logic                     o_cg_en_ingress,
    output logic                     o_cg_en_egress,
    output logic                     o_err_valid,
    output kh_err_evt_t              o_err
);

  localparam int RN_CHANNELS = 3;
  localparam int SN_CHANNELS = 2;

  // Receive slots, and so credits, per channel. A credit comes back three
  // cycles after it was given when the consumer takes the flit at once, so
  // three slots keep an RN request or data channel at one flit a cycle. SN-F
  // data keeps a fourth slot, because both SN-F ports stream read data at
  // the full rate. The response channels hold no flit and keep four credits.
  localparam int RN_REQ_SLOTS = 3;
  localparam int RN_DAT_SLOTS = 3;
  localparam int NUM_ERR = NUM_RN * RN_CHANNELS + NUM_SNF * SN_CHANNELS;

  // ---------------------------------------------------------------------------
  // Shared nets
  // ---------------------------------------------------------------------------

  logic         [    NUM_ERR-1:0]         err_evt;
  logic         [    NUM_ERR-1:0]         err_src_id;
  logic         [    NUM_ERR-1:0][RN_W:0] err_port;
  kh_addr_t     [    NUM_ERR-1:0]         err_addr;
  logic                                   err_busy;

  logic         [     NUM_RN-1:0]         rn_rx_stopped;
  logic         [     NUM_RN-1:0]         rn_tx_stopped;
  logic         [    NUM_SNF-1:0]         sn_rx_stopped;
  logic         [    NUM_SNF-1:0]         sn_tx_stopped;
  logic         [     NUM_RN-1:0]         rn_tx_active;
  logic         [    NUM_SNF-1:0]         sn_tx_active;
  logic         [     NUM_RN-1:0]         rn_rx_held;
  logic         [    NUM_SNF-1:0]         sn_rx_held;

  logic                                   gclk_ingress;
  logic         [     NUM_RN-1:0]         rn_cg_en;
  logic         [    NUM_SNF-1:0]         sn_cg_en;
  logic         [     NUM_RN-1:0]         rn_tx_en;
  logic         [     NUM_RN-1:0]         rn_tx_gclk;
  logic         [    NUM_SNF-1:0]         sn_tx_gclk;

  logic         [     NUM_RN-1:0]         merge_out_valid;
  kh_dat_flit_t [     NUM_RN-1:0]         merge_out_flit;
  logic         [     NUM_RN-1:0]         merge_out_pop;
  logic         [     NUM_RN-1:0]         merge_out_reserved;
  logic         [     NUM_RN-1:0]         merge_unreserved_wait;
  logic         [     NUM_RN-1:0]         merge_unreserved_ok;
  logic                                   merge_busy;
  logic                                   merge_cg_en;
  logic         [    NUM_RNF-1:0]         fwd_valid;
  kh_dat_flit_t [    NUM_RNF-1:0]         fwd_flit;
  logic         [    NUM_RNF-1:0]         fwd_ready;
  logic         [    NUM_RNF-1:0]         snp_sent;
  logic         [    NUM_RNF-1:0]         rnf_dat_take;
  logic         [    NUM_RNF-1:0]         rnf_rsp_take;
  logic         [    NUM_RNF-1:0]         rnf_dat_stray;
  logic         [    NUM_RNF-1:0]         rnf_stray_evt;
  logic         [    NUM_RNF-1:0][RN_W:0] rnf_stray_port;

  // ---------------------------------------------------------------------------
  // Data head fields
  // ---------------------------------------------------------------------------

  // Fields of a data receive buffer's head that its consumers decode in the
  // cycle the head leaves, held in a register of the buffer. The masks are
  // constants of elaboration, so their lines are kept out of line coverage.
  /* verilator coverage_off */
  function automatic kh_dat_flit_t rn_dat_head_mask();
    kh_dat_flit_t mask;
    mask        = '0;
    mask.opcode = kh_dat_op_e'('1);
    mask.tgt_id = '1;
    return mask;
  endfunction

  function automatic kh_dat_flit_t sn_dat_head_mask();
    kh_dat_flit_t mask;
    mask         = '0;
    mask.opcode  = kh_dat_op_e'('1);
    mask.txn_id  = '1;
    mask.data_id = '1;
    return mask;
  endfunction
  /* verilator coverage_on */

  // ---------------------------------------------------------------------------
  // RN ports
  // ---------------------------------------------------------------------------

  for (genvar n = 0; n < NUM_RN; n++) begin : g_rn
    localparam int ERR_BASE = n * RN_CHANNELS;
    localparam kh_node_id_t NODE = kh_node_id_t'(n);
    localparam bit IS_RNF = (n < NUM_RNF);

    // Receive link
    logic                 rx_run;
    logic           [2:0] rx_crd_clear;
    logic           [2:0] rx_busy;
    logic           [2:0] rx_push;
    logic           [2:0] rx_no_credit;
    logic                 rx_ctl_busy;
    kh_link_state_e       rx_state;
    logic           [2:0] rx_cg_en;
    logic           [2:0] rx_gclk;

    // One gate per channel. The response channel's gate also clocks the
    // receive link state machine.
    for (genvar c = 0; c < RN_CHANNELS; c++) begin : g_cg
      kh_clkgate u_cg (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_en     (rx_cg_en[c]),
          .i_test_en(1'b0),
          .o_gclk   (rx_gclk[c])
      );
    end

    kh_link_rx_ctl #(
        .CHANNELS(RN_CHANNELS)
    ) u_rx_ctl (
        .i_clk      (i_clk),
        .i_gclk     (rx_gclk[1]),
        .i_cg_en    (rx_cg_en[1]),
        .i_rst_n    (i_rst_n),
        .i_req      (i_rn_rxlinkactivereq[n]),
        .i_hold     (i_quiesce),
        .i_crd_clear(rx_crd_clear),
        .o_ack      (o_rn_rxlinkactiveack[n]),
        .o_run      (rx_run),
        .o_state    (rx_state),
        .o_stopped  (rn_rx_stopped[n]),
        .o_busy     (rx_ctl_busy)
    );

    // Ingress bits of the arriving request
    kh_req_flit_t rx_req;
    kh_req_tag_t  rx_tag;

    assign rx_req = i_rn_rxreq_flit[n];

    always_comb begin
      rx_tag.legal   = kh_req_legal(rx_req.opcode, rx_req.size, rx_req.addr[LINE_OFS_W-1:0],
                                    rx_req.snoopable, IS_RNF);
      rx_tag.resend  = !rx_req.allow_retry;
      rx_tag.high    = rx_tag.resend ? rx_req.pcrd_type[0] : (rx_req.qos >= i_qos_high_min);
      rx_tag.lane1   = kh_is_lane1(rx_req.opcode);
      rx_tag.pcrd_ok = rx_req.pcrd_type[PCRD_W-1:1] == '0;
    end

    // The ingress bits are stored above the flit, where the buffer reads them
    // through its own copy of the older-slot register
    kh_link_rx_chan #(
        .WIDTH    ($bits(kh_req_tag_t) + $bits(kh_req_flit_t)),
        .DEPTH    (RN_REQ_SLOTS),
        .HEAD_PAIR(1'b1),
        .TAG_W    ($bits(kh_req_tag_t))
    ) u_rx_req (
        .i_clk        (i_clk),
        .i_gclk       (rx_gclk[0]),
        .i_cg_en      (rx_cg_en[0]),
        .i_rst_n      (i_rst_n),
        .i_run        (rx_run),
        .i_flitv      (i_rn_rxreq_flitv[n]),
        .i_flit       ({rx_tag, rx_req}),
        .i_lcrd_return(rx_req.opcode == REQ_LCRD_RETURN),
        .i_drop       (1'b0),
        .o_lcrdv      (o_rn_rxreq_lcrdv[n]),
        .o_valid      (o_req_valid[n]),
        .o_flit       ({o_req_tag[n], o_req_flit[n]}),
        .i_ready      (i_req_ready[n]),
        .o_push       (rx_push[0]),
        .o_no_credit  (rx_no_credit[0]),
        .o_crd_clear  (rx_crd_clear[0]),
        .o_busy       (rx_busy[0])
    );

    kh_link_rx_chan #(
        .WIDTH($bits(kh_rsp_flit_t)),
        .EVENT(1'b1)
    ) u_rx_rsp (
        .i_clk        (i_clk),
        .i_gclk       (rx_gclk[1]),
        .i_cg_en      (rx_cg_en[1]),
        .i_rst_n      (i_rst_n),
        .i_run        (rx_run),
        .i_flitv      (i_rn_rxrsp_flitv[n]),
        .i_flit       (i_rn_rxrsp_flit[n]),
        .i_lcrd_return(i_rn_rxrsp_flit[n].opcode == RSP_LCRD_RETURN),
        .i_drop       (1'b0),
        .o_lcrdv      (o_rn_rxrsp_lcrdv[n]),
        .o_valid      (o_rsp_valid[n]),
        .o_flit       (o_rsp_flit[n]),
        .i_ready      (1'b1),
        .o_push       (rx_push[1]),
        .o_no_credit  (rx_no_credit[1]),
        .o_crd_clear  (rx_crd_clear[1]),
        .o_busy       (rx_busy[1])
    );

    logic         rx_dat_valid;
    kh_dat_flit_t rx_dat_flit;
    logic         rx_dat_ready;
    logic         rx_dat_fwd;
    logic         rx_dat_stray;

    kh_link_rx_chan #(
        .WIDTH    ($bits(kh_dat_flit_t)),
        .DEPTH    (RN_DAT_SLOTS),
        .HEAD_MASK(rn_dat_head_mask())
    ) u_rx_dat (
        .i_clk        (i_clk),
        .i_gclk       (rx_gclk[2]),
        .i_cg_en      (rx_cg_en[2]),
        .i_rst_n      (i_rst_n),
        .i_run        (rx_run),
        .i_flitv      (i_rn_rxdat_flitv[n]),
        .i_flit       (i_rn_rxdat_flit[n]),
        .i_lcrd_return(i_rn_rxdat_flit[n].opcode == DAT_LCRD_RETURN),
        .i_drop       (rx_dat_stray),
        .o_lcrdv      (o_rn_rxdat_lcrdv[n]),
        .o_valid      (rx_dat_valid),
        .o_flit       (rx_dat_flit),
        .i_ready      (rx_dat_ready),
        .o_push       (rx_push[2]),
        .o_no_credit  (rx_no_credit[2]),
        .o_crd_clear  (rx_crd_clear[2]),
        .o_busy       (rx_busy[2])
    );

    // CompData from an RN-F is a forward and leaves unchanged for its target.
    // One that matches no outstanding forward is dropped on arrival.
    assign rx_dat_fwd = IS_RNF && (rx_dat_flit.opcode == DAT_COMP_DATA) &&
                        (rx_dat_flit.tgt_id < NODE_ID_W'(NUM_RN));
    assign o_dat_valid[n] = rx_dat_valid && !rx_dat_fwd;
    assign o_dat_flit[n]  = rx_dat_flit;

    if (IS_RNF) begin : g_fwd
      assign fwd_valid[n]       = rx_dat_valid && rx_dat_fwd;
      assign fwd_flit[n]        = rx_dat_flit;
      assign rx_dat_ready       = rx_dat_fwd ? fwd_ready[n] : i_dat_ready[n];
      assign rx_dat_stray       = rnf_dat_stray[n];
      assign rnf_dat_take[n]    = i_rn_rxdat_flitv[n] && !rx_no_credit[2];
      assign rnf_rsp_take[n]    = i_rn_rxrsp_flitv[n] && !rx_no_credit[1];
      assign rnf_stray_evt[n]   = rnf_dat_take[n] && rx_dat_stray;
      assign rnf_stray_port[n]  = (RN_W + 1)'(n);
    end else begin : g_no_fwd
      assign rx_dat_ready = i_dat_ready[n];
      assign rx_dat_stray = 1'b0;
    end

    // Channel enables, and the port's, which also covers a forwarding snoop
    // on its way out, whose slot the shared ingress gate writes
    assign rx_cg_en[0] = i_rn_rxreq_flitv[n] || o_rn_rxreq_lcrdv[n] || rx_busy[0];
    assign rx_cg_en[1] = rx_ctl_busy || i_rn_rxrsp_flitv[n] || o_rn_rxrsp_lcrdv[n] ||
                         rx_busy[1];
    assign rx_cg_en[2] = i_rn_rxdat_flitv[n] || o_rn_rxdat_lcrdv[n] || rx_busy[2];
    assign rn_cg_en[n] = (rx_cg_en != '0) ||
                         (IS_RNF && i_snp_valid[n % NUM_RNF] &&
                          kh_is_fwd_snoop(i_snp_flit[n % NUM_RNF].opcode));

    assign rn_rx_held[n] = |rx_busy;

    // Receive errors
    assign err_evt[ERR_BASE+0] = rx_no_credit[0] ||
                                 (rx_push[0] && (i_rn_rxreq_flit[n].src_id != NODE));
    assign err_evt[ERR_BASE+1] = rx_no_credit[1] ||
                                 (rx_push[1] && (i_rn_rxrsp_flit[n].src_id != NODE));
    assign err_evt[ERR_BASE+2] = rx_no_credit[2] ||
                                 (rx_push[2] && (i_rn_rxdat_flit[n].src_id != NODE));

    for (genvar c = 0; c < RN_CHANNELS; c++) begin : g_err
      assign err_src_id[ERR_BASE+c] = !rx_no_credit[c];
      assign err_port[ERR_BASE+c]   = (RN_W + 1)'(n);
    end

    assign err_addr[ERR_BASE+0] = i_rn_rxreq_flit[n].addr;
    assign err_addr[ERR_BASE+1] = '0;
    assign err_addr[ERR_BASE+2] = '0;

    // Transmit link
    kh_link_state_e       tx_state;
    logic                 tx_ctl_busy;
    logic           [2:0] tx_crd_clear;
    logic           [2:0] tx_return;
    logic           [2:0] tx_busy;
    logic                 rsp_ready;
    logic                 rsp_flitv;
    logic                 dat_ready;
    logic                 dat_flitv;

    // The port's transmit gate also clocks its output arbiter in the data
    // merge, which moves only when a beat leaves. The reserved credits of the
    // DAT channel are on it too, covered by the channel's busy output.
    assign rn_tx_en[n] = rn_tx_active[n] || merge_out_valid[n];

    kh_clkgate u_cg_tx (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_en     (rn_tx_en[n]),
        .i_test_en(1'b0),
        .o_gclk   (rn_tx_gclk[n])
    );

    kh_link_tx_ctl u_tx_ctl (
        .i_clk  (i_clk),
        .i_gclk (rn_tx_gclk[n]),
        .i_cg_en(rn_tx_en[n]),
        .i_rst_n(i_rst_n),
        .i_stop (i_quiesce),
        .i_ack  (i_rn_txlinkactiveack[n]),
        .o_req  (o_rn_txlinkactivereq[n]),
        .o_state(tx_state),
        .o_busy (tx_ctl_busy)
    );

    // RSP egress: admission and tracker responses
    logic [1:0] rsp_req;
    logic [1:0] rsp_gnt;
    logic       rsp_gnt_idx;

    assign rsp_req = {i_pocq_rsp_valid[n], i_admit_rsp_valid[n]};

    kh_rr_arb #(
        .N(2)
    ) u_rsp_arb (
        .i_clk    (rn_tx_gclk[n]),
        .i_rst_n  (i_rst_n),
        .i_req    (rsp_req),
        .i_advance(rsp_ready),
        .o_gnt    (rsp_gnt),
        .o_gnt_idx(rsp_gnt_idx)
    );

    kh_link_tx_chan u_tx_rsp (
        .i_clk            (i_clk),
        .i_gclk           (rn_tx_gclk[n]),
        .i_cg_en          (rn_tx_en[n]),
        .i_rst_n          (i_rst_n),
        .i_state          (tx_state),
        .i_lcrdv          (i_rn_txrsp_lcrdv[n]),
        .i_valid          (rsp_req != '0),
        .o_ready          (rsp_ready),
        .o_flitv          (rsp_flitv),
        .o_return         (tx_return[0]),
        .o_crd_clear      (tx_crd_clear[0]),
        .o_busy           (tx_busy[0]),
        .i_take           (1'b0),
        .i_back           ('0),
        .i_reserved       (1'b0),
        .i_unreserved_wait(1'b0),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_unreserved_ok  (),
        .o_room           ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign o_admit_rsp_ready[n] = rsp_gnt[0] && rsp_ready;
    assign o_pocq_rsp_ready[n]  = rsp_gnt[1] && rsp_ready;
    assign o_rn_txrsp_flitv[n]  = rsp_flitv;

    always_comb begin
      if (tx_return[0]) begin
        o_rn_txrsp_flit[n]        = '0;
        o_rn_txrsp_flit[n].opcode = RSP_LCRD_RETURN;
        o_rn_txrsp_flit[n].src_id = NODE_HN;
        o_rn_txrsp_flit[n].tgt_id = NODE;
      end else begin
        o_rn_txrsp_flit[n] = rsp_gnt_idx ? i_pocq_rsp_flit[n] : i_admit_rsp_flit[n];
      end
    end

    // DAT egress from the merge FIFO, with the credits reserved for
    // line-buffer data. The room flag is the channel's register.
    kh_link_tx_chan #(
        .RESERVE(1'b1)
    ) u_tx_dat (
        .i_clk            (i_clk),
        .i_gclk           (rn_tx_gclk[n]),
        .i_cg_en          (rn_tx_en[n]),
        .i_rst_n          (i_rst_n),
        .i_state          (tx_state),
        .i_lcrdv          (i_rn_txdat_lcrdv[n]),
        .i_valid          (merge_out_valid[n]),
        .o_ready          (dat_ready),
        .o_flitv          (dat_flitv),
        .o_return         (tx_return[1]),
        .o_crd_clear      (tx_crd_clear[1]),
        .o_busy           (tx_busy[1]),
        .i_take           (i_buf_crd_take[n]),
        .i_back           (i_buf_crd_back[n]),
        .i_reserved       (merge_out_reserved[n]),
        .i_unreserved_wait(merge_unreserved_wait[n]),
        .o_unreserved_ok  (merge_unreserved_ok[n]),
        .o_room           (o_buf_crd_room[n])
    );

    assign merge_out_pop[n]    = merge_out_valid[n] && dat_ready;
    assign o_rn_txdat_flitv[n] = dat_flitv;

    always_comb begin
      if (tx_return[1]) begin
        o_rn_txdat_flit[n]        = '0;
        o_rn_txdat_flit[n].opcode = DAT_LCRD_RETURN;
        o_rn_txdat_flit[n].src_id = NODE_HN;
        o_rn_txdat_flit[n].tgt_id = NODE;
      end else begin
        o_rn_txdat_flit[n] = merge_out_flit[n];
      end
    end

    // SNP egress, RN-F only
    if (IS_RNF) begin : g_snp
      logic snp_ready;

      kh_link_tx_chan u_tx_snp (
          .i_clk            (i_clk),
          .i_gclk           (rn_tx_gclk[n]),
          .i_cg_en          (rn_tx_en[n]),
          .i_rst_n          (i_rst_n),
          .i_state          (tx_state),
          .i_lcrdv          (i_rnf_txsnp_lcrdv[n]),
          .i_valid          (i_snp_valid[n]),
          .o_ready          (snp_ready),
          .o_flitv          (o_rnf_txsnp_flitv[n]),
          .o_return         (tx_return[2]),
          .o_crd_clear      (tx_crd_clear[2]),
          .o_busy           (tx_busy[2]),
          .i_take           (1'b0),
          .i_back           ('0),
          .i_reserved       (1'b0),
          .i_unreserved_wait(1'b0),
          /* verilator lint_off PINCONNECTEMPTY */
          .o_unreserved_ok  (),
          .o_room           ()
          /* verilator lint_on PINCONNECTEMPTY */
      );

      assign o_snp_ready[n] = snp_ready;
      assign snp_sent[n]    = o_rnf_txsnp_flitv[n] && !tx_return[2];

      always_comb begin
        if (tx_return[2]) begin
          o_rnf_txsnp_flit[n]        = '0;
          o_rnf_txsnp_flit[n].opcode = SNP_LCRD_RETURN;
          o_rnf_txsnp_flit[n].src_id = NODE_HN;
        end else begin
          o_rnf_txsnp_flit[n] = i_snp_flit[n];
        end
      end

`ifndef SYNTHESIS
      a_snp_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_snp_valid[n] && !o_snp_ready[n]) |=> $stable(
          i_snp_flit[n]
      ));
`endif
    end else begin : g_no_snp
      assign tx_return[2]    = 1'b0;
      assign tx_crd_clear[2] = 1'b1;
      assign tx_busy[2]      = 1'b0;
    end

    assign o_rn_rx_link[n]  = rx_state;
    assign o_rn_tx_link[n]  = tx_state;
    assign rn_tx_stopped[n] = !o_rn_txlinkactivereq[n] && !i_rn_txlinkactiveack[n] &&
                              (tx_crd_clear == '1);
    assign rn_tx_active[n]  = tx_ctl_busy || (tx_busy != '0) || (tx_return != '0) ||
                              i_rn_txrsp_lcrdv[n] || i_rn_txdat_lcrdv[n] || (rsp_req != '0) ||
                              (IS_RNF && (i_rnf_txsnp_lcrdv[n % NUM_RNF] ||
                                          i_snp_valid[n % NUM_RNF]));

`ifndef SYNTHESIS
    a_admit_rsp_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_admit_rsp_valid[n] && !o_admit_rsp_ready[n]) |=>
      (i_admit_rsp_valid[n] && $stable(
        i_admit_rsp_flit[n]
    )));
    a_pocq_rsp_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pocq_rsp_valid[n] && !o_pocq_rsp_ready[n]) |=>
      (i_pocq_rsp_valid[n] && $stable(
        i_pocq_rsp_flit[n]
    )));
    a_rx_state_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rx_state == LINK_STOP) |-> (rx_crd_clear == '1));
    a_cg_hold_rsp_arb :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rsp_ready && (rsp_req != '0)) |-> rn_tx_en[n])
    else $error("response egress arbiter moves with the port's transmit clock enable low");
`endif
  end

  // ---------------------------------------------------------------------------
  // RN data egress merge
  // ---------------------------------------------------------------------------

  // Memory data has FIFOs of its own, counted by the memory requester
  kh_link_dat_merge #(
      .DIRECT (NUM_SNF),
      .PORTS  (NUM_RN),
      .DEPTH  (DMT_DEPTH)
  ) u_dat_merge (
      .i_clk            (i_clk),
      .i_gclk           (rn_tx_gclk),
      .i_cg_en          (rn_tx_en),
      .i_rst_n          (i_rst_n),
      .i_buf_valid      (i_buf_dat_valid),
      .i_buf_flit       (i_buf_dat_flit),
      .o_buf_count      (o_buf_dat_count),
      .i_dir_valid      (i_mem_dat_valid),
      .i_dir_flit       (i_mem_dat_flit),
      .o_dir_count      (o_mem_dat_count),
      .i_fwd_valid      (fwd_valid),
      .i_fwd_flit       (fwd_flit),
      .o_fwd_ready      (fwd_ready),
      .o_fwd_pop        (o_fwd_pop),
      .o_valid          (merge_out_valid),
      .o_flit           (merge_out_flit),
      .o_reserved       (merge_out_reserved),
      .o_unreserved_wait(merge_unreserved_wait),
      .i_unreserved_ok  (merge_unreserved_ok),
      .i_pop            (merge_out_pop),
      .o_busy           (merge_busy),
      .o_cg_en          (merge_cg_en)
  );

  // ---------------------------------------------------------------------------
  // SN-F ports
  // ---------------------------------------------------------------------------

  for (genvar k = 0; k < NUM_SNF; k++) begin : g_sn
    localparam int ERR_BASE = NUM_RN * RN_CHANNELS + k * SN_CHANNELS;
    localparam kh_node_id_t NODE = NODE_SN_BASE + kh_node_id_t'(k);

    // Receive link
    logic                 rx_run;
    logic           [1:0] rx_crd_clear;
    logic           [1:0] rx_busy;
    logic           [1:0] rx_push;
    logic           [1:0] rx_no_credit;
    logic                 rx_ctl_busy;
    kh_link_state_e       rx_state;
    logic           [1:0] rx_cg_en;
    logic           [1:0] rx_gclk;

    // One gate per channel, the response channel's with the link state machine
    for (genvar c = 0; c < SN_CHANNELS; c++) begin : g_cg
      kh_clkgate u_cg (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_en     (rx_cg_en[c]),
          .i_test_en(1'b0),
          .o_gclk   (rx_gclk[c])
      );
    end

    kh_link_rx_ctl #(
        .CHANNELS(SN_CHANNELS)
    ) u_rx_ctl (
        .i_clk      (i_clk),
        .i_gclk     (rx_gclk[0]),
        .i_cg_en    (rx_cg_en[0]),
        .i_rst_n    (i_rst_n),
        .i_req      (i_sn_rxlinkactivereq[k]),
        .i_hold     (i_quiesce),
        .i_crd_clear(rx_crd_clear),
        .o_ack      (o_sn_rxlinkactiveack[k]),
        .o_run      (rx_run),
        .o_state    (rx_state),
        .o_stopped  (sn_rx_stopped[k]),
        .o_busy     (rx_ctl_busy)
    );

    kh_link_rx_chan #(
        .WIDTH($bits(kh_rsp_flit_t)),
        .EVENT(1'b1)
    ) u_rx_rsp (
        .i_clk        (i_clk),
        .i_gclk       (rx_gclk[0]),
        .i_cg_en      (rx_cg_en[0]),
        .i_rst_n      (i_rst_n),
        .i_run        (rx_run),
        .i_flitv      (i_sn_rxrsp_flitv[k]),
        .i_flit       (i_sn_rxrsp_flit[k]),
        .i_lcrd_return(i_sn_rxrsp_flit[k].opcode == RSP_LCRD_RETURN),
        .i_drop       (1'b0),
        .o_lcrdv      (o_sn_rxrsp_lcrdv[k]),
        .o_valid      (o_sn_rsp_valid[k]),
        .o_flit       (o_sn_rsp_flit[k]),
        .i_ready      (1'b1),
        .o_push       (rx_push[0]),
        .o_no_credit  (rx_no_credit[0]),
        .o_crd_clear  (rx_crd_clear[0]),
        .o_busy       (rx_busy[0])
    );

    kh_link_rx_chan #(
        .WIDTH    ($bits(kh_dat_flit_t)),
        .HEAD_MASK(sn_dat_head_mask())
    ) u_rx_dat (
        .i_clk        (i_clk),
        .i_gclk       (rx_gclk[1]),
        .i_cg_en      (rx_cg_en[1]),
        .i_rst_n      (i_rst_n),
        .i_run        (rx_run),
        .i_flitv      (i_sn_rxdat_flitv[k]),
        .i_flit       (i_sn_rxdat_flit[k]),
        .i_lcrd_return(i_sn_rxdat_flit[k].opcode == DAT_LCRD_RETURN),
        .i_drop       (1'b0),
        .o_lcrdv      (o_sn_rxdat_lcrdv[k]),
        .o_valid      (o_sn_dat_valid[k]),
        .o_flit       (o_sn_dat_flit[k]),
        .i_ready      (i_sn_dat_ready[k]),
        .o_push       (rx_push[1]),
        .o_no_credit  (rx_no_credit[1]),
        .o_crd_clear  (rx_crd_clear[1]),
        .o_busy       (rx_busy[1])
    );

    assign rx_cg_en[0] = rx_ctl_busy || i_sn_rxrsp_flitv[k] || o_sn_rxrsp_lcrdv[k] || rx_busy[0];
    assign rx_cg_en[1] = i_sn_rxdat_flitv[k] || o_sn_rxdat_lcrdv[k] || rx_busy[1];
    assign sn_cg_en[k] = (rx_cg_en != '0);

    assign sn_rx_held[k] = |rx_busy;

    // Receive errors
    assign err_evt[ERR_BASE+0] = rx_no_credit[0] ||
                                 (rx_push[0] && (i_sn_rxrsp_flit[k].src_id != NODE));
    assign err_evt[ERR_BASE+1] = rx_no_credit[1] ||
                                 (rx_push[1] && (i_sn_rxdat_flit[k].src_id != NODE));

    for (genvar c = 0; c < SN_CHANNELS; c++) begin : g_err
      assign err_src_id[ERR_BASE+c] = !rx_no_credit[c];
      assign err_port[ERR_BASE+c]   = (RN_W + 1)'(NODE);
      assign err_addr[ERR_BASE+c]   = '0;
    end

    // Transmit link
    kh_link_state_e       tx_state;
    logic                 tx_ctl_busy;
    logic           [1:0] tx_crd_clear;
    logic           [1:0] tx_return;
    logic           [1:0] tx_busy;
    logic                 req_ready;
    logic                 dat_ready;

    kh_clkgate u_cg_tx (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_en     (sn_tx_active[k]),
        .i_test_en(1'b0),
        .o_gclk   (sn_tx_gclk[k])
    );

    kh_link_tx_ctl u_tx_ctl (
        .i_clk  (i_clk),
        .i_gclk (sn_tx_gclk[k]),
        .i_cg_en(sn_tx_active[k]),
        .i_rst_n(i_rst_n),
        .i_stop (i_quiesce),
        .i_ack  (i_sn_txlinkactiveack[k]),
        .o_req  (o_sn_txlinkactivereq[k]),
        .o_state(tx_state),
        .o_busy (tx_ctl_busy)
    );

    // The memory request leaves in the cycle it is accepted, with no register
    // on the way, to hold the read latency budget.
    kh_link_tx_chan u_tx_req (
        .i_clk            (i_clk),
        .i_gclk           (sn_tx_gclk[k]),
        .i_cg_en          (sn_tx_active[k]),
        .i_rst_n          (i_rst_n),
        .i_state          (tx_state),
        .i_lcrdv          (i_sn_txreq_lcrdv[k]),
        .i_valid          (i_sn_req_valid[k]),
        .o_ready          (req_ready),
        .o_flitv          (o_sn_txreq_flitv[k]),
        .o_return         (tx_return[0]),
        .o_crd_clear      (tx_crd_clear[0]),
        .o_busy           (tx_busy[0]),
        .i_take           (1'b0),
        .i_back           ('0),
        .i_reserved       (1'b0),
        .i_unreserved_wait(1'b0),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_unreserved_ok  (),
        .o_room           ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign o_sn_req_ready[k] = req_ready;

    always_comb begin
      if (tx_return[0]) begin
        o_sn_txreq_flit[k]        = '0;
        o_sn_txreq_flit[k].opcode = REQ_LCRD_RETURN;
        o_sn_txreq_flit[k].src_id = NODE_HN;
      end else begin
        o_sn_txreq_flit[k] = i_sn_req_flit[k];
      end
    end

    kh_link_tx_chan u_tx_dat (
        .i_clk            (i_clk),
        .i_gclk           (sn_tx_gclk[k]),
        .i_cg_en          (sn_tx_active[k]),
        .i_rst_n          (i_rst_n),
        .i_state          (tx_state),
        .i_lcrdv          (i_sn_txdat_lcrdv[k]),
        .i_valid          (i_sn_dat_valid[k]),
        .o_ready          (dat_ready),
        .o_flitv          (o_sn_txdat_flitv[k]),
        .o_return         (tx_return[1]),
        .o_crd_clear      (tx_crd_clear[1]),
        .o_busy           (tx_busy[1]),
        .i_take           (1'b0),
        .i_back           ('0),
        .i_reserved       (1'b0),
        .i_unreserved_wait(1'b0),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_unreserved_ok  (),
        .o_room           ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign o_sn_dat_ready[k] = dat_ready;

    always_comb begin
      if (tx_return[1]) begin
        o_sn_txdat_flit[k]        = '0;
        o_sn_txdat_flit[k].opcode = DAT_LCRD_RETURN;
        o_sn_txdat_flit[k].src_id = NODE_HN;
        o_sn_txdat_flit[k].tgt_id = NODE;
      end else begin
        o_sn_txdat_flit[k] = i_sn_dat_flit[k];
      end
    end

    assign o_sn_rx_link[k]  = rx_state;
    assign o_sn_tx_link[k]  = tx_state;
    assign sn_tx_stopped[k] = !o_sn_txlinkactivereq[k] && !i_sn_txlinkactiveack[k] &&
                              (tx_crd_clear == '1);
    assign sn_tx_active[k]  = tx_ctl_busy || (tx_busy != '0) || (tx_return != '0) ||
                              i_sn_txreq_lcrdv[k] || i_sn_txdat_lcrdv[k] || i_sn_req_valid[k] ||
                              i_sn_dat_valid[k];

`ifndef SYNTHESIS
    a_sn_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_sn_req_valid[k] && !o_sn_req_ready[k]) |=> $stable(
        i_sn_req_flit[k]
    ));
    a_sn_dat_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_sn_dat_valid[k] && !o_sn_dat_ready[k]) |=> $stable(
        i_sn_dat_flit[k]
    ));
    a_rx_state_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rx_state == LINK_STOP) |-> (rx_crd_clear == '1));
`endif
  end

  // ---------------------------------------------------------------------------
  // Error report
  // ---------------------------------------------------------------------------

  kh_link_err #(
      .N(NUM_ERR),
      .S(NUM_RNF)
  ) u_err (
      .i_clk       (gclk_ingress),
      .i_rst_n     (i_rst_n),
      .i_evt       (err_evt),
      .i_src_id    (err_src_id),
      .i_port      (err_port),
      .i_addr      (err_addr),
      .i_stray     (rnf_stray_evt),
      .i_stray_port(rnf_stray_port),
      .o_err_valid(o_err_valid),
      .o_err      (o_err),
      .o_busy     (err_busy)
  );

  // ---------------------------------------------------------------------------
  // Outstanding forwards
  // ---------------------------------------------------------------------------

  kh_link_fwd u_fwd (
      .i_clk      (i_clk),
      .i_gclk     (gclk_ingress),
      .i_cg_en    (o_cg_en_ingress),
      .i_rst_n    (i_rst_n),
      .i_snp_valid(i_snp_valid),
      .i_snp_sent (snp_sent),
      .i_snp_flit (i_snp_flit),
      .i_dat_take (rnf_dat_take),
      .i_dat_flit (i_rn_rxdat_flit[NUM_RNF-1:0]),
      .o_dat_stray(rnf_dat_stray),
      .i_rsp_take (rnf_rsp_take),
      .i_rsp_flit (i_rn_rxrsp_flit[NUM_RNF-1:0])
  );

  // ---------------------------------------------------------------------------
  // Clock gates
  // ---------------------------------------------------------------------------

  // Sub-blocks run their registers on a gated clock and their hold checks on
  // the free-running one, so they take both. Each receive channel and each
  // transmit link has a gate of its own, and the shared ingress gate clocks
  // the error collector and the forward slots.
  kh_clkgate u_cg_ingress (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (o_cg_en_ingress),
      .i_test_en(1'b0),
      .o_gclk   (gclk_ingress)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int n = 0; n < NUM_RN; n++) begin
      o_rn_rx_run[n] = i_rn_rxlinkactivereq[n] && o_rn_rxlinkactiveack[n];
    end
  end

  assign o_links_stopped = (rn_rx_stopped == '1) && (rn_tx_stopped == '1) &&
                           (sn_rx_stopped == '1) && (sn_tx_stopped == '1);
  assign o_rx_stopped    = (rn_rx_stopped == '1) && (sn_rx_stopped == '1);
  assign o_tx_stopped    = (rn_tx_stopped == '1) && (sn_tx_stopped == '1);
  assign o_idle = (rn_rx_held == '0) && (sn_rx_held == '0) && !merge_busy;
  assign o_cg_en_ingress = (rn_cg_en != '0) || (sn_cg_en != '0) || err_busy;

  // The egress enable gates no register itself. It shows whether any
  // transmit link or data merge FIFO gate is open.
  assign o_cg_en_egress = (rn_tx_en != '0) || (sn_tx_active != '0) || merge_cg_en;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The collector's registers move only on a new error, a held report or a
  // report leaving. Its port list is shared with its unit testbench, so its
  // report flag is read from here.
  a_cg_hold_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((err_evt != '0) || u_err.report || o_err_valid) |-> o_cg_en_ingress)
  else $error("link error collector changes with the ingress clock enable low");
  a_no_output_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |=> (o_rn_rxlinkactiveack == '0) && (o_rn_txlinkactivereq == '0) &&
                 (o_sn_rxlinkactiveack == '0) && (o_sn_txlinkactivereq == '0) &&
                 (o_rn_rxreq_lcrdv == '0) && (o_rn_rxrsp_lcrdv == '0) &&
                 (o_rn_rxdat_lcrdv == '0) && (o_sn_rxrsp_lcrdv == '0) &&
                 (o_sn_rxdat_lcrdv == '0));
`endif

endmodule
