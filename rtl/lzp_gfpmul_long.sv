// =============================================================================
// lzp_gfpmul_long.sv : long Montgomery and plain products
// =============================================================================

module lzp_gfpmul_long
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg   = LzpCfg,
  parameter type      req_t = lzp_lm_req_t,
  parameter type      rsp_t = lzp_lm_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic req_valid_i,
  output logic req_ready_o,
  input  req_t req_i,

  output logic rsp_valid_o,
  output rsp_t rsp_o,

  // sharing with the short mode
  input  logic short_idle_i,
  output logic busy_o,

  // end-of-job scrub
  input  logic scrub_i,
  output logic scrub_busy_o,

  // one 64 x 256 row into the shared multipliers
  output logic                                           issue_valid_o,
  output logic [ Cfg.WordWidth-1:0]                      issue_x_o,
  output logic [LongChunkWidth-1:0]                      issue_y_o,
  input  logic [               3:0][2*Cfg.WordWidth-1:0] part_sum_i,
  input  logic [               3:0][2*Cfg.WordWidth-1:0] part_carry_i,

  // quotient digit through the shared low-half multiplier
  output logic                     digit_valid_o,
  output logic [Cfg.WordWidth-1:0] digit_o,
  output logic [Cfg.WordWidth-1:0] digit_n0inv_o,
  input  logic [Cfg.WordWidth-1:0] digit_q_i
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Word = Cfg.WordWidth;
  localparam int unsigned ChunkWords = LongChunkWidth / Word;
  localparam int unsigned ChunkWidth = LongChunkWidth;
  localparam int unsigned MaxWords = LongMaxWords;
  localparam int unsigned HalfWords = MaxWords / 2;
  localparam int unsigned BankWords = MaxWords + 2 * ChunkWords;
  localparam int unsigned RegionWords = BankWords / 2;
  localparam int unsigned ModChunks = MaxWords / ChunkWords;
  localparam int unsigned HalfModChunks = ModChunks / 2;
  localparam int unsigned NumLanes = 4;
  localparam int unsigned LaneWidth = 2;
  localparam int unsigned NumSlots = 6;
  localparam int unsigned KinWidth = 4;
  localparam int unsigned CarryWidth = 3;
  localparam int unsigned SumWidth = Word + CarryWidth;
  localparam int unsigned WindowWidth = LongWordsWidth;
  localparam int unsigned StepWidth = 5;
  localparam int unsigned CountWidth = 5;
  localparam int unsigned WaitWidth = 3;
  localparam int unsigned Stages = LongFeedLatency + 2;
  localparam int unsigned FeedStage = LongFeedLatency;
  localparam int unsigned IssueStage = LongFeedLatency + 1;

  // The q of a window reaches its first reduction row five cycles after the
  // row that resolves it (two multiplier stages, accumulate, two of n0inv * t).
  localparam int unsigned QuotientWait = 4;

  typedef logic [Word-1:0] word_t;
  typedef logic [ChunkWidth-1:0] chunk_t;
  typedef logic [LaneWidth-1:0] lane_id_t;
  typedef logic [KinWidth-1:0] kin_t;
  typedef logic [SumWidth-1:0] sum_t;

  // product held in one lane (context, bank)
  typedef struct packed {
    logic                      busy;
    logic                      plain;
    logic [LongIdWidth-1:0]    id;
    logic                      secret;
    logic [LongWordsWidth-1:0] words;
    logic [CountWidth-1:0]     chunks;
    logic [WindowWidth-1:0]    windows;
    logic [WindowWidth-1:0]    window;
    logic [StepWidth-1:0]      step;
    logic [WaitWidth-1:0]      quotient_wait;
    logic                      issued;
    logic                      summed;
    logic                      queued;
    logic [CountWidth-1:0]     sign_ready;
  } lane_t;

  // one row on its way from the fetch to the accumulator
  typedef struct packed {
    logic                   valid;
    lane_id_t               lane;
    logic                   reduce;
    logic                   low;
    logic [CountWidth-1:0]  chunk;
    logic                   fetch_a;
    logic [WindowWidth-1:0] window;
    logic                   last;
  } row_t;

  function automatic logic [CountWidth-1:0] chunks_of(logic [LongWordsWidth-1:0] words);
    return CountWidth'((words + LongWordsWidth'(ChunkWords - 1)) >> 2);
  endfunction

  function automatic logic [LongWordsWidth-1:0] clamp_words(logic [LongWordsWidth-1:0] words,
                                                            logic ctx);
    if (words < LongWordsWidth'(ChunkWords)) begin
      return LongWordsWidth'(ChunkWords);
    end else if (ctx && words > LongWordsWidth'(HalfWords)) begin
      return LongWordsWidth'(HalfWords);
    end else if (words > LongWordsWidth'(MaxWords)) begin
      return LongWordsWidth'(MaxWords);
    end
    return words;
  endfunction

  // words of chunk at and above the length read as zero
  function automatic chunk_t keep_words(chunk_t value, logic [CountWidth-1:0] chunk,
                                        logic [LongWordsWidth-1:0] words);
    chunk_t kept;
    for (int k = 0; k < ChunkWords; k++) begin
      kept[k*Word+:Word] = ((32'(chunk) * ChunkWords + k) < 32'(words)) ? value[k*Word+:Word] : '0;
    end
    return kept;
  endfunction

  function automatic sum_t csa_sum(sum_t x, sum_t y, sum_t z);
    return x ^ y ^ z;
  endfunction

  function automatic sum_t csa_carry(sum_t x, sum_t y, sum_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // ===========================================================================
  // Contexts and modulus buffer
  // ===========================================================================

  logic   [LongWordsWidth-1:0] ctx_words_q   [        2];
  word_t                       ctx_n0inv_q   [        2];
  logic                        ctx_secret_q  [        2];
  chunk_t                      modulus_q     [ModChunks];
  logic                        wide;

  logic                        accept;
  logic                        accept_ctx;
  logic                        accept_mod;
  logic                        accept_mul;
  logic                        accept_plain;
  logic   [LongWordsWidth-1:0] req_words;
  logic   [     ModChunks-1:0] req_mod_index;

  assign wide = (ctx_words_q[0] > LongWordsWidth'(HalfWords));
  assign req_words = ctx_words_q[req_i.ctx];

  always_comb begin
    req_mod_index = '0;
    for (int c = 0; c < ModChunks; c++) begin
      req_mod_index[c] = req_i.ctx ? (c == HalfModChunks + int'(req_i.chunk[2:0]))
                                   : (c == int'(req_i.chunk));
    end
  end

  // cleared by the scrub, once no product is left
  logic scrub_pending_q;
  logic scrub_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int x = 0; x < 2; x++) begin
        ctx_words_q[x]  <= LongWordsWidth'(ChunkWords);
        ctx_n0inv_q[x]  <= '0;
        ctx_secret_q[x] <= 1'b0;
      end
    end else if (scrub_clear) begin
      for (int x = 0; x < 2; x++) begin
        ctx_words_q[x]  <= LongWordsWidth'(ChunkWords);
        ctx_n0inv_q[x]  <= '0;
        ctx_secret_q[x] <= 1'b0;
      end
    end else if (accept_ctx) begin
      ctx_words_q[req_i.ctx]  <= clamp_words(req_i.words, req_i.ctx);
      ctx_n0inv_q[req_i.ctx]  <= req_i.data[Word-1:0];
      ctx_secret_q[req_i.ctx] <= req_i.secret;
    end else if (accept_mod) begin
      ctx_secret_q[req_i.ctx] <= ctx_secret_q[req_i.ctx] | req_i.secret;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < ModChunks; c++) begin
      if (scrub_clear) begin
        modulus_q[c] <= '0;
      end else if (accept_mod && req_mod_index[c]) begin
        modulus_q[c] <= keep_words(req_i.data, CountWidth'(req_i.chunk), req_words);
      end
    end
  end

  // ===========================================================================
  // Commands
  // ===========================================================================

  lane_t          lane_q    [NumLanes];
  lane_t          lane_d    [NumLanes];
  logic     [1:0] ctx_free;
  logic           take_bank;
  lane_id_t       take_lane;

  always_comb begin
    for (int x = 0; x < 2; x++) begin
      ctx_free[x] = !lane_q[2*x].busy && !lane_q[2*x+1].busy;
    end
    take_bank = lane_q[{req_i.ctx, 1'b0}].busy;
    take_lane = {req_i.ctx, (req_i.op == LM_MUL) && take_bank};

    case (req_i.op)
      LM_MUL:
      req_ready_o = short_idle_i && !(lane_q[{req_i.ctx, 1'b0}].busy && lane_q[{req_i.ctx, 1'b0}].plain)
                 && !(lane_q[{req_i.ctx, 1'b0}].busy && lane_q[{req_i.ctx, 1'b1}].busy);
      LM_PLAIN: req_ready_o = short_idle_i && ctx_free[req_i.ctx];
      default: req_ready_o = ctx_free[req_i.ctx];
    endcase
  end

  assign accept       = req_valid_i && req_ready_o;
  assign accept_ctx   = accept && (req_i.op == LM_CONTEXT);
  assign accept_mod   = accept && (req_i.op == LM_MODULUS);
  assign accept_mul   = accept && (req_i.op == LM_MUL);
  assign accept_plain = accept && (req_i.op == LM_PLAIN);

  always_comb begin
    busy_o = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      busy_o = busy_o | lane_q[l].busy;
    end
  end

  // ===========================================================================
  // Row select
  // ===========================================================================

  // Rows are chosen four cycles ahead of the multiplier, so the fetched
  // operands arrive in time. The oldest product with a row ready goes first,
  // and younger ones fill the cycles it spends waiting on its quotient. A
  // product in its first word goes ahead of older ones, so that its first
  // quotient is ready when the product before it has issued its last row.
  row_t                    lane_row     [NumLanes];
  logic     [NumLanes-1:0] eligible;
  logic     [NumLanes-1:0] starting;
  logic     [NumLanes-1:0] older_q      [NumLanes];
  lane_id_t                winner;
  logic                    any_eligible;
  row_t                    select_row;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      row_t row;
      row = '0;
      row.lane = lane_id_t'(l);
      row.window = lane_q[l].window;
      if (lane_q[l].plain) begin
        row.low = 1'b1;
        row.chunk = lane_q[l].step;
        row.fetch_a = (lane_q[l].step == '0) && (lane_q[l].window < lane_q[l].words);
        row.last    = (lane_q[l].window == lane_q[l].windows)
                    && (lane_q[l].step == lane_q[l].chunks - CountWidth'(1));
      end else begin
        row.reduce = !lane_q[l].step[0];
        row.low = row.reduce;
        row.chunk = CountWidth'(lane_q[l].step >> 1);
        row.fetch_a = !row.reduce && (row.chunk == '0);
        row.last    = row.reduce && (lane_q[l].window == lane_q[l].windows)
                    && (row.chunk == lane_q[l].chunks - CountWidth'(1));
      end
      row.valid = lane_q[l].busy && !lane_q[l].issued
               && !(row.reduce && row.chunk == '0 && lane_q[l].quotient_wait != '0);
      lane_row[l] = row;
      eligible[l] = row.valid;
      starting[l] = lane_q[l].window == '0;
    end

    winner = '0;
    any_eligible = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      logic beaten;
      beaten = 1'b0;
      for (int m = 0; m < NumLanes; m++) begin
        beaten = beaten | (eligible[m] && (starting[m] && !starting[l]
                                          || starting[m] == starting[l] && older_q[m][l]));
      end
      if (eligible[l] && !beaten) begin
        winner = lane_id_t'(l);
        any_eligible = 1'b1;
      end
    end
    select_row = any_eligible ? lane_row[winner] : '0;
  end

  // order of acceptance, older_q[l][m] set when lane l came before lane m
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NumLanes; l++) begin
        older_q[l] <= '0;
      end
    end else if (accept_mul || accept_plain) begin
      for (int l = 0; l < NumLanes; l++) begin
        if (take_lane == lane_id_t'(l)) begin
          older_q[l] <= '0;
        end else begin
          older_q[l][take_lane] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Row stages
  // ===========================================================================

  row_t   stage_q     [  Stages];
  row_t   feed_row;
  row_t   issue_row;
  row_t   mul_row_q;
  row_t   update_row;
  chunk_t feed_b_q;
  chunk_t mod_chunk_q;
  word_t  a_q         [NumLanes];
  word_t  q_next_q    [NumLanes];
  word_t  q_cur_q     [NumLanes];

  assign feed_row  = stage_q[FeedStage];
  assign issue_row = stage_q[IssueStage];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < Stages; d++) begin
        stage_q[d] <= '0;
      end
      mul_row_q  <= '0;
      update_row <= '0;
    end else begin
      stage_q[0] <= select_row;
      for (int d = 1; d < Stages; d++) begin
        stage_q[d] <= stage_q[d-1];
      end
      mul_row_q  <= issue_row;
      update_row <= mul_row_q;
    end
  end

  // operands of the issue cycle
  always_ff @(posedge clk_i) begin
    if (feed_row.valid && !feed_row.reduce) begin
      feed_b_q <= keep_words(req_i.feed_b, feed_row.chunk, lane_q[feed_row.lane].words);
      if (feed_row.chunk == '0) begin
        a_q[feed_row.lane] <= feed_row.fetch_a ? req_i.feed_a : '0;
      end
    end
    if (feed_row.valid && feed_row.reduce) begin
      mod_chunk_q <= modulus_q[feed_row.lane[1]?{1'b1, feed_row.chunk[2:0]} : feed_row.chunk[3:0]];
    end
    if (issue_row.valid && issue_row.reduce && issue_row.chunk == '0) begin
      q_cur_q[issue_row.lane] <= q_next_q[issue_row.lane];
    end
  end

  assign issue_valid_o = issue_row.valid;
  assign issue_y_o     = issue_row.reduce ? mod_chunk_q : feed_b_q;

  always_comb begin
    if (!issue_row.reduce) begin
      issue_x_o = a_q[issue_row.lane];
    end else if (issue_row.chunk == '0) begin
      issue_x_o = q_next_q[issue_row.lane];
    end else begin
      issue_x_o = q_cur_q[issue_row.lane];
    end
  end

  // ===========================================================================
  // Accumulators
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

  function automatic int region_base(logic ctx);
    return ctx ? RegionWords : 0;
  endfunction

  function automatic int region_top(logic ctx, logic is_wide);
    return (ctx || !is_wide) ? region_base(ctx) + RegionWords - 1 : BankWords - 1;
  endfunction

  // window of six words from one below the chunk, and the carry above it
  always_comb begin
    update_bank = update_row.lane[0];
    update_ctx = update_row.lane[1];
    update_base = region_base(update_ctx);
    update_top = region_top(update_ctx, wide);
    update_start = update_base + int'(update_row.chunk) * ChunkWords - 1;
    update_shift = update_row.low && (update_row.chunk == '0);
    update_plain = update_row.low && !update_row.reduce;

    above_kin = '0;
    for (int i = 0; i < NumSlots; i++) begin
      slot_value[i] = '0;
      slot_kin[i]   = '0;
    end
    for (int g = 0; g < BankWords; g++) begin
      for (int i = 0; i < NumSlots; i++) begin
        if (g == update_start + i && !(i == 0 && update_row.chunk == '0)) begin
          slot_value[i] = v_q[update_bank][g];
          slot_kin[i]   = kin_q[update_bank][g];
        end
      end
      if (g == update_start + NumSlots) begin
        above_kin = kin_q[update_bank][g];
      end
    end
  end

  // Rows of chunk 1 and up in a reduction or plain pass land one word lower,
  // because the accumulator has already moved down by a word.
  always_comb begin
    int offset;
    offset = (update_row.low && update_row.chunk != '0) ? 0 : 1;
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

  // clears at accept, row update with the move down, low word of a plain pass
  always_comb begin
    word_t bank_v  [BankWords];
    kin_t  bank_kin[BankWords];

    v_d   = v_q;
    kin_d = kin_q;

    if (accept_mul || accept_plain) begin
      for (int b = 0; b < 2; b++) begin
        if (accept_plain || take_lane[0] == b[0]) begin
          for (int g = 0; g < BankWords; g++) begin
            if (g >= region_base(req_i.ctx) && g <= region_top(req_i.ctx, wide)) begin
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
        if (relative == i && !(i == 0 && update_row.chunk == '0)) begin
          bank_v[g]   = slot_new[i];
          bank_kin[g] = slot_kin_new[i];
        end
      end
      if (relative == NumSlots) begin
        bank_kin[g] = above_kin_new;
      end
    end

    if (update_row.valid) begin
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
      if (update_plain && update_row.chunk == '0) begin
        v_d[!update_bank][update_base+int'(update_row.window)]   = slot_new[1];
        kin_d[!update_bank][update_base+int'(update_row.window)] = '0;
      end
    end
  end

  // Accumulator words need no reset: a product clears its region when it is
  // accepted and reads nothing it has not written. The scrub clears them so
  // that no value of a job is left behind.
  always_ff @(posedge clk_i) begin
    if (scrub_clear) begin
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
  // Quotient digit
  // ===========================================================================

  logic     digit_valid_q;
  lane_id_t digit_lane_q;
  word_t    digit_q;
  word_t    digit_n0inv_q;
  logic     q_valid_q;
  lane_id_t q_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      digit_valid_q <= 1'b0;
      digit_lane_q  <= '0;
      q_valid_q     <= 1'b0;
      q_lane_q      <= '0;
    end else begin
      digit_valid_q <= update_row.valid && !update_row.low && update_row.chunk == '0;
      digit_lane_q  <= update_row.lane;
      q_valid_q     <= digit_valid_q;
      q_lane_q      <= digit_lane_q;
    end
  end

  always_ff @(posedge clk_i) begin
    digit_q       <= slot_new[1];
    digit_n0inv_q <= ctx_n0inv_q[update_ctx];
    if (q_valid_q) begin
      q_next_q[q_lane_q] <= digit_q_i;
    end
  end

  assign digit_valid_o = digit_valid_q;
  assign digit_o       = digit_q;
  assign digit_n0inv_o = digit_n0inv_q;

  // ===========================================================================
  // Final pass
  // ===========================================================================

  // A Montgomery result is read twice, a chunk a cycle: first for the sign of
  // T - M, then for T or T - M. A plain result is read once, low half first.
  logic                      final_busy_q;
  lane_id_t                  final_lane_q;
  logic                      final_output_q;
  logic     [CountWidth-1:0] final_chunk_q;
  logic                      final_t_carry_q;
  logic                      final_d_carry_q;
  logic                      final_d_spill_q;
  logic                      final_ge_q;

  lane_t                     final_lane;
  logic                      final_start;
  lane_id_t                  final_pick;
  logic                      final_bank;
  int                        final_word;
  logic     [CountWidth-1:0] final_last;
  logic     [CountWidth-1:0] final_sign_chunk;
  logic                      final_sign_end;
  logic                      final_done;
  chunk_t                    final_v;
  chunk_t                    final_kin;
  chunk_t                    final_m;
  logic     [  ChunkWidth:0] final_t;
  logic     [  ChunkWidth:0] final_d;
  logic                      final_d_spill;
  logic                      final_ge;
  logic                      final_proceed;
  logic     [           3:0] final_mod_index;

  always_comb begin
    final_start = 1'b0;
    final_pick  = '0;
    for (int l = NumLanes - 1; l >= 0; l--) begin
      if (lane_q[l].queued) begin
        final_start = !final_busy_q;
        final_pick  = lane_id_t'(l);
      end
    end
  end

  always_comb begin
    int chunk;
    int words;
    int top;
    chunk_t not_m;
    chunk_t d_sum;
    chunk_t d_majority;

    final_lane = lane_q[final_lane_q];
    words = int'(final_lane.words);
    final_sign_chunk = CountWidth'(words / ChunkWords);
    final_sign_end = !final_output_q && (final_chunk_q == final_sign_chunk);
    final_last       = final_lane.plain ? CountWidth'(2 * final_lane.chunks - 1)
                                        : CountWidth'(final_lane.chunks - 1);
    final_done = final_busy_q && final_output_q && (final_chunk_q == final_last);
    final_proceed = final_output_q || final_lane.summed || (final_chunk_q < final_lane.sign_ready);

    chunk = int'(final_chunk_q);
    final_bank = final_lane_q[0];
    if (final_lane.plain) begin
      if (final_chunk_q < final_lane.chunks) begin
        final_bank = !final_lane_q[0];
      end else begin
        chunk = chunk - int'(final_lane.chunks);
      end
    end
    final_word = region_base(final_lane_q[1]) + chunk * ChunkWords;
    final_mod_index = final_lane_q[1] ? {1'b1, final_chunk_q[2:0]} : final_chunk_q[3:0];

    final_v = '0;
    final_kin = '0;
    for (int c = 0; c < BankWords / ChunkWords; c++) begin
      if (c * ChunkWords == final_word) begin
        for (int k = 0; k < ChunkWords; k++) begin
          final_v[k*Word+:Word]   = v_q[final_bank][c*ChunkWords+k];
          final_kin[k*Word+:Word] = Word'(kin_q[final_bank][c*ChunkWords+k]);
        end
      end
    end

    for (int k = 0; k < ChunkWords; k++) begin
      if (final_chunk_q < final_lane.chunks) begin
        final_m[k*Word+:Word] = modulus_q[final_mod_index][k*Word+:Word];
      end else begin
        final_m[k*Word+:Word] = '0;
      end
      not_m[k*Word+:Word] = (chunk * ChunkWords + k <= words) ? ~final_m[k*Word+:Word] : '0;
    end

    // T = V + carries, and D = T - M over s + 1 words as T + ~M + 1
    final_t = {1'b0, final_v} + {1'b0, final_kin} + (ChunkWidth + 1)'(final_t_carry_q);
    d_sum = final_v ^ final_kin ^ not_m;
    d_majority = (final_v & final_kin) | (final_v & not_m) | (final_kin & not_m);
    final_d       = {1'b0, d_sum} + {1'b0, d_majority[ChunkWidth-2:0], final_d_spill_q}
                  + (ChunkWidth + 1)'(final_d_carry_q);
    final_d_spill = d_majority[ChunkWidth-1];

    // T < 2M, so the carry out of word s of D says T >= M
    top = (words + 1) % ChunkWords;
    if (top == 0) begin
      final_ge = final_d[ChunkWidth] | final_d_spill;
    end else begin
      final_ge = final_d[top*Word];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_busy_q    <= 1'b0;
      final_lane_q    <= '0;
      final_output_q  <= 1'b0;
      final_chunk_q   <= '0;
      final_t_carry_q <= 1'b0;
      final_d_carry_q <= 1'b0;
      final_d_spill_q <= 1'b0;
      final_ge_q      <= 1'b0;
    end else if (final_start) begin
      final_busy_q    <= 1'b1;
      final_lane_q    <= final_pick;
      final_output_q  <= lane_q[final_pick].plain;
      final_chunk_q   <= '0;
      final_t_carry_q <= 1'b0;
      final_d_carry_q <= 1'b1;
      final_d_spill_q <= 1'b0;
    end else if (final_busy_q && final_proceed) begin
      if (final_sign_end) begin
        final_output_q  <= 1'b1;
        final_chunk_q   <= '0;
        final_ge_q      <= final_ge;
        final_t_carry_q <= 1'b0;
        final_d_carry_q <= 1'b1;
        final_d_spill_q <= 1'b0;
      end else begin
        final_busy_q    <= !final_done;
        final_chunk_q   <= final_chunk_q + CountWidth'(1);
        final_t_carry_q <= final_t[ChunkWidth];
        final_d_carry_q <= final_d[ChunkWidth];
        final_d_spill_q <= final_d_spill;
      end
    end
  end

  // ===========================================================================
  // Lane state
  // ===========================================================================

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      lane_d[l] = lane_q[l];

      if (lane_q[l].quotient_wait != '0) begin
        lane_d[l].quotient_wait = lane_q[l].quotient_wait - WaitWidth'(1);
      end

      // advance past the selected row
      if (any_eligible && winner == lane_id_t'(l)) begin
        if (lane_q[l].plain) begin
          if (lane_row[l].last) begin
            lane_d[l].issued = 1'b1;
          end else if (lane_q[l].step == StepWidth'(lane_q[l].chunks - CountWidth'(1))) begin
            lane_d[l].step   = '0;
            lane_d[l].window = lane_q[l].window + WindowWidth'(1);
          end else begin
            lane_d[l].step = lane_q[l].step + StepWidth'(1);
          end
        end else begin
          if (lane_row[l].fetch_a) begin
            lane_d[l].quotient_wait = WaitWidth'(QuotientWait);
          end
          if (lane_row[l].last) begin
            lane_d[l].issued = 1'b1;
          end else if (lane_q[l].window == '0) begin
            if (lane_q[l].step == StepWidth'(2 * lane_q[l].chunks - 1)) begin
              lane_d[l].step   = '0;
              lane_d[l].window = WindowWidth'(1);
            end else begin
              lane_d[l].step = lane_q[l].step + StepWidth'(2);
            end
          end else if (lane_q[l].window == lane_q[l].windows) begin
            lane_d[l].step = lane_q[l].step + StepWidth'(2);
          end else if (lane_q[l].step == StepWidth'(2 * lane_q[l].chunks - 1)) begin
            lane_d[l].step   = '0;
            lane_d[l].window = lane_q[l].window + WindowWidth'(1);
          end else begin
            lane_d[l].step = lane_q[l].step + StepWidth'(1);
          end
        end
      end

      // operand tags as the fetched words arrive
      if (feed_row.valid && !feed_row.reduce && feed_row.lane == lane_id_t'(l)) begin
        lane_d[l].secret = lane_d[l].secret | req_i.feed_b_secret
                         | (feed_row.fetch_a & req_i.feed_a_secret);
      end

      // A Montgomery result joins the final pass when the rows of its last word
      // start, and the sign pass follows those rows chunk by chunk.
      if (update_row.valid && update_row.lane == lane_id_t'(l)) begin
        if (update_row.last) begin
          lane_d[l].summed = 1'b1;
          lane_d[l].queued = lane_d[l].queued | lane_q[l].plain;
        end
        if (update_row.reduce && update_row.window == lane_q[l].windows) begin
          lane_d[l].sign_ready = update_row.chunk;
        end
      end
      if (any_eligible && winner == lane_id_t'(l) && !lane_q[l].plain
          && lane_q[l].window == lane_q[l].windows && lane_q[l].step == '0) begin
        lane_d[l].queued = 1'b1;
      end
      if (final_start && final_pick == lane_id_t'(l)) begin
        lane_d[l].queued = 1'b0;
      end
      if (final_done && final_lane_q == lane_id_t'(l)) begin
        lane_d[l].busy = 1'b0;
      end

      if ((accept_mul || accept_plain) && take_lane == lane_id_t'(l)) begin
        lane_d[l]         = '0;
        lane_d[l].busy    = 1'b1;
        lane_d[l].plain   = accept_plain;
        lane_d[l].id      = req_i.id;
        lane_d[l].secret  = req_i.secret | ctx_secret_q[req_i.ctx];
        lane_d[l].words   = req_words;
        lane_d[l].chunks  = chunks_of(req_words);
        lane_d[l].windows = accept_plain ? WindowWidth'(4 * chunks_of(req_words) - 1) : req_words;
        lane_d[l].step    = accept_plain ? '0 : StepWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NumLanes; l++) begin
        lane_q[l] <= '0;
      end
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        lane_q[l] <= lane_d[l];
      end
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
    end else begin
      rsp_valid_o <= final_busy_q && final_output_q && final_proceed;
    end
  end

  logic   [     LongIdWidth-1:0] result_id_q;
  logic                          result_ctx_q;
  logic   [LongChunkIdWidth-1:0] result_chunk_q;
  logic                          result_last_q;
  logic                          result_secret_q;
  chunk_t                        result_data_q;

  always_ff @(posedge clk_i) begin
    result_id_q     <= final_lane.id;
    result_ctx_q    <= final_lane_q[1];
    result_chunk_q  <= LongChunkIdWidth'(final_chunk_q);
    result_last_q   <= final_chunk_q == final_last;
    result_secret_q <= final_lane.secret;
    if (final_lane.plain) begin
      result_data_q <= final_t[ChunkWidth-1:0];
    end else begin
      result_data_q <= keep_words(
          final_ge_q ? final_d[ChunkWidth-1:0] : final_t[ChunkWidth-1:0],
          final_chunk_q,
          final_lane.words
      );
    end
  end

  // fetches of the row just selected
  always_comb begin
    rsp_o               = '0;
    rsp_o.fetch_a       = stage_q[0].valid && stage_q[0].fetch_a;
    rsp_o.fetch_b       = stage_q[0].valid && !stage_q[0].reduce;
    rsp_o.fetch_id      = lane_q[stage_q[0].lane].id;
    rsp_o.fetch_ctx     = stage_q[0].lane[1];
    rsp_o.fetch_a_word  = LongWordIdWidth'(stage_q[0].window);
    rsp_o.fetch_b_chunk = LongChunkIdWidth'(stage_q[0].chunk);
    rsp_o.id            = result_id_q;
    rsp_o.ctx           = result_ctx_q;
    rsp_o.chunk         = result_chunk_q;
    rsp_o.last          = result_last_q;
    rsp_o.secret        = result_secret_q;
    rsp_o.data          = result_data_q;
  end

  // ===========================================================================
  // Scrub
  // ===========================================================================

  // A scrub request waits until no product is left in the long mode, and
  // then clears the contexts, the modulus buffer and both accumulator banks
  // in one cycle.
  assign scrub_clear  = scrub_pending_q && !busy_o && !final_busy_q && !rsp_valid_o;
  assign scrub_busy_o = scrub_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_pending_q <= 1'b0;
    end else if (scrub_i) begin
      scrub_pending_q <= 1'b1;
    end else if (scrub_clear) begin
      scrub_pending_q <= 1'b0;
    end
  end

  logic unused;

  assign unused = ^{feed_row.low, feed_row.window, feed_row.last, update_row.fetch_a, final_lane};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the word a reduction drops is zero by the choice of q
  property dropped_word_zero;
    @(posedge clk_i) disable iff (!rst_ni)
      update_row.valid && update_row.reduce && update_row.chunk == '0 |-> slot_new[1] == '0;
  endproperty

  property carry_fits;
    @(posedge clk_i) disable iff (!rst_ni)
      update_row.valid |-> {1'b0, above_kin} + (KinWidth + 1)'(slot_carry[NumSlots-1])
                           < (KinWidth + 1)'(2 ** KinWidth);
  endproperty

  property window_in_region;
    @(posedge clk_i) disable iff (!rst_ni)
      update_row.valid |-> update_start + NumSlots <= update_top;
  endproperty

  property context_one_fits;
    @(posedge clk_i) disable iff (!rst_ni) accept && req_i.ctx |-> !wide;
  endproperty

  property plain_length;
    @(posedge clk_i) disable iff (!rst_ni) accept_plain |-> req_words <= LongWordsWidth'(HalfWords);
  endproperty

  assert property (dropped_word_zero);
  assert property (carry_fits);
  assert property (window_in_region);
  assert property (context_one_fits);
  assert property (plain_length);

  a_no_request_in_scrub :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_pending_q |-> !accept);
`endif

endmodule
