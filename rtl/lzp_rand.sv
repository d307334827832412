// =============================================================================
// lzp_rand.sv : entropy port, nonce draws and scalar blinding
// =============================================================================

module lzp_rand
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg   = LzpCfg,
  parameter type      req_t = lzp_dp_req_t,
  parameter type      rsp_t = lzp_dp_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,

  // entropy source
  input  logic                 ent_valid_i,
  input  logic [WordWidth-1:0] ent_data_i,
  output logic                 ent_ready_o,

  input lzp_curve_t        curve_i,
  input logic       [31:0] timeout_i,

  // stop of the running job, and the draw it cancels
  input  logic stop_i,
  output logic cancel_o,

  input  logic req_valid_i,
  output logic req_ready_o,
  input  req_t req_i,

  output logic rsp_valid_o,
  input  logic rsp_ready_i,
  output rsp_t rsp_o,

  // blinded scalar for the sequencer's scalar registers
  output logic            scalar_valid_o,
  output lzp_scalar_rsp_t scalar_o,

  // no entropy word within the timeout
  output logic timeout_o,

  // blinding word into bnmem
  output logic            bn_valid_o,
  input  logic            bn_ready_i,
  output lzp_bn_dma_req_t bn_req_o
);

  localparam int unsigned ChunkWidth = 32;
  localparam int unsigned AddChunks = ScalarWidth / ChunkWidth;
  localparam int unsigned BlindSteps = WordWidth;
  localparam int unsigned StepWidth = $clog2(BlindSteps + 1);
  localparam int unsigned RegionShift = $clog2(Cfg.BnRegionWords);
  localparam int unsigned MaxLongWords = 65;
  localparam int unsigned LongCountWidth = $clog2(MaxLongWords + 1);
  localparam int unsigned LanesPerWord = BnWordWidth / WordWidth;
  localparam int unsigned LaneWidth = $clog2(LanesPerWord);

  typedef enum logic [2:0] {
    StIdle  = 3'd0,
    StDraw  = 3'd1,
    StMul   = 3'd2,
    StAdd   = 3'd3,
    StReply = 3'd4,
    StWrite = 3'd5
  } state_e;

  // acceptance rule of a candidate
  typedef enum logic [1:0] {
    CheckNone    = 2'd0,
    CheckNonzero = 2'd1,
    CheckRange   = 2'd2
  } check_e;

  state_e                         state_q;
  logic      [   UnitOpWidth-1:0] op_q;
  reg_addr_t                      dst_q;
  logic                           sel_q;

  // ===========================================================================
  // Request decode
  // ===========================================================================

  logic                           req_fire;
  logic      [   BitLenWidth-1:0] req_bits;
  logic      [               5:0] req_count;
  check_e                         req_check;
  logic                           req_long;
  logic      [LongCountWidth-1:0] req_long_words;

  assign req_ready_o = (state_q == StIdle) && !rsp_valid_o;
  assign req_fire    = req_valid_i && req_ready_o;

  always_comb begin
    req_bits  = BitLenWidth'(WordWidth);
    req_count = 6'd1;
    req_check = CheckNone;
    case (req_i.op)
      RN_DRAW: begin
        req_bits  = curve_i.n_bits;
        req_count = curve_i.candidates;
        req_check = CheckRange;
      end
      RN_FIELD: begin
        if (curve_i.field == FIELD_BINARY) begin
          req_bits  = curve_i.m;
          req_count = 6'd1;
          req_check = CheckNonzero;
        end else begin
          req_bits  = curve_i.p_bits;
          req_count = curve_i.field_candidates;
          req_check = CheckRange;
        end
      end
      default: ;
    endcase
  end

  // long draw state
  logic                                           long_q;
  logic                                           long_key_q;
  logic                                           long_drop_q;
  bn_region_t                                     region_q;
  logic       [LongCountWidth-1:0]                long_words_q;
  logic       [LongCountWidth-1:0]                long_index_q;
  logic       [  LanesPerWord-2:0][WordWidth-1:0] pack_q;
  logic                                           out_valid_q;
  logic                                           out_key_q;
  bn_addr_t                                       out_addr_q;
  bn_word_t                                       out_q;
  logic                                           long_count_ok;
  logic                                           long_last;
  logic                                           group_end;
  logic                                           group_fire;
  logic       [     LaneWidth-1:0]                lane;
  bn_word_t                                       group_word;

  // RN_LWORD draws one word, RN_LBITS the count in the b operand
  assign req_long = (req_i.op == RN_LWORD) || (req_i.op == RN_LBITS);
  assign req_long_words = (req_i.op == RN_LBITS) ? LongCountWidth'(req_i.b[7:0]) :
                                                   LongCountWidth'(1);

  // ===========================================================================
  // Candidate collection
  // ===========================================================================

  logic     [          5:0] top_bits_q;
  logic     [          5:0] count_q;
  check_e                   check_q;
  logic     [          3:0] words_q;
  operand_t                 bound_q;
  operand_t                 result_q;
  logic     [          3:0] word_q;
  logic     [          5:0] cand_q;
  logic                     found_q;
  logic                     less_q;
  logic                     nonzero_q;

  logic                     ent_fire;
  logic     [WordWidth-1:0] top_mask;
  logic     [WordWidth-1:0] word;
  logic     [WordWidth-1:0] bound_word;
  logic                     word_last;
  logic                     cand_last;
  logic                     less;
  logic                     nonzero;
  logic                     accept;
  logic                     timeout;
  logic                     empty_draw;
  logic                     cancel;

  // A stop cancels a draw in the edge it arrives, so a word offered in that
  // edge is left on the port. A long draw also waits while the word that
  // would end its next 256-bit group finds the group before still unwritten.
  logic                     long_hold;

  assign cancel      = stop_i && (state_q == StDraw);
  assign ent_ready_o = (state_q == StDraw) && !stop_i && !long_hold;
  assign ent_fire    = ent_valid_i && ent_ready_o;

  assign top_mask    = (top_bits_q == '0) ? '1 : ((WordWidth'(1) << top_bits_q) - 1'b1);
  assign word_last   = (word_q == words_q - 1'b1);
  assign cand_last   = (cand_q == count_q - 1'b1);
  assign word        = word_last ? (ent_data_i & top_mask) : ent_data_i;

  always_comb begin
    bound_word = '0;
    for (int w = 0; w < OperandWidth / WordWidth; w++) begin
      if (word_q == 4'(w)) begin
        bound_word = bound_q[w*WordWidth+:WordWidth];
      end
    end
  end

  // compare from the least significant word up, as the words arrive
  assign less    = (word < bound_word) || ((word == bound_word) && less_q);
  assign nonzero = nonzero_q || (word != '0);

  always_comb begin
    case (check_q)
      CheckRange:   accept = nonzero && less;
      CheckNonzero: accept = nonzero;
      default:      accept = 1'b1;
    endcase
  end

  assign empty_draw = (req_bits == '0) || (req_count == '0);

  logic rsp_taken;

  assign rsp_taken = rsp_valid_o && rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_bits_q <= '0;
      count_q    <= '0;
      check_q    <= CheckNone;
      words_q    <= '0;
      word_q     <= '0;
      cand_q     <= '0;
      found_q    <= 1'b0;
      less_q     <= 1'b0;
      nonzero_q  <= 1'b0;
    end else if (req_fire) begin
      top_bits_q <= req_bits[5:0];
      count_q    <= req_count;
      check_q    <= req_check;
      words_q    <= 4'((req_bits + BitLenWidth'(WordWidth - 1)) >> 6);
      word_q     <= '0;
      cand_q     <= '0;
      found_q    <= 1'b0;
      less_q     <= 1'b0;
      nonzero_q  <= 1'b0;
    end else if (cancel) begin
      word_q    <= '0;
      cand_q    <= '0;
      found_q   <= 1'b0;
      less_q    <= 1'b0;
      nonzero_q <= 1'b0;
    end else if (ent_fire && !long_q) begin
      if (word_last) begin
        word_q    <= '0;
        cand_q    <= cand_q + 1'b1;
        found_q   <= found_q || accept;
        less_q    <= 1'b0;
        nonzero_q <= 1'b0;
      end else begin
        word_q    <= word_q + 1'b1;
        less_q    <= less;
        nonzero_q <= nonzero;
      end
    end
  end

  // Every candidate is drawn. Words go to the result only until one is
  // accepted, so the kept value is the first accepted candidate.
  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      bound_q  <= req_i.a;
      result_q <= '0;
    end else if (rsp_taken || cancel) begin
      result_q <= '0;
    end else if (ent_fire && !found_q && !long_q) begin
      result_q[word_q*WordWidth+:WordWidth] <= word;
    end
  end

  // ===========================================================================
  // Entropy timeout
  // ===========================================================================

  logic [31:0] wait_q;
  logic        timeout_q;

  // a limit of 0 disables the timer
  assign timeout = ent_ready_o && !ent_fire && (timeout_i != '0) && (wait_q + 1'b1 >= timeout_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q    <= '0;
      timeout_q <= 1'b0;
    end else begin
      if (req_fire || ent_fire || cancel) begin
        wait_q <= '0;
      end else if (ent_ready_o) begin
        wait_q <= wait_q + 1'b1;
      end
      if (req_fire) begin
        timeout_q <= 1'b0;
      end else if (timeout) begin
        timeout_q <= 1'b1;
      end
    end
  end

  assign timeout_o = timeout_q;

  // ===========================================================================
  // Blinding
  // ===========================================================================

  // k + r*(h*n) by 64 carry-save shift-add steps, then one 32-bit chunk of
  // the carry-propagate add per cycle, so no add is wider than 32 bits.
  scalar_t                 sum_q;
  scalar_t                 carry_q;
  scalar_t                 multiple_q;
  logic    [WordWidth-1:0] multiplier_q;
  logic    [StepWidth-1:0] step_q;
  logic                    chunk_carry_q;

  scalar_t                 addend;
  logic    [ ChunkWidth:0] chunk_sum;

  assign addend = multiplier_q[0] ? multiple_q : '0;
  assign chunk_sum = {1'b0, sum_q[ChunkWidth-1:0]} + {1'b0, carry_q[ChunkWidth-1:0]}
                   + (ChunkWidth + 1)'(chunk_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= '0;
      chunk_carry_q <= 1'b0;
    end else if (state_q == StMul) begin
      step_q        <= (32'(step_q) == BlindSteps - 1) ? '0 : step_q + 1'b1;
      chunk_carry_q <= 1'b0;
    end else if (state_q == StAdd) begin
      step_q        <= step_q + 1'b1;
      chunk_carry_q <= chunk_sum[ChunkWidth];
    end else begin
      step_q        <= '0;
      chunk_carry_q <= 1'b0;
    end
  end

  // The nonce and the blinded scalar are cleared once the response is taken,
  // and the scalar to blind also when its draw is cancelled.
  always_ff @(posedge clk_i) begin
    if (rsp_taken || cancel) begin
      sum_q        <= '0;
      carry_q      <= '0;
      multiplier_q <= '0;
    end else if (req_fire) begin
      sum_q      <= ScalarWidth'(req_i.a);
      carry_q    <= '0;
      multiple_q <= ScalarWidth'(req_i.b);
    end else if (state_q == StDraw && ent_fire) begin
      multiplier_q <= ent_data_i;
    end else if (state_q == StMul) begin
      sum_q        <= sum_q ^ carry_q ^ addend;
      carry_q      <= ((sum_q & carry_q) | (sum_q & addend) | (carry_q & addend)) << 1;
      multiple_q   <= multiple_q << 1;
      multiplier_q <= multiplier_q >> 1;
    end else if (state_q == StAdd) begin
      sum_q   <= {chunk_sum[ChunkWidth-1:0], sum_q[ScalarWidth-1:ChunkWidth]};
      carry_q <= carry_q >> ChunkWidth;
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  logic draw_done;
  logic error_q;
  logic scalar_valid_q;

  assign draw_done = ent_fire && (long_q ? long_last : (word_last && cand_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      error_q        <= 1'b0;
      scalar_valid_q <= 1'b0;
      op_q           <= '0;
      dst_q          <= '0;
      sel_q          <= 1'b0;
    end else begin
      scalar_valid_q <= 1'b0;
      case (state_q)
        StIdle: begin
          if (req_fire) begin
            op_q    <= req_i.op;
            dst_q   <= req_i.dst;
            sel_q   <= req_i.csel[0];
            error_q <= 1'b0;
            if (empty_draw || (req_long && !long_count_ok)) begin
              error_q <= 1'b1;
              state_q <= StReply;
            end else begin
              state_q <= StDraw;
            end
          end
        end
        StDraw: begin
          if (cancel) begin
            error_q <= 1'b0;
            state_q <= StIdle;
          end else if (draw_done) begin
            error_q <= (op_q == RN_DRAW || op_q == RN_FIELD) && !(found_q || accept);
            case (op_q)
              RN_BLIND:           state_q <= StMul;
              RN_LWORD, RN_LBITS: state_q <= StWrite;
              default:            state_q <= StReply;
            endcase
          end else if (timeout) begin
            error_q <= 1'b1;
            state_q <= out_valid_q ? StWrite : StReply;
          end
        end
        StMul: begin
          if (32'(step_q) == BlindSteps - 1) begin
            state_q <= StAdd;
          end
        end
        StAdd: begin
          if (32'(step_q) == AddChunks - 1) begin
            state_q        <= StReply;
            scalar_valid_q <= 1'b1;
          end
        end
        StWrite: begin
          if (!out_valid_q || bn_ready_i) begin
            state_q <= StReply;
          end
        end
        StReply: begin
          if (rsp_ready_i) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================

  logic writes_register;

  assign writes_register = (op_q != RN_BLIND) && !long_q;

  always_comb begin
    rsp_o                  = '0;
    rsp_o.dst              = dst_q;
    rsp_o.wen              = writes_register;
    rsp_o.secret           = (op_q == RN_DRAW);
    rsp_o.flags[FlagError] = error_q;
    if (!error_q && writes_register) begin
      rsp_o.data = result_q;
    end
  end

  assign rsp_valid_o    = (state_q == StReply);
  assign scalar_valid_o = scalar_valid_q;
  assign scalar_o.sel   = sel_q;
  assign scalar_o.value = sum_q;
  assign cancel_o       = cancel;

  // ===========================================================================
  // Long draws into bnmem
  // ===========================================================================

  // Words are gathered four to a 256-bit word of the area and written through
  // one output register, so a group goes out while the next is drawn.
  logic [7:0] req_count_field;

  assign req_count_field = req_i.b[7:0];
  assign long_count_ok   = (req_i.op != RN_LBITS) ||
                           (req_count_field != '0 && req_count_field <= 8'(MaxLongWords));

  assign lane = long_index_q[LaneWidth-1:0];
  assign long_last = (long_index_q == long_words_q - 1'b1);
  assign group_end = long_last || (lane == LaneWidth'(LanesPerWord - 1));
  assign group_fire = ent_fire && long_q && group_end;
  assign long_hold = long_q && group_end && out_valid_q;

  // lanes at and above the new word's are still zero in the pack
  // RN_LBITS may drop bit 63 of its last word, so that a draw of W words
  // gives a value of 64W - 1 bits
  always_comb begin
    group_word = bn_word_t'(pack_q);
    group_word[lane*WordWidth+:WordWidth] = ent_data_i;
    if (long_last && long_drop_q) begin
      group_word[lane*WordWidth+WordWidth-1] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_q       <= 1'b0;
      long_key_q   <= 1'b0;
      long_drop_q  <= 1'b0;
      region_q     <= '0;
      long_words_q <= '0;
      long_index_q <= '0;
      out_valid_q  <= 1'b0;
      out_key_q    <= 1'b0;
      out_addr_q   <= '0;
    end else begin
      if (req_fire) begin
        long_q       <= req_long;
        long_key_q   <= (req_i.op == RN_LBITS);
        long_drop_q  <= (req_i.op == RN_LBITS) && req_i.b[RnDropTopBit];
        region_q     <= req_i.imm[RnLongRegionLsb+:BnRegionWidth];
        long_words_q <= req_long_words;
        long_index_q <= '0;
      end else if (cancel) begin
        long_index_q <= '0;
      end else if (ent_fire && long_q) begin
        long_index_q <= long_index_q + 1'b1;
      end

      // A stop drops a group still waiting for bnmem, so that no word of a
      // stopped draw lands after the job's scrub has passed it.
      if (cancel) begin
        out_valid_q <= 1'b0;
      end else if (group_fire) begin
        out_valid_q <= 1'b1;
        out_key_q <= long_key_q;
        out_addr_q  <= (bn_addr_t'(region_q) << RegionShift) +
                       bn_addr_t'(long_index_q[LongCountWidth-1:LaneWidth]);
      end else if (bn_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // entropy words are cleared once written or dropped
  always_ff @(posedge clk_i) begin
    if (req_fire || cancel) begin
      pack_q <= '0;
    end else if (ent_fire && long_q) begin
      if (group_end) begin
        pack_q <= '0;
      end else begin
        pack_q[lane] <= ent_data_i;
      end
    end
    if (cancel) begin
      out_q <= '0;
    end else if (group_fire) begin
      out_q <= group_word;
    end else if (out_valid_q && bn_ready_i) begin
      out_q <= '0;
    end
  end

  // The RN_LWORD word is written untagged. The first stage has no source of
  // tags, and a tagged r would tag the blinded exponent and so every result
  // of MODEXP with PRIME, whose store would then be refused with FAULT. The
  // words of RN_LBITS become key material and are tagged.
  always_comb begin
    bn_req_o = '0;
    if (out_valid_q) begin
      bn_req_o.write  = 1'b1;
      bn_req_o.addr   = out_addr_q;
      bn_req_o.secret = out_key_q;
      bn_req_o.data   = out_q;
    end
  end

  assign bn_valid_o = out_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));
  a_req_op_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i |-> req_i.op inside {RN_DRAW, RN_FIELD, RN_BLIND, RN_WORD, RN_LWORD, RN_LBITS});
  a_ent_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ent_valid_i && !ent_ready_o |=> ent_valid_i && $stable(
      ent_data_i
  ));
  a_candidates_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StDraw |-> cand_q < count_q && word_q < words_q);

  // A word taken by a blinding draw is followed by BlindSteps cycles in StMul,
  // AddChunks in StAdd and then the scalar. The steps are counted down here,
  // not written as consecutive repetitions, because a repetition moves every
  // assertion of the design to the simulator's slow path.
  localparam int unsigned BlindLeftWidth = $clog2(BlindSteps + AddChunks + 2);

  logic [BlindLeftWidth-1:0] blind_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blind_left_q <= '0;
    end else if (state_q == StDraw && op_q == RN_BLIND && ent_fire) begin
      blind_left_q <= BlindLeftWidth'(BlindSteps + AddChunks + 1);
    end else if (blind_left_q != '0) begin
      blind_left_q <= blind_left_q - 1'b1;
    end
  end

  a_blind_fixed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    blind_left_q != '0
      |-> (32'(blind_left_q) > AddChunks + 1) ? state_q == StMul
        : (32'(blind_left_q) > 1) ? state_q == StAdd : scalar_valid_o);

  a_error_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.flags[FlagError] |-> rsp_o.data == '0);
  a_no_limit_no_timeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    timeout_i == '0 && !timeout_o |=> !timeout_o);
  a_cancel_takes_no_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StDraw && stop_i |-> cancel_o && !ent_ready_o && !timeout);
  a_cancel_only_drawing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_o |-> state_q == StDraw);
  a_cancel_leaves_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cancel_o |=> state_q == StIdle && !rsp_valid_o && !scalar_valid_o && !timeout_o
                 && word_q == '0 && cand_q == '0 && !found_q && !less_q && !nonzero_q
                 && result_q == '0 && sum_q == '0 && carry_q == '0 && multiplier_q == '0
                 && wait_q == '0);
  a_bn_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bn_valid_o && !bn_ready_i && !cancel_o |=> bn_valid_o && $stable(
      bn_req_o
  ));
  a_bn_only_long_draws :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bn_valid_o |-> long_q && bn_req_o.write && bn_req_o.secret == (op_q == RN_LBITS));
  a_blinding_word_at_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bn_valid_o && op_q == RN_LWORD |-> bn_req_o.addr[RegionShift-1:0] == '0);
  a_cancel_drops_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cancel_o |=> !bn_valid_o && long_index_q == '0 && pack_q == '0 && out_q == '0);
  a_reply_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> !out_valid_q);
  a_group_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_fire |-> !out_valid_q || bn_ready_i);
  a_timeout_only_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      timeout_o
  ) |-> $past(
      state_q == StDraw
  ));
`endif

endmodule
