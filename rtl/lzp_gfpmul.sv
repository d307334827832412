// =============================================================================
// lzp_gfpmul.sv : word-serial Montgomery multiplier
// =============================================================================

module lzp_gfpmul
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg        = LzpCfg,
  parameter type      req_t      = lzp_dp_req_t,
  parameter type      rsp_t      = lzp_dp_rsp_t,
  parameter type      long_req_t = lzp_lm_req_t,
  parameter type      long_rsp_t = lzp_lm_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,

  input lzp_curve_t curve_i,

  input  logic req_valid_i,
  output logic req_ready_o,
  input  req_t req_i,

  output logic rsp_valid_o,
  output rsp_t rsp_o,

  // issue-to-use latency of a product in each context
  output logic [LatencyWidth-1:0] lat_p_o,
  output logic [LatencyWidth-1:0] lat_n_o,

  // long products
  input  logic      long_req_valid_i,
  output logic      long_req_ready_o,
  input  long_req_t long_req_i,
  output logic      long_rsp_valid_o,
  output long_rsp_t long_rsp_o,
  input  logic      long_scrub_i,
  output logic      long_scrub_busy_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Word = Cfg.WordWidth;
  localparam int unsigned Words = Cfg.OperandWidth / Cfg.WordWidth;
  localparam int unsigned ChunkWords = 4;
  localparam int unsigned MaxChunks = (Words + ChunkWords - 1) / ChunkWords;
  localparam int unsigned PadWords = MaxChunks * ChunkWords;
  localparam int unsigned ChunkWidth = ChunkWords * Word;
  localparam int unsigned AccWords = Words + 2;
  localparam int unsigned AccWidth = AccWords * Word;
  localparam int unsigned FinalWords = Words + 1;
  localparam int unsigned FinalWidth = FinalWords * Word;
  localparam int unsigned NumLanes = 5;
  localparam int unsigned LaneWidth = $clog2(NumLanes);
  localparam int unsigned MaskWidth = 72;
  localparam int unsigned PhaseWidth = 4;
  localparam int unsigned WindowWidth = 4;
  localparam int unsigned ChunkIdWidth = 2;

  // The quotient loop runs six cycles from one reduction row to the next q
  // (two multiplier stages, accumulate, resolve, two stages of n0inv * t).
  // A lane's window is therefore at least six cycles, and it is a multiple
  // of its 2k rows so that interleaved products fill every slot: three for
  // k = 1, two for k = 2, one for k = 3. Five lanes also hold the products
  // that start while earlier ones drain.
  localparam int unsigned PeriodNarrow = 6;
  localparam int unsigned PeriodWide = 8;
  localparam int unsigned TailCycles = 5;

  localparam int unsigned CtxP = 0;
  localparam int unsigned CtxN = 1;

  typedef logic [Word-1:0] word_t;
  typedef logic [Words-1:0][Word-1:0] words_t;
  typedef logic [PadWords-1:0][Word-1:0] padded_t;
  typedef logic [AccWidth-1:0] acc_t;
  typedef logic [LaneWidth-1:0] lane_id_t;

  // per-context schedule, fixed by the modulus length
  typedef struct packed {
    logic [WindowWidth-1:0]  words;
    logic [ChunkIdWidth-1:0] chunks;
    logic [PhaseWidth-1:0]   period;
    logic [LatencyWidth-1:0] latency;
    logic [MaskWidth-1:0]    slots;
    logic [PadWords-1:0]     used;
  } sched_t;

  // control of one product in flight
  typedef struct packed {
    logic                    busy;
    logic                    ctx;
    reg_addr_t               dst;
    logic                    write;
    logic [ChunkIdWidth-1:0] chunks;
    logic [PhaseWidth-1:0]   period;
    logic [WindowWidth-1:0]  words;
    logic [PhaseWidth-1:0]   phase;
    logic [WindowWidth-1:0]  window;
  } lane_t;

  // one 64 x 256 row on its way through the multipliers
  typedef struct packed {
    logic                    valid;
    lane_id_t                lane;
    logic                    reduce;
    logic [ChunkIdWidth-1:0] chunk;
    logic                    last;
  } row_t;

  function automatic acc_t csa_sum(acc_t x, acc_t y, acc_t z);
    return x ^ y ^ z;
  endfunction

  function automatic acc_t csa_carry(acc_t x, acc_t y, acc_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // Row slots of a product relative to its accept cycle. Window i holds the
  // reduction rows of q(i-1) on even phases and the rows of a(i) on odd ones.
  function automatic sched_t schedule(logic [WindowWidth-1:0] words_in);
    sched_t                        sc;
    logic        [WindowWidth-1:0] words;
    int unsigned                   slot;

    if (words_in == '0) begin
      words = 1;
    end else if (words_in > WindowWidth'(Words)) begin
      words = WindowWidth'(Words);
    end else begin
      words = words_in;
    end

    sc = '0;
    sc.words = words;
    sc.chunks = ChunkIdWidth'((words + WindowWidth'(ChunkWords - 1)) >> $clog2(ChunkWords));
    sc.period = (sc.chunks == 2) ? PhaseWidth'(PeriodWide) : PhaseWidth'(PeriodNarrow);
    sc.latency   = LatencyWidth'(words) * LatencyWidth'(sc.period)
                 + LatencyWidth'({sc.chunks - ChunkIdWidth'(1), 1'b0}) + LatencyWidth'(TailCycles);

    for (int i = 0; i <= Words; i++) begin
      for (int j = 0; j < MaxChunks; j++) begin
        slot = i * sc.period + 2 * j;
        if (j < sc.chunks && i >= 1 && i <= words && slot < MaskWidth) begin
          sc.slots[slot] = 1'b1;
        end
        if (j < sc.chunks && i < words && slot + 1 < MaskWidth) begin
          sc.slots[slot+1] = 1'b1;
        end
      end
    end

    for (int w = 0; w < PadWords; w++) begin
      sc.used[w] = (w < words);
    end
    return sc;
  endfunction

  function automatic words_t keep_words(operand_t value, logic [PadWords-1:0] used);
    words_t kept;
    for (int w = 0; w < Words; w++) begin
      kept[w] = used[w] ? value[w*Word+:Word] : '0;
    end
    return kept;
  endfunction

  function automatic logic [ChunkWords-1:0][Word-1:0] chunk_of(words_t value,
                                                               logic [ChunkIdWidth-1:0] chunk);
    padded_t                            padded;
    logic    [ChunkWords-1:0][Word-1:0] words;
    padded = padded_t'(value);
    words  = '0;
    for (int c = 0; c < MaxChunks; c++) begin
      if (chunk == ChunkIdWidth'(c)) begin
        words = padded[ChunkWords*c+:ChunkWords];
      end
    end
    return words;
  endfunction

  // ===========================================================================
  // Modulus contexts
  // ===========================================================================

  sched_t  sched_q  [2];
  words_t  modulus_q[2];
  word_t   n0inv_q  [2];

  logic    req_ctx;
  logic    req_setmod;
  sched_t  req_sched;
  sched_t  new_sched;
  logic    accept;
  logic    accept_mul;
  logic    accept_setmod;

  assign req_ctx    = (req_i.ctx == CTX_N);
  assign req_setmod = (req_i.op == GP_SETMOD);
  assign req_sched  = sched_q[req_ctx];
  assign new_sched  = schedule(req_ctx ? curve_i.n_words : curve_i.p_words);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_q[CtxP] <= schedule(WindowWidth'(1));
      sched_q[CtxN] <= schedule(WindowWidth'(1));
    end else if (accept_setmod) begin
      sched_q[req_ctx] <= new_sched;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_setmod) begin
      modulus_q[req_ctx] <= keep_words(req_i.a, new_sched.used);
      n0inv_q[req_ctx]   <= req_ctx ? curve_i.n_n0inv : curve_i.p_n0inv;
    end
  end

  assign lat_p_o = sched_q[CtxP].latency;
  assign lat_n_o = sched_q[CtxN].latency;

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic                         long_busy;
  logic                         long_digit_valid;
  word_t                        long_digit;
  word_t                        long_digit_n0inv;

  lane_t                        lane_q           [NumLanes];
  logic      [   MaskWidth-1:0] slots_q;
  logic                         setmod_busy_q;
  logic      [LatencyWidth-1:0] setmod_timer_q;
  reg_addr_t                    setmod_dst_q;

  logic      [    NumLanes-1:0] lane_free;
  logic                         any_free;
  logic                         all_free;
  lane_id_t                     free_lane;
  logic                         slots_clear;
  logic                         ready_mul;
  logic                         ready_setmod;

  always_comb begin
    free_lane = '0;
    for (int l = NumLanes - 1; l >= 0; l--) begin
      lane_free[l] = !lane_q[l].busy;
      if (lane_free[l]) begin
        free_lane = lane_id_t'(l);
      end
    end
  end

  assign any_free      = |lane_free;
  assign all_free      = &lane_free;
  assign slots_clear   = ((slots_q & req_sched.slots) == '0);
  assign ready_mul     = !setmod_busy_q && any_free && slots_clear;
  assign ready_setmod  = !setmod_busy_q && all_free;
  assign req_ready_o   = !long_busy && (req_setmod ? ready_setmod : ready_mul);

  assign accept        = req_valid_i && req_ready_o;
  assign accept_mul    = accept && !req_setmod;
  assign accept_setmod = accept && req_setmod;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q <= '0;
    end else begin
      slots_q <= (slots_q | (accept_mul ? req_sched.slots : '0)) >> 1;
    end
  end

  // SETMOD waits for an empty unit and holds it until its own response, so
  // no product can land on the response cycle it was given.
  logic setmod_fire;

  assign setmod_fire = setmod_busy_q && (setmod_timer_q == LatencyWidth'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setmod_busy_q  <= 1'b0;
      setmod_timer_q <= '0;
      setmod_dst_q   <= '0;
    end else if (accept_setmod) begin
      setmod_busy_q  <= 1'b1;
      setmod_timer_q <= req_sched.latency - LatencyWidth'(1);
      setmod_dst_q   <= req_i.dst;
    end else if (setmod_busy_q) begin
      setmod_busy_q  <= !setmod_fire;
      setmod_timer_q <= setmod_timer_q - LatencyWidth'(1);
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  word_t                 a_q          [NumLanes] [Words];
  words_t                b_q          [NumLanes];
  word_t                 q_q          [NumLanes];
  acc_t                  sum_q        [NumLanes];
  acc_t                  carry_q      [NumLanes];
  logic                  cin_q        [NumLanes];

  logic   [NumLanes-1:0] row_valid;
  logic   [NumLanes-1:0] lane_done;
  logic   [NumLanes-1:0] q_write;
  word_t                 q_next;

  row_t                  update;
  logic                  update_shift;
  acc_t                  update_sum;
  acc_t                  update_carry;
  logic                  update_cin;

  // The row a lane issues is decoded from its next state, so the multiplier
  // inputs see only registered selects.
  function automatic row_t decode(logic busy, logic [PhaseWidth-1:0] phase,
                                  logic [WindowWidth-1:0] window, logic [WindowWidth-1:0] words,
                                  logic [ChunkIdWidth-1:0] chunks, lane_id_t id);
    row_t row;
    row = '0;
    row.lane = id;
    row.reduce = !phase[0];
    row.chunk = ChunkIdWidth'(phase >> 1);
    row.valid  = busy && (phase < PhaseWidth'({chunks, 1'b0}))
              && (row.reduce ? (window != '0 && window <= words) : (window < words));
    row.last = row.reduce && (window == words) && (row.chunk == chunks - ChunkIdWidth'(1));
    return row;
  endfunction

  lane_t lane_next [NumLanes];
  row_t  lane_row_q[NumLanes];

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      lane_next[l] = lane_q[l];
      if (accept_mul && free_lane == lane_id_t'(l)) begin
        lane_next[l].busy   = 1'b1;
        lane_next[l].ctx    = req_ctx;
        lane_next[l].dst    = req_i.dst;
        lane_next[l].write  = (req_i.op == GP_MUL);
        lane_next[l].chunks = req_sched.chunks;
        lane_next[l].period = req_sched.period;
        lane_next[l].words  = req_sched.words;
        lane_next[l].phase  = PhaseWidth'(1);
        lane_next[l].window = '0;
      end else if (lane_q[l].busy) begin
        if (lane_q[l].phase == lane_q[l].period - PhaseWidth'(1)) begin
          lane_next[l].phase  = '0;
          lane_next[l].window = lane_q[l].window + WindowWidth'(1);
        end else begin
          lane_next[l].phase = lane_q[l].phase + PhaseWidth'(1);
        end
        if (lane_done[l]) begin
          lane_next[l].busy = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NumLanes; l++) begin
        lane_q[l]     <= '0;
        lane_row_q[l] <= '0;
      end
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        lane_q[l] <= lane_next[l];
        lane_row_q[l] <= decode(
            lane_next[l].busy,
            lane_next[l].phase,
            lane_next[l].window,
            lane_next[l].words,
            lane_next[l].chunks,
            lane_id_t'(l)
        );
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      row_valid[l] = lane_row_q[l].valid;
    end
  end

  // Operands and accumulators need no reset: a lane clears its accumulator
  // when it takes a product and reads nothing it has not written.
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (accept_mul && free_lane == lane_id_t'(l)) begin
        for (int w = 0; w < Words; w++) begin
          a_q[l][w] <= req_sched.used[w] ? req_i.a[w*Word+:Word] : '0;
        end
        b_q[l]     <= keep_words(req_i.b, req_sched.used);
        sum_q[l]   <= '0;
        carry_q[l] <= '0;
        cin_q[l]   <= 1'b0;
      end else begin
        if (row_valid[l] && !lane_row_q[l].reduce
            && lane_row_q[l].chunk == lane_q[l].chunks - ChunkIdWidth'(1)) begin
          for (int w = 0; w < Words - 1; w++) begin
            a_q[l][w] <= a_q[l][w+1];
          end
          a_q[l][Words-1] <= '0;
        end
        if (update.valid && update.lane == lane_id_t'(l)) begin
          sum_q[l]   <= update_sum;
          carry_q[l] <= update_carry;
          cin_q[l]   <= update_cin;
        end
      end
      if (q_write[l]) begin
        q_q[l] <= q_next;
      end
    end
  end

  // ===========================================================================
  // Row select and multipliers
  // ===========================================================================

  row_t                             issue;
  word_t                            issue_x;
  logic  [ChunkWords-1:0][Word-1:0] issue_y;
  row_t                             row1_q;
  row_t                             row2_q;

  always_comb begin
    issue   = '0;
    issue_x = '0;
    issue_y = '0;
    for (int l = 0; l < NumLanes; l++) begin
      if (row_valid[l]) begin
        issue = issue | lane_row_q[l];
        issue_x = issue_x | (lane_row_q[l].reduce ? q_q[l] : a_q[l][0]);
        issue_y = issue_y |
            chunk_of(lane_row_q[l].reduce ? modulus_q[lane_q[l].ctx] : b_q[l], lane_row_q[l].chunk);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row1_q <= '0;
      row2_q <= '0;
    end else begin
      row1_q <= issue;
      row2_q <= row1_q;
    end
  end

  logic  [ChunkWords-1:0][2*Word-1:0] part_sum;
  logic  [ChunkWords-1:0][2*Word-1:0] part_carry;

  // The long mode issues rows only while every short lane is free.
  logic                               long_issue_valid;
  word_t                              long_issue_x;
  logic  [ChunkWords-1:0][  Word-1:0] long_issue_y;
  word_t                              mul_x;
  logic  [ChunkWords-1:0][  Word-1:0] mul_y;

  assign mul_x = long_issue_valid ? long_issue_x : issue_x;
  assign mul_y = long_issue_valid ? long_issue_y : issue_y;

  for (genvar m = 0; m < ChunkWords; m++) begin : g_mul
    lzp_gfpmul_mul64 #(
      .Width(Word)
    ) u_mul (
      .clk_i  (clk_i),
      .a_i    (mul_x),
      .b_i    (mul_y[m]),
      .sum_o  (part_sum[m]),
      .carry_o(part_carry[m])
    );
  end

  // ===========================================================================
  // Accumulate
  // ===========================================================================

  // Even and odd multipliers never overlap, so the row is four vectors.
  logic [ChunkWidth-1:0] even_sum;
  logic [ChunkWidth-1:0] even_carry;
  logic [ChunkWidth-1:0] odd_sum;
  logic [ChunkWidth-1:0] odd_carry;

  assign even_sum   = {part_sum[2], part_sum[0]};
  assign even_carry = {part_carry[2], part_carry[0]};
  assign odd_sum    = {part_sum[3], part_sum[1]};
  assign odd_carry  = {part_carry[3], part_carry[1]};

  assign update = row2_q;

  // The reduction row of chunk 0 also drops the low word, which is zero by
  // the choice of q. Later reduction chunks therefore land one word lower.
  function automatic acc_t place(logic [ChunkWidth-1:0] vector, logic reduce,
                                 logic [ChunkIdWidth-1:0] chunk, int unsigned skew);
    acc_t                  wide;
    logic [ChunkIdWidth:0] code;
    wide = acc_t'(vector) << (skew * Word);
    code = {reduce, chunk};
    case (code)
      3'b0_01: return wide << (ChunkWords * Word);
      3'b0_10: return wide << (2 * ChunkWords * Word);
      3'b1_01: return wide << ((ChunkWords - 1) * Word);
      3'b1_10: return wide << ((2 * ChunkWords - 1) * Word);
      default: return wide;
    endcase
  endfunction

  acc_t acc_sum;
  acc_t acc_carry;
  logic acc_cin;

  always_comb begin
    acc_t row_es;
    acc_t row_ec;
    acc_t row_os;
    acc_t row_oc;
    acc_t s1;
    acc_t c1;
    acc_t s2;
    acc_t c2;
    acc_t s3;
    acc_t c3;
    acc_t s4;
    acc_t c4;

    acc_sum   = '0;
    acc_carry = '0;
    acc_cin   = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      if (update.lane == lane_id_t'(l)) begin
        acc_sum   = sum_q[l];
        acc_carry = carry_q[l];
        acc_cin   = cin_q[l];
      end
    end

    row_es = place(even_sum, update.reduce, update.chunk, 0);
    row_ec = place(even_carry, update.reduce, update.chunk, 0);
    row_os = place(odd_sum, update.reduce, update.chunk, 1);
    row_oc = place(odd_carry, update.reduce, update.chunk, 1);

    // 6:2 compression, the pending carry enters at the free bit 0
    s1 = csa_sum(acc_sum, acc_carry, row_es);
    c1 = csa_carry(acc_sum, acc_carry, row_es) | acc_t'(acc_cin);
    s2 = csa_sum(row_ec, row_os, row_oc);
    c2 = csa_carry(row_ec, row_os, row_oc);
    s3 = csa_sum(s1, c1, s2);
    c3 = csa_carry(s1, c1, s2);
    s4 = csa_sum(s3, c3, c2);
    c4 = csa_carry(s3, c3, c2);

    // The low word of sum and carry adds to 0 or 2^64 here, so any set bit
    // means a carry into the next word.
    update_shift = update.reduce && (update.chunk == '0);
    if (update_shift) begin
      update_sum   = s4 >> Word;
      update_carry = c4 >> Word;
      update_cin   = |(s4[Word-1:0] | c4[Word-1:0]);
    end else begin
      update_sum   = s4;
      update_carry = c4;
      update_cin   = 1'b0;
    end
  end

  // ===========================================================================
  // Quotient digit
  // ===========================================================================

  // q(i) = n0inv * (low word of the shifted accumulator plus a(i) * b(0)),
  // taken while the a(i) chunk 0 row is being accumulated.
  logic     resolve;
  word_t    low_sum;
  logic     digit_valid_q;
  lane_id_t digit_lane_q;
  word_t    digit_q;
  word_t    digit_n0inv_q;
  logic     mul_valid_q;
  lane_id_t mul_lane_q;

  logic     update_ctx;

  assign resolve = update.valid && !update.reduce && (update.chunk == '0);

  always_comb begin
    update_ctx = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      if (update.lane == lane_id_t'(l)) begin
        update_ctx = lane_q[l].ctx;
      end
    end
  end

  always_comb begin
    word_t s1;
    word_t c1;
    word_t s2;
    word_t c2;
    s1 = acc_sum[Word-1:0] ^ acc_carry[Word-1:0] ^ part_sum[0][Word-1:0];
    c1      = (((acc_sum[Word-1:0] & acc_carry[Word-1:0])
              | (acc_sum[Word-1:0] & part_sum[0][Word-1:0])
              | (acc_carry[Word-1:0] & part_sum[0][Word-1:0])) << 1) | word_t'(acc_cin);
    s2 = s1 ^ c1 ^ part_carry[0][Word-1:0];
    c2 = ((s1 & c1) | (s1 & part_carry[0][Word-1:0]) | (c1 & part_carry[0][Word-1:0])) << 1;
    low_sum = s2 + c2;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      digit_valid_q <= 1'b0;
      digit_lane_q  <= '0;
      mul_valid_q   <= 1'b0;
      mul_lane_q    <= '0;
    end else begin
      digit_valid_q <= resolve;
      digit_lane_q  <= update.lane;
      mul_valid_q   <= digit_valid_q;
      mul_lane_q    <= digit_lane_q;
    end
  end

  always_ff @(posedge clk_i) begin
    digit_q       <= low_sum;
    digit_n0inv_q <= n0inv_q[update_ctx];
  end

  lzp_gfpmul_mullo #(
    .Width(Word)
  ) u_digit (
    .clk_i    (clk_i),
    .a_i      (long_digit_valid ? long_digit : digit_q),
    .b_i      (long_digit_valid ? long_digit_n0inv : digit_n0inv_q),
    .product_o(q_next)
  );

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      q_write[l] = mul_valid_q && (mul_lane_q == lane_id_t'(l));
    end
  end

  // ===========================================================================
  // Final subtraction
  // ===========================================================================

  logic                       final1_valid_q;
  lane_id_t                   final1_lane_q;
  logic      [FinalWidth-1:0] final1_sum;
  logic      [FinalWidth-1:0] final1_carry;
  logic                       final1_cin;
  logic                       final1_ctx;
  reg_addr_t                  final1_dst;
  logic                       final1_write;
  reg_addr_t                  final2_dst_q;
  logic                       final2_write_q;
  logic                       final2_valid;
  operand_t                   final2_result;
  logic                       final2_zero;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      lane_done[l] = final1_valid_q && (final1_lane_q == lane_id_t'(l));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final1_valid_q <= 1'b0;
      final1_lane_q  <= '0;
    end else begin
      final1_valid_q <= update.valid && update.last;
      final1_lane_q  <= update.lane;
    end
  end

  always_comb begin
    final1_sum   = '0;
    final1_carry = '0;
    final1_cin   = 1'b0;
    final1_ctx   = 1'b0;
    final1_dst   = '0;
    final1_write = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      if (final1_lane_q == lane_id_t'(l)) begin
        final1_sum   = sum_q[l][FinalWidth-1:0];
        final1_carry = carry_q[l][FinalWidth-1:0];
        final1_cin   = cin_q[l];
        final1_ctx   = lane_q[l].ctx;
        final1_dst   = lane_q[l].dst;
        final1_write = lane_q[l].write;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    final2_dst_q   <= final1_dst;
    final2_write_q <= final1_write;
  end

  lzp_gfpmul_final #(
    .Word (Word),
    .Words(Words)
  ) u_final (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (final1_valid_q),
    .sum_i    (final1_sum),
    .carry_i  (final1_carry),
    .cin_i    (final1_cin),
    .modulus_i(modulus_q[final1_ctx]),
    .valid_o  (final2_valid),
    .result_o (final2_result),
    .zero_o   (final2_zero)
  );

  // ===========================================================================
  // Response
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
    end else begin
      rsp_valid_o <= final2_valid || setmod_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_o <= '0;
    if (final2_valid) begin
      rsp_o.dst             <= final2_dst_q;
      rsp_o.wen             <= final2_write_q;
      rsp_o.data            <= final2_result;
      rsp_o.flags[FlagZero] <= final2_zero;
    end else begin
      rsp_o.dst <= setmod_dst_q;
    end
  end

  // ===========================================================================
  // Long mode
  // ===========================================================================

  logic short_idle;

  assign short_idle = all_free && !setmod_busy_q && !req_valid_i;

  lzp_gfpmul_long #(
    .Cfg  (Cfg),
    .req_t(long_req_t),
    .rsp_t(long_rsp_t)
  ) u_long (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (long_req_valid_i),
    .req_ready_o  (long_req_ready_o),
    .req_i        (long_req_i),
    .rsp_valid_o  (long_rsp_valid_o),
    .rsp_o        (long_rsp_o),
    .short_idle_i (short_idle),
    .busy_o       (long_busy),
    .scrub_i      (long_scrub_i),
    .scrub_busy_o (long_scrub_busy_o),
    .issue_valid_o(long_issue_valid),
    .issue_x_o    (long_issue_x),
    .issue_y_o    (long_issue_y),
    .part_sum_i   (part_sum),
    .part_carry_i (part_carry),
    .digit_valid_o(long_digit_valid),
    .digit_o      (long_digit),
    .digit_n0inv_o(long_digit_n0inv),
    .digit_q_i    (q_next)
  );

  logic unused;

  assign unused = ^{curve_i, req_i.acc, req_i.csel, req_i.swap, req_i.imm, req_i.a_secret,
                    req_i.b_secret};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // response cycles promised at accept, bit m for m cycles ahead
  logic [2**LatencyWidth-1:0] promised_q;
  logic [   LatencyWidth-1:0] rows_q     [NumLanes];
  logic                       clash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      promised_q <= '0;
      clash_q    <= 1'b0;
      for (int l = 0; l < NumLanes; l++) begin
        rows_q[l] <= '0;
      end
    end else begin
      clash_q <= accept && promised_q[req_sched.latency];
      promised_q <= (promised_q >> 1)
                  | (accept ? ((2**LatencyWidth)'(1) << (req_sched.latency - 1)) : '0);
      for (int l = 0; l < NumLanes; l++) begin
        if (accept_mul && free_lane == lane_id_t'(l)) begin
          rows_q[l] <= '0;
        end else if (row_valid[l]) begin
          rows_q[l] <= rows_q[l] + LatencyWidth'(1);
        end
      end
    end
  end

  property fixed_latency;
    @(posedge clk_i) disable iff (!rst_ni) rsp_valid_o == promised_q[0];
  endproperty

  property one_response_per_cycle;
    @(posedge clk_i) disable iff (!rst_ni) !clash_q;
  endproperty

  property one_row_per_cycle;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        row_valid
    );
  endproperty

  property update_owned;
    @(posedge clk_i) disable iff (!rst_ni) update.valid |-> lane_q[update.lane].busy;
  endproperty

  property occupancy_bound;
    @(posedge clk_i) disable iff (!rst_ni)
      final1_valid_q |-> rows_q[final1_lane_q]
                         == LatencyWidth'(2 * lane_q[final1_lane_q].words * lane_q[final1_lane_q].chunks);
  endproperty

  property setmod_alone;
    @(posedge clk_i) disable iff (!rst_ni) setmod_busy_q |-> all_free && slots_q == '0;
  endproperty

  assert property (fixed_latency);
  assert property (one_response_per_cycle);
  assert property (one_row_per_cycle);
  assert property (update_owned);
  assert property (occupancy_bound);
  assert property (setmod_alone);

  property long_rows_alone;
    @(posedge clk_i) disable iff (!rst_ni) long_issue_valid |-> row_valid == '0;
  endproperty

  property long_digit_alone;
    @(posedge clk_i) disable iff (!rst_ni) long_digit_valid |-> !digit_valid_q;
  endproperty

  assert property (long_rows_alone);
  assert property (long_digit_alone);
`endif

endmodule
