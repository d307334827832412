// =============================================================================
// lzp_dma_bn.sv : long operand words between AXI beats and bnmem
// =============================================================================

module lzp_dma_bn
  import lzp_pkg::*;
  import lzp_dma_pkg::*;
#(
  parameter type bn_req_t = lzp_bn_dma_req_t,
  parameter type bn_rsp_t = lzp_bn_dma_rsp_t,
  parameter type span_t   = lzp_bn_span_req_t
) (
  input logic clk_i,
  input logic rst_ni,

  // long load at the head of the load queue
  input  logic      load_valid_i,
  input  dma_cmd_t  load_i,
  output logic      beat_ready_o,
  input  logic      beat_take_i,
  input  dma_beat_t beat_i,
  output logic      load_done_o,
  input  logic      load_retire_i,

  // long store, which waits for the loads before it
  input  logic     loads_idle_i,
  input  logic     store_valid_i,
  input  dma_cmd_t store_i,
  output logic     store_busy_o,
  output logic     store_refused_o,
  output logic     store_done_o,
  output logic     store_error_o,
  input  logic     store_taken_i,

  // write engine
  output logic      write_valid_o,
  input  logic      write_take_i,
  output dma_cmd_t  write_o,
  output logic      wbeat_valid_o,
  output dma_beat_t wbeat_o,
  output dma_strb_t wbeat_strb_o,
  input  logic      wbeat_take_i,

  // bnmem transfer port
  output logic    bn_valid_o,
  input  logic    bn_ready_i,
  output bn_req_t bn_req_o,
  input  logic    bn_rsp_valid_i,
  input  bn_rsp_t bn_rsp_i,

  // tag lookup of the store's area
  output logic  span_valid_o,
  output span_t span_o,
  input  logic  span_rsp_valid_i,
  input  logic  span_secret_i
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned BeatWidthBits = AxiDataWidth;
  localparam int unsigned WindowWidth = 2 * BeatWidthBits;
  localparam int unsigned OutboxWidth = 5 * BeatWidthBits;
  localparam int unsigned CountWidth = WordIndexWidth + 1;

  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [1:0] {
    StoreIdle  = 2'd0,
    StoreCheck = 2'd1,
    StoreSend  = 2'd2,
    StoreDone  = 2'd3
  } store_state_e;

  function automatic bn_word_t reverse_word(bn_word_t value);
    return {<<8{value}};
  endfunction

  // ===========================================================================
  // Load words
  // ===========================================================================

  dma_frame_t                                 load_frame;
  logic       [              WindowWidth-1:0] window_q;
  logic       [WindowWidth+BeatWidthBits-1:0] window_next;
  dma_beats_t                                 absorbed_q;
  logic                                       emit;
  logic                                       emit_blocked;
  logic                                       absorb_zero;
  logic                                       absorb;
  dma_strb_t                                  load_strobes;
  dma_beat_t                                  load_beat;
  dma_word_t                                  emit_index;
  bn_word_t                                   emit_word;
  logic                                       out_valid_q;
  bn_addr_t                                   out_addr_q;
  bn_word_t                                   out_word_q;
  logic                                       out_key_q;
  logic                                       out_fire;

  assign load_frame = frame(load_i.addr[OffsetWidth-1:0], load_i.len, load_i.big);
  assign emit         = absorbed_q >= dma_beats_t'(load_frame.first) &&
                        absorbed_q[0] == load_frame.first[0];
  assign emit_blocked = out_valid_q && emit;
  assign beat_ready_o = absorbed_q < load_i.beats && !emit_blocked;

  // zero beats close a little-endian operand whose top word ends past the burst
  assign absorb_zero  = load_valid_i && absorbed_q >= load_i.beats &&
                        absorbed_q < load_frame.total && !emit_blocked;
  assign absorb = beat_take_i || absorb_zero;
  assign load_done_o = absorbed_q == load_frame.total && !out_valid_q;

  assign load_strobes = beat_strobes(
      load_i.addr[OffsetWidth-1:0], load_i.len[OffsetWidth-1:0], load_i.beats, absorbed_q
  );
  assign load_beat = beat_take_i ? beat_i & byte_mask(load_strobes) : '0;
  assign window_next = {load_beat, window_q};
  assign emit_index = dma_word_t'((absorbed_q - dma_beats_t'(load_frame.first)) >> 1);
  assign emit_word = bn_word_t'(window_next >> {load_frame.shift + 5'd1, 3'b000});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q    <= '0;
      absorbed_q  <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (absorb) begin
        window_q   <= window_next[WindowWidth+BeatWidthBits-1:BeatWidthBits];
        absorbed_q <= absorbed_q + 1'b1;
      end
      if (load_retire_i) begin
        window_q   <= '0;
        absorbed_q <= '0;
      end
      if (out_fire) begin
        out_valid_q <= 1'b0;
      end
      if (absorb && emit) begin
        out_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (absorb && emit) begin
      out_addr_q <= word_addr(load_i.region, load_i.big, emit_index, load_frame.top);
      out_word_q <= load_i.big ? reverse_word(emit_word) : emit_word;
      out_key_q  <= load_i.key;
    end
  end

  // ===========================================================================
  // Store state
  // ===========================================================================

  // One lookup of the area's tags decides the store before the write engine
  // sees it. The lookup waits for an empty load queue, so that it never misses
  // a word that a load issued before the store has still to write.
  store_state_e state_q;
  dma_cmd_t     store_q;
  dma_frame_t   store_frame;
  count_t       asked_q;
  count_t       got_q;
  logic         span_asked_q;
  logic         refused_q;
  logic         sent_q;
  logic         waiting_q;
  logic         store_start;
  logic         span_answer;
  logic         ask;
  logic         ask_fire;
  bn_addr_t     ask_addr;
  logic         send_rsp;
  logic         last_beat;

  assign store_frame = frame(store_q.addr[OffsetWidth-1:0], store_q.len, store_q.big);
  assign store_start = store_valid_i && state_q == StoreIdle;
  assign span_answer = span_rsp_valid_i && state_q == StoreCheck && span_asked_q;
  assign ask_fire    = ask && bn_ready_i;
  assign send_rsp    = bn_rsp_valid_i && state_q == StoreSend;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StoreIdle;
      asked_q      <= '0;
      got_q        <= '0;
      span_asked_q <= 1'b0;
      refused_q    <= 1'b0;
      sent_q       <= 1'b0;
      waiting_q    <= 1'b0;
    end else begin
      if (ask_fire) begin
        asked_q   <= asked_q + 1'b1;
        waiting_q <= 1'b1;
      end
      if (send_rsp) begin
        got_q     <= got_q + 1'b1;
        waiting_q <= 1'b0;
      end
      if (span_valid_o) begin
        span_asked_q <= 1'b1;
      end
      if (write_take_i) begin
        sent_q <= 1'b1;
      end
      unique case (state_q)
        StoreIdle: begin
          if (store_valid_i) begin
            state_q      <= StoreCheck;
            asked_q      <= '0;
            got_q        <= '0;
            span_asked_q <= 1'b0;
            refused_q    <= 1'b0;
            sent_q       <= 1'b0;
            waiting_q    <= 1'b0;
          end
        end
        StoreCheck: begin
          if (span_answer) begin
            state_q   <= span_secret_i ? StoreDone : StoreSend;
            refused_q <= span_secret_i;
          end
        end
        StoreSend: begin
          if (last_beat) begin
            state_q <= StoreDone;
          end
        end
        default: begin
          if (store_taken_i) begin
            state_q <= StoreIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_start) begin
      store_q <= store_i;
    end
  end

  // The area stays on span_o until the answer, whatever the lookup latency.
  assign span_valid_o    = state_q == StoreCheck && !span_asked_q && loads_idle_i;
  assign span_o.addr     = {store_q.region, 3'b000};
  assign span_o.words    = bn_len_t'(store_frame.top) + 1'b1;

  assign store_busy_o    = state_q != StoreIdle;
  assign store_refused_o = span_answer && span_secret_i;
  assign store_done_o    = state_q == StoreDone;
  assign store_error_o   = refused_q;
  assign write_valid_o   = state_q == StoreSend && !sent_q;
  assign write_o         = store_q;

  // ===========================================================================
  // Store beats
  // ===========================================================================

  // Word m of the burst belongs at place first + 2m, where place counts the
  // beats of the outbox from two before the burst. A word is read when the
  // outbox is at most two places short of it, and a place is left only when
  // every word that belongs at or before it has arrived.
  dma_beats_t                   place_q;
  logic       [OutboxWidth-1:0] outbox_q;
  logic       [OutboxWidth-1:0] outbox_next;
  dma_beats_t                   got_place;
  dma_beats_t                   asked_place;
  logic                         placed;
  logic                         advance;
  logic       [            1:0] ahead;
  logic       [            6:0] insert_at;
  bn_word_t                     insert_word;
  bn_word_t                     arrived_word;

  assign got_place = dma_beats_t'(store_frame.first) + dma_beats_t'({got_q, 1'b0});
  assign asked_place = dma_beats_t'(store_frame.first) + dma_beats_t'({asked_q, 1'b0});
  assign placed = got_q > count_t'(store_frame.top) || got_place > place_q;
  assign ahead = 2'(got_place - place_q);
  assign insert_at = {1'b0, ahead, 4'b0000} + 7'(store_frame.shift) + 7'd1;

  // A word tagged after the lookup goes out as zero bytes.
  assign arrived_word = store_q.big ? reverse_word(bn_rsp_i.data) : bn_rsp_i.data;
  assign insert_word = bn_rsp_i.secret ? '0 : arrived_word;

  assign wbeat_valid_o = state_q == StoreSend && placed && place_q >= dma_beats_t'(2) &&
                         place_q < store_q.beats + dma_beats_t'(2);
  assign wbeat_strb_o = beat_strobes(
      store_q.addr[OffsetWidth-1:0],
      store_q.len[OffsetWidth-1:0],
      store_q.beats,
      place_q - dma_beats_t'(2)
  );
  assign wbeat_o = outbox_q[BeatWidthBits-1:0] & byte_mask(wbeat_strb_o);
  assign last_beat = wbeat_take_i && place_q == store_q.beats + dma_beats_t'(1);
  assign advance = state_q == StoreSend && ((placed && place_q < dma_beats_t'(2)) || wbeat_take_i);

  always_comb begin
    outbox_next = outbox_q;
    if (send_rsp) begin
      outbox_next = outbox_next | (OutboxWidth'(insert_word) << {insert_at, 3'b000});
    end
    if (advance) begin
      outbox_next = outbox_next >> BeatWidthBits;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_q  <= '0;
      outbox_q <= '0;
    end else if (store_start) begin
      place_q  <= '0;
      outbox_q <= '0;
    end else begin
      outbox_q <= outbox_next;
      if (advance) begin
        place_q <= place_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // bnmem port
  // ===========================================================================

  // load words go first, so a store read never holds up the R channel
  always_comb begin
    ask      = 1'b0;
    ask_addr = word_addr(store_q.region, store_q.big, dma_word_t'(asked_q), store_frame.top);
    if (!out_valid_q && asked_q <= count_t'(store_frame.top) && state_q == StoreSend) begin
      ask = !waiting_q && asked_place <= place_q + dma_beats_t'(2);
    end
  end

  assign out_fire        = out_valid_q && bn_ready_i;
  assign bn_valid_o      = out_valid_q || ask;
  assign bn_req_o.write  = out_valid_q;
  assign bn_req_o.addr   = out_valid_q ? out_addr_q : ask_addr;
  assign bn_req_o.secret = out_valid_q && out_key_q;
  assign bn_req_o.data   = out_word_q;

  // the write engine takes the shape of the store, the total is for loads
  logic unused_fields;
  assign unused_fields = ^{store_frame.total, load_i.split, load_i.first_beats, load_i.bn, store_q.key};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_key_only_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bn_valid_o && bn_req_o.secret |-> bn_req_o.write);
  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take_i |-> load_valid_i);
  a_store_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_valid_i |-> state_q == StoreIdle);
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bn_rsp_valid_i |-> state_q == StoreSend && waiting_q);
  a_span_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    span_rsp_valid_i |-> state_q == StoreCheck && span_asked_q);
  a_span_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) span_valid_o |=> !span_valid_o);
  a_span_after_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) span_valid_o |-> !out_valid_q);
  a_word_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_rsp |-> got_place >= place_q);
  a_outbox_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_rsp |-> got_place <= place_q + 2);
  a_wbeat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wbeat_valid_o && !wbeat_take_i |=> wbeat_valid_o && $stable(
      wbeat_o
  ));
`endif

endmodule
