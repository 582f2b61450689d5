// =============================================================================
// kh_sf_pkg.sv  Snoop filter SECDED, pseudo-LRU and state rules
// =============================================================================

package kh_sf_pkg;

  import kh_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int SF_QUEUE_DEPTH = 4;
  // Lookups that may go ahead of a waiting sweep step
  localparam int SF_SWEEP_SLOT = 4;
  localparam int SF_HAM_W = SF_ECC_W - 1;
  localparam int SF_INROW_W = $clog2(SF_WAYS_PER_MACRO);
  // Victim line copies for the tracker CAM, one per 16 contexts
  localparam int SF_VICTIM_COPIES = (NUM_CTX + 15) / 16;

  typedef logic [SF_DATA_W-1:0] kh_sf_data_t;
  typedef logic [SF_HAM_W-1:0] kh_sf_syn_t;
  typedef kh_sf_data_t [SF_HAM_W-1:0] kh_sf_ham_masks_t;
  typedef kh_sf_syn_t [SF_DATA_W-1:0] kh_sf_data_pos_t;

  typedef struct packed {
    kh_rnf_vec_t presence;
    logic        uniq;
  } kh_sf_state_t;

  // Victim-buffer match seen by one bank
  typedef struct packed {
    logic            valid;
    logic [VB_W-1:0] idx;
    kh_rnf_vec_t     presence;
    logic            uniq;
  } kh_sf_take_t;

  typedef struct packed {
    logic             sbe;
    logic             dbe;
    kh_sf_entry_ecc_t fixed;
  } kh_sf_check_t;

  // ---------------------------------------------------------------------------
  // Hamming positions
  // ---------------------------------------------------------------------------

  // Data bits take the codeword positions that are not powers of two, in order
  function automatic kh_sf_data_pos_t kh_sf_positions();
    kh_sf_data_pos_t pos;
    int              data_idx;
    pos      = '0;
    data_idx = 0;
    for (int p = 1; p < (1 << SF_HAM_W); p++) begin
      if (((p & (p - 1)) != 0) && (data_idx < SF_DATA_W)) begin
        pos[data_idx] = kh_sf_syn_t'(p);
        data_idx++;
      end
    end
    return pos;
  endfunction

  function automatic kh_sf_ham_masks_t kh_sf_masks();
    kh_sf_ham_masks_t masks;
    kh_sf_data_pos_t  pos;
    pos = kh_sf_positions();
    for (int j = 0; j < SF_HAM_W; j++) begin
      for (int i = 0; i < SF_DATA_W; i++) begin
        masks[j][i] = pos[i][j];
      end
    end
    return masks;
  endfunction

  localparam kh_sf_data_pos_t SF_DATA_POS = kh_sf_positions();
  localparam kh_sf_ham_masks_t SF_HAM_MASK = kh_sf_masks();
  localparam kh_sf_syn_t SF_MAX_POS = SF_DATA_POS[SF_DATA_W-1];

  // ---------------------------------------------------------------------------
  // SECDED
  // ---------------------------------------------------------------------------

  // Bits [5:0] are the Hamming checks, bit 6 makes the codeword parity even
  function automatic logic [SF_ECC_W-1:0] kh_sf_ecc_encode(input kh_sf_entry_t entry);
    kh_sf_data_t data;
    kh_sf_syn_t  check;
    data = kh_sf_data_t'(entry);
    for (int j = 0; j < SF_HAM_W; j++) begin
      check[j] = ^(data & SF_HAM_MASK[j]);
    end
    return {(^data) ^ (^check), check};
  endfunction

  function automatic kh_sf_check_t kh_sf_ecc_check(input kh_sf_entry_ecc_t word);
    kh_sf_check_t res;
    kh_sf_data_t  data;
    kh_sf_syn_t   syn;
    logic         odd;
    data = kh_sf_data_t'(word.entry);
    for (int j = 0; j < SF_HAM_W; j++) begin
      syn[j] = word.ecc[j] ^ (^(data & SF_HAM_MASK[j]));
    end
    odd = ^word;

    res.sbe = odd && (syn <= SF_MAX_POS);
    res.dbe = (odd && (syn > SF_MAX_POS)) || (!odd && (syn != '0));

    // Flip the bit named by the syndrome
    for (int i = 0; i < SF_DATA_W; i++) begin
      if (odd && (syn == SF_DATA_POS[i])) data[i] = ~data[i];
    end
    res.fixed.entry = kh_sf_entry_t'(data);
    for (int j = 0; j < SF_HAM_W; j++) begin
      res.fixed.ecc[j] = word.ecc[j] ^ (odd && (syn == kh_sf_syn_t'(1 << j)));
    end
    res.fixed.ecc[SF_HAM_W] = word.ecc[SF_HAM_W] ^ (odd && (syn == '0));
    return res;
  endfunction

  // ---------------------------------------------------------------------------
  // Pseudo-LRU over four
  // ---------------------------------------------------------------------------

  // Bit 0 picks the half, bits 1 and 2 the member of the left and right half.
  // A clear bit points at the lower side as the next victim.
  function automatic logic [1:0] kh_sf_plru_victim(input logic [SF_PLRU_W-1:0] plru);
    if (!plru[0]) return {1'b0, plru[1]};
    return {1'b1, plru[2]};
  endfunction

  function automatic logic [SF_PLRU_W-1:0] kh_sf_plru_touch(input logic [SF_PLRU_W-1:0] plru,
                                                            input logic [1:0] idx);
    logic [SF_PLRU_W-1:0] next;
    next    = plru;
    next[0] = ~idx[1];
    if (!idx[1]) next[1] = ~idx[0];
    else next[2] = ~idx[0];
    return next;
  endfunction

  // Macro victim restricted to the enabled macros (4, 2 or 1)
  function automatic logic [SF_MACRO_W-1:0] kh_sf_macro_victim(input logic [SF_PLRU_W-1:0] plru,
                                                               input logic [SF_MACROS-1:0] enabled);
    unique case (enabled)
      4'b1111: return kh_sf_plru_victim(plru);
      4'b0011: return {1'b0, plru[1]};
      default: return '0;
    endcase
  endfunction

  // sf_ways 0, 1, 2 give 16, 8, 4 ways. The unused code 3 gives 4 ways.
  function automatic logic [SF_MACROS-1:0] kh_sf_macro_en(input logic [1:0] sf_ways);
    unique case (sf_ways)
      2'd0:    return 4'b1111;
      2'd1:    return 4'b0011;
      default: return 4'b0001;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Entry after a lookup
  // ---------------------------------------------------------------------------

  function automatic kh_sf_state_t kh_sf_next_state(input kh_sf_op_e op, input kh_rnf_vec_t own,
                                                    input kh_sf_state_t old);
    kh_sf_state_t next;
    next = old;
    unique case (op)
      SF_OP_READ_SHARED: begin
        if (old.presence == '0) next = '{presence: own, uniq: 1'b1};
        else if (!(old.uniq && (old.presence == own)))
          next = '{presence: old.presence | own, uniq: 1'b0};
      end
      SF_OP_READ_UNIQUE, SF_OP_MAKE_UNIQUE: next = '{presence: own, uniq: 1'b1};
      SF_OP_CLEAR_OWN: next.presence = old.presence & ~own;
      SF_OP_INVALIDATE: next = '0;
      default: ;
    endcase
    if (next.presence == '0) next.uniq = 1'b0;
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Sweep step on one macro row
  // ---------------------------------------------------------------------------

  typedef struct packed {
    kh_sf_row_t                   row;
    logic [SF_WAYS_PER_MACRO-1:0] fix;
    logic [SF_WAYS_PER_MACRO-1:0] gone;
    logic                         any_live;
    logic [SF_INROW_W-1:0]        first;
  } kh_sf_sweep_step_t;

  // A node sweep clears the nodes' bits and empties a way left with none. An
  // evict step takes the first way with a connected holder. fix names the
  // ways to encode again and gone the ways that stop counting as occupied.
  function automatic kh_sf_sweep_step_t kh_sf_sweep_row(input kh_sf_row_t view,
                                                        input kh_sweep_kind_e kind,
                                                        input kh_rnf_vec_t nodes,
                                                        input kh_rnf_vec_t connected);
    kh_sf_sweep_step_t            res;
    kh_rnf_vec_t                  presence;
    logic [SF_WAYS_PER_MACRO-1:0] live;
    res  = '0;
    live = '0;
    res.row = view;
    for (int w = 0; w < SF_WAYS_PER_MACRO; w++) begin
      presence = view.way[w].entry.presence;
      live[w]  = (presence & connected) != '0;
      if ((kind == SWEEP_NODES) && ((presence & nodes) != '0)) begin
        res.fix[w]                     = 1'b1;
        res.row.way[w].entry.presence = presence & ~nodes;
        if ((presence & ~nodes) == '0) begin
          res.row.way[w].entry = '0;
          res.gone[w]          = 1'b1;
        end
      end
    end
    for (int w = SF_WAYS_PER_MACRO - 1; w >= 0; w--) begin
      if (live[w]) begin
        res.any_live = 1'b1;
        res.first    = SF_INROW_W'(w);
      end
    end
    if ((kind == SWEEP_EVICT) && res.any_live) begin
      res.fix                        = '0;
      res.fix[res.first]             = 1'b1;
      res.gone                       = '0;
      res.gone[res.first]            = 1'b1;
      res.row.way[res.first].entry   = '0;
    end else if (kind == SWEEP_EVICT) begin
      for (int w = 0; w < SF_WAYS_PER_MACRO; w++) res.gone[w] = view.way[w].entry.presence != '0;
    end
    return res;
  endfunction

endpackage
