// =============================================================================
// tb_link_reserve.sv  Reserved DAT credits of the RN data egress
// =============================================================================

module tb_link_reserve;

  import kh_pkg::*;

  localparam int SRC_BUF = 0;
  localparam int SRC_MEM = 1;
  localparam int RANDOM_CYCLES = 12000;
  localparam int DRAIN_LIMIT = 4000;

  localparam int PLAN_SEND = 0;
  localparam int PLAN_BACK = 1;
  localparam int PLAN_HALF = 2;

  logic i_clk = 1'b0;
  logic i_rst_n;

  always #1 i_clk = ~i_clk;

  // ---------------------------------------------------------------------------
  // Link ports
  // ---------------------------------------------------------------------------

  logic           [ NUM_RN-1:0] i_rn_rxlinkactivereq;
  logic           [ NUM_RN-1:0] o_rn_rxlinkactiveack;
  logic           [ NUM_RN-1:0] o_rn_txlinkactivereq;
  logic           [ NUM_RN-1:0] i_rn_txlinkactiveack;
  logic           [ NUM_RN-1:0] i_rn_rxreq_flitv;
  kh_req_flit_t   [ NUM_RN-1:0] i_rn_rxreq_flit;
  logic           [ NUM_RN-1:0] o_rn_rxreq_lcrdv;
  logic           [ NUM_RN-1:0] i_rn_rxrsp_flitv;
  kh_rsp_flit_t   [ NUM_RN-1:0] i_rn_rxrsp_flit;
  logic           [ NUM_RN-1:0] o_rn_rxrsp_lcrdv;
  logic           [ NUM_RN-1:0] i_rn_rxdat_flitv;
  kh_dat_flit_t   [ NUM_RN-1:0] i_rn_rxdat_flit;
  logic           [ NUM_RN-1:0] o_rn_rxdat_lcrdv;
  logic           [ NUM_RN-1:0] o_rn_txrsp_flitv;
  kh_rsp_flit_t   [ NUM_RN-1:0] o_rn_txrsp_flit;
  logic           [ NUM_RN-1:0] i_rn_txrsp_lcrdv;
  logic           [ NUM_RN-1:0] o_rn_txdat_flitv;
  kh_dat_flit_t   [ NUM_RN-1:0] o_rn_txdat_flit;
  logic           [ NUM_RN-1:0] i_rn_txdat_lcrdv;
  logic           [NUM_RNF-1:0] o_rnf_txsnp_flitv;
  kh_snp_flit_t   [NUM_RNF-1:0] o_rnf_txsnp_flit;
  logic           [NUM_RNF-1:0] i_rnf_txsnp_lcrdv;

  logic           [NUM_SNF-1:0] o_sn_txlinkactivereq;
  logic           [NUM_SNF-1:0] i_sn_txlinkactiveack;
  logic           [NUM_SNF-1:0] i_sn_rxlinkactivereq;
  logic           [NUM_SNF-1:0] o_sn_rxlinkactiveack;
  logic           [NUM_SNF-1:0] o_sn_txreq_flitv;
  kh_req_flit_t   [NUM_SNF-1:0] o_sn_txreq_flit;
  logic           [NUM_SNF-1:0] i_sn_txreq_lcrdv;
  logic           [NUM_SNF-1:0] o_sn_txdat_flitv;
  kh_dat_flit_t   [NUM_SNF-1:0] o_sn_txdat_flit;
  logic           [NUM_SNF-1:0] i_sn_txdat_lcrdv;
  logic           [NUM_SNF-1:0] i_sn_rxrsp_flitv;
  kh_rsp_flit_t   [NUM_SNF-1:0] i_sn_rxrsp_flit;
  logic           [NUM_SNF-1:0] o_sn_rxrsp_lcrdv;
  logic           [NUM_SNF-1:0] i_sn_rxdat_flitv;
  kh_dat_flit_t   [NUM_SNF-1:0] i_sn_rxdat_flit;
  logic           [NUM_SNF-1:0] o_sn_rxdat_lcrdv;

  logic           [ NUM_RN-1:0] o_req_valid;
  kh_req_flit_t   [ NUM_RN-1:0] o_req_flit;
  kh_req_tag_t    [ NUM_RN-1:0] o_req_tag;
  logic           [ NUM_RN-1:0] i_req_ready;
  logic           [ NUM_RN-1:0] o_rsp_valid;
  kh_rsp_flit_t   [ NUM_RN-1:0] o_rsp_flit;
  logic           [ NUM_RN-1:0] o_dat_valid;
  kh_dat_flit_t   [ NUM_RN-1:0] o_dat_flit;
  logic           [ NUM_RN-1:0] i_dat_ready;
  logic           [NUM_SNF-1:0] o_sn_rsp_valid;
  kh_rsp_flit_t   [NUM_SNF-1:0] o_sn_rsp_flit;
  logic           [NUM_SNF-1:0] o_sn_dat_valid;
  kh_dat_flit_t   [NUM_SNF-1:0] o_sn_dat_flit;
  logic           [NUM_SNF-1:0] i_sn_dat_ready;

  logic           [ NUM_RN-1:0] i_admit_rsp_valid;
  kh_rsp_flit_t   [ NUM_RN-1:0] i_admit_rsp_flit;
  logic           [ NUM_RN-1:0] o_admit_rsp_ready;
  logic           [ NUM_RN-1:0] i_pocq_rsp_valid;
  kh_rsp_flit_t   [ NUM_RN-1:0] i_pocq_rsp_flit;
  logic           [ NUM_RN-1:0] o_pocq_rsp_ready;
  logic           [NUM_SNF-1:0] i_mem_dat_valid;
  kh_dat_flit_t   [NUM_SNF-1:0] i_mem_dat_flit;
  kh_dmt_count_t  [NUM_SNF-1:0] o_mem_dat_count;
  logic           [ NUM_RN-1:0] o_fwd_pop;
  logic           [ NUM_RN-1:0] i_buf_dat_valid;
  kh_dat_flit_t   [ NUM_RN-1:0] i_buf_dat_flit;
  kh_dmt_count_t                o_buf_dat_count;
  logic           [ NUM_RN-1:0] i_buf_crd_take;
  kh_crd_back_t                 i_buf_crd_back;
  logic           [ NUM_RN-1:0] o_buf_crd_room;
  logic           [NUM_RNF-1:0] i_snp_valid;
  kh_snp_flit_t   [NUM_RNF-1:0] i_snp_flit;
  logic           [NUM_RNF-1:0] o_snp_ready;
  logic           [NUM_SNF-1:0] i_sn_req_valid;
  kh_req_flit_t   [NUM_SNF-1:0] i_sn_req_flit;
  logic           [NUM_SNF-1:0] o_sn_req_ready;
  logic           [NUM_SNF-1:0] i_sn_dat_valid;
  kh_dat_flit_t   [NUM_SNF-1:0] i_sn_dat_flit;
  logic           [NUM_SNF-1:0] o_sn_dat_ready;

  logic           [  QOS_W-1:0] i_qos_high_min;
  logic                         i_quiesce;
  kh_link_state_e [ NUM_RN-1:0] o_rn_rx_link;
  kh_link_state_e [ NUM_RN-1:0] o_rn_tx_link;
  kh_link_state_e [NUM_SNF-1:0] o_sn_rx_link;
  kh_link_state_e [NUM_SNF-1:0] o_sn_tx_link;
  logic                         o_rx_stopped;
  logic                         o_tx_stopped;
  logic           [ NUM_RN-1:0] o_rn_rx_run;
  logic                         o_links_stopped;
  logic                         o_idle;
  logic                         o_cg_en_ingress;
  logic                         o_cg_en_egress;
  logic                         o_err_valid;
  kh_err_evt_t                  o_err;

  kh_link u_dut (.*);

  // Reserved and held credits of each port, read inside the link
  logic [NUM_RN-1:0][CRD_W-1:0] res_seen;
  logic [NUM_RN-1:0][CRD_W-1:0] crd_seen;
  logic [NUM_RN-1:0]            turn_hold;

  for (genvar p = 0; p < NUM_RN; p++) begin : g_seen
    assign res_seen[p]  = u_dut.g_rn[p].u_tx_dat.g_reserve.res_r;
    assign crd_seen[p]  = u_dut.g_rn[p].u_tx_dat.crd_r;
    assign turn_hold[p] = u_dut.g_rn[p].u_tx_dat.g_reserve.turn_r &&
                          u_dut.merge_unreserved_wait[p];
  end

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------

  // A flow reserved by a take either sends its two beats, hands both back,
  // or sends one and hands one back
  typedef struct {
    int plan;
    int owed;
    int sent;
    int ready_at;
    bit hold;
  } flow_t;

  int    cycle;
  int    fails;
  int    checks;
  int    seed;

  // Partner of each port
  int    limit        [NUM_RN];
  bit    withhold     [NUM_RN];
  int    grant_rate   [NUM_RN];
  int    granted      [NUM_RN];
  int    returned     [NUM_RN];
  bit    lost         [NUM_RN];

  // Tracker and line buffers of each port
  int    demand       [NUM_RN];
  int    last_grant   [NUM_RN];
  bit    take_next    [NUM_RN];
  bit    room_prev    [NUM_RN];
  bit    auto_release [NUM_RN];
  int    release_max  [NUM_RN];
  flow_t flows        [NUM_RN][$];
  int    reserved     [NUM_RN];
  int    takes        [NUM_RN];
  int    backs        [NUM_RN];

  // Memory data, queued per port, and the beats seen by the partner
  int    mem_queue    [NUM_RN][$];
  int    mem_next_seq [NUM_RN];
  int    mem_seen_seq [NUM_RN];
  int    buf_next_seq [NUM_RN];
  int    buf_seen_seq [NUM_RN];
  int    mem_beats    [NUM_RN];
  int    buf_beats    [NUM_RN];
  int    first_buf_at [NUM_RN];
  int    first_mem_at [NUM_RN];
  int    mem_rr;
  int    over_cycles;
  int    limit_takes;
  int    hold_cycles;
  int    late_takes;
  int    early_takes;
  int    bypass_push  [NUM_RN];
  int    bypass_seen;

  function automatic int random_percent();
    return $urandom_range(99);
  endfunction

  function automatic kh_dat_flit_t make_beat(input int p, input int src, input int seq);
    kh_dat_flit_t flit;
    flit             = '0;
    flit.src_id      = NODE_HN;
    flit.tgt_id      = NODE_ID_W'(p);
    flit.opcode      = DAT_COMP_DATA;
    flit.data_id     = BEAT_W'(seq % BEATS);
    flit.data[7:0]   = 8'(src);
    flit.data[15:8]  = 8'(p);
    flit.data[47:16] = 32'(seq);
    return flit;
  endfunction

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      fails++;
      $display("FAIL: cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers, on the falling edge
  // ---------------------------------------------------------------------------

  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      i_rn_txlinkactiveack = '0;
      i_sn_txlinkactiveack = '0;
      i_rn_txdat_lcrdv     = '0;
      i_buf_crd_take       = '0;
      i_buf_crd_back       = '0;
      i_buf_dat_valid      = '0;
      i_buf_dat_flit       = '0;
      i_mem_dat_valid      = '0;
      i_mem_dat_flit       = '0;
    end else begin
      // Link partners: acknowledge when asked, drop once every credit is back
      for (int p = 0; p < NUM_RN; p++) begin
        if (o_rn_txlinkactivereq[p] && !i_rn_txlinkactiveack[p] && (random_percent() < 50))
          i_rn_txlinkactiveack[p] = 1'b1;
        else if (!o_rn_txlinkactivereq[p] && i_rn_txlinkactiveack[p] && (granted[p] == 0))
          i_rn_txlinkactiveack[p] = 1'b0;
        i_rn_txdat_lcrdv[p] = o_rn_txlinkactivereq[p] && i_rn_txlinkactiveack[p] &&
                              !withhold[p] && (granted[p] < limit[p]) &&
                              (random_percent() < grant_rate[p]);
      end
      for (int k = 0; k < NUM_SNF; k++) i_sn_txlinkactiveack[k] = o_sn_txlinkactivereq[k];

      // Tracker: a take follows the room flag of one cycle before (read in
      // the grant cycle) or two (registered first), three cycles apart
      i_buf_crd_take = '0;
      for (int p = 0; p < NUM_RN; p++) begin
        bit room_now;
        bit seen;
        bit early;
        room_now = o_buf_crd_room[p];
        early    = random_percent() < 50;
        seen     = early ? room_now : room_prev[p];
        i_buf_crd_take[p] = take_next[p];
        take_next[p] = 1'b0;
        if ((demand[p] > 0) && seen && (cycle - last_grant[p] >= 3)) begin
          flow_t flow;
          demand[p]--;
          last_grant[p] = cycle;
          take_next[p]  = 1'b1;
          if (early) early_takes++;
          else late_takes++;
          flow.plan     = PLAN_SEND;
          if (auto_release[p]) begin
            case ($urandom_range(5))
              0:       flow.plan = PLAN_BACK;
              1:       flow.plan = PLAN_HALF;
              default: flow.plan = PLAN_SEND;
            endcase
          end
          flow.owed     = BEATS;
          flow.sent     = 0;
          flow.hold     = !auto_release[p];
          flow.ready_at = cycle + 2 + $urandom_range(release_max[p]);
          flows[p].push_back(flow);
        end
        room_prev[p] = room_now;
      end

      // Line buffers: the oldest flow sends or hands back its beats
      i_buf_dat_valid = '0;
      i_buf_crd_back  = '0;
      for (int p = 0; p < NUM_RN; p++) begin
        if ((flows[p].size() > 0) && !flows[p][0].hold && (flows[p][0].ready_at <= cycle)) begin
          bit send;
          send = (flows[p][0].plan == PLAN_SEND) ||
                 ((flows[p][0].plan == PLAN_HALF) && (flows[p][0].sent == 0));
          if (send && (int'(o_buf_dat_count[p]) < BEATS) && (random_percent() < 80)) begin
            i_buf_dat_valid[p] = 1'b1;
            i_buf_dat_flit[p]  = make_beat(p, SRC_BUF, buf_next_seq[p]);
            buf_next_seq[p]++;
            flows[p][0].owed--;
            flows[p][0].sent++;
            if (flows[p][0].owed == 0) void'(flows[p].pop_front());
          end else if (!send) begin
            i_buf_crd_back[p] = CRD_BACK_W'(flows[p][0].owed);
            void'(flows[p].pop_front());
          end
        end
      end

      // Memory data: each SN-F port sends one beat a cycle into a FIFO it has
      // counted room in, taking turns among the ports it serves. A port's
      // data comes from one SN-F port, so its beats stay in order.
      i_mem_dat_valid = '0;
      for (int k = 0; k < NUM_SNF; k++) begin
        for (int j = 0; j < NUM_RN; j++) begin
          int p;
          p = (mem_rr + j) % NUM_RN;
          if (!i_mem_dat_valid[k] && ((p % NUM_SNF) == k) && (mem_queue[p].size() > 0) &&
              (int'(o_mem_dat_count[k][p]) < DMT_DEPTH)) begin
            i_mem_dat_valid[k] = 1'b1;
            i_mem_dat_flit[k]  = make_beat(p, SRC_MEM, mem_queue[p].pop_front());
            if ((int'(o_mem_dat_count[k][p]) == 0) && (bypass_push[p] == -1))
              bypass_push[p] = cycle;
          end
        end
      end
      mem_rr = (mem_rr + 1) % NUM_RN;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitor, on the rising edge
  // ---------------------------------------------------------------------------

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int p = 0; p < NUM_RN; p++) begin
        int credits_after;
        int reserved_after;

        // Partner's view of the data flits
        if (o_rn_txdat_flitv[p]) begin
          kh_dat_flit_t flit;
          flit = o_rn_txdat_flit[p];
          check(granted[p] > 0, $sformatf("port %0d: flit without a credit", p));
          if (flit.opcode == DAT_LCRD_RETURN) begin
            returned[p]++;
            lost[p] = 1'b1;
          end else if (int'(flit.data[7:0]) == SRC_BUF) begin
            check(reserved[p] > 0, $sformatf("port %0d: line-buffer beat with no reservation", p));
            check(int'(flit.data[47:16]) == buf_seen_seq[p], $sformatf(
                  "port %0d: line-buffer beat %0d out of order, %0d expected", p,
                  flit.data[47:16], buf_seen_seq[p]));
            buf_seen_seq[p]++;
            buf_beats[p]++;
            reserved[p]--;
            if (first_buf_at[p] < 0) first_buf_at[p] = cycle;
          end else begin
            check(granted[p] > reserved[p], $sformatf(
                  "port %0d: memory beat with %0d credits held and %0d reserved", p, granted[p],
                  reserved[p]));
            check(int'(flit.data[47:16]) == mem_seen_seq[p], $sformatf(
                  "port %0d: memory beat %0d out of order, %0d expected", p, flit.data[47:16],
                  mem_seen_seq[p]));
            if ((bypass_push[p] == cycle) && (int'(flit.data[47:16]) == mem_seen_seq[p]))
              bypass_seen++;
            mem_seen_seq[p]++;
            mem_beats[p]++;
            if (first_mem_at[p] < 0) first_mem_at[p] = cycle;
          end
          granted[p]--;
        end
        if (i_rn_txdat_lcrdv[p]) granted[p]++;

        // Reservations as the line buffers report them
        if (i_buf_crd_take[p]) begin
          reserved[p] += BEATS;
          takes[p]++;
        end
        reserved[p] -= int'(i_buf_crd_back[p]);
        backs[p]    += int'(i_buf_crd_back[p]);
        check(reserved[p] >= 0, $sformatf("port %0d: more handed back than reserved", p));

        // While no credit has gone back, the reservations fit the credits
        credits_after  = granted[p];
        reserved_after = reserved[p];
        if (lost[p] && (reserved_after <= credits_after)) lost[p] = 1'b0;
        if (i_buf_crd_take[p] && !lost[p]) begin
          check(reserved_after <= credits_after, $sformatf(
                "port %0d: take leaves %0d reserved on %0d credits", p, reserved_after,
                credits_after));
          if (reserved_after == credits_after) limit_takes++;
        end
        if ((reserved_after > credits_after) && (o_rn_tx_link[p] == LINK_RUN)) over_cycles++;
        if (turn_hold[p]) hold_cycles++;
      end
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // The sequence moves just after a rising edge, once the monitor has
  // counted it, so it never races the drivers of the falling edge
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge i_clk);
    #0.5;
  endtask

  task automatic queue_mem(input int p, input int lines);
    for (int i = 0; i < lines * BEATS; i++) begin
      mem_queue[p].push_back(mem_next_seq[p]);
      mem_next_seq[p]++;
    end
  endtask

  task automatic release_flows(input int p, input int count);
    int done;
    done = 0;
    for (int i = 0; (i < flows[p].size()) && (done < count); i++) begin
      if (flows[p][i].hold) begin
        flows[p][i].hold     = 1'b0;
        flows[p][i].ready_at = cycle;
        done++;
      end
    end
  endtask

  task automatic set_plan(input int p, input int index, input int plan);
    flows[p][index].plan = plan;
  endtask

  task automatic wait_credits(input int p, input int n);
    int spent;
    spent = 0;
    while ((granted[p] < n) && (spent < 200)) begin
      wait_cycles(1);
      spent++;
    end
    check(granted[p] >= n, $sformatf("port %0d: partner granted %0d of %0d credits", p,
          granted[p], n));
  endtask

  task automatic wait_takes(input int p, input int n);
    int spent;
    spent = 0;
    while ((takes[p] < n) && (spent < 200)) begin
      wait_cycles(1);
      spent++;
    end
    check(takes[p] >= n, $sformatf("port %0d: %0d of %0d takes made", p, takes[p], n));
  endtask

  function automatic bit port_quiet(input int p);
    return (flows[p].size() == 0) && (demand[p] == 0) && (mem_queue[p].size() == 0) &&
           (mem_seen_seq[p] == mem_next_seq[p]) && (buf_seen_seq[p] == buf_next_seq[p]);
  endfunction

  task automatic drain(input string what);
    int  spent;
    bit  quiet;
    spent = 0;
    do begin
      quiet = 1'b1;
      for (int p = 0; p < NUM_RN; p++) quiet = quiet && port_quiet(p);
      if (!quiet) wait_cycles(1);
      spent++;
    end while (!quiet && (spent < DRAIN_LIMIT));
    for (int p = 0; p < NUM_RN; p++) begin
      check(port_quiet(p), $sformatf(
            "%s: port %0d left %0d flows, %0d takes, memory %0d/%0d, line buffers %0d/%0d", what,
            p, flows[p].size(), demand[p], mem_seen_seq[p], mem_next_seq[p], buf_seen_seq[p],
            buf_next_seq[p]));
      check(reserved[p] == 0, $sformatf("%s: port %0d keeps %0d reserved", what, p,
            reserved[p]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  // A reservation on a port that grants two credits holds both, so memory
  // data waits while the line-buffer line passes it
  task automatic case_reserved_passes();
    int p;
    p = 1;
    wait_credits(p, 2);
    wait_cycles(4);
    check(o_buf_crd_room[p], "port 1: no room with two credits held");
    demand[p] = 1;
    wait_takes(p, 1);
    wait_cycles(2);
    queue_mem(p, 1);
    wait_cycles(30);
    check(mem_beats[p] == 0, $sformatf("port 1: %0d memory beats sent on reserved credits",
          mem_beats[p]));
    check(!o_buf_crd_room[p], "port 1: room offered with every credit reserved");
    check((res_seen[p] == CRD_W'(2)) && (crd_seen[p] == CRD_W'(2)),
          $sformatf("port 1: link holds %0d credits with %0d reserved", crd_seen[p],
          res_seen[p]));
    release_flows(p, 1);
    wait_cycles(40);
    check(buf_beats[p] == BEATS, "port 1: reserved line not sent");
    check(mem_beats[p] == BEATS, "port 1: memory line not sent after the reserved line");
    check(first_mem_at[p] > first_buf_at[p], "port 1: memory beat ahead of the reserved line");
    check(o_buf_crd_room[p], "port 1: room not offered again");
  endtask

  // Two reservations hold all four credits of a port; memory data waits at
  // credits equal to reservations and leaves once one line has gone
  task automatic case_blocked_at_limit();
    int p;
    int mem_before;
    p = 2;
    wait_credits(p, 4);
    demand[p] = 2;
    wait_takes(p, 2);
    wait_cycles(2);
    queue_mem(p, 2);
    wait_cycles(30);
    check(mem_beats[p] == 0, "port 2: memory beat at credits equal to reservations");
    check(crd_seen[p] == res_seen[p], $sformatf("port 2: %0d credits held, %0d reserved",
          crd_seen[p], res_seen[p]));
    release_flows(p, 1);
    wait_cycles(40);
    check(buf_beats[p] == BEATS, "port 2: first reserved line not sent");
    check(mem_beats[p] == 2 * BEATS, "port 2: memory data not sent on the returned credits");
    check(int'(res_seen[p]) == BEATS, "port 2: second reservation lost");
    mem_before = mem_beats[p];
    queue_mem(p, 1);
    wait_cycles(30);
    check(mem_beats[p] == mem_before + BEATS, "port 2: memory data held with credits spare");
    release_flows(p, 1);
    wait_cycles(20);
    check(buf_beats[p] == 2 * BEATS, "port 2: second reserved line not sent");
  endtask

  // Handed-back reservations free their credits for memory data at once
  task automatic case_back();
    int p;
    p = 3;
    wait_credits(p, 2);
    demand[p] = 1;
    wait_takes(p, 1);
    queue_mem(p, 1);
    wait_cycles(20);
    check(mem_beats[p] == 0, "port 3: memory beat on reserved credits");
    set_plan(p, 0, PLAN_BACK);
    release_flows(p, 1);
    wait_cycles(8);
    check(backs[p] == BEATS, "port 3: reservation not handed back");
    check(mem_beats[p] == BEATS, "port 3: memory data not sent within six cycles of the back");
    check(res_seen[p] == '0, "port 3: reserved count left after the back");
    demand[p] = 1;
    wait_takes(p, 2);
    set_plan(p, 0, PLAN_HALF);
    release_flows(p, 1);
    wait_cycles(20);
    check((backs[p] == BEATS + 1) && (buf_beats[p] == 1), "port 3: half-sent flow wrong");
    check(res_seen[p] == '0, "port 3: reserved count left after the half back");
  endtask

  // The link deactivates with a reservation outstanding and returns every
  // credit. After reactivation the returning credits go to the reserved line
  // first, and memory data only uses credits above the reservation.
  task automatic case_deactivate();
    int p;
    p = 4;
    limit[p] = 4;
    wait_credits(p, 4);
    demand[p] = 1;
    wait_takes(p, 1);
    wait_cycles(4);
    i_quiesce = 1'b1;
    wait_cycles(40);
    check(o_rn_tx_link[p] == LINK_STOP, "port 4: transmit link not stopped");
    check(returned[p] >= 2, $sformatf("port 4: %0d credits returned by flits", returned[p]));
    check(granted[p] == 0, $sformatf("port 4: %0d credits kept in STOP", granted[p]));
    check(int'(res_seen[p]) == BEATS, "port 4: reservation lost over the stop");
    check(!o_buf_crd_room[p], "port 4: room offered in STOP");
    grant_rate[p] = 0;
    queue_mem(p, 1);
    i_quiesce = 1'b0;
    wait_cycles(20);
    check(o_rn_tx_link[p] == LINK_RUN, "port 4: transmit link not running again");
    release_flows(p, 1);
    // One credit at a time: the reserved line takes the first two
    for (int i = 0; i < BEATS; i++) begin
      grant_rate[p] = 100;
      wait_cycles(1);
      grant_rate[p] = 0;
      wait_cycles(12);
      check(mem_beats[p] == 0, "port 4: memory beat before the reserved line after the restart");
    end
    check(buf_beats[p] == BEATS, "port 4: reserved line not sent on the first credits");
    grant_rate[p] = 100;
    wait_cycles(30);
    check(mem_beats[p] == BEATS, "port 4: memory data not sent after the reserved line");
    check(res_seen[p] == '0, "port 4: reserved count left after the restart");
  endtask

  // Memory data that meets an empty FIFO with spare credits leaves in the
  // cycle it arrives
  task automatic case_bypass();
    int p;
    p = 6;
    wait_credits(p, limit[p]);
    wait_cycles(10);
    bypass_seen    = 0;
    bypass_push[p] = -1;
    queue_mem(p, 1);
    wait_cycles(10);
    check(bypass_seen >= 1, "port 6: memory beat not sent in its arrival cycle");
    bypass_push[p] = -2;
  endtask

  // Two credits, a long stream of memory data and a stream of reservations:
  // the reservations are all made while memory data still streams, and
  // memory data keeps leaving while they are made
  task automatic case_short_credits();
    int p;
    int spent;
    int mem_during;
    p = 5;
    limit[p]        = 2;
    auto_release[p] = 1'b1;
    release_max[p]  = 4;
    queue_mem(p, 100);
    wait_cycles(20);
    mem_during = mem_beats[p];
    wait_cycles(200);
    $display("reserve unit testbench: two credits, no take asked: %0d memory beats in 200 cycles",
             mem_beats[p] - mem_during);
    mem_during = mem_beats[p];
    demand[p]  = 20;
    spent      = 0;
    while (((demand[p] > 0) || (flows[p].size() > 0)) && (spent < 3000)) begin
      wait_cycles(1);
      spent++;
    end
    mem_during = mem_beats[p] - mem_during;
    check((demand[p] == 0) && (mem_queue[p].size() > 0), $sformatf(
          "port 5: %0d of 20 reservations left when memory data ran out", demand[p]));
    check(mem_during >= 20, $sformatf("port 5: %0d memory beats sent beside 20 reservations",
          mem_during));
    $display("reserve unit testbench: two credits: 20 takes in %0d cycles beside %0d memory beats",
             spent, mem_during);
    spent = 0;
    while ((mem_queue[p].size() > 0) && (spent < 3000)) begin
      wait_cycles(1);
      spent++;
    end
    wait_cycles(40);
  endtask

  // Random traffic on every port, with ports that withhold their credits
  task automatic case_random();
    int credit_choice[5] = '{2, 3, 4, 8, 15};
    for (int p = 0; p < NUM_RN; p++) begin
      limit[p]        = credit_choice[$urandom_range(4)];
      grant_rate[p]   = 30 + $urandom_range(70);
      auto_release[p] = 1'b1;
      release_max[p]  = 30;
    end
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      for (int p = 0; p < NUM_RN; p++) begin
        if ((random_percent() < 4) && (mem_queue[p].size() < 8)) queue_mem(p, 1);
        if ((random_percent() < 3) && (demand[p] < 4)) demand[p]++;
        if (random_percent() < 1) withhold[p] = !withhold[p];
      end
      if ((c % 3000) == 1500) i_quiesce = 1'b1;
      if ((c % 3000) == 1600) i_quiesce = 1'b0;
      wait_cycles(1);
    end
    for (int p = 0; p < NUM_RN; p++) withhold[p] = 1'b0;
    i_quiesce = 1'b0;
  endtask

  // Once everything has left, every flag settles and the egress gates close
  task automatic check_idle(input string what);
    int open_cycles;
    wait_cycles(32);
    open_cycles = 0;
    for (int i = 0; i < 64; i++) begin
      if (o_cg_en_egress) open_cycles++;
      for (int p = 0; p < NUM_RN; p++) begin
        if ((granted[p] >= BEATS) && (o_rn_tx_link[p] == LINK_RUN))
          check(o_buf_crd_room[p], $sformatf("%s: port %0d idle with %0d credits and no room",
                what, p, granted[p]));
        else check(!o_buf_crd_room[p], $sformatf("%s: port %0d offers room with %0d credits",
                   what, p, granted[p]));
      end
      wait_cycles(1);
    end
    check(open_cycles == 0, $sformatf("%s: egress enable high in %0d idle cycles", what,
          open_cycles));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    i_rn_rxlinkactivereq = '0;
    i_rn_rxreq_flitv     = '0;
    i_rn_rxreq_flit      = '0;
    i_rn_rxrsp_flitv     = '0;
    i_rn_rxrsp_flit      = '0;
    i_rn_rxdat_flitv     = '0;
    i_rn_rxdat_flit      = '0;
    i_rn_txrsp_lcrdv     = '0;
    i_rnf_txsnp_lcrdv    = '0;
    i_sn_rxlinkactivereq = '0;
    i_sn_txreq_lcrdv     = '0;
    i_sn_txdat_lcrdv     = '0;
    i_sn_rxrsp_flitv     = '0;
    i_sn_rxrsp_flit      = '0;
    i_sn_rxdat_flitv     = '0;
    i_sn_rxdat_flit      = '0;
    i_req_ready          = '0;
    i_dat_ready          = '0;
    i_sn_dat_ready       = '0;
    i_admit_rsp_valid    = '0;
    i_admit_rsp_flit     = '0;
    i_pocq_rsp_valid     = '0;
    i_pocq_rsp_flit      = '0;
    i_snp_valid          = '0;
    i_snp_flit           = '0;
    i_sn_req_valid       = '0;
    i_sn_req_flit        = '0;
    i_sn_dat_valid       = '0;
    i_sn_dat_flit        = '0;
    i_qos_high_min       = '0;
    i_quiesce            = 1'b0;

    for (int p = 0; p < NUM_RN; p++) begin
      limit[p]        = 2;
      grant_rate[p]   = 100;
      last_grant[p]   = -10;
      release_max[p]  = 0;
      first_mem_at[p] = -1;
      first_buf_at[p] = -1;
      bypass_push[p]  = -2;
    end
    limit[2]  = 4;
    limit[6]  = LINK_CREDITS_MAX;
    limit[7]  = 1;
    limit[8]  = 3;
    limit[11] = LINK_CREDITS_MAX;

    i_rst_n = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    wait_cycles(30);

    case_reserved_passes();
    case_blocked_at_limit();
    case_back();
    case_bypass();
    check_idle("after the directed cases");
    case_deactivate();
    case_short_credits();
    drain("directed cases");
    check_idle("after the short-credit case");
    case_random();
    drain("random traffic");
    check_idle("after random traffic");

    // The cases reached the corners they are there for
    check(over_cycles > 0, "no reservation outlived a credit return in RUN");
    check(limit_takes > 0, "no take reserved the last spare credits");
    check(hold_cycles > 0, "the room flag never held memory data back");
    check((early_takes > 0) && (late_takes > 0), "takes used only one of the two flag timings");
    $display("reserve unit testbench: %0d takes, %0d beats handed back, %0d line-buffer beats",
             takes.sum(), backs.sum(), buf_beats.sum());
    $display("reserve unit testbench: %0d memory beats, %0d takes at the limit",
             mem_beats.sum(), limit_takes);
    $display("reserve unit testbench: %0d cycles reserved above the credits, %0d held for the flag",
             over_cycles, hold_cycles);
    $display("reserve unit testbench: %0d checks, %0d failed", checks, fails);
    if (fails == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    if (fails != 0) $error("reserve unit testbench failed");
    $finish;
  end

endmodule
