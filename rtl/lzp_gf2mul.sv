// =============================================================================
// lzp_gf2mul.sv : GF(2^m) multiplier and squarer
// =============================================================================

module lzp_gf2mul
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg   = LzpCfg,
  parameter type      req_t = lzp_dp_req_t,
  parameter type      rsp_t = lzp_dp_rsp_t
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,

  input  lzp_curve_t              curve_i,

  input  logic                    req_valid_i,
  output logic                    req_ready_o,
  input  req_t                    req_i,

  output logic                    rsp_valid_o,
  output rsp_t                    rsp_o,

  // issue-to-use latency for the current curve
  output logic [LatencyWidth-1:0] lat_mul_o,
  output logic [LatencyWidth-1:0] lat_sqr_o
);
endmodule
