// =============================================================================
// modexp_tb_top.sv : sequencer with the long-integer unit and multiplier
// =============================================================================

module modexp_tb_top
  import lzp_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // job
  input  logic                   job_valid_i,
  output logic                   job_ready_o,
  input  logic [  RingWidth-1:0] job_ring_i,
  input  logic [ IndexWidth-1:0] job_index_i,
  input  logic [DescBytes*8-1:0] job_desc_i,
  output logic                   done_valid_o,
  input  logic                   done_ready_i,
  output logic [StatusWidth-1:0] done_status_o,
  output logic [ CycleWidth-1:0] done_cycles_o,
  output logic                   quiet_o,
  output logic                   job_active_o,
  input  logic [           15:0] kill_i,

  // dispatch to the modelled transfer and entropy units
  output logic [   NumUnits-1:0] dp_valid_o,
  input  logic [   NumUnits-1:0] dp_ready_i,
  output logic [UnitOpWidth-1:0] req_op_o,
  output logic [   ImmWidth-1:0] req_imm_o,
  input  logic [   NumUnits-1:0] rsp_valid_i,
  output logic [   NumUnits-1:0] rsp_ready_o,
  input  logic [ NumUnits*4-1:0] rsp_flags_i,

  input  logic bus_error_i,
  input  logic entropy_timeout_i,
  input  logic dma_idle_i,
  output logic draw_stop_o,
  input  logic draw_cancel_i,

  // bnmem transfer port
  input  logic     bn_dma_valid_i,
  output logic     bn_dma_ready_o,
  input  logic     bn_dma_write_i,
  input  bn_addr_t bn_dma_addr_i,
  input  bn_word_t bn_dma_data_i,
  output logic     bn_dma_rsp_valid_o,
  output bn_word_t bn_dma_rsp_data_o,
  output logic     bn_dma_rsp_secret_o,

  // long instructions and products, for the trace
  output logic                     bn_push_o,
  output logic [              4:0] bn_op_o,
  output logic                     lm_push_o,
  output logic [              1:0] lm_op_o,
  output logic                     bn_idle_o,
  output logic                     bn_flush_o,
  output logic                     bn_scrub_busy_o,
  output logic                     rf_scrub_busy_o
);

  // ===========================================================================
  // Job
  // ===========================================================================

  lzp_job_t  job;
  lzp_done_t done;

  assign job.ring       = job_ring_i;
  assign job.index      = job_index_i;
  assign job.desc       = job_desc_i;
  assign done_status_o  = done.status;
  assign done_cycles_o  = done.cycles;

  // ===========================================================================
  // Register file
  // ===========================================================================

  reg_addr_t rd0_addr;
  reg_addr_t rd1_addr;
  operand_t  rd0_data;
  operand_t  rd1_data;
  logic      rd0_secret;
  logic      rd1_secret;
  logic      wr_en;
  reg_addr_t wr_addr;
  operand_t  wr_data;
  logic      wr_secret;
  logic      scrub_req;
  logic      scrub_busy;

  lzp_rf u_rf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd0_addr_i  (rd0_addr),
    .rd1_addr_i  (rd1_addr),
    .rd0_data_o  (rd0_data),
    .rd1_data_o  (rd1_data),
    .rd0_secret_o(rd0_secret),
    .rd1_secret_o(rd1_secret),
    .wr_en_i     (wr_en),
    .wr_addr_i   (wr_addr),
    .wr_data_i   (wr_data),
    .wr_secret_i (wr_secret),
    .scrub_req_i (scrub_req),
    .scrub_busy_o(scrub_busy)
  );

  assign rf_scrub_busy_o = scrub_busy;

  // ===========================================================================
  // Unit responses
  // ===========================================================================

  lzp_dp_req_t dp_req;
  lzp_dp_rsp_t dp_rsp [NumUnits];

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      dp_rsp[u]       = '0;
      dp_rsp[u].flags = rsp_flags_i[4*u+:4];
    end
  end

  assign req_op_o  = dp_req.op;
  assign req_imm_o = dp_req.imm;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic        bn_req_valid;
  logic        bn_req_ready;
  lzp_bn_req_t bn_req;
  logic        bn_rsp_valid;
  lzp_bn_rsp_t bn_rsp;
  logic        bn_idle;
  logic        bn_flush;
  logic        bn_scrub;
  logic        bn_scrub_busy;

  lzp_seq u_seq (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_valid_i      (job_valid_i),
    .job_ready_o      (job_ready_o),
    .job_i            (job),
    .done_valid_o     (done_valid_o),
    .done_ready_i     (done_ready_i),
    .done_o           (done),
    .quiet_o          (quiet_o),
    .idle_o           (),
    .kill_i           (kill_i),
    .curve_perm_i     ('0),
    .entry_bound_i    ('0),
    .job_active_o     (job_active_o),
    .job_o            (),
    .job_load_o       (),
    .load_open_o      (),
    .withdraw_o       (),
    .rf_rd0_addr_o    (rd0_addr),
    .rf_rd1_addr_o    (rd1_addr),
    .rf_rd0_data_i    (rd0_data),
    .rf_rd1_data_i    (rd1_data),
    .rf_rd0_secret_i  (rd0_secret),
    .rf_rd1_secret_i  (rd1_secret),
    .rf_wr_en_o       (wr_en),
    .rf_wr_addr_o     (wr_addr),
    .rf_wr_data_o     (wr_data),
    .rf_wr_secret_o   (wr_secret),
    .rf_scrub_o       (scrub_req),
    .rf_scrub_busy_i  (scrub_busy),
    .dp_req_o         (dp_req),
    .dp_valid_o       (dp_valid_o),
    .dp_ready_i       (dp_ready_i),
    .dp_rsp_valid_i   (rsp_valid_i),
    .dp_rsp_ready_o   (rsp_ready_o),
    .dp_rsp_i         (dp_rsp),
    .lat_g2_mul_i     (LatencyWidth'(8)),
    .lat_g2_sqr_i     (LatencyWidth'(4)),
    .lat_gp_p_i       (LatencyWidth'(8)),
    .lat_gp_n_i       (LatencyWidth'(8)),
    .scalar_valid_i   (1'b0),
    .scalar_i         ('0),
    .draw_stop_o      (draw_stop_o),
    .draw_cancel_i    (draw_cancel_i),
    .curve_i          ('0),
    .slot_lost_i      (1'b0),
    .bus_error_i      (bus_error_i),
    .store_refused_i  (1'b0),
    .entropy_timeout_i(entropy_timeout_i),
    .dma_idle_i       (dma_idle_i),
    .fault_zero_o     (),
    .bn_req_valid_o   (bn_req_valid),
    .bn_req_ready_i   (bn_req_ready),
    .bn_req_o         (bn_req),
    .bn_rsp_valid_i   (bn_rsp_valid),
    .bn_rsp_i         (bn_rsp),
    .bn_idle_i        (bn_idle),
    .bn_flush_o       (bn_flush),
    .bn_scrub_o       (bn_scrub),
    .bn_scrub_busy_i  (bn_scrub_busy)
  );

  // ===========================================================================
  // Long-integer unit and multiplier
  // ===========================================================================

  logic            long_valid;
  logic            long_ready;
  lzp_lm_req_t     long_req;
  logic            long_rsp_valid;
  lzp_lm_rsp_t     long_rsp;
  lzp_bn_dma_req_t bn_dma_req;
  lzp_bn_dma_rsp_t bn_dma_rsp;

  assign bn_dma_req.write  = bn_dma_write_i;
  assign bn_dma_req.addr   = bn_dma_addr_i;
  assign bn_dma_req.secret = 1'b0;
  assign bn_dma_req.data   = bn_dma_data_i;

  lzp_bn u_bn (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .req_valid_i      (bn_req_valid),
    .req_ready_o      (bn_req_ready),
    .req_i            (bn_req),
    .rsp_valid_o      (bn_rsp_valid),
    .rsp_o            (bn_rsp),
    .idle_o           (bn_idle),
    .flush_i          (bn_flush),
    .scrub_i          (bn_scrub),
    .scrub_busy_o     (bn_scrub_busy),
    .lm_valid_o       (long_valid),
    .lm_ready_i       (long_ready),
    .lm_req_o         (long_req),
    .lm_rsp_valid_i   (long_rsp_valid),
    .lm_rsp_i         (long_rsp),
    .dma_valid_i      (bn_dma_valid_i),
    .dma_ready_o      (bn_dma_ready_o),
    .dma_req_i        (bn_dma_req),
    .dma_rsp_valid_o  (bn_dma_rsp_valid_o),
    .dma_rsp_o        (bn_dma_rsp),
    .span_valid_i     (1'b0),
    .span_i           ('0),
    .span_rsp_valid_o (),
    .span_secret_o    ()
  );

  lzp_gfpmul u_gfpmul (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .curve_i         ('0),
    .req_valid_i     (1'b0),
    .req_ready_o     (),
    .req_i           ('0),
    .rsp_valid_o     (),
    .rsp_o           (),
    .lat_p_o         (),
    .lat_n_o         (),
    .long_req_valid_i(long_valid),
    .long_req_ready_o(long_ready),
    .long_req_i      (long_req),
    .long_rsp_valid_o (long_rsp_valid),
    .long_rsp_o       (long_rsp),
    .long_scrub_i     (bn_scrub),
    .long_scrub_busy_o()
  );

  assign bn_dma_rsp_data_o   = bn_dma_rsp.data;
  assign bn_dma_rsp_secret_o = bn_dma_rsp.secret;
  assign bn_push_o           = bn_req_valid && bn_req_ready;
  assign bn_op_o             = bn_req.op;
  assign lm_push_o           = long_valid && long_ready;
  assign lm_op_o             = long_req.op;
  assign bn_idle_o           = bn_idle;
  assign bn_flush_o          = bn_flush;
  assign bn_scrub_busy_o     = bn_scrub_busy;

endmodule
