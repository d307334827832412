// =============================================================================
// lzp_gfpmul.sv : word-serial Montgomery multiplier
// =============================================================================

module lzp_gfpmul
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

  // issue-to-use latency of a product in each context
  output logic [LatencyWidth-1:0] lat_p_o,
  output logic [LatencyWidth-1:0] lat_n_o
);
endmodule
