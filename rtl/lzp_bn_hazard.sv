// =============================================================================
// lzp_bn_hazard.sv : long instruction against the products in flight
// =============================================================================

module lzp_bn_hazard
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t    Cfg      = LzpCfg,
  parameter int unsigned NumSlots = 4
) (
  // head of the queue
  input lzp_bn_op_e op_i,
  input bn_addr_t   a_i,
  input bn_addr_t   b_i,
  input bn_addr_t   d_i,
  input bn_len_t    words_i,

  // exponent area and table of the head's cursor
  input bn_addr_t area_i,
  input bn_addr_t table_i,

  // products in the feed
  input logic     [NumSlots-1:0] slot_busy_i,
  input bn_addr_t [NumSlots-1:0] slot_a_i,
  input bn_addr_t [NumSlots-1:0] slot_b_i,
  input bn_addr_t [NumSlots-1:0] slot_d_i,
  input bn_len_t  [NumSlots-1:0] slot_a_words_i,
  input bn_len_t  [NumSlots-1:0] slot_b_words_i,
  input bn_len_t  [NumSlots-1:0] slot_d_words_i,

  output logic hazard_o
);

  localparam int unsigned SpanWidth = BnAddrWidth + 1;
  localparam int unsigned ExpWords = 3 * Cfg.BnRegionWords;
  localparam int unsigned TableWords = 32 * Cfg.BnRegionWords;

  typedef logic [SpanWidth-1:0] span_t;

  function automatic logic spans_meet(bn_addr_t x, span_t x_words, bn_addr_t y, span_t y_words);
    return (span_t'(x) < span_t'(y) + y_words) && (span_t'(y) < span_t'(x) + x_words);
  endfunction

  // ===========================================================================
  // Spans
  // ===========================================================================

  logic     key_op;
  logic     key_reads;
  bn_addr_t key_base;
  logic     cursor_op;

  assign key_op    = op_i inside {BN_LGRP, BN_LKEY, BN_LKOUT, BN_LREL};
  assign key_reads = op_i == BN_LKOUT;
  assign key_base  = key_reads ? a_i : d_i;
  assign cursor_op = op_i inside {BN_LWSEL, BN_LMULW, BN_LBIT};

  // The head waits while it would read a product's destination or overwrite
  // a product's operand. A key operation checks its own span of n words only,
  // and BN_LKOUT reads its span, so only a product's destination blocks it.
  always_comb begin
    hazard_o = 1'b0;
    for (int k = 0; k < NumSlots; k++) begin
      if (slot_busy_i[k]) begin
        if (key_op) begin
          if (spans_meet(
                  key_base, span_t'(words_i), slot_d_i[k], span_t'(slot_d_words_i[k])
              ) || (!key_reads && (spans_meet(
                  key_base, span_t'(words_i), slot_a_i[k], span_t'(slot_a_words_i[k])
              ) || spans_meet(
                  key_base, span_t'(words_i), slot_b_i[k], span_t'(slot_b_words_i[k])
              )))) begin
            hazard_o = 1'b1;
          end
        end else if (spans_meet(
                a_i, span_t'(ExpWords), slot_d_i[k], span_t'(slot_d_words_i[k])
            ) || spans_meet(
                b_i, span_t'(ExpWords), slot_d_i[k], span_t'(slot_d_words_i[k])
            ) || spans_meet(
                d_i, span_t'(ExpWords), slot_d_i[k], span_t'(slot_d_words_i[k])
            ) || spans_meet(
                d_i, span_t'(ExpWords), slot_a_i[k], span_t'(slot_a_words_i[k])
            ) || spans_meet(
                d_i, span_t'(ExpWords), slot_b_i[k], span_t'(slot_b_words_i[k])
            )) begin
          hazard_o = 1'b1;
        end
        if (cursor_op && (spans_meet(
                area_i, span_t'(ExpWords), slot_d_i[k], span_t'(slot_d_words_i[k])
            ) || spans_meet(
                table_i, span_t'(TableWords), slot_d_i[k], span_t'(slot_d_words_i[k])
            ))) begin
          hazard_o = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial assert (NumSlots > 0 && TableWords <= Cfg.BnWords);
`endif

endmodule
