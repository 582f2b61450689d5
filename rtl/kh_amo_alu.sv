// =============================================================================
// kh_amo_alu.sv  Atomic ALU pipeline, one beat a cycle
// =============================================================================

module kh_amo_alu
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cg_en,

    // Request at the head of the queue, taken with its TxnData beat
    input logic        i_load,
    input kh_amo_req_t i_req,

    // InitialData beat, with the TxnData beat of the same request
    input logic                i_valid,
    input logic                i_copy,
    input logic [  DATA_W-1:0] i_init_data,
    input logic [POISON_W-1:0] i_init_poison,
    input logic [  DATA_W-1:0] i_txn_data,
    input logic [POISON_W-1:0] i_txn_poison,

    // NewData beat, two cycles later
    output logic                       o_valid,
    output logic                       o_last,
    output kh_buf_ref_t                o_ref,
    output logic        [  DATA_W-1:0] o_data,
    output logic        [POISON_W-1:0] o_poison,

    output logic o_busy
);

  localparam int BYTES = BE_W;
  localparam int CHUNKS = POISON_W;
  localparam int CHUNK_BYTES = BYTES / CHUNKS;
  localparam int CHUNK_W = 64;
  localparam int BYTE_OFS_W = $clog2(BYTES);
  localparam int CHUNK_SEL_W = $clog2(CHUNKS);
  localparam int CHUNK_OFS_W = $clog2(CHUNK_BYTES);
  localparam int PARTNERS = BYTE_OFS_W + 1;
  localparam int COMPARE_BLOCK_W = 8;

  typedef logic [CHUNK_W-1:0] word_t;
  typedef logic [BYTES-1:0] byte_mask_t;
  typedef logic [CHUNK_BYTES-1:0] word_mask_t;

  // Byte of a chunk, or zero when the top bit is set
  typedef logic [CHUNK_OFS_W:0] byte_src_t;
  typedef byte_src_t [CHUNK_BYTES-1:0] byte_map_t;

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
  // Byte helpers
  // ---------------------------------------------------------------------------

  // 2^size bytes from offset, clipped to the beat
  function automatic byte_mask_t window(input logic [BYTE_OFS_W-1:0] offset,
                                        input logic [2:0] size);
    byte_mask_t mask;
    for (int i = 0; i < BYTES; i++) begin
      mask[i] = (i >= int'(offset)) && (i < int'(offset) + (1 << size));
    end
    return mask;
  endfunction

  function automatic logic [CHUNKS-1:0] chunks_of(input byte_mask_t mask);
    logic [CHUNKS-1:0] chunks;
    for (int c = 0; c < CHUNKS; c++) chunks[c] = |mask[CHUNK_BYTES*c+:CHUNK_BYTES];
    return chunks;
  endfunction

  // Byte k of the operand after the byte order is applied, before extension
  function automatic int ordered_byte(input int k, input logic [1:0] size, input logic endian);
    if (endian && (k < (1 << size))) return (1 << size) - 1 - k;
    return k;
  endfunction

  function automatic word_t pick_bytes(input word_t chunk, input byte_map_t map);
    word_t picked;
    for (int k = 0; k < CHUNK_BYTES; k++) begin
      picked[8*k+:8] = map[k][CHUNK_OFS_W] ? 8'h00 : chunk[8*map[k][CHUNK_OFS_W-1:0]+:8];
    end
    return picked;
  endfunction

  // Sign or zero fill above the operand size
  function automatic word_t extend(input word_t picked, input word_mask_t fill,
                                   input word_mask_t top, input logic sign);
    word_t      extended;
    word_mask_t msbs;
    logic       negative;
    for (int k = 0; k < CHUNK_BYTES; k++) msbs[k] = picked[8*k+7];
    negative = sign && |(msbs & top);
    for (int k = 0; k < CHUNK_BYTES; k++) begin
      extended[8*k+:8] = fill[k] ? {8{negative}} : picked[8*k+:8];
    end
    return extended;
  endfunction

  // The sum is formed by a parallel prefix of generate and propagate bits,
  // and the compare in blocks whose results are chained, because synthesis
  // builds a plain adder or comparator as one ripple chain.
  function automatic word_t add_word(input word_t a, input word_t b);
    word_t generate_bits;
    word_t propagate_bits;
    generate_bits  = a & b;
    propagate_bits = a ^ b;
    for (int span = 1; span < CHUNK_W; span *= 2) begin
      generate_bits  = generate_bits | (propagate_bits & (generate_bits << span));
      propagate_bits = propagate_bits & (propagate_bits << span);
    end
    return a ^ b ^ (generate_bits << 1);
  endfunction

  function automatic logic less_word(input word_t a, input word_t b);
    logic [COMPARE_BLOCK_W-1:0] a_block;
    logic [COMPARE_BLOCK_W-1:0] b_block;
    logic                       less;
    less = 1'b0;
    for (int k = 0; k < CHUNK_W / COMPARE_BLOCK_W; k++) begin
      a_block = a[COMPARE_BLOCK_W*k+:COMPARE_BLOCK_W];
      b_block = b[COMPARE_BLOCK_W*k+:COMPARE_BLOCK_W];
      less = (a_block < b_block) || ((a_block == b_block) && less);
    end
    return less;
  endfunction

  // ---------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------

  // The request is decoded with its TxnData beat, at least a cycle before its
  // first InitialData beat, so that stage 1 starts from flops and not from
  // the request queue and the window arithmetic.
  logic       [ BYTE_OFS_W-1:0] byte_ofs;
  logic       [CHUNK_OFS_W-1:0] chunk_ofs;
  logic                         is_compare;
  logic                         is_swap;
  logic       [            2:0] half_size;
  byte_mask_t                   operand_mask;
  byte_mask_t                   txn_mask;
  logic       [   PARTNERS-1:0] partner;
  byte_map_t                    operand_map;
  byte_map_t                    place_map;
  word_mask_t                   fill;
  word_mask_t                   top;

  assign byte_ofs = i_req.offset[BYTE_OFS_W-1:0];
  assign chunk_ofs = byte_ofs[CHUNK_OFS_W-1:0];
  assign is_compare = (i_req.opcode == REQ_ATOMIC_COMPARE);
  assign is_swap = (i_req.opcode == REQ_ATOMIC_SWAP);

  // The compared and written bytes are the half of the window at the address
  assign half_size = i_req.size - 3'd1;
  assign operand_mask = window(byte_ofs, is_compare ? half_size : i_req.size);
  assign txn_mask = is_compare ? window(
      byte_ofs & ~BYTE_OFS_W'((1 << i_req.size) - 1), i_req.size
  ) : operand_mask;

  // Swap value of a compare sits in the other half of the window, that of a
  // swap in the operand bytes themselves
  always_comb begin
    partner = PARTNERS'(1);
    if (is_compare && (half_size < 3'(BYTE_OFS_W))) partner = PARTNERS'(2) << half_size;
  end

  // Operand bytes are picked from the chunk, and result bytes put back, by
  // maps that fold the offset and the byte order together
  always_comb begin
    for (int k = 0; k < CHUNK_BYTES; k++) begin
      operand_map[k] =
          byte_src_t'(int'(chunk_ofs) + ordered_byte(k, i_req.size[1:0], i_req.endian));
      place_map[k] = byte_src_t'(ordered_byte(k - int'(chunk_ofs), i_req.size[1:0], i_req.endian));
      if (k < int'(chunk_ofs)) place_map[k] = byte_src_t'(CHUNK_BYTES);
      fill[k] = (i_req.size[1:0] != 2'd3) && (k >= (1 << i_req.size[1:0]));
      top[k]  = (k == (1 << i_req.size[1:0]) - 1);
    end
  end

  logic                         dec_compare_r;
  logic                         dec_swap_r;
  logic                         dec_arith_r;
  logic                         dec_signed_r;
  kh_amo_op_e                   dec_op_r;
  kh_ctx_t                      dec_ctx_r;
  logic                         dec_beat_r;
  logic       [CHUNK_SEL_W-1:0] dec_chunk_r;
  byte_mask_t                   dec_mask_r;
  logic       [     CHUNKS-1:0] dec_chunks_r;
  logic       [     CHUNKS-1:0] dec_txn_chunks_r;
  logic       [   PARTNERS-1:0] dec_partner_r;
  byte_map_t                    dec_operand_map_r;
  byte_map_t                    dec_place_map_r;
  word_mask_t                   dec_fill_r;
  word_mask_t                   dec_top_r;

  always_ff @(posedge gclk) begin
    if (i_load) begin
      dec_compare_r     <= is_compare;
      dec_swap_r        <= is_swap;
      dec_arith_r       <= !is_compare && !is_swap;
      dec_signed_r      <= i_req.amo_op inside {AMO_SMAX, AMO_SMIN};
      dec_op_r          <= i_req.amo_op;
      dec_ctx_r         <= i_req.ctx;
      dec_beat_r        <= i_req.offset[LINE_OFS_W-1];
      dec_chunk_r       <= byte_ofs[BYTE_OFS_W-1-:CHUNK_SEL_W];
      dec_mask_r        <= operand_mask;
      dec_chunks_r      <= chunks_of(operand_mask);
      dec_txn_chunks_r  <= chunks_of(txn_mask);
      dec_partner_r     <= partner;
      dec_operand_map_r <= operand_map;
      dec_place_map_r   <= place_map;
      dec_fill_r        <= fill;
      dec_top_r         <= top;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: align and merge
  // ---------------------------------------------------------------------------

  // A copied beat passes through unchanged and marks no operand byte
  byte_mask_t                beat_mask;
  logic       [  CHUNKS-1:0] beat_chunks;
  byte_mask_t                byte_equal;
  logic                      compare_equal;
  logic                      take;
  logic       [  DATA_W-1:0] partner_data;
  logic       [  DATA_W-1:0] direct_data;
  logic                      operand_poisoned;
  logic       [POISON_W-1:0] new_poison;
  word_t                     init_value;
  word_t                     txn_value;

  assign beat_mask   = i_copy ? '0 : dec_mask_r;
  assign beat_chunks = i_copy ? '0 : dec_chunks_r;

  for (genvar i = 0; i < BYTES; i++) begin : g_byte
    assign byte_equal[i] = (i_init_data[8*i+:8] == i_txn_data[8*i+:8]);

    always_comb begin
      partner_data[8*i+:8] = '0;
      for (int p = 0; p < PARTNERS; p++) begin
        if (dec_partner_r[p]) partner_data[8*i+:8] |= i_txn_data[8*(i^((1<<p)>>1))+:8];
      end
    end

    assign direct_data[8*i+:8] = (beat_mask[i] && take) ? partner_data[8*i+:8]
                                                        : i_init_data[8*i+:8];
  end

  // Swap and compare are finished here, arithmetic results merge in stage 3
  assign compare_equal = &(byte_equal | ~dec_mask_r);
  assign take = dec_swap_r || (dec_compare_r && compare_equal);

  assign operand_poisoned = |((i_init_poison & beat_chunks) | (i_txn_poison & dec_txn_chunks_r));
  assign new_poison = i_init_poison | (operand_poisoned ? beat_chunks : '0);

  // Operands as integers, least significant byte first
  assign init_value = extend(
      pick_bytes(
          i_init_data[CHUNK_W*dec_chunk_r+:CHUNK_W], dec_operand_map_r
      ),
      dec_fill_r,
      dec_top_r,
      dec_signed_r
  );
  assign txn_value = extend(
      pick_bytes(
          i_txn_data[CHUNK_W*dec_chunk_r+:CHUNK_W], dec_operand_map_r
      ),
      dec_fill_r,
      dec_top_r,
      dec_signed_r
  );

  logic                       s1_valid_r;
  logic                       s1_copy_r;
  logic                       s1_arith_r;
  logic                       s1_signed_r;
  kh_amo_op_e                 s1_op_r;
  byte_map_t                  s1_place_map_r;
  byte_mask_t                 s1_mask_r;
  kh_buf_ref_t                s1_ref_r;
  logic        [  DATA_W-1:0] s1_data_r;
  logic        [POISON_W-1:0] s1_poison_r;
  word_t                      s1_init_r;
  word_t                      s1_txn_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge gclk) begin
    if (i_valid) begin
      s1_copy_r      <= i_copy;
      s1_arith_r     <= dec_arith_r && !i_copy;
      s1_signed_r    <= dec_signed_r;
      s1_op_r        <= dec_op_r;
      s1_place_map_r <= dec_place_map_r;
      s1_mask_r      <= beat_mask;
      s1_ref_r       <= '{ctx: dec_ctx_r, sel: BUF_SEL_NEW, beat: dec_beat_r ^ i_copy};
      s1_data_r      <= direct_data;
      s1_poison_r    <= new_poison;
      s1_init_r      <= init_value;
      s1_txn_r       <= txn_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: add, compare and operation select
  // ---------------------------------------------------------------------------

  // Signed order becomes unsigned order with the sign bits inverted
  word_t sum;
  word_t init_ordered;
  word_t txn_ordered;
  logic  less;
  word_t result;

  assign sum          = add_word(s1_init_r, s1_txn_r);
  assign init_ordered = {s1_init_r[CHUNK_W-1] ^ s1_signed_r, s1_init_r[CHUNK_W-2:0]};
  assign txn_ordered  = {s1_txn_r[CHUNK_W-1] ^ s1_signed_r, s1_txn_r[CHUNK_W-2:0]};
  assign less         = less_word(init_ordered, txn_ordered);

  always_comb begin
    unique case (s1_op_r)
      AMO_ADD:            result = sum;
      AMO_CLR:            result = s1_init_r & ~s1_txn_r;
      AMO_EOR:            result = s1_init_r ^ s1_txn_r;
      AMO_SET:            result = s1_init_r | s1_txn_r;
      AMO_SMAX, AMO_UMAX: result = less ? s1_txn_r : s1_init_r;
      AMO_SMIN, AMO_UMIN: result = less ? s1_init_r : s1_txn_r;
      default:            result = s1_init_r;
    endcase
  end

  logic                       s2_valid_r;
  logic                       s2_copy_r;
  logic                       s2_arith_r;
  byte_map_t                  s2_place_map_r;
  byte_mask_t                 s2_mask_r;
  kh_buf_ref_t                s2_ref_r;
  logic        [  DATA_W-1:0] s2_data_r;
  logic        [POISON_W-1:0] s2_poison_r;
  word_t                      s2_result_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge gclk) begin
    if (s1_valid_r) begin
      s2_copy_r      <= s1_copy_r;
      s2_arith_r     <= s1_arith_r;
      s2_place_map_r <= s1_place_map_r;
      s2_mask_r      <= s1_mask_r;
      s2_ref_r       <= s1_ref_r;
      s2_data_r      <= s1_data_r;
      s2_poison_r    <= s1_poison_r;
      s2_result_r    <= result;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: place the result and merge
  // ---------------------------------------------------------------------------

  word_t              placed;
  logic  [DATA_W-1:0] merged;

  assign placed = pick_bytes(s2_result_r, s2_place_map_r);

  // The mask lies in one chunk, so the placed word is repeated in every chunk
  always_comb begin
    for (int i = 0; i < BYTES; i++) begin
      merged[8*i+:8] = (s2_arith_r && s2_mask_r[i]) ? placed[8*(i%CHUNK_BYTES)+:8]
                                                    : s2_data_r[8*i+:8];
    end
  end

  // The copied beat is read after the operand beat, so it is the last
  assign o_valid  = s2_valid_r;
  assign o_last   = s2_copy_r;
  assign o_ref    = s2_ref_r;
  assign o_data   = merged;
  assign o_poison = s2_poison_r;
  assign o_busy   = s1_valid_r || s2_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking

  a_arith_size :
  assert property (disable iff (!i_rst_n)
    i_load && !(i_req.opcode inside {REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE})
      |-> (i_req.size <= 3'd3));

  a_compare_size :
  assert property (disable iff (!i_rst_n)
    i_load && (i_req.opcode == REQ_ATOMIC_COMPARE) |-> (i_req.size inside {[3'd1 : 3'd5]}));

  a_swap_size :
  assert property (disable iff (!i_rst_n)
    i_load && (i_req.opcode == REQ_ATOMIC_SWAP) |-> (i_req.size <= 3'd5));

  a_aligned :
  assert property (disable iff (!i_rst_n)
    i_load && !(i_req.opcode inside {REQ_ATOMIC_COMPARE})
      |-> ((i_req.offset & LINE_OFS_W'((1 << i_req.size) - 1)) == '0));

  // The decode is taken in an earlier cycle than the beats that use it
  a_load_apart :
  assert property (disable iff (!i_rst_n) !(i_load && i_valid));

  a_mask_in_chunk :
  assert property (disable iff (!i_rst_n) s2_valid_r && s2_arith_r |-> ($countones(
      chunks_of(s2_mask_r)
  ) == 1));

  // Gated registers hold while the enable is low
  a_cg_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ({i_valid, s1_valid_r} != {s1_valid_r, s2_valid_r}) |-> i_cg_en)
  else $error("atomic ALU valid flags change with their clock enable low");

  a_cg_hold_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> i_cg_en)
  else $error("atomic ALU decode loads with its clock enable low");

  a_cg_hold_stage1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_cg_en)
  else $error("atomic ALU stage 1 loads with its clock enable low");

  a_cg_hold_stage2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> i_cg_en)
  else $error("atomic ALU stage 2 loads with its clock enable low");
`endif

endmodule
