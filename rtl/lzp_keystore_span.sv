// =============================================================================
// lzp_keystore_span.sv : span checks, span read and write streams
// =============================================================================

module lzp_keystore_span
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg = LzpCfg
) (
  input logic clk_i,
  input logic rst_ni,

  // KS_SPAN or KS_SPANW taken by the key store
  input logic                             start_i,
  input logic                             start_write_i,
  input lzp_key_kind_e                    start_kind_i,
  input span_len_t                        start_len_i,
  input logic          [BindingWidth-1:0] start_binding_i,
  input logic                             start_check_binding_i,
  input logic                             flush_i,

  // running job
  input logic  job_active_i,
  input slot_t job_slot_i,

  // slots as the key store sees them in this cycle
  input logic          [Cfg.NumSlots-1:0] slot_valid_i,
  input logic          [Cfg.NumSlots-1:0] slot_owned_i,
  input logic          [Cfg.NumSlots-1:0] slot_writable_i,
  input logic          [Cfg.NumSlots-1:0] slot_zero_i,
  input lzp_key_meta_t                    slot_meta_i    [Cfg.NumSlots],
  input logic                             ring_reset_i,

  output logic                    busy_o,
  output logic [Cfg.NumSlots-1:0] lock_o,
  output logic [Cfg.NumSlots-1:0] claim_o,

  // answer to the sequencer
  output logic      answer_valid_o,
  output logic      answer_error_o,
  output span_len_t answer_len_o,

  // key RAM, granted whenever asked
  output logic          ram_rd_o,
  output logic          ram_wr_o,
  output slot_t         ram_addr_o,
  output operand_t      ram_wr_data_o,
  output lzp_key_meta_t ram_wr_meta_o,
  input  operand_t      ram_rd_data_i,

  // span read words to bnmem
  output logic         rd_valid_o,
  input  logic         rd_ready_i,
  output lzp_ks_word_t rd_word_o,

  // span write words from bnmem
  input  logic         wr_valid_i,
  output logic         wr_ready_o,
  input  lzp_ks_word_t wr_word_i
);

  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam int unsigned LaneWidth = WordWidth;
  localparam int unsigned SlotLanes = OperandWidth / LaneWidth;
  localparam int unsigned WordLanes = BnWordWidth / LaneWidth;
  localparam int unsigned BufferLanes = SlotLanes + WordLanes - 1;
  localparam int unsigned BufferWidth = BufferLanes * LaneWidth;
  localparam int unsigned CountWidth = $clog2(BufferLanes + 1);
  localparam int unsigned MaxSpan = (1 << KeySpanWidth) - 1;
  localparam int unsigned WordCountWidth = $clog2(
      (MaxSpan * SlotLanes + WordLanes - 1) / WordLanes + 1
  );
  localparam int unsigned SlotSumWidth = SlotWidth + 2;

  function automatic logic slot_present(slot_t slot);
    return 32'(slot) < NumSlots;
  endfunction

  typedef logic [BufferWidth-1:0] lane_buffer_t;
  typedef logic [CountWidth-1:0] lane_count_t;
  typedef logic [WordCountWidth-1:0] word_count_t;

  typedef enum logic [2:0] {
    SpIdle   = 3'd0,
    SpCheck  = 3'd1,
    SpStream = 3'd2,
    SpWrite  = 3'd3,
    SpDrain  = 3'd4
  } span_state_e;

  span_state_e                      state_q;
  logic                             write_q;
  lzp_key_kind_e                    kind_q;
  span_len_t                        len_q;
  logic                             len_given_q;
  logic          [BindingWidth-1:0] binding_q;
  logic                             check_binding_q;
  slot_t                            slot_q;
  logic          [    NumSlots-1:0] window_q;
  logic          [    NumSlots-1:0] dead_q;
  logic          [    NumSlots-1:0] claim_q;
  lane_buffer_t                     lane_q;
  lane_count_t                      count_q;
  span_len_t                        next_q;
  word_count_t                      words_left_q;
  logic                             inflight_q;
  logic                             inflight_ok_q;
  logic                             last_seen_q;
  lzp_ks_word_t                     out_q           [2];
  logic          [             1:0] out_count_q;

  // ===========================================================================
  // Check
  // ===========================================================================

  // The span length is taken in the accept cycle, from the request or from
  // the head's span field, so the check cycle starts from a registered L.
  span_len_t                        start_len;

  assign start_len = (start_len_i != '0 || !slot_present(
      job_slot_i
  )) ? start_len_i : slot_meta_i[job_slot_i].span;

  logic                         fits;
  logic          [NumSlots-1:0] window;
  logic          [NumSlots-1:0] conts;
  logic          [NumSlots-1:0] cont_typed;
  lzp_key_meta_t                head;
  logic                         head_ok;
  logic                         read_ok;
  logic                         write_ok;
  logic                         check_ok;

  assign fits = (len_q != '0)
              && (SlotSumWidth'(slot_q) + SlotSumWidth'(len_q) <= SlotSumWidth'(NumSlots));
  assign window = ~({NumSlots{1'b1}} << len_q) << slot_q;
  assign conts = window & ~(NumSlots'(1) << slot_q);
  assign head = slot_present(slot_q) ? slot_meta_i[slot_q] : '0;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      cont_typed[s] = (slot_meta_i[s].kind == KIND_CONT)
                    && (slot_meta_i[s].binding == BindingWidth'(slot_q));
    end
  end

  assign head_ok = (head.kind == kind_q)
                 && (!check_binding_q || head.binding == binding_q)
                 && (!len_given_q || head.span == len_q);

  assign read_ok = fits && head_ok
                 && ((window & ~(slot_valid_i & slot_owned_i & ~slot_zero_i)) == '0)
                 && ((conts & ~cont_typed) == '0);
  assign write_ok = fits && ((window & ~slot_writable_i) == '0);
  assign check_ok = write_q ? write_ok : read_ok;

  // ===========================================================================
  // Read stream
  // ===========================================================================

  // Slots come from the RAM as 9 lanes of 64 bits and leave as words of 4
  // lanes. A slot is read once the buffer holds 3 lanes or fewer after this
  // cycle's word, so it lands below the buffer's 12 lanes with no stall.
  lane_buffer_t merged;
  lane_count_t  merged_count;
  operand_t     incoming;
  logic         rd_final;
  logic         out_pop;
  logic         out_at;
  logic         emit;
  lane_count_t  kept_count;
  logic         rd_issue;
  slot_t        rd_slot;

  assign incoming = inflight_ok_q ? ram_rd_data_i : '0;
  assign rd_final = (next_q == len_q);
  // Two output words decouple the next slot read from the reader's ready.
  assign out_pop  = (out_count_q != '0) && rd_ready_i;
  assign out_at   = (out_count_q == 2'd1) && !out_pop;

  // ===========================================================================
  // Write stream
  // ===========================================================================

  logic  take;
  logic  keep_word;
  logic  input_done;
  logic  wr_slot;
  slot_t wr_addr;
  logic  wr_allowed;

  assign wr_ready_o = (state_q == SpWrite && count_q <= lane_count_t'(SlotLanes - 1) && !last_seen_q)
                    || state_q == SpDrain;
  assign take = wr_valid_i && wr_ready_o;
  assign keep_word = take && state_q == SpWrite && next_q != len_q;
  assign input_done = last_seen_q || (take && wr_word_i.last);

  // shared lane buffer, filled by one of the two streams
  always_comb begin
    merged       = lane_q;
    merged_count = count_q;
    if (state_q == SpStream && inflight_q) begin
      merged       = lane_q | (lane_buffer_t'(incoming) << (count_q * LaneWidth));
      merged_count = count_q + lane_count_t'(SlotLanes);
    end else if (keep_word) begin
      merged       = lane_q | (lane_buffer_t'(wr_word_i.data) << (count_q * LaneWidth));
      merged_count = count_q + lane_count_t'(WordLanes);
    end
  end

  assign emit = state_q == SpStream && out_count_q != 2'd2 && words_left_q != '0
              && (merged_count >= lane_count_t'(WordLanes) || (rd_final && merged_count != '0));
  assign kept_count = !emit ? merged_count
                    : (merged_count > lane_count_t'(WordLanes)) ? merged_count - lane_count_t'(WordLanes)
                    : '0;
  assign rd_issue = state_q == SpStream && !rd_final && kept_count < lane_count_t'(WordLanes);
  assign rd_slot = slot_q + slot_t'(next_q);

  assign wr_slot = state_q == SpWrite && next_q != len_q
                 && (merged_count >= lane_count_t'(SlotLanes) || input_done);
  assign wr_addr = slot_q + slot_t'(next_q);

  // A slot zeroized after the check, or in this edge, is not written. A
  // reset of the job's ring stops the write of every slot still to come.
  assign wr_allowed = !dead_q[wr_addr] && !slot_zero_i[wr_addr] && !ring_reset_i;

  // ===========================================================================
  // State
  // ===========================================================================

  logic answer_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SpIdle;
      write_q         <= 1'b0;
      kind_q          <= KIND_EC;
      len_q           <= '0;
      len_given_q     <= 1'b0;
      binding_q       <= '0;
      check_binding_q <= 1'b0;
      slot_q          <= '0;
      window_q        <= '0;
      dead_q          <= '0;
      claim_q         <= '0;
      lane_q          <= '0;
      count_q         <= '0;
      next_q          <= '0;
      words_left_q    <= '0;
      inflight_q      <= 1'b0;
      inflight_ok_q   <= 1'b0;
      last_seen_q     <= 1'b0;
      out_q           <= '{default: '0};
      out_count_q     <= '0;
    end else if (flush_i) begin
      state_q       <= SpIdle;
      window_q      <= '0;
      dead_q        <= '0;
      lane_q        <= '0;
      count_q       <= '0;
      next_q        <= '0;
      words_left_q  <= '0;
      inflight_q    <= 1'b0;
      inflight_ok_q <= 1'b0;
      last_seen_q   <= 1'b0;
      out_q         <= '{default: '0};
      out_count_q   <= '0;
      if (!job_active_i) begin
        claim_q <= '0;
      end
    end else begin
      if (!job_active_i) begin
        claim_q <= '0;
      end

      unique case (state_q)
        SpIdle: begin
          if (start_i) begin
            state_q         <= SpCheck;
            write_q         <= start_write_i;
            kind_q          <= start_kind_i;
            len_q           <= start_write_i ? start_len_i : start_len;
            len_given_q     <= start_len_i != '0;
            binding_q       <= start_binding_i;
            check_binding_q <= start_check_binding_i;
            slot_q          <= job_slot_i;
          end
        end

        SpCheck: begin
          window_q     <= window;
          dead_q       <= '0;
          lane_q       <= '0;
          count_q      <= '0;
          next_q       <= '0;
          last_seen_q  <= 1'b0;
          words_left_q <= word_count_t'((32'(len_q) * SlotLanes + WordLanes - 1) / WordLanes);
          if (check_ok) begin
            claim_q <= claim_q | window;
            state_q <= write_q ? SpWrite : SpStream;
          end else begin
            state_q <= (write_q && len_q != '0) ? SpDrain : SpIdle;
          end
        end

        SpStream: begin
          inflight_q <= rd_issue;
          if (rd_issue) begin
            inflight_ok_q <= slot_valid_i[rd_slot] && slot_owned_i[rd_slot] && !slot_zero_i[rd_slot];
            next_q <= next_q + 1'b1;
          end
          lane_q  <= emit ? merged >> BnWordWidth : merged;
          count_q <= kept_count;
          if (out_pop) begin
            out_q[0] <= out_q[1];
            out_q[1] <= '0;
          end
          if (emit) begin
            out_q[out_at].data <= merged[BnWordWidth-1:0];
            out_q[out_at].last <= (words_left_q == word_count_t'(1));
            words_left_q <= words_left_q - 1'b1;
          end
          out_count_q <= out_count_q - 2'(out_pop) + 2'(emit);
          if (words_left_q == '0 && (out_count_q == '0 || (out_count_q == 2'd1 && out_pop))) begin
            state_q <= SpIdle;
          end
        end

        SpWrite: begin
          if (take && wr_word_i.last) begin
            last_seen_q <= 1'b1;
          end
          dead_q <= dead_q | (window_q & slot_zero_i) | (ring_reset_i ? window_q : '0);
          if (wr_slot) begin
            lane_q <= merged >> OperandWidth;
            count_q <= (merged_count > lane_count_t'(SlotLanes)) ?
                merged_count - lane_count_t'(SlotLanes) : '0;
            next_q <= next_q + 1'b1;
          end else begin
            lane_q  <= merged;
            count_q <= merged_count;
          end
          if (last_seen_q && next_q == len_q) begin
            state_q <= SpIdle;
            lane_q  <= '0;
            count_q <= '0;
          end
        end

        SpDrain: begin
          if (take && wr_word_i.last) begin
            state_q <= SpIdle;
          end
        end

        default: state_q <= SpIdle;
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // A read span answers at its check, before its words. A written span
  // answers once its last slot is written, a refused one at its check.
  assign answer_now = !flush_i
                    && ((state_q == SpCheck && !(write_q && check_ok))
                        || (state_q == SpWrite && last_seen_q && next_q == len_q));

  assign answer_valid_o = answer_now;
  assign answer_error_o = state_q == SpCheck && !check_ok;
  assign answer_len_o = len_q;

  assign busy_o = state_q != SpIdle;
  // A secure load of a span slot waits for the span's reads or writes.
  assign lock_o = (state_q == SpWrite || state_q == SpStream) ? window_q : '0;
  assign claim_o = claim_q;

  always_comb begin
    ram_rd_o      = 1'b0;
    ram_wr_o      = 1'b0;
    ram_addr_o    = rd_slot;
    ram_wr_data_o = merged[OperandWidth-1:0];
    ram_wr_meta_o = '0;
    if (state_q == SpStream && !flush_i) begin
      ram_rd_o = rd_issue;
    end else if (wr_slot && !flush_i) begin
      ram_wr_o   = wr_allowed;
      ram_addr_o = wr_addr;
      if (next_q == '0) begin
        ram_wr_meta_o.kind    = kind_q;
        ram_wr_meta_o.binding = binding_q;
        ram_wr_meta_o.span    = len_q;
      end else begin
        ram_wr_meta_o.kind    = KIND_CONT;
        ram_wr_meta_o.binding = BindingWidth'(slot_q);
      end
    end
  end

  assign rd_valid_o = out_count_q != '0;
  assign rd_word_o  = out_q[0];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_word_o
  ));
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == SpIdle);
  a_lanes_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merged_count <= lane_count_t'(BufferLanes));
  a_read_lands_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SpStream && inflight_q |-> count_q < lane_count_t'(WordLanes));
  a_one_ram_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ram_rd_o && ram_wr_o));
  a_write_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_wr_o |-> window_q[ram_addr_o]);
  a_read_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_rd_o |-> window_q[ram_addr_o]);
  a_last_ends_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_o && rd_word_o.last |-> words_left_q == '0);
  a_buffer_clear_above_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lane_q >> (count_q * LaneWidth)) == '0);
`endif

endmodule
