// =============================================================================
// lzp_bn_exec.sv : long add, subtract, compare and copy streams
// =============================================================================

module lzp_bn_exec
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg = LzpCfg
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic                           start_i,
  input  lzp_bn_stream_t                 op_i,
  output logic                           busy_o,
  output logic                           done_o,
  output logic           [FlagWidth-1:0] flags_o,
  output bn_word_t                       word_o,

  // bnmem, one access per bank
  output logic [1:0]                      acc_valid_o,
  output logic [1:0]                      acc_write_o,
  output logic [1:0][BnBankAddrWidth-1:0] acc_addr_o,
  output logic [1:0]                      acc_secret_o,
  output logic [1:0][    BnWordWidth-1:0] acc_data_o,
  input  logic [1:0]                      acc_grant_i,
  input  logic [1:0][    BnWordWidth-1:0] rd_data_i,

  // modulus chunks to the multiplier
  output logic                            mod_valid_o,
  output logic     [LongChunkIdWidth-1:0] mod_chunk_o,
  output bn_word_t                        mod_data_o,
  input  logic                            mod_ready_i,

  // tags of the operand spans, sampled in the first cycle of a stream
  output bn_addr_t span_a_o,
  output bn_addr_t span_b_o,
  output bn_len_t  span_words_o,
  input  logic     span_a_secret_i,
  input  logic     span_b_secret_i
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrWidth = 2;
  localparam int unsigned FifoCountWidth = 3;
  localparam int unsigned WriteDepth = 2;
  localparam int unsigned WordBits = 8;
  localparam int unsigned SumWidth = BnWordWidth + 1;

  typedef logic [FifoPtrWidth-1:0] ptr_t;
  typedef logic [FifoCountWidth-1:0] count_t;

  // ===========================================================================
  // Operation
  // ===========================================================================

  lzp_bn_stream_t op_q;
  logic           active_q;
  logic           first_q;
  logic           secret_q;
  logic           needs_a;
  logic           needs_b;
  logic           writes;
  logic           two_pass;

  always_comb begin
    needs_a  = op_q.kind != BS_SET;
    needs_b  = op_q.kind inside {BS_CMP, BS_ADD, BS_SUB, BS_CSUB, BS_DBL};
    writes   = op_q.kind inside {BS_COPY, BS_SET, BS_ADD, BS_SUB, BS_CSUB, BS_DBL, BS_MOD};
    two_pass = op_q.kind inside {BS_CSUB, BS_DBL};
  end

  // ===========================================================================
  // Read counters and operand queues
  // ===========================================================================

  bn_len_t  read_a_q;
  logic     read_a_pass_q;
  logic     read_a_done_q;
  bn_len_t  read_b_q;
  logic     read_b_pass_q;
  logic     read_b_done_q;
  bn_addr_t read_a_addr;
  bn_addr_t read_b_addr;

  assign read_a_addr = op_q.a + BnAddrWidth'(read_a_q);
  assign read_b_addr = op_q.b + BnAddrWidth'(read_b_q);

  logic     [1:0] lane_a_q;
  logic     [1:0] lane_b_q;
  bn_word_t       fifo_a_q       [FifoDepth];
  bn_word_t       fifo_b_q       [FifoDepth];
  ptr_t           fifo_a_wr_q;
  ptr_t           fifo_a_rd_q;
  count_t         fifo_a_count_q;
  ptr_t           fifo_b_wr_q;
  ptr_t           fifo_b_rd_q;
  count_t         fifo_b_count_q;
  logic           push_a;
  logic           push_b;
  bn_word_t       push_a_data;
  bn_word_t       push_b_data;
  logic           pop;

  always_comb begin
    push_a      = |lane_a_q;
    push_b      = |lane_b_q;
    push_a_data = lane_a_q[1] ? rd_data_i[1] : rd_data_i[0];
    push_b_data = lane_b_q[1] ? rd_data_i[1] : rd_data_i[0];
  end

  // ===========================================================================
  // Write queue
  // ===========================================================================

  bn_word_t       write_data_q    [WriteDepth];
  bn_addr_t       write_addr_q    [WriteDepth];
  logic           write_rd_q;
  logic           write_wr_q;
  logic     [1:0] write_count_q;
  logic           write_push;
  logic           write_pop;
  bn_word_t       write_head;
  bn_addr_t       write_head_addr;

  assign write_head      = write_data_q[write_rd_q];
  assign write_head_addr = write_addr_q[write_rd_q];

  // ===========================================================================
  // Bank schedule
  // ===========================================================================

  // The schedule depends on counters and queue levels only, so a stream's
  // time is set by its length and the banks of its operands.
  logic want_write;
  logic want_a;
  logic want_b;
  logic [1:0] lane_write;
  logic [1:0] lane_a;
  logic [1:0] lane_b;

  always_comb begin
    want_write = active_q && write_count_q != '0 && op_q.kind != BS_MOD;
    want_a = active_q && needs_a && !read_a_done_q
           && (32'(fifo_a_count_q) + 32'(push_a) < FifoDepth);
    want_b = active_q && needs_b && !read_b_done_q
           && (32'(fifo_b_count_q) + 32'(push_b) < FifoDepth);

    lane_write = '0;
    lane_a = '0;
    lane_b = '0;
    acc_valid_o = '0;
    acc_write_o = '0;
    acc_addr_o = '0;
    acc_secret_o = '0;
    acc_data_o = '0;
    for (int x = 0; x < 2; x++) begin
      if (want_write && write_head_addr[BnAddrWidth-1] == x[0]) begin
        lane_write[x]   = 1'b1;
        acc_valid_o[x]  = 1'b1;
        acc_write_o[x]  = 1'b1;
        acc_addr_o[x]   = write_head_addr[BnBankAddrWidth-1:0];
        acc_secret_o[x] = secret_q;
        acc_data_o[x]   = write_head;
      end else if (want_a && read_a_addr[BnAddrWidth-1] == x[0]) begin
        lane_a[x]      = 1'b1;
        acc_valid_o[x] = 1'b1;
        acc_addr_o[x]  = read_a_addr[BnBankAddrWidth-1:0];
      end else if (want_b && read_b_addr[BnAddrWidth-1] == x[0]) begin
        lane_b[x]      = 1'b1;
        acc_valid_o[x] = 1'b1;
        acc_addr_o[x]  = read_b_addr[BnBankAddrWidth-1:0];
      end
    end
  end

  logic issue_a;
  logic issue_b;

  assign issue_a = |(lane_a & acc_grant_i);
  assign issue_b = |(lane_b & acc_grant_i);
  assign write_pop = (op_q.kind == BS_MOD) ? (mod_valid_o && mod_ready_i)
                                           : |(lane_write & acc_grant_i);

  assign mod_valid_o = active_q && op_q.kind == BS_MOD && write_count_q != '0;
  assign mod_chunk_o = LongChunkIdWidth'(write_head_addr);
  assign mod_data_o = write_head;

  // ===========================================================================
  // Word step
  // ===========================================================================

  bn_len_t                   step_q;
  logic                      step_pass_q;
  logic                      step_done_q;
  logic                      carry_q;
  logic                      shift_q;
  logic                      select_q;
  logic                      equal_q;
  logic                      zero_q;
  logic                      odd_q;
  logic                      top_q;
  logic                      fits_q;
  bn_word_t                  word_q;

  bn_word_t                  x_word;
  bn_word_t                  y_word;
  bn_word_t                  x_value;
  bn_word_t                  y_value;
  logic                      subtract;
  logic     [  SumWidth-1:0] sum;
  logic                      step_writes;
  bn_word_t                  result;
  bn_bit_t                   top_bit;
  logic     [BnLenWidth-1:0] fits_word;
  bn_word_t                  fits_mask;
  bn_word_t                  set_word;
  logic                      last_word;

  always_comb begin
    x_word  = fifo_a_q[fifo_a_rd_q];
    y_word  = fifo_b_q[fifo_b_rd_q];
    x_value = (op_q.kind == BS_DBL) ? {x_word[BnWordWidth-2:0], shift_q} : x_word;
    y_value = y_word;
    if (op_q.kind inside {BS_CSUB, BS_DBL} && step_pass_q && !select_q) begin
      y_value = '0;
    end
    subtract = op_q.kind != BS_ADD;
    sum = {1'b0, x_value} + {1'b0, subtract ? ~y_value : y_value} + SumWidth'(carry_q);

    top_bit = op_q.index - bn_bit_t'(1);
    fits_word = op_q.index[BnBitWidth-1:WordBits];
    fits_mask = ~'0 << op_q.index[WordBits-1:0];
    set_word = '0;
    set_word[op_q.index[WordBits-1:0]] = 1'b1;
    last_word = step_q == op_q.words - bn_len_t'(1);

    step_writes = writes && (!two_pass || step_pass_q);
    unique case (op_q.kind)
      BS_COPY, BS_MOD: result = x_word;
      BS_SET:          result = (step_q == fits_word) ? set_word : '0;
      default:         result = sum[BnWordWidth-1:0];
    endcase

    pop = active_q && !step_done_q && (!needs_a || fifo_a_count_q != '0)
        && (!needs_b || fifo_b_count_q != '0)
        && (!step_writes || write_count_q != 2'(WriteDepth));
  end

  assign write_push = pop && step_writes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      first_q        <= 1'b0;
      secret_q       <= 1'b0;
      op_q           <= '0;
      read_a_q       <= '0;
      read_a_pass_q  <= 1'b0;
      read_a_done_q  <= 1'b0;
      read_b_q       <= '0;
      read_b_pass_q  <= 1'b0;
      read_b_done_q  <= 1'b0;
      lane_a_q       <= '0;
      lane_b_q       <= '0;
      fifo_a_wr_q    <= '0;
      fifo_a_rd_q    <= '0;
      fifo_a_count_q <= '0;
      fifo_b_wr_q    <= '0;
      fifo_b_rd_q    <= '0;
      fifo_b_count_q <= '0;
      write_rd_q     <= 1'b0;
      write_wr_q     <= 1'b0;
      write_count_q  <= '0;
      step_q         <= '0;
      step_pass_q    <= 1'b0;
      step_done_q    <= 1'b0;
      carry_q        <= 1'b0;
      shift_q        <= 1'b0;
      select_q       <= 1'b0;
      equal_q        <= 1'b1;
      zero_q         <= 1'b1;
      odd_q          <= 1'b0;
      top_q          <= 1'b0;
      fits_q         <= 1'b1;
      done_o         <= 1'b0;
      flags_o        <= '0;
    end else begin
      done_o  <= 1'b0;
      first_q <= start_i && !active_q;

      // The first write leaves two cycles after this at the earliest, and no
      // other writer reaches the operands meanwhile.
      if (first_q) begin
        secret_q <= op_q.secret || (needs_a && span_a_secret_i) || (needs_b && span_b_secret_i);
      end

      // start
      if (start_i && !active_q) begin
        active_q      <= 1'b1;
        op_q          <= op_i;
        read_a_q      <= '0;
        read_a_pass_q <= 1'b0;
        read_a_done_q <= 1'b0;
        read_b_q      <= '0;
        read_b_pass_q <= 1'b0;
        read_b_done_q <= 1'b0;
        step_q        <= '0;
        step_pass_q   <= 1'b0;
        step_done_q   <= 1'b0;
        carry_q       <= op_i.kind != BS_ADD;
        shift_q       <= 1'b0;
        select_q      <= 1'b0;
        equal_q       <= 1'b1;
        zero_q        <= 1'b1;
        odd_q         <= 1'b0;
        top_q         <= 1'b0;
        fits_q        <= 1'b1;
      end

      // reads
      lane_a_q <= lane_a & acc_grant_i;
      lane_b_q <= lane_b & acc_grant_i;
      if (issue_a) begin
        if (read_a_q == op_q.words - bn_len_t'(1)) begin
          read_a_q <= '0;
          read_a_pass_q <= 1'b1;
          read_a_done_q <= !two_pass || read_a_pass_q;
        end else begin
          read_a_q <= read_a_q + bn_len_t'(1);
        end
      end
      if (issue_b) begin
        if (read_b_q == op_q.words - bn_len_t'(1)) begin
          read_b_q <= '0;
          read_b_pass_q <= 1'b1;
          read_b_done_q <= !two_pass || read_b_pass_q;
        end else begin
          read_b_q <= read_b_q + bn_len_t'(1);
        end
      end

      // operand queues
      if (push_a) begin
        fifo_a_q[fifo_a_wr_q] <= push_a_data;
        fifo_a_wr_q <= fifo_a_wr_q + ptr_t'(1);
      end
      if (push_b) begin
        fifo_b_q[fifo_b_wr_q] <= push_b_data;
        fifo_b_wr_q <= fifo_b_wr_q + ptr_t'(1);
      end
      if (pop && needs_a) begin
        fifo_a_rd_q <= fifo_a_rd_q + ptr_t'(1);
      end
      if (pop && needs_b) begin
        fifo_b_rd_q <= fifo_b_rd_q + ptr_t'(1);
      end
      fifo_a_count_q <= fifo_a_count_q + count_t'(push_a) - count_t'(pop && needs_a);
      fifo_b_count_q <= fifo_b_count_q + count_t'(push_b) - count_t'(pop && needs_b);

      // write queue
      if (write_push) begin
        write_data_q[write_wr_q] <= result;
        write_addr_q[write_wr_q] <= (op_q.kind == BS_MOD) ? BnAddrWidth'(step_q)
                                                          : op_q.d + BnAddrWidth'(step_q);
        write_wr_q <= !write_wr_q;
      end
      if (write_pop) begin
        write_rd_q <= !write_rd_q;
      end
      write_count_q <= write_count_q + 2'(write_push) - 2'(write_pop);

      // word step
      if (pop) begin
        carry_q <= sum[BnWordWidth];
        shift_q <= x_word[BnWordWidth-1];
        if (x_word != y_word) begin
          equal_q <= 1'b0;
        end
        if (x_word != '0) begin
          zero_q <= 1'b0;
        end
        if (step_q == '0) begin
          odd_q <= x_word[0];
        end
        if (step_q == top_bit[BnBitWidth-1:WordBits]) begin
          top_q <= x_word[top_bit[WordBits-1:0]];
        end
        if ((step_q > fits_word && x_word != '0)
            || (step_q == fits_word && (x_word & fits_mask) != '0)) begin
          fits_q <= 1'b0;
        end
        if (op_q.kind == BS_READ) begin
          word_q <= x_word;
        end

        if (last_word) begin
          step_q <= '0;
          if (two_pass && !step_pass_q) begin
            // x >= m, or 2a overflowed the length
            step_pass_q <= 1'b1;
            select_q    <= sum[BnWordWidth] || (op_q.kind == BS_DBL && x_word[BnWordWidth-1]);
            carry_q     <= 1'b1;
            shift_q     <= 1'b0;
          end else begin
            step_done_q <= 1'b1;
          end
        end else begin
          step_q <= step_q + bn_len_t'(1);
        end
      end

      // finish
      if (active_q && step_done_q && write_count_q == '0) begin
        active_q <= 1'b0;
        done_o   <= 1'b1;
        flags_o  <= '0;
        unique case (op_q.kind)
          BS_ZERO:         flags_o[BnFlagZero] <= zero_q;
          BS_RANGE: begin
            flags_o[BnFlagOdd]  <= odd_q;
            flags_o[BnFlagTop]  <= top_q;
            flags_o[BnFlagFits] <= fits_q;
          end
          BS_CMP, BS_SUB: begin
            flags_o[BnFlagZero]   <= zero_q && op_q.kind == BS_CMP;
            flags_o[BnFlagBorrow] <= !carry_q;
            flags_o[BnFlagEqual]  <= equal_q;
          end
          BS_ADD:          flags_o[BnFlagBorrow] <= carry_q;
          BS_CSUB, BS_DBL: flags_o[BnFlagBorrow] <= !select_q;
          default:         flags_o <= '0;
        endcase
      end
    end
  end

  assign busy_o       = active_q;
  assign word_o       = word_q;
  assign span_a_o     = op_q.a;
  assign span_b_o     = op_q.b;
  assign span_words_o = op_q.words;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_fifo_a_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fifo_a_count_q) <= FifoDepth);
  a_fifo_b_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fifo_b_count_q) <= FifoDepth);
  a_write_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(write_count_q) <= WriteDepth);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q);
  a_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> op_i.words != '0);
  a_one_bank_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((lane_write | lane_a | lane_b) == (lane_write ^ lane_a ^ lane_b)));
`endif

endmodule
