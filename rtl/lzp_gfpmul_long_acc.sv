// =============================================================================
// lzp_gfpmul_long_acc.sv : accumulator banks of the long mode
// =============================================================================

module lzp_gfpmul_long_acc
  import lzp_pkg::*;
  import lzp_gfpmul_long_pkg::*;
#(
  parameter lzp_cfg_t Cfg   = LzpCfg,
  parameter type      row_t = lm_row_t
) (
  input logic clk_i,
  input logic rst_ni,

  // region of a product cleared at its accept, both banks for a plain one
  input logic     clear_i,
  input logic     clear_both_i,
  input lane_id_t clear_lane_i,
  input logic     wide_i,
  input logic     scrub_clear_i,

  // row out of the shared multipliers
  input  row_t                                          update_row_i,
  input  logic [              3:0][2*Cfg.WordWidth-1:0] part_sum_i,
  input  logic [              3:0][2*Cfg.WordWidth-1:0] part_carry_i,
  // word that the quotient digit of a window is formed from
  output logic [Cfg.WordWidth-1:0]                      digit_word_o,

  // chunk of the final pass, with the carry into each word
  input  logic                      read_bank_i,
  input  logic                      read_ctx_i,
  input  logic [    CountWidth-1:0] read_chunk_i,
  output logic [LongChunkWidth-1:0] read_value_o,
  output logic [LongChunkWidth-1:0] read_carry_o
);

  localparam int unsigned Word = Cfg.WordWidth;
  localparam int unsigned ChunkWidth = LongChunkWidth;
  localparam int unsigned BankWords = LongMaxWords + 2 * ChunkWords;
  localparam int unsigned RegionWords = BankWords / 2;
  localparam int unsigned NumSlots = 6;
  localparam int unsigned KinWidth = 4;
  localparam int unsigned CarryWidth = 3;
  localparam int unsigned SumWidth = Word + CarryWidth;

  typedef logic [Word-1:0] word_t;
  typedef logic [KinWidth-1:0] kin_t;
  typedef logic [SumWidth-1:0] sum_t;

  function automatic sum_t csa_sum(sum_t x, sum_t y, sum_t z);
    return x ^ y ^ z;
  endfunction

  function automatic sum_t csa_carry(sum_t x, sum_t y, sum_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  function automatic int region_base(logic ctx);
    return ctx ? RegionWords : 0;
  endfunction

  function automatic int region_top(logic ctx, logic is_wide);
    return (ctx || !is_wide) ? region_base(ctx) + RegionWords - 1 : BankWords - 1;
  endfunction

  // ===========================================================================
  // Row window
  // ===========================================================================

  // Two banks of 72 words. Context 0 holds words 0 to 35 of each bank, or
  // all 72 when its length is above 32 words, and context 1 words 36 to 71.
  // Every word keeps its value and the carry into it from the word below.
  word_t                            v_q           [       2] [BankWords];
  kin_t                             kin_q         [       2] [BankWords];
  word_t                            v_d           [       2] [BankWords];
  kin_t                             kin_d         [       2] [BankWords];

  logic                             update_bank;
  logic                             update_ctx;
  int                               update_base;
  int                               update_top;
  int                               update_start;
  logic                             update_shift;
  logic                             update_plain;
  logic  [  NumSlots-1:0][Word-1:0] slot_value;
  logic  [  NumSlots-1:0][Word-1:0] slot_new;
  kin_t                             slot_kin      [NumSlots];
  kin_t                             slot_kin_new  [NumSlots];
  logic  [CarryWidth-1:0]           slot_carry    [NumSlots];
  kin_t                             above_kin;
  kin_t                             above_kin_new;

  logic  [ChunkWidth-1:0]           even_sum;
  logic  [ChunkWidth-1:0]           even_carry;
  logic  [ChunkWidth-1:0]           odd_sum;
  logic  [ChunkWidth-1:0]           odd_carry;

  assign even_sum   = {part_sum_i[2], part_sum_i[0]};
  assign even_carry = {part_carry_i[2], part_carry_i[0]};
  assign odd_sum    = {part_sum_i[3], part_sum_i[1]};
  assign odd_carry  = {part_carry_i[3], part_carry_i[1]};

  // window of six words from one below the chunk, and the carry above it
  always_comb begin
    update_bank = update_row_i.lane[0];
    update_ctx = update_row_i.lane[1];
    update_base = region_base(update_ctx);
    update_top = region_top(update_ctx, wide_i);
    update_start = update_base + int'(update_row_i.chunk) * ChunkWords - 1;
    update_shift = update_row_i.low && (update_row_i.chunk == '0);
    update_plain = update_row_i.low && !update_row_i.reduce;

    above_kin = '0;
    for (int i = 0; i < NumSlots; i++) begin
      slot_value[i] = '0;
      slot_kin[i]   = '0;
    end
    for (int g = 0; g < BankWords; g++) begin
      for (int i = 0; i < NumSlots; i++) begin
        if (g == update_start + i && !(i == 0 && update_row_i.chunk == '0)) begin
          slot_value[i] = v_q[update_bank][g];
          slot_kin[i]   = kin_q[update_bank][g];
        end
      end
      if (g == update_start + NumSlots) begin
        above_kin = kin_q[update_bank][g];
      end
    end
  end

  // ===========================================================================
  // Row sum
  // ===========================================================================

  // Rows of chunk 1 and up in a reduction or plain pass land one word lower,
  // because the accumulator has already moved down by a word.
  always_comb begin
    int offset;
    offset = (update_row_i.low && update_row_i.chunk != '0) ? 0 : 1;
    for (int i = 0; i < NumSlots; i++) begin
      int   r;
      sum_t term_es;
      sum_t term_ec;
      sum_t term_os;
      sum_t term_oc;
      sum_t s1;
      sum_t c1;
      sum_t s2;
      sum_t c2;
      sum_t s3;
      sum_t c3;
      sum_t total;
      r             = i - offset;
      term_es       = (r >= 0 && r < 4) ? sum_t'(even_sum[(r&3)*Word+:Word]) : '0;
      term_ec       = (r >= 0 && r < 4) ? sum_t'(even_carry[(r&3)*Word+:Word]) : '0;
      term_os       = (r >= 1 && r <= 4) ? sum_t'(odd_sum[((r-1)&3)*Word+:Word]) : '0;
      term_oc       = (r >= 1 && r <= 4) ? sum_t'(odd_carry[((r-1)&3)*Word+:Word]) : '0;

      s1            = csa_sum(sum_t'(slot_value[i]), term_es, term_ec);
      c1            = csa_carry(sum_t'(slot_value[i]), term_es, term_ec);
      s2            = csa_sum(term_os, term_oc, sum_t'(slot_kin[i]));
      c2            = csa_carry(term_os, term_oc, sum_t'(slot_kin[i]));
      s3            = csa_sum(s1, c1, s2);
      c3            = csa_carry(s1, c1, s2);
      total         = s3 + c3 + c2;

      slot_new[i]   = total[Word-1:0];
      slot_carry[i] = total[SumWidth-1:Word];
    end

    for (int i = 0; i < NumSlots; i++) begin
      slot_kin_new[i] = (i == 0) ? '0 : kin_t'(slot_carry[i-1]);
    end
    above_kin_new = above_kin + kin_t'(slot_carry[NumSlots-1]);
  end

  assign digit_word_o = slot_new[1];

  // ===========================================================================
  // Bank update
  // ===========================================================================

  // clears at accept, row update with the move down, low word of a plain pass
  always_comb begin
    word_t bank_v  [BankWords];
    kin_t  bank_kin[BankWords];

    v_d   = v_q;
    kin_d = kin_q;

    if (clear_i) begin
      for (int b = 0; b < 2; b++) begin
        if (clear_both_i || clear_lane_i[0] == b[0]) begin
          for (int g = 0; g < BankWords; g++) begin
            if (g >= region_base(clear_lane_i[1]) && g <= region_top(clear_lane_i[1], wide_i)) begin
              v_d[b][g]   = '0;
              kin_d[b][g] = '0;
            end
          end
        end
      end
    end

    for (int g = 0; g < BankWords; g++) begin
      int relative;
      relative    = g - update_start;
      bank_v[g]   = v_q[update_bank][g];
      bank_kin[g] = kin_q[update_bank][g];
      for (int i = 0; i < NumSlots; i++) begin
        if (relative == i && !(i == 0 && update_row_i.chunk == '0)) begin
          bank_v[g]   = slot_new[i];
          bank_kin[g] = slot_kin_new[i];
        end
      end
      if (relative == NumSlots) begin
        bank_kin[g] = above_kin_new;
      end
    end

    if (update_row_i.valid) begin
      for (int g = 0; g < BankWords; g++) begin
        if (g >= update_base && g <= update_top) begin
          if (!update_shift) begin
            v_d[update_bank][g]   = bank_v[g];
            kin_d[update_bank][g] = bank_kin[g];
          end else if (g < update_top) begin
            v_d[update_bank][g]   = bank_v[g+1];
            kin_d[update_bank][g] = bank_kin[g+1];
          end else begin
            v_d[update_bank][g]   = '0;
            kin_d[update_bank][g] = '0;
          end
        end
      end
      if (update_plain && update_row_i.chunk == '0) begin
        v_d[!update_bank][update_base+int'(update_row_i.window)]   = slot_new[1];
        kin_d[!update_bank][update_base+int'(update_row_i.window)] = '0;
      end
    end
  end

  // Accumulator words need no reset: a product clears its region when it is
  // accepted and reads nothing it has not written. The scrub clears them so
  // that no value of a job is left behind.
  always_ff @(posedge clk_i) begin
    if (scrub_clear_i) begin
      for (int b = 0; b < 2; b++) begin
        for (int g = 0; g < BankWords; g++) begin
          v_q[b][g]   <= '0;
          kin_q[b][g] <= '0;
        end
      end
    end else begin
      v_q   <= v_d;
      kin_q <= kin_d;
    end
  end

  // ===========================================================================
  // Final pass read
  // ===========================================================================

  always_comb begin
    int word;
    word = region_base(read_ctx_i) + int'(read_chunk_i) * ChunkWords;
    read_value_o = '0;
    read_carry_o = '0;
    for (int c = 0; c < BankWords / ChunkWords; c++) begin
      if (c * ChunkWords == word) begin
        for (int k = 0; k < ChunkWords; k++) begin
          read_value_o[k*Word+:Word] = v_q[read_bank_i][c*ChunkWords+k];
          read_carry_o[k*Word+:Word] = Word'(kin_q[read_bank_i][c*ChunkWords+k]);
        end
      end
    end
  end

  // The row's fetch flags are read at earlier stages, and the reset only by
  // the assertions.
  logic unused;

  assign unused = ^{update_row_i.fetch_a, update_row_i.last, rst_ni};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the word a reduction drops is zero by the choice of q
  property dropped_word_zero;
    @(posedge clk_i) disable iff (!rst_ni)
      update_row_i.valid && update_row_i.reduce && update_row_i.chunk == '0 |-> slot_new[1] == '0;
  endproperty

  property carry_fits;
    @(posedge clk_i) disable iff (!rst_ni)
      update_row_i.valid |-> {1'b0, above_kin} + (KinWidth + 1)'(slot_carry[NumSlots-1])
                           < (KinWidth + 1)'(2 ** KinWidth);
  endproperty

  property window_in_region;
    @(posedge clk_i) disable iff (!rst_ni)
      update_row_i.valid |-> update_start + NumSlots <= update_top;
  endproperty

  assert property (dropped_word_zero);
  assert property (carry_fits);
  assert property (window_in_region);
`endif

endmodule
