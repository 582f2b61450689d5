// =============================================================================
// kh_link_rx_chan.sv  Credited receive channel with ingress buffer
// =============================================================================

module kh_link_rx_chan #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = kh_pkg::LINK_CREDITS,
    parameter  bit EVENT = 1'b0,
    parameter  bit HEAD_PAIR = 1'b0,
    parameter  int TAG_W = 1,
    parameter  logic [WIDTH-1:0] HEAD_MASK = '0,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_gclk,
    input  logic             i_cg_en,
    input  logic             i_rst_n,
    input  logic             i_run,
    input  logic             i_flitv,
    input  logic [WIDTH-1:0] i_flit,
    input  logic             i_lcrd_return,
    input  logic             i_drop,
    output logic             o_lcrdv,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_flit,
    input  logic             i_ready,
    output logic             o_push,
    output logic             o_no_credit,
    output logic             o_crd_clear,
    output logic             o_busy
);

  logic [CNT_W-1:0] crd_out_r;
  logic [CNT_W-1:0] crd_out_nxt;
  logic             offer_r;
  logic             offer_nxt;
  logic             take;
  logic [CNT_W-1:0] occupancy;
  logic [CNT_W-1:0] occupancy_nxt;
  logic [  CNT_W:0] claimed_nxt;
  logic             late_release;
  /* verilator lint_off UNUSEDSIGNAL */  // the event stage has no order check
  logic             pop;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Credit grant
  // ---------------------------------------------------------------------------

  // Gated by reset itself, so that no credit leaves in the first reset cycle
  assign o_lcrdv     = offer_r && i_run && i_rst_n;
  assign take        = i_flitv && (crd_out_r != '0);

  // A credit return or a dropped flit hands its credit back and takes no slot
  assign o_push      = take && !i_lcrd_return && !i_drop;
  assign o_no_credit = i_flitv && (crd_out_r == '0);
  assign o_crd_clear = (crd_out_r == '0);

  // A slot released by a late pop adds its credit at the last gate
  assign crd_out_nxt = crd_out_r + CNT_W'(o_lcrdv) - CNT_W'(take);
  assign claimed_nxt = (CNT_W + 1)'(crd_out_nxt) + (CNT_W + 1)'(occupancy_nxt);
  assign offer_nxt   = (claimed_nxt < (CNT_W + 1)'(DEPTH)) ||
                       (late_release && (claimed_nxt == (CNT_W + 1)'(DEPTH)));

  // The offer resets to its value for an empty channel with no credit out.
  // Reset low, it would rise in the first idle cycle after reset with the
  // clock gated off.
  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      crd_out_r <= '0;
      offer_r   <= 1'b1;
    end else begin
      crd_out_r <= crd_out_nxt;
      offer_r   <= offer_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Ingress storage
  // ---------------------------------------------------------------------------

  generate
    if (EVENT) begin : g_event
      // The consumer takes the flit in the cycle it is valid, so one stage
      // holds it and never counts against the credits.
      logic             valid_r;
      logic [WIDTH-1:0] flit_r;

      always_ff @(posedge i_gclk) begin
        if (!i_rst_n) begin
          valid_r <= 1'b0;
        end else begin
          valid_r <= o_push;
        end
      end

      always_ff @(posedge i_gclk) begin
        if (o_push) flit_r <= i_flit;
      end

      assign o_valid       = valid_r;
      assign o_flit        = flit_r;
      assign pop           = valid_r;
      assign occupancy     = '0;
      assign occupancy_nxt = '0;
      assign late_release  = 1'b0;
      assign o_busy        = valid_r;

      logic unused_ready;
      assign unused_ready = i_ready;

`ifndef SYNTHESIS
      a_event_taken :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_ready);
      a_cg_hold_event :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((o_push != valid_r) || (o_push && (i_flit != flit_r))) |-> i_cg_en)
      else $error("receive event stage changes with the channel clock enable low");
`endif
    end else if (HEAD_PAIR) begin : g_pair
      // Two head slots ahead of a ring. The consumer sees the older slot,
      // and its ready moves only the slot valid bits, the older-slot
      // registers, the count and the offer. A free slot is written from the
      // ring, or from the port when the ring is empty, so no flit register
      // waits for the ready.
      localparam int RING = DEPTH - 2;
      localparam int PTR_W = (RING > 1) ? $clog2(RING) : 1;
      localparam int RING_W = $clog2(RING + 1);
      localparam int FLIT_W = WIDTH - TAG_W;

      logic [       1:0][WIDTH-1:0] slot_r;
      logic [       1:0]            slot_valid_r;
      logic [       1:0]            slot_valid_nxt;
      logic                         older_r;
      logic                         older_nxt;
      logic [ TAG_W-1:0]            head_tag_r;
      logic [ TAG_W-1:0]            head_tag_nxt;
      logic [ TAG_W-1:0]            fill_tag;
      logic [ WIDTH-1:0]            ring_r         [RING];
      logic [ WIDTH-1:0]            ring_head;
      logic [ PTR_W-1:0]            wr_ptr;
      logic [RING_W-1:0]            ring_count_r;
      logic [RING_W-1:0]            ring_count_nxt;
      logic [ CNT_W-1:0]            count_r;
      logic [ CNT_W-1:0]            count_nxt;
      logic                         ring_any;
      logic                         both_valid;
      logic                         fill;
      logic                         fill_slot;
      logic [ WIDTH-1:0]            fill_flit;
      logic                         ring_push;
      logic                         ring_pop;

      if (DEPTH < 3) begin : g_depth_check
        $error("a head pair needs at least one ring entry behind it");
      end

      // Head and pop
      assign o_valid    = slot_valid_r != '0;
      assign o_flit     = {head_tag_r, slot_r[older_r][FLIT_W-1:0]};
      assign pop        = i_ready && o_valid;

      // Fill and ring from registered state and the arriving flit only. The
      // free slot is the older one when both are free, else the other one.
      assign ring_any   = ring_count_r != '0;
      assign both_valid = slot_valid_r == '1;
      assign fill       = !both_valid && (ring_any || o_push);
      assign fill_slot  = older_r ^ slot_valid_r[older_r];
      assign fill_flit  = ring_any ? ring_head : i_flit;
      assign ring_push  = o_push && (both_valid || ring_any);
      assign ring_pop   = fill && ring_any;

      always_comb begin
        for (int s = 0; s < 2; s++) begin
          slot_valid_nxt[s] = (slot_valid_r[s] && !(pop && (older_r == 1'(s)))) ||
                              (fill && (fill_slot == 1'(s)));
        end
      end

      assign older_nxt      = older_r ^ pop;
      assign ring_count_nxt = ring_count_r + RING_W'(ring_push) - RING_W'(ring_pop);
      assign count_nxt      = count_r + CNT_W'(o_push) - CNT_W'(pop);

      always_ff @(posedge i_gclk) begin
        if (!i_rst_n) begin
          slot_valid_r <= '0;
          older_r      <= 1'b0;
          ring_count_r <= '0;
          count_r      <= '0;
        end else begin
          slot_valid_r <= slot_valid_nxt;
          older_r      <= older_nxt;
          ring_count_r <= ring_count_nxt;
          count_r      <= count_nxt;
        end
      end

      // Ring pointers
      if (RING > 1) begin : g_ptr
        logic [PTR_W-1:0] rd_ptr_r;
        logic [PTR_W-1:0] wr_ptr_r;

        function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
          if (ptr == PTR_W'(RING - 1)) return '0;
          return ptr + 1'b1;
        endfunction

        always_ff @(posedge i_gclk) begin
          if (!i_rst_n) begin
            rd_ptr_r <= '0;
            wr_ptr_r <= '0;
          end else begin
            if (ring_pop) rd_ptr_r <= next_ptr(rd_ptr_r);
            if (ring_push) wr_ptr_r <= next_ptr(wr_ptr_r);
          end
        end

        assign ring_head = ring_r[rd_ptr_r];
        assign wr_ptr    = wr_ptr_r;
      end else begin : g_no_ptr
        assign ring_head = ring_r[0];
        assign wr_ptr    = '0;
      end

      // The ingress bits of the older slot are held in a register of their
      // own, so that the consumer's decision on them starts at a flop. After
      // a pop the other slot, or the flit filling it, becomes the older one.
      // Both outcomes are formed from registers and the arriving flit, and the
      // consumer's ready picks between them at the last gate.
      logic [TAG_W-1:0] tag_after_pop;
      logic [TAG_W-1:0] tag_kept;

      assign fill_tag      = fill_flit[WIDTH-1-:TAG_W];
      assign tag_after_pop = slot_valid_r[!older_r] ? slot_r[!older_r][WIDTH-1-:TAG_W] : fill_tag;
      assign tag_kept      = (fill && !slot_valid_r[older_r]) ? fill_tag : head_tag_r;
      assign head_tag_nxt  = pop ? tag_after_pop : tag_kept;

      // Storage is not reset, and is read only behind a valid bit
      always_ff @(posedge i_gclk) begin
        for (int s = 0; s < 2; s++) begin
          if (fill && (fill_slot == 1'(s))) slot_r[s] <= fill_flit;
        end
        if (ring_push) ring_r[wr_ptr] <= i_flit;
        head_tag_r <= head_tag_nxt;
      end

      // The pop enters the offer at its last gate
      assign occupancy     = count_r;
      assign occupancy_nxt = count_r + CNT_W'(o_push);
      assign late_release  = pop;
      assign o_busy        = count_r != '0;

`ifndef SYNTHESIS
      a_no_overflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!o_push || (count_r != CNT_W'(DEPTH))) &&
        (!ring_push || ring_pop || (ring_count_r != RING_W'(RING))));
      a_older_valid :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> slot_valid_r[older_r])
      else $error("a head slot is valid while the older slot is empty");
      a_ring_behind :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_any |-> slot_valid_r[older_r])
      else $error("the ring holds a flit while the older slot is empty");
      a_count :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r == CNT_W'(slot_valid_r[0]) + CNT_W'(slot_valid_r[1]) + CNT_W'(ring_count_r));
      a_head_tag :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid |-> (head_tag_r == slot_r[older_r][WIDTH-1-:TAG_W]))
      else $error("held ingress bits differ from those of the older slot");
      a_valid_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_valid && !i_ready) |=> (o_valid && $stable(
          o_flit
      )));
      a_cg_hold_head :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((slot_valid_nxt != slot_valid_r) || (older_nxt != older_r) ||
         (ring_count_nxt != ring_count_r) || (count_nxt != count_r) || fill || ring_push ||
         (head_tag_nxt != head_tag_r)) |-> i_cg_en)
      else $error("receive buffer changes with the channel clock enable low");
`endif
    end else begin : g_buffer
      // A ring with one-hot pointers. Each flit is written once, at the write
      // pointer, and read where it lies, so the consumer's ready moves only
      // the read pointer, the count and the offer. Each entry is on a clock
      // gate of its own, open only in the cycle that writes it.
      logic [WIDTH-1:0] entry_flit  [DEPTH];
      logic [DEPTH-1:0] entry_write;
      logic [DEPTH-1:0] entry_cg_en;
      logic [DEPTH-1:0] entry_gclk;
      logic [DEPTH-1:0] rd_sel_r;
      logic [DEPTH-1:0] rd_sel_nxt;
      logic [DEPTH-1:0] wr_sel_r;
      logic [DEPTH-1:0] wr_sel_nxt;
      logic [CNT_W-1:0] count_r;
      logic [CNT_W-1:0] count_nxt;

      if (DEPTH < 2) begin : g_depth_check
        $error("a data buffer needs at least two entries");
      end

      // Head and pop. The bits of HEAD_MASK come from a register that holds
      // them for the head entry, so the consumer's decision on them starts at
      // a flop and not behind the read select.
      logic [WIDTH-1:0] head_r;
      logic [WIDTH-1:0] head_nxt;
      logic [WIDTH-1:0] next_flit;
      logic             head_load;

      always_comb begin
        o_flit    = '0;
        next_flit = '0;
        for (int e = 0; e < DEPTH; e++) begin
          if (rd_sel_r[e]) o_flit = o_flit | entry_flit[e];
          if (rd_sel_r[e]) next_flit = next_flit | entry_flit[(e+1)%DEPTH];
        end
        o_flit = (o_flit & ~HEAD_MASK) | (head_r & HEAD_MASK);
      end

      // After a pop the next entry is the head, or the arriving flit when the
      // buffer held one alone. An empty buffer takes the arriving flit.
      assign head_load = pop || ((count_r == '0) && o_push);
      assign head_nxt  = (pop && (count_r > CNT_W'(1))) ? next_flit : i_flit;

      always_ff @(posedge i_gclk) begin
        if (head_load) head_r <= head_nxt & HEAD_MASK;
      end

      assign o_valid    = count_r != '0;
      assign pop        = i_ready && o_valid;
      assign count_nxt  = count_r + CNT_W'(o_push) - CNT_W'(pop);

      // Pointers
      assign rd_sel_nxt = pop ? {rd_sel_r[DEPTH-2:0], rd_sel_r[DEPTH-1]} : rd_sel_r;
      assign wr_sel_nxt = o_push ? {wr_sel_r[DEPTH-2:0], wr_sel_r[DEPTH-1]} : wr_sel_r;

      always_ff @(posedge i_gclk) begin
        if (!i_rst_n) begin
          rd_sel_r <= DEPTH'(1);
          wr_sel_r <= DEPTH'(1);
          count_r  <= '0;
        end else begin
          rd_sel_r <= rd_sel_nxt;
          wr_sel_r <= wr_sel_nxt;
          count_r  <= count_nxt;
        end
      end

      // Every flit that takes a credit is written at the write pointer, which
      // a dropped flit or a credit return leaves in place, so the late drop
      // decision reaches the pointer and the count alone. The entry's gate
      // opens on the same condition, which is a port valid and two flops.
      for (genvar e = 0; e < DEPTH; e++) begin : g_entry
        logic [WIDTH-1:0] entry_r;

        assign entry_write[e] = take && wr_sel_r[e];
        assign entry_cg_en[e] = take && wr_sel_r[e];

        kh_clkgate u_cg (
            .i_clk    (i_clk),
            .i_rst_n  (i_rst_n),
            .i_en     (entry_cg_en[e]),
            .i_test_en(1'b0),
            .o_gclk   (entry_gclk[e])
        );

        // Storage is not reset, and is read only behind the count
        always_ff @(posedge entry_gclk[e]) begin
          if (entry_write[e]) entry_r <= i_flit;
        end

        assign entry_flit[e] = entry_r;
      end

      // The pop enters the offer at its last gate
      assign occupancy     = count_r;
      assign occupancy_nxt = count_r + CNT_W'(o_push);
      assign late_release  = pop;
      assign o_busy        = count_r != '0;

`ifndef SYNTHESIS
      a_no_overflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take |-> (count_r != CNT_W'(DEPTH)));
      a_pointers :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $onehot(rd_sel_r) && $onehot(wr_sel_r) &&
        ((rd_sel_r == wr_sel_r) == ((count_r == '0) || (count_r == CNT_W'(DEPTH)))))
      else $error("data buffer pointers disagree with its count");
      a_valid_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_valid && !i_ready) |=> (o_valid && $stable(
          o_flit
      )));
      a_head_bits :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid |-> ((head_r & HEAD_MASK) == (entry_flit[$clog2(rd_sel_r)] & HEAD_MASK)))
      else $error("held head bits differ from those of the head entry");
      a_cg_hold_buffer :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((rd_sel_nxt != rd_sel_r) || (wr_sel_nxt != wr_sel_r) || (count_nxt != count_r) ||
         head_load) |->
        i_cg_en)
      else $error("receive buffer changes with the channel clock enable low");
      for (genvar e = 0; e < DEPTH; e++) begin : g_entry_check
        a_cg_hold_entry :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          entry_write[e] |-> entry_cg_en[e])
        else $error("data buffer entry written with its clock enable low");
      end
`endif
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((CNT_W + 1)'(crd_out_r) + (CNT_W + 1)'(occupancy)) <= (CNT_W + 1)'(DEPTH));
  a_lcrdv_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lcrdv |-> i_run);
  a_cg_hold_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((crd_out_nxt != crd_out_r) || (offer_nxt != offer_r)) |-> i_cg_en)
  else $error("receive credit count changes with the channel clock enable low");

  // Flits taken by a buffered channel, oldest first
  if (!EVENT) begin : g_order
    logic [WIDTH-1:0] order_q    [$];
    logic             order_any;
    logic [WIDTH-1:0] order_head;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        order_q.delete();
      end else begin
        if (pop && (order_q.size() != 0)) void'(order_q.pop_front());
        if (o_push) order_q.push_back(i_flit);
      end
    end

    always_comb begin
      order_any  = order_q.size() != 0;
      order_head = order_any ? order_q[0] : '0;
    end

    a_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid == order_any) && (!o_valid || (o_flit == order_head)))
    else $error("receive buffer presents a flit out of arrival order");
  end
`endif

endmodule
