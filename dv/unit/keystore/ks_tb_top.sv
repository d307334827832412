// =============================================================================
// ks_tb_top.sv : keystore with flat ports for the testbench
// =============================================================================

module ks_tb_top
  import lzp_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  input  logic                   hkey_valid_i,
  output logic                   hkey_ready_o,
  input  slot_t                  hkey_slot_i,
  input  ring_t                  hkey_ring_i,
  input  logic [13:0]            hkey_meta_i,
  input  operand_t               hkey_data_i,
  output logic                   hkey_done_o,
  output logic                   hkey_ok_o,

  input  logic                   skey_valid_i,
  output logic                   skey_ready_o,
  input  slot_t                  skey_slot_i,
  input  ring_t                  skey_ring_i,
  input  logic [13:0]            skey_meta_i,
  input  logic [WordWidth-1:0]   skey_data_i,
  input  logic                   skey_last_i,
  output logic                   skey_rsp_valid_o,
  output logic [1:0]             skey_rsp_status_o,

  input  logic                   zero_valid_i,
  input  slot_t                  zero_slot_i,
  input  logic [15:0]            ring_reset_i,

  input  logic                   job_active_i,
  input  ring_t                  job_ring_i,
  input  slot_t                  job_slot_i,
  input  logic [5:0]             job_curve_i,
  input  logic [4:0]             job_span_len_i,
  input  logic                   fault_zero_i,
  output logic                   job_slot_lost_o,

  input  logic                   req_valid_i,
  output logic                   req_ready_o,
  input  logic [UnitOpWidth-1:0] req_op_i,
  input  reg_addr_t              req_dst_i,
  input  operand_t               req_a_i,
  input  logic [ImmWidth-1:0]    req_imm_i,
  input  logic [11:0]            req_b_i,
  output logic                   rsp_valid_o,
  input  logic                   rsp_ready_i,
  output reg_addr_t              rsp_dst_o,
  output logic                   rsp_wen_o,
  output logic                   rsp_secret_o,
  output logic [FlagWidth-1:0]   rsp_flags_o,
  output operand_t               rsp_data_o,

  input  logic                   span_flush_i,
  output logic                   span_rd_valid_o,
  input  logic                   span_rd_ready_i,
  output logic [255:0]           span_rd_data_o,
  output logic                   span_rd_last_o,
  input  logic                   span_wr_valid_i,
  output logic                   span_wr_ready_o,
  input  logic [255:0]           span_wr_data_i,
  input  logic                   span_wr_last_i,

  output logic [63:0]            slot_valid_o,
  output logic [63:0]            slot_scrub_o,
  output logic [255:0]           slot_owner_o,
  output logic [15:0]            entry_bound_o,
  output logic                   scrub_done_o
);

  lzp_skey_req_t skey;
  lzp_skey_status_e skey_status;
  lzp_dp_req_t   req;
  lzp_dp_rsp_t   rsp;
  lzp_ks_word_t  span_rd;
  lzp_ks_word_t  span_wr;
  ring_t         owner [64];

  always_comb begin
    skey      = '0;
    skey.slot = skey_slot_i;
    skey.ring = skey_ring_i;
    skey.meta = skey_meta_i;
    skey.data = skey_data_i;
    skey.last = skey_last_i;
    req       = '0;
    req.op    = req_op_i;
    req.dst   = req_dst_i;
    req.a     = req_a_i;
    req.imm   = req_imm_i;
    req.b     = operand_t'(req_b_i);
    span_wr.data = span_wr_data_i;
    span_wr.last = span_wr_last_i;
  end

  lzp_keystore u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .hkey_valid_i     (hkey_valid_i),
    .hkey_ready_o     (hkey_ready_o),
    .hkey_slot_i      (hkey_slot_i),
    .hkey_ring_i      (hkey_ring_i),
    .hkey_meta_i      (hkey_meta_i),
    .hkey_data_i      (hkey_data_i),
    .hkey_done_o      (hkey_done_o),
    .hkey_ok_o        (hkey_ok_o),
    .skey_valid_i     (skey_valid_i),
    .skey_ready_o     (skey_ready_o),
    .skey_i           (skey),
    .skey_rsp_valid_o (skey_rsp_valid_o),
    .skey_rsp_status_o(skey_status),
    .zero_valid_i     (zero_valid_i),
    .zero_slot_i      (zero_slot_i),
    .ring_reset_i     (ring_reset_i),
    .job_active_i     (job_active_i),
    .job_ring_i       (job_ring_i),
    .job_slot_i       (job_slot_i),
    .job_curve_i      (job_curve_i),
    .job_span_len_i   (job_span_len_i),
    .fault_zero_i     (fault_zero_i),
    .job_slot_lost_o  (job_slot_lost_o),
    .req_valid_i      (req_valid_i),
    .req_ready_o      (req_ready_o),
    .req_i            (req),
    .rsp_valid_o      (rsp_valid_o),
    .rsp_ready_i      (rsp_ready_i),
    .rsp_o            (rsp),
    .span_flush_i     (span_flush_i),
    .span_rd_valid_o  (span_rd_valid_o),
    .span_rd_ready_i  (span_rd_ready_i),
    .span_rd_o        (span_rd),
    .span_wr_valid_i  (span_wr_valid_i),
    .span_wr_ready_o  (span_wr_ready_o),
    .span_wr_i        (span_wr),
    .slot_valid_o     (slot_valid_o),
    .slot_scrub_o     (slot_scrub_o),
    .slot_owner_o     (owner),
    .entry_bound_o    (entry_bound_o),
    .scrub_done_o     (scrub_done_o)
  );

  assign skey_rsp_status_o = skey_status;
  assign rsp_dst_o         = rsp.dst;
  assign rsp_wen_o         = rsp.wen;
  assign rsp_secret_o      = rsp.secret;
  assign rsp_flags_o       = rsp.flags;
  assign rsp_data_o        = rsp.data;
  assign span_rd_data_o    = span_rd.data;
  assign span_rd_last_o    = span_rd.last;

  for (genvar s = 0; s < 64; s++) begin : gen_owner
    assign slot_owner_o[4*s+:4] = owner[s];
  end

endmodule
