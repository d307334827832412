// =============================================================================
// tb_gfpmul_long.sv : flat-port wrapper of the long mode of lzp_gfpmul
// =============================================================================

module tb_gfpmul_long
  import lzp_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic                        req_valid_i,
  output logic                        req_ready_o,
  input  logic [                 1:0] req_op_i,
  input  logic                        req_ctx_i,
  input  logic [     LongIdWidth-1:0] req_id_i,
  input  logic [  LongWordsWidth-1:0] req_words_i,
  input  logic [LongChunkIdWidth-1:0] req_chunk_i,
  input  logic                        req_secret_i,
  input  logic [  LongChunkWidth-1:0] req_data_i,

  input logic [     WordWidth-1:0] feed_a_i,
  input logic                      feed_a_secret_i,
  input logic [LongChunkWidth-1:0] feed_b_i,
  input logic                      feed_b_secret_i,

  output logic                        fetch_a_o,
  output logic                        fetch_b_o,
  output logic [     LongIdWidth-1:0] fetch_id_o,
  output logic                        fetch_ctx_o,
  output logic [ LongWordIdWidth-1:0] fetch_a_word_o,
  output logic [LongChunkIdWidth-1:0] fetch_b_chunk_o,

  output logic                        rsp_valid_o,
  output logic [     LongIdWidth-1:0] rsp_id_o,
  output logic                        rsp_ctx_o,
  output logic [LongChunkIdWidth-1:0] rsp_chunk_o,
  output logic                        rsp_last_o,
  output logic                        rsp_secret_o,
  output logic [  LongChunkWidth-1:0] rsp_data_o,

  // scrub, and whether it left the long mode clear
  input  logic scrub_i,
  output logic scrub_busy_o,
  output logic scrubbed_o,

  // short-mode port, held idle
  output logic short_ready_o,
  output logic short_rsp_valid_o
);

  lzp_curve_t curve;
  lzp_dp_req_t short_req;
  lzp_dp_rsp_t short_rsp;
  lzp_lm_req_t req;
  lzp_lm_rsp_t rsp;

  logic [LatencyWidth-1:0] lat_p;
  logic [LatencyWidth-1:0] lat_n;

  always_comb begin
    curve             = '0;
    short_req         = '0;

    req               = '0;
    req.op            = lzp_lm_op_e'(req_op_i);
    req.ctx           = req_ctx_i;
    req.id            = req_id_i;
    req.words         = req_words_i;
    req.chunk         = req_chunk_i;
    req.secret        = req_secret_i;
    req.data          = req_data_i;
    req.feed_a        = feed_a_i;
    req.feed_a_secret = feed_a_secret_i;
    req.feed_b        = feed_b_i;
    req.feed_b_secret = feed_b_secret_i;
  end

  lzp_gfpmul u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .curve_i         (curve),
    .req_valid_i     (1'b0),
    .req_ready_o     (short_ready_o),
    .req_i           (short_req),
    .rsp_valid_o     (short_rsp_valid_o),
    .rsp_o           (short_rsp),
    .lat_p_o         (lat_p),
    .lat_n_o         (lat_n),
    .long_req_valid_i(req_valid_i),
    .long_req_ready_o(req_ready_o),
    .long_req_i      (req),
    .long_rsp_valid_o (rsp_valid_o),
    .long_rsp_o       (rsp),
    .long_scrub_i     (scrub_i),
    .long_scrub_busy_o(scrub_busy_o)
  );

  // every context, modulus and accumulator word reads zero
  always_comb begin
    scrubbed_o = 1'b1;
    for (int x = 0; x < 2; x++) begin
      if (u_dut.u_long.u_digit.ctx_n0inv_q[x] != '0) scrubbed_o = 1'b0;
      if (u_dut.u_long.u_context.ctx_secret_q[x]) scrubbed_o = 1'b0;
    end
    for (int c = 0; c < LongMaxWords * WordWidth / LongChunkWidth; c++) begin
      if (u_dut.u_long.u_context.modulus_q[c] != '0) scrubbed_o = 1'b0;
    end
    for (int b = 0; b < 2; b++) begin
      for (int g = 0; g < LongMaxWords + 2 * LongChunkWidth / WordWidth; g++) begin
        if (u_dut.u_long.u_acc.v_q[b][g] != '0) scrubbed_o = 1'b0;
        if (u_dut.u_long.u_acc.kin_q[b][g] != '0) scrubbed_o = 1'b0;
      end
    end
  end

  assign fetch_a_o       = rsp.fetch_a;
  assign fetch_b_o       = rsp.fetch_b;
  assign fetch_id_o      = rsp.fetch_id;
  assign fetch_ctx_o     = rsp.fetch_ctx;
  assign fetch_a_word_o  = rsp.fetch_a_word;
  assign fetch_b_chunk_o = rsp.fetch_b_chunk;
  assign rsp_id_o        = rsp.id;
  assign rsp_ctx_o       = rsp.ctx;
  assign rsp_chunk_o     = rsp.chunk;
  assign rsp_last_o      = rsp.last;
  assign rsp_secret_o    = rsp.secret;
  assign rsp_data_o      = rsp.data;

  logic unused;

  assign unused = ^{short_rsp, lat_p, lat_n};

endmodule
