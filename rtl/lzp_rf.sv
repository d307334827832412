// =============================================================================
// lzp_rf.sv : operand register file, 32 x 576, 2R1W
// =============================================================================

module lzp_rf
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg = LzpCfg
) (
  input  logic      clk_i,
  input  logic      rst_ni,

  // read ports, address in cycle t, data in cycle t+1
  input  reg_addr_t rd0_addr_i,
  input  reg_addr_t rd1_addr_i,
  output operand_t  rd0_data_o,
  output operand_t  rd1_data_o,
  output logic      rd0_secret_o,
  output logic      rd1_secret_o,

  // write port
  input  logic      wr_en_i,
  input  reg_addr_t wr_addr_i,
  input  operand_t  wr_data_i,
  input  logic      wr_secret_i,

  // scrub all entries to zero and clear tags
  input  logic      scrub_req_i,
  output logic      scrub_busy_o
);
endmodule
