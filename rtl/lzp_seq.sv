// =============================================================================
// lzp_seq.sv : microcoded job sequencer
// =============================================================================

module lzp_seq
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg   = LzpCfg,
  parameter type      req_t = lzp_dp_req_t,
  parameter type      rsp_t = lzp_dp_rsp_t
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // jobs from the host unit
  input  logic                    job_valid_i,
  output logic                    job_ready_o,
  input  lzp_job_t                job_i,
  output logic                    done_valid_o,
  input  logic                    done_ready_i,
  output lzp_done_t               done_o,
  output logic                    quiet_o,
  output logic                    idle_o,

  // controls from the host unit
  input  logic [Cfg.NumRings-1:0] kill_i,
  input  logic [Cfg.NumRings-1:0] curve_perm_i,

  // running job, seen by the other units
  output logic                    job_active_o,
  output lzp_job_t                job_o,
  output logic                    job_load_o,

  // register file
  output reg_addr_t               rf_rd0_addr_o,
  output reg_addr_t               rf_rd1_addr_o,
  input  operand_t                rf_rd0_data_i,
  input  operand_t                rf_rd1_data_i,
  input  logic                    rf_rd0_secret_i,
  input  logic                    rf_rd1_secret_i,
  output logic                    rf_wr_en_o,
  output reg_addr_t               rf_wr_addr_o,
  output operand_t                rf_wr_data_o,
  output logic                    rf_wr_secret_o,
  output logic                    rf_scrub_o,
  input  logic                    rf_scrub_busy_i,

  // dispatch to the units, one shared request bus
  output req_t                    dp_req_o,
  output logic [NumUnits-1:0]     dp_valid_o,
  input  logic [NumUnits-1:0]     dp_ready_i,
  input  logic [NumUnits-1:0]     dp_rsp_valid_i,
  output logic [NumUnits-1:0]     dp_rsp_ready_o,
  input  rsp_t                    dp_rsp_i [NumUnits],

  // fixed latencies of the multipliers for the current curve
  input  logic [LatencyWidth-1:0] lat_g2_mul_i,
  input  logic [LatencyWidth-1:0] lat_g2_sqr_i,
  input  logic [LatencyWidth-1:0] lat_gp_p_i,
  input  logic [LatencyWidth-1:0] lat_gp_n_i,

  // blinded scalars from lzp_rand
  input  logic                    scalar_valid_i,
  input  lzp_scalar_rsp_t         scalar_i,

  // curve parameters of the running job
  input  lzp_curve_t              curve_i,

  // events that end a job early
  input  logic                    slot_lost_i,
  input  logic                    bus_error_i,
  input  logic                    store_refused_i,
  input  logic                    entropy_timeout_i,
  input  logic                    dma_idle_i,
  output logic                    fault_zero_o
);
endmodule
