// =============================================================================
// kh_regs.sv  APB configuration, status, error log and counters
// =============================================================================

module kh_regs
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // protection is not checked
    input  logic [ 2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,

    output kh_cfg_t    o_cfg,
    input  kh_status_t i_status,

    input logic        [NUM_ERR_SRC-1:0] i_err_valid,
    input kh_err_evt_t [NUM_ERR_SRC-1:0] i_err,

    input logic [                   1:0] i_evt_req,
    input logic [            NUM_RN-1:0] i_evt_retry,
    input logic [           NUM_RNF-1:0] i_evt_snp,
    input logic [SF_BANKS*SF_MACROS-1:0] i_evt_sf_ce,
    input logic                          i_evt_way_change,
    input logic                          i_evt_sn_err,
    input logic [           NUM_CTX-1:0] i_evt_cg_trk,
    input logic [          NUM_DBUF-1:0] i_evt_cg_buf,
    input logic [       NUM_PIPE_CG-1:0] i_evt_cg_pipe,

    output logic o_irq,
    output logic o_cg_en
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  typedef logic [11:0] offset_t;
  typedef logic [31:0] word_t;

  localparam offset_t OFS_ID = 12'h000;
  localparam offset_t OFS_QOS_CTRL = 12'h004;
  localparam offset_t OFS_SF_WAY_CTRL = 12'h008;
  localparam offset_t OFS_SF_WAY_THR8 = 12'h00C;
  localparam offset_t OFS_SF_WAY_THR4 = 12'h010;
  localparam offset_t OFS_AMO_BASE = 12'h040;
  localparam offset_t OFS_AMO_END = 12'h080;
  localparam offset_t OFS_OCC_STATUS = 12'h100;
  localparam offset_t OFS_SF_STATUS = 12'h104;
  localparam offset_t OFS_RN_RX_LINK = 12'h108;
  localparam offset_t OFS_RN_TX_LINK = 12'h10C;
  localparam offset_t OFS_SN_LINK = 12'h110;
  localparam offset_t OFS_COH_STATUS = 12'h114;
  localparam offset_t OFS_PWR_STATUS = 12'h118;
  localparam offset_t OFS_SF_DAMAGED = 12'h11C;
  localparam offset_t OFS_ERR_FIRST = 12'h200;
  localparam offset_t OFS_ERR_ADDR_LO = 12'h204;
  localparam offset_t OFS_ERR_ADDR_HI = 12'h208;
  localparam offset_t OFS_ERR_COUNT = 12'h240;
  localparam offset_t OFS_CNT_CTRL = 12'h300;
  localparam offset_t OFS_CNT_FIRST = 12'h304;
  localparam offset_t OFS_IRQ_STATUS = 12'h400;
  localparam offset_t OFS_IRQ_ENABLE = 12'h404;

  localparam int NUM_CNT = 9;
  localparam int IRQ_W = 5;
  localparam int AMO_WORDS = 4;

  // Writable bits of the RW registers
  localparam word_t MASK_QOS_CTRL = 32'h000F_7F0F;
  localparam word_t MASK_SF_WAY_CTRL = 32'h0000_0113;
  localparam word_t MASK_AMO_LO = 32'hFFFF_F000;
  localparam word_t MASK_AMO_BASE_HI = 32'hC000_0FFF;
  localparam word_t MASK_AMO_MASK_HI = 32'h0000_0FFF;

  localparam word_t RESET_QOS_CTRL = 32'h0004_0408;
  localparam word_t RESET_THR8 = {SF_GROW16_RESET, SF_SHRINK8_RESET};
  localparam word_t RESET_THR4 = {SF_GROW8_RESET, SF_SHRINK4_RESET};
  localparam word_t RESET_IRQ_ENABLE = 32'h0000_000A;

  localparam word_t ID_VALUE = {
    4'(NUM_RNI), 4'(NUM_RNF), 8'($clog2(SF_ENTRIES)), 8'(NUM_DBUF), 8'(NUM_TRK)
  };

  // Word of the AMO registers: base low, base high, mask low, mask high
  localparam int AMO_BASE_LO = 0;
  localparam int AMO_BASE_HI = 1;
  localparam int AMO_MASK_LO = 2;
  localparam int AMO_MASK_HI = 3;

  // Interrupt causes
  localparam int IRQ_SF_CORR = 0;
  localparam int IRQ_SF_UNCORR = 1;
  localparam int IRQ_PROTOCOL = 2;
  localparam int IRQ_SN_RESP_ERR = 3;
  localparam int IRQ_WAY_DONE = 4;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic                                              ready_r;
  word_t                                             qos_ctrl_r;
  word_t                                             way_ctrl_r;
  word_t                                             thr8_r;
  word_t                                             thr4_r;
  word_t        [NUM_AMO_REGIONS-1:0][AMO_WORDS-1:0] amo_r;
  logic                                              cnt_enable_r;
  logic         [          IRQ_W-1:0]                irq_status_r;
  logic         [          IRQ_W-1:0]                irq_enable_r;
  logic                                              way_change_r;
  logic                                              sn_err_r;
  kh_status_t                                        status_r;

  word_t                                             qos_ctrl_nxt;
  word_t                                             way_ctrl_nxt;
  logic         [          IRQ_W-1:0]                irq_status_nxt;
  logic         [          IRQ_W-1:0]                irq_enable_nxt;
  logic         [          IRQ_W-1:0]                irq_set;

  logic                                              psel_r;
  logic                                              apb_en;
  logic                                              apb_gclk;
  logic                                              status_en;
  logic                                              status_gclk;

  logic                                              first_valid;
  kh_err_kind_e                                      first_kind;
  logic         [             RN_W:0]                first_port;
  kh_addr_t                                          first_addr;
  logic         [      ERR_KINDS-1:0][         31:0] err_count;
  logic         [      ERR_KINDS-1:0]                err_seen;
  logic         [        NUM_CNT-1:0][         31:0] cnt;

  // ---------------------------------------------------------------------------
  // Address decode and read data
  // ---------------------------------------------------------------------------

  offset_t                                           addr;
  logic                                              aligned;
  logic                                              is_amo;
  logic                                              is_err_count;
  logic                                              is_counter;
  logic         [                1:0]                amo_region;
  logic         [                1:0]                amo_word;
  logic         [                3:0]                err_kind;
  logic         [                3:0]                cnt_index;
  logic                                              mapped;
  word_t                                             rd_word;

  assign addr = {i_paddr[11:2], 2'b00};
  assign aligned = (i_paddr[1:0] == 2'b00);
  assign amo_region = addr[5:4];
  assign amo_word = addr[3:2];
  assign err_kind = addr[5:2];
  assign cnt_index = addr[5:2] - 4'd1;
  assign is_amo = (addr >= OFS_AMO_BASE) && (addr < OFS_AMO_END);
  assign is_err_count = (addr >= OFS_ERR_COUNT) &&
                        (addr < OFS_ERR_COUNT + offset_t'(4 * ERR_KINDS));
  assign is_counter = (addr >= OFS_CNT_FIRST) && (addr < OFS_CNT_FIRST + offset_t'(4 * NUM_CNT));

  word_t occ_word;
  word_t sf_word;
  word_t damaged_word;

  always_comb begin
    occ_word        = '0;
    occ_word[7:0]   = 8'(status_r.trk_used);
    occ_word[12:8]  = 5'(status_r.vb_used);
    occ_word[21:16] = 6'(status_r.dbuf_used);

    sf_word         = '0;
    sf_word[15:0]   = status_r.sf_occupancy;
    sf_word[17:16]  = status_r.sf_ways;
    sf_word[18]     = status_r.sf_way_busy;
    sf_word[19]     = status_r.sf_ready;
    sf_word[20]     = status_r.sf_sweep_busy;

    damaged_word    = '0;
    for (int b = 0; b < SF_BANKS; b++) begin
      damaged_word[4*b+:3] = status_r.damaged_used[b];
      damaged_word[4*b+3]  = status_r.damaged_bank[b];
    end
  end

  always_comb begin
    mapped  = 1'b1;
    rd_word = '0;
    if (is_amo) begin
      rd_word = amo_r[amo_region][amo_word];
    end else if (is_err_count) begin
      for (int k = 0; k < ERR_KINDS; k++) begin
        if (err_kind == 4'(k)) rd_word = err_count[k];
      end
    end else if (is_counter) begin
      for (int c = 0; c < NUM_CNT; c++) begin
        if (cnt_index == 4'(c)) rd_word = cnt[c];
      end
    end else begin
      unique case (addr)
        OFS_ID: rd_word = ID_VALUE;
        OFS_QOS_CTRL: rd_word = qos_ctrl_r;
        OFS_SF_WAY_CTRL: rd_word = way_ctrl_r;
        OFS_SF_WAY_THR8: rd_word = thr8_r;
        OFS_SF_WAY_THR4: rd_word = thr4_r;
        OFS_OCC_STATUS: rd_word = occ_word;
        OFS_SF_STATUS: rd_word = sf_word;
        OFS_RN_RX_LINK: rd_word = 32'(status_r.rn_rx_link);
        OFS_RN_TX_LINK: rd_word = 32'(status_r.rn_tx_link);
        OFS_SN_LINK: rd_word = 32'({status_r.sn_tx_link, status_r.sn_rx_link});
        OFS_COH_STATUS:
        rd_word = 32'({status_r.snp_pending, status_r.disconnecting, status_r.syscoack});
        OFS_PWR_STATUS: rd_word = 32'({status_r.qstate, status_r.macro_pwr});
        OFS_SF_DAMAGED: rd_word = damaged_word;
        OFS_ERR_FIRST: rd_word = {first_valid, 22'b0, first_port, first_kind};
        OFS_ERR_ADDR_LO: rd_word = first_addr[31:0];
        OFS_ERR_ADDR_HI: rd_word = 32'(first_addr[PA_W-1:32]);
        OFS_CNT_CTRL: rd_word = 32'(cnt_enable_r);
        OFS_IRQ_STATUS: rd_word = 32'(irq_status_r);
        OFS_IRQ_ENABLE: rd_word = 32'(irq_enable_r);
        default: mapped = 1'b0;
      endcase
    end
    if (!aligned) begin
      mapped  = 1'b0;
      rd_word = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // APB transfer
  // ---------------------------------------------------------------------------

  // Read data and the error flag are taken in the setup phase and presented
  // in the access phase, so no wait state is needed. PREADY is only looked at
  // in the access phase and is held high whenever the block is out of reset.
  logic  access;
  word_t strb_mask;
  word_t prdata_r;
  logic  pslverr_r;

  assign access    = i_psel && i_penable && ready_r;
  assign strb_mask = {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};

  always_ff @(posedge apb_gclk) begin
    if (!i_rst_n) begin
      ready_r   <= 1'b0;
      psel_r    <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
      psel_r  <= i_psel;
      if (!i_psel) begin
        prdata_r  <= '0;
        pslverr_r <= 1'b0;
      end else if (!access) begin
        prdata_r  <= i_pwrite ? '0 : rd_word;
        pslverr_r <= !mapped;
      end
    end
  end

  assign o_pready  = ready_r;
  assign o_prdata  = prdata_r;
  assign o_pslverr = pslverr_r;

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------

  function automatic word_t merge(input word_t old, input word_t data, input word_t mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Write selects
  // The register of a write is decoded in the setup phase, or in an access
  // phase that waits, and held in a flop for the access phase. APB holds the
  // address and direction until the access ends, so the port address reaches
  // no write clear or load.
  logic                                              setup;
  logic                                              sel_qos_ctrl_r;
  logic                                              sel_way_ctrl_r;
  logic                                              sel_thr8_r;
  logic                                              sel_thr4_r;
  logic                                              sel_err_first_r;
  logic                                              sel_cnt_ctrl_r;
  logic                                              sel_irq_status_r;
  logic                                              sel_irq_enable_r;
  logic         [      ERR_KINDS-1:0]                sel_err_count_r;
  logic         [NUM_AMO_REGIONS-1:0][AMO_WORDS-1:0] sel_amo_r;

  logic                                              wr_sel;
  logic         [      ERR_KINDS-1:0]                err_count_sel;
  logic         [NUM_AMO_REGIONS-1:0][AMO_WORDS-1:0] amo_sel;

  assign setup  = i_psel && !access;
  assign wr_sel = setup && i_pwrite && mapped;

  always_comb begin
    for (int k = 0; k < ERR_KINDS; k++) err_count_sel[k] = is_err_count && (err_kind == 4'(k));
    for (int r = 0; r < NUM_AMO_REGIONS; r++) begin
      for (int w = 0; w < AMO_WORDS; w++) begin
        amo_sel[r][w] = is_amo && (amo_region == 2'(r)) && (amo_word == 2'(w));
      end
    end
  end

  always_ff @(posedge apb_gclk) begin
    if (!i_rst_n) begin
      sel_qos_ctrl_r   <= 1'b0;
      sel_way_ctrl_r   <= 1'b0;
      sel_thr8_r       <= 1'b0;
      sel_thr4_r       <= 1'b0;
      sel_err_first_r  <= 1'b0;
      sel_cnt_ctrl_r   <= 1'b0;
      sel_irq_status_r <= 1'b0;
      sel_irq_enable_r <= 1'b0;
      sel_err_count_r  <= '0;
      sel_amo_r        <= '0;
    end else begin
      sel_qos_ctrl_r   <= wr_sel && (addr == OFS_QOS_CTRL);
      sel_way_ctrl_r   <= wr_sel && (addr == OFS_SF_WAY_CTRL);
      sel_thr8_r       <= wr_sel && (addr == OFS_SF_WAY_THR8);
      sel_thr4_r       <= wr_sel && (addr == OFS_SF_WAY_THR4);
      sel_err_first_r  <= wr_sel && (addr == OFS_ERR_FIRST);
      sel_cnt_ctrl_r   <= wr_sel && (addr == OFS_CNT_CTRL);
      sel_irq_status_r <= wr_sel && (addr == OFS_IRQ_STATUS);
      sel_irq_enable_r <= wr_sel && (addr == OFS_IRQ_ENABLE);
      sel_err_count_r  <= wr_sel ? err_count_sel : '0;
      sel_amo_r        <= wr_sel ? amo_sel : '0;
    end
  end

  // Access phase writes
  logic                 wr_qos_ctrl;
  logic                 wr_way_ctrl;
  logic                 wr_thr8;
  logic                 wr_thr4;
  logic                 wr_cnt_ctrl;
  logic                 wr_irq_enable;
  logic                 wr_first_clear;
  logic [ERR_KINDS-1:0] wr_count_clear;
  logic                 wr_cnt_clear;
  logic [    IRQ_W-1:0] wr_irq_clear;

  assign wr_qos_ctrl    = access && sel_qos_ctrl_r;
  assign wr_way_ctrl    = access && sel_way_ctrl_r;
  assign wr_thr8        = access && sel_thr8_r;
  assign wr_thr4        = access && sel_thr4_r;
  assign wr_cnt_ctrl    = access && sel_cnt_ctrl_r && i_pstrb[0];
  assign wr_irq_enable  = access && sel_irq_enable_r && i_pstrb[0];
  assign wr_first_clear = access && sel_err_first_r && i_pstrb[3] && i_pwdata[31];
  assign wr_cnt_clear   = wr_cnt_ctrl && i_pwdata[1];
  assign wr_irq_clear   = (access && sel_irq_status_r && i_pstrb[0]) ? i_pwdata[IRQ_W-1:0] : '0;
  assign wr_count_clear = (access && (i_pstrb != '0)) ? sel_err_count_r : '0;

  // Read-only bits are held at zero
  always_comb begin
    qos_ctrl_nxt = qos_ctrl_r & MASK_QOS_CTRL;
    way_ctrl_nxt = way_ctrl_r & MASK_SF_WAY_CTRL;
    if (wr_qos_ctrl) qos_ctrl_nxt = merge(qos_ctrl_nxt, i_pwdata, strb_mask & MASK_QOS_CTRL);
    if (wr_way_ctrl) way_ctrl_nxt = merge(way_ctrl_nxt, i_pwdata, strb_mask & MASK_SF_WAY_CTRL);
  end

  always_comb begin
    irq_enable_nxt = irq_enable_r;
    if (wr_irq_enable) irq_enable_nxt = i_pwdata[IRQ_W-1:0];
  end

  always_ff @(posedge apb_gclk) begin
    if (!i_rst_n) begin
      qos_ctrl_r   <= RESET_QOS_CTRL;
      way_ctrl_r   <= '0;
      thr8_r       <= RESET_THR8;
      thr4_r       <= RESET_THR4;
      amo_r        <= '0;
      cnt_enable_r <= 1'b1;
      irq_enable_r <= IRQ_W'(RESET_IRQ_ENABLE);
    end else begin
      qos_ctrl_r <= qos_ctrl_nxt;
      way_ctrl_r <= way_ctrl_nxt;
      if (wr_thr8) thr8_r <= merge(thr8_r, i_pwdata, strb_mask);
      if (wr_thr4) thr4_r <= merge(thr4_r, i_pwdata, strb_mask);
      for (int r = 0; r < NUM_AMO_REGIONS; r++) begin
        if (access && sel_amo_r[r][AMO_BASE_LO]) begin
          amo_r[r][AMO_BASE_LO] <= merge(amo_r[r][AMO_BASE_LO], i_pwdata, strb_mask & MASK_AMO_LO);
        end
        if (access && sel_amo_r[r][AMO_BASE_HI]) begin
          amo_r[r][AMO_BASE_HI] <= merge(
              amo_r[r][AMO_BASE_HI], i_pwdata, strb_mask & MASK_AMO_BASE_HI
          );
        end
        if (access && sel_amo_r[r][AMO_MASK_LO]) begin
          amo_r[r][AMO_MASK_LO] <= merge(amo_r[r][AMO_MASK_LO], i_pwdata, strb_mask & MASK_AMO_LO);
        end
        if (access && sel_amo_r[r][AMO_MASK_HI]) begin
          amo_r[r][AMO_MASK_HI] <= merge(
              amo_r[r][AMO_MASK_HI], i_pwdata, strb_mask & MASK_AMO_MASK_HI
          );
        end
      end
      if (wr_cnt_ctrl) cnt_enable_r <= i_pwdata[0];
      irq_enable_r <= irq_enable_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration out
  // ---------------------------------------------------------------------------

  // Clamped values are registered beside the raw fields, so a write reaches
  // the units in the next cycle from a flop
  logic [TRK_W:0] high_reserve_r;
  logic [    3:0] low_period_r;
  logic [    1:0] sf_ways_r;

  function automatic logic [TRK_W:0] clamp_reserve(input logic [6:0] reserve);
    return (reserve > 7'(NUM_TRK - 1)) ? (TRK_W + 1)'(NUM_TRK - 1) : (TRK_W + 1)'(reserve);
  endfunction

  always_ff @(posedge apb_gclk) begin
    if (!i_rst_n) begin
      high_reserve_r <= clamp_reserve(RESET_QOS_CTRL[14:8]);
      low_period_r   <= RESET_QOS_CTRL[19:16];
      sf_ways_r      <= '0;
    end else begin
      high_reserve_r <= clamp_reserve(qos_ctrl_nxt[14:8]);
      low_period_r   <= (qos_ctrl_nxt[19:16] == '0) ? 4'd1 : qos_ctrl_nxt[19:16];
      sf_ways_r      <= (way_ctrl_nxt[1:0] == 2'd3) ? 2'd0 : way_ctrl_nxt[1:0];
    end
  end

  always_comb begin
    o_cfg                  = CFG_RESET;
    o_cfg.qos_high_min     = qos_ctrl_r[3:0];
    o_cfg.high_reserve     = high_reserve_r;
    o_cfg.low_grant_period = low_period_r;
    o_cfg.sf_ways          = sf_ways_r;
    o_cfg.sf_auto          = way_ctrl_r[4];
    o_cfg.sf_off_select    = way_ctrl_r[8];
    o_cfg.sf_shrink8       = thr8_r[15:0];
    o_cfg.sf_grow16        = thr8_r[31:16];
    o_cfg.sf_shrink4       = thr4_r[15:0];
    o_cfg.sf_grow8         = thr4_r[31:16];
    for (int r = 0; r < NUM_AMO_REGIONS; r++) begin
      o_cfg.amo_region[r].enable   = amo_r[r][AMO_BASE_HI][31];
      o_cfg.amo_region[r].far_exec = amo_r[r][AMO_BASE_HI][30];
      o_cfg.amo_region[r].base     = {amo_r[r][AMO_BASE_HI][11:0], amo_r[r][AMO_BASE_LO][31:12]};
      o_cfg.amo_region[r].mask     = {amo_r[r][AMO_MASK_HI][11:0], amo_r[r][AMO_MASK_LO][31:12]};
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  // A read returns the status of the cycle before its setup phase, which no
  // APB signal announces, so the status gate opens on any change of a field
  assign status_en = (i_status != status_r);

  kh_clkgate u_status_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (status_en),
      .i_test_en(1'b0),
      .o_gclk   (status_gclk)
  );

  always_ff @(posedge status_gclk) begin
    if (!i_rst_n) status_r <= '0;
    else status_r <= i_status;
  end

  always_ff @(posedge apb_gclk) begin
    if (!i_rst_n) begin
      way_change_r <= 1'b0;
      sn_err_r     <= 1'b0;
    end else begin
      way_change_r <= i_evt_way_change;
      sn_err_r     <= i_evt_sn_err;
    end
  end

  // ---------------------------------------------------------------------------
  // APB gate
  // ---------------------------------------------------------------------------

  // Opens for the select and the cycle after it, in which the read data
  // returns to zero, for the first cycle out of reset, which raises PREADY,
  // and for the interrupt causes and their event samples
  assign apb_en = i_psel || psel_r || !ready_r || i_evt_way_change || i_evt_sn_err ||
                  (irq_set != '0);

  kh_clkgate u_apb_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (apb_en),
      .i_test_en(1'b0),
      .o_gclk   (apb_gclk)
  );

  // ---------------------------------------------------------------------------
  // Register gate
  // ---------------------------------------------------------------------------

  // The error log and the event counters behind the sampling flops are gated.
  // The gate opens while sampled events are on their way to the counts, and
  // in the access phase of a write that may clear them, decoded from the
  // address in the setup phase or in an access phase that waits. Reads and
  // other writes leave it closed, so CNT_CG_PIPE, which counts this enable,
  // stays still while it is read.
  logic gclk;
  logic errlog_active;
  logic cnt_active;
  logic clear_wr_r;
  logic clear_addr;
  logic ctrl_wr_r;

  assign clear_addr = (addr == OFS_ERR_FIRST) || (addr == OFS_CNT_CTRL) || is_err_count;

  always_ff @(posedge apb_gclk) begin
    if (!i_rst_n) begin
      clear_wr_r <= 1'b0;
      ctrl_wr_r  <= 1'b0;
    end else begin
      clear_wr_r <= setup && i_pwrite && clear_addr;
      ctrl_wr_r  <= setup && i_pwrite && (addr == OFS_CNT_CTRL);
    end
  end

  assign o_cg_en = clear_wr_r || errlog_active || cnt_active;

  kh_clkgate u_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (o_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  kh_regs_errlog u_errlog (
      .i_clk        (i_clk),
      .i_gclk       (gclk),
      .i_cg_en      (o_cg_en),
      .i_rst_n      (i_rst_n),
      .o_active     (errlog_active),
      .i_err_valid  (i_err_valid),
      .i_err        (i_err),
      .i_first_clear(wr_first_clear),
      .i_count_clear(wr_count_clear),
      .o_first_valid(first_valid),
      .o_first_kind (first_kind),
      .o_first_port (first_port),
      .o_first_addr (first_addr),
      .o_count      (err_count),
      .o_seen       (err_seen)
  );

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------

  kh_regs_cnt u_cnt (
      .i_clk           (i_clk),
      .i_gclk          (gclk),
      .i_cg_en         (o_cg_en),
      .i_rst_n         (i_rst_n),
      .o_active        (cnt_active),
      .i_enable        (cnt_enable_r),
      .i_clear         (wr_cnt_clear),
      .i_ctrl_write    (ctrl_wr_r),
      .i_evt_req       (i_evt_req),
      .i_evt_retry     (i_evt_retry),
      .i_evt_snp       (i_evt_snp),
      .i_evt_sf_ce     (i_evt_sf_ce),
      .i_evt_way_change(i_evt_way_change),
      .i_evt_cg_trk    (i_evt_cg_trk),
      .i_evt_cg_buf    (i_evt_cg_buf),
      .i_evt_cg_pipe   (i_evt_cg_pipe),
      .o_count         (cnt)
  );

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------

  // A cause raised in the cycle of its clearing write stays set. The output
  // is registered from the next status and enable, so it changes with them
  // while the APB gate is open.
  always_comb begin
    irq_set                  = '0;
    irq_set[IRQ_SF_CORR]     = err_seen[EVT_ERR_SF_CORRECTED];
    irq_set[IRQ_SF_UNCORR]   = err_seen[EVT_ERR_SF_UNCORRECTED];
    irq_set[IRQ_PROTOCOL]    = (err_seen[EVT_ERR_STRAY_DAT:EVT_ERR_NO_CREDIT] != '0);
    irq_set[IRQ_SN_RESP_ERR] = err_seen[EVT_ERR_SN_RESP] || sn_err_r;
    irq_set[IRQ_WAY_DONE]    = way_change_r;
    irq_status_nxt           = (irq_status_r & ~wr_irq_clear) | irq_set;
  end

  always_ff @(posedge apb_gclk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      o_irq        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      o_irq        <= ((irq_status_nxt & irq_enable_nxt) != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Write decodes of the access phase, formed from the port address
  logic                 wr_fire;
  logic [ERR_KINDS-1:0] port_count_clear;

  assign wr_fire = access && i_pwrite && mapped;

  always_comb begin
    for (int k = 0; k < ERR_KINDS; k++) begin
      port_count_clear[k] = wr_fire && is_err_count && (err_kind == 4'(k)) && (i_pstrb != '0);
    end
  end

  a_wr_sel_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_qos_ctrl == (wr_fire && (addr == OFS_QOS_CTRL))) &&
    (wr_way_ctrl == (wr_fire && (addr == OFS_SF_WAY_CTRL))) &&
    (wr_thr8 == (wr_fire && (addr == OFS_SF_WAY_THR8))) &&
    (wr_thr4 == (wr_fire && (addr == OFS_SF_WAY_THR4))) &&
    (wr_cnt_ctrl == (wr_fire && (addr == OFS_CNT_CTRL) && i_pstrb[0])) &&
    (wr_irq_enable == (wr_fire && (addr == OFS_IRQ_ENABLE) && i_pstrb[0])) &&
    (wr_first_clear == (wr_fire && (addr == OFS_ERR_FIRST) && i_pstrb[3] && i_pwdata[31])) &&
    (wr_cnt_clear == (wr_fire && (addr == OFS_CNT_CTRL) && i_pstrb[0] && i_pwdata[1])) &&
    (wr_irq_clear ==
     ((wr_fire && (addr == OFS_IRQ_STATUS) && i_pstrb[0]) ? i_pwdata[IRQ_W-1:0] : '0)) &&
    (wr_count_clear == port_count_clear) &&
    ((access ? sel_amo_r : '0) == ((wr_fire && is_amo) ? amo_sel : '0)))
  else $error("Registered write select differs from the port address decode");

  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_psel && i_penable) |-> $past(i_psel));
  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_psel && i_penable) |-> ($stable(
      i_paddr
  ) && $stable(
      i_pwrite
  )));
  a_not_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready);
  a_cfg_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(o_cfg.high_reserve) < NUM_TRK) && (o_cfg.low_grant_period != '0) &&
    (o_cfg.sf_ways != 2'd3));
  a_cg_hold_apb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_cnt_clear || wr_first_clear || (wr_count_clear != '0)) |-> o_cg_en)
  else $error("Register block clears gated state with its clock enable low");
  a_cg_hold_apb_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire || (i_psel != psel_r) || !ready_r || (prdata_r != '0) || pslverr_r ||
     clear_wr_r || ctrl_wr_r || wr_sel || (sel_amo_r != '0) || (sel_err_count_r != '0) ||
     sel_qos_ctrl_r || sel_way_ctrl_r || sel_thr8_r || sel_thr4_r || sel_err_first_r ||
     sel_cnt_ctrl_r || sel_irq_status_r || sel_irq_enable_r) |-> apb_en)
  else $error("APB state or configuration changes with the APB gate closed");
  a_cg_hold_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((irq_status_nxt != irq_status_r) || (irq_enable_nxt != irq_enable_r) ||
     (((irq_status_nxt & irq_enable_nxt) != '0) != o_irq) ||
     (i_evt_way_change != way_change_r) || (i_evt_sn_err != sn_err_r)) |-> apb_en)
  else $error("Interrupt state changes with the APB gate closed");
  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_irq == ((irq_status_r & irq_enable_r) != '0));
  a_cg_hold_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (status_r == $past(
      i_status
  )))
  else $error("Status sample misses a change with the status gate closed");
  a_error_read_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (access && o_pslverr) |-> (o_prdata == '0));
`endif

endmodule
