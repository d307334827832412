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

  // bnmem, B chunk fetches, which the banks always grant
  output logic [1:0]                      fetch_valid_o,
  output logic [1:0][BnBankAddrWidth-1:0] fetch_addr_o,

  // bnmem, prefetches of A and result writes
  output logic [1:0]                      back_valid_o,
  output logic [1:0]                      back_write_o,
  output logic [1:0][BnBankAddrWidth-1:0] back_addr_o,
  output logic [1:0]                      back_secret_o,
  output logic [1:0][    BnWordWidth-1:0] back_data_o,
  input  logic [1:0]                      back_grant_i,

  input logic [1:0][BnWordWidth-1:0] rd_data_i,
  input logic [1:0]                  rd_secret_i
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned SlotsPerCache = 2;
  localparam int unsigned CacheWords = SlotsPerCache * NumSlots;
  localparam int unsigned EntryWidth = $clog2(CacheWords);
  localparam int unsigned ResultDepth = 4;
  localparam int unsigned ResultPtrWidth = 2;
  localparam int unsigned ResultCountWidth = 3;
  localparam int unsigned SubWordWidth = 2;

  typedef logic [LongIdWidth-1:0] id_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [ResultPtrWidth-1:0] result_ptr_t;
  typedef logic [NumBanks-1:0] banks_t;

  typedef struct packed {
    logic     busy;
    logic     started;
    logic     plain;
    logic     secret;
    bn_addr_t a;
    bn_addr_t b;
    bn_addr_t d;
    bn_len_t  a_words;
    bn_len_t  b_words;
    bn_len_t  d_words;
    banks_t   operand_banks;
    banks_t   result_banks;
    bn_len_t  prefetch;
    bn_len_t  current;
  } slot_t;

  typedef struct packed {
    logic     valid;
    bn_len_t  index;
    logic     secret;
    bn_word_t data;
  } cache_word_t;

  typedef struct packed {
    bn_addr_t addr;
    logic     secret;
    logic     last;
    id_t      id;
    bn_word_t data;
  } result_t;

  // banks that the words addr to addr + words - 1 lie in
  function automatic banks_t banks_of(bn_addr_t addr, bn_len_t words);
    bn_addr_t top;
    banks_t   banks;
    top = addr + BnAddrWidth'(words) - BnAddrWidth'(1);
    banks = '0;
    banks[addr[BnAddrWidth-1]] = 1'b1;
    banks[top[BnAddrWidth-1]] = 1'b1;
    return banks;
  endfunction

  // A product's cache words are two per slot, picked by the low bit of the A
  // word. A plain product runs alone and takes all of them.
  function automatic entry_t entry_of(logic plain, id_t id, entry_t low);
    return plain ? low : {id, low[0]};
  endfunction

  // ===========================================================================
  // Commands
  // ===========================================================================

  slot_t                            slot_q           [  NumSlots];
  cache_word_t                      cache_q          [CacheWords];
  id_t                              next_id_q;
  logic                             stage_q;
  id_t                              stage_id_q;
  lzp_lm_op_e                       stage_op_q;
  logic                             stage_ctx_q;
  logic        [LongWordsWidth-1:0] stage_words_q;
  logic                             product;
  logic                             plain_cmd;
  logic        [      NumSlots-1:0] busy;
  logic                             plain_busy;
  logic                             take;
  logic                             stage_ready;
  logic                             stage_clear;
  logic                             stage_go;
  bn_len_t                          take_a_words;

  logic                             fetch_b_bank_q;
  logic        [     WordWidth-1:0] fetch_a_word_q;
  logic                             fetch_a_secret_q;

  always_comb begin
    plain_busy = 1'b0;
    for (int k = 0; k < NumSlots; k++) begin
      busy[k]    = slot_q[k].busy;
      plain_busy = plain_busy | (slot_q[k].busy && slot_q[k].plain);
    end
  end

  // A plain product waits for an empty feed and keeps it empty, so that it
  // can hold every word of its A in the cache before it starts.
  assign product = cmd_op_i inside {LM_MUL, LM_PLAIN};
  assign plain_cmd = cmd_op_i == LM_PLAIN;
  assign take = cmd_valid_i && product && !stage_q && !slot_q[next_id_q].busy && !plain_busy
             && (!plain_cmd || busy == '0);
  assign take_a_words = (plain_cmd && cmd_a_words_i > bn_len_t'(CacheWords)) ? bn_len_t'(CacheWords)
                                                                              : cmd_a_words_i;

  // A product never shares a bank between its result and the operands of
  // another product in the multiplier, so that no fetch or prefetch delays
  // its result writes and the buffer of four never fills.
  always_comb begin
    stage_clear = 1'b1;
    for (int k = 0; k < NumSlots; k++) begin
      if (slot_q[k].busy && slot_q[k].started && id_t'(k) != stage_id_q
          && ((slot_q[k].result_banks & slot_q[stage_id_q].operand_banks) != '0
              || (slot_q[k].operand_banks & slot_q[stage_id_q].result_banks) != '0)) begin
        stage_clear = 1'b0;
      end
    end
  end

  // a product goes out once the first word of A, or every word of a plain
  // product's A, sits in the cache
  always_comb begin
    entry_t entry;
    entry = entry_of(1'b0, stage_id_q, '0);
    if (slot_q[stage_id_q].plain) begin
      stage_ready = 1'b1;
      for (int e = 0; e < CacheWords; e++) begin
        if (bn_len_t'(e) < slot_q[stage_id_q].a_words
            && !(cache_q[e].valid && cache_q[e].index == bn_len_t'(e))) begin
          stage_ready = 1'b0;
        end
      end
    end else begin
      stage_ready = cache_q[entry].valid && cache_q[entry].index == '0;
    end
  end

  assign stage_go = stage_q && stage_ready && stage_clear && lm_ready_i;

  always_comb begin
    cmd_ready_o = product ? take : (!stage_q && lm_ready_i);
    lm_valid_o  = stage_q ? (stage_ready && stage_clear) : (cmd_valid_i && !product);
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
    lm_req_o.feed_a        = fetch_a_word_q;
    lm_req_o.feed_a_secret = fetch_a_secret_q;
    lm_req_o.feed_b        = rd_data_i[fetch_b_bank_q];
    lm_req_o.feed_b_secret = rd_secret_i[fetch_b_bank_q];
  end

  // ===========================================================================
  // Prefetch of A and result writes
  // ===========================================================================

  // Started products prefetch ahead of the result writes, the least recently
  // served first, and products still waiting to start come after the writes.
  // A Montgomery product's rows of q*M fetch nothing, and every one of them
  // leaves both banks free. It has at least seven of them between the use
  // of one word of A and the first use of the next, because that spans four
  // words of A, and the other three slots can be served ahead of it once
  // each, so its prefetch is always back in time.
  logic        [        NumSlots-1:0]               want;
  bn_addr_t    [        NumSlots-1:0]               prefetch_addr;
  logic        [        NumSlots-1:0]               ahead_q        [   NumSlots];
  logic        [        NumBanks-1:0][NumSlots-1:0] early;
  logic        [        NumBanks-1:0][NumSlots-1:0] late;
  logic        [        NumBanks-1:0]               early_any;
  logic        [        NumBanks-1:0]               late_any;
  id_t         [        NumBanks-1:0]               early_pick;
  id_t         [        NumBanks-1:0]               late_pick;
  logic        [        NumBanks-1:0]               issue;
  id_t         [        NumBanks-1:0]               issue_id;
  logic        [        NumSlots-1:0]               served;
  logic        [        NumSlots-1:0]               refreshed;

  logic        [        NumBanks-1:0]               back_q;
  entry_t      [        NumBanks-1:0]               back_entry_q;
  bn_len_t     [        NumBanks-1:0]               back_index_q;

  result_t                                          result_q       [ResultDepth];
  result_ptr_t                                      result_wr_q;
  result_ptr_t                                      result_rd_q;
  logic        [ResultCountWidth-1:0]               result_count_q;
  result_t                                          result_head;
  logic                                             result_want;
  logic                                             result_pop;
  logic                                             result_push;
  logic                                             result_bank;

  // next word of A per slot, once the cache word it goes to is free
  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      prefetch_addr[k] = slot_q[k].a + BnAddrWidth'(slot_q[k].prefetch);
      want[k] = slot_q[k].busy && slot_q[k].prefetch < slot_q[k].a_words
             && (slot_q[k].plain || slot_q[k].prefetch <= slot_q[k].current + bn_len_t'(1));
    end
  end

  // least recently served among the requests of one bank
  always_comb begin
    for (int x = 0; x < NumBanks; x++) begin
      for (int k = 0; k < NumSlots; k++) begin
        early[x][k] = want[k] && slot_q[k].started && prefetch_addr[k][BnAddrWidth-1] == x[0];
        late[x][k]  = want[k] && !slot_q[k].started && prefetch_addr[k][BnAddrWidth-1] == x[0];
      end
      early_any[x]  = |early[x];
      late_any[x]   = |late[x];
      early_pick[x] = '0;
      late_pick[x]  = '0;
      for (int k = 0; k < NumSlots; k++) begin
        if (early[x][k] && (ahead_q[k] & early[x]) == '0) begin
          early_pick[x] = id_t'(k);
        end
        if (late[x][k] && (ahead_q[k] & late[x]) == '0) begin
          late_pick[x] = id_t'(k);
        end
      end
    end
  end

  always_comb begin
    result_head   = result_q[result_rd_q];
    result_want   = result_count_q != '0;
    result_bank   = result_head.addr[BnAddrWidth-1];

    back_valid_o  = '0;
    back_write_o  = '0;
    back_addr_o   = '0;
    back_secret_o = '0;
    back_data_o   = '0;
    issue_id      = '0;
    for (int x = 0; x < NumBanks; x++) begin
      if (early_any[x]) begin
        issue_id[x] = early_pick[x];
      end else if (!(result_want && result_bank == x[0])) begin
        issue_id[x] = late_pick[x];
      end
      if (early_any[x] || late_any[x]) begin
        back_valid_o[x] = 1'b1;
        back_addr_o[x]  = prefetch_addr[issue_id[x]][BnBankAddrWidth-1:0];
      end
      if (!early_any[x] && result_want && result_bank == x[0]) begin
        back_valid_o[x]  = 1'b1;
        back_write_o[x]  = 1'b1;
        back_addr_o[x]   = result_head.addr[BnBankAddrWidth-1:0];
        back_secret_o[x] = result_head.secret;
        back_data_o[x]   = result_head.data;
      end
    end
  end

  always_comb begin
    for (int x = 0; x < NumBanks; x++) begin
      issue[x] = back_valid_o[x] && !back_write_o[x] && back_grant_i[x];
    end
    result_pop = result_want && back_write_o[result_bank] && back_grant_i[result_bank];

    served = '0;
    for (int x = 0; x < NumBanks; x++) begin
      if (issue[x]) begin
        served[issue_id[x]] = 1'b1;
      end
    end
    refreshed = served;
    if (take) begin
      refreshed[next_id_q] = 1'b1;
    end
  end

  assign result_push = lm_rsp_valid_i;

  // ===========================================================================
  // Fetches
  // ===========================================================================

  // A fetch on the response port reads bnmem in the next cycle, so its data
  // is on the request port LongFeedLatency cycles after the fetch. A word of
  // A is taken from the cache, or from bnmem as its prefetch returns, and a
  // word at or above the length of A reads as zero.
  logic                            fetch_a_q;
  logic                            fetch_b_q;
  id_t                             fetch_id_q;
  logic     [ LongWordIdWidth-1:0] fetch_word_q;
  logic     [LongChunkIdWidth-1:0] fetch_chunk_q;
  bn_addr_t                        fetch_b_addr;
  bn_len_t                         fetch_a_index;
  logic                            fetch_a_inside;
  entry_t                          fetch_entry;
  logic     [        NumBanks-1:0] fetch_arriving;
  bn_word_t                        hit_data;
  logic     [       WordWidth-1:0] hit_words      [BnWordWidth/WordWidth];
  logic                            hit_secret;

  always_comb begin
    fetch_b_addr   = slot_q[fetch_id_q].b + BnAddrWidth'(fetch_chunk_q);
    fetch_a_index  = bn_len_t'(fetch_word_q >> SubWordWidth);
    fetch_a_inside = fetch_a_index < slot_q[fetch_id_q].a_words;
    fetch_entry    = entry_of(slot_q[fetch_id_q].plain, fetch_id_q, entry_t'(fetch_a_index));
    hit_data       = cache_q[fetch_entry].data;
    hit_secret     = cache_q[fetch_entry].secret;
    for (int x = 0; x < NumBanks; x++) begin
      fetch_arriving[x] = back_q[x] && back_entry_q[x] == fetch_entry
                       && back_index_q[x] == fetch_a_index;
      if (fetch_arriving[x]) begin
        hit_data   = rd_data_i[x];
        hit_secret = rd_secret_i[x];
      end
    end

    for (int w = 0; w < BnWordWidth / WordWidth; w++) begin
      hit_words[w] = hit_data[w*WordWidth+:WordWidth];
    end

    fetch_valid_o = '0;
    fetch_addr_o  = '0;
    if (fetch_b_q) begin
      fetch_valid_o[fetch_b_addr[BnAddrWidth-1]] = 1'b1;
      fetch_addr_o[fetch_b_addr[BnAddrWidth-1]]  = fetch_b_addr[BnBankAddrWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_a_q        <= 1'b0;
      fetch_b_q        <= 1'b0;
      fetch_id_q       <= '0;
      fetch_word_q     <= '0;
      fetch_chunk_q    <= '0;
      fetch_b_bank_q   <= 1'b0;
      fetch_a_word_q   <= '0;
      fetch_a_secret_q <= 1'b0;
    end else begin
      fetch_a_q        <= lm_rsp_i.fetch_a;
      fetch_b_q        <= lm_rsp_i.fetch_b;
      fetch_id_q       <= lm_rsp_i.fetch_id;
      fetch_word_q     <= lm_rsp_i.fetch_a_word;
      fetch_chunk_q    <= lm_rsp_i.fetch_b_chunk;
      fetch_b_bank_q   <= fetch_b_addr[BnAddrWidth-1];
      fetch_a_word_q   <= fetch_a_inside ? hit_words[fetch_word_q[SubWordWidth-1:0]] : '0;
      fetch_a_secret_q <= fetch_a_inside && hit_secret;
    end
  end

  // ===========================================================================
  // Slots
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumSlots; k++) begin
        slot_q[k] <= '0;
        for (int j = 0; j < NumSlots; j++) begin
          ahead_q[k][j] <= j < k;
        end
      end
      for (int e = 0; e < CacheWords; e++) begin
        cache_q[e] <= '0;
      end
      next_id_q      <= '0;
      stage_q        <= 1'b0;
      stage_id_q     <= '0;
      stage_op_q     <= LM_MUL;
      stage_ctx_q    <= 1'b0;
      stage_words_q  <= '0;
      back_q         <= '0;
      back_entry_q   <= '0;
      back_index_q   <= '0;
      result_wr_q    <= '0;
      result_rd_q    <= '0;
      result_count_q <= '0;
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
            plain: plain_cmd,
            secret: cmd_secret_i,
            a: cmd_a_i,
            b: cmd_b_i,
            d: cmd_d_i,
            a_words: take_a_words,
            b_words: cmd_b_words_i,
            d_words: cmd_d_words_i,
            operand_banks: banks_of(cmd_a_i, take_a_words) | banks_of(cmd_b_i, cmd_b_words_i),
            result_banks: banks_of(cmd_d_i, cmd_d_words_i),
            prefetch: '0,
            current: '0
        };
      end
      if (stage_go) begin
        stage_q <= 1'b0;
        slot_q[stage_id_q].started <= 1'b1;
      end

      // prefetch of A
      for (int x = 0; x < NumBanks; x++) begin
        back_q[x] <= issue[x];
        if (issue[x]) begin
          back_entry_q[x] <= entry_of(
              slot_q[issue_id[x]].plain, issue_id[x], entry_t'(slot_q[issue_id[x]].prefetch)
          );
          back_index_q[x] <= slot_q[issue_id[x]].prefetch;
          slot_q[issue_id[x]].prefetch <= slot_q[issue_id[x]].prefetch + bn_len_t'(1);
        end
        if (back_q[x]) begin
          cache_q[back_entry_q[x]] <= '{
              valid: 1'b1,
              index: back_index_q[x],
              secret: rd_secret_i[x],
              data: rd_data_i[x]
          };
        end
      end

      // A taken product clears its cache words after the fill above, which
      // drops a prefetch that the slot's previous product left behind.
      if (take) begin
        for (int e = 0; e < CacheWords; e++) begin
          if (plain_cmd || entry_t'(e) >> 1 == entry_t'(next_id_q)) begin
            cache_q[e].valid <= 1'b0;
          end
        end
      end

      // order of service, a taken or served slot goes last
      for (int k = 0; k < NumSlots; k++) begin
        for (int j = 0; j < NumSlots; j++) begin
          if (refreshed[k]) begin
            ahead_q[k][j] <= !refreshed[j] || j < k;
          end else if (refreshed[j]) begin
            ahead_q[k][j] <= 1'b0;
          end
        end
      end

      // the word of A in use frees the cache word of the one below it
      if (fetch_a_q && fetch_a_inside) begin
        slot_q[fetch_id_q].current <= fetch_a_index;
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

  // the product's own fields come back with every fetch and result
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
  a_fetch_a_cached :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_a_q && fetch_a_inside |-> fetch_arriving != '0
        || cache_q[fetch_entry].valid && cache_q[fetch_entry].index == fetch_a_index);
  a_plain_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plain_busy |-> $onehot(busy));
  for (genvar k = 0; k < NumSlots; k++) begin : gen_order
    for (genvar j = 0; j < NumSlots; j++) begin : gen_pair
      if (k == j) begin : gen_self
        a_order_self :
        assert property (@(posedge clk_i) disable iff (!rst_ni) !ahead_q[k][j]);
      end else begin : gen_other
        a_order_total :
        assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_q[k][j] != ahead_q[j][k]);
      end
    end
  end
`endif

endmodule
