// =============================================================================
// lzp_curvetab.sv : curve parameter table, 16 entries
// =============================================================================

module lzp_curvetab
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg   = LzpCfg,
  parameter type      req_t = lzp_dp_req_t,
  parameter type      rsp_t = lzp_dp_rsp_t
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // running job
  input  logic                     job_active_i,
  input  logic                     job_load_i,
  input  curve_idx_t               job_curve_i,

  // sequencer access
  input  logic                     req_valid_i,
  output logic                     req_ready_o,
  input  req_t                     req_i,
  output logic                     rsp_valid_o,
  input  logic                     rsp_ready_i,
  output rsp_t                     rsp_o,

  // parameters of the job's curve, or of the entry being loaded
  output lzp_curve_t               curve_o,
  output logic [Cfg.NumCurves-1:0] valid_o
);
endmodule
