// =============================================================================
// lzp_gf2mul_tb.sv : flat-port wrapper for the gf2mul harness
// =============================================================================

module lzp_gf2mul_tb
  import lzp_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // curve
  input  logic [DegreeWidth-1:0]  m_i,
  input  logic [DegreeWidth-1:0]  k1_i,
  input  logic [DegreeWidth-1:0]  k2_i,
  input  logic [DegreeWidth-1:0]  k3_i,
  input  logic                    pentanomial_i,
  input  logic [3:0]              folds_i,

  // request
  input  logic                    req_valid_i,
  output logic                    req_ready_o,
  input  logic [UnitOpWidth-1:0]  op_i,
  input  reg_addr_t               dst_i,
  input  logic                    acc_i,
  input  logic [1:0]              csel_i,
  input  operand_t                a_i,
  input  operand_t                b_i,

  // response
  output logic                    rsp_valid_o,
  output reg_addr_t               rsp_dst_o,
  output logic                    rsp_wen_o,
  output logic                    rsp_secret_o,
  output logic [FlagWidth-1:0]    rsp_flags_o,
  output operand_t                rsp_data_o,

  output logic [LatencyWidth-1:0] lat_mul_o,
  output logic [LatencyWidth-1:0] lat_sqr_o
);

  lzp_curve_t  curve;
  lzp_dp_req_t req;
  lzp_dp_rsp_t rsp;

  always_comb begin
    curve             = '0;
    curve.valid       = 1'b1;
    curve.field       = FIELD_BINARY;
    curve.m           = m_i;
    curve.k1          = k1_i;
    curve.k2          = k2_i;
    curve.k3          = k3_i;
    curve.pentanomial = pentanomial_i;
    curve.folds       = folds_i;
  end

  always_comb begin
    req      = '0;
    req.op   = op_i;
    req.ctx  = CTX_BIN;
    req.dst  = dst_i;
    req.acc  = acc_i;
    req.csel = csel_i;
    req.a    = a_i;
    req.b    = b_i;
  end

  lzp_gf2mul u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .curve_i    (curve),
    .req_valid_i(req_valid_i),
    .req_ready_o(req_ready_o),
    .req_i      (req),
    .rsp_valid_o(rsp_valid_o),
    .rsp_o      (rsp),
    .lat_mul_o  (lat_mul_o),
    .lat_sqr_o  (lat_sqr_o)
  );

  assign rsp_dst_o    = rsp.dst;
  assign rsp_wen_o    = rsp.wen;
  assign rsp_secret_o = rsp.secret;
  assign rsp_flags_o  = rsp.flags;
  assign rsp_data_o   = rsp.data;

endmodule
