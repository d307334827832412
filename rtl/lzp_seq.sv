// =============================================================================
// lzp_seq.sv : microcoded job sequencer
// =============================================================================

module lzp_seq
  import lzp_pkg::*;
  import lzp_seq_pkg::*;
#(
  parameter lzp_cfg_t Cfg   = LzpCfg,
  parameter type      req_t = lzp_dp_req_t,
  parameter type      rsp_t = lzp_dp_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,

  // jobs from the host unit
  input  logic      job_valid_i,
  output logic      job_ready_o,
  input  lzp_job_t  job_i,
  output logic      done_valid_o,
  input  logic      done_ready_i,
  output lzp_done_t done_o,
  output logic      quiet_o,
  output logic      idle_o,

  // controls from the host unit
  input logic [ Cfg.NumRings-1:0] kill_i,
  input logic [ Cfg.NumRings-1:0] curve_perm_i,
  input logic [Cfg.NumCurves-1:0] entry_bound_i,

  // running job, seen by the other units
  output logic     job_active_o,
  output lzp_job_t job_o,
  output logic     job_load_o,
  output logic     load_open_o,
  output logic     withdraw_o,

  // register file
  output reg_addr_t rf_rd0_addr_o,
  output reg_addr_t rf_rd1_addr_o,
  input  operand_t  rf_rd0_data_i,
  input  operand_t  rf_rd1_data_i,
  input  logic      rf_rd0_secret_i,
  input  logic      rf_rd1_secret_i,
  output logic      rf_wr_en_o,
  output reg_addr_t rf_wr_addr_o,
  output operand_t  rf_wr_data_o,
  output logic      rf_wr_secret_o,
  output logic      rf_scrub_o,
  input  logic      rf_scrub_busy_i,

  // dispatch to the units, one shared request bus
  output req_t                dp_req_o,
  output logic [NumUnits-1:0] dp_valid_o,
  input  logic [NumUnits-1:0] dp_ready_i,
  input  logic [NumUnits-1:0] dp_rsp_valid_i,
  output logic [NumUnits-1:0] dp_rsp_ready_o,
  input  rsp_t                dp_rsp_i      [NumUnits],

  // fixed latencies of the multipliers for the current curve
  input logic [LatencyWidth-1:0] lat_g2_mul_i,
  input logic [LatencyWidth-1:0] lat_g2_sqr_i,
  input logic [LatencyWidth-1:0] lat_gp_p_i,
  input logic [LatencyWidth-1:0] lat_gp_n_i,

  // blinded scalars from lzp_rand
  input logic            scalar_valid_i,
  input lzp_scalar_rsp_t scalar_i,

  // a stop that cancels a waiting draw, and the draw it cancelled
  output logic draw_stop_o,
  input  logic draw_cancel_i,

  // curve parameters of the running job
  input lzp_curve_t curve_i,

  // events that end a job early
  input  logic slot_lost_i,
  input  logic bus_error_i,
  input  logic store_refused_i,
  input  logic entropy_timeout_i,
  input  logic dma_idle_i,
  output logic fault_zero_o,

  // long-integer unit
  output logic        bn_req_valid_o,
  input  logic        bn_req_ready_i,
  output lzp_bn_req_t bn_req_o,
  input  logic        bn_rsp_valid_i,
  input  lzp_bn_rsp_t bn_rsp_i,
  input  logic        bn_idle_i,
  output logic        bn_flush_o,
  output logic        bn_scrub_o,
  input  logic        bn_scrub_busy_i
);

  // ===========================================================================
  // Job control
  // ===========================================================================

  lzp_opcode_e entry_opcode;
  pc_t         entry_pc;
  logic        entry_valid;
  logic        start;
  pc_t         start_pc;
  logic        stop;
  logic        prog_end;
  lzp_status_e prog_status;
  logic        drained;
  logic        key_used;
  logic        clear;
  logic        long_job;

  lzp_seq_ctrl #(
    .Cfg(Cfg)
  ) u_ctrl (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_valid_i      (job_valid_i),
    .job_ready_o      (job_ready_o),
    .job_i            (job_i),
    .done_valid_o     (done_valid_o),
    .done_ready_i     (done_ready_i),
    .done_o           (done_o),
    .idle_o           (idle_o),
    .kill_i           (kill_i),
    .curve_perm_i     (curve_perm_i),
    .entry_bound_i    (entry_bound_i),
    .job_active_o     (job_active_o),
    .job_o            (job_o),
    .job_load_o       (job_load_o),
    .load_open_o      (load_open_o),
    .curve_i          (curve_i),
    .entry_opcode_o   (entry_opcode),
    .entry_pc_i       (entry_pc),
    .entry_valid_i    (entry_valid),
    .start_o          (start),
    .start_pc_o       (start_pc),
    .stop_o           (stop),
    .draw_stop_o      (draw_stop_o),
    .end_i            (prog_end),
    .end_status_i     (prog_status),
    .drained_i        (drained),
    .key_used_i       (key_used),
    .clear_o          (clear),
    .rf_scrub_o       (rf_scrub_o),
    .rf_scrub_busy_i  (rf_scrub_busy_i),
    .slot_lost_i      (slot_lost_i),
    .bus_error_i      (bus_error_i),
    .store_refused_i  (store_refused_i),
    .entropy_timeout_i(entropy_timeout_i),
    .dma_idle_i       (dma_idle_i),
    .fault_zero_o     (fault_zero_o),
    .withdraw_o       (withdraw_o),
    .long_job_o       (long_job),
    .bn_idle_i        (bn_idle_i),
    .bn_flush_o       (bn_flush_o),
    .bn_scrub_o       (bn_scrub_o),
    .bn_scrub_busy_i  (bn_scrub_busy_i)
  );

  // ===========================================================================
  // Long lengths
  // ===========================================================================

  lzp_long_len_t long_len[Cfg.LongContexts];

  lzp_seq_length #(
    .Cfg(Cfg)
  ) u_length (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .load_i(job_valid_i && job_ready_o),
    .desc_i(job_i.desc),
    .len_o (long_len)
  );

  // ===========================================================================
  // Microcode
  // ===========================================================================

  pc_t         rom_addr;
  lzp_uinstr_t rom_data;

  lzp_seq_rom u_rom (
    .addr_i       (rom_addr),
    .data_o       (rom_data),
    .opcode_i     (entry_opcode),
    .field_i      (curve_i.field),
    .entry_o      (entry_pc),
    .entry_valid_o(entry_valid)
  );

  // ===========================================================================
  // Scalar registers
  // ===========================================================================

  logic           swap;
  logic     [1:0] scalar_bit;
  logic           scalar_step;
  logic           scalar_load;
  logic           scalar_load_sel;
  operand_t       scalar_load_data;

  lzp_seq_scalar #(
    .Cfg(Cfg)
  ) u_scalar (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear),
    .length_i     (curve_i.ladder_len),
    .blind_valid_i(scalar_valid_i),
    .blind_i      (scalar_i),
    .load_i       (scalar_load),
    .load_sel_i   (scalar_load_sel),
    .load_data_i  (scalar_load_data),
    .step_i       (scalar_step),
    .swap_o       (swap),
    .bit_o        (scalar_bit)
  );

  // ===========================================================================
  // Issue
  // ===========================================================================

  lzp_seq_issue #(
    .Cfg  (Cfg),
    .req_t(req_t),
    .rsp_t(rsp_t)
  ) u_issue (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (start),
    .entry_i           (start_pc),
    .stop_i            (stop),
    .draw_cancel_i     (draw_cancel_i),
    .end_o             (prog_end),
    .end_status_o      (prog_status),
    .drained_o         (drained),
    .key_used_o        (key_used),
    .quiet_o           (quiet_o),
    .job_i             (job_o),
    .curve_i           (curve_i),
    .rom_addr_o        (rom_addr),
    .rom_data_i        (rom_data),
    .swap_i            (swap),
    .scalar_bit_i      (scalar_bit),
    .scalar_step_o     (scalar_step),
    .scalar_load_o     (scalar_load),
    .scalar_load_sel_o (scalar_load_sel),
    .scalar_load_data_o(scalar_load_data),
    .scalar_valid_i    (scalar_valid_i),
    .rf_rd0_addr_o     (rf_rd0_addr_o),
    .rf_rd1_addr_o     (rf_rd1_addr_o),
    .rf_rd0_data_i     (rf_rd0_data_i),
    .rf_rd1_data_i     (rf_rd1_data_i),
    .rf_rd0_secret_i   (rf_rd0_secret_i),
    .rf_rd1_secret_i   (rf_rd1_secret_i),
    .rf_wr_en_o        (rf_wr_en_o),
    .rf_wr_addr_o      (rf_wr_addr_o),
    .rf_wr_data_o      (rf_wr_data_o),
    .rf_wr_secret_o    (rf_wr_secret_o),
    .dp_req_o          (dp_req_o),
    .dp_valid_o        (dp_valid_o),
    .dp_ready_i        (dp_ready_i),
    .dp_rsp_valid_i    (dp_rsp_valid_i),
    .dp_rsp_ready_o    (dp_rsp_ready_o),
    .dp_rsp_i          (dp_rsp_i),
    .lat_g2_mul_i      (lat_g2_mul_i),
    .lat_g2_sqr_i      (lat_g2_sqr_i),
    .lat_gp_p_i        (lat_gp_p_i),
    .lat_gp_n_i        (lat_gp_n_i),
    .long_job_i        (long_job),
    .long_len_i        (long_len),
    .bn_req_valid_o    (bn_req_valid_o),
    .bn_req_ready_i    (bn_req_ready_i),
    .bn_req_o          (bn_req_o),
    .bn_rsp_valid_i    (bn_rsp_valid_i),
    .bn_rsp_i          (bn_rsp_i),
    .bn_idle_i         (bn_idle_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_dispatch_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !job_active_o |-> dp_valid_o == '0 && !rf_wr_en_o);
  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_ready_i |=> !done_valid_o);
  a_quiet_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_o |-> job_active_o);
`endif

endmodule
