// =============================================================================
// bn_feed_fv.sv : long-product feed proof harness
// =============================================================================

module bn_feed_fv
  import lzp_pkg::*;
#(
  parameter int unsigned FvMaxChunks = 3,
  parameter bit          FvData      = 1'b0,
  parameter bit          FvCover     = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,

  // commands of lzp_bn
  input logic       cmd_valid_i,
  input logic       cmd_plain_i,
  input logic       cmd_ctx_i,
  input bn_addr_t   cmd_a_i,
  input bn_addr_t   cmd_b_i,
  input bn_addr_t   cmd_d_i,
  input bn_len_t    cmd_a_words_i,
  input logic [1:0] cmd_chunks_i,

  // choices of the long mode
  input logic                        ready_i,
  input logic                        row_valid_i,
  input logic [                 1:0] row_lane_i,
  input logic [                 1:0] row_kind_i,
  input logic [                 1:0] row_sub_i,
  input logic [LongChunkIdWidth-1:0] row_chunk_i,
  input logic [ LongWordIdWidth-1:0] row_word_i,
  input logic                        row_end_i,
  input logic                        final_valid_i,
  input logic [                 1:0] final_lane_i
);

  localparam int unsigned NumLanes = 4;
  localparam int unsigned ChunkWords = 4;
  localparam int unsigned LaneWidth = 2;
  localparam int unsigned FreeRows = 4;
  localparam int unsigned FreeWidth = 3;
  localparam int unsigned ResultDepth = 4;
  localparam int unsigned SubWordWidth = 2;

  // rows of the long mode, as the fetches see them
  localparam logic [1:0] RowQ = 2'd0;  // q*M, no fetch
  localparam logic [1:0] RowB = 2'd1;  // a_i*B past its first chunk, B only
  localparam logic [1:0] RowA = 2'd2;  // first chunk of a_i*B, a_i in the current word of A
  localparam logic [1:0] RowNext = 2'd3;  // the same, a_i in the next word of A

  typedef logic [LaneWidth-1:0] lane_id_t;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // ===========================================================================
  // Feed
  // ===========================================================================

  logic                                               cmd_ready;
  logic        [   NumLanes-1:0]                      slot_busy;
  bn_addr_t    [   NumLanes-1:0]                      slot_a;
  bn_addr_t    [   NumLanes-1:0]                      slot_b;
  bn_addr_t    [   NumLanes-1:0]                      slot_d;
  bn_len_t     [   NumLanes-1:0]                      slot_a_words;
  bn_len_t     [   NumLanes-1:0]                      slot_b_words;
  bn_len_t     [   NumLanes-1:0]                      slot_d_words;
  logic                                               lm_valid;
  logic                                               lm_ready;
  lzp_lm_req_t                                        lm_req;
  logic                                               lm_rsp_valid;
  lzp_lm_rsp_t                                        lm_rsp;
  logic        [            1:0]                      fetch_valid;
  logic        [            1:0][BnBankAddrWidth-1:0] fetch_addr;
  logic        [            1:0]                      back_valid;
  logic        [            1:0]                      back_write;
  logic        [            1:0][BnBankAddrWidth-1:0] back_addr;
  logic        [            1:0]                      back_grant;
  logic        [            1:0][    BnWordWidth-1:0] rd_data;
  bn_len_t                                            cmd_chunks;

  assign cmd_chunks = bn_len_t'(cmd_chunks_i);

  lzp_bn_feed u_feed (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cmd_valid_i   (cmd_valid_i),
    .cmd_ready_o   (cmd_ready),
    .cmd_op_i      (cmd_plain_i ? LM_PLAIN : LM_MUL),
    .cmd_ctx_i     (cmd_ctx_i),
    .cmd_words_i   ('0),
    .cmd_chunk_i   ('0),
    .cmd_secret_i  (1'b0),
    .cmd_data_i    ('0),
    .cmd_a_i       (cmd_a_i),
    .cmd_b_i       (cmd_b_i),
    .cmd_d_i       (cmd_d_i),
    .cmd_a_words_i (cmd_a_words_i),
    .cmd_b_words_i (cmd_chunks),
    .cmd_d_words_i (cmd_plain_i ? bn_len_t'(2 * cmd_chunks) : cmd_chunks),
    .slot_busy_o   (slot_busy),
    .slot_a_o      (slot_a),
    .slot_b_o      (slot_b),
    .slot_d_o      (slot_d),
    .slot_a_words_o(slot_a_words),
    .slot_b_words_o(slot_b_words),
    .slot_d_words_o(slot_d_words),
    .lm_valid_o    (lm_valid),
    .lm_ready_i    (lm_ready),
    .lm_req_o      (lm_req),
    .lm_rsp_valid_i(lm_rsp_valid),
    .lm_rsp_i      (lm_rsp),
    .fetch_valid_o (fetch_valid),
    .fetch_addr_o  (fetch_addr),
    .back_valid_o  (back_valid),
    .back_write_o  (back_write),
    .back_addr_o   (back_addr),
    .back_secret_o (),
    .back_data_o   (),
    .back_grant_i  (back_grant),
    .rd_data_i     (rd_data),
    .rd_secret_i   ('0)
  );

  // A product has one to FvMaxChunks chunks. A Montgomery product's A has at
  // most as many words as its B, as the sequencer gives them, and a plain
  // product's A at most the eight words that the feed holds.
  always_comb begin
    if (cmd_valid_i) begin
      assume (cmd_chunks_i != '0 && 32'(cmd_chunks_i) <= FvMaxChunks);
      assume (cmd_a_words_i != '0);
      assume (cmd_plain_i ? cmd_a_words_i <= bn_len_t'(8) : cmd_a_words_i == cmd_chunks);
    end
  end

  // ===========================================================================
  // bnmem
  // ===========================================================================

  // The fetches win their bank and the feed's own port takes the rest. A read
  // returns its bank and word address in every 64-bit word of the data, or
  // zero where the data is not checked.
  function automatic bn_word_t pattern(logic bank, logic [BnBankAddrWidth-1:0] addr);
    bn_word_t data;
    data = '0;
    if (FvData) begin
      for (int k = 0; k < ChunkWords; k++) begin
        data[k*WordWidth+:WordWidth] = WordWidth'({bank, addr, 2'(k)});
      end
    end
    return data;
  endfunction

  logic [1:0]                      read_q;
  logic [1:0][BnBankAddrWidth-1:0] read_addr_q;

  always_comb begin
    for (int x = 0; x < 2; x++) begin
      back_grant[x] = back_valid[x] && !fetch_valid[x];
      rd_data[x]    = read_q[x] ? pattern(x[0], read_addr_q[x]) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= '0;
      read_addr_q <= '0;
    end else begin
      for (int x = 0; x < 2; x++) begin
        read_q[x]      <= fetch_valid[x] || (back_grant[x] && !back_write[x]);
        read_addr_q[x] <= fetch_valid[x] ? fetch_addr[x] : back_addr[x];
      end
    end
  end

  // ===========================================================================
  // Long mode
  // ===========================================================================

  // Four lanes, two per context, take products as the long mode does. Any
  // lane may issue a row in any cycle, and a product's rows may end at any
  // time. A Montgomery product takes its words of A in order, and it issues
  // at least four rows of q*M after the first row that uses one word of A
  // and before the first that uses the next. The long mode issues 4*ceil(s/4)
  // of them there, and 3*ceil(s/4) + 1 before the second word, so this holds
  // whenever A has a second word. A plain product may use any word of A in
  // any order.
  typedef struct packed {
    logic                   busy;
    logic                   plain;
    logic [LongIdWidth-1:0] id;
    logic                   done;
    logic                   final_done;
    bn_len_t                word;
    logic                   seen;
    logic [FreeWidth-1:0]   free;
  } lane_t;

  lane_t                      lane_q        [NumLanes];
  lane_t                      lane_row;
  logic                       row_go;
  logic                       end_go;
  logic                       take_low;
  lane_id_t                   take_lane;
  logic                       accept;
  logic                       final_busy_q;
  lane_id_t                   final_lane_q;
  logic                       final_output_q;
  bn_len_t                    final_count_q;
  lane_t                      final_lane;
  bn_len_t                    final_words;
  logic                       final_go;

  always_comb begin
    lane_t low;
    lane_t high;
    low       = lane_q[{lm_req.ctx, 1'b0}];
    high      = lane_q[{lm_req.ctx, 1'b1}];
    take_low  = !(lm_req.op == LM_MUL && low.busy);
    take_lane = {lm_req.ctx, !take_low};
    if (lm_req.op == LM_MUL) begin
      lm_ready = ready_i && !(low.busy && low.plain) && !(low.busy && high.busy);
    end else begin
      lm_ready = ready_i && !low.busy && !high.busy;
    end
    accept = lm_valid && lm_ready;
  end

  always_comb begin
    lane_row = lane_q[row_lane_i];
    row_go   = row_valid_i && !row_end_i && lane_row.busy && !lane_row.done;
    end_go   = row_valid_i && row_end_i && lane_row.busy && !lane_row.done;
    if (row_go) begin
      assume (bn_len_t'(row_chunk_i) < slot_b_words[lane_row.id]);
    end
    if (row_go && !lane_row.plain && row_kind_i == RowNext) begin
      assume (lane_row.seen && lane_row.free == FreeWidth'(FreeRows)
              && lane_row.word + 1'b1 < slot_a_words[lane_row.id]);
    end

    lm_rsp               = '0;
    lm_rsp.fetch_a       = row_go && row_kind_i inside {RowA, RowNext};
    lm_rsp.fetch_b       = row_go && row_kind_i != RowQ;
    lm_rsp.fetch_id      = lane_row.id;
    lm_rsp.fetch_b_chunk = row_chunk_i;
    if (lane_row.plain) begin
      lm_rsp.fetch_a_word = row_word_i;
    end else if (row_kind_i == RowNext) begin
      lm_rsp.fetch_a_word = {LongWordIdWidth'(lane_row.word + 1'b1), row_sub_i};
    end else begin
      lm_rsp.fetch_a_word = {LongWordIdWidth'(lane_row.word), row_sub_i};
    end

    // one final pass at a time, a Montgomery one reading the sign first
    final_lane   = lane_q[final_lane_q];
    final_words  = slot_d_words[final_lane.id];
    final_go     = !final_busy_q && final_valid_i && lane_q[final_lane_i].busy
                && lane_q[final_lane_i].done && !lane_q[final_lane_i].final_done;
    lm_rsp_valid = final_busy_q && final_output_q;
    lm_rsp.id    = final_lane.id;
    lm_rsp.chunk = LongChunkIdWidth'(final_count_q);
    lm_rsp.last  = final_count_q == final_words - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NumLanes; l++) begin
        lane_q[l] <= '0;
      end
      final_busy_q   <= 1'b0;
      final_lane_q   <= '0;
      final_output_q <= 1'b0;
      final_count_q  <= '0;
    end else begin
      // rows
      if (end_go) begin
        lane_q[row_lane_i].done <= 1'b1;
      end
      if (row_go) begin
        unique case (row_kind_i)
          RowQ: begin
            if (lane_row.seen && lane_row.free != FreeWidth'(FreeRows)) begin
              lane_q[row_lane_i].free <= lane_row.free + 1'b1;
            end
          end
          RowA: lane_q[row_lane_i].seen <= 1'b1;
          RowNext: begin
            lane_q[row_lane_i].word <= lane_row.word + 1'b1;
            lane_q[row_lane_i].free <= '0;
          end
          default: ;
        endcase
      end

      // final pass
      if (final_go) begin
        final_busy_q <= 1'b1;
        final_lane_q <= final_lane_i;
        final_output_q <= lane_q[final_lane_i].plain;
        final_count_q <= '0;
        lane_q[final_lane_i].final_done <= 1'b1;
      end else if (final_busy_q) begin
        if (!final_output_q) begin
          if (final_count_q == final_words - 1'b1) begin
            final_output_q <= 1'b1;
            final_count_q  <= '0;
          end else begin
            final_count_q <= final_count_q + 1'b1;
          end
        end else if (lm_rsp.last) begin
          final_busy_q <= 1'b0;
          lane_q[final_lane_q].busy <= 1'b0;
        end else begin
          final_count_q <= final_count_q + 1'b1;
        end
      end

      // a taken product
      if (accept) begin
        lane_q[take_lane] <= '{
            busy: 1'b1,
            plain: lm_req.op == LM_PLAIN,
            id: lm_req.id,
            done: 1'b0,
            final_done: 1'b0,
            word: '0,
            seen: 1'b0,
            free: '0
        };
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Every fetch of A finds its word in the cache or arriving from bnmem, and
  // the result buffer never overflows. With FvData set, every fetch also gets
  // the word it names in the cycle that the long mode's port fixes: the word
  // of A from the product's area, zero at and above its length, and the
  // chunk of B from bnmem.
  logic     [LongFeedLatency-1:0] check_a_q;
  logic     [LongFeedLatency-1:0] check_b_q;
  logic     [      WordWidth-1:0] expect_a_q     [LongFeedLatency];
  bn_word_t                       expect_b_q     [LongFeedLatency];
  logic     [      WordWidth-1:0] expect_a;
  bn_word_t                       expect_b;
  logic     [    ResultDepth:0]   results_q;
  logic                           fetch_cached;

  always_comb begin
    bn_addr_t a_addr;
    bn_addr_t b_addr;
    bn_word_t a_word;
    a_addr   = slot_a[lm_rsp.fetch_id] + BnAddrWidth'(lm_rsp.fetch_a_word >> SubWordWidth);
    b_addr   = slot_b[lm_rsp.fetch_id] + BnAddrWidth'(lm_rsp.fetch_b_chunk);
    a_word   = pattern(a_addr[BnAddrWidth-1], a_addr[BnBankAddrWidth-1:0]);
    expect_a = a_word[lm_rsp.fetch_a_word[SubWordWidth-1:0]*WordWidth+:WordWidth];
    if (bn_len_t'(lm_rsp.fetch_a_word >> SubWordWidth) >= slot_a_words[lm_rsp.fetch_id]) begin
      expect_a = '0;
    end
    expect_b = pattern(b_addr[BnAddrWidth-1], b_addr[BnBankAddrWidth-1:0]);

    fetch_cached = u_feed.cache_q[u_feed.fetch_entry].valid
                && u_feed.cache_q[u_feed.fetch_entry].index == u_feed.fetch_a_index;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_a_q <= '0;
      check_b_q <= '0;
      results_q <= '0;
    end else begin
      check_a_q     <= {check_a_q[LongFeedLatency-2:0], lm_rsp.fetch_a};
      check_b_q     <= {check_b_q[LongFeedLatency-2:0], lm_rsp.fetch_b};
      expect_a_q[0] <= expect_a;
      expect_b_q[0] <= expect_b;
      for (int d = 1; d < LongFeedLatency; d++) begin
        expect_a_q[d] <= expect_a_q[d-1];
        expect_b_q[d] <= expect_b_q[d-1];
      end
      results_q <= results_q + (ResultDepth + 1)'(lm_rsp_valid)
                 - (ResultDepth + 1)'(|(back_write & back_grant));
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      if (u_feed.fetch_a_q && u_feed.fetch_a_inside) begin
        assert (fetch_cached || u_feed.fetch_arriving != '0);
      end
      assert (results_q <= (ResultDepth + 1)'(ResultDepth));
      if (FvData && check_a_q[LongFeedLatency-1]) begin
        assert (lm_req.feed_a == expect_a_q[LongFeedLatency-1]);
      end
      if (FvData && check_b_q[LongFeedLatency-1]) begin
        assert (lm_req.feed_b == expect_b_q[LongFeedLatency-1]);
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  // The cases that the proof is about can happen under the assumptions: a
  // product takes its next word of A while all four lanes are busy and
  // another slot waits for a word in the same bank, a plain product with
  // three words of A starts, and a result chunk is written.
  logic [NumLanes-1:0] lanes_busy;
  logic                contended;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      lanes_busy[l] = lane_q[l].busy;
    end
    contended = 1'b0;
    for (int k = 0; k < NumLanes; k++) begin
      for (int j = 0; j < NumLanes; j++) begin
        contended |= k != j && u_feed.want[k] && u_feed.want[j]
                  && u_feed.slot_q[k].started && u_feed.slot_q[j].started
                  && u_feed.prefetch_addr[k][BnAddrWidth-1] == u_feed.prefetch_addr[j][BnAddrWidth-1];
      end
    end
    if (FvCover && started_q && rst_ni) begin
      cover (row_go && !lane_row.plain && row_kind_i == RowNext && lanes_busy == '1);
      cover (contended);
      cover (contended && row_go && !lane_row.plain && row_kind_i == RowNext);
      cover (accept && lm_req.op == LM_PLAIN && slot_a_words[lm_req.id] == 5'd3);
      cover (|(back_write & back_grant));
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  function automatic logic [1:0] banks(bn_addr_t addr, bn_len_t words);
    bn_addr_t   top;
    logic [1:0] set;
    top = addr + BnAddrWidth'(words) - BnAddrWidth'(1);
    set = '0;
    set[addr[BnAddrWidth-1]] = 1'b1;
    set[top[BnAddrWidth-1]] = 1'b1;
    return set;
  endfunction

  function automatic logic [5:0] wide(bn_len_t value);
    return {1'b0, value};
  endfunction

  // result chunks in the buffer, per product
  logic [NumLanes-1:0] holds_any;
  logic [NumLanes-1:0] holds_last;

  always_comb begin
    holds_any  = '0;
    holds_last = '0;
    if (u_feed.result_count_q != '0) begin
      holds_any[u_feed.result_head.id]  = 1'b1;
      holds_last[u_feed.result_head.id] = u_feed.result_head.last;
    end
  end

  // These make the properties inductive. The last one is the count behind
  // the prefetch. A started product that waits for its next word of A has
  // fewer slots ahead of it in the order of service than rows of q*M still to
  // come before it needs the word, counting a free bank in this cycle as one.
  // Every cycle after a row of q*M serves the first request of the bank, and
  // a slot served goes last, so each slot ahead is served before it at most
  // once.
  always_comb begin
    if (started_q && rst_ni) begin
      for (int l = 0; l < NumLanes; l++) begin
        automatic lane_t lane = lane_q[l];
        automatic logic [LongIdWidth-1:0] k = lane.id;
        automatic bn_len_t current = u_feed.slot_q[k].current;
        automatic bn_len_t prefetch = u_feed.slot_q[k].prefetch;
        automatic logic bank = u_feed.prefetch_addr[k][BnAddrWidth-1];
        automatic logic [2:0] ahead = '0;
        automatic logic bank_free;
        if (lane.busy) begin
          assert (u_feed.slot_q[k].busy && u_feed.slot_q[k].started);
          assert (u_feed.slot_q[k].plain == lane.plain);
          for (int m = 0; m < NumLanes; m++) begin
            if (m != l) begin
              assert (!lane_q[m].busy || lane_q[m].id != k);
            end
          end
          if (lane.plain) begin
            assert (lane_q[l^1].busy == 1'b0 && l[0] == 1'b0);
            for (int e = 0; e < 8; e++) begin
              if (bn_len_t'(e) < u_feed.slot_q[k].a_words) begin
                assert (u_feed.cache_q[e].valid && u_feed.cache_q[e].index == bn_len_t'(e));
              end
            end
          end else begin
            assert (lane.free <= FreeWidth'(FreeRows));
            assert (lane.word < u_feed.slot_q[k].a_words);
            assert (lane.seen || lane.word == '0);
            assert (wide(prefetch) > wide(lane.word) && wide(prefetch) <= wide(current) + 6'd2);
            if (u_feed.fetch_a_q && u_feed.fetch_id_q == k) begin
              assert (u_feed.fetch_a_index == lane.word);
              assert (current == lane.word || wide(current) + 6'd1 == wide(lane.word));
            end else begin
              assert (current == lane.word);
            end
            for (int j = 0; j < 2; j++) begin
              automatic bn_len_t word = lane.word + bn_len_t'(j);
              automatic logic issued = wide(lane.word) + 6'(j) < wide(prefetch);
              automatic logic [2:0] entry = {k, word[0]};
              automatic logic arriving = 1'b0;
              for (int x = 0; x < 2; x++) begin
                arriving |= u_feed.back_q[x] && u_feed.back_entry_q[x] == entry
                         && u_feed.back_index_q[x] == word;
              end
              if (issued) begin
                assert (arriving
                        || u_feed.cache_q[entry].valid && u_feed.cache_q[entry].index == word);
              end
            end
            bank_free = !(u_feed.fetch_b_q && u_feed.fetch_b_addr[BnAddrWidth-1] == bank);
            for (int m = 0; m < NumLanes; m++) begin
              ahead += 3'(u_feed.ahead_q[k][m]);
            end
            if (u_feed.want[k]) begin
              assert ({1'b0, ahead} + {1'b0, lane.free} <= 4'd3 + 4'(bank_free));
            end
          end
        end
      end
      for (int k = 0; k < NumLanes; k++) begin
        for (int j = 0; j < NumLanes; j++) begin
          assert (u_feed.ahead_q[k][j] == (k != j && !u_feed.ahead_q[j][k]));
          for (int m = 0; m < NumLanes; m++) begin
            if (u_feed.ahead_q[k][j] && u_feed.ahead_q[j][m]) begin
              assert (u_feed.ahead_q[k][m]);
            end
          end
          // products in the multiplier together share no result bank
          if (k != j && u_feed.slot_q[k].busy && u_feed.slot_q[k].started
              && u_feed.slot_q[j].busy && u_feed.slot_q[j].started) begin
            assert ((u_feed.slot_q[k].operand_banks & u_feed.slot_q[j].result_banks) == '0);
          end
        end
        // prefetches on their way belong to their cache words
        if (u_feed.slot_q[k].busy) begin
          for (int x = 0; x < 2; x++) begin
            if (u_feed.back_q[x] && (u_feed.slot_q[k].plain
                                     || u_feed.back_entry_q[x][2:1] == LongIdWidth'(k))) begin
              assert (wide(u_feed.back_index_q[x]) + 6'd1 == wide(u_feed.slot_q[k].prefetch));
              assert (u_feed.back_entry_q[x]
                      == (u_feed.slot_q[k].plain ? u_feed.back_index_q[x][2:0]
                                                 : {LongIdWidth'(k), u_feed.back_index_q[x][0]}));
            end
          end
          if (u_feed.slot_q[k].plain) begin
            assert (u_feed.busy == (4'b1 << k));
            for (int e = 0; e < 8; e++) begin
              if (bn_len_t'(e) < u_feed.slot_q[k].prefetch) begin
                automatic logic arriving = 1'b0;
                for (int x = 0; x < 2; x++) begin
                  arriving |= u_feed.back_q[x] && u_feed.back_entry_q[x] == 3'(e);
                end
                assert (arriving || u_feed.cache_q[e].valid
                        && u_feed.cache_q[e].index == bn_len_t'(e));
              end
            end
          end
        end
        // one product at most waits to start, in the stage
        if (u_feed.slot_q[k].busy && !u_feed.slot_q[k].started) begin
          assert (u_feed.stage_q && u_feed.stage_id_q == LongIdWidth'(k));
          assert (u_feed.slot_q[k].current == '0);
          // cache words not yet filled are empty
          for (int e = 0; e < 8; e++) begin
            if (u_feed.slot_q[k].plain ? 5'(e) >= u_feed.slot_q[k].prefetch
                : e[2:1] == 2'(k) && 5'(e[0]) >= u_feed.slot_q[k].prefetch) begin
              assert (!u_feed.cache_q[e].valid);
            end
          end
          if (!u_feed.slot_q[k].plain) begin
            assert (u_feed.slot_q[k].prefetch <= 5'd2);
            for (int j = 0; j < 2; j++) begin
              if (5'(j) < u_feed.slot_q[k].prefetch) begin
                automatic logic [2:0] entry = {LongIdWidth'(k), 1'(j)};
                automatic logic arriving = 1'b0;
                for (int x = 0; x < 2; x++) begin
                  arriving |= u_feed.back_q[x] && u_feed.back_entry_q[x] == entry;
                end
                assert (arriving || u_feed.cache_q[entry].valid
                        && u_feed.cache_q[entry].index == bn_len_t'(j));
              end
            end
          end
        end
        if (u_feed.slot_q[k].busy) begin
          assert (u_feed.slot_q[k].operand_banks
                  == (banks(u_feed.slot_q[k].a, u_feed.slot_q[k].a_words)
                      | banks(u_feed.slot_q[k].b, u_feed.slot_q[k].b_words)));
          assert (u_feed.slot_q[k].result_banks
                  == banks(u_feed.slot_q[k].d, u_feed.slot_q[k].d_words));
          assert (u_feed.slot_q[k].a_words != '0 && u_feed.slot_q[k].a_words <= 5'd8);
          assert (u_feed.slot_q[k].b_words != '0 && u_feed.slot_q[k].b_words <= 5'd3);
          assert (u_feed.slot_q[k].d_words != '0 && u_feed.slot_q[k].d_words <= 5'd6);
          assert (u_feed.slot_q[k].prefetch <= u_feed.slot_q[k].a_words);
          assert (u_feed.slot_q[k].plain || u_feed.slot_q[k].a_words == u_feed.slot_q[k].b_words);
          // a cache word holds a word of A that has been asked for
          for (int e = 0; e < 8; e++) begin
            if (u_feed.cache_q[e].valid && (u_feed.slot_q[k].plain || e[2:1] == 2'(k))) begin
              assert (u_feed.cache_q[e].index < u_feed.slot_q[k].prefetch);
              assert (u_feed.slot_q[k].plain ? u_feed.cache_q[e].index == 5'(e)
                                             : u_feed.cache_q[e].index[0] == e[0]);
            end
          end
          if (u_feed.slot_q[k].plain && u_feed.slot_q[k].started) begin
            assert (u_feed.slot_q[k].prefetch == u_feed.slot_q[k].a_words);
          end
        end
        // a started product without a lane has its results in the buffer
        if (u_feed.slot_q[k].busy && u_feed.slot_q[k].started) begin
          automatic logic has_lane = 1'b0;
          for (int l = 0; l < NumLanes; l++) begin
            has_lane |= lane_q[l].busy && lane_q[l].id == LongIdWidth'(k);
          end
          assert (has_lane || holds_last[k]);
        end
      end

      // results: the final pass belongs to a finished lane, and every chunk
      // in the buffer is written in the cycle after it arrives
      if (final_busy_q) begin
        assert (final_lane.busy && final_lane.done && final_lane.final_done);
        assert (final_count_q < final_words);
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_q[l].busy && lane_q[l].final_done) begin
          assert (final_busy_q && final_lane_q == lane_id_t'(l));
        end
        if (lane_q[l].busy && lane_q[l].done) begin
          assert (!(u_feed.fetch_b_q && u_feed.fetch_id_q == lane_q[l].id));
          assert (!holds_last[lane_q[l].id]);
        end
        if (lane_q[l].busy && !lane_q[l].done) begin
          assert (!holds_any[lane_q[l].id]);
        end
      end
      // a fetch on its way belongs to a lane with rows left
      if (u_feed.fetch_a_q || u_feed.fetch_b_q) begin
        automatic logic owner = 1'b0;
        for (int l = 0; l < NumLanes; l++) begin
          owner |= lane_q[l].busy && !lane_q[l].done && lane_q[l].id == u_feed.fetch_id_q;
        end
        assert (owner);
        assert (!u_feed.fetch_b_q || 5'(u_feed.fetch_chunk_q)
                < u_feed.slot_q[u_feed.fetch_id_q].b_words);
      end
      if (u_feed.stage_q) begin
        assert (u_feed.slot_q[u_feed.stage_id_q].busy && !u_feed.slot_q[u_feed.stage_id_q].started);
        assert ((u_feed.stage_op_q == LM_PLAIN) == u_feed.slot_q[u_feed.stage_id_q].plain);
        assert (u_feed.stage_op_q inside {LM_MUL, LM_PLAIN});
      end
      // data on its way to the long mode
      if (FvData) begin
        assert (check_a_q[0] == u_feed.fetch_a_q && check_b_q[0] == u_feed.fetch_b_q);
        if (u_feed.fetch_b_q) begin
          assert (expect_b_q[0] == pattern(u_feed.fetch_b_addr[BnAddrWidth-1],
                                           u_feed.fetch_b_addr[BnBankAddrWidth-1:0]));
        end
        if (u_feed.fetch_a_q) begin
          automatic logic [LongIdWidth-1:0] k = u_feed.fetch_id_q;
          automatic bn_addr_t addr = u_feed.slot_q[k].a + BnAddrWidth'(u_feed.fetch_a_index);
          automatic bn_word_t word = pattern(addr[BnAddrWidth-1], addr[BnBankAddrWidth-1:0]);
          assert (expect_a_q[0] == (u_feed.fetch_a_inside
              ? word[u_feed.fetch_word_q[SubWordWidth-1:0]*WordWidth+:WordWidth] : '0));
        end
        for (int e = 0; e < 8; e++) begin
          automatic logic [LongIdWidth-1:0] k = e[2:1];
          for (int j = 0; j < NumLanes; j++) begin
            if (u_feed.slot_q[j].busy && u_feed.slot_q[j].plain) begin
              k = LongIdWidth'(j);
            end
          end
          if (u_feed.cache_q[e].valid && u_feed.slot_q[k].busy
              && u_feed.cache_q[e].index < u_feed.slot_q[k].prefetch) begin
            automatic bn_addr_t addr = u_feed.slot_q[k].a + BnAddrWidth'(u_feed.cache_q[e].index);
            assert (u_feed.cache_q[e].data == pattern(addr[BnAddrWidth-1],
                                                      addr[BnBankAddrWidth-1:0]));
          end
        end
        for (int x = 0; x < 2; x++) begin
          if (u_feed.back_q[x]) begin
            automatic logic [LongIdWidth-1:0] k = u_feed.back_entry_q[x][2:1];
            for (int j = 0; j < NumLanes; j++) begin
              if (u_feed.slot_q[j].busy && u_feed.slot_q[j].plain) begin
                k = LongIdWidth'(j);
              end
            end
            if (u_feed.slot_q[k].busy) begin
              automatic bn_addr_t addr = u_feed.slot_q[k].a + BnAddrWidth'(u_feed.back_index_q[x]);
              assert (read_q[x] && addr[BnAddrWidth-1] == x[0]
                      && read_addr_q[x] == addr[BnBankAddrWidth-1:0]);
            end
          end
        end
      end
      assert (results_q == (ResultDepth + 1)'(u_feed.result_count_q));
      assert (u_feed.result_count_q <= 3'd1);
      assert (u_feed.result_wr_q == u_feed.result_rd_q + 2'(u_feed.result_count_q));
      if (u_feed.result_count_q != '0) begin
        automatic logic x = u_feed.result_head.addr[BnAddrWidth-1];
        automatic logic [LongIdWidth-1:0] k = u_feed.result_head.id;
        assert (u_feed.slot_q[k].busy && u_feed.slot_q[k].started);
        assert (u_feed.slot_q[k].result_banks[x]);
        assert (!(u_feed.fetch_b_q && u_feed.fetch_b_addr[BnAddrWidth-1] == x));
        assert (!u_feed.early_any[x]);
      end
    end
  end

endmodule
