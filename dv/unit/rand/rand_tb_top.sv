// =============================================================================
// rand_tb_top.sv : entropy unit with flat ports for the testbench
// =============================================================================

module rand_tb_top
  import lzp_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  input  logic                   ent_valid_i,
  input  logic [WordWidth-1:0]   ent_data_i,
  output logic                   ent_ready_o,

  input  logic [1:0]             cv_field_i,
  input  logic [9:0]             cv_m_i,
  input  logic [9:0]             cv_p_bits_i,
  input  logic [9:0]             cv_n_bits_i,
  input  logic [5:0]             cv_candidates_i,
  input  logic [5:0]             cv_field_candidates_i,
  input  logic [31:0]            timeout_i,
  input  logic                   stop_i,
  output logic                   cancel_o,

  input  logic                   req_valid_i,
  output logic                   req_ready_o,
  input  logic [UnitOpWidth-1:0] req_op_i,
  input  reg_addr_t              req_dst_i,
  input  logic [1:0]             req_csel_i,
  input  logic [ImmWidth-1:0]    req_imm_i,
  input  operand_t               req_a_i,
  input  operand_t               req_b_i,

  output logic                   rsp_valid_o,
  input  logic                   rsp_ready_i,
  output reg_addr_t              rsp_dst_o,
  output logic                   rsp_wen_o,
  output logic                   rsp_secret_o,
  output logic [FlagWidth-1:0]   rsp_flags_o,
  output operand_t               rsp_data_o,

  output logic                   scalar_valid_o,
  output logic                   scalar_sel_o,
  output scalar_t                scalar_value_o,
  output logic                   timeout_o,

  output logic                   bn_valid_o,
  input  logic                   bn_ready_i,
  output logic                   bn_write_o,
  output bn_addr_t               bn_addr_o,
  output logic                   bn_secret_o,
  output bn_word_t               bn_data_o
);

  lzp_curve_t      curve;
  lzp_dp_req_t     req;
  lzp_dp_rsp_t     rsp;
  lzp_scalar_rsp_t scalar;
  lzp_bn_dma_req_t bn_req;

  always_comb begin
    curve                  = '0;
    curve.valid            = 1'b1;
    curve.field            = lzp_field_e'(cv_field_i);
    curve.m                = cv_m_i;
    curve.p_bits           = cv_p_bits_i;
    curve.n_bits           = cv_n_bits_i;
    curve.candidates       = cv_candidates_i;
    curve.field_candidates = cv_field_candidates_i;
    req                    = '0;
    req.op                 = req_op_i;
    req.dst                = req_dst_i;
    req.csel               = req_csel_i;
    req.imm                = req_imm_i;
    req.a                  = req_a_i;
    req.b                  = req_b_i;
  end

  lzp_rand u_dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ent_valid_i   (ent_valid_i),
    .ent_data_i    (ent_data_i),
    .ent_ready_o   (ent_ready_o),
    .curve_i       (curve),
    .timeout_i     (timeout_i),
    .stop_i        (stop_i),
    .cancel_o      (cancel_o),
    .req_valid_i   (req_valid_i),
    .req_ready_o   (req_ready_o),
    .req_i         (req),
    .rsp_valid_o   (rsp_valid_o),
    .rsp_ready_i   (rsp_ready_i),
    .rsp_o         (rsp),
    .scalar_valid_o(scalar_valid_o),
    .scalar_o      (scalar),
    .timeout_o     (timeout_o),
    .bn_valid_o    (bn_valid_o),
    .bn_ready_i    (bn_ready_i),
    .bn_req_o      (bn_req)
  );

  assign rsp_dst_o      = rsp.dst;
  assign rsp_wen_o      = rsp.wen;
  assign rsp_secret_o   = rsp.secret;
  assign rsp_flags_o    = rsp.flags;
  assign rsp_data_o     = rsp.data;
  assign scalar_sel_o   = scalar.sel;
  assign scalar_value_o = scalar.value;
  assign bn_write_o     = bn_req.write;
  assign bn_addr_o      = bn_req.addr;
  assign bn_secret_o    = bn_req.secret;
  assign bn_data_o      = bn_req.data;

endmodule
