// =============================================================================
// lzp_dma.sv : 128-bit AXI4 manager
// =============================================================================

module lzp_dma
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg        = LzpCfg,
  parameter type      axi_req_t  = lzp_axi_req_t,
  parameter type      axi_rsp_t  = lzp_axi_rsp_t,
  parameter type      req_t      = lzp_dp_req_t,
  parameter type      rsp_t      = lzp_dp_rsp_t
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,

  output axi_req_t                axi_req_o,
  input  axi_rsp_t                axi_rsp_i,

  // descriptor fetch
  input  logic                    fetch_valid_i,
  output logic                    fetch_ready_o,
  input  lzp_fetch_req_t          fetch_req_i,
  output logic                    fetch_rsp_valid_o,
  output lzp_fetch_rsp_t          fetch_rsp_o,

  // completion record write
  input  logic                    cplw_valid_i,
  output logic                    cplw_ready_o,
  input  lzp_cplw_req_t           cplw_req_i,
  output logic                    cplw_rsp_valid_o,
  output lzp_cplw_rsp_t           cplw_rsp_o,

  // running job
  input  logic                    job_active_i,
  input  lzp_job_t                job_i,
  input  lzp_curve_t              curve_i,

  // sequencer loads (DM_LOAD) and stores (DM_STORE)
  input  logic                    req_valid_i,
  output logic                    req_ready_o,
  input  req_t                    req_i,
  output logic                    rsp_valid_o,
  input  logic                    rsp_ready_i,
  output rsp_t                    rsp_o,

  // job traffic state
  output logic                    job_idle_o,
  output logic                    bus_error_o,
  output logic                    store_refused_o,
  output logic [Cfg.NumRings-1:0] ring_busy_o
);
endmodule
