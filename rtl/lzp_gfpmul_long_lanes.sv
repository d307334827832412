// =============================================================================
// lzp_gfpmul_long_lanes.sv : product lanes, row select and operand fetch
// =============================================================================

module lzp_gfpmul_long_lanes
  import lzp_pkg::*;
  import lzp_gfpmul_long_pkg::*;
#(
  parameter lzp_cfg_t Cfg    = LzpCfg,
  parameter type      req_t  = lzp_lm_req_t,
  parameter type      lane_t = lm_lane_t,
  parameter type      row_t  = lm_row_t
) (
  input logic clk_i,
  input logic rst_ni,

  // product taken into a lane, with its context's length and tag
  input logic                          take_i,
  input logic                          take_plain_i,
  input lane_id_t                      take_lane_i,
  input req_t                          req_i,
  input logic     [LongWordsWidth-1:0] ctx_words_i,
  input logic                          ctx_secret_i,

  output lane_t [NumLanes-1:0] lane_o,

  // final pass
  input logic     final_start_i,
  input lane_id_t final_pick_i,
  input logic     final_done_i,
  input lane_id_t final_lane_i,

  // operand fetches of the row just selected
  output logic                        fetch_a_o,
  output logic                        fetch_b_o,
  output logic [     LongIdWidth-1:0] fetch_id_o,
  output logic                        fetch_ctx_o,
  output logic [ LongWordIdWidth-1:0] fetch_a_word_o,
  output logic [LongChunkIdWidth-1:0] fetch_b_chunk_o,

  // modulus chunk of a reduction row
  output logic                        mod_ctx_o,
  output logic [LongChunkIdWidth-1:0] mod_chunk_o,
  input  logic [  LongChunkWidth-1:0] mod_data_i,

  // latest q of each lane
  input logic [NumLanes-1:0][Cfg.WordWidth-1:0] q_next_i,

  // one 64 x 256 row into the shared multipliers
  output logic                      issue_valid_o,
  output logic [ Cfg.WordWidth-1:0] issue_x_o,
  output logic [LongChunkWidth-1:0] issue_y_o,

  // the same row leaving the multipliers
  output row_t update_row_o
);

  localparam int unsigned Word = Cfg.WordWidth;
  localparam int unsigned Stages = LongFeedLatency + 2;
  localparam int unsigned FeedStage = LongFeedLatency;
  localparam int unsigned IssueStage = LongFeedLatency + 1;

  // The q of a window reaches its first reduction row five cycles after the
  // row that resolves it (two multiplier stages, accumulate, two of n0inv * t).
  localparam int unsigned QuotientWait = 4;

  typedef logic [Word-1:0] word_t;
  typedef logic [LongChunkWidth-1:0] chunk_t;

  function automatic logic [CountWidth-1:0] chunks_of(logic [LongWordsWidth-1:0] words);
    return CountWidth'((words + LongWordsWidth'(ChunkWords - 1)) >> 2);
  endfunction

  lane_t [NumLanes-1:0] lane_q;
  lane_t [NumLanes-1:0] lane_d;

  assign lane_o = lane_q;

  // ===========================================================================
  // Row select
  // ===========================================================================

  // Rows are chosen four cycles ahead of the multiplier, so the fetched
  // operands arrive in time. The oldest product with a row ready goes first,
  // and younger ones fill the cycles it spends waiting on its quotient. A
  // product in its first word goes ahead of older ones, so that its first
  // quotient is ready when the product before it has issued its last row.
  row_t                    lane_row     [NumLanes];
  logic     [NumLanes-1:0] eligible;
  logic     [NumLanes-1:0] starting;
  logic     [NumLanes-1:0] older_q      [NumLanes];
  lane_id_t                winner;
  logic                    any_eligible;
  row_t                    select_row;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      row_t row;
      row = '0;
      row.lane = lane_id_t'(l);
      row.window = lane_q[l].window;
      if (lane_q[l].plain) begin
        row.low = 1'b1;
        row.chunk = lane_q[l].step;
        row.fetch_a = (lane_q[l].step == '0) && (lane_q[l].window < lane_q[l].words);
        row.last    = (lane_q[l].window == lane_q[l].windows)
                    && (lane_q[l].step == lane_q[l].chunks - CountWidth'(1));
      end else begin
        row.reduce = !lane_q[l].step[0];
        row.low = row.reduce;
        row.chunk = CountWidth'(lane_q[l].step >> 1);
        row.fetch_a = !row.reduce && (row.chunk == '0);
        row.last    = row.reduce && (lane_q[l].window == lane_q[l].windows)
                    && (row.chunk == lane_q[l].chunks - CountWidth'(1));
      end
      row.valid = lane_q[l].busy && !lane_q[l].issued
               && !(row.reduce && row.chunk == '0 && lane_q[l].quotient_wait != '0);
      lane_row[l] = row;
      eligible[l] = row.valid;
      starting[l] = lane_q[l].window == '0;
    end

    winner = '0;
    any_eligible = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      logic beaten;
      beaten = 1'b0;
      for (int m = 0; m < NumLanes; m++) begin
        beaten = beaten | (eligible[m] && (starting[m] && !starting[l]
                                          || starting[m] == starting[l] && older_q[m][l]));
      end
      if (eligible[l] && !beaten) begin
        winner = lane_id_t'(l);
        any_eligible = 1'b1;
      end
    end
    select_row = any_eligible ? lane_row[winner] : '0;
  end

  // order of acceptance, older_q[l][m] set when lane l came before lane m
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NumLanes; l++) begin
        older_q[l] <= '0;
      end
    end else if (take_i) begin
      for (int l = 0; l < NumLanes; l++) begin
        if (take_lane_i == lane_id_t'(l)) begin
          older_q[l] <= '0;
        end else begin
          older_q[l][take_lane_i] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Row stages
  // ===========================================================================

  row_t   stage_q     [  Stages];
  row_t   feed_row;
  row_t   issue_row;
  row_t   mul_row_q;
  row_t   update_row;
  chunk_t feed_b_q;
  chunk_t mod_chunk_q;
  word_t  a_q         [NumLanes];
  word_t  q_cur_q     [NumLanes];

  assign feed_row     = stage_q[FeedStage];
  assign issue_row    = stage_q[IssueStage];
  assign update_row_o = update_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < Stages; d++) begin
        stage_q[d] <= '0;
      end
      mul_row_q  <= '0;
      update_row <= '0;
    end else begin
      stage_q[0] <= select_row;
      for (int d = 1; d < Stages; d++) begin
        stage_q[d] <= stage_q[d-1];
      end
      mul_row_q  <= issue_row;
      update_row <= mul_row_q;
    end
  end

  // operands of the issue cycle
  assign mod_ctx_o   = feed_row.lane[1];
  assign mod_chunk_o = LongChunkIdWidth'(feed_row.chunk);

  always_ff @(posedge clk_i) begin
    if (feed_row.valid && !feed_row.reduce) begin
      feed_b_q <= keep_words(req_i.feed_b, feed_row.chunk, lane_q[feed_row.lane].words);
      if (feed_row.chunk == '0) begin
        a_q[feed_row.lane] <= feed_row.fetch_a ? req_i.feed_a : '0;
      end
    end
    if (feed_row.valid && feed_row.reduce) begin
      mod_chunk_q <= mod_data_i;
    end
    if (issue_row.valid && issue_row.reduce && issue_row.chunk == '0) begin
      q_cur_q[issue_row.lane] <= q_next_i[issue_row.lane];
    end
  end

  assign issue_valid_o = issue_row.valid;
  assign issue_y_o     = issue_row.reduce ? mod_chunk_q : feed_b_q;

  always_comb begin
    if (!issue_row.reduce) begin
      issue_x_o = a_q[issue_row.lane];
    end else if (issue_row.chunk == '0) begin
      issue_x_o = q_next_i[issue_row.lane];
    end else begin
      issue_x_o = q_cur_q[issue_row.lane];
    end
  end

  // fetches of the row just selected
  assign fetch_a_o       = stage_q[0].valid && stage_q[0].fetch_a;
  assign fetch_b_o       = stage_q[0].valid && !stage_q[0].reduce;
  assign fetch_id_o      = lane_q[stage_q[0].lane].id;
  assign fetch_ctx_o     = stage_q[0].lane[1];
  assign fetch_a_word_o  = LongWordIdWidth'(stage_q[0].window);
  assign fetch_b_chunk_o = LongChunkIdWidth'(stage_q[0].chunk);

  // ===========================================================================
  // Lane state
  // ===========================================================================

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      lane_d[l] = lane_q[l];

      if (lane_q[l].quotient_wait != '0) begin
        lane_d[l].quotient_wait = lane_q[l].quotient_wait - WaitWidth'(1);
      end

      // advance past the selected row
      if (any_eligible && winner == lane_id_t'(l)) begin
        if (lane_q[l].plain) begin
          if (lane_row[l].last) begin
            lane_d[l].issued = 1'b1;
          end else if (lane_q[l].step == StepWidth'(lane_q[l].chunks - CountWidth'(1))) begin
            lane_d[l].step   = '0;
            lane_d[l].window = lane_q[l].window + WindowWidth'(1);
          end else begin
            lane_d[l].step = lane_q[l].step + StepWidth'(1);
          end
        end else begin
          if (lane_row[l].fetch_a) begin
            lane_d[l].quotient_wait = WaitWidth'(QuotientWait);
          end
          if (lane_row[l].last) begin
            lane_d[l].issued = 1'b1;
          end else if (lane_q[l].window == '0) begin
            if (lane_q[l].step == StepWidth'(2 * lane_q[l].chunks - 1)) begin
              lane_d[l].step   = '0;
              lane_d[l].window = WindowWidth'(1);
            end else begin
              lane_d[l].step = lane_q[l].step + StepWidth'(2);
            end
          end else if (lane_q[l].window == lane_q[l].windows) begin
            lane_d[l].step = lane_q[l].step + StepWidth'(2);
          end else if (lane_q[l].step == StepWidth'(2 * lane_q[l].chunks - 1)) begin
            lane_d[l].step   = '0;
            lane_d[l].window = lane_q[l].window + WindowWidth'(1);
          end else begin
            lane_d[l].step = lane_q[l].step + StepWidth'(1);
          end
        end
      end

      // operand tags as the fetched words arrive
      if (feed_row.valid && !feed_row.reduce && feed_row.lane == lane_id_t'(l)) begin
        lane_d[l].secret = lane_d[l].secret | req_i.feed_b_secret
                         | (feed_row.fetch_a & req_i.feed_a_secret);
      end

      // A Montgomery result joins the final pass when the rows of its last word
      // start, and the sign pass follows those rows chunk by chunk.
      if (update_row.valid && update_row.lane == lane_id_t'(l)) begin
        if (update_row.last) begin
          lane_d[l].summed = 1'b1;
          lane_d[l].queued = lane_d[l].queued | lane_q[l].plain;
        end
        if (update_row.reduce && update_row.window == lane_q[l].windows) begin
          lane_d[l].sign_ready = update_row.chunk;
        end
      end
      if (any_eligible && winner == lane_id_t'(l) && !lane_q[l].plain
          && lane_q[l].window == lane_q[l].windows && lane_q[l].step == '0) begin
        lane_d[l].queued = 1'b1;
      end
      if (final_start_i && final_pick_i == lane_id_t'(l)) begin
        lane_d[l].queued = 1'b0;
      end
      if (final_done_i && final_lane_i == lane_id_t'(l)) begin
        lane_d[l].busy = 1'b0;
      end

      if (take_i && take_lane_i == lane_id_t'(l)) begin
        lane_d[l] = '0;
        lane_d[l].busy = 1'b1;
        lane_d[l].plain = take_plain_i;
        lane_d[l].id = req_i.id;
        lane_d[l].secret = req_i.secret | ctx_secret_i;
        lane_d[l].words = ctx_words_i;
        lane_d[l].chunks = chunks_of(ctx_words_i);
        lane_d[l].windows = take_plain_i ? WindowWidth'(4 * chunks_of(ctx_words_i) - 1) :
            ctx_words_i;
        lane_d[l].step = take_plain_i ? '0 : StepWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NumLanes; l++) begin
        lane_q[l] <= '0;
      end
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        lane_q[l] <= lane_d[l];
      end
    end
  end

  // Row fields that a stage does not read ride along to the next one, and the
  // command fields of the contexts are read by their own sections.
  logic unused;

  assign unused = ^{feed_row.low, feed_row.window, feed_row.last, req_i.op, req_i.ctx, req_i.words,
                    req_i.chunk, req_i.data};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // a lane is freed only after the last of its rows has left the multipliers
  property feed_row_owned;
    @(posedge clk_i) disable iff (!rst_ni) feed_row.valid |-> lane_q[feed_row.lane].busy;
  endproperty

  property update_row_owned;
    @(posedge clk_i) disable iff (!rst_ni) update_row.valid |-> lane_q[update_row.lane].busy;
  endproperty

  assert property (feed_row_owned);
  assert property (update_row_owned);
`endif

endmodule
