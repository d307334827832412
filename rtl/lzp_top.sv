// =============================================================================
// lzp_top.sv : Lanzhou-PKA top level
// =============================================================================

module lzp_top
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg        = LzpCfg,
  parameter type      axil_req_t = lzp_axil_req_t,
  parameter type      axil_rsp_t = lzp_axil_rsp_t,
  parameter type      axi_req_t  = lzp_axi_req_t,
  parameter type      axi_rsp_t  = lzp_axi_rsp_t,
  parameter type      skey_req_t = lzp_skey_req_t
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // register port
  input  axil_req_t            axil_req_i,
  output axil_rsp_t            axil_rsp_o,

  // memory port
  output axi_req_t             axi_req_o,
  input  axi_rsp_t             axi_rsp_i,

  // entropy source
  input  logic                 ent_valid_i,
  input  logic [WordWidth-1:0] ent_data_i,
  output logic                 ent_ready_o,

  // secure key load port
  input  logic                 skey_valid_i,
  input  skey_req_t            skey_i,
  output logic                 skey_ready_o,
  output logic                 skey_rsp_valid_o,
  output lzp_skey_status_e     skey_rsp_status_o,

  output logic                 irq_o
);
endmodule
