// =============================================================================
// lzp_gfpmul_long_final.sv : final pass and result chunks of the long mode
// =============================================================================

module lzp_gfpmul_long_final
  import lzp_pkg::*;
  import lzp_gfpmul_long_pkg::*;
#(
  parameter lzp_cfg_t Cfg    = LzpCfg,
  parameter type      rsp_t  = lzp_lm_rsp_t,
  parameter type      lane_t = lm_lane_t
) (
  input logic clk_i,
  input logic rst_ni,

  input lane_t [NumLanes-1:0] lane_i,

  // pass started on a queued lane, and the pass of a lane ended
  output logic     start_o,
  output lane_id_t pick_o,
  output logic     done_o,
  output lane_id_t lane_o,
  output logic     busy_o,

  // accumulator chunk
  output logic                      read_bank_o,
  output logic                      read_ctx_o,
  output logic [    CountWidth-1:0] read_chunk_o,
  input  logic [LongChunkWidth-1:0] read_value_i,
  input  logic [LongChunkWidth-1:0] read_carry_i,

  // modulus chunk
  output logic                        mod_ctx_o,
  output logic [LongChunkIdWidth-1:0] mod_chunk_o,
  input  logic [  LongChunkWidth-1:0] mod_data_i,

  // result chunk, the fetch fields left at zero
  output logic rsp_valid_o,
  output rsp_t rsp_o
);

  localparam int unsigned Word = Cfg.WordWidth;
  localparam int unsigned ChunkWidth = LongChunkWidth;

  typedef logic [ChunkWidth-1:0] chunk_t;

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
  int                        final_chunk;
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

  always_comb begin
    final_start = 1'b0;
    final_pick  = '0;
    for (int l = NumLanes - 1; l >= 0; l--) begin
      if (lane_i[l].queued) begin
        final_start = !final_busy_q;
        final_pick  = lane_id_t'(l);
      end
    end
  end

  // chunk of the pass, and where its plain half lies
  assign final_lane = lane_i[final_lane_q];

  always_comb begin
    final_sign_chunk = CountWidth'(int'(final_lane.words) / ChunkWords);
    final_sign_end = !final_output_q && (final_chunk_q == final_sign_chunk);
    final_last       = final_lane.plain ? CountWidth'(2 * final_lane.chunks - 1)
                                        : CountWidth'(final_lane.chunks - 1);
    final_done = final_busy_q && final_output_q && (final_chunk_q == final_last);
    final_proceed = final_output_q || final_lane.summed || (final_chunk_q < final_lane.sign_ready);

    final_chunk = int'(final_chunk_q);
    final_bank = final_lane_q[0];
    if (final_lane.plain) begin
      if (final_chunk_q < final_lane.chunks) begin
        final_bank = !final_lane_q[0];
      end else begin
        final_chunk = final_chunk - int'(final_lane.chunks);
      end
    end
  end

  assign read_bank_o  = final_bank;
  assign read_ctx_o   = final_lane_q[1];
  assign read_chunk_o = CountWidth'(final_chunk);
  assign mod_ctx_o    = final_lane_q[1];
  assign mod_chunk_o  = LongChunkIdWidth'(final_chunk_q);

  assign final_v   = read_value_i;
  assign final_kin = read_carry_i;

  always_comb begin
    int words;
    int top;
    chunk_t not_m;
    chunk_t d_sum;
    chunk_t d_majority;

    words = int'(final_lane.words);
    for (int k = 0; k < ChunkWords; k++) begin
      if (final_chunk_q < final_lane.chunks) begin
        final_m[k*Word+:Word] = mod_data_i[k*Word+:Word];
      end else begin
        final_m[k*Word+:Word] = '0;
      end
      not_m[k*Word+:Word] = (final_chunk * ChunkWords + k <= words) ? ~final_m[k*Word+:Word] : '0;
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
      final_output_q  <= lane_i[final_pick].plain;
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

  assign start_o = final_start;
  assign pick_o  = final_pick;
  assign done_o  = final_done;
  assign lane_o  = final_lane_q;
  assign busy_o  = final_busy_q;

  // ===========================================================================
  // Result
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

  always_comb begin
    rsp_o        = '0;
    rsp_o.id     = result_id_q;
    rsp_o.ctx    = result_ctx_q;
    rsp_o.chunk  = result_chunk_q;
    rsp_o.last   = result_last_q;
    rsp_o.secret = result_secret_q;
    rsp_o.data   = result_data_q;
  end

  // The pass reads only the fields of the lane that give its length, tag
  // and progress.
  logic unused;

  assign unused = ^{final_lane};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // no result chunk leaves before the last row of its product is summed
  property result_after_sum;
    @(posedge clk_i) disable iff (!rst_ni) final_busy_q && final_output_q |-> final_lane.summed;
  endproperty

  assert property (result_after_sum);
`endif

endmodule
