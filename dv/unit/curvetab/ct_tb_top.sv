// =============================================================================
// ct_tb_top.sv : curve table with flat ports for the testbench
// =============================================================================

module ct_tb_top
  import lzp_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  input  logic                   job_active_i,
  input  logic                   job_load_i,
  input  logic                   load_open_i,
  input  curve_idx_t             job_curve_i,
  input  logic [15:0]            entry_bound_i,

  input  logic                   req_valid_i,
  output logic                   req_ready_o,
  input  logic [UnitOpWidth-1:0] req_op_i,
  input  reg_addr_t              req_dst_i,
  input  logic [ImmWidth-1:0]    req_imm_i,
  input  operand_t               req_a_i,
  output logic                   rsp_valid_o,
  input  logic                   rsp_ready_i,
  output reg_addr_t              rsp_dst_o,
  output logic                   rsp_wen_o,
  output logic [FlagWidth-1:0]   rsp_flags_o,
  output operand_t               rsp_data_o,

  output logic                   cv_valid_o,
  output logic [1:0]             cv_field_o,
  output logic [9:0]             cv_m_o,
  output logic [9:0]             cv_k1_o,
  output logic [9:0]             cv_k2_o,
  output logic [9:0]             cv_k3_o,
  output logic                   cv_penta_o,
  output logic [3:0]             cv_folds_o,
  output logic [9:0]             cv_p_bits_o,
  output logic [9:0]             cv_n_bits_o,
  output logic [3:0]             cv_p_words_o,
  output logic [3:0]             cv_n_words_o,
  output logic [63:0]            cv_p_n0inv_o,
  output logic [63:0]            cv_n_n0inv_o,
  output logic [3:0]             cv_cofactor_o,
  output logic                   cv_ladder_o,
  output logic [9:0]             cv_ladder_len_o,
  output logic [5:0]             cv_candidates_o,
  output logic [5:0]             cv_field_candidates_o,
  output logic [7:0]             cv_field_bytes_o,
  output logic [7:0]             cv_scalar_bytes_o,
  output logic [15:0]            valid_o
);

  lzp_dp_req_t req;
  lzp_dp_rsp_t rsp;
  lzp_curve_t  curve;

  always_comb begin
    req     = '0;
    req.op  = req_op_i;
    req.dst = req_dst_i;
    req.imm = req_imm_i;
    req.a   = req_a_i;
  end

  lzp_curvetab u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_active_i(job_active_i),
    .job_load_i  (job_load_i),
    .load_open_i (load_open_i),
    .job_curve_i (job_curve_i),
    .entry_bound_i(entry_bound_i),
    .req_valid_i (req_valid_i),
    .req_ready_o (req_ready_o),
    .req_i       (req),
    .rsp_valid_o (rsp_valid_o),
    .rsp_ready_i (rsp_ready_i),
    .rsp_o       (rsp),
    .curve_o     (curve),
    .valid_o     (valid_o)
  );

  assign rsp_dst_o             = rsp.dst;
  assign rsp_wen_o             = rsp.wen;
  assign rsp_flags_o           = rsp.flags;
  assign rsp_data_o            = rsp.data;
  assign cv_valid_o            = curve.valid;
  assign cv_field_o            = curve.field;
  assign cv_m_o                = curve.m;
  assign cv_k1_o               = curve.k1;
  assign cv_k2_o               = curve.k2;
  assign cv_k3_o               = curve.k3;
  assign cv_penta_o            = curve.pentanomial;
  assign cv_folds_o            = curve.folds;
  assign cv_p_bits_o           = curve.p_bits;
  assign cv_n_bits_o           = curve.n_bits;
  assign cv_p_words_o          = curve.p_words;
  assign cv_n_words_o          = curve.n_words;
  assign cv_p_n0inv_o          = curve.p_n0inv;
  assign cv_n_n0inv_o          = curve.n_n0inv;
  assign cv_cofactor_o         = curve.cofactor;
  assign cv_ladder_o           = curve.ladder;
  assign cv_ladder_len_o       = curve.ladder_len;
  assign cv_candidates_o       = curve.candidates;
  assign cv_field_candidates_o = curve.field_candidates;
  assign cv_field_bytes_o      = curve.field_bytes;
  assign cv_scalar_bytes_o     = curve.scalar_bytes;

endmodule
