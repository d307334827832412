// =============================================================================
// lzp_curvetab.sv : curve parameter table, 16 entries
// =============================================================================

module lzp_curvetab
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg   = LzpCfg,
  parameter type      req_t = lzp_dp_req_t,
  parameter type      rsp_t = lzp_dp_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,

  // running job
  input logic       job_active_i,
  input logic       job_load_i,
  input logic       load_open_i,
  input curve_idx_t job_curve_i,

  // entries that a valid EC key slot is bound to
  input logic [Cfg.NumCurves-1:0] entry_bound_i,

  // sequencer access
  input  logic req_valid_i,
  output logic req_ready_o,
  input  req_t req_i,
  output logic rsp_valid_o,
  input  logic rsp_ready_i,
  output rsp_t rsp_o,

  // parameters of the job's curve, or of the entry being loaded
  output lzp_curve_t                     curve_o,
  output logic       [Cfg.NumCurves-1:0] valid_o
);

  localparam int unsigned NumCurves = Cfg.NumCurves;
  localparam int unsigned NumValues = 16;
  localparam int unsigned RamDepth = NumCurves * NumValues;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned ScanWords = OperandWidth / WordWidth;
  localparam int unsigned CountWidth = 7;
  localparam int unsigned OnesWidth = 7;
  localparam int unsigned MaxFolds = 15;

  // header bounds for binary fields
  localparam int unsigned MinDegree = 113;
  localparam int unsigned MaxDegree = 571;

  // cycles of work after the accept cycle
  localparam int unsigned InverseSteps = WordWidth;
  localparam int unsigned ScanSteps = ScanWords;

  // ===========================================================================
  // Constant tables
  // ===========================================================================

  // K = ceil(33 / t) for t leading ones, so that the chance of no accepted
  // candidate stays below 2^-32. Built at elaboration, looked up at run time.
  localparam int unsigned MaxOnes = 33;

  typedef logic [5:0] candidate_table_t[MaxOnes+1];

  function automatic candidate_table_t candidate_table();
    candidate_table_t table_value;
    table_value[0] = '0;
    for (int t = 1; t <= MaxOnes; t++) begin
      table_value[t] = 6'((MaxOnes + t - 1) / t);
    end
    return table_value;
  endfunction

  localparam candidate_table_t CandidateTable = candidate_table();

  function automatic logic [5:0] candidate_count(input logic [OnesWidth-1:0] ones);
    return (32'(ones) >= MaxOnes) ? CandidateTable[MaxOnes] : CandidateTable[ones[5:0]];
  endfunction

  function automatic logic [5:0] msb_index(input logic [WordWidth-1:0] word);
    logic [5:0] index;
    index = '0;
    for (int b = 0; b < WordWidth; b++) begin
      if (word[b]) begin
        index = 6'(b);
      end
    end
    return index;
  endfunction

  // 2^2 = 1 mod 3, so the residue is the residue of the sum of 2-bit digits
  function automatic logic [1:0] word_mod3(input logic [WordWidth-1:0] word);
    logic [6:0] sum;
    logic [3:0] fold;
    sum = '0;
    for (int d = 0; d < WordWidth / 2; d++) begin
      sum = sum + 7'(word[2*d+:2]);
    end
    fold = 4'(sum[1:0]) + 4'(sum[3:2]) + 4'(sum[5:4]) + 4'(sum[6]);
    fold = 4'(fold[1:0]) + 4'(fold[3:2]);
    fold = 4'(fold[1:0]) + 4'(fold[2]);
    return (fold[1:0] == 2'd3) ? 2'd0 : fold[1:0];
  endfunction

  function automatic logic [1:0] add_mod3(input logic [1:0] a, input logic [1:0] b);
    logic [2:0] sum;
    sum = 3'(a) + 3'(b);
    return (sum >= 3'd3) ? 2'(sum - 3'd3) : sum[1:0];
  endfunction

  // ===========================================================================
  // Request register
  // ===========================================================================

  logic                               busy_q;
  logic             [ CountWidth-1:0] count_q;
  logic             [UnitOpWidth-1:0] op_q;
  lzp_curve_value_e                   index_q;
  reg_addr_t                          dst_q;
  logic                               allowed_q;
  logic             [          127:0] header_q;
  operand_t                           work_q;
  logic             [  WordWidth-1:0] low_word_q;

  logic                               rsp_valid_q;
  rsp_t                               rsp_q;

  logic                               req_fire;
  lzp_curve_value_e                   req_index;
  logic                               req_staging;
  logic                               req_allowed;
  logic                               finish;

  lzp_curve_t                         stage_q;
  logic                               stage_header_q;
  logic                               stage_p_q;
  logic                               stage_n_q;
  logic                               stage_hn_q;

  assign req_ready_o = !busy_q && !rsp_valid_q;
  assign req_fire = req_valid_i && req_ready_o;
  assign req_index = lzp_curve_value_e'(req_i.imm[3:0]);
  assign req_staging = (req_i.op == CT_WRITE) || (req_i.op == CT_HEADER)
                     || (req_i.op == CT_COMMIT) || (req_i.op == CT_ABORT);
  assign req_allowed = req_staging ? job_load_i : 1'b1;
  assign finish = busy_q && (count_q == '0);

  function automatic logic [CountWidth-1:0] work_cycles(
      input logic [UnitOpWidth-1:0] op, input lzp_curve_value_e index, input logic binary);
    if (op != CT_WRITE) begin
      return '0;
    end
    case (index)
      CV_P:    return binary ? '0 : CountWidth'(InverseSteps);
      CV_N:    return CountWidth'(InverseSteps);
      CV_HN:   return CountWidth'(ScanSteps);
      default: return '0;
    endcase
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      count_q <= '0;
    end else if (req_fire) begin
      busy_q <= 1'b1;
      count_q <= req_allowed ? work_cycles(req_i.op, req_index, stage_q.field == FIELD_BINARY) : '0;
    end else if (finish) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      count_q <= count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q      <= '0;
      index_q   <= CV_P;
      dst_q     <= '0;
      allowed_q <= 1'b0;
    end else if (req_fire) begin
      op_q      <= req_i.op;
      index_q   <= req_index;
      dst_q     <= req_i.dst;
      allowed_q <= req_allowed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      header_q   <= req_i.a[127:0];
      low_word_q <= req_i.a[WordWidth-1:0];
    end
  end

  // ===========================================================================
  // Value scan
  // ===========================================================================

  // The written value is scanned one word a cycle from the top: bit length,
  // leading ones below the top bit, and the residue mod 3.
  logic [            3:0] scan_left_q;
  logic                   scan_found_q;
  logic                   scan_run_q;
  logic [BitLenWidth-1:0] scan_bits_q;
  logic [  OnesWidth-1:0] scan_ones_q;
  logic [            1:0] scan_mod3_q;

  logic [  WordWidth-1:0] scan_word;
  logic [  WordWidth-1:0] scan_zeros;
  logic [  WordWidth-1:0] below_top;
  logic [            5:0] top_index;
  logic [            5:0] zero_index;
  logic [  OnesWidth-1:0] run_ones;
  logic                   run_through;
  logic [    OnesWidth:0] ones_sum;

  assign scan_word  = work_q[OperandWidth-1-:WordWidth];
  assign top_index  = msb_index(scan_word);
  assign below_top  = (WordWidth'(1) << top_index) - 1'b1;
  assign scan_zeros = scan_found_q ? ~scan_word : (~scan_word & below_top);
  assign zero_index = msb_index(scan_zeros);

  assign ones_sum   = {1'b0, scan_ones_q} + {1'b0, run_ones};

  always_comb begin
    run_through = (scan_zeros == '0);
    if (scan_found_q) begin
      run_ones = run_through ? OnesWidth'(WordWidth) : OnesWidth'(6'd63 - zero_index);
    end else begin
      run_ones = run_through ? OnesWidth'(top_index) + 1'b1 : OnesWidth'(top_index - zero_index);
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      work_q <= req_i.a;
    end else if (busy_q && scan_left_q != '0) begin
      work_q <= work_q << WordWidth;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_left_q  <= '0;
      scan_found_q <= 1'b0;
      scan_run_q   <= 1'b0;
      scan_bits_q  <= '0;
      scan_ones_q  <= '0;
      scan_mod3_q  <= '0;
    end else if (req_fire) begin
      scan_left_q  <= 4'(ScanWords);
      scan_found_q <= 1'b0;
      scan_run_q   <= 1'b0;
      scan_bits_q  <= '0;
      scan_ones_q  <= '0;
      scan_mod3_q  <= '0;
    end else if (busy_q && scan_left_q != '0) begin
      scan_left_q <= scan_left_q - 1'b1;
      scan_mod3_q <= add_mod3(scan_mod3_q, word_mod3(scan_word));
      if (!scan_found_q && scan_word != '0) begin
        scan_found_q <= 1'b1;
        scan_run_q   <= run_through;
        scan_bits_q  <= BitLenWidth'({scan_left_q - 1'b1, 6'd0}) + BitLenWidth'(top_index) + 1'b1;
        scan_ones_q  <= run_ones;
      end else if (scan_found_q && scan_run_q) begin
        scan_run_q <= run_through;
        scan_ones_q <= (ones_sum > (OnesWidth + 1)'(64)) ? OnesWidth'(64) : ones_sum[OnesWidth-1:0];
      end
    end
  end

  // ===========================================================================
  // Montgomery constant
  // ===========================================================================

  // -m^-1 mod 2^64, one bit a cycle. The add is done every step and the
  // result selected, so the time does not depend on the value.
  logic [WordWidth-1:0] inv_sum_q;
  logic [WordWidth-1:0] inv_q;
  logic [          5:0] inv_bit_q;
  logic [WordWidth-1:0] inv_added;
  logic                 inv_take;

  assign inv_added = inv_sum_q + low_word_q;
  assign inv_take  = !inv_sum_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_sum_q <= '0;
      inv_q     <= '0;
      inv_bit_q <= '0;
    end else if (req_fire) begin
      inv_sum_q <= '0;
      inv_q     <= '0;
      inv_bit_q <= '0;
    end else if (busy_q && count_q != '0) begin
      inv_sum_q        <= (inv_take ? inv_added : inv_sum_q) >> 1;
      inv_q[inv_bit_q] <= inv_take;
      inv_bit_q        <= inv_bit_q + 1'b1;
    end
  end

  // ===========================================================================
  // Header check
  // ===========================================================================

  logic [ 7:0] hdr_field;
  logic [ 7:0] hdr_cofactor;
  logic [15:0] hdr_m;
  logic [15:0] hdr_k1;
  logic [15:0] hdr_k2;
  logic [15:0] hdr_k3;
  logic        hdr_binary;
  logic        hdr_penta;
  logic        hdr_poly_ok;
  logic        hdr_ok;
  logic [15:0] fold_step;
  logic [15:0] fold_need;
  logic [ 3:0] hdr_folds;
  logic        hdr_folds_ok;

  assign hdr_field    = header_q[7:0];
  assign hdr_cofactor = header_q[15:8];
  assign hdr_m        = header_q[31:16];
  assign hdr_k1       = header_q[47:32];
  assign hdr_k2       = header_q[63:48];
  assign hdr_k3       = header_q[79:64];
  assign hdr_binary   = (hdr_field == 8'(FIELD_BINARY));
  assign hdr_penta    = (hdr_k2 != '0) || (hdr_k3 != '0);

  always_comb begin
    if (hdr_penta) begin
      hdr_poly_ok = (hdr_m > hdr_k1) && (hdr_k1 > hdr_k2) && (hdr_k2 > hdr_k3) && (hdr_k3 >= 1);
    end else begin
      hdr_poly_ok = (hdr_m > hdr_k1) && (hdr_k1 >= 1);
    end
  end

  // Each fold lowers the top degree by m - k1, starting from 2m - 2, so
  // folds = ceil((m - 1) / (m - k1)), found by comparing constant multiples.
  assign fold_step = hdr_m - hdr_k1;
  assign fold_need = hdr_m - 1'b1;

  always_comb begin
    hdr_folds    = '0;
    hdr_folds_ok = 1'b0;
    for (int f = MaxFolds; f >= 1; f--) begin
      if (20'(f) * 20'(fold_step) >= 20'(fold_need)) begin
        hdr_folds    = 4'(f);
        hdr_folds_ok = 1'b1;
      end
    end
  end

  always_comb begin
    hdr_ok = (hdr_field <= 8'(FIELD_MONT)) && (header_q[127:80] == '0)
           && (hdr_cofactor == 8'd1 || hdr_cofactor == 8'd2
               || hdr_cofactor == 8'd4 || hdr_cofactor == 8'd8);
    if (hdr_binary) begin
      hdr_ok = hdr_ok && hdr_m >= 16'(MinDegree) && hdr_m <= 16'(MaxDegree)
             && hdr_poly_ok && hdr_folds_ok;
    end
  end

  // ===========================================================================
  // Staging entry
  // ===========================================================================

  // The staged wide values are written in place into the target entry's RAM
  // rows, which stay invalid from the first staging operation to the commit.
  logic [BitLenWidth-1:0] value_bits;
  logic [            3:0] value_words;
  logic [            7:0] value_bytes;
  logic [            5:0] value_candidates;
  logic                   value_odd;
  logic                   value_error;
  logic                   load_q;
  logic                   load_start;

  assign value_bits       = scan_bits_q;
  assign value_words      = 4'((value_bits + BitLenWidth'(WordWidth - 1)) >> 6);
  assign value_bytes      = 8'((value_bits + BitLenWidth'(7)) >> 3);
  assign value_candidates = candidate_count(scan_ones_q);
  assign value_odd        = low_word_q[0];

  always_comb begin
    value_error = 1'b0;
    if (op_q == CT_WRITE && (index_q == CV_N
                             || (index_q == CV_P && stage_q.field != FIELD_BINARY))) begin
      value_error = !value_odd;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
    end else begin
      load_q <= job_active_i && job_load_i;
    end
  end

  assign load_start = job_active_i && job_load_i && !load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q        <= '0;
      stage_header_q <= 1'b0;
      stage_p_q      <= 1'b0;
      stage_n_q      <= 1'b0;
      stage_hn_q     <= 1'b0;
    end else if (load_start) begin
      stage_q        <= '0;
      stage_header_q <= 1'b0;
      stage_p_q      <= 1'b0;
      stage_n_q      <= 1'b0;
      stage_hn_q     <= 1'b0;
    end else if (finish && allowed_q) begin
      case (op_q)
        CT_HEADER: begin
          stage_header_q      <= hdr_ok;
          stage_q.field       <= lzp_field_e'(hdr_field[1:0]);
          stage_q.cofactor    <= hdr_cofactor[3:0];
          stage_q.m           <= DegreeWidth'(hdr_m);
          stage_q.k1          <= DegreeWidth'(hdr_k1);
          stage_q.k2          <= DegreeWidth'(hdr_k2);
          stage_q.k3          <= DegreeWidth'(hdr_k3);
          stage_q.pentanomial <= hdr_penta;
          stage_q.folds       <= hdr_binary ? hdr_folds : '0;
          if (hdr_binary) begin
            stage_q.p_bits           <= BitLenWidth'(hdr_m);
            stage_q.p_words          <= 4'((hdr_m + 16'(WordWidth - 1)) >> 6);
            stage_q.field_bytes      <= 8'((hdr_m + 16'd7) >> 3);
            stage_q.field_candidates <= 6'd1;
          end
        end
        CT_WRITE: begin
          if (index_q == CV_P && stage_q.field != FIELD_BINARY) begin
            stage_p_q                <= !value_error;
            stage_q.p_bits           <= value_bits;
            stage_q.p_words          <= value_words;
            stage_q.field_bytes      <= value_bytes;
            stage_q.field_candidates <= value_candidates;
            stage_q.p_n0inv          <= inv_q;
          end
          if (index_q == CV_N) begin
            stage_n_q            <= !value_error;
            stage_q.n_bits       <= value_bits;
            stage_q.n_words      <= value_words;
            stage_q.scalar_bytes <= value_bytes;
            stage_q.candidates   <= value_candidates;
            stage_q.n_n0inv      <= inv_q;
          end
          if (index_q == CV_HN) begin
            stage_hn_q         <= 1'b1;
            stage_q.ladder_len <= value_bits + BitLenWidth'(WordWidth);
            stage_q.ladder     <= (value_odd && scan_mod3_q != 2'd0) ? LADDER_COZ : LADDER_XZ;
          end
        end
        CT_COMMIT, CT_ABORT: begin
          stage_header_q <= 1'b0;
          stage_p_q      <= 1'b0;
          stage_n_q      <= 1'b0;
          stage_hn_q     <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  lzp_curve_t                 entry_q       [NumCurves];
  logic       [NumCurves-1:0] entry_valid_q;
  logic                       commit_ok;

  // A slot bound to the entry that became valid during the load fails the
  // commit, and the entry stays invalid.
  assign commit_ok = stage_header_q && stage_n_q && stage_hn_q
                   && (stage_p_q || stage_q.field == FIELD_BINARY)
                   && !entry_bound_i[job_curve_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else if (load_open_i && job_load_i) begin
      entry_valid_q[job_curve_i] <= 1'b0;
    end else if (req_fire && req_allowed
                 && (req_i.op == CT_WRITE || req_i.op == CT_HEADER || req_i.op == CT_ABORT)) begin
      entry_valid_q[job_curve_i] <= 1'b0;
    end else if (finish && allowed_q && op_q == CT_COMMIT && commit_ok) begin
      entry_valid_q[job_curve_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish && allowed_q && op_q == CT_COMMIT && commit_ok) begin
      entry_q[job_curve_i]       <= stage_q;
      entry_q[job_curve_i].valid <= 1'b1;
    end
  end

  always_comb begin
    if (job_load_i) begin
      curve_o       = stage_q;
      curve_o.valid = stage_header_q;
    end else begin
      curve_o       = entry_q[job_curve_i];
      curve_o.valid = entry_valid_q[job_curve_i];
    end
  end

  assign valid_o = entry_valid_q;

  // ===========================================================================
  // Value RAM
  // ===========================================================================

  logic                        ram_rd_en;
  logic                        ram_wr_en;
  logic     [RamAddrWidth-1:0] ram_addr;
  operand_t                    ram_rd_data;

  assign ram_rd_en = req_fire && req_i.op == CT_READ;
  assign ram_wr_en = req_fire && req_i.op == CT_WRITE && req_allowed;
  assign ram_addr  = {job_curve_i, req_index};

  lzp_ram_1rw #(
    .Depth(RamDepth),
    .Width(OperandWidth)
  ) u_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (ram_rd_en),
    .wr_en_i  (ram_wr_en),
    .addr_i   (ram_addr),
    .wr_data_i(req_i.a),
    .rd_data_o(ram_rd_data)
  );

  // ===========================================================================
  // Response
  // ===========================================================================

  // CT_READ data is taken from the RAM in the cycle after the accept, which
  // is the finish cycle of a read.
  logic read_valid;
  logic rsp_error;

  assign read_valid = job_load_i || entry_valid_q[job_curve_i];

  always_comb begin
    rsp_error = !allowed_q;
    case (op_q)
      CT_READ:   rsp_error = !read_valid;
      CT_HEADER: rsp_error = rsp_error || !hdr_ok;
      CT_WRITE:  rsp_error = rsp_error || value_error;
      CT_COMMIT: rsp_error = rsp_error || !commit_ok;
      CT_ABORT:  ;
      default:   rsp_error = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (finish) begin
      rsp_valid_q <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish) begin
      rsp_q                  <= '0;
      rsp_q.dst              <= dst_q;
      rsp_q.wen              <= (op_q == CT_READ);
      rsp_q.flags[FlagError] <= rsp_error;
      if (op_q == CT_READ && read_valid) begin
        rsp_q.data <= ram_rd_data;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));
  a_req_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> job_active_i);
  a_curve_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> $stable(
      job_curve_i
  ) && $stable(
      job_load_i
  ));
  a_commit_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    finish && op_q == CT_COMMIT && !rsp_error |=> valid_o[$past(
      job_curve_i
  )]);
  a_staging_only_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_wr_en |-> job_load_i);
  a_valid_entry_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !job_load_i && curve_o.valid |-> curve_o.cofactor != '0);
  a_open_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_open_i && job_load_i |=> !valid_o[$past(
      job_curve_i
  )]);
  a_commit_unbound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    finish && op_q == CT_COMMIT && entry_bound_i[job_curve_i] |=> !valid_o[$past(
      job_curve_i
  )]);
  a_open_before_requests :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_open_i |-> !req_valid_i);
`endif

endmodule
