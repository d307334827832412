// =============================================================================
// lzp_bn_key.sv : key words, group constants and tag release
// =============================================================================

module lzp_bn_key
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t    Cfg        = LzpCfg,
  parameter type         word_t     = lzp_ks_word_t,
  parameter int unsigned GroupWidth = 3
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic                        start_i,
  input  lzp_bn_op_e                  op_i,
  input  bn_addr_t                    base_i,
  input  bn_len_t                     words_i,
  input  logic       [GroupWidth-1:0] group_i,
  input  logic       [           1:0] select_i,
  input  logic                        abort_i,
  output logic                        busy_o,
  output logic                        done_o,

  // bnmem, one access a cycle
  output logic [1:0]                      acc_valid_o,
  output logic [1:0]                      acc_write_o,
  output logic [1:0][BnBankAddrWidth-1:0] acc_addr_o,
  output logic [1:0]                      acc_secret_o,
  output logic [1:0][    BnWordWidth-1:0] acc_data_o,
  input  logic [1:0]                      acc_grant_i,
  input  logic [1:0][    BnWordWidth-1:0] rd_data_i,

  // tag clear of one word
  output logic     release_valid_o,
  output bn_addr_t release_addr_o,

  // key stream from the key store
  input  logic  ks_valid_i,
  output logic  ks_ready_o,
  input  word_t ks_word_i,

  // key stream to the key store
  output logic  kout_valid_o,
  input  logic  kout_ready_i,
  output word_t kout_word_o
);

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = PtrWidth + 1;
  localparam int unsigned WordCountWidth = BnLenWidth + 1;

  // group constant selectors, 0 is p
  localparam logic [1:0] SelectPMinus = 2'd1;
  localparam logic [1:0] SelectQ = 2'd2;
  localparam logic [1:0] SelectQMinus = 2'd3;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [WordCountWidth-1:0] index_t;

  // ===========================================================================
  // Operation
  // ===========================================================================

  logic                        active_q;
  lzp_bn_op_e                  op_q;
  bn_addr_t                    base_q;
  index_t                      words_q;
  logic       [GroupWidth-1:0] group_q;
  logic       [           1:0] select_q;
  index_t                      source_q;
  index_t                      sink_q;
  logic                        stream_done_q;
  logic                        read_q;
  logic                        read_bank_q;
  logic                        arrived_q;
  logic                        pushed_q;
  bn_word_t                    previous_q;
  logic                        finish;

  assign finish = active_q && sink_q == words_q && (op_q != BN_LKEY || stream_done_q);

  // ===========================================================================
  // Word buffer
  // ===========================================================================

  bn_word_t buffer_q       [Depth];
  ptr_t     buffer_rd_q;
  ptr_t     buffer_wr_q;
  count_t   buffer_count_q;
  logic     push;
  bn_word_t push_data;
  logic     pop;
  bn_word_t buffer_head;
  logic     buffer_room;
  logic     buffer_credit;

  assign buffer_head   = buffer_q[buffer_rd_q];
  assign buffer_room   = 32'(buffer_count_q) < Depth;
  assign buffer_credit = 32'(buffer_count_q) + 32'(read_q) < Depth;

  // ===========================================================================
  // Group table
  // ===========================================================================

  logic     rom_read;
  bn_word_t rom_word;
  bn_word_t group_word;

  lzp_bn_groups #(
    .GroupWidth(GroupWidth),
    .WordIndexWidth(WordCountWidth)
  ) u_groups (
    .clk_i  (clk_i),
    .rd_en_i(rom_read),
    .group_i(group_q),
    .word_i (source_q),
    .word_o (rom_word)
  );

  // Word j of q = (p-1)/2 takes bit 0 of word j + 1 of p, so each word is
  // formed when the next one arrives. p and q are odd.
  always_comb begin
    rom_read = active_q && op_q == BN_LGRP && source_q <= words_q && buffer_credit;
    if (select_q inside {SelectQ, SelectQMinus}) begin
      group_word = {rom_word[0], previous_q[BnWordWidth-1:1]};
    end else begin
      group_word = previous_q;
    end
    if (select_q inside {SelectPMinus, SelectQMinus} && !pushed_q) begin
      group_word[0] = 1'b0;
    end
  end

  // ===========================================================================
  // Streams and bnmem
  // ===========================================================================

  logic     key_drop;
  logic     key_take;
  logic     key_fill;
  bn_addr_t read_addr;
  bn_addr_t sink_addr;
  logic     read_want;
  logic     read_issue;
  logic     write_want;
  logic     sink_bank;

  always_comb begin
    key_drop = source_q == words_q;
    ks_ready_o = active_q && op_q == BN_LKEY && !stream_done_q && (key_drop || buffer_room)
              && !abort_i;
    key_take = ks_valid_i && ks_ready_o;
    key_fill = active_q && op_q == BN_LKEY && stream_done_q && !key_drop && buffer_room;

    read_addr = base_q + BnAddrWidth'(source_q);
    sink_addr = base_q + BnAddrWidth'(sink_q);
    sink_bank = sink_addr[BnAddrWidth-1];
    read_want = active_q && op_q == BN_LKOUT && source_q != words_q && buffer_credit;
    write_want = active_q && op_q inside {BN_LGRP, BN_LKEY} && buffer_count_q != '0;

    acc_valid_o = '0;
    acc_write_o = '0;
    acc_addr_o = '0;
    acc_secret_o = '0;
    acc_data_o = '0;
    if (write_want) begin
      acc_valid_o[sink_bank]  = 1'b1;
      acc_write_o[sink_bank]  = 1'b1;
      acc_addr_o[sink_bank]   = sink_addr[BnBankAddrWidth-1:0];
      acc_secret_o[sink_bank] = op_q == BN_LKEY;
      acc_data_o[sink_bank]   = buffer_head;
    end else if (read_want) begin
      acc_valid_o[read_addr[BnAddrWidth-1]] = 1'b1;
      acc_addr_o[read_addr[BnAddrWidth-1]]  = read_addr[BnBankAddrWidth-1:0];
    end

    kout_valid_o = active_q && op_q == BN_LKOUT && buffer_count_q != '0 && !abort_i;
    kout_word_o.data = buffer_head;
    kout_word_o.last = sink_q == words_q - index_t'(1);

    release_valid_o = active_q && op_q == BN_LREL && sink_q != words_q;
    release_addr_o = sink_addr;
  end

  // grants of the cycle
  always_comb begin
    read_issue = read_want && acc_grant_i[read_addr[BnAddrWidth-1]];

    push = 1'b0;
    push_data = '0;
    unique case (op_q)
      BN_LGRP: begin
        push      = read_q && arrived_q;
        push_data = group_word;
      end
      BN_LKEY: begin
        push      = (key_take && !key_drop) || key_fill;
        push_data = key_fill ? '0 : ks_word_i.data;
      end
      BN_LKOUT: begin
        push      = read_q;
        push_data = rd_data_i[read_bank_q];
      end
      default: ;
    endcase
    push = push && active_q;

    if (op_q == BN_LKOUT) begin
      pop = kout_valid_o && kout_ready_i;
    end else begin
      pop = write_want && acc_grant_i[sink_bank];
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      op_q           <= BN_LCOPY;
      base_q         <= '0;
      words_q        <= '0;
      group_q        <= '0;
      select_q       <= '0;
      source_q       <= '0;
      sink_q         <= '0;
      stream_done_q  <= 1'b0;
      read_q         <= 1'b0;
      read_bank_q    <= 1'b0;
      arrived_q      <= 1'b0;
      pushed_q       <= 1'b0;
      buffer_rd_q    <= '0;
      buffer_wr_q    <= '0;
      buffer_count_q <= '0;
      done_o         <= 1'b0;
    end else begin
      done_o      <= 1'b0;
      read_q      <= rom_read || read_issue;
      read_bank_q <= read_addr[BnAddrWidth-1];

      // start
      if (start_i && !active_q) begin
        active_q      <= 1'b1;
        op_q          <= op_i;
        base_q        <= base_i;
        words_q       <= index_t'(words_i);
        group_q       <= group_i;
        select_q      <= select_i;
        source_q      <= '0;
        sink_q        <= '0;
        stream_done_q <= 1'b0;
        arrived_q     <= 1'b0;
        pushed_q      <= 1'b0;
      end

      // sources
      if (rom_read || read_issue || key_fill || (key_take && !key_drop)) begin
        source_q <= source_q + index_t'(1);
      end
      if (key_take && ks_word_i.last) begin
        stream_done_q <= 1'b1;
      end
      if (read_q && op_q == BN_LGRP) begin
        arrived_q  <= 1'b1;
        previous_q <= rom_word;
      end

      // buffer
      if (push) begin
        buffer_q[buffer_wr_q] <= push_data;
        buffer_wr_q <= buffer_wr_q + ptr_t'(1);
        pushed_q <= 1'b1;
      end
      if (pop) begin
        buffer_rd_q <= buffer_rd_q + ptr_t'(1);
      end
      buffer_count_q <= buffer_count_q + count_t'(push) - count_t'(pop);

      // sinks
      if (pop || release_valid_o) begin
        sink_q <= sink_q + index_t'(1);
      end

      // finish or drop
      if (finish) begin
        active_q <= 1'b0;
        done_o   <= 1'b1;
      end
      if (abort_i) begin
        active_q       <= 1'b0;
        done_o         <= 1'b0;
        read_q         <= 1'b0;
        buffer_rd_q    <= '0;
        buffer_wr_q    <= '0;
        buffer_count_q <= '0;
      end
    end
  end

  assign busy_o = active_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q);
  a_start_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> op_i inside {BN_LGRP, BN_LKEY, BN_LKOUT, BN_LREL} && words_i != '0);
  a_start_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && op_i == BN_LGRP |-> 32'(group_i) < NumFfdhGroups);
  a_buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(buffer_count_q) <= Depth);
  a_buffer_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> buffer_room || pop);
  a_buffer_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> buffer_count_q != '0);
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(acc_valid_o));
  // group words are public and key words secret
  a_write_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |(acc_valid_o & acc_write_o) |-> acc_secret_o == ({2{op_q == BN_LKEY}} & acc_valid_o));
  a_ks_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ks_ready_o |-> active_q && op_q == BN_LKEY);
  a_kout_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kout_valid_o && !kout_ready_i |=> abort_i || (kout_valid_o && $stable(
      kout_word_o
  )));
  a_kout_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kout_valid_o && kout_ready_i && kout_word_o.last |=> finish);
  a_sink_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> sink_q <= words_q);
  a_release_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_valid_o |-> op_q == BN_LREL && acc_valid_o == '0);
`endif

endmodule
