// =============================================================================
// lzp_keystore.sv : 64 write-only key slots
// =============================================================================

module lzp_keystore
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg   = LzpCfg,
  parameter type      req_t = lzp_dp_req_t,
  parameter type      rsp_t = lzp_dp_rsp_t
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // host key window commit
  input  logic                    hkey_valid_i,
  output logic                    hkey_ready_o,
  input  slot_t                   hkey_slot_i,
  input  ring_t                   hkey_ring_i,
  input  operand_t                hkey_data_i,
  output logic                    hkey_done_o,
  output logic                    hkey_ok_o,

  // secure key load port
  input  logic                    skey_valid_i,
  output logic                    skey_ready_o,
  input  lzp_skey_req_t           skey_i,
  output logic                    skey_rsp_valid_o,
  output lzp_skey_status_e        skey_rsp_status_o,

  // zeroize command and ring resets
  input  logic                    zero_valid_i,
  input  slot_t                   zero_slot_i,
  input  logic [Cfg.NumRings-1:0] ring_reset_i,

  // running job
  input  logic                    job_active_i,
  input  ring_t                   job_ring_i,
  input  slot_t                   job_slot_i,
  input  logic                    fault_zero_i,
  output logic                    job_slot_lost_o,

  // sequencer reads (KS_READ) and keygen writes (KS_WRITE)
  input  logic                    req_valid_i,
  output logic                    req_ready_o,
  input  req_t                    req_i,
  output logic                    rsp_valid_o,
  input  logic                    rsp_ready_i,
  output rsp_t                    rsp_o,

  // status for the register map
  output logic [Cfg.NumSlots-1:0] slot_valid_o,
  output logic [Cfg.NumSlots-1:0] slot_scrub_o,
  output ring_t                   slot_owner_o [Cfg.NumSlots],
  output logic                    scrub_done_o
);
endmodule
