// =============================================================================
// bn_tb_top.sv : long-integer unit with flat ports for the testbench
// =============================================================================

module bn_tb_top
  import lzp_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic                            req_valid_i,
  output logic                            req_ready_o,
  input  logic       [               4:0] req_op_i,
  input  logic                            req_ctx_i,
  input  bn_region_t                      req_a_i,
  input  bn_region_t                      req_b_i,
  input  bn_region_t                      req_d_i,
  input  bn_len_t                         req_words_i,
  input  logic       [LongWordsWidth-1:0] req_long_words_i,
  input  bn_bit_t                         req_index_i,
  input  logic                            req_bit_mode_i,
  output logic                            rsp_valid_o,
  output logic       [               4:0] rsp_op_o,
  output logic       [     FlagWidth-1:0] rsp_flags_o,
  output logic                            idle_o,

  input  logic flush_i,
  input  logic scrub_i,
  output logic scrub_busy_o,

  output logic                            lm_valid_o,
  input  logic                            lm_ready_i,
  output logic     [                 1:0] lm_op_o,
  output logic                            lm_ctx_o,
  output logic     [     LongIdWidth-1:0] lm_id_o,
  output logic     [  LongWordsWidth-1:0] lm_words_o,
  output logic     [LongChunkIdWidth-1:0] lm_chunk_o,
  output logic                            lm_secret_o,
  output bn_word_t                        lm_data_o,
  output logic     [       WordWidth-1:0] lm_feed_a_o,
  output logic                            lm_feed_a_secret_o,
  output bn_word_t                        lm_feed_b_o,
  output logic                            lm_feed_b_secret_o,
  input  logic                            lm_fetch_a_i,
  input  logic                            lm_fetch_b_i,
  input  logic     [     LongIdWidth-1:0] lm_fetch_id_i,
  input  logic     [ LongWordIdWidth-1:0] lm_fetch_a_word_i,
  input  logic     [LongChunkIdWidth-1:0] lm_fetch_b_chunk_i,
  input  logic                            lm_rsp_valid_i,
  input  logic     [     LongIdWidth-1:0] lm_rsp_id_i,
  input  logic     [LongChunkIdWidth-1:0] lm_rsp_chunk_i,
  input  logic                            lm_rsp_last_i,
  input  logic                            lm_rsp_secret_i,
  input  bn_word_t                        lm_rsp_data_i,

  input  logic     dma_valid_i,
  output logic     dma_ready_o,
  input  logic     dma_write_i,
  input  bn_addr_t dma_addr_i,
  input  logic     dma_secret_i,
  input  bn_word_t dma_data_i,
  output logic     dma_rsp_valid_o,
  output logic     dma_rsp_secret_o,
  output bn_word_t dma_rsp_data_o,
  input  logic     span_valid_i,
  input  bn_addr_t span_addr_i,
  input  bn_len_t  span_words_i,
  output logic     span_rsp_valid_o,
  output logic     span_secret_o,

  input  logic     ks_valid_i,
  output logic     ks_ready_o,
  input  bn_word_t ks_data_i,
  input  logic     ks_last_i,
  output logic     kout_valid_o,
  input  logic     kout_ready_i,
  output bn_word_t kout_data_o,
  output logic     kout_last_o,

  output logic start_o,

  input  logic                           peek_bank_i,
  input  logic     [BnBankAddrWidth-1:0] peek_addr_i,
  output bn_word_t                       peek_data_o
);

  lzp_bn_req_t     req;
  lzp_bn_rsp_t     rsp;
  lzp_lm_req_t     lm_req;
  lzp_lm_rsp_t     lm_rsp;
  lzp_bn_dma_req_t dma_req;
  lzp_bn_dma_rsp_t dma_rsp;
  lzp_ks_word_t    kout_word;

  always_comb begin
    req                  = '0;
    req.op               = lzp_bn_op_e'(req_op_i);
    req.ctx              = req_ctx_i;
    req.a                = req_a_i;
    req.b                = req_b_i;
    req.d                = req_d_i;
    req.words            = req_words_i;
    req.long_words       = req_long_words_i;
    req.index            = req_index_i;
    req.bit_mode         = req_bit_mode_i;

    lm_rsp               = '0;
    lm_rsp.fetch_a       = lm_fetch_a_i;
    lm_rsp.fetch_b       = lm_fetch_b_i;
    lm_rsp.fetch_id      = lm_fetch_id_i;
    lm_rsp.fetch_a_word  = lm_fetch_a_word_i;
    lm_rsp.fetch_b_chunk = lm_fetch_b_chunk_i;
    lm_rsp.id            = lm_rsp_id_i;
    lm_rsp.chunk         = lm_rsp_chunk_i;
    lm_rsp.last          = lm_rsp_last_i;
    lm_rsp.secret        = lm_rsp_secret_i;
    lm_rsp.data          = lm_rsp_data_i;

    dma_req              = '0;
    dma_req.write        = dma_write_i;
    dma_req.addr         = dma_addr_i;
    dma_req.secret       = dma_secret_i;
    dma_req.data         = dma_data_i;
  end

  assign rsp_op_o = rsp.op;
  assign rsp_flags_o = rsp.flags;
  assign lm_op_o = lm_req.op;
  assign lm_ctx_o = lm_req.ctx;
  assign lm_id_o = lm_req.id;
  assign lm_words_o = lm_req.words;
  assign lm_chunk_o = lm_req.chunk;
  assign lm_secret_o = lm_req.secret;
  assign lm_data_o = lm_req.data;
  assign lm_feed_a_o = lm_req.feed_a;
  assign lm_feed_a_secret_o = lm_req.feed_a_secret;
  assign lm_feed_b_o = lm_req.feed_b;
  assign lm_feed_b_secret_o = lm_req.feed_b_secret;
  assign dma_rsp_secret_o = dma_rsp.secret;
  assign dma_rsp_data_o = dma_rsp.data;

  // The written bits hide a stale macro word from every port, so the scrub's
  // own writes are read from the simulation model of the banks.
  assign peek_data_o = peek_bank_i ? u_bn.u_mem.gen_bank[1].u_ram.mem_q[peek_addr_i]
                                   : u_bn.u_mem.gen_bank[0].u_ram.mem_q[peek_addr_i];

  // the head leaves the queue in this cycle
  assign start_o = u_bn.start;

  lzp_bn u_bn (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_valid_i     (req_valid_i),
    .req_ready_o     (req_ready_o),
    .req_i           (req),
    .rsp_valid_o     (rsp_valid_o),
    .rsp_o           (rsp),
    .idle_o          (idle_o),
    .flush_i         (flush_i),
    .scrub_i         (scrub_i),
    .scrub_busy_o    (scrub_busy_o),
    .lm_valid_o      (lm_valid_o),
    .lm_ready_i      (lm_ready_i),
    .lm_req_o        (lm_req),
    .lm_rsp_valid_i  (lm_rsp_valid_i),
    .lm_rsp_i        (lm_rsp),
    .dma_valid_i     (dma_valid_i),
    .dma_ready_o     (dma_ready_o),
    .dma_req_i       (dma_req),
    .dma_rsp_valid_o (dma_rsp_valid_o),
    .dma_rsp_o       (dma_rsp),
    .span_valid_i    (span_valid_i),
    .span_i          ('{addr: span_addr_i, words: span_words_i}),
    .span_rsp_valid_o(span_rsp_valid_o),
    .span_secret_o   (span_secret_o),
    .ks_valid_i      (ks_valid_i),
    .ks_ready_o      (ks_ready_o),
    .ks_word_i       ('{data: ks_data_i, last: ks_last_i}),
    .kout_valid_o    (kout_valid_o),
    .kout_ready_i    (kout_ready_i),
    .kout_word_o     (kout_word)
  );

  assign kout_data_o = kout_word.data;
  assign kout_last_o = kout_word.last;

endmodule
