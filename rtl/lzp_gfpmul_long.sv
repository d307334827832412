// =============================================================================
// lzp_gfpmul_long.sv : long Montgomery and plain products
// =============================================================================

module lzp_gfpmul_long
  import lzp_pkg::*;
  import lzp_gfpmul_long_pkg::*;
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

  localparam int unsigned Word = Cfg.WordWidth;

  typedef logic [Word-1:0] word_t;
  typedef logic [LongChunkWidth-1:0] chunk_t;

  // ===========================================================================
  // Commands
  // ===========================================================================

  lm_lane_t [NumLanes-1:0] lane_q;
  logic     [         1:0] ctx_free;
  logic                    take_bank;
  lane_id_t                take_lane;

  logic                    accept;
  logic                    accept_ctx;
  logic                    accept_mod;
  logic                    accept_mul;
  logic                    accept_plain;
  logic                    take;

  always_comb begin
    for (int x = 0; x < 2; x++) begin
      ctx_free[x] = !lane_q[2*x].busy && !lane_q[2*x+1].busy;
    end
    take_bank = lane_q[{req_i.ctx, 1'b0}].busy;
    take_lane = {req_i.ctx, (req_i.op == LM_MUL) && take_bank};

    case (req_i.op)
      LM_MUL:
      req_ready_o = short_idle_i
                 && !(lane_q[{req_i.ctx, 1'b0}].busy && lane_q[{req_i.ctx, 1'b0}].plain)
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
  assign take         = accept_mul || accept_plain;

  always_comb begin
    busy_o = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      busy_o = busy_o | lane_q[l].busy;
    end
  end

  // ===========================================================================
  // Contexts and modulus buffer
  // ===========================================================================

  logic   [  LongWordsWidth-1:0] req_words;
  logic                          req_secret;
  logic                          wide;
  logic                          scrub_clear;
  logic                          row_mod_ctx;
  logic   [LongChunkIdWidth-1:0] row_mod_chunk;
  chunk_t                        row_modulus;
  logic                          final_mod_ctx;
  logic   [LongChunkIdWidth-1:0] final_mod_chunk;
  chunk_t                        final_modulus;

  lzp_gfpmul_long_context #(
    .Cfg  (Cfg),
    .req_t(req_t)
  ) u_context (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ctx_write_i    (accept_ctx),
    .mod_write_i    (accept_mod),
    .req_i          (req_i),
    .scrub_clear_i  (scrub_clear),
    .req_words_o    (req_words),
    .req_secret_o   (req_secret),
    .wide_o         (wide),
    .row_ctx_i      (row_mod_ctx),
    .row_chunk_i    (row_mod_chunk),
    .row_modulus_o  (row_modulus),
    .final_ctx_i    (final_mod_ctx),
    .final_chunk_i  (final_mod_chunk),
    .final_modulus_o(final_modulus)
  );

  // ===========================================================================
  // Lanes and rows
  // ===========================================================================

  logic                            fetch_a;
  logic                            fetch_b;
  logic     [     LongIdWidth-1:0] fetch_id;
  logic                            fetch_ctx;
  logic     [ LongWordIdWidth-1:0] fetch_a_word;
  logic     [LongChunkIdWidth-1:0] fetch_b_chunk;
  word_t    [        NumLanes-1:0] q_next;
  lm_row_t                         update_row;
  logic                            final_start;
  lane_id_t                        final_pick;
  logic                            final_done;
  lane_id_t                        final_lane;

  lzp_gfpmul_long_lanes #(
    .Cfg   (Cfg),
    .req_t (req_t),
    .lane_t(lm_lane_t),
    .row_t (lm_row_t)
  ) u_lanes (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .take_i         (take),
    .take_plain_i   (accept_plain),
    .take_lane_i    (take_lane),
    .req_i          (req_i),
    .ctx_words_i    (req_words),
    .ctx_secret_i   (req_secret),
    .lane_o         (lane_q),
    .final_start_i  (final_start),
    .final_pick_i   (final_pick),
    .final_done_i   (final_done),
    .final_lane_i   (final_lane),
    .fetch_a_o      (fetch_a),
    .fetch_b_o      (fetch_b),
    .fetch_id_o     (fetch_id),
    .fetch_ctx_o    (fetch_ctx),
    .fetch_a_word_o (fetch_a_word),
    .fetch_b_chunk_o(fetch_b_chunk),
    .mod_ctx_o      (row_mod_ctx),
    .mod_chunk_o    (row_mod_chunk),
    .mod_data_i     (row_modulus),
    .q_next_i       (q_next),
    .issue_valid_o  (issue_valid_o),
    .issue_x_o      (issue_x_o),
    .issue_y_o      (issue_y_o),
    .update_row_o   (update_row)
  );

  // ===========================================================================
  // Accumulators
  // ===========================================================================

  word_t                   digit_word;
  logic                    read_bank;
  logic                    read_ctx;
  logic   [CountWidth-1:0] read_chunk;
  chunk_t                  read_value;
  chunk_t                  read_carry;

  lzp_gfpmul_long_acc #(
    .Cfg  (Cfg),
    .row_t(lm_row_t)
  ) u_acc (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (take),
    .clear_both_i (accept_plain),
    .clear_lane_i (take_lane),
    .wide_i       (wide),
    .scrub_clear_i(scrub_clear),
    .update_row_i (update_row),
    .part_sum_i   (part_sum_i),
    .part_carry_i (part_carry_i),
    .digit_word_o (digit_word),
    .read_bank_i  (read_bank),
    .read_ctx_i   (read_ctx),
    .read_chunk_i (read_chunk),
    .read_value_o (read_value),
    .read_carry_o (read_carry)
  );

  // ===========================================================================
  // Quotient digit
  // ===========================================================================

  lzp_gfpmul_long_digit #(
    .Cfg  (Cfg),
    .row_t(lm_row_t)
  ) u_digit (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ctx_write_i  (accept_ctx),
    .ctx_i        (req_i.ctx),
    .n0inv_i      (req_i.data[Word-1:0]),
    .scrub_clear_i(scrub_clear),
    .update_row_i (update_row),
    .update_word_i(digit_word),
    .digit_valid_o(digit_valid_o),
    .digit_o      (digit_o),
    .digit_n0inv_o(digit_n0inv_o),
    .digit_q_i    (digit_q_i),
    .q_next_o     (q_next)
  );

  // ===========================================================================
  // Final pass
  // ===========================================================================

  logic final_busy;
  rsp_t result;

  lzp_gfpmul_long_final #(
    .Cfg   (Cfg),
    .rsp_t (rsp_t),
    .lane_t(lm_lane_t)
  ) u_final (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lane_i      (lane_q),
    .start_o     (final_start),
    .pick_o      (final_pick),
    .done_o      (final_done),
    .lane_o      (final_lane),
    .busy_o      (final_busy),
    .read_bank_o (read_bank),
    .read_ctx_o  (read_ctx),
    .read_chunk_o(read_chunk),
    .read_value_i(read_value),
    .read_carry_i(read_carry),
    .mod_ctx_o   (final_mod_ctx),
    .mod_chunk_o (final_mod_chunk),
    .mod_data_i  (final_modulus),
    .rsp_valid_o (rsp_valid_o),
    .rsp_o       (result)
  );

  // ===========================================================================
  // Response
  // ===========================================================================

  always_comb begin
    rsp_o               = result;
    rsp_o.fetch_a       = fetch_a;
    rsp_o.fetch_b       = fetch_b;
    rsp_o.fetch_id      = fetch_id;
    rsp_o.fetch_ctx     = fetch_ctx;
    rsp_o.fetch_a_word  = fetch_a_word;
    rsp_o.fetch_b_chunk = fetch_b_chunk;
  end

  // ===========================================================================
  // Scrub
  // ===========================================================================

  // A scrub request waits until no product is left in the long mode, and
  // then clears the contexts, the modulus buffer and both accumulator banks
  // in one cycle.
  logic scrub_pending_q;

  assign scrub_clear  = scrub_pending_q && !busy_o && !final_busy && !rsp_valid_o;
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

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property context_one_fits;
    @(posedge clk_i) disable iff (!rst_ni) accept && req_i.ctx |-> !wide;
  endproperty

  property plain_length;
    @(posedge clk_i) disable iff (!rst_ni) accept_plain |-> req_words <= LongWordsWidth'(HalfWords);
  endproperty

  assert property (context_one_fits);
  assert property (plain_length);

  a_no_request_in_scrub :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_pending_q |-> !accept);
`endif

endmodule
