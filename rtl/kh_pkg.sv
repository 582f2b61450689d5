// =============================================================================
// kh_pkg.sv  Parameters, flit layouts and unit buses
// =============================================================================

package kh_pkg;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  // The reduced build is the one laid out. Both builds share every other size.
`ifdef KH_CFG_REDUCED
  localparam int NUM_TRK    = 16;
  localparam int SF_ENTRIES = 4096;
`elsif KH_CFG_FORMAL
  // Small tracker and victim buffer, for the formal proofs only
  localparam int NUM_TRK    = 4;
  localparam int SF_ENTRIES = 4096;
`else
  localparam int NUM_TRK    = 64;
  localparam int SF_ENTRIES = 32768;
`endif

  localparam int NUM_RNF = 8;
  localparam int NUM_RNI = 4;
  localparam int NUM_RN  = NUM_RNF + NUM_RNI;
  localparam int NUM_SNF = 2;

`ifdef KH_CFG_FORMAL
  localparam int NUM_VB  = 2;
`else
  localparam int NUM_VB  = 16;
`endif
  localparam int NUM_CTX = NUM_TRK + NUM_VB;

  localparam int NUM_DBUF      = 32;
  localparam int DBUF_RESERVE  = 4;
  localparam int SN_SLOTS      = 32;
  localparam int SN_WR_RESERVE = 4;

  // Cycles an RN port's memory egress stays without room for a line before
  // its parked lines may be reclaimed for a request that waits for a slot
  localparam int SN_STARVE_CYCLES = 16;

  localparam int SF_WAYS           = 16;
  localparam int SF_BANKS          = 4;
  localparam int SF_MACROS         = 4;
  localparam int SF_WAYS_PER_MACRO = SF_WAYS / SF_MACROS;
  localparam int SF_SETS           = SF_ENTRIES / SF_WAYS;
  localparam int SF_ROWS           = SF_SETS / SF_BANKS;
  localparam int SF_DAMAGED_SETS   = 4;

  // Cycles from the fall of a macro's retention or off output to its first
  // access, for the chip's power switch and retention exit
  localparam int SF_MACRO_WAKE = 64;

  localparam int NUM_AMO_REGIONS = 4;
  localparam int SF_OCC_W        = 16;

  // Pipeline clock enables: admission, SF banks, snoop unit, SN-F requesters,
  // atomic unit, link ingress, link egress, exclusive monitor, tracker shared
  // logic, line-buffer shared logic, SF shared logic, register block, memory
  // error report
  localparam int NUM_PIPE_CG = 1 + SF_BANKS + 1 + NUM_SNF + 1 + 2 + 1 + 5;

  // Error sources: links, admission, tracker, SF, snoop unit, memory
  // requester, line buffers
  localparam int NUM_ERR_SRC = 7;

  // Link credits the home node grants per receive channel
  localparam int LINK_CREDITS     = 4;
  localparam int LINK_CREDITS_MAX = 15;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int PA_W        = 44;
  localparam int LINE_OFS_W  = 6;
  localparam int LINE_ADDR_W = PA_W - LINE_OFS_W;
  localparam int NODE_ID_W   = 4;
  localparam int TXN_ID_W    = 8;
  localparam int QOS_W       = 4;
  localparam int LPID_W      = 3;
  localparam int STREAM_W    = 4;
  localparam int PCRD_W      = 2;
  localparam int AMO_GRAN_W  = 12;

  localparam int DATA_W   = 256;
  localparam int BE_W     = DATA_W / 8;
  localparam int POISON_W = DATA_W / 64;
  localparam int BEATS    = 2;
  localparam int BEAT_W   = 1;

  localparam int RNF_W  = $clog2(NUM_RNF);
  localparam int RN_W   = $clog2(NUM_RN);
  localparam int SNF_W  = $clog2(NUM_SNF);
  localparam int TRK_W  = $clog2(NUM_TRK);
  localparam int VB_W   = $clog2(NUM_VB);
  localparam int CTX_W  = $clog2(NUM_CTX);
  localparam int DBUF_W = $clog2(NUM_DBUF);
  localparam int SLOT_W = $clog2(SN_SLOTS);
  localparam int CRD_W  = $clog2(LINK_CREDITS_MAX + 1);

  localparam int SF_BANK_W  = $clog2(SF_BANKS);
  localparam int SF_ROW_W   = $clog2(SF_ROWS);
  localparam int SF_WAY_W   = $clog2(SF_WAYS);
  localparam int SF_MACRO_W = $clog2(SF_MACROS);
  localparam int SF_TAG_W   = LINE_ADDR_W - SF_BANK_W - SF_ROW_W;
  localparam int SF_DATA_W  = SF_TAG_W + NUM_RNF + 1;
  localparam int SF_ECC_W   = 7;
  localparam int SF_PLRU_W  = SF_WAYS_PER_MACRO - 1;

  // ---------------------------------------------------------------------------
  // Node IDs
  // ---------------------------------------------------------------------------

  // RN-F n is node n, RN-I n is node NUM_RNF + n, so an RN node ID is its port
  localparam logic [NODE_ID_W-1:0] NODE_HN     = 4'd12;
  localparam logic [NODE_ID_W-1:0] NODE_SN_BASE = 4'd13;

  typedef logic [NODE_ID_W-1:0] kh_node_id_t;
  typedef logic [TXN_ID_W-1:0]  kh_txn_id_t;
  typedef logic [PA_W-1:0]      kh_addr_t;
  typedef logic [LINE_ADDR_W-1:0] kh_line_t;
  typedef logic [CTX_W-1:0]     kh_ctx_t;
  typedef logic [NUM_RNF-1:0]   kh_rnf_vec_t;

  // ---------------------------------------------------------------------------
  // Opcodes
  // ---------------------------------------------------------------------------

  // Code 0 of every channel is the link-credit return flit
  typedef enum logic [4:0] {
    REQ_LCRD_RETURN           = 5'd0,
    REQ_READ_NO_SNP           = 5'd1,
    REQ_READ_ONCE             = 5'd2,
    REQ_READ_CLEAN            = 5'd3,
    REQ_READ_SHARED           = 5'd4,
    REQ_READ_NOT_SHARED_DIRTY = 5'd5,
    REQ_READ_UNIQUE           = 5'd6,
    REQ_CLEAN_UNIQUE          = 5'd7,
    REQ_MAKE_UNIQUE           = 5'd8,
    REQ_EVICT                 = 5'd9,
    REQ_WRITE_BACK_FULL       = 5'd10,
    REQ_WRITE_CLEAN_FULL      = 5'd11,
    REQ_WRITE_NO_SNP_FULL     = 5'd12,
    REQ_WRITE_NO_SNP_PTL      = 5'd13,
    REQ_WRITE_UNIQUE_FULL     = 5'd14,
    REQ_WRITE_UNIQUE_PTL      = 5'd15,
    REQ_CLEAN_SHARED          = 5'd16,
    REQ_CLEAN_INVALID         = 5'd17,
    REQ_MAKE_INVALID          = 5'd18,
    REQ_ATOMIC_STORE          = 5'd19,
    REQ_ATOMIC_LOAD           = 5'd20,
    REQ_ATOMIC_SWAP           = 5'd21,
    REQ_ATOMIC_COMPARE        = 5'd22
  } kh_req_op_e;

  typedef enum logic [2:0] {
    AMO_ADD  = 3'd0,
    AMO_CLR  = 3'd1,
    AMO_EOR  = 3'd2,
    AMO_SET  = 3'd3,
    AMO_SMAX = 3'd4,
    AMO_SMIN = 3'd5,
    AMO_UMAX = 3'd6,
    AMO_UMIN = 3'd7
  } kh_amo_op_e;

  typedef enum logic [3:0] {
    RSP_LCRD_RETURN   = 4'd0,
    RSP_COMP_ACK      = 4'd1,
    RSP_SNP_RESP      = 4'd2,
    RSP_SNP_RESP_FWDED = 4'd3,
    RSP_RETRY_ACK     = 4'd4,
    RSP_COMP          = 4'd5,
    RSP_DBID_RESP     = 4'd6,
    RSP_COMP_DBID_RESP = 4'd7,
    RSP_PCRD_GRANT    = 4'd8,
    RSP_READ_RECEIPT  = 4'd9
  } kh_rsp_op_e;

  typedef enum logic [3:0] {
    SNP_LCRD_RETURN           = 4'd0,
    SNP_ONCE                  = 4'd1,
    SNP_CLEAN                 = 4'd2,
    SNP_SHARED                = 4'd3,
    SNP_NOT_SHARED_DIRTY      = 4'd4,
    SNP_UNIQUE                = 4'd5,
    SNP_CLEAN_SHARED          = 4'd6,
    SNP_CLEAN_INVALID         = 4'd7,
    SNP_MAKE_INVALID          = 4'd8,
    SNP_ONCE_FWD              = 4'd9,
    SNP_NOT_SHARED_DIRTY_FWD  = 4'd10,
    SNP_UNIQUE_FWD            = 4'd11
  } kh_snp_op_e;

  typedef enum logic [2:0] {
    DAT_LCRD_RETURN         = 3'd0,
    DAT_COMP_DATA           = 3'd1,
    DAT_SNP_RESP_DATA       = 3'd2,
    DAT_SNP_RESP_DATA_FWDED = 3'd3,
    DAT_CB_WR_DATA          = 3'd4,
    DAT_NCB_WR_DATA         = 3'd5
  } kh_dat_op_e;

  // ---------------------------------------------------------------------------
  // States and response fields
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    CS_I  = 2'd0,
    CS_SC = 2'd1,
    CS_UC = 2'd2,
    CS_UD = 2'd3
  } kh_cstate_e;

  typedef struct packed {
    logic       pass_dirty;
    kh_cstate_e state;
  } kh_resp_t;

  typedef enum logic [1:0] {
    ERR_OK    = 2'd0,
    ERR_EXOK  = 2'd1,
    ERR_DERR  = 2'd2,
    ERR_NDERR = 2'd3
  } kh_resp_err_e;

  typedef enum logic [1:0] {
    LINK_STOP       = 2'd0,
    LINK_ACTIVATE   = 2'd1,
    LINK_RUN        = 2'd2,
    LINK_DEACTIVATE = 2'd3
  } kh_link_state_e;

  // ---------------------------------------------------------------------------
  // Flits
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [QOS_W-1:0]    qos;
    kh_node_id_t         src_id;
    kh_txn_id_t          txn_id;
    kh_req_op_e          opcode;
    kh_amo_op_e          amo_op;
    kh_addr_t            addr;
    logic [2:0]          size;
    logic                snoopable;
    logic [3:0]          mem_attr;
    logic                exp_comp_ack;
    logic                allow_retry;
    logic [PCRD_W-1:0]   pcrd_type;
    logic                excl;
    logic [LPID_W-1:0]   lp_id;
    logic                order;
    logic [STREAM_W-1:0] stream_id;
    logic                endian;
  } kh_req_flit_t;

  typedef struct packed {
    kh_node_id_t       src_id;
    kh_node_id_t       tgt_id;
    kh_txn_id_t        txn_id;
    kh_rsp_op_e        opcode;
    kh_txn_id_t        dbid;
    kh_resp_t          resp;
    kh_cstate_e        fwd_state;
    kh_resp_err_e      resp_err;
    logic [PCRD_W-1:0] pcrd_type;
  } kh_rsp_flit_t;

  typedef struct packed {
    kh_node_id_t src_id;
    kh_txn_id_t  txn_id;
    kh_snp_op_e  opcode;
    kh_line_t    addr;
    kh_node_id_t fwd_nid;
    kh_txn_id_t  fwd_txn_id;
  } kh_snp_flit_t;

  typedef struct packed {
    kh_node_id_t         src_id;
    kh_node_id_t         tgt_id;
    kh_txn_id_t          txn_id;
    kh_dat_op_e          opcode;
    kh_node_id_t         home_nid;
    kh_txn_id_t          dbid;
    kh_resp_t            resp;
    kh_resp_err_e        resp_err;
    logic [BEAT_W-1:0]   data_id;
    logic [BE_W-1:0]     be;
    logic [DATA_W-1:0]   data;
    logic [POISON_W-1:0] poison;
  } kh_dat_flit_t;

  // ---------------------------------------------------------------------------
  // Configuration registers seen by the units
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                    enable;
    logic                    far_exec;
    logic [PA_W-1:AMO_GRAN_W] base;
    logic [PA_W-1:AMO_GRAN_W] mask;
  } kh_amo_region_t;

  // sf_ways: 0 is 16 ways, 1 is 8 ways, 2 is 4 ways, 3 acts as 0
  typedef struct packed {
    logic [QOS_W-1:0]                     qos_high_min;
    logic [TRK_W:0]                       high_reserve;
    logic [3:0]                           low_grant_period;
    logic [1:0]                           sf_ways;
    logic                                 sf_auto;
    logic                                 sf_off_select;
    logic [SF_OCC_W-1:0]                  sf_shrink8;
    logic [SF_OCC_W-1:0]                  sf_grow16;
    logic [SF_OCC_W-1:0]                  sf_shrink4;
    logic [SF_OCC_W-1:0]                  sf_grow8;
    kh_amo_region_t [NUM_AMO_REGIONS-1:0] amo_region;
  } kh_cfg_t;

  // Way thresholds at reset, scaled with the SF size
  localparam logic [SF_OCC_W-1:0] SF_SHRINK8_RESET = SF_OCC_W'(SF_ENTRIES / 4);
  localparam logic [SF_OCC_W-1:0] SF_GROW16_RESET  = SF_OCC_W'(SF_ENTRIES * 3 / 8);
  localparam logic [SF_OCC_W-1:0] SF_SHRINK4_RESET = SF_OCC_W'(SF_ENTRIES / 8);
  localparam logic [SF_OCC_W-1:0] SF_GROW8_RESET   = SF_OCC_W'(SF_ENTRIES * 3 / 16);

  localparam kh_cfg_t CFG_RESET = '{
    qos_high_min:     4'd8,
    high_reserve:     (TRK_W + 1)'(4),
    low_grant_period: 4'd4,
    sf_ways:          2'd0,
    sf_auto:          1'b0,
    sf_off_select:    1'b0,
    sf_shrink8:       SF_SHRINK8_RESET,
    sf_grow16:        SF_GROW16_RESET,
    sf_shrink4:       SF_SHRINK4_RESET,
    sf_grow8:         SF_GROW8_RESET,
    amo_region:       '0
  };

  // ---------------------------------------------------------------------------
  // Status seen by the register block
  // ---------------------------------------------------------------------------

  // Each code bit drives one macro power output of the top straight from its
  // flop, so the two bits are never set together
  typedef enum logic [1:0] {
    MACRO_ON        = 2'd0,
    MACRO_RETENTION = 2'd1,
    MACRO_OFF       = 2'd2
  } kh_macro_pwr_e;

  localparam int MACRO_PWR_RETAIN_BIT = 0;
  localparam int MACRO_PWR_OFF_BIT    = 1;

  typedef enum logic [1:0] {
    QSTATE_RUN      = 2'd0,
    QSTATE_STOPPING = 2'd1,
    QSTATE_QUIESCED = 2'd2,
    QSTATE_DENIED   = 2'd3
  } kh_qstate_e;

  typedef struct packed {
    logic [TRK_W:0]                       trk_used;
    logic [VB_W:0]                        vb_used;
    logic [DBUF_W:0]                      dbuf_used;
    logic [SF_OCC_W-1:0]                  sf_occupancy;
    logic [1:0]                           sf_ways;
    logic                                 sf_way_busy;
    logic                                 sf_ready;
    logic                                 sf_sweep_busy;
    kh_link_state_e [NUM_RN-1:0]          rn_rx_link;
    kh_link_state_e [NUM_RN-1:0]          rn_tx_link;
    kh_link_state_e [NUM_SNF-1:0]         sn_rx_link;
    kh_link_state_e [NUM_SNF-1:0]         sn_tx_link;
    kh_rnf_vec_t                          syscoack;
    kh_rnf_vec_t                          disconnecting;
    kh_rnf_vec_t                          snp_pending;
    kh_macro_pwr_e [SF_MACROS-1:0]        macro_pwr;
    kh_qstate_e                           qstate;
    logic [SF_BANKS-1:0][2:0]             damaged_used;
    logic [SF_BANKS-1:0]                  damaged_bank;
  } kh_status_t;

  // ---------------------------------------------------------------------------
  // Admission to tracker
  // ---------------------------------------------------------------------------

  // Ingress bits, formed as a REQ flit enters its buffer and stored with it
  typedef struct packed {
    logic legal;
    logic resend;
    logic high;
    logic lane1;
    logic pcrd_ok;
  } kh_req_tag_t;

  typedef struct packed {
    kh_req_flit_t    req;
    logic [RN_W-1:0] port;
    logic            high;
    logic            credited;
    logic            far_exec;
  } kh_alloc_t;

  // ---------------------------------------------------------------------------
  // Snoop filter
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    SF_OP_READ_SHARED = 3'd0,
    SF_OP_READ_UNIQUE = 3'd1,
    SF_OP_READ_ONCE   = 3'd2,
    SF_OP_MAKE_UNIQUE = 3'd3,
    SF_OP_CLEAR_OWN   = 3'd4,
    SF_OP_KEEP        = 3'd5,
    SF_OP_INVALIDATE  = 3'd6
  } kh_sf_op_e;

  // What a flow snoops, fixed by the request alone. The lookup result then
  // picks the case.
  typedef struct packed {
    logic        on_u;
    logic        on_s;
    logic        on_any;
    kh_snp_op_e  op_u;
    kh_snp_op_e  op_s;
    kh_snp_op_e  op_damaged;
    logic        fwd_u;
    kh_snp_op_e  op_fwd;
    logic        buf_u;
    kh_rnf_vec_t others;
  } kh_snp_plan_t;

  // Request fields that the snoop decision needs. The snoop filter carries
  // them unchanged from a lookup to its result, so the decision reads no
  // tracker state selected by context.
  typedef struct packed {
    kh_snp_plan_t    plan;
    logic [RN_W-1:0] fwd_port;
    kh_txn_id_t      fwd_txn_id;
  } kh_sf_carry_t;

  typedef struct packed {
    kh_ctx_t          ctx;
    kh_line_t         line;
    kh_sf_op_e        op;
    logic             req_is_rnf;
    logic [RNF_W-1:0] rnf;
    kh_sf_carry_t     carry;
  } kh_sf_lkup_t;

  // presence and uniq are the state before the update, masked by connection
  typedef struct packed {
    kh_ctx_t     ctx;
    logic        hit;
    kh_rnf_vec_t presence;
    logic        uniq;
    logic        damaged;
    logic        replay;
    logic        took_back;
    logic [VB_W-1:0] took_back_vb;
    kh_line_t     line;
    kh_sf_carry_t carry;
  } kh_sf_res_t;

  typedef struct packed {
    logic [VB_W-1:0] vb;
    kh_line_t        line;
    kh_rnf_vec_t     presence;
    logic            uniq;
  } kh_sf_victim_t;

  typedef struct packed {
    logic [SF_TAG_W-1:0] tag;
    kh_rnf_vec_t         presence;
    logic                uniq;
  } kh_sf_entry_t;

  typedef struct packed {
    logic [SF_ECC_W-1:0] ecc;
    kh_sf_entry_t        entry;
  } kh_sf_entry_ecc_t;

  // One macro row: four ways, in-row pseudo-LRU and its parity
  typedef struct packed {
    logic                                       plru_parity;
    logic [SF_PLRU_W-1:0]                       plru;
    kh_sf_entry_ecc_t [SF_WAYS_PER_MACRO-1:0]   way;
  } kh_sf_row_t;

  localparam int SF_ROW_BITS = $bits(kh_sf_row_t);

  // ---------------------------------------------------------------------------
  // Line buffer selectors
  // ---------------------------------------------------------------------------

  // A context owns up to three buffers. Every flow but an atomic uses only
  // the first. An atomic keeps InitialData, TxnData and NewData apart.
  typedef enum logic [1:0] {
    BUF_SEL_INITIAL = 2'd0,
    BUF_SEL_TXN     = 2'd1,
    BUF_SEL_NEW     = 2'd2
  } kh_buf_sel_e;

  // ---------------------------------------------------------------------------
  // Memory requester
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RD_SPEC = 2'd0,
    RD_DMT  = 2'd1,
    RD_BUF  = 2'd2
  } kh_rd_mode_e;

  typedef struct packed {
    kh_ctx_t         ctx;
    kh_line_t        line;
    kh_rd_mode_e     mode;
    logic [RN_W-1:0] port;
    kh_txn_id_t      txn_id;
    kh_resp_t        resp;
    kh_resp_err_e    resp_err;
  } kh_mem_rd_t;

  typedef enum logic [1:0] {
    DEC_CONFIRM = 2'd0,
    DEC_TO_BUF  = 2'd1,
    DEC_CANCEL  = 2'd2
  } kh_rd_dec_e;

  // resp_err is the worst snoop RespErr of the flow, carried on CompData
  typedef struct packed {
    kh_ctx_t      ctx;
    kh_rd_dec_e   action;
    kh_resp_t     resp;
    kh_resp_err_e resp_err;
  } kh_mem_dec_t;

  // A far atomic is sent as the request it arrived as, with its TxnData
  typedef struct packed {
    kh_ctx_t               ctx;
    kh_line_t              line;
    logic                  full;
    kh_buf_sel_e           sel;
    logic                  atomic;
    kh_req_op_e            opcode;
    kh_amo_op_e            amo_op;
    logic [2:0]            size;
    logic [LINE_OFS_W-1:0] offset;
    logic                  endian;
    logic [RN_W-1:0]       port;
    kh_txn_id_t            txn_id;
  } kh_mem_wr_t;

  // MEM_EVT_AMO_DATA: a far atomic's CompData has been sent to its requester
  typedef enum logic [1:0] {
    MEM_EVT_RD_DONE    = 2'd0,
    MEM_EVT_RD_DROPPED = 2'd1,
    MEM_EVT_WR_COMP    = 2'd2,
    MEM_EVT_AMO_DATA   = 2'd3
  } kh_mem_evt_e;

  typedef struct packed {
    kh_ctx_t      ctx;
    kh_mem_evt_e  kind;
    kh_resp_err_e resp_err;
  } kh_mem_evt_t;

  // Beats in each RN port's egress FIFO of one SN-F port's memory data
  localparam int DMT_DEPTH = BEATS;
  localparam int DMT_CNT_W = $clog2(DMT_DEPTH + 1);

  typedef logic [NUM_RN-1:0][DMT_CNT_W-1:0] kh_dmt_count_t;

  // Beats in each RN port's egress FIFO of forwarded data
  localparam int FWD_DEPTH = 2 * BEATS;
  localparam int FWD_CNT_W = $clog2(FWD_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Line buffers
  // ---------------------------------------------------------------------------

  // CopyBacks and back-invalidations may take the reserve. A flow that can
  // send line-buffer data to its requester sets send, and its grant sets
  // aside BEATS of that requester's DAT credits for the data.
  typedef struct packed {
    kh_ctx_t         ctx;
    logic [1:0]      count;
    logic            use_reserve;
    logic            send;
    logic [RN_W-1:0] port;
  } kh_buf_alloc_t;

  // Reserved DAT credits handed back unused at a free, per RN port
  localparam int CRD_BACK_W = $clog2(BEATS + 1);

  typedef logic [NUM_RN-1:0][CRD_BACK_W-1:0] kh_crd_back_t;

  typedef struct packed {
    kh_ctx_t         ctx;
    kh_buf_sel_e     sel;
    logic [RN_W-1:0] port;
    kh_txn_id_t      txn_id;
    kh_resp_t        resp;
    kh_resp_err_e    resp_err;
  } kh_buf_send_t;

  typedef struct packed {
    kh_ctx_t     ctx;
    kh_buf_sel_e sel;
    kh_txn_id_t  dbid;
  } kh_buf_sn_rd_t;

  // One beat of a buffer, as read or written by the atomic unit
  typedef struct packed {
    kh_ctx_t           ctx;
    kh_buf_sel_e       sel;
    logic [BEAT_W-1:0] beat;
  } kh_buf_ref_t;

  typedef struct packed {
    logic [DATA_W-1:0]   data;
    logic [POISON_W-1:0] poison;
  } kh_buf_beat_t;

  typedef enum logic {
    SENT_TO_RN = 1'b0,
    SENT_TO_SN = 1'b1
  } kh_sent_dest_e;

  typedef struct packed {
    kh_ctx_t       ctx;
    kh_sent_dest_e dest;
  } kh_sent_evt_t;

  typedef struct packed {
    kh_ctx_t           ctx;
    logic [RN_W-1:0]   port;
    kh_dat_op_e        opcode;
    kh_resp_t          resp;
    kh_resp_err_e      resp_err;
    logic [BEAT_W-1:0] data_id;
  } kh_dat_evt_t;

  // ---------------------------------------------------------------------------
  // Snoops
  // ---------------------------------------------------------------------------

  typedef struct packed {
    kh_ctx_t         ctx;
    kh_line_t        line;
    kh_snp_op_e      opcode;
    kh_rnf_vec_t     targets;
    logic [RN_W-1:0] fwd_port;
    kh_txn_id_t      fwd_txn_id;
  } kh_snp_req_t;

  typedef struct packed {
    kh_ctx_t      ctx;
    logic         got_data;
    logic         pass_dirty;
    logic         kept_copy;
    logic         fwded;
    kh_resp_err_e resp_err;
  } kh_snp_done_t;

  // ---------------------------------------------------------------------------
  // Atomics
  // ---------------------------------------------------------------------------

  // Sent once InitialData and TxnData are both in their buffers
  typedef struct packed {
    kh_ctx_t               ctx;
    kh_req_op_e            opcode;
    kh_amo_op_e            amo_op;
    logic [2:0]            size;
    logic [LINE_OFS_W-1:0] offset;
    logic                  endian;
  } kh_amo_req_t;

  // ---------------------------------------------------------------------------
  // Exclusive monitor
  // ---------------------------------------------------------------------------

  // One monitor per RN-F port and logical processor, indexed {port, lp_id}
  localparam int NUM_EXCL_MON = NUM_RNF * (1 << LPID_W);
  localparam int EXCL_MON_W   = RNF_W + LPID_W;

  typedef enum logic [1:0] {
    EXCL_SET   = 2'd0,
    EXCL_STORE = 2'd1,
    EXCL_CLEAR = 2'd2
  } kh_excl_op_e;

  typedef struct packed {
    kh_ctx_t               ctx;
    kh_excl_op_e           op;
    logic [EXCL_MON_W-1:0] monitor;
    kh_line_t              line;
  } kh_excl_req_t;

  typedef struct packed {
    kh_ctx_t ctx;
    logic    pass;
  } kh_excl_done_t;

  // ---------------------------------------------------------------------------
  // Power: sweeps and way control
  // ---------------------------------------------------------------------------

  // SWEEP_NODES clears the presence bits of nodes. SWEEP_EVICT pushes every
  // valid entry of the macros through the victim buffer. SWEEP_CLEAR writes
  // the macros' rows to zero.
  typedef enum logic [1:0] {
    SWEEP_NODES = 2'd0,
    SWEEP_EVICT = 2'd1,
    SWEEP_CLEAR = 2'd2
  } kh_sweep_kind_e;

  typedef struct packed {
    kh_sweep_kind_e       kind;
    kh_rnf_vec_t          nodes;
    logic [SF_MACROS-1:0] macros;
  } kh_sweep_req_t;

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    EVT_ERR_SF_CORRECTED   = 4'd0,
    EVT_ERR_SF_UNCORRECTED = 4'd1,
    EVT_ERR_NO_CREDIT      = 4'd2,
    EVT_ERR_SRC_ID         = 4'd3,
    EVT_ERR_BAD_REQ        = 4'd4,
    EVT_ERR_NO_PCRD        = 4'd5,
    EVT_ERR_NO_COMP_ACK    = 4'd6,
    EVT_ERR_STRAY_RSP      = 4'd7,
    EVT_ERR_STRAY_DAT      = 4'd8,
    EVT_ERR_SN_RESP        = 4'd9
  } kh_err_kind_e;

  localparam int ERR_KINDS = 10;
  localparam int ERR_CNT_W = 8;

  // One event stands for count errors of its kind, merged in the unit while
  // the report waited. Port and address are those of the earliest.
  typedef struct packed {
    logic [ERR_CNT_W-1:0] count;
    kh_err_kind_e         kind;
    logic [RN_W:0]        port;
    kh_addr_t             addr;
  } kh_err_evt_t;

  // ---------------------------------------------------------------------------
  // Request classification
  // ---------------------------------------------------------------------------

  function automatic logic kh_is_lane1(input kh_req_op_e op);
    return op inside {REQ_EVICT, REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL,
                      REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
  endfunction

  function automatic logic kh_needs_comp_ack(input kh_req_op_e op);
    return op inside {REQ_READ_CLEAN, REQ_READ_SHARED, REQ_READ_NOT_SHARED_DIRTY,
                      REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
  endfunction

  function automatic logic kh_is_fwd_snoop(input kh_snp_op_e op);
    return op inside {SNP_ONCE_FWD, SNP_NOT_SHARED_DIRTY_FWD, SNP_UNIQUE_FWD};
  endfunction

  function automatic logic kh_is_atomic(input kh_req_op_e op);
    return op inside {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP,
                      REQ_ATOMIC_COMPARE};
  endfunction

  // Every atomic but AtomicStore returns data to its requester
  function automatic logic kh_amo_returns_data(input kh_req_op_e op);
    return op inside {REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
  endfunction

  // A far atomic whose CompData comes back through the SN-F's read data
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic kh_mem_wr_amo_data(input kh_mem_wr_t wr);
    return wr.atomic && kh_amo_returns_data(wr.opcode);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic kh_is_write(input kh_req_op_e op);
    return op inside {REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_NO_SNP_FULL,
                      REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL};
  endfunction

  // Opcode, size, alignment and snoopable against the port type
  function automatic logic kh_req_legal(input kh_req_op_e opcode, input logic [2:0] size,
                                        input logic [LINE_OFS_W-1:0] offset, input logic snoopable,
                                        input logic is_rnf);
    logic                  full_line;
    logic                  partial;
    logic                  rni_op;
    logic                  no_snoop;
    logic                  size_ok;
    logic                  atomic;
    logic                  atomic_ok;
    logic [LINE_OFS_W-1:0] offset_mask;
    logic [LINE_OFS_W-1:0] half_mask;

    full_line = opcode inside {REQ_READ_CLEAN, REQ_READ_SHARED, REQ_READ_NOT_SHARED_DIRTY,
                                   REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE,
                                   REQ_EVICT, REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL,
                                   REQ_WRITE_NO_SNP_FULL, REQ_WRITE_UNIQUE_FULL,
                                   REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID};
    partial   = opcode inside {REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_WRITE_NO_SNP_PTL,
                                   REQ_WRITE_UNIQUE_PTL};
    rni_op    = opcode inside {REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_WRITE_NO_SNP_FULL,
                                   REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_FULL,
                                   REQ_WRITE_UNIQUE_PTL, REQ_CLEAN_SHARED, REQ_CLEAN_INVALID,
                                   REQ_MAKE_INVALID, REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD,
                                   REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
    no_snoop = opcode inside {REQ_READ_NO_SNP, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL};

    offset_mask = ~({LINE_OFS_W{1'b1}} << size);

    // Atomics: a compare is aligned to its half window
    atomic = kh_is_atomic(opcode);
    half_mask = offset_mask >> 1;
    unique case (opcode)
      REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD:
      atomic_ok = (size <= 3'd3) && ((offset & offset_mask) == '0);
      REQ_ATOMIC_SWAP: atomic_ok = (size <= 3'd5) && ((offset & offset_mask) == '0);
      REQ_ATOMIC_COMPARE:
      atomic_ok = (size >= 3'd1) && (size <= 3'd5) && ((offset & half_mask) == '0);
      default: atomic_ok = 1'b0;
    endcase

    if (atomic) begin
      size_ok = atomic_ok;
    end else if (full_line) begin
      size_ok = (size == 3'd6) && (offset == '0);
    end else begin
      size_ok = (size <= 3'd6) && ((offset & offset_mask) == '0);
    end

    return (full_line || partial || atomic) && (is_rnf || rni_op) && (snoopable == !no_snoop) &&
           size_ok;
  endfunction

  function automatic kh_sf_op_e kh_sf_op(input kh_req_op_e op);
    unique case (op)
      REQ_READ_CLEAN,
      REQ_READ_SHARED,
      REQ_READ_NOT_SHARED_DIRTY: return SF_OP_READ_SHARED;
      REQ_READ_UNIQUE:           return SF_OP_READ_UNIQUE;
      REQ_READ_ONCE:             return SF_OP_READ_ONCE;
      REQ_CLEAN_UNIQUE,
      REQ_MAKE_UNIQUE:           return SF_OP_MAKE_UNIQUE;
      REQ_EVICT,
      REQ_WRITE_BACK_FULL:       return SF_OP_CLEAR_OWN;
      REQ_WRITE_CLEAN_FULL,
      REQ_CLEAN_SHARED:          return SF_OP_KEEP;
      default:                   return SF_OP_INVALIDATE;
    endcase
  endfunction

  // Each helper below uses only its own field of the line address
  /* verilator lint_off UNUSEDSIGNAL */

  // SN-F port of a line
  function automatic logic [SNF_W-1:0] kh_sn_port(input kh_line_t line);
    return SNF_W'(line[0] ^ line[8]);
  endfunction

  function automatic logic [SF_BANK_W-1:0] kh_sf_bank(input kh_line_t line);
    return line[SF_BANK_W-1:0];
  endfunction

  function automatic logic [SF_ROW_W-1:0] kh_sf_row(input kh_line_t line);
    return line[SF_BANK_W+:SF_ROW_W];
  endfunction

  function automatic logic [SF_TAG_W-1:0] kh_sf_tag(input kh_line_t line);
    return line[LINE_ADDR_W-1-:SF_TAG_W];
  endfunction

  // Far when the lowest enabled region that matches says so
  function automatic logic kh_amo_is_far(input kh_amo_region_t [NUM_AMO_REGIONS-1:0] region,
                                         input kh_addr_t addr);
    for (int r = 0; r < NUM_AMO_REGIONS; r++) begin
      if (region[r].enable &&
          (((addr[PA_W-1:AMO_GRAN_W] ^ region[r].base) & region[r].mask) == '0)) begin
        return region[r].far_exec;
      end
    end
    return 1'b0;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Worse of two RespErr values (NDERR over DERR over EXOK over OK)
  function automatic kh_resp_err_e kh_worst_err(input kh_resp_err_e a, input kh_resp_err_e b);
    return (a > b) ? a : b;
  endfunction

  function automatic kh_node_id_t kh_sn_node(input logic [SNF_W-1:0] sn);
    return NODE_SN_BASE + kh_node_id_t'(sn);
  endfunction

endpackage
