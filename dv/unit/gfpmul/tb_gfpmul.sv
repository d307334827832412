// =============================================================================
// tb_gfpmul.sv : flat-port wrapper of lzp_gfpmul for the C++ testbench
// =============================================================================

module tb_gfpmul
  import lzp_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  input  logic [3:0]              p_words_i,
  input  logic [3:0]              n_words_i,
  input  logic [WordWidth-1:0]    p_n0inv_i,
  input  logic [WordWidth-1:0]    n_n0inv_i,

  input  logic                    req_valid_i,
  output logic                    req_ready_o,
  input  logic [UnitOpWidth-1:0]  req_op_i,
  input  logic [1:0]              req_ctx_i,
  input  reg_addr_t               req_dst_i,
  input  logic [ImmWidth-1:0]     req_imm_i,
  input  operand_t                req_a_i,
  input  operand_t                req_b_i,

  output logic                    rsp_valid_o,
  output reg_addr_t               rsp_dst_o,
  output logic                    rsp_wen_o,
  output logic                    rsp_secret_o,
  output logic [FlagWidth-1:0]    rsp_flags_o,
  output operand_t                rsp_data_o,

  output logic [LatencyWidth-1:0] lat_p_o,
  output logic [LatencyWidth-1:0] lat_n_o
);

  lzp_curve_t  curve;
  lzp_dp_req_t req;
  lzp_dp_rsp_t rsp;

  // fields the multiplier must ignore carry fixed junk
  always_comb begin
    curve             = '1;
    curve.p_words     = p_words_i;
    curve.n_words     = n_words_i;
    curve.p_n0inv     = p_n0inv_i;
    curve.n_n0inv     = n_n0inv_i;

    req               = '0;
    req.op            = req_op_i;
    req.ctx           = lzp_ctx_e'(req_ctx_i);
    req.dst           = req_dst_i;
    req.acc           = req_imm_i[0];
    req.csel          = req_imm_i[2:1];
    req.swap          = req_imm_i[3];
    req.imm           = req_imm_i;
    req.a_secret      = req_imm_i[4];
    req.b_secret      = req_imm_i[5];
    req.a             = req_a_i;
    req.b             = req_b_i;
  end

  lzp_gfpmul u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .curve_i    (curve),
    .req_valid_i(req_valid_i),
    .req_ready_o(req_ready_o),
    .req_i      (req),
    .rsp_valid_o(rsp_valid_o),
    .rsp_o      (rsp),
    .lat_p_o    (lat_p_o),
    .lat_n_o    (lat_n_o),
    .long_req_valid_i(1'b0),
    .long_req_ready_o(),
    .long_req_i      ('0),
    .long_rsp_valid_o(),
    .long_rsp_o      (),
    .long_scrub_i    (1'b0),
    .long_scrub_busy_o()
  );

  assign rsp_dst_o    = rsp.dst;
  assign rsp_wen_o    = rsp.wen;
  assign rsp_secret_o = rsp.secret;
  assign rsp_flags_o  = rsp.flags;
  assign rsp_data_o   = rsp.data;

endmodule
