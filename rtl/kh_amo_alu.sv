// =============================================================================
// kh_amo_alu.sv  Atomic ALU pipeline, one beat a cycle
// =============================================================================

module kh_amo_alu
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cg_en,

    // InitialData beat, with the TxnData beat of the same request
    input logic                       i_valid,
    input logic                       i_copy,
    input kh_amo_req_t                i_req,
    input logic        [  DATA_W-1:0] i_init_data,
    input logic        [POISON_W-1:0] i_init_poison,
    input logic        [  DATA_W-1:0] i_txn_data,
    input logic        [POISON_W-1:0] i_txn_poison,

    // NewData beat, three cycles later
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
  localparam int HALF_W = CHUNK_W / 2;
  localparam int BYTE_OFS_W = $clog2(BYTES);
  localparam int CHUNK_SEL_W = $clog2(CHUNKS);
  localparam int CHUNK_OFS_W = $clog2(CHUNK_BYTES);

  typedef logic [CHUNK_W-1:0] word_t;
  typedef logic [BYTES-1:0] byte_mask_t;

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

  // Reverses the low 2^size bytes, the upper bytes are don't-care
  function automatic word_t swap_bytes(input word_t value, input logic [1:0] size);
    word_t swapped;
    swapped = value;
    for (int k = 0; k < CHUNK_BYTES; k++) begin
      unique case (size)
        2'd1: if (k < 2) swapped[8*k+:8] = value[8*(1-k)+:8];
        2'd2: if (k < 4) swapped[8*k+:8] = value[8*(3-k)+:8];
        2'd3: swapped[8*k+:8] = value[8*(7-k)+:8];
        default: ;
      endcase
    end
    return swapped;
  endfunction

  // Keeps the low 2^size bytes, sign or zero extended
  function automatic word_t extend(input word_t value, input logic [1:0] size, input logic sign);
    word_t extended;
    unique case (size)
      2'd0: extended = {{56{sign && value[7]}}, value[7:0]};
      2'd1: extended = {{48{sign && value[15]}}, value[15:0]};
      2'd2: extended = {{32{sign && value[31]}}, value[31:0]};
      default: extended = value;
    endcase
    return extended;
  endfunction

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

  // ---------------------------------------------------------------------------
  // Stage 1: align
  // ---------------------------------------------------------------------------

  logic       [ BYTE_OFS_W-1:0] byte_ofs;
  logic       [CHUNK_SEL_W-1:0] chunk_sel;
  logic       [CHUNK_OFS_W-1:0] chunk_ofs;
  logic                         is_compare;
  logic                         is_swap;
  logic                         is_arith;
  logic                         is_signed;
  logic       [            2:0] half_size;
  byte_mask_t                   operand_mask;
  byte_mask_t                   txn_mask;
  byte_mask_t                   byte_equal;
  logic                         compare_equal;
  logic       [     DATA_W-1:0] partner_data;
  logic       [     DATA_W-1:0] direct_data;
  logic       [     CHUNKS-1:0] operand_chunks;
  logic                         operand_poisoned;
  logic       [   POISON_W-1:0] new_poison;
  word_t                        init_word;
  word_t                        txn_word;
  word_t                        init_value;
  word_t                        txn_value;

  assign byte_ofs = i_req.offset[BYTE_OFS_W-1:0];
  assign chunk_sel = byte_ofs[BYTE_OFS_W-1-:CHUNK_SEL_W];
  assign chunk_ofs = byte_ofs[CHUNK_OFS_W-1:0];
  assign is_compare = (i_req.opcode == REQ_ATOMIC_COMPARE);
  assign is_swap = (i_req.opcode == REQ_ATOMIC_SWAP);
  assign is_arith = !is_compare && !is_swap;
  assign is_signed = i_req.amo_op inside {AMO_SMAX, AMO_SMIN};

  // The compared and written bytes are the half of the window at the address
  assign half_size = i_req.size - 3'd1;
  assign operand_mask = window(byte_ofs, is_compare ? half_size : i_req.size);
  assign txn_mask = is_compare ? window(
      byte_ofs & ~BYTE_OFS_W'((1 << i_req.size) - 1), i_req.size
  ) : operand_mask;

  for (genvar i = 0; i < BYTES; i++) begin : g_byte
    assign byte_equal[i] = (i_init_data[8*i+:8] == i_txn_data[8*i+:8]);

    // Swap value of a compare sits in the other half of the window
    always_comb begin
      partner_data[8*i+:8] = i_txn_data[8*i+:8];
      unique case (half_size)
        3'd0: partner_data[8*i+:8] = i_txn_data[8*(i^1)+:8];
        3'd1: partner_data[8*i+:8] = i_txn_data[8*(i^2)+:8];
        3'd2: partner_data[8*i+:8] = i_txn_data[8*(i^4)+:8];
        3'd3: partner_data[8*i+:8] = i_txn_data[8*(i^8)+:8];
        3'd4: partner_data[8*i+:8] = i_txn_data[8*(i^16)+:8];
        default: ;
      endcase
    end
  end

  assign compare_equal = &(byte_equal | ~operand_mask);

  // Swap and compare are finished here, arithmetic results merge in stage 4
  always_comb begin
    for (int i = 0; i < BYTES; i++) begin
      direct_data[8*i+:8] = i_init_data[8*i+:8];
      if (operand_mask[i] && is_swap) direct_data[8*i+:8] = i_txn_data[8*i+:8];
      if (operand_mask[i] && is_compare && compare_equal)
        direct_data[8*i+:8] = partner_data[8*i+:8];
    end
  end

  assign operand_chunks = chunks_of(operand_mask);
  assign operand_poisoned = |((i_init_poison & operand_chunks) | (i_txn_poison & chunks_of(
      txn_mask
  )));
  assign new_poison = i_init_poison | (operand_poisoned ? operand_chunks : '0);

  // Operands as integers, least significant byte first
  assign init_word = i_init_data[CHUNK_W*chunk_sel+:CHUNK_W] >> (8 * chunk_ofs);
  assign txn_word = i_txn_data[CHUNK_W*chunk_sel+:CHUNK_W] >> (8 * chunk_ofs);
  assign init_value = extend(
      i_req.endian ? swap_bytes(init_word, i_req.size[1:0]) : init_word, i_req.size[1:0], is_signed
  );
  assign txn_value = extend(
      i_req.endian ? swap_bytes(txn_word, i_req.size[1:0]) : txn_word, i_req.size[1:0], is_signed
  );

  logic                          s1_valid_r;
  logic                          s1_copy_r;
  logic                          s1_arith_r;
  logic                          s1_signed_r;
  kh_amo_op_e                    s1_op_r;
  logic        [            1:0] s1_size_r;
  logic                          s1_endian_r;
  logic        [CHUNK_OFS_W-1:0] s1_chunk_ofs_r;
  byte_mask_t                    s1_mask_r;
  kh_buf_ref_t                   s1_ref_r;
  logic        [     DATA_W-1:0] s1_data_r;
  logic        [   POISON_W-1:0] s1_poison_r;
  word_t                         s1_init_r;
  word_t                         s1_txn_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  // A copied beat passes through unchanged and marks no operand byte
  always_ff @(posedge gclk) begin
    if (i_valid) begin
      s1_copy_r <= i_copy;
      s1_arith_r <= is_arith && !i_copy;
      s1_signed_r <= is_signed;
      s1_op_r <= i_req.amo_op;
      s1_size_r <= i_req.size[1:0];
      s1_endian_r <= i_req.endian;
      s1_chunk_ofs_r <= chunk_ofs;
      s1_mask_r <= i_copy ? '0 : operand_mask;
      s1_ref_r <= '{ctx: i_req.ctx, sel: BUF_SEL_NEW, beat: i_req.offset[LINE_OFS_W-1] ^ i_copy};
      s1_data_r <= i_copy ? i_init_data : direct_data;
      s1_poison_r <= i_copy ? i_init_poison : new_poison;
      s1_init_r <= init_value;
      s1_txn_r <= txn_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: low half of the add and compare
  // ---------------------------------------------------------------------------

  // Signed order becomes unsigned order with the sign bits inverted
  word_t            init_ordered;
  word_t            txn_ordered;
  logic  [HALF_W:0] sum_low;
  logic  [HALF_W:0] diff_low;

  assign init_ordered = {s1_init_r[CHUNK_W-1] ^ s1_signed_r, s1_init_r[CHUNK_W-2:0]};
  assign txn_ordered  = {s1_txn_r[CHUNK_W-1] ^ s1_signed_r, s1_txn_r[CHUNK_W-2:0]};
  assign sum_low      = {1'b0, s1_init_r[HALF_W-1:0]} + {1'b0, s1_txn_r[HALF_W-1:0]};
  assign diff_low     = {1'b0, init_ordered[HALF_W-1:0]} - {1'b0, txn_ordered[HALF_W-1:0]};

  logic                          s2_valid_r;
  logic                          s2_copy_r;
  logic                          s2_arith_r;
  kh_amo_op_e                    s2_op_r;
  logic        [            1:0] s2_size_r;
  logic                          s2_endian_r;
  logic        [CHUNK_OFS_W-1:0] s2_chunk_ofs_r;
  byte_mask_t                    s2_mask_r;
  kh_buf_ref_t                   s2_ref_r;
  logic        [     DATA_W-1:0] s2_data_r;
  logic        [   POISON_W-1:0] s2_poison_r;
  word_t                         s2_init_r;
  word_t                         s2_txn_r;
  logic        [     HALF_W-1:0] s2_sum_low_r;
  logic                          s2_carry_r;
  logic                          s2_less_low_r;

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
      s2_op_r        <= s1_op_r;
      s2_size_r      <= s1_size_r;
      s2_endian_r    <= s1_endian_r;
      s2_chunk_ofs_r <= s1_chunk_ofs_r;
      s2_mask_r      <= s1_mask_r;
      s2_ref_r       <= s1_ref_r;
      s2_data_r      <= s1_data_r;
      s2_poison_r    <= s1_poison_r;
      s2_init_r      <= init_ordered;
      s2_txn_r       <= txn_ordered;
      s2_sum_low_r   <= sum_low[HALF_W-1:0];
      s2_carry_r     <= sum_low[HALF_W];
      s2_less_low_r  <= diff_low[HALF_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: high half and operation select
  // ---------------------------------------------------------------------------

  // Stage 2 kept the ordered operands, so the top bit is flipped back for
  // the signed results and for the sum
  logic  [HALF_W-1:0] sum_high;
  logic               less_high;
  logic               equal_high;
  logic               less;
  word_t              init_plain;
  word_t              txn_plain;
  logic               sign_flip;
  word_t              result;

  assign sign_flip = (s2_op_r inside {AMO_SMAX, AMO_SMIN});
  assign init_plain = {s2_init_r[CHUNK_W-1] ^ sign_flip, s2_init_r[CHUNK_W-2:0]};
  assign txn_plain = {s2_txn_r[CHUNK_W-1] ^ sign_flip, s2_txn_r[CHUNK_W-2:0]};
  assign sum_high   = init_plain[CHUNK_W-1:HALF_W] + txn_plain[CHUNK_W-1:HALF_W]
                    + HALF_W'(s2_carry_r);
  assign less_high = (s2_init_r[CHUNK_W-1:HALF_W] < s2_txn_r[CHUNK_W-1:HALF_W]);
  assign equal_high = (s2_init_r[CHUNK_W-1:HALF_W] == s2_txn_r[CHUNK_W-1:HALF_W]);
  assign less = less_high || (equal_high && s2_less_low_r);

  always_comb begin
    unique case (s2_op_r)
      AMO_ADD:            result = {sum_high, s2_sum_low_r};
      AMO_CLR:            result = init_plain & ~txn_plain;
      AMO_EOR:            result = init_plain ^ txn_plain;
      AMO_SET:            result = init_plain | txn_plain;
      AMO_SMAX, AMO_UMAX: result = less ? txn_plain : init_plain;
      AMO_SMIN, AMO_UMIN: result = less ? init_plain : txn_plain;
      default:            result = init_plain;
    endcase
  end

  logic                          s3_valid_r;
  logic                          s3_copy_r;
  logic                          s3_arith_r;
  logic        [            1:0] s3_size_r;
  logic                          s3_endian_r;
  logic        [CHUNK_OFS_W-1:0] s3_chunk_ofs_r;
  byte_mask_t                    s3_mask_r;
  kh_buf_ref_t                   s3_ref_r;
  logic        [     DATA_W-1:0] s3_data_r;
  logic        [   POISON_W-1:0] s3_poison_r;
  word_t                         s3_result_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge gclk) begin
    if (s2_valid_r) begin
      s3_copy_r      <= s2_copy_r;
      s3_arith_r     <= s2_arith_r;
      s3_size_r      <= s2_size_r;
      s3_endian_r    <= s2_endian_r;
      s3_chunk_ofs_r <= s2_chunk_ofs_r;
      s3_mask_r      <= s2_mask_r;
      s3_ref_r       <= s2_ref_r;
      s3_data_r      <= s2_data_r;
      s3_poison_r    <= s2_poison_r;
      s3_result_r    <= result;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: place the result and merge
  // ---------------------------------------------------------------------------

  word_t              placed;
  logic  [DATA_W-1:0] merged;

  assign placed = (s3_endian_r ? swap_bytes(
      s3_result_r, s3_size_r
  ) : s3_result_r) << (8 * s3_chunk_ofs_r);

  // The mask lies in one chunk, so the placed word is repeated in every chunk
  always_comb begin
    for (int i = 0; i < BYTES; i++) begin
      merged[8*i+:8] = (s3_arith_r && s3_mask_r[i]) ? placed[8*(i%CHUNK_BYTES)+:8]
                                                    : s3_data_r[8*i+:8];
    end
  end

  // The copied beat is read after the operand beat, so it is the last
  assign o_valid  = s3_valid_r;
  assign o_last   = s3_copy_r;
  assign o_ref    = s3_ref_r;
  assign o_data   = merged;
  assign o_poison = s3_poison_r;
  assign o_busy   = s1_valid_r || s2_valid_r || s3_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking

  a_arith_size :
  assert property (disable iff (!i_rst_n)
    i_valid && !i_copy && !(i_req.opcode inside {REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE})
      |-> (i_req.size <= 3'd3));

  a_compare_size :
  assert property (disable iff (!i_rst_n)
    i_valid && !i_copy && (i_req.opcode == REQ_ATOMIC_COMPARE)
      |-> (i_req.size inside {[3'd1 : 3'd5]}));

  a_swap_size :
  assert property (disable iff (!i_rst_n)
    i_valid && !i_copy && (i_req.opcode == REQ_ATOMIC_SWAP) |-> (i_req.size <= 3'd5));

  a_aligned :
  assert property (disable iff (!i_rst_n)
    i_valid && !i_copy && !(i_req.opcode inside {REQ_ATOMIC_COMPARE})
      |-> ((i_req.offset & LINE_OFS_W'((1 << i_req.size) - 1)) == '0));

  a_mask_in_chunk :
  assert property (disable iff (!i_rst_n) s3_valid_r && s3_arith_r |-> ($countones(
      chunks_of(s3_mask_r)
  ) == 1));

  // Gated registers hold while the enable is low
  a_cg_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ({i_valid, s1_valid_r, s2_valid_r} != {s1_valid_r, s2_valid_r, s3_valid_r}) |-> i_cg_en)
  else $error("atomic ALU valid flags change with their clock enable low");

  a_cg_hold_stage1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_cg_en)
  else $error("atomic ALU stage 1 loads with its clock enable low");

  a_cg_hold_stage2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> i_cg_en)
  else $error("atomic ALU stage 2 loads with its clock enable low");

  a_cg_hold_stage3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> i_cg_en)
  else $error("atomic ALU stage 3 loads with its clock enable low");
`endif

endmodule
