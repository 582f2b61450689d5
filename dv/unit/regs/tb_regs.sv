// =============================================================================
// tb_regs.sv  Unit testbench of the register block
// =============================================================================

module tb_regs;

  import kh_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map as the interface specification gives it
  // ---------------------------------------------------------------------------

  typedef enum {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WC
  } access_e;

  typedef struct {
    string        name;
    int           offset;
    access_e      access;
    logic [31:0]  reset;
    logic [31:0]  writable;
  } reg_t;

`ifdef KH_CFG_REDUCED
  localparam logic [31:0] ID_RESET   = 32'h480C_2010;
  localparam logic [31:0] THR8_RESET = 32'h0600_0400;
  localparam logic [31:0] THR4_RESET = 32'h0300_0200;
  localparam int          TRK_MAX    = 15;
`else
  localparam logic [31:0] ID_RESET   = 32'h480F_2040;
  localparam logic [31:0] THR8_RESET = 32'h3000_2000;
  localparam logic [31:0] THR4_RESET = 32'h1800_1000;
  localparam int          TRK_MAX    = 63;
`endif

  reg_t map[$];

  task automatic add(input string name, input int offset, input access_e access,
                     input logic [31:0] reset, input logic [31:0] writable);
    reg_t r;
    r.name     = name;
    r.offset   = offset;
    r.access   = access;
    r.reset    = reset;
    r.writable = writable;
    map.push_back(r);
  endtask

  task automatic build_map();
    map.delete();
    add("ID", 'h000, ACC_RO, ID_RESET, 0);
    add("QOS_CTRL", 'h004, ACC_RW, 32'h0004_0408, 32'h000F_7F0F);
    add("SF_WAY_CTRL", 'h008, ACC_RW, 0, 32'h0000_0113);
    add("SF_WAY_THR8", 'h00C, ACC_RW, THR8_RESET, 32'hFFFF_FFFF);
    add("SF_WAY_THR4", 'h010, ACC_RW, THR4_RESET, 32'hFFFF_FFFF);
    for (int r = 0; r < 4; r++) begin
      add($sformatf("AMO_BASE_LO%0d", r), 'h040 + 16 * r, ACC_RW, 0, 32'hFFFF_F000);
      add($sformatf("AMO_BASE_HI%0d", r), 'h044 + 16 * r, ACC_RW, 0, 32'hC000_0FFF);
      add($sformatf("AMO_MASK_LO%0d", r), 'h048 + 16 * r, ACC_RW, 0, 32'hFFFF_F000);
      add($sformatf("AMO_MASK_HI%0d", r), 'h04C + 16 * r, ACC_RW, 0, 32'h0000_0FFF);
    end
    add("OCC_STATUS", 'h100, ACC_RO, 0, 0);
    add("SF_STATUS", 'h104, ACC_RO, 0, 0);
    add("RN_RX_LINK", 'h108, ACC_RO, 0, 0);
    add("RN_TX_LINK", 'h10C, ACC_RO, 0, 0);
    add("SN_LINK", 'h110, ACC_RO, 0, 0);
    add("COH_STATUS", 'h114, ACC_RO, 0, 0);
    add("PWR_STATUS", 'h118, ACC_RO, 0, 0);
    add("SF_DAMAGED", 'h11C, ACC_RO, 0, 0);
    add("ERR_FIRST", 'h200, ACC_W1C, 0, 0);
    add("ERR_ADDR_LO", 'h204, ACC_RO, 0, 0);
    add("ERR_ADDR_HI", 'h208, ACC_RO, 0, 0);
    for (int k = 0; k < 10; k++) add($sformatf("ERR_COUNT%0d", k), 'h240 + 4 * k, ACC_WC, 0, 0);
    add("CNT_CTRL", 'h300, ACC_RW, 32'h0000_0001, 32'h0000_0001);
    add("CNT_CYCLES", 'h304, ACC_RO, 0, 0);
    add("CNT_REQ", 'h308, ACC_RO, 0, 0);
    add("CNT_RETRY", 'h30C, ACC_RO, 0, 0);
    add("CNT_SNP", 'h310, ACC_RO, 0, 0);
    add("CNT_SF_CE", 'h314, ACC_RO, 0, 0);
    add("CNT_WAY_CHANGE", 'h318, ACC_RO, 0, 0);
    add("CNT_CG_TRK", 'h31C, ACC_RO, 0, 0);
    add("CNT_CG_BUF", 'h320, ACC_RO, 0, 0);
    add("CNT_CG_PIPE", 'h324, ACC_RO, 0, 0);
    add("IRQ_STATUS", 'h400, ACC_W1C, 0, 0);
    add("IRQ_ENABLE", 'h404, ACC_RW, 32'h0000_000A, 32'h0000_001F);
  endtask

  function automatic bit is_mapped(input int offset);
    foreach (map[i]) if (map[i].offset == offset) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic i_clk = 1'b0;
  logic i_rst_n;
  int   cycle;

  always #1 i_clk = ~i_clk;

  always @(posedge i_clk) cycle <= cycle + 1;

  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic [11:0]                       paddr;
  logic [31:0]                       pwdata;
  logic [3:0]                        pstrb;
  logic [2:0]                        pprot;
  logic [31:0]                       prdata;
  logic                              pready;
  logic                              pslverr;
  kh_cfg_t                           cfg;
  kh_status_t                        status;
  logic        [NUM_ERR_SRC-1:0]     err_valid;
  kh_err_evt_t [NUM_ERR_SRC-1:0]     err;
  logic [1:0]                        evt_req;
  logic [NUM_RN-1:0]                 evt_retry;
  logic [NUM_RNF-1:0]                evt_snp;
  logic [SF_BANKS*SF_MACROS-1:0]     evt_sf_ce;
  logic                              evt_way_change;
  logic                              evt_sn_err;
  logic [NUM_CTX-1:0]                evt_cg_trk;
  logic [NUM_DBUF-1:0]               evt_cg_buf;
  logic [NUM_PIPE_CG-1:0]            evt_cg_pipe;
  logic                              irq;
  logic                              cg_en;

  kh_regs u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (pprot),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_cfg           (cfg),
      .i_status        (status),
      .i_err_valid     (err_valid),
      .i_err           (err),
      .i_evt_req       (evt_req),
      .i_evt_retry     (evt_retry),
      .i_evt_snp       (evt_snp),
      .i_evt_sf_ce     (evt_sf_ce),
      .i_evt_way_change(evt_way_change),
      .i_evt_sn_err    (evt_sn_err),
      .i_evt_cg_trk    (evt_cg_trk),
      .i_evt_cg_buf    (evt_cg_buf),
      .i_evt_cg_pipe   (evt_cg_pipe),
      .o_irq           (irq),
      .o_cg_en         (cg_en)
  );

  // ---------------------------------------------------------------------------
  // Checks and test bookkeeping
  // ---------------------------------------------------------------------------

  int    checks;
  int    fails;
  int    tests_run;
  int    tests_failed;
  int    test_fails_before;
  string test_name;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      fails++;
      $display("    FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check_eq(input logic [31:0] got, input logic [31:0] want, input string what);
    check(got === want, $sformatf("%s: read %08h, expected %08h", what, got, want));
  endtask

  task automatic close_test();
    if (test_name != "") begin
      tests_run++;
      if (fails != test_fails_before) begin
        tests_failed++;
        $display("    %s FAILED", test_name);
      end
    end
    test_name = "";
  endtask

  task automatic begin_test(input string name);
    close_test();
    reset_dut();
    test_fails_before = fails;
    test_name         = name;
    $display("--- %s", name);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic idle_inputs();
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    status         = '0;
    err_valid      = '0;
    err            = '0;
    evt_req        = '0;
    evt_retry      = '0;
    evt_snp        = '0;
    evt_sf_ce      = '0;
    evt_way_change = 1'b0;
    evt_sn_err     = 1'b0;
    evt_cg_trk     = '0;
    evt_cg_buf     = '0;
    evt_cg_pipe    = '0;
  endtask

  task automatic reset_dut();
    @(negedge i_clk);
    idle_inputs();
    i_rst_n = 1'b0;
    repeat (4) @(negedge i_clk);
    check(!pready, "o_pready low in reset");
    i_rst_n = 1'b1;
    check(!pready, "o_pready low in the first cycle after reset");
    @(negedge i_clk);
    check(pready, "o_pready high from the second cycle after reset");
  endtask

  // One transfer with no wait state. The completing edge is the posedge that
  // ends the access phase, and done_cycle holds its cycle number.
  int done_cycle;

  task automatic apb(input bit write, input int offset, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err_out);
    @(negedge i_clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 12'(offset);
    pwdata  = data;
    pstrb   = write ? strb : 4'b0000;
    pprot   = 3'($urandom);
    @(negedge i_clk);
    penable = 1'b1;
    #0.5;
    check(pready === 1'b1, $sformatf("o_pready high in the access phase of %03h", offset));
    rdata   = prdata;
    err_out = pslverr;
    @(posedge i_clk);
    done_cycle = cycle;
    @(negedge i_clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic rd(input int offset, output logic [31:0] data);
    logic err_out;
    apb(1'b0, offset, '0, '0, data, err_out);
    check(err_out === 1'b0, $sformatf("no PSLVERR on a read of %03h", offset));
  endtask

  task automatic wr(input int offset, input logic [31:0] data, input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    logic        err_out;
    apb(1'b1, offset, data, strb, unused, err_out);
    check(err_out === 1'b0, $sformatf("no PSLVERR on a write of %03h", offset));
  endtask

  task automatic expect_rd(input int offset, input logic [31:0] want, input string what);
    logic [31:0] data;
    rd(offset, data);
    check_eq(data, want, what);
  endtask

  task automatic error_event(input int src, input kh_err_kind_e kind, input int port,
                             input logic [PA_W-1:0] addr, input int count);
    err_valid[src]      = 1'b1;
    err[src].kind       = kind;
    err[src].port       = (RN_W + 1)'(port);
    err[src].addr       = addr;
    err[src].count      = ERR_CNT_W'(count);
  endtask

  task automatic settle(input int cycles = 8);
    repeat (cycles) @(negedge i_clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reset_values();
    logic [31:0] data;
    int          start;
    begin_test("reset values");
    start = cycle;
    foreach (map[i]) begin
      rd(map[i].offset, data);
      // Cycles are counted from reset, since counting is enabled
      if (map[i].name == "CNT_CYCLES") begin
        check(data > 0 && int'(data) <= cycle - start + 4,
              $sformatf("CNT_CYCLES counts from reset, read %0d", data));
      end else begin
        check_eq(data, map[i].reset, map[i].name);
      end
    end
  endtask

  task automatic test_access_types();
    logic [31:0] prior;
    logic [31:0] data;
    begin_test("access types");
    wr('h300, 32'h0000_0000);
    foreach (map[i]) begin
      if (map[i].name == "CNT_CTRL") continue;
      rd(map[i].offset, prior);
      unique case (map[i].access)
        ACC_RW: begin
          wr(map[i].offset, 32'hFFFF_FFFF);
          expect_rd(map[i].offset, map[i].writable, {map[i].name, " all ones"});
          wr(map[i].offset, 32'h0000_0000);
          expect_rd(map[i].offset, 32'h0, {map[i].name, " all zeros"});
          wr(map[i].offset, 32'h5A5A_A5A5);
          expect_rd(map[i].offset, 32'h5A5A_A5A5 & map[i].writable, {map[i].name, " pattern"});
          wr(map[i].offset, map[i].reset);
          expect_rd(map[i].offset, map[i].reset, {map[i].name, " restored"});
        end
        default: begin
          // RO fields ignore writes, and W1C or WC registers hold zero here
          wr(map[i].offset, 32'hFFFF_FFFF);
          expect_rd(map[i].offset, prior, {map[i].name, " after a write"});
        end
      endcase
    end
    wr('h300, 32'h0000_0003);
    expect_rd('h300, 32'h1, "CNT_CTRL reads ENABLE only");
  endtask

  task automatic test_slverr();
    int          bad[$];
    logic [31:0] data;
    logic        err_out;
    begin_test("PSLVERR on unmapped and misaligned addresses");
    bad = '{'h014, 'h03C, 'h080, 'h0FC, 'h120, 'h1FC, 'h20C, 'h23C, 'h268, 'h2FC, 'h328,
            'h3FC, 'h408, 'h800, 'hFFC, 'h001, 'h002, 'h003, 'h005, 'h006, 'h007, 'h201,
            'h242, 'h403};
    foreach (bad[i]) begin
      check(!is_mapped(bad[i]), $sformatf("%03h is not in the map", bad[i]));
      apb(1'b0, bad[i], '0, '0, data, err_out);
      check(err_out === 1'b1, $sformatf("PSLVERR on a read of %03h", bad[i]));
      check_eq(data, 32'h0, $sformatf("read of %03h", bad[i]));
      apb(1'b1, bad[i], 32'hFFFF_FFFF, 4'hF, data, err_out);
      check(err_out === 1'b1, $sformatf("PSLVERR on a write of %03h", bad[i]));
    end
    // Misaligned writes change nothing, including the word they fall in
    foreach (map[i]) begin
      if (map[i].name == "CNT_CYCLES") continue;
      expect_rd(map[i].offset, map[i].reset, {map[i].name, " after bad writes"});
    end
  endtask

  task automatic test_pstrb();
    begin_test("PSTRB");
    wr('h00C, 32'h0000_0000);
    wr('h00C, 32'h1122_3344, 4'b0001);
    expect_rd('h00C, 32'h0000_0044, "byte 0");
    wr('h00C, 32'h1122_3344, 4'b0100);
    expect_rd('h00C, 32'h0022_0044, "byte 2");
    wr('h00C, 32'hFFFF_FFFF, 4'b0000);
    expect_rd('h00C, 32'h0022_0044, "no strobe");
    wr('h00C, 32'h1122_3344, 4'b1010);
    expect_rd('h00C, 32'h1122_3344, "bytes 1 and 3");
    wr('h004, 32'h000F_7F0F, 4'b0010);
    expect_rd('h004, 32'h0004_7F08, "QOS_CTRL byte 1");
    wr('h300, 32'h0000_0000, 4'b1110);
    expect_rd('h300, 32'h1, "CNT_CTRL without byte 0");
    wr('h404, 32'h0000_001F, 4'b1110);
    expect_rd('h404, 32'hA, "IRQ_ENABLE without byte 0");
  endtask

  task automatic test_config();
    begin_test("configuration fields and clamps");
    check(cfg.qos_high_min == 8 && cfg.high_reserve == 4 && cfg.low_grant_period == 4 &&
          cfg.sf_ways == 0 && !cfg.sf_auto && !cfg.sf_off_select, "reset configuration");
    check({cfg.sf_grow16, cfg.sf_shrink8} == THR8_RESET &&
          {cfg.sf_grow8, cfg.sf_shrink4} == THR4_RESET, "reset thresholds");
    wr('h004, 32'h0003_0A05);
    check(cfg.qos_high_min == 5 && cfg.high_reserve == 10 && cfg.low_grant_period == 3,
          "QOS_CTRL fields in the cycle after the write");
    wr('h004, 32'h0000_7F00);
    check(int'(cfg.high_reserve) == TRK_MAX, "HIGH_RESERVE above NUM_TRK - 1 acts as NUM_TRK - 1");
    check(cfg.low_grant_period == 1, "LOW_GRANT_PERIOD 0 acts as 1");
    expect_rd('h004, 32'h0000_7F00, "QOS_CTRL reads as written");
    wr('h004, 32'(TRK_MAX) << 8);
    check(int'(cfg.high_reserve) == TRK_MAX, "HIGH_RESERVE of NUM_TRK - 1");
    wr('h008, 32'h0000_0113);
    check(cfg.sf_ways == 0 && cfg.sf_auto && cfg.sf_off_select, "WAYS 3 acts as 0");
    expect_rd('h008, 32'h0000_0113, "SF_WAY_CTRL reads as written");
    wr('h008, 32'h0000_0002);
    check(cfg.sf_ways == 2 && !cfg.sf_auto && !cfg.sf_off_select, "WAYS 2");
    wr('h008, 32'h0000_0001);
    check(cfg.sf_ways == 1, "WAYS 1");
    wr('h00C, 32'h1234_5678);
    wr('h010, 32'h9ABC_DEF0);
    check(cfg.sf_shrink8 == 16'h5678 && cfg.sf_grow16 == 16'h1234 &&
          cfg.sf_shrink4 == 16'hDEF0 && cfg.sf_grow8 == 16'h9ABC, "thresholds");
    for (int r = 0; r < 4; r++) begin
      wr('h040 + 16 * r, 32'hABCD_E000 + 32'(r << 12));
      wr('h044 + 16 * r, 32'h8000_0F00 | 32'(r) | ((r % 2) << 30));
      wr('h048 + 16 * r, 32'hFFFF_0000);
      wr('h04C + 16 * r, 32'h0000_0FF0 | 32'(r));
    end
    for (int r = 0; r < 4; r++) begin
      check(cfg.amo_region[r].enable && (cfg.amo_region[r].far_exec == (r % 2)),
            $sformatf("region %0d enable and far", r));
      check(cfg.amo_region[r].base == {12'hF00 | 12'(r), 20'hABCDE + 20'(r)},
            $sformatf("region %0d base", r));
      check(cfg.amo_region[r].mask == {12'hFF0 | 12'(r), 20'hFFFF0},
            $sformatf("region %0d mask", r));
    end
    wr('h044, 32'h0000_0000);
    check(!cfg.amo_region[0].enable, "region 0 disabled");
  endtask

  task automatic test_status();
    logic [31:0] want;
    begin_test("status fields");
    @(negedge i_clk);
    status.trk_used      = (TRK_W + 1)'(NUM_TRK - 3);
    status.vb_used       = (VB_W + 1)'(NUM_VB);
    status.dbuf_used     = (DBUF_W + 1)'(NUM_DBUF - 1);
    status.sf_occupancy  = 16'hBEEF;
    status.sf_ways       = 2'd2;
    status.sf_way_busy   = 1'b1;
    status.sf_ready      = 1'b0;
    status.sf_sweep_busy = 1'b1;
    for (int n = 0; n < NUM_RN; n++) begin
      status.rn_rx_link[n] = kh_link_state_e'(n % 4);
      status.rn_tx_link[n] = kh_link_state_e'(3 - (n % 4));
    end
    status.sn_rx_link    = {LINK_RUN, LINK_ACTIVATE};
    status.sn_tx_link    = {LINK_STOP, LINK_DEACTIVATE};
    status.syscoack      = 8'hA5;
    status.disconnecting = 8'h3C;
    status.snp_pending   = 8'h81;
    status.macro_pwr     = {MACRO_OFF, MACRO_RETENTION, MACRO_ON, MACRO_OFF};
    status.qstate        = QSTATE_DENIED;
    status.damaged_used  = {3'd4, 3'd0, 3'd2, 3'd1};
    status.damaged_bank  = 4'b1010;
    settle(3);
    expect_rd('h100, (32'(NUM_DBUF - 1) << 16) | (32'(NUM_VB) << 8) | 32'(NUM_TRK - 3),
              "OCC_STATUS");
    expect_rd('h104, 32'h0016_BEEF, "SF_STATUS");
    want = 0;
    for (int n = 0; n < NUM_RN; n++) want |= 32'(n % 4) << (2 * n);
    expect_rd('h108, want, "RN_RX_LINK");
    want = 0;
    for (int n = 0; n < NUM_RN; n++) want |= 32'(3 - (n % 4)) << (2 * n);
    expect_rd('h10C, want, "RN_TX_LINK");
    expect_rd('h110, 32'h0000_0039, "SN_LINK");
    expect_rd('h114, 32'h0081_3CA5, "COH_STATUS");
    expect_rd('h118, 32'h0000_0392, "PWR_STATUS");
    expect_rd('h11C, 32'h0000_C0A1, "SF_DAMAGED");
    // Live: a change is seen by the next read
    @(negedge i_clk);
    status.sf_ready = 1'b1;
    status.trk_used = '0;
    settle(2);
    expect_rd('h104, 32'h001E_BEEF, "SF_STATUS after a change");
    expect_rd('h100, (32'(NUM_DBUF - 1) << 16) | (32'(NUM_VB) << 8), "OCC_STATUS after a change");
  endtask

  task automatic test_error_log();
    begin_test("error log");
    @(negedge i_clk);
    error_event(3, EVT_ERR_SF_CORRECTED, 12, 44'hABC_1234_5640, 1);
    error_event(5, EVT_ERR_STRAY_RSP, 13, 0, 3);
    @(negedge i_clk);
    err_valid = '0;
    error_event(0, EVT_ERR_NO_CREDIT, 7, 44'h123_4567_89C0, 2);
    @(negedge i_clk);
    err_valid = '0;
    settle();
    expect_rd('h200, 32'h8000_00C0, "ERR_FIRST is the lower source of the first cycle");
    expect_rd('h204, 32'h1234_5640, "ERR_ADDR_LO");
    expect_rd('h208, 32'h0000_0ABC, "ERR_ADDR_HI");
    expect_rd('h240, 1, "ERR_COUNT0");
    expect_rd('h248, 2, "ERR_COUNT2");
    expect_rd('h25C, 3, "ERR_COUNT7");
    // Every source at once, each event standing for several errors
    @(negedge i_clk);
    for (int s = 0; s < NUM_ERR_SRC; s++) error_event(s, EVT_ERR_BAD_REQ, s, 0, s + 1);
    @(negedge i_clk);
    for (int s = 0; s < NUM_ERR_SRC; s++) error_event(s, kh_err_kind_e'(s % 2 ? 9 : 4), s, 0, 255);
    @(negedge i_clk);
    err_valid = '0;
    settle();
    expect_rd('h250, 28 + 4 * 255, "ERR_COUNT4 adds every source");
    expect_rd('h264, 3 * 255, "ERR_COUNT9 adds every source");
    expect_rd('h200, 32'h8000_00C0, "ERR_FIRST holds the first");
    // W1C needs byte 3 and bit 31
    wr('h200, 32'h7FFF_FFFF);
    expect_rd('h200, 32'h8000_00C0, "ERR_FIRST after writing 0 to VALID");
    wr('h200, 32'h8000_0000, 4'b0111);
    expect_rd('h200, 32'h8000_00C0, "ERR_FIRST after a write without byte 3");
    wr('h200, 32'h8000_0000, 4'b1000);
    expect_rd('h200, 0, "ERR_FIRST cleared");
    expect_rd('h204, 0, "ERR_ADDR_LO cleared");
    expect_rd('h208, 0, "ERR_ADDR_HI cleared");
    @(negedge i_clk);
    error_event(6, EVT_ERR_STRAY_DAT, 14, 0, 1);
    @(negedge i_clk);
    err_valid = '0;
    settle();
    expect_rd('h200, 32'h8000_00E8, "next error captured after the clear");
    // WC: any write with a strobe clears, whatever the data
    wr('h250, 32'h0000_0000, 4'b0000);
    expect_rd('h250, 28 + 4 * 255, "ERR_COUNT4 after a write without strobe");
    wr('h250, 32'h0000_0000, 4'b0001);
    expect_rd('h250, 0, "ERR_COUNT4 cleared");
    expect_rd('h264, 3 * 255, "ERR_COUNT9 untouched");
    // An error in the cycle of the clearing write is still counted
    fork
      wr('h264, 32'hFFFF_FFFF);
      begin
        @(negedge i_clk);
        error_event(2, EVT_ERR_SN_RESP, 13, 0, 5);
        @(negedge i_clk);
        err_valid = '0;
      end
    join
    settle();
    expect_rd('h264, 5, "ERR_COUNT9 keeps an error beside its clear");
  endtask

  task automatic test_irq();
    begin_test("interrupt");
    check(!irq, "o_irq low after reset");
    @(negedge i_clk);
    error_event(3, EVT_ERR_SF_CORRECTED, 12, 0, 1);
    @(negedge i_clk);
    err_valid = '0;
    settle();
    expect_rd('h400, 32'h01, "SF_CORR set");
    check(!irq, "SF_CORR is not enabled at reset");
    @(negedge i_clk);
    error_event(1, EVT_ERR_NO_PCRD, 2, 0, 1);
    @(negedge i_clk);
    error_event(1, EVT_ERR_SN_RESP, 13, 0, 1);
    @(negedge i_clk);
    error_event(1, EVT_ERR_SF_UNCORRECTED, 12, 0, 1);
    evt_way_change = 1'b1;
    @(negedge i_clk);
    err_valid      = '0;
    evt_way_change = 1'b0;
    settle();
    expect_rd('h400, 32'h1F, "every cause set");
    check(irq, "o_irq with an enabled cause");
    wr('h400, 32'h0000_000A, 4'b0000);
    expect_rd('h400, 32'h1F, "IRQ_STATUS after a write without strobe");
    wr('h400, 32'h0000_000A);
    expect_rd('h400, 32'h15, "IRQ_STATUS after W1C");
    settle(3);
    check(!irq, "o_irq low with no enabled cause");
    wr('h404, 32'h0000_0004);
    settle(3);
    check(irq, "o_irq follows IRQ_ENABLE");
    wr('h400, 32'h1F);
    expect_rd('h400, 0, "IRQ_STATUS cleared");
    settle(3);
    check(!irq, "o_irq low after the clear");
    // An SN-F response error that is not logged still sets SN_RESP_ERR
    wr('h400, 32'h1F);
    @(negedge i_clk);
    evt_sn_err = 1'b1;
    @(negedge i_clk);
    evt_sn_err = 1'b0;
    settle();
    expect_rd('h400, 32'h08, "SN_RESP_ERR from an SN-F response");
    expect_rd('h264, 1, "ERR_COUNT9 counts only the logged error");
    wr('h400, 32'h1F);
    // A cause is set whatever its enable
    wr('h404, 32'h0000_0000);
    @(negedge i_clk);
    error_event(4, EVT_ERR_STRAY_RSP, 3, 0, 1);
    @(negedge i_clk);
    err_valid = '0;
    settle();
    expect_rd('h400, 32'h04, "PROTOCOL set while disabled");
    check(!irq, "o_irq low while disabled");
  endtask

  task automatic test_counters();
    logic [31:0] data;
    int          on_cycle;
    int          off_cycle;
    int          k;
    begin_test("event counters");
    wr('h300, 32'h0000_0002);
    settle();
    for (int c = 0; c < 9; c++) expect_rd('h304 + 4 * c, 0, $sformatf("counter %0d cleared", c));
    // Exactly k cycles of a fixed pattern while enabled
    wr('h300, 32'h0000_0001);
    on_cycle = done_cycle;
    k        = 37;
    @(negedge i_clk);
    evt_req        = 2'b11;
    evt_retry      = NUM_RN'(12'h5A5);
    evt_snp        = 8'h0F;
    evt_sf_ce      = 16'hFFFF;
    evt_way_change = 1'b1;
    evt_cg_trk     = '1;
    evt_cg_buf     = NUM_DBUF'(32'h8000_0001);
    evt_cg_pipe    = '1;
    repeat (k) @(negedge i_clk);
    idle_inputs();
    settle();
    wr('h300, 32'h0000_0000);
    off_cycle = done_cycle;
    settle();
    expect_rd('h304, 32'(off_cycle - on_cycle), "CNT_CYCLES counts the enabled cycles");
    expect_rd('h308, 32'(2 * k), "CNT_REQ");
    expect_rd('h30C, 32'(6 * k), "CNT_RETRY");
    expect_rd('h310, 32'(4 * k), "CNT_SNP");
    expect_rd('h314, 32'(16 * k), "CNT_SF_CE");
    expect_rd('h318, 32'(k), "CNT_WAY_CHANGE");
    expect_rd('h31C, 32'(NUM_CTX * k), "CNT_CG_TRK");
    expect_rd('h320, 32'(2 * k), "CNT_CG_BUF");
    expect_rd('h324, 32'(NUM_PIPE_CG * k), "CNT_CG_PIPE");
    // Disabled: nothing counts
    @(negedge i_clk);
    evt_cg_trk = '1;
    repeat (20) @(negedge i_clk);
    evt_cg_trk = '0;
    settle();
    expect_rd('h31C, 32'(NUM_CTX * k), "CNT_CG_TRK holds while disabled");
    // A clear under traffic drops what came before it and counts what follows
    wr('h300, 32'h0000_0001);
    @(negedge i_clk);
    evt_cg_trk = NUM_CTX'(3);
    repeat (10) @(negedge i_clk);
    wr('h300, 32'h0000_0003);
    on_cycle = done_cycle;
    repeat (13) @(negedge i_clk);
    evt_cg_trk = '0;
    off_cycle = cycle;
    settle();
    rd('h31C, data);
    // Events ran from the cycle after the write to the one before off_cycle
    check_eq(data, 32'(2 * (off_cycle - on_cycle - 1)),
             "CNT_CG_TRK counts from the cycle after CLEAR");
  endtask

  task automatic test_counter_wrap();
    begin_test("counter wraps");
    // 2^32 cycles are out of reach, so the wrap is shown on the adder only,
    // with the counter preloaded through the hierarchy
    wr('h300, 32'h0000_0000);
    @(negedge i_clk);
    u_dut.u_cnt.g_count[6].count_r = 32'hFFFF_FFF0;
    wr('h300, 32'h0000_0001);
    @(negedge i_clk);
    evt_cg_trk = '1;
    @(negedge i_clk);
    evt_cg_trk = '0;
    settle();
    wr('h300, 32'h0000_0000);
    expect_rd('h31C, 32'(NUM_CTX - 16), "CNT_CG_TRK wraps");
  endtask

  task automatic test_reset_midway();
    begin_test("reset under traffic");
    wr('h004, 32'h0001_0101);
    wr('h404, 32'h0000_0000);
    @(negedge i_clk);
    error_event(0, EVT_ERR_NO_CREDIT, 1, 0, 1);
    evt_cg_trk = '1;
    @(negedge i_clk);
    // Reset lands while the error and the events are in the pipelines
    reset_dut();
    settle();
    foreach (map[i]) begin
      if (map[i].name == "CNT_CYCLES") continue;
      expect_rd(map[i].offset, map[i].reset, {map[i].name, " after a reset under traffic"});
    end
    check(cfg == CFG_RESET, "configuration back to its reset value");
    check(!irq, "o_irq low after reset");
  endtask

  // The gate of the counters and the error log opens for an APB transfer and
  // for sampled events, and closes three cycles after the last event. Events
  // of cg_en_pipe alone, which include this block's own enable, do not open it.
  task automatic test_clock_gate();
    begin_test("clock gate");
    settle();
    check(!cg_en, "gate closed while idle after reset");
    evt_cg_pipe = '1;
    repeat (3) @(negedge i_clk);
    evt_cg_pipe = '0;
    settle(2);
    check(!cg_en, "gate closed with cg_en_pipe events alone");
    evt_snp = 8'h01;
    @(negedge i_clk);
    evt_snp = '0;
    for (int c = 1; c <= 3; c++) begin
      check(cg_en, $sformatf("gate open %0d cycles after an event", c));
      @(negedge i_clk);
    end
    check(!cg_en, "gate closed four cycles after an event");
    error_event(2, EVT_ERR_NO_CREDIT, 3, 0, 1);
    @(negedge i_clk);
    err_valid = '0;
    check(cg_en, "gate open for a sampled error");
    settle(3);
    check(!cg_en, "gate closed after the error reached its count");
    fork
      wr('h300, 32'h0000_0001);
      begin
        repeat (2) @(negedge i_clk);
        check(cg_en, "gate open in the access phase of a write to CNT_CTRL");
      end
    join
    check(!cg_en, "gate closed after the write");
    fork
      expect_rd('h304 + 4 * 3, 32'd1, "CNT_SNP counted behind the gate");
      begin
        repeat (2) @(negedge i_clk);
        check(!cg_en, "gate closed in the access phase of a read");
      end
    join
    expect_rd('h240 + 4 * int'(EVT_ERR_NO_CREDIT), 32'd1, "ERR_COUNT counted behind the gate");
  endtask


  // ---------------------------------------------------------------------------
  // Gates closed while idle
  // ---------------------------------------------------------------------------

  // The enables of the APB, status, event-sample and error-input gates are
  // not outputs of the block, so they are read through the hierarchy. The
  // count gate stays open while counting is enabled.
  function automatic bit gates_closed();
    return !u_dut.apb_en && !u_dut.status_en && !u_dut.u_errlog.valid_en &&
        (u_dut.u_errlog.payload_en == '0) && !u_dut.u_cnt.u_sum_req.sample_en &&
        !u_dut.u_cnt.u_sum_retry.sample_en && !u_dut.u_cnt.u_sum_snp.sample_en &&
        !u_dut.u_cnt.u_sum_sf_ce.sample_en && !u_dut.u_cnt.u_sum_way_change.sample_en &&
        !u_dut.u_cnt.u_sum_cg_trk.sample_en && !u_dut.u_cnt.u_sum_cg_buf.sample_en &&
        !u_dut.u_cnt.u_sum_cg_pipe.sample_en;
  endfunction

  // Idle for the given cycles, with the register enable and every gate above
  // closed from the fourth cycle on
  task automatic idle_closed(input int cycles, input string what);
    int open_enable;
    int open_gates;
    open_enable = 0;
    open_gates  = 0;
    for (int c = 1; c <= cycles; c++) begin
      @(negedge i_clk);
      if (c >= 4 && cg_en) open_enable++;
      if (c >= 4 && !gates_closed()) open_gates++;
    end
    check(open_enable == 0, $sformatf("%s: register enable high in %0d idle cycles", what,
                                      open_enable));
    check(open_gates == 0, $sformatf("%s: a gate open in %0d idle cycles", what, open_gates));
  endtask

  // ---------------------------------------------------------------------------
  // Single events followed by idle cycles
  // ---------------------------------------------------------------------------

  // Each event input is raised for one cycle and the block then left idle. A
  // sample that did not clear would count again in every idle cycle, hold the
  // register enable high and set its interrupt cause again after a clear.
  task automatic test_single_events();
    logic [31:0] count_want[9];
    begin_test("single events then idle cycles");
    wr('h300, 32'h0000_0003);
    idle_closed(6, "after the clear");
    for (int c = 1; c < 9; c++) count_want[c] = 32'd1;
    for (int input_index = 0; input_index < 8; input_index++) begin
      @(negedge i_clk);
      unique case (input_index)
        0: evt_req = 2'b01;
        1: evt_retry[NUM_RN-1] = 1'b1;
        2: evt_snp[3] = 1'b1;
        3: evt_sf_ce[SF_BANKS*SF_MACROS-1] = 1'b1;
        4: evt_way_change = 1'b1;
        5: evt_cg_trk[NUM_CTX-1] = 1'b1;
        6: evt_cg_buf[5] = 1'b1;
        default: evt_cg_pipe[NUM_PIPE_CG-1] = 1'b1;
      endcase
      @(negedge i_clk);
      idle_inputs();
      idle_closed(24, $sformatf("one event on input %0d", input_index));
    end
    for (int c = 1; c < 9; c++) begin
      expect_rd('h304 + 4 * c, count_want[c], $sformatf("counter %0d after one event", c));
    end
    idle_closed(24, "after the reads");
    for (int c = 1; c < 9; c++) begin
      expect_rd('h304 + 4 * c, count_want[c], $sformatf("counter %0d after more idle cycles", c));
    end
    expect_rd('h400, 32'h10, "WAY_DONE set by the single way change");

    // One error of each interrupt cause, cleared with the APB idle after it
    wr('h400, 32'h1F);
    for (int cause = 0; cause < 4; cause++) begin
      @(negedge i_clk);
      unique case (cause)
        0: error_event(3, EVT_ERR_SF_CORRECTED, 12, 44'h000_0000_1000, 2);
        1: error_event(3, EVT_ERR_SF_UNCORRECTED, 12, 44'h000_0000_2000, 1);
        2: error_event(0, EVT_ERR_STRAY_DAT, 4, 0, 3);
        default: evt_sn_err = 1'b1;
      endcase
      @(negedge i_clk);
      idle_inputs();
      idle_closed(24, $sformatf("one event of cause %0d", cause));
      expect_rd('h400, 32'(1 << cause), $sformatf("cause %0d set once", cause));
      wr('h400, 32'h1F);
      idle_closed(24, $sformatf("after clearing cause %0d", cause));
      expect_rd('h400, 32'h0, $sformatf("cause %0d stays clear with no new event", cause));
    end
    expect_rd('h240, 32'd2, "ERR_COUNT0 counts one event");
    expect_rd('h244, 32'd1, "ERR_COUNT1 counts one event");
    expect_rd('h260, 32'd3, "ERR_COUNT8 counts one event");
    expect_rd('h264, 32'd0, "ERR_COUNT9 is not moved by an SN-F response error");
    expect_rd('h200, 32'h8000_00C0, "ERR_FIRST holds the first error");
    expect_rd('h204, 32'h0000_1000, "ERR_ADDR_LO of the first error");
  endtask

  // ---------------------------------------------------------------------------
  // Interrupt with the APB idle
  // ---------------------------------------------------------------------------

  // o_irq is high exactly while IRQ_STATUS and IRQ_ENABLE share a bit. Each
  // step is followed by idle cycles, in which the output must already have
  // its new value and keep it.
  task automatic irq_holds(input bit want, input int cycles, input string what);
    int wrong;
    wrong = 0;
    for (int c = 0; c < cycles; c++) begin
      if (irq !== want) wrong++;
      @(negedge i_clk);
    end
    check(wrong == 0, $sformatf("%s: o_irq not %0b in %0d of %0d idle cycles", what, want,
                                wrong, cycles));
  endtask

  // Raise a cause from one event and check that o_irq is high within the
  // three cycles in which the event sets IRQ_STATUS
  task automatic irq_raise(input int cause, input string what);
    @(negedge i_clk);
    if (cause == 4) evt_way_change = 1'b1;
    else if (cause == 3) evt_sn_err = 1'b1;
    else error_event(3, EVT_ERR_SF_UNCORRECTED, 12, 0, 1);
    @(negedge i_clk);
    idle_inputs();
    @(negedge i_clk);
    @(negedge i_clk);
    irq_holds(1'b1, 20, what);
  endtask

  task automatic test_irq_idle();
    begin_test("interrupt raised, cleared and masked with the APB idle");
    irq_holds(1'b0, 10, "after reset");
    irq_raise(1, "SF_UNCORR raised");
    wr('h400, 32'h02);
    irq_holds(1'b0, 20, "SF_UNCORR cleared");
    irq_raise(1, "SF_UNCORR raised again");
    wr('h404, 32'h00);
    irq_holds(1'b0, 20, "SF_UNCORR masked");
    wr('h404, 32'h02);
    irq_holds(1'b1, 20, "SF_UNCORR unmasked");
    wr('h400, 32'h1F);
    irq_holds(1'b0, 20, "every cause cleared");
    wr('h404, 32'h18);
    irq_holds(1'b0, 20, "WAY_DONE enabled with no cause");
    irq_raise(4, "WAY_DONE raised");
    wr('h400, 32'h10);
    irq_holds(1'b0, 20, "WAY_DONE cleared");
    irq_raise(3, "SN_RESP_ERR raised");
    wr('h404, 32'h10);
    irq_holds(1'b0, 20, "SN_RESP_ERR masked");
    wr('h404, 32'h08);
    irq_holds(1'b1, 20, "SN_RESP_ERR unmasked");
    wr('h400, 32'h08);
    irq_holds(1'b0, 20, "SN_RESP_ERR cleared");
    expect_rd('h400, 32'h0, "IRQ_STATUS clear at the end");
  endtask

  // ---------------------------------------------------------------------------
  // Counter stop, read and clear
  // ---------------------------------------------------------------------------

  task automatic all_events(input bit on);
    evt_req        = on ? 2'b11 : '0;
    evt_snp        = on ? 8'hFF : '0;
    evt_cg_trk     = on ? '1 : '0;
    evt_cg_pipe    = on ? '1 : '0;
    evt_way_change = on;
  endtask

  task automatic expect_counts(input int cycles, input int events, input string what);
    expect_rd('h304, 32'(cycles), {what, ": CNT_CYCLES"});
    expect_rd('h308, 32'(2 * events), {what, ": CNT_REQ"});
    expect_rd('h310, 32'(8 * events), {what, ": CNT_SNP"});
    expect_rd('h318, 32'(events), {what, ": CNT_WAY_CHANGE"});
    expect_rd('h31C, 32'(NUM_CTX * events), {what, ": CNT_CG_TRK"});
    expect_rd('h324, 32'(NUM_PIPE_CG * events), {what, ": CNT_CG_PIPE"});
  endtask

  // Counters count the events of the cycles from the one after the enabling
  // write to the one of the stopping write, and a clear zeroes them whether
  // counting runs or not
  task automatic test_counter_stop();
    int on_cycle;
    int off_cycle;
    int closed;
    begin_test("counter stop, read, clear, and stop during events");

    // Stop after the events, read twice, clear while stopped
    wr('h300, 32'h0000_0003);
    on_cycle = done_cycle;
    all_events(1'b1);
    repeat (17) @(negedge i_clk);
    all_events(1'b0);
    settle();
    wr('h300, 32'h0000_0000);
    off_cycle = done_cycle;
    settle();
    expect_counts(off_cycle - on_cycle, 17, "stopped");
    closed = 0;
    repeat (20) begin
      @(negedge i_clk);
      if (!u_dut.u_cnt.count_en) closed++;
    end
    check(closed == 20, $sformatf("count gate closed in %0d of 20 cycles after a stop", closed));
    expect_counts(off_cycle - on_cycle, 17, "read again while stopped");
    wr('h300, 32'h0000_0002);
    settle();
    expect_counts(0, 0, "cleared while stopped");
    settle(20);
    expect_counts(0, 0, "still zero while stopped");

    // Clear under events, then stop while the events go on. The events of
    // the stopping write's cycle and of the three before it are still in the
    // sum stages when counting stops.
    all_events(1'b1);
    wr('h300, 32'h0000_0001);
    repeat (5) @(negedge i_clk);
    wr('h300, 32'h0000_0003);
    on_cycle = done_cycle;
    repeat (23) @(negedge i_clk);
    wr('h300, 32'h0000_0000);
    off_cycle = done_cycle;
    repeat (11) @(negedge i_clk);
    expect_counts(off_cycle - on_cycle, off_cycle - on_cycle, "stopped during events");
    all_events(1'b0);
    settle();
    expect_counts(off_cycle - on_cycle, off_cycle - on_cycle, "after the events end");
    wr('h300, 32'h0000_0002);
    settle();
    expect_counts(0, 0, "cleared after a stop during events");
  endtask

  // ---------------------------------------------------------------------------
  // Two error events at every offset
  // ---------------------------------------------------------------------------

  // Kind each source raises in a flow: stray data at the links, a bad request
  // at admission, an SN-F error at the tracker, a corrected entry at the SF,
  // stray responses at the snoop unit and memory requester, stray data at the
  // line buffers
  function automatic kh_err_kind_e flow_kind(input int src);
    unique case (src)
      0:       return EVT_ERR_STRAY_DAT;
      1:       return EVT_ERR_BAD_REQ;
      2:       return EVT_ERR_SN_RESP;
      3:       return EVT_ERR_SF_CORRECTED;
      4, 5:    return EVT_ERR_STRAY_RSP;
      default: return EVT_ERR_STRAY_DAT;
    endcase
  endfunction

  function automatic int irq_bit(input kh_err_kind_e kind);
    if (kind == EVT_ERR_SF_CORRECTED) return 0;
    if (kind == EVT_ERR_SF_UNCORRECTED) return 1;
    if (kind == EVT_ERR_SN_RESP) return 3;
    return 2;
  endfunction

  function automatic kh_err_evt_t random_event(input kh_err_kind_e kind);
    kh_err_evt_t evt;
    evt.kind  = kind;
    evt.count = ERR_CNT_W'($urandom_range(255, 1));
    evt.port  = (RN_W + 1)'($urandom_range(14));
    evt.addr  = {12'($urandom), 32'($urandom)};
    return evt;
  endfunction

  // Source a raises its event in step 3 and source b in step 3 + offset. The
  // register timed is read with its setup phase three cycles after the later
  // event, and must already hold both. Payloads of sources without a valid
  // event are random in every cycle. Expected values follow the error log
  // rules: counts add per kind, the earlier event is captured, and of one
  // cycle the lower source.
  task automatic error_pair(input int a, input int b, input int offset, input bit same_kind,
                            input bit time_irq, output bit ok);
    kh_err_evt_t        evt        [2];
    int                 src        [2];
    int                 step       [2];
    int                 last;
    int                 first;
    int                 timed_ofs;
    logic        [31:0] timed_want;
    logic        [31:0] timed_data;
    logic        [31:0] count_want [ERR_KINDS];
    logic        [31:0] irq_want;
    logic        [31:0] data;
    int                 fails_before;
    string              tag;

    fails_before = fails;
    tag = $sformatf("sources %0d and %0d at offset %s%0d, %s kinds, %s timed", a, b,
                    offset > 0 ? "+" : "", offset, same_kind ? "same" : "flow",
                    time_irq ? "IRQ_STATUS" : "ERR_COUNT");
    src[0]  = a;
    src[1]  = b;
    step[0] = 3;
    step[1] = 3 + offset;
    for (int e = 0; e < 2; e++) begin
      evt[e] = random_event(same_kind ? EVT_ERR_SN_RESP : flow_kind(src[e]));
    end
    last  = (step[1] > step[0]) ? 1 : 0;
    first = (step[1] < step[0] || (step[1] == step[0] && b < a)) ? 1 : 0;

    for (int k = 0; k < ERR_KINDS; k++) count_want[k] = '0;
    irq_want = '0;
    for (int e = 0; e < 2; e++) begin
      count_want[evt[e].kind] += 32'(evt[e].count);
      irq_want[irq_bit(evt[e].kind)] = 1'b1;
    end
    timed_ofs  = time_irq ? 'h400 : 'h240 + 4 * int'(evt[last].kind);
    timed_want = time_irq ? irq_want : count_want[evt[last].kind];

    reset_dut();
    for (int s = 0; s <= step[last] + 5; s++) begin
      @(negedge i_clk);
      err_valid = '0;
      for (int n = 0; n < NUM_ERR_SRC; n++) err[n] = random_event(kh_err_kind_e'($urandom_range(9)));
      for (int e = 0; e < 2; e++) begin
        if (s == step[e]) begin
          err_valid[src[e]] = 1'b1;
          err[src[e]]       = evt[e];
        end
      end
      psel    = 1'b0;
      penable = 1'b0;
      if (s == step[last] + 3) begin
        psel  = 1'b1;
        paddr = 12'(timed_ofs);
      end
      if (s == step[last] + 4) begin
        psel    = 1'b1;
        penable = 1'b1;
        #0.5;
        timed_data = prdata;
      end
    end
    idle_inputs();
    check_eq(timed_data, timed_want, {tag, ": read three cycles after the later event"});

    settle(4);
    expect_rd('h200, {1'b1, 22'b0, evt[first].port, evt[first].kind}, {tag, ": ERR_FIRST"});
    expect_rd('h204, evt[first].addr[31:0], {tag, ": ERR_ADDR_LO"});
    expect_rd('h208, 32'(evt[first].addr[PA_W-1:32]), {tag, ": ERR_ADDR_HI"});
    for (int k = 0; k < ERR_KINDS; k++) begin
      expect_rd('h240 + 4 * k, count_want[k], $sformatf("%s: ERR_COUNT%0d", tag, k));
    end
    expect_rd('h400, irq_want, {tag, ": IRQ_STATUS"});
    ok = (fails == fails_before);
  endtask

  // Every pair of sources, a source with itself included, at every offset
  // from -3 to +3 cycles, with the same kind and with the kinds of a flow.
  // The closing table gives the cases that failed per pair and offset.
  task automatic test_error_offsets();
    int    failed [NUM_ERR_SRC][NUM_ERR_SRC][7];
    int    cases;
    int    bad;
    bit    ok;
    string row;
    begin_test("two error events at every offset");
    cases = 0;
    bad   = 0;
    for (int a = 0; a < NUM_ERR_SRC; a++) begin
      for (int b = a; b < NUM_ERR_SRC; b++) begin
        for (int offset = -3; offset <= 3; offset++) begin
          failed[a][b][offset+3] = 0;
          // A unit reports one event a cycle
          if (a == b && offset == 0) continue;
          for (int variant = 0; variant < 4; variant++) begin
            error_pair(a, b, offset, variant[0], variant[1], ok);
            cases++;
            if (!ok) begin
              failed[a][b][offset+3]++;
              bad++;
            end
          end
        end
      end
    end
    $display("    %0d cases, %0d failed; failed cases per pair, offsets -3 to +3:", cases, bad);
    for (int a = 0; a < NUM_ERR_SRC; a++) begin
      for (int b = a; b < NUM_ERR_SRC; b++) begin
        row = $sformatf("      %0d,%0d:", a, b);
        for (int offset = 0; offset < 7; offset++) begin
          row = {row, (a == b && offset == 3) ? "  -" : $sformatf(" %2d", failed[a][b][offset])};
        end
        $display("%s", row);
      end
    end
  endtask

  task automatic run_all();
    build_map();
    test_reset_values();
    test_access_types();
    test_slverr();
    test_pstrb();
    test_config();
    test_status();
    test_error_log();
    test_irq();
    test_counters();
    test_counter_wrap();
    test_reset_midway();
    test_clock_gate();
    test_single_events();
    test_irq_idle();
    test_counter_stop();
    test_error_offsets();
    close_test();
  endtask

  // ---------------------------------------------------------------------------
  // Test list
  // ---------------------------------------------------------------------------

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fails  = 0;
    checks = 0;
    cycle  = 0;
    i_rst_n = 1'b0;
    idle_inputs();
    run_all();
    $display("regs unit testbench: %0d checks, %0d failed", checks, fails);
    if (fails == 0) $display("%0d passed, 0 failed", tests_run);
    else $display("%0d passed, %0d failed", tests_run - tests_failed, tests_failed);
    if (fails != 0) $error("regs unit testbench failed");
    $finish;
  end

endmodule
