// =============================================================================
// lzp_alu_tb.sv : flat-port wrapper of lzp_alu for the testbench
// =============================================================================

module lzp_alu_tb
  import lzp_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  input  logic                   req_valid_i,
  input  logic [UnitOpWidth-1:0] req_op_i,
  input  logic [            1:0] req_ctx_i,
  input  logic [RegAddrWidth-1:0] req_dst_i,
  input  logic                   req_swap_i,
  input  logic [   ImmWidth-1:0] req_imm_i,
  input  logic                   req_a_secret_i,
  input  logic                   req_b_secret_i,
  input  logic [OperandWidth-1:0] req_a_i,
  input  logic [OperandWidth-1:0] req_b_i,

  output logic                   rsp_valid_o,
  output logic [RegAddrWidth-1:0] rsp_dst_o,
  output logic                   rsp_wen_o,
  output logic                   rsp_secret_o,
  output logic [  FlagWidth-1:0] rsp_flags_o,
  output logic [OperandWidth-1:0] rsp_data_o
);

  lzp_dp_req_t req;
  lzp_dp_rsp_t rsp;

  always_comb begin
    req          = '0;
    req.op       = req_op_i;
    req.ctx      = lzp_ctx_e'(req_ctx_i);
    req.dst      = req_dst_i;
    req.swap     = req_swap_i;
    req.imm      = req_imm_i;
    req.a_secret = req_a_secret_i;
    req.b_secret = req_b_secret_i;
    req.a        = req_a_i;
    req.b        = req_b_i;
  end

  lzp_alu u_alu (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .curve_i    ('0),
    .req_valid_i(req_valid_i),
    .req_i      (req),
    .rsp_valid_o(rsp_valid_o),
    .rsp_o      (rsp)
  );

  assign rsp_dst_o    = rsp.dst;
  assign rsp_wen_o    = rsp.wen;
  assign rsp_secret_o = rsp.secret;
  assign rsp_flags_o  = rsp.flags;
  assign rsp_data_o   = rsp.data;

endmodule
