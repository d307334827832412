// =============================================================================
// lzp_bn.sv : long-integer unit
// =============================================================================

module lzp_bn
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg       = LzpCfg,
  parameter type      req_t     = lzp_bn_req_t,
  parameter type      rsp_t     = lzp_bn_rsp_t,
  parameter type      lm_req_t  = lzp_lm_req_t,
  parameter type      lm_rsp_t  = lzp_lm_rsp_t,
  parameter type      dma_req_t = lzp_bn_dma_req_t,
  parameter type      dma_rsp_t = lzp_bn_dma_rsp_t,
  parameter type      span_t    = lzp_bn_span_req_t,
  parameter type      ks_word_t = lzp_ks_word_t
) (
  input logic clk_i,
  input logic rst_ni,

  // long instructions
  input  logic req_valid_i,
  output logic req_ready_o,
  input  req_t req_i,
  output logic rsp_valid_o,
  output rsp_t rsp_o,
  output logic idle_o,

  // stop and scrub
  input  logic flush_i,
  input  logic scrub_i,
  output logic scrub_busy_o,

  // long mode of the multiplier
  output logic    lm_valid_o,
  input  logic    lm_ready_i,
  output lm_req_t lm_req_o,
  input  logic    lm_rsp_valid_i,
  input  lm_rsp_t lm_rsp_i,

  // transfers, whole words
  input  logic     dma_valid_i,
  output logic     dma_ready_o,
  input  dma_req_t dma_req_i,
  output logic     dma_rsp_valid_o,
  output dma_rsp_t dma_rsp_o,

  // Tag lookup of a store's words. A request valid for one cycle is answered
  // two cycles later by one response valid, with the OR of the tags of words
  // addr to addr + words - 1.
  input  logic  span_valid_i,
  input  span_t span_i,
  output logic  span_rsp_valid_o,
  output logic  span_secret_o,

  // key stream from the key store (BN_LKEY)
  input  logic     ks_valid_i,
  output logic     ks_ready_o,
  input  ks_word_t ks_word_i,

  // key stream to the key store (BN_LKOUT)
  output logic     kout_valid_o,
  input  logic     kout_ready_i,
  output ks_word_t kout_word_o
);

  localparam int unsigned QueueDepth = Cfg.BnQueueDepth;
  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth);
  localparam int unsigned QueueCountWidth = QueuePtrWidth + 1;
  localparam int unsigned NumContexts = Cfg.LongContexts;
  localparam int unsigned NumSlots = 4;
  localparam int unsigned NumPorts = 5;
  localparam int unsigned NumSpans = 3;
  localparam int unsigned RegionShift = $clog2(Cfg.BnRegionWords);
  localparam int unsigned BankWords = Cfg.BnWords / 2;
  localparam int unsigned ScrubWidth = $clog2(BankWords) + 1;
  localparam int unsigned InvertWidth = $clog2(WordWidth) + 1;
  localparam int unsigned TableStride = 2 * Cfg.BnRegionWords;
  localparam int unsigned WindowWidth = 4;
  localparam int unsigned WordBits = 8;

  // bnmem ports, the lower wins
  localparam int unsigned PortScrub = 0;
  localparam int unsigned PortFetch = 1;
  localparam int unsigned PortBack = 2;
  localparam int unsigned PortExec = 3;
  localparam int unsigned PortDma = 4;

  // tag lookups
  localparam int unsigned SpanFirst = 0;
  localparam int unsigned SpanSecond = 1;
  localparam int unsigned SpanPort = 2;

  typedef logic [QueuePtrWidth-1:0] queue_ptr_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;

  typedef enum logic [3:0] {
    S_IDLE,
    S_STREAM,
    S_READ,
    S_READ_WAIT,
    S_AFTER_READ,
    S_INVERT,
    S_CONTEXT,
    S_MODULUS,
    S_PRODUCT,
    S_KEY,
    S_SCRUB
  } state_e;

  function automatic bn_addr_t region_addr(bn_region_t region);
    return BnAddrWidth'(region) << RegionShift;
  endfunction

  // ===========================================================================
  // Queue
  // ===========================================================================

  req_t         queue_q       [QueueDepth];
  queue_ptr_t   queue_rd_q;
  queue_ptr_t   queue_wr_q;
  queue_count_t queue_count_q;
  logic         queue_push;
  logic         queue_pop;
  logic         queue_keep;
  logic         key_abort;
  req_t         head;
  logic         head_valid;
  state_e       state_q;

  assign req_ready_o = 32'(queue_count_q) < QueueDepth && state_q != S_SCRUB;
  assign queue_push  = req_valid_i && req_ready_o;
  assign head        = queue_q[queue_rd_q];
  assign head_valid  = queue_count_q != '0;

  // A flush drops every instruction that has not started, a push in the same
  // cycle included. The head keeps its entry while it is in progress, unless
  // it is a key stream that the flush drops.
  assign queue_keep  = state_q != S_IDLE && state_q != S_SCRUB && !queue_pop && !key_abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_rd_q    <= '0;
      queue_wr_q    <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_q[queue_wr_q] <= req_i;
      end
      if (queue_pop) begin
        queue_rd_q <= queue_rd_q + queue_ptr_t'(1);
      end
      if (flush_i) begin
        queue_wr_q    <= queue_rd_q + queue_ptr_t'(queue_pop) + queue_ptr_t'(queue_keep);
        queue_count_q <= queue_count_t'(queue_keep);
      end else begin
        queue_wr_q    <= queue_wr_q + queue_ptr_t'(queue_push);
        queue_count_q <= queue_count_q + queue_count_t'(queue_push) - queue_count_t'(queue_pop);
      end
    end
  end

  // ===========================================================================
  // bnmem
  // ===========================================================================

  logic     [NumPorts-1:0][            1:0]                      acc_valid;
  logic     [NumPorts-1:0][            1:0]                      acc_write;
  logic     [NumPorts-1:0][            1:0][BnBankAddrWidth-1:0] acc_addr;
  logic     [NumPorts-1:0][            1:0]                      acc_secret;
  logic     [NumPorts-1:0][            1:0][    BnWordWidth-1:0] acc_data;
  logic     [NumPorts-1:0][            1:0]                      acc_grant;
  logic     [         1:0][BnWordWidth-1:0]                      rd_data;
  logic     [         1:0]                                       rd_secret;
  logic                                                          mem_clear;
  logic                                                          release_valid;
  bn_addr_t                                                      release_addr;
  bn_addr_t [NumSpans-1:0]                                       span_addr;
  bn_len_t  [NumSpans-1:0]                                       span_words;
  logic     [NumSpans-1:0]                                       span_secret;

  lzp_bn_mem #(
    .Cfg     (Cfg),
    .NumPorts(NumPorts),
    .NumSpans(NumSpans)
  ) u_mem (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .acc_valid_i    (acc_valid),
    .acc_write_i    (acc_write),
    .acc_addr_i     (acc_addr),
    .acc_secret_i   (acc_secret),
    .acc_data_i     (acc_data),
    .acc_grant_o    (acc_grant),
    .rd_data_o      (rd_data),
    .rd_secret_o    (rd_secret),
    .clear_i        (mem_clear),
    .release_valid_i(release_valid),
    .release_addr_i (release_addr),
    .span_addr_i    (span_addr),
    .span_words_i   (span_words),
    .span_secret_o  (span_secret)
  );

  // ===========================================================================
  // Scrub port
  // ===========================================================================

  logic [ScrubWidth-1:0] scrub_count_q;
  logic                  scrub_pending_q;

  always_comb begin
    acc_valid[PortScrub]  = {2{state_q == S_SCRUB}};
    acc_write[PortScrub]  = 2'b11;
    acc_addr[PortScrub]   = {2{scrub_count_q[BnBankAddrWidth-1:0]}};
    acc_secret[PortScrub] = '0;
    acc_data[PortScrub]   = '0;
  end

  assign mem_clear    = state_q == S_SCRUB;
  assign scrub_busy_o = scrub_pending_q || state_q == S_SCRUB;

  // ===========================================================================
  // Transfer port
  // ===========================================================================

  logic dma_read_q;
  logic dma_bank_q;

  always_comb begin
    acc_valid[PortDma]  = '0;
    acc_write[PortDma]  = '0;
    acc_addr[PortDma]   = '0;
    acc_secret[PortDma] = '0;
    acc_data[PortDma]   = '0;
    if (dma_valid_i) begin
      acc_valid[PortDma][dma_req_i.addr[BnAddrWidth-1]]  = 1'b1;
      acc_write[PortDma][dma_req_i.addr[BnAddrWidth-1]]  = dma_req_i.write;
      acc_addr[PortDma][dma_req_i.addr[BnAddrWidth-1]]   = dma_req_i.addr[BnBankAddrWidth-1:0];
      acc_secret[PortDma][dma_req_i.addr[BnAddrWidth-1]] = dma_req_i.secret;
      acc_data[PortDma][dma_req_i.addr[BnAddrWidth-1]]   = dma_req_i.data;
    end
  end

  assign dma_ready_o = dma_valid_i && acc_grant[PortDma][dma_req_i.addr[BnAddrWidth-1]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_read_q <= 1'b0;
      dma_bank_q <= 1'b0;
    end else begin
      dma_read_q <= dma_ready_o && !dma_req_i.write;
      dma_bank_q <= dma_req_i.addr[BnAddrWidth-1];
    end
  end

  assign dma_rsp_valid_o  = dma_read_q;
  assign dma_rsp_o.data   = rd_data[dma_bank_q];
  assign dma_rsp_o.secret = rd_secret[dma_bank_q];

  // span lookup, request and answer registered
  logic  span_req_q;
  span_t span_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_req_q       <= 1'b0;
      span_q           <= '0;
      span_rsp_valid_o <= 1'b0;
      span_secret_o    <= 1'b0;
    end else begin
      span_req_q       <= span_valid_i;
      span_rsp_valid_o <= span_req_q;
      if (span_valid_i) begin
        span_q <= span_i;
      end
      if (span_req_q) begin
        span_secret_o <= span_secret[SpanPort];
      end
    end
  end

  // ===========================================================================
  // Streams
  // ===========================================================================

  logic                                                       exec_start;
  lzp_bn_stream_t                                             exec_op;
  logic                                                       exec_busy;
  logic                                                       exec_done;
  logic           [       FlagWidth-1:0]                      exec_flags;
  bn_word_t                                                   exec_word;
  logic                                                       mod_valid;
  logic           [LongChunkIdWidth-1:0]                      mod_chunk;
  bn_word_t                                                   mod_data;
  logic                                                       mod_ready;
  bn_addr_t                                                   exec_span_a;
  bn_addr_t                                                   exec_span_b;
  bn_len_t                                                    exec_span_words;
  logic           [                 1:0]                      exec_acc_valid;
  logic           [                 1:0]                      exec_acc_write;
  logic           [                 1:0][BnBankAddrWidth-1:0] exec_acc_addr;
  logic           [                 1:0]                      exec_acc_secret;
  logic           [                 1:0][    BnWordWidth-1:0] exec_acc_data;

  lzp_bn_exec #(
    .Cfg(Cfg)
  ) u_exec (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (exec_start),
    .op_i           (exec_op),
    .busy_o         (exec_busy),
    .done_o         (exec_done),
    .flags_o        (exec_flags),
    .word_o         (exec_word),
    .acc_valid_o    (exec_acc_valid),
    .acc_write_o    (exec_acc_write),
    .acc_addr_o     (exec_acc_addr),
    .acc_secret_o   (exec_acc_secret),
    .acc_data_o     (exec_acc_data),
    .acc_grant_i    (acc_grant[PortExec]),
    .rd_data_i      (rd_data),
    .mod_valid_o    (mod_valid),
    .mod_chunk_o    (mod_chunk),
    .mod_data_o     (mod_data),
    .mod_ready_i    (mod_ready),
    .span_a_o       (exec_span_a),
    .span_b_o       (exec_span_b),
    .span_words_o   (exec_span_words),
    .span_a_secret_i(span_secret[SpanFirst]),
    .span_b_secret_i(span_secret[SpanSecond])
  );

  // ===========================================================================
  // Product feed
  // ===========================================================================

  logic                              cmd_valid;
  logic                              cmd_ready;
  lzp_lm_op_e                        cmd_op;
  logic       [LongChunkIdWidth-1:0] cmd_chunk;
  logic                              cmd_secret;
  bn_word_t                          cmd_data;
  bn_addr_t                          cmd_a;
  bn_addr_t                          cmd_b;
  bn_addr_t                          cmd_d;
  bn_len_t                           cmd_a_words;
  bn_len_t                           cmd_d_words;
  logic       [        NumSlots-1:0] slot_busy;
  bn_addr_t   [        NumSlots-1:0] slot_a;
  bn_addr_t   [        NumSlots-1:0] slot_b;
  bn_addr_t   [        NumSlots-1:0] slot_d;
  bn_len_t    [        NumSlots-1:0] slot_a_words;
  bn_len_t    [        NumSlots-1:0] slot_b_words;
  bn_len_t    [        NumSlots-1:0] slot_d_words;

  lzp_bn_feed #(
    .Cfg     (Cfg),
    .lm_req_t(lm_req_t),
    .lm_rsp_t(lm_rsp_t),
    .NumSlots(NumSlots)
  ) u_feed (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cmd_valid_i   (cmd_valid),
    .cmd_ready_o   (cmd_ready),
    .cmd_op_i      (cmd_op),
    .cmd_ctx_i     (head.ctx),
    .cmd_words_i   (head.long_words),
    .cmd_chunk_i   (cmd_chunk),
    .cmd_secret_i  (cmd_secret),
    .cmd_data_i    (cmd_data),
    .cmd_a_i       (cmd_a),
    .cmd_b_i       (cmd_b),
    .cmd_d_i       (cmd_d),
    .cmd_a_words_i (cmd_a_words),
    .cmd_b_words_i (head.words),
    .cmd_d_words_i (cmd_d_words),
    .slot_busy_o   (slot_busy),
    .slot_a_o      (slot_a),
    .slot_b_o      (slot_b),
    .slot_d_o      (slot_d),
    .slot_a_words_o(slot_a_words),
    .slot_b_words_o(slot_b_words),
    .slot_d_words_o(slot_d_words),
    .lm_valid_o    (lm_valid_o),
    .lm_ready_i    (lm_ready_i),
    .lm_req_o      (lm_req_o),
    .lm_rsp_valid_i(lm_rsp_valid_i),
    .lm_rsp_i      (lm_rsp_i),
    .fetch_valid_o (acc_valid[PortFetch]),
    .fetch_addr_o  (acc_addr[PortFetch]),
    .back_valid_o  (acc_valid[PortBack]),
    .back_write_o  (acc_write[PortBack]),
    .back_addr_o   (acc_addr[PortBack]),
    .back_secret_o (acc_secret[PortBack]),
    .back_data_o   (acc_data[PortBack]),
    .back_grant_i  (acc_grant[PortBack]),
    .rd_data_i     (rd_data),
    .rd_secret_i   (rd_secret)
  );

  assign acc_write[PortFetch]  = '0;
  assign acc_secret[PortFetch] = '0;
  assign acc_data[PortFetch]   = '0;

  // ===========================================================================
  // Contexts and exponent cursors
  // ===========================================================================

  logic                                                      ctx_secret_q  [NumContexts];
  bn_region_t                                                cursor_area_q [NumContexts];
  bn_region_t                                                cursor_table_q[NumContexts];
  bn_bit_t                                                   cursor_pos_q  [NumContexts];
  logic                                                      cursor_bits_q [NumContexts];

  bn_addr_t                                                  head_a;
  bn_addr_t                                                  head_b;
  bn_addr_t                                                  head_d;
  bn_region_t                                                area;
  bn_bit_t                                                   position;
  bn_addr_t                                                  exp_addr;
  logic                                                      exp_secret_q;
  logic       [            WindowWidth-1:0]                  window;
  logic       [BnWordWidth/WindowWidth-1:0][WindowWidth-1:0] exec_nibbles;
  bn_addr_t                                                  table_addr;
  logic                                                      cursor_step;

  assign exec_nibbles = exec_word;

  always_comb begin
    head_a = region_addr(head.a);
    head_b = region_addr(head.b);
    head_d = region_addr(head.d);
    area = cursor_area_q[head.ctx];
    position = cursor_pos_q[head.ctx];
    exp_addr = region_addr(area) + BnAddrWidth'(position[BnBitWidth-1:WordBits]);
    window = exec_nibbles[position[WordBits-1:2]];
    table_addr = region_addr(cursor_table_q[head.ctx]) +
        BnAddrWidth'(window) * BnAddrWidth'(TableStride);
  end

  // ===========================================================================
  // Key words, group constants and tag release
  // ===========================================================================

  logic                                key_start;
  logic                                key_busy;
  logic                                key_done;
  logic     [1:0]                      key_acc_valid;
  logic     [1:0]                      key_acc_write;
  logic     [1:0][BnBankAddrWidth-1:0] key_acc_addr;
  logic     [1:0]                      key_acc_secret;
  logic     [1:0][    BnWordWidth-1:0] key_acc_data;
  bn_addr_t                            key_base;

  assign key_base = (head.op == BN_LKOUT) ? head_a : head_d;

  lzp_bn_key #(
    .Cfg   (Cfg),
    .word_t(ks_word_t)
  ) u_key (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (key_start),
    .op_i           (head.op),
    .base_i         (key_base),
    .words_i        (head.words),
    .group_i        (head.a[2:0]),
    .select_i       (head.b[1:0]),
    .abort_i        (key_abort),
    .busy_o         (key_busy),
    .done_o         (key_done),
    .acc_valid_o    (key_acc_valid),
    .acc_write_o    (key_acc_write),
    .acc_addr_o     (key_acc_addr),
    .acc_secret_o   (key_acc_secret),
    .acc_data_o     (key_acc_data),
    .acc_grant_i    (acc_grant[PortExec]),
    .rd_data_i      (rd_data),
    .release_valid_o(release_valid),
    .release_addr_o (release_addr),
    .ks_valid_i     (ks_valid_i),
    .ks_ready_o     (ks_ready_o),
    .ks_word_i      (ks_word_i),
    .kout_valid_o   (kout_valid_o),
    .kout_ready_i   (kout_ready_i),
    .kout_word_o    (kout_word_o)
  );

  // The streams and the key words never run together, so they share a port.
  always_comb begin
    acc_valid[PortExec]  = exec_acc_valid | key_acc_valid;
    acc_write[PortExec]  = exec_acc_write | key_acc_write;
    acc_addr[PortExec]   = exec_acc_addr | key_acc_addr;
    acc_secret[PortExec] = exec_acc_secret | key_acc_secret;
    acc_data[PortExec]   = exec_acc_data | key_acc_data;
  end

  // A flush drops a key stream in progress, as the key store drops its side.
  assign key_abort = state_q == S_KEY && flush_i && head.op inside {BN_LKEY, BN_LKOUT} && !key_done;

  // ===========================================================================
  // Dependences on products in flight
  // ===========================================================================

  logic hazard;

  lzp_bn_hazard #(
    .Cfg     (Cfg),
    .NumSlots(NumSlots)
  ) u_hazard (
    .op_i          (head.op),
    .a_i           (head_a),
    .b_i           (head_b),
    .d_i           (head_d),
    .words_i       (head.words),
    .area_i        (region_addr(area)),
    .table_i       (region_addr(cursor_table_q[head.ctx])),
    .slot_busy_i   (slot_busy),
    .slot_a_i      (slot_a),
    .slot_b_i      (slot_b),
    .slot_d_i      (slot_d),
    .slot_a_words_i(slot_a_words),
    .slot_b_words_i(slot_b_words),
    .slot_d_words_i(slot_d_words),
    .hazard_o      (hazard)
  );

  // ===========================================================================
  // Tag lookups
  // ===========================================================================

  // A running stream looks up the tags of its own operands in its first
  // cycle. Otherwise the two lookups take the spans that the state in
  // progress needs, registered when the head starts and when the cursor's
  // word has been read, and the tags are read in the cycle that uses them.
  bn_addr_t look_first_addr_q;
  bn_len_t  look_first_words_q;
  bn_addr_t look_second_addr_q;
  bn_len_t  look_second_words_q;
  bn_len_t  plain_a_words;
  bn_len_t  plain_d_words;
  logic     cursor_op;
  bn_len_t  first_words;
  logic     second_a;
  logic     start;

  assign plain_a_words = bn_len_t'((32'(head.index) + 3) >> 2);
  assign plain_d_words = bn_len_t'((32'(head.index) + 32'(head.long_words) + 3) >> 2);
  assign cursor_op = head.op inside {BN_LBIT, BN_LWSEL, BN_LMULW};
  assign first_words = (head.op == BN_LPMUL) ? plain_a_words : head.words;
  assign second_a = head.op inside {BN_LSQR, BN_LMULW};

  always_comb begin
    span_addr[SpanFirst]   = exec_busy ? exec_span_a : look_first_addr_q;
    span_words[SpanFirst]  = exec_busy ? exec_span_words : look_first_words_q;
    span_addr[SpanSecond]  = exec_busy ? exec_span_b : look_second_addr_q;
    span_words[SpanSecond] = exec_busy ? exec_span_words : look_second_words_q;
    span_addr[SpanPort]    = span_q.addr;
    span_words[SpanPort]   = span_q.words;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_first_addr_q   <= '0;
      look_first_words_q  <= '0;
      look_second_addr_q  <= '0;
      look_second_words_q <= '0;
    end else if (start) begin
      look_first_addr_q   <= cursor_op ? exp_addr : head_a;
      look_first_words_q  <= cursor_op ? bn_len_t'(1) : first_words;
      look_second_addr_q  <= second_a ? head_a : head_b;
      look_second_words_q <= head.words;
    end else if (state_q == S_READ_WAIT && exec_done) begin
      look_first_addr_q  <= table_addr;
      look_first_words_q <= head.words;
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  logic [  WordWidth-1:0] invert_m_q;
  logic [  WordWidth-1:0] invert_t_q;
  logic [  WordWidth-1:0] invert_x_q;
  logic [InvertWidth-1:0] invert_count_q;
  logic                   result_secret_q;

  // A flush keeps the head from starting in its cycle, so the head is dropped
  // with the rest of the queue.
  assign start = state_q == S_IDLE && head_valid && !hazard && !scrub_pending_q && !flush_i;

  always_comb begin
    exec_start = 1'b0;
    exec_op = '0;
    exec_op.words = head.words;
    exec_op.a = head_a;
    exec_op.b = head_b;
    exec_op.d = head_d;
    exec_op.index = head.index;
    cmd_valid = 1'b0;
    cmd_op = LM_MUL;
    cmd_chunk = '0;
    cmd_secret = span_secret[SpanFirst] | span_secret[SpanSecond] | ctx_secret_q[head.ctx];
    cmd_data = '0;
    cmd_a = head_a;
    cmd_b = head_b;
    cmd_d = head_d;
    cmd_a_words = head.words;
    cmd_d_words = head.words;
    mod_ready = 1'b0;
    queue_pop = 1'b0;
    cursor_step = 1'b0;
    key_start = 1'b0;

    unique case (head.op)
      BN_LCOPY:  exec_op.kind = BS_COPY;
      BN_LSET:   exec_op.kind = BS_SET;
      BN_LZERO:  exec_op.kind = BS_ZERO;
      BN_LRANGE: exec_op.kind = BS_RANGE;
      BN_LCMP:   exec_op.kind = BS_CMP;
      BN_LADD:   exec_op.kind = BS_ADD;
      BN_LSUB:   exec_op.kind = BS_SUB;
      BN_LCSUB:  exec_op.kind = BS_CSUB;
      BN_LDBL:   exec_op.kind = BS_DBL;
      default:   exec_op.kind = BS_COPY;
    endcase

    unique case (state_q)
      S_IDLE: begin
        if (start) begin
          if (head.op inside {BN_LCOPY, BN_LSET, BN_LZERO, BN_LRANGE, BN_LCMP, BN_LADD,
                              BN_LSUB, BN_LCSUB, BN_LDBL}) begin
            exec_start = 1'b1;
          end else if (head.op == BN_LCUR) begin
            queue_pop = 1'b1;
          end else if (head.op inside {BN_LGRP, BN_LKEY, BN_LKOUT, BN_LREL}) begin
            key_start = 1'b1;
          end
        end
      end
      S_STREAM: queue_pop = exec_done;
      S_KEY:    queue_pop = key_done;
      S_READ: begin
        exec_start    = 1'b1;
        exec_op.kind  = BS_READ;
        exec_op.words = bn_len_t'(1);
        exec_op.a     = (head.op == BN_LMODLD) ? head_a : exp_addr;
      end
      S_AFTER_READ: begin
        unique case (head.op)
          BN_LBIT: begin
            queue_pop   = 1'b1;
            cursor_step = 1'b1;
          end
          BN_LWSEL: begin
            exec_start     = 1'b1;
            exec_op.kind   = BS_COPY;
            exec_op.a      = table_addr;
            exec_op.secret = exp_secret_q;
          end
          default: begin
            cmd_valid = 1'b1;
            cmd_b = table_addr;
            cmd_secret = span_secret[SpanFirst] | span_secret[SpanSecond] |
                ctx_secret_q[head.ctx] | exp_secret_q;
            queue_pop = cmd_ready;
            cursor_step = cmd_ready;
          end
        endcase
      end
      S_CONTEXT: begin
        cmd_valid    = 1'b1;
        cmd_op       = LM_CONTEXT;
        cmd_data     = BnWordWidth'(invert_x_q);
        cmd_secret   = result_secret_q;
        exec_start   = cmd_ready;
        exec_op.kind = BS_MOD;
      end
      S_MODULUS: begin
        cmd_valid  = mod_valid;
        cmd_op     = LM_MODULUS;
        cmd_chunk  = mod_chunk;
        cmd_data   = mod_data;
        cmd_secret = result_secret_q;
        mod_ready  = cmd_ready;
        queue_pop  = exec_done;
      end
      S_PRODUCT: begin
        cmd_valid = 1'b1;
        cmd_op    = (head.op == BN_LPMUL) ? LM_PLAIN : LM_MUL;
        if (head.op == BN_LSQR) begin
          cmd_b = head_a;
        end
        if (head.op == BN_LPMUL) begin
          cmd_a_words = plain_a_words;
          cmd_d_words = plain_d_words;
          cmd_secret  = span_secret[SpanFirst] | span_secret[SpanSecond];
        end
        queue_pop = cmd_ready;
      end
      default:  ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= S_IDLE;
      scrub_count_q   <= '0;
      scrub_pending_q <= 1'b0;
      exp_secret_q    <= 1'b0;
      invert_m_q      <= '0;
      invert_t_q      <= '0;
      invert_x_q      <= '0;
      invert_count_q  <= '0;
      result_secret_q <= 1'b0;
      rsp_valid_o     <= 1'b0;
      rsp_o           <= '0;
      for (int c = 0; c < NumContexts; c++) begin
        ctx_secret_q[c]   <= 1'b0;
        cursor_area_q[c]  <= '0;
        cursor_table_q[c] <= '0;
        cursor_pos_q[c]   <= '0;
        cursor_bits_q[c]  <= 1'b0;
      end
    end else begin
      rsp_valid_o <= queue_pop;
      rsp_o.op    <= head.op;
      rsp_o.flags <= '0;
      if (scrub_i) begin
        scrub_pending_q <= 1'b1;
      end

      unique case (state_q)
        S_IDLE: begin
          if (scrub_pending_q && !exec_busy && !key_busy && slot_busy == '0 && !lm_valid_o) begin
            state_q         <= S_SCRUB;
            scrub_count_q   <= '0;
            scrub_pending_q <= 1'b0;
          end else if (start) begin
            unique case (head.op)
              BN_LCOPY, BN_LSET, BN_LZERO, BN_LRANGE, BN_LCMP, BN_LADD, BN_LSUB, BN_LCSUB, BN_LDBL:
              state_q <= S_STREAM;
              BN_LCUR: begin
                cursor_area_q[head.ctx]  <= head.a;
                cursor_table_q[head.ctx] <= head.b;
                cursor_pos_q[head.ctx]   <= head.index;
                cursor_bits_q[head.ctx]  <= head.bit_mode;
              end
              BN_LBIT, BN_LWSEL, BN_LMULW, BN_LMODLD: state_q <= S_READ;
              BN_LGRP, BN_LKEY, BN_LKOUT, BN_LREL: state_q <= S_KEY;
              default: state_q <= S_PRODUCT;
            endcase
          end
        end
        S_STREAM: begin
          if (exec_done) begin
            state_q     <= S_IDLE;
            rsp_o.flags <= exec_flags;
          end
        end
        S_READ: begin
          state_q <= S_READ_WAIT;
          if (head.op == BN_LMODLD) begin
            result_secret_q <= span_secret[SpanFirst];
          end else begin
            exp_secret_q <= span_secret[SpanFirst];
          end
        end
        S_READ_WAIT: begin
          if (exec_done) begin
            if (head.op == BN_LMODLD) begin
              state_q        <= S_INVERT;
              invert_m_q     <= exec_word[WordWidth-1:0];
              invert_t_q     <= WordWidth'(1);
              invert_x_q     <= '0;
              invert_count_q <= '0;
            end else begin
              state_q <= S_AFTER_READ;
            end
          end
        end
        S_AFTER_READ: begin
          if (head.op == BN_LBIT) begin
            state_q <= S_IDLE;
            rsp_o.flags[BnFlagBit] <= exec_word[position[WordBits-1:0]] && !exp_secret_q;
            rsp_o.flags[FlagError] <= exp_secret_q;
          end else if (head.op == BN_LWSEL) begin
            state_q <= S_STREAM;
            cursor_pos_q[head.ctx] <= position - bn_bit_t'(WindowWidth);
          end else if (cmd_ready) begin
            state_q <= S_IDLE;
          end
          if (cursor_step) begin
            cursor_pos_q[head.ctx] <= position - (cursor_bits_q[head.ctx] ? bn_bit_t'(1)
                                                                           : bn_bit_t'(WindowWidth));
          end
        end
        S_INVERT: begin
          // -m^-1 mod 2^64, one bit a cycle: t = 1 + m*x stays 0 below bit i
          invert_x_q[invert_count_q[InvertWidth-2:0]] <= invert_t_q[invert_count_q[InvertWidth-2:0]];
          if (invert_t_q[invert_count_q[InvertWidth-2:0]]) begin
            invert_t_q <= invert_t_q + (invert_m_q << invert_count_q[InvertWidth-2:0]);
          end
          invert_count_q <= invert_count_q + InvertWidth'(1);
          if (32'(invert_count_q) == WordWidth - 1) begin
            state_q <= S_CONTEXT;
          end
        end
        S_CONTEXT: begin
          if (cmd_ready) begin
            state_q <= S_MODULUS;
            ctx_secret_q[head.ctx] <= result_secret_q;
          end
        end
        S_MODULUS: begin
          if (exec_done) begin
            state_q <= S_IDLE;
          end
        end
        S_PRODUCT: begin
          if (cmd_ready) begin
            state_q <= S_IDLE;
          end
        end
        S_KEY: begin
          if (key_done || key_abort) begin
            state_q <= S_IDLE;
          end
        end
        S_SCRUB: begin
          scrub_count_q <= scrub_count_q + ScrubWidth'(1);
          if (32'(scrub_count_q) == BankWords - 1) begin
            state_q <= S_IDLE;
            for (int c = 0; c < NumContexts; c++) begin
              ctx_secret_q[c]   <= 1'b0;
              cursor_area_q[c]  <= '0;
              cursor_table_q[c] <= '0;
              cursor_pos_q[c]   <= '0;
              cursor_bits_q[c]  <= 1'b0;
            end
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign idle_o = !head_valid && state_q == S_IDLE && !exec_busy && !key_busy && slot_busy == '0
               && !scrub_pending_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(queue_count_q) <= QueueDepth);
  a_queue_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_push |-> 32'(queue_count_q) < QueueDepth);
  a_pop_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_pop |-> head_valid);
  a_progress_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q != S_IDLE && state_q != S_SCRUB |-> head_valid);
  a_lengths :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_push && req_i.op != BN_LCUR |-> req_i.words != '0);
  // a tagged exponent bit never leaves the unit
  a_bit_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.flags[FlagError] |-> !rsp_o.flags[BnFlagBit]);
  // a product result is tagged when one of its sources is
  a_product_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid && cmd_ready && cmd_op == LM_MUL && ctx_secret_q[head.ctx] |-> cmd_secret);
  // the feed's fetches have no stall
  a_fetch_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (acc_valid[PortFetch] & ~acc_grant[PortFetch]) == '0);
  a_scrub_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == S_SCRUB |-> !exec_busy && !key_busy && slot_busy == '0);
  a_exec_key_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(exec_busy && key_busy));
  a_key_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_busy |-> state_q == S_KEY);
  // the key store holds a word until it is taken, but for a flush
  a_ks_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ks_valid_i && !ks_ready_o && !flush_i |=> ks_valid_i && $stable(
      ks_word_i
  ));
`endif

endmodule
