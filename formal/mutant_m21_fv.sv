// =============================================================================
// mutant_m21_fv.sv : curve table against its inverse-reset mutant
// =============================================================================

module mutant_m21_fv
  import lzp_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  input  logic                   job_active_i,
  input  logic                   job_load_i,
  input  logic                   load_open_i,
  input  curve_idx_t             job_curve_i,
  input  logic                   req_valid_i,
  input  logic [UnitOpWidth-1:0] req_op_i,
  input  logic [ImmWidth-1:0]    req_imm_i,
  input  reg_addr_t              req_dst_i,
  input  operand_t               req_a_i,
  input  logic                   rsp_ready_i
);

  // ===========================================================================
  // Small configuration
  // ===========================================================================

  function automatic lzp_cfg_t small_cfg();
    lzp_cfg_t cfg;
    cfg           = LzpCfg;
    cfg.NumCurves = 2;
    return cfg;
  endfunction

  localparam lzp_cfg_t    FvCfg     = small_cfg();
  localparam int unsigned NumCurves = FvCfg.NumCurves;

  // ===========================================================================
  // Original and mutant
  // ===========================================================================

  lzp_dp_req_t             req;
  logic                    ready_gold;
  logic                    ready_mut;
  logic                    rsp_valid_gold;
  logic                    rsp_valid_mut;
  lzp_dp_rsp_t             rsp_gold;
  lzp_dp_rsp_t             rsp_mut;
  lzp_curve_t              curve_gold;
  lzp_curve_t              curve_mut;
  logic [NumCurves-1:0]    valid_gold;
  logic [NumCurves-1:0]    valid_mut;

  always_comb begin
    req     = '0;
    req.op  = req_op_i;
    req.imm = req_imm_i;
    req.dst = req_dst_i;
    req.a   = req_a_i;
  end

  lzp_curvetab #(
    .Cfg (FvCfg)
  ) u_gold (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .job_active_i (job_active_i),
    .job_load_i   (job_load_i),
    .load_open_i  (load_open_i),
    .job_curve_i  (job_curve_i),
    .entry_bound_i('0),
    .req_valid_i  (req_valid_i),
    .req_ready_o  (ready_gold),
    .req_i        (req),
    .rsp_valid_o  (rsp_valid_gold),
    .rsp_ready_i  (rsp_ready_i),
    .rsp_o        (rsp_gold),
    .curve_o      (curve_gold),
    .valid_o      (valid_gold)
  );

  lzp_curvetab_mutant #(
    .Cfg (FvCfg)
  ) u_mut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .job_active_i (job_active_i),
    .job_load_i   (job_load_i),
    .load_open_i  (load_open_i),
    .job_curve_i  (job_curve_i),
    .entry_bound_i('0),
    .req_valid_i  (req_valid_i),
    .req_ready_o  (ready_mut),
    .req_i        (req),
    .rsp_valid_o  (rsp_valid_mut),
    .rsp_ready_i  (rsp_ready_i),
    .rsp_o        (rsp_mut),
    .curve_o      (curve_mut),
    .valid_o      (valid_mut)
  );

  // ===========================================================================
  // Reset and environment
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The sequencer names only entries of the build.
  always_comb begin
    assume (rst_ni == started_q);
    assume (job_curve_i < NumCurves);
    if (started_q) begin
      assume (!req_valid_i || job_active_i);
    end
  end

  // Flops without reset start equal in both copies, as two copies of one
  // chip would. Their value is otherwise free.
  always_comb begin
    if (!started_q) begin
      assume (u_gold.header_q   == u_mut.header_q);
      assume (u_gold.low_word_q == u_mut.low_word_q);
      assume (u_gold.work_q     == u_mut.work_q);
      assume (u_gold.rsp_q      == u_mut.rsp_q);
      for (int e = 0; e < NumCurves; e++) begin
        assume (u_gold.entry_q[e] == u_mut.entry_q[e]);
      end
    end
  end

  // Equal RAM. The value RAM is a stand-in with free read data, the same in
  // both copies, and both copies must drive the same RAM inputs.
  always_comb begin
    assume (u_gold.ram_rd_data == u_mut.ram_rd_data);
    if (started_q && rst_ni) begin
      assert (u_gold.ram_rd_en == u_mut.ram_rd_en);
      assert (u_gold.ram_wr_en == u_mut.ram_wr_en);
      assert (!(u_gold.ram_rd_en || u_gold.ram_wr_en) || u_gold.ram_addr == u_mut.ram_addr);
    end
  end

  // ===========================================================================
  // Equivalence
  // ===========================================================================

  always_comb begin
    if (started_q && rst_ni) begin
      assert (ready_gold     == ready_mut);
      assert (rsp_valid_gold == rsp_valid_mut);
      assert (rsp_gold       == rsp_mut);
      assert (curve_gold     == curve_mut);
      assert (valid_gold     == valid_mut);
    end
  end

  // ===========================================================================
  // Inductive strengthening
  // ===========================================================================

  // Every flop agrees, except the inverse accumulator, which may differ only
  // while no request has been taken since reset.
  always_comb begin
    if (started_q) begin
      assert (u_gold.inv_sum_q == u_mut.inv_sum_q || !u_gold.busy_q);
      assert (u_gold.busy_q         == u_mut.busy_q);
      assert (u_gold.count_q        == u_mut.count_q);
      assert (u_gold.op_q           == u_mut.op_q);
      assert (u_gold.index_q        == u_mut.index_q);
      assert (u_gold.dst_q          == u_mut.dst_q);
      assert (u_gold.allowed_q      == u_mut.allowed_q);
      assert (u_gold.header_q       == u_mut.header_q);
      assert (u_gold.low_word_q     == u_mut.low_word_q);
      assert (u_gold.work_q         == u_mut.work_q);
      assert (u_gold.rsp_valid_q    == u_mut.rsp_valid_q);
      assert (u_gold.rsp_q          == u_mut.rsp_q);
      assert (u_gold.stage_q        == u_mut.stage_q);
      assert (u_gold.stage_header_q == u_mut.stage_header_q);
      assert (u_gold.stage_p_q      == u_mut.stage_p_q);
      assert (u_gold.stage_n_q      == u_mut.stage_n_q);
      assert (u_gold.stage_hn_q     == u_mut.stage_hn_q);
      assert (u_gold.scan_left_q    == u_mut.scan_left_q);
      assert (u_gold.scan_found_q   == u_mut.scan_found_q);
      assert (u_gold.scan_run_q     == u_mut.scan_run_q);
      assert (u_gold.scan_bits_q    == u_mut.scan_bits_q);
      assert (u_gold.scan_ones_q    == u_mut.scan_ones_q);
      assert (u_gold.scan_mod3_q    == u_mut.scan_mod3_q);
      assert (u_gold.inv_q          == u_mut.inv_q);
      assert (u_gold.inv_bit_q      == u_mut.inv_bit_q);
      assert (u_gold.load_q         == u_mut.load_q);
      assert (u_gold.entry_valid_q  == u_mut.entry_valid_q);
      for (int e = 0; e < NumCurves; e++) begin
        assert (u_gold.entry_q[e] == u_mut.entry_q[e]);
      end
    end
  end

endmodule
