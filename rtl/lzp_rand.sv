// =============================================================================
// lzp_rand.sv : entropy port, nonce draws and scalar blinding
// =============================================================================

module lzp_rand
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg   = LzpCfg,
  parameter type      req_t = lzp_dp_req_t,
  parameter type      rsp_t = lzp_dp_rsp_t
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // entropy source
  input  logic                 ent_valid_i,
  input  logic [WordWidth-1:0] ent_data_i,
  output logic                 ent_ready_o,

  input  lzp_curve_t           curve_i,
  input  logic [31:0]          timeout_i,

  input  logic                 req_valid_i,
  output logic                 req_ready_o,
  input  req_t                 req_i,

  output logic                 rsp_valid_o,
  input  logic                 rsp_ready_i,
  output rsp_t                 rsp_o,

  // blinded scalar for the sequencer's scalar registers
  output logic                 scalar_valid_o,
  output lzp_scalar_rsp_t      scalar_o,

  // no entropy word within the timeout
  output logic                 timeout_o
);
endmodule
