// =============================================================================
// lzp_inv_tb.sv : flat-port wrapper of lzp_inv for the testbench
// =============================================================================

module lzp_inv_tb
  import lzp_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  input  logic [ DegreeWidth-1:0] curve_m_i,
  input  logic [ DegreeWidth-1:0] curve_k1_i,
  input  logic [ DegreeWidth-1:0] curve_k2_i,
  input  logic [ DegreeWidth-1:0] curve_k3_i,
  input  logic                    curve_pentanomial_i,

  input  logic                    req_valid_i,
  output logic                    req_ready_o,
  input  logic [ UnitOpWidth-1:0] req_op_i,
  input  logic [             1:0] req_ctx_i,
  input  logic [RegAddrWidth-1:0] req_dst_i,
  input  logic [OperandWidth-1:0] req_a_i,

  output logic                    rsp_valid_o,
  input  logic                    rsp_ready_i,
  output logic [RegAddrWidth-1:0] rsp_dst_o,
  output logic                    rsp_wen_o,
  output logic                    rsp_secret_o,
  output logic [   FlagWidth-1:0] rsp_flags_o,
  output logic [OperandWidth-1:0] rsp_data_o
);

  lzp_curve_t  curve;
  lzp_dp_req_t req;
  lzp_dp_rsp_t rsp;

  always_comb begin
    curve             = '0;
    curve.valid       = 1'b1;
    curve.field       = FIELD_BINARY;
    curve.m           = curve_m_i;
    curve.k1          = curve_k1_i;
    curve.k2          = curve_k2_i;
    curve.k3          = curve_k3_i;
    curve.pentanomial = curve_pentanomial_i;

    req     = '0;
    req.op  = req_op_i;
    req.ctx = lzp_ctx_e'(req_ctx_i);
    req.dst = req_dst_i;
    req.a   = req_a_i;
    // b is never used by the inverter, so it carries a pattern
    req.b   = '1;
  end

  lzp_inv u_inv (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .curve_i    (curve),
    .req_valid_i(req_valid_i),
    .req_ready_o(req_ready_o),
    .req_i      (req),
    .rsp_valid_o(rsp_valid_o),
    .rsp_ready_i(rsp_ready_i),
    .rsp_o      (rsp)
  );

  assign rsp_dst_o    = rsp.dst;
  assign rsp_wen_o    = rsp.wen;
  assign rsp_secret_o = rsp.secret;
  assign rsp_flags_o  = rsp.flags;
  assign rsp_data_o   = rsp.data;

endmodule
