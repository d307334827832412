// =============================================================================
// lzp_bn_feed.sv : operand and result feed of the long products
// =============================================================================

module lzp_bn_feed
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t    Cfg      = LzpCfg,
  parameter type         lm_req_t = lzp_lm_req_t,
  parameter type         lm_rsp_t = lzp_lm_rsp_t,
  parameter int unsigned NumSlots = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // commands of lzp_bn
  input  logic                              cmd_valid_i,
  output logic                              cmd_ready_o,
  input  lzp_lm_op_e                        cmd_op_i,
  input  logic                              cmd_ctx_i,
  input  logic       [  LongWordsWidth-1:0] cmd_words_i,
  input  logic       [LongChunkIdWidth-1:0] cmd_chunk_i,
  input  logic                              cmd_secret_i,
  input  bn_word_t                          cmd_data_i,
  input  bn_addr_t                          cmd_a_i,
  input  bn_addr_t                          cmd_b_i,
  input  bn_addr_t                          cmd_d_i,
  input  bn_len_t                           cmd_a_words_i,
  input  bn_len_t                           cmd_b_words_i,
  input  bn_len_t                           cmd_d_words_i,

  // products in flight
  output logic     [NumSlots-1:0] slot_busy_o,
  output bn_addr_t [NumSlots-1:0] slot_a_o,
  output bn_addr_t [NumSlots-1:0] slot_b_o,
  output bn_addr_t [NumSlots-1:0] slot_d_o,
  output bn_len_t  [NumSlots-1:0] slot_a_words_o,
  output bn_len_t  [NumSlots-1:0] slot_b_words_o,
  output bn_len_t  [NumSlots-1:0] slot_d_words_o,

  // long mode of the multiplier
  output logic    lm_valid_o,
  input  logic    lm_ready_i,
  output lm_req_t lm_req_o,
  input  logic    lm_rsp_valid_i,
  input  lm_rsp_t lm_rsp_i,

  // bnmem, operand fetches
  output logic [1:0]                      fetch_valid_o,
  output logic [1:0][BnBankAddrWidth-1:0] fetch_addr_o,
  input  logic [1:0]                      fetch_grant_i,

  // bnmem, prefetches of A and result writes
  output logic [1:0]                      back_valid_o,
  output logic [1:0]                      back_write_o,
  output logic [1:0][BnBankAddrWidth-1:0] back_addr_o,
  output logic [1:0]                      back_secret_o,
  output logic [1:0][    BnWordWidth-1:0] back_data_o,
  input  logic [1:0]                      back_grant_i,

  input logic [1:0][BnWordWidth-1:0] rd_data_i,
  input logic [1:0]                  rd_secret_i,

  // a fetch found its bank taken
  output logic error_o
);

  localparam int unsigned CacheWays = 2;
  localparam int unsigned ResultDepth = 4;
  localparam int unsigned ResultPtrWidth = 2;
  localparam int unsigned ResultCountWidth = 3;
  localparam int unsigned SubWordWidth = 2;

  typedef logic [LongIdWidth-1:0] id_t;
  typedef logic [ResultPtrWidth-1:0] result_ptr_t;

  typedef struct packed {
    logic    busy;
    logic    started;
    logic    secret;
    bn_addr_t a;
    bn_addr_t b;
    bn_addr_t d;
    bn_len_t a_words;
    bn_len_t b_words;
    bn_len_t d_words;
    bn_len_t prefetch;
    logic    prefetch_busy;
  } slot_t;

  typedef struct packed {
    logic     valid;
    bn_len_t  index;
    logic     secret;
    bn_word_t data;
  } way_t;

  typedef struct packed {
    bn_addr_t addr;
    logic     secret;
    logic     last;
    id_t      id;
    bn_word_t data;
  } result_t;

  // ===========================================================================
  // Commands
  // ===========================================================================

  slot_t                           slot_q         [NumSlots];
  way_t                            cache_q        [NumSlots] [CacheWays];
  id_t                             next_id_q;
  logic                            stage_q;
  id_t                             stage_id_q;
  lzp_lm_op_e                      stage_op_q;
  logic                            stage_ctx_q;
  logic       [LongWordsWidth-1:0] stage_words_q;
  logic                            product;
  logic                            take;
  logic                            stage_ready;
  logic                            stage_go;

  logic                            fetch_b_bank_q;
  logic       [     WordWidth-1:0] feed_a;
  logic                            feed_a_secret;

  assign product = cmd_op_i inside {LM_MUL, LM_PLAIN};
  assign take    = cmd_valid_i && product && !stage_q && !slot_q[next_id_q].busy;

  // a product goes out once the first word of A sits in the cache
  assign stage_ready = cache_q[stage_id_q][0].valid || cache_q[stage_id_q][1].valid;
  assign stage_go    = stage_q && stage_ready && lm_ready_i;

  always_comb begin
    cmd_ready_o = product ? take : (!stage_q && lm_ready_i);
    lm_valid_o  = stage_q ? stage_ready : (cmd_valid_i && !product);
    lm_req_o    = '0;
    if (stage_q) begin
      lm_req_o.op     = stage_op_q;
      lm_req_o.ctx    = stage_ctx_q;
      lm_req_o.id     = stage_id_q;
      lm_req_o.words  = stage_words_q;
      lm_req_o.secret = slot_q[stage_id_q].secret;
    end else begin
      lm_req_o.op     = cmd_op_i;
      lm_req_o.ctx    = cmd_ctx_i;
      lm_req_o.words  = cmd_words_i;
      lm_req_o.chunk  = cmd_chunk_i;
      lm_req_o.secret = cmd_secret_i;
      lm_req_o.data   = cmd_data_i;
    end
    lm_req_o.feed_a        = feed_a;
    lm_req_o.feed_a_secret = feed_a_secret;
    lm_req_o.feed_b        = rd_data_i[fetch_b_bank_q];
    lm_req_o.feed_b_secret = rd_secret_i[fetch_b_bank_q];
  end

  // ===========================================================================
  // Fetches
  // ===========================================================================

  // A fetch on the response port reads bnmem in the next cycle, so its data
  // is on the request port LongFeedLatency cycles after the fetch.
  logic                            fetch_a_q;
  logic                            fetch_b_q;
  id_t                             fetch_id_q;
  logic     [ LongWordIdWidth-1:0] fetch_word_q;
  logic     [LongChunkIdWidth-1:0] fetch_chunk_q;
  bn_addr_t                        fetch_b_addr;
  bn_addr_t                        fetch_a_addr;
  bn_len_t                         fetch_a_index;
  logic     [       CacheWays-1:0] hit;
  logic                            fetch_hit;
  bn_word_t                        hit_data;
  logic                            hit_secret;
  logic                            conflict;

  logic                            fetch_a_bank_q;
  logic                            fetch_a_hit_q;
  logic     [    SubWordWidth-1:0] fetch_a_sub_q;
  logic     [       WordWidth-1:0] fetch_a_word_q;
  logic                            fetch_a_secret_q;
  bn_word_t                        miss_word;

  always_comb begin
    fetch_b_addr  = slot_q[fetch_id_q].b + BnAddrWidth'(fetch_chunk_q);
    fetch_a_index = bn_len_t'(fetch_word_q >> SubWordWidth);
    fetch_a_addr  = slot_q[fetch_id_q].a + BnAddrWidth'(fetch_a_index);
    hit_data      = '0;
    hit_secret    = 1'b0;
    for (int w = 0; w < CacheWays; w++) begin
      hit[w] = cache_q[fetch_id_q][w].valid && cache_q[fetch_id_q][w].index == fetch_a_index;
      if (hit[w]) begin
        hit_data   = cache_q[fetch_id_q][w].data;
        hit_secret = cache_q[fetch_id_q][w].secret;
      end
    end
    fetch_hit = |hit;

    fetch_valid_o = '0;
    fetch_addr_o = '0;
    if (fetch_b_q) begin
      fetch_valid_o[fetch_b_addr[BnAddrWidth-1]] = 1'b1;
      fetch_addr_o[fetch_b_addr[BnAddrWidth-1]]  = fetch_b_addr[BnBankAddrWidth-1:0];
    end
    conflict = 1'b0;
    if (fetch_a_q && !fetch_hit) begin
      conflict = fetch_b_q && (fetch_a_addr[BnAddrWidth-1] == fetch_b_addr[BnAddrWidth-1]);
      fetch_valid_o[fetch_a_addr[BnAddrWidth-1]] = 1'b1;
      fetch_addr_o[fetch_a_addr[BnAddrWidth-1]] = fetch_a_addr[BnBankAddrWidth-1:0];
    end

    miss_word     = rd_data_i[fetch_a_bank_q];
    feed_a        = fetch_a_hit_q ? fetch_a_word_q : miss_word[fetch_a_sub_q*WordWidth+:WordWidth];
    feed_a_secret = fetch_a_hit_q ? fetch_a_secret_q : rd_secret_i[fetch_a_bank_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_a_q        <= 1'b0;
      fetch_b_q        <= 1'b0;
      fetch_id_q       <= '0;
      fetch_word_q     <= '0;
      fetch_chunk_q    <= '0;
      fetch_b_bank_q   <= 1'b0;
      fetch_a_bank_q   <= 1'b0;
      fetch_a_hit_q    <= 1'b0;
      fetch_a_sub_q    <= '0;
      fetch_a_word_q   <= '0;
      fetch_a_secret_q <= 1'b0;
      error_o          <= 1'b0;
    end else begin
      fetch_a_q        <= lm_rsp_i.fetch_a;
      fetch_b_q        <= lm_rsp_i.fetch_b;
      fetch_id_q       <= lm_rsp_i.fetch_id;
      fetch_word_q     <= lm_rsp_i.fetch_a_word;
      fetch_chunk_q    <= lm_rsp_i.fetch_b_chunk;
      fetch_b_bank_q   <= fetch_b_addr[BnAddrWidth-1];
      fetch_a_bank_q   <= fetch_a_addr[BnAddrWidth-1];
      fetch_a_hit_q    <= fetch_hit;
      fetch_a_sub_q    <= fetch_word_q[SubWordWidth-1:0];
      fetch_a_word_q   <= hit_data[fetch_word_q[SubWordWidth-1:0]*WordWidth+:WordWidth];
      fetch_a_secret_q <= hit_secret;
      if (conflict || (|(fetch_valid_o & ~fetch_grant_i))) begin
        error_o <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Prefetch of A and result writes
  // ===========================================================================

  result_t                            result_q         [ResultDepth];
  result_ptr_t                        result_wr_q;
  result_ptr_t                        result_rd_q;
  logic        [ResultCountWidth-1:0] result_count_q;
  result_t                            result_head;
  logic                               result_want;
  logic                               result_pop;
  logic                               result_push;

  logic                               prefetch_want;
  id_t                                prefetch_id;
  bn_addr_t                           prefetch_addr;
  logic                               prefetch_issue;
  logic                               prefetch_back_q;
  id_t                                prefetch_id_q;
  logic                               prefetch_bank_q;
  logic                               prefetch_way_q;
  bn_len_t                            prefetch_index_q;
  logic                               prefetch_way;

  always_comb begin
    prefetch_want = 1'b0;
    prefetch_id   = '0;
    prefetch_way  = 1'b0;
    for (int k = NumSlots - 1; k >= 0; k--) begin
      if (slot_q[k].busy && !slot_q[k].prefetch_busy
          && slot_q[k].prefetch < slot_q[k].a_words
          && !(cache_q[k][0].valid && cache_q[k][1].valid)) begin
        prefetch_want = 1'b1;
        prefetch_id   = id_t'(k);
        prefetch_way  = cache_q[k][0].valid;
      end
    end
    prefetch_addr = slot_q[prefetch_id].a + BnAddrWidth'(slot_q[prefetch_id].prefetch);

    result_head   = result_q[result_rd_q];
    result_want   = result_count_q != '0;

    back_valid_o  = '0;
    back_write_o  = '0;
    back_addr_o   = '0;
    back_secret_o = '0;
    back_data_o   = '0;
    if (result_want) begin
      back_valid_o[result_head.addr[BnAddrWidth-1]]  = 1'b1;
      back_write_o[result_head.addr[BnAddrWidth-1]]  = 1'b1;
      back_addr_o[result_head.addr[BnAddrWidth-1]]   = result_head.addr[BnBankAddrWidth-1:0];
      back_secret_o[result_head.addr[BnAddrWidth-1]] = result_head.secret;
      back_data_o[result_head.addr[BnAddrWidth-1]]   = result_head.data;
    end
    // the prefetch goes ahead of a result write in its bank
    if (prefetch_want) begin
      back_valid_o[prefetch_addr[BnAddrWidth-1]]  = 1'b1;
      back_write_o[prefetch_addr[BnAddrWidth-1]]  = 1'b0;
      back_addr_o[prefetch_addr[BnAddrWidth-1]]   = prefetch_addr[BnBankAddrWidth-1:0];
      back_secret_o[prefetch_addr[BnAddrWidth-1]] = 1'b0;
      back_data_o[prefetch_addr[BnAddrWidth-1]]   = '0;
    end
  end

  assign prefetch_issue = prefetch_want && back_grant_i[prefetch_addr[BnAddrWidth-1]];
  assign result_pop = result_want && back_grant_i[result_head.addr[BnAddrWidth-1]]
                    && !(prefetch_want
                         && prefetch_addr[BnAddrWidth-1] == result_head.addr[BnAddrWidth-1]);
  assign result_push = lm_rsp_valid_i;

  // ===========================================================================
  // Slots
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumSlots; k++) begin
        slot_q[k] <= '0;
        for (int w = 0; w < CacheWays; w++) begin
          cache_q[k][w] <= '0;
        end
      end
      next_id_q        <= '0;
      stage_q          <= 1'b0;
      stage_id_q       <= '0;
      stage_op_q       <= LM_MUL;
      stage_ctx_q      <= 1'b0;
      stage_words_q    <= '0;
      prefetch_back_q  <= 1'b0;
      prefetch_id_q    <= '0;
      prefetch_bank_q  <= 1'b0;
      prefetch_way_q   <= 1'b0;
      prefetch_index_q <= '0;
      result_wr_q      <= '0;
      result_rd_q      <= '0;
      result_count_q   <= '0;
    end else begin
      // take a product
      if (take) begin
        stage_q <= 1'b1;
        stage_id_q <= next_id_q;
        stage_op_q <= cmd_op_i;
        stage_ctx_q <= cmd_ctx_i;
        stage_words_q <= cmd_words_i;
        next_id_q <= next_id_q + id_t'(1);
        slot_q[next_id_q] <= '{
            busy: 1'b1,
            started: 1'b0,
            secret: cmd_secret_i,
            a: cmd_a_i,
            b: cmd_b_i,
            d: cmd_d_i,
            a_words: cmd_a_words_i,
            b_words: cmd_b_words_i,
            d_words: cmd_d_words_i,
            prefetch: '0,
            prefetch_busy: 1'b0
        };
        for (int w = 0; w < CacheWays; w++) begin
          cache_q[next_id_q][w].valid <= 1'b0;
        end
      end
      if (stage_go) begin
        stage_q <= 1'b0;
        slot_q[stage_id_q].started <= 1'b1;
      end

      // prefetch of A
      prefetch_back_q <= prefetch_issue;
      if (prefetch_issue) begin
        prefetch_id_q    <= prefetch_id;
        prefetch_bank_q  <= prefetch_addr[BnAddrWidth-1];
        prefetch_way_q   <= prefetch_way;
        prefetch_index_q <= slot_q[prefetch_id].prefetch;
        slot_q[prefetch_id].prefetch_busy <= 1'b1;
        slot_q[prefetch_id].prefetch <= slot_q[prefetch_id].prefetch + bn_len_t'(1);
      end

      // the word of A in use retires the one below it
      if (fetch_a_q && fetch_hit) begin
        for (int w = 0; w < CacheWays; w++) begin
          if (cache_q[fetch_id_q][w].index < fetch_a_index) begin
            cache_q[fetch_id_q][w].valid <= 1'b0;
          end
        end
      end
      if (prefetch_back_q) begin
        slot_q[prefetch_id_q].prefetch_busy <= 1'b0;
        cache_q[prefetch_id_q][prefetch_way_q] <= '{
            valid: 1'b1,
            index: prefetch_index_q,
            secret: rd_secret_i[prefetch_bank_q],
            data: rd_data_i[prefetch_bank_q]
        };
      end

      // results
      if (result_push) begin
        result_q[result_wr_q] <= '{
            addr: slot_q[lm_rsp_i.id].d + BnAddrWidth'(lm_rsp_i.chunk),
            secret: lm_rsp_i.secret | slot_q[lm_rsp_i.id].secret,
            last: lm_rsp_i.last,
            id: lm_rsp_i.id,
            data: lm_rsp_i.data
        };
        result_wr_q <= result_wr_q + result_ptr_t'(1);
      end
      if (result_pop) begin
        result_rd_q <= result_rd_q + result_ptr_t'(1);
        if (result_head.last) begin
          slot_q[result_head.id].busy <= 1'b0;
        end
      end
      result_count_q <= result_count_q + ResultCountWidth'(result_push)
                      - ResultCountWidth'(result_pop);
    end
  end

  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      slot_busy_o[k]    = slot_q[k].busy;
      slot_a_o[k]       = slot_q[k].a;
      slot_b_o[k]       = slot_q[k].b;
      slot_d_o[k]       = slot_q[k].d;
      slot_a_words_o[k] = slot_q[k].a_words;
      slot_b_words_o[k] = slot_q[k].b_words;
      slot_d_words_o[k] = slot_q[k].d_words;
    end
  end

  logic unused;
  assign unused = ^{lm_rsp_i.fetch_ctx, lm_rsp_i.ctx};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_result_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_push |-> (32'(result_count_q) < ResultDepth || result_pop));
  a_result_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_push |-> slot_q[lm_rsp_i.id].busy && slot_q[lm_rsp_i.id].started);
  a_fetch_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lm_rsp_i.fetch_a || lm_rsp_i.fetch_b) |-> slot_q[lm_rsp_i.fetch_id].started);
  a_fetch_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !conflict);
  a_fetch_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fetch_valid_o & ~fetch_grant_i) == '0);
`endif

endmodule
