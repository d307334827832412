// =============================================================================
// lzp_host.sv : registers, job rings, ring selection, completions, interrupts
// =============================================================================

module lzp_host
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg        = LzpCfg,
  parameter type      axil_req_t = lzp_axil_req_t,
  parameter type      axil_rsp_t = lzp_axil_rsp_t
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  input  axil_req_t                axil_req_i,
  output axil_rsp_t                axil_rsp_o,
  output logic                     irq_o,

  // descriptor fetch and completion writes through lzp_dma
  output logic                     fetch_valid_o,
  input  logic                     fetch_ready_i,
  output lzp_fetch_req_t           fetch_req_o,
  input  logic                     fetch_rsp_valid_i,
  input  lzp_fetch_rsp_t           fetch_rsp_i,
  output logic                     cplw_valid_o,
  input  logic                     cplw_ready_i,
  output lzp_cplw_req_t            cplw_req_o,
  input  logic                     cplw_rsp_valid_i,
  input  lzp_cplw_rsp_t            cplw_rsp_i,
  input  logic [Cfg.NumRings-1:0]  dma_ring_busy_i,

  // sequencer
  output logic                     job_valid_o,
  input  logic                     job_ready_i,
  output lzp_job_t                 job_o,
  input  logic                     done_valid_i,
  output logic                     done_ready_o,
  input  lzp_done_t                done_i,
  input  logic                     quiet_i,
  input  logic                     engine_idle_i,
  output logic [Cfg.NumRings-1:0]  kill_o,
  output logic [Cfg.NumRings-1:0]  curve_perm_o,
  output logic [31:0]              ent_timeout_o,

  // key window, zeroize and ring resets to lzp_keystore
  output logic                     hkey_valid_o,
  input  logic                     hkey_ready_i,
  output slot_t                    hkey_slot_o,
  output ring_t                    hkey_ring_o,
  output operand_t                 hkey_data_o,
  input  logic                     hkey_done_i,
  input  logic                     hkey_ok_i,
  output logic                     zero_valid_o,
  output slot_t                    zero_slot_o,
  output logic [Cfg.NumRings-1:0]  ring_reset_o,

  // status
  input  logic [Cfg.NumSlots-1:0]  slot_valid_i,
  input  logic [Cfg.NumSlots-1:0]  slot_scrub_i,
  input  ring_t                    slot_owner_i [Cfg.NumSlots],
  input  logic                     scrub_done_i,
  input  logic [Cfg.NumCurves-1:0] curve_valid_i
);
endmodule
