// =============================================================================
// lzp_gfpmul_long_context.sv : context lengths, tags and modulus buffer
// =============================================================================

module lzp_gfpmul_long_context
  import lzp_pkg::*;
  import lzp_gfpmul_long_pkg::*;
#(
  parameter lzp_cfg_t Cfg   = LzpCfg,
  parameter type      req_t = lzp_lm_req_t
) (
  input logic clk_i,
  input logic rst_ni,

  // LM_CONTEXT and LM_MODULUS commands, and the scrub
  input logic ctx_write_i,
  input logic mod_write_i,
  input req_t req_i,
  input logic scrub_clear_i,

  // length and tag of the request's context
  output logic [LongWordsWidth-1:0] req_words_o,
  output logic                      req_secret_o,

  // context 0 holds more than 32 words
  output logic wide_o,

  // modulus chunk of a reduction row
  input  logic                        row_ctx_i,
  input  logic [LongChunkIdWidth-1:0] row_chunk_i,
  output logic [  LongChunkWidth-1:0] row_modulus_o,

  // modulus chunk of the final pass
  input  logic                        final_ctx_i,
  input  logic [LongChunkIdWidth-1:0] final_chunk_i,
  output logic [  LongChunkWidth-1:0] final_modulus_o
);

  localparam int unsigned Contexts = Cfg.LongContexts;
  localparam int unsigned ModChunks = Cfg.LongMaxBits / LongChunkWidth;
  localparam int unsigned ModIndexWidth = $clog2(ModChunks);

  typedef logic [LongChunkWidth-1:0] chunk_t;
  typedef logic [ModIndexWidth-1:0] mod_index_t;

  function automatic logic [LongWordsWidth-1:0] clamp_words(logic [LongWordsWidth-1:0] words,
                                                            logic ctx);
    if (words < LongWordsWidth'(ChunkWords)) begin
      return LongWordsWidth'(ChunkWords);
    end else if (ctx && words > LongWordsWidth'(HalfWords)) begin
      return LongWordsWidth'(HalfWords);
    end else if (words > LongWordsWidth'(LongMaxWords)) begin
      return LongWordsWidth'(LongMaxWords);
    end
    return words;
  endfunction

  // context 1 keeps its chunks in the upper half of the buffer
  function automatic mod_index_t mod_index(logic ctx, logic [LongChunkIdWidth-1:0] chunk);
    return ctx ? {1'b1, chunk[ModIndexWidth-2:0]} : chunk[ModIndexWidth-1:0];
  endfunction

  // ===========================================================================
  // Contexts
  // ===========================================================================

  logic [LongWordsWidth-1:0] ctx_words_q [Contexts];
  logic                      ctx_secret_q[Contexts];

  assign req_words_o  = ctx_words_q[req_i.ctx];
  assign req_secret_o = ctx_secret_q[req_i.ctx];
  assign wide_o       = (ctx_words_q[0] > LongWordsWidth'(HalfWords));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int x = 0; x < Contexts; x++) begin
        ctx_words_q[x]  <= LongWordsWidth'(ChunkWords);
        ctx_secret_q[x] <= 1'b0;
      end
    end else if (scrub_clear_i) begin
      for (int x = 0; x < Contexts; x++) begin
        ctx_words_q[x]  <= LongWordsWidth'(ChunkWords);
        ctx_secret_q[x] <= 1'b0;
      end
    end else if (ctx_write_i) begin
      ctx_words_q[req_i.ctx]  <= clamp_words(req_i.words, req_i.ctx);
      ctx_secret_q[req_i.ctx] <= req_i.secret;
    end else if (mod_write_i) begin
      ctx_secret_q[req_i.ctx] <= ctx_secret_q[req_i.ctx] | req_i.secret;
    end
  end

  // ===========================================================================
  // Modulus buffer
  // ===========================================================================

  chunk_t                 modulus_q     [ModChunks];
  logic   [ModChunks-1:0] req_mod_index;

  always_comb begin
    req_mod_index = '0;
    for (int c = 0; c < ModChunks; c++) begin
      req_mod_index[c] = (c == int'(mod_index(req_i.ctx, req_i.chunk)));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < ModChunks; c++) begin
      if (scrub_clear_i) begin
        modulus_q[c] <= '0;
      end else if (mod_write_i && req_mod_index[c]) begin
        modulus_q[c] <= keep_words(req_i.data, CountWidth'(req_i.chunk), req_words_o);
      end
    end
  end

  assign row_modulus_o   = modulus_q[mod_index(row_ctx_i, row_chunk_i)];
  assign final_modulus_o = modulus_q[mod_index(final_ctx_i, final_chunk_i)];

  // The op is decoded above this unit, and the id and operand feed are read
  // by the lanes.
  logic unused;

  assign unused = ^{req_i.op, req_i.id, req_i.feed_a, req_i.feed_a_secret, req_i.feed_b,
                    req_i.feed_b_secret};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // lengths as clamp_words leaves them
  property lengths_in_range;
    @(posedge clk_i) disable iff (!rst_ni)
      ctx_words_q[0] >= LongWordsWidth'(ChunkWords)
      && ctx_words_q[0] <= LongWordsWidth'(LongMaxWords)
      && ctx_words_q[1] >= LongWordsWidth'(ChunkWords)
      && ctx_words_q[1] <= LongWordsWidth'(HalfWords);
  endproperty

  assert property (lengths_in_range);
`endif

endmodule
