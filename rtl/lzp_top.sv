// =============================================================================
// lzp_top.sv : Lanzhou-PKA top level
// =============================================================================

module lzp_top
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg        = LzpCfg,
  parameter type      axil_req_t = lzp_axil_req_t,
  parameter type      axil_rsp_t = lzp_axil_rsp_t,
  parameter type      axi_req_t  = lzp_axi_req_t,
  parameter type      axi_rsp_t  = lzp_axi_rsp_t,
  parameter type      skey_req_t = lzp_skey_req_t
) (
  input logic clk_i,
  input logic rst_ni,

  // register port
  input  axil_req_t axil_req_i,
  output axil_rsp_t axil_rsp_o,

  // memory port
  output axi_req_t axi_req_o,
  input  axi_rsp_t axi_rsp_i,

  // entropy source
  input  logic                 ent_valid_i,
  input  logic [WordWidth-1:0] ent_data_i,
  output logic                 ent_ready_o,

  // secure key load port
  input  logic             skey_valid_i,
  input  skey_req_t        skey_i,
  output logic             skey_ready_o,
  output logic             skey_rsp_valid_o,
  output lzp_skey_status_e skey_rsp_status_o,

  output logic irq_o
);

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // host and DMA client ports
  logic                                 fetch_valid;
  logic                                 fetch_ready;
  lzp_fetch_req_t                       fetch_req;
  logic                                 fetch_rsp_valid;
  lzp_fetch_rsp_t                       fetch_rsp;
  logic                                 cplw_valid;
  logic                                 cplw_ready;
  lzp_cplw_req_t                        cplw_req;
  logic                                 cplw_rsp_valid;
  lzp_cplw_rsp_t                        cplw_rsp;
  logic             [ Cfg.NumRings-1:0] ring_busy;

  // host and sequencer
  logic                                 job_valid;
  logic                                 job_ready;
  lzp_job_t                             job_next;
  logic                                 done_valid;
  logic                                 done_ready;
  lzp_done_t                            done;
  logic                                 quiet;
  logic                                 engine_idle;
  logic             [ Cfg.NumRings-1:0] kill;
  logic             [ Cfg.NumRings-1:0] curve_perm;
  logic             [             31:0] ent_timeout;

  // host and keystore
  logic                                 hkey_valid;
  logic                                 hkey_ready;
  slot_t                                hkey_slot;
  ring_t                                hkey_ring;
  lzp_key_meta_t                        hkey_meta;
  logic             [Cfg.NumCurves-1:0] entry_bound;
  operand_t                             hkey_data;
  logic                                 hkey_done;
  logic                                 hkey_ok;
  logic                                 zero_valid;
  slot_t                                zero_slot;
  logic             [ Cfg.NumRings-1:0] ring_reset;
  logic             [ Cfg.NumSlots-1:0] slot_valid;
  logic             [ Cfg.NumSlots-1:0] slot_scrub;
  ring_t                                slot_owner        [Cfg.NumSlots];
  logic                                 scrub_done;
  logic             [Cfg.NumCurves-1:0] curve_valid;

  // running job
  logic                                 job_active;
  lzp_job_t                             job;
  logic                                 job_load;
  logic                                 load_open;
  lzp_curve_t                           curve;
  logic                                 slot_lost;
  logic                                 fault_zero;
  logic                                 withdraw;

  // register file
  reg_addr_t                            rf_rd0_addr;
  reg_addr_t                            rf_rd1_addr;
  operand_t                             rf_rd0_data;
  operand_t                             rf_rd1_data;
  logic                                 rf_rd0_secret;
  logic                                 rf_rd1_secret;
  logic                                 rf_wr_en;
  reg_addr_t                            rf_wr_addr;
  operand_t                             rf_wr_data;
  logic                                 rf_wr_secret;
  logic                                 rf_scrub;
  logic                                 rf_scrub_busy;

  // dispatch
  lzp_dp_req_t                          dp_req;
  logic             [     NumUnits-1:0] dp_valid;
  logic             [     NumUnits-1:0] dp_ready;
  logic             [     NumUnits-1:0] dp_rsp_valid;
  logic             [     NumUnits-1:0] dp_rsp_ready;
  lzp_dp_rsp_t                          dp_rsp            [    NumUnits];

  // long-integer unit
  logic                                 bn_req_valid;
  logic                                 bn_req_ready;
  lzp_bn_req_t                          bn_req;
  logic                                 bn_rsp_valid;
  lzp_bn_rsp_t                          bn_rsp;
  logic                                 bn_idle;
  logic                                 bn_flush;
  logic                                 bn_scrub;
  logic                                 bn_scrub_busy;
  logic                                 long_scrub_busy;
  logic                                 dma_bn_valid;
  logic                                 dma_bn_ready;
  lzp_bn_dma_req_t                      dma_bn_req;
  logic                                 rand_bn_valid;
  logic                                 rand_bn_ready;
  lzp_bn_dma_req_t                      rand_bn_req;
  logic                                 bn_dma_rsp_valid;
  lzp_bn_dma_rsp_t                      bn_dma_rsp;
  logic                                 bn_span_valid;
  lzp_bn_span_req_t                     bn_span;
  logic                                 bn_span_rsp_valid;
  logic                                 bn_span_secret;

  // unit side signals
  logic             [ LatencyWidth-1:0] lat_g2_mul;
  logic             [ LatencyWidth-1:0] lat_g2_sqr;
  logic             [ LatencyWidth-1:0] lat_gp_p;
  logic             [ LatencyWidth-1:0] lat_gp_n;
  logic                                 scalar_valid;
  lzp_scalar_rsp_t                      scalar;
  logic                                 entropy_timeout;
  logic                                 draw_stop;
  logic                                 draw_cancel;
  logic                                 dma_idle;
  logic                                 bus_error;
  logic                                 store_refused;

  // The ALU takes a request in every cycle.
  assign dp_ready[int'(U_ALU)] = 1'b1;

  // fixed-latency units take no response handshake
  logic unused_rsp_ready;
  assign unused_rsp_ready = ^{dp_rsp_ready[int'(U_GF2MUL)], dp_rsp_ready[int'(U_GFPMUL)],
                              dp_rsp_ready[int'(U_ALU)]};

  // ===========================================================================
  // Host interface
  // ===========================================================================

  lzp_host #(
    .Cfg       (Cfg),
    .axil_req_t(axil_req_t),
    .axil_rsp_t(axil_rsp_t)
  ) u_host (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .axil_req_i       (axil_req_i),
    .axil_rsp_o       (axil_rsp_o),
    .irq_o            (irq_o),
    .fetch_valid_o    (fetch_valid),
    .fetch_ready_i    (fetch_ready),
    .fetch_req_o      (fetch_req),
    .fetch_rsp_valid_i(fetch_rsp_valid),
    .fetch_rsp_i      (fetch_rsp),
    .cplw_valid_o     (cplw_valid),
    .cplw_ready_i     (cplw_ready),
    .cplw_req_o       (cplw_req),
    .cplw_rsp_valid_i (cplw_rsp_valid),
    .cplw_rsp_i       (cplw_rsp),
    .dma_ring_busy_i  (ring_busy),
    .job_valid_o      (job_valid),
    .job_ready_i      (job_ready),
    .job_o            (job_next),
    .done_valid_i     (done_valid),
    .done_ready_o     (done_ready),
    .done_i           (done),
    .quiet_i          (quiet),
    .engine_idle_i    (engine_idle),
    .kill_o           (kill),
    .curve_perm_o     (curve_perm),
    .ent_timeout_o    (ent_timeout),
    .hkey_valid_o     (hkey_valid),
    .hkey_ready_i     (hkey_ready),
    .hkey_slot_o      (hkey_slot),
    .hkey_ring_o      (hkey_ring),
    .hkey_meta_o      (hkey_meta),
    .hkey_data_o      (hkey_data),
    .hkey_done_i      (hkey_done),
    .hkey_ok_i        (hkey_ok),
    .zero_valid_o     (zero_valid),
    .zero_slot_o      (zero_slot),
    .ring_reset_o     (ring_reset),
    .slot_valid_i     (slot_valid),
    .slot_scrub_i     (slot_scrub),
    .slot_owner_i     (slot_owner),
    .scrub_done_i     (scrub_done),
    .curve_valid_i    (curve_valid)
  );

  // ===========================================================================
  // Memory manager
  // ===========================================================================

  lzp_dma #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t),
    .req_t    (lzp_dp_req_t),
    .rsp_t    (lzp_dp_rsp_t)
  ) u_dma (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .axi_req_o        (axi_req_o),
    .axi_rsp_i        (axi_rsp_i),
    .fetch_valid_i    (fetch_valid),
    .fetch_ready_o    (fetch_ready),
    .fetch_req_i      (fetch_req),
    .fetch_rsp_valid_o(fetch_rsp_valid),
    .fetch_rsp_o      (fetch_rsp),
    .cplw_valid_i     (cplw_valid),
    .cplw_ready_o     (cplw_ready),
    .cplw_req_i       (cplw_req),
    .cplw_rsp_valid_o (cplw_rsp_valid),
    .cplw_rsp_o       (cplw_rsp),
    .job_active_i     (job_active),
    .job_i            (job),
    .curve_i          (curve),
    .withdraw_i       (withdraw),
    .req_valid_i      (dp_valid[int'(U_DMA)]),
    .req_ready_o      (dp_ready[int'(U_DMA)]),
    .req_i            (dp_req),
    .rsp_valid_o      (dp_rsp_valid[int'(U_DMA)]),
    .rsp_ready_i      (dp_rsp_ready[int'(U_DMA)]),
    .rsp_o            (dp_rsp[int'(U_DMA)]),
    .job_idle_o       (dma_idle),
    .bus_error_o      (bus_error),
    .store_refused_o  (store_refused),
    .ring_busy_o      (ring_busy),
    .bn_valid_o       (dma_bn_valid),
    .bn_ready_i       (dma_bn_ready),
    .bn_req_o         (dma_bn_req),
    .bn_rsp_valid_i   (bn_dma_rsp_valid),
    .bn_rsp_i         (bn_dma_rsp),
    .span_valid_o     (bn_span_valid),
    .span_o           (bn_span),
    .span_rsp_valid_i (bn_span_rsp_valid),
    .span_secret_i    (bn_span_secret)
  );

  // ===========================================================================
  // Sequencer and register file
  // ===========================================================================

  lzp_seq #(
    .Cfg  (Cfg),
    .req_t(lzp_dp_req_t),
    .rsp_t(lzp_dp_rsp_t)
  ) u_seq (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_valid_i      (job_valid),
    .job_ready_o      (job_ready),
    .job_i            (job_next),
    .done_valid_o     (done_valid),
    .done_ready_i     (done_ready),
    .done_o           (done),
    .quiet_o          (quiet),
    .idle_o           (engine_idle),
    .kill_i           (kill),
    .curve_perm_i     (curve_perm),
    .entry_bound_i    (entry_bound),
    .job_active_o     (job_active),
    .job_o            (job),
    .job_load_o       (job_load),
    .load_open_o      (load_open),
    .withdraw_o       (withdraw),
    .rf_rd0_addr_o    (rf_rd0_addr),
    .rf_rd1_addr_o    (rf_rd1_addr),
    .rf_rd0_data_i    (rf_rd0_data),
    .rf_rd1_data_i    (rf_rd1_data),
    .rf_rd0_secret_i  (rf_rd0_secret),
    .rf_rd1_secret_i  (rf_rd1_secret),
    .rf_wr_en_o       (rf_wr_en),
    .rf_wr_addr_o     (rf_wr_addr),
    .rf_wr_data_o     (rf_wr_data),
    .rf_wr_secret_o   (rf_wr_secret),
    .rf_scrub_o       (rf_scrub),
    .rf_scrub_busy_i  (rf_scrub_busy),
    .dp_req_o         (dp_req),
    .dp_valid_o       (dp_valid),
    .dp_ready_i       (dp_ready),
    .dp_rsp_valid_i   (dp_rsp_valid),
    .dp_rsp_ready_o   (dp_rsp_ready),
    .dp_rsp_i         (dp_rsp),
    .lat_g2_mul_i     (lat_g2_mul),
    .lat_g2_sqr_i     (lat_g2_sqr),
    .lat_gp_p_i       (lat_gp_p),
    .lat_gp_n_i       (lat_gp_n),
    .scalar_valid_i   (scalar_valid),
    .scalar_i         (scalar),
    .draw_stop_o      (draw_stop),
    .draw_cancel_i    (draw_cancel),
    .curve_i          (curve),
    .slot_lost_i      (slot_lost),
    .bus_error_i      (bus_error),
    .store_refused_i  (store_refused),
    .entropy_timeout_i(entropy_timeout),
    .dma_idle_i       (dma_idle),
    .fault_zero_o     (fault_zero),
    .bn_req_valid_o   (bn_req_valid),
    .bn_req_ready_i   (bn_req_ready),
    .bn_req_o         (bn_req),
    .bn_rsp_valid_i   (bn_rsp_valid),
    .bn_rsp_i         (bn_rsp),
    .bn_idle_i        (bn_idle),
    .bn_flush_o       (bn_flush),
    .bn_scrub_o       (bn_scrub),
    .bn_scrub_busy_i  (bn_scrub_busy || long_scrub_busy)
  );

  lzp_rf #(
    .Cfg(Cfg)
  ) u_rf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd0_addr_i  (rf_rd0_addr),
    .rd1_addr_i  (rf_rd1_addr),
    .rd0_data_o  (rf_rd0_data),
    .rd1_data_o  (rf_rd1_data),
    .rd0_secret_o(rf_rd0_secret),
    .rd1_secret_o(rf_rd1_secret),
    .wr_en_i     (rf_wr_en),
    .wr_addr_i   (rf_wr_addr),
    .wr_data_i   (rf_wr_data),
    .wr_secret_i (rf_wr_secret),
    .scrub_req_i (rf_scrub),
    .scrub_busy_o(rf_scrub_busy)
  );

  // ===========================================================================
  // Arithmetic units
  // ===========================================================================

  lzp_gf2mul #(
    .Cfg  (Cfg),
    .req_t(lzp_dp_req_t),
    .rsp_t(lzp_dp_rsp_t)
  ) u_gf2mul (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .curve_i    (curve),
    .req_valid_i(dp_valid[int'(U_GF2MUL)]),
    .req_ready_o(dp_ready[int'(U_GF2MUL)]),
    .req_i      (dp_req),
    .rsp_valid_o(dp_rsp_valid[int'(U_GF2MUL)]),
    .rsp_o      (dp_rsp[int'(U_GF2MUL)]),
    .lat_mul_o  (lat_g2_mul),
    .lat_sqr_o  (lat_g2_sqr)
  );

  // ===========================================================================
  // Long-integer unit
  // ===========================================================================

  logic            long_valid;
  logic            long_ready;
  lzp_lm_req_t     long_req;
  logic            long_rsp_valid;
  lzp_lm_rsp_t     long_rsp;
  logic            bn_dma_valid;
  logic            bn_dma_ready;
  lzp_bn_dma_req_t bn_dma_req;
  logic            bn_ks_ready;
  logic            bn_kout_valid;
  lzp_ks_word_t    bn_kout_word;

  // The programs never draw the blinding word during a transfer, so the two
  // writers of bnmem share its transfer port without arbitration.
  assign bn_dma_valid  = dma_bn_valid || rand_bn_valid;
  assign bn_dma_req    = rand_bn_valid ? rand_bn_req : dma_bn_req;
  assign dma_bn_ready  = bn_dma_ready && !rand_bn_valid;
  assign rand_bn_ready = bn_dma_ready;

  lzp_bn #(
    .Cfg(Cfg)
  ) u_bn (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_valid_i     (bn_req_valid),
    .req_ready_o     (bn_req_ready),
    .req_i           (bn_req),
    .rsp_valid_o     (bn_rsp_valid),
    .rsp_o           (bn_rsp),
    .idle_o          (bn_idle),
    .flush_i         (bn_flush),
    .scrub_i         (bn_scrub),
    .scrub_busy_o    (bn_scrub_busy),
    .lm_valid_o      (long_valid),
    .lm_ready_i      (long_ready),
    .lm_req_o        (long_req),
    .lm_rsp_valid_i  (long_rsp_valid),
    .lm_rsp_i        (long_rsp),
    .dma_valid_i     (bn_dma_valid),
    .dma_ready_o     (bn_dma_ready),
    .dma_req_i       (bn_dma_req),
    .dma_rsp_valid_o (bn_dma_rsp_valid),
    .dma_rsp_o       (bn_dma_rsp),
    .span_valid_i    (bn_span_valid),
    .span_i          (bn_span),
    .span_rsp_valid_o(bn_span_rsp_valid),
    .span_secret_o   (bn_span_secret),
    .ks_valid_i      (1'b0),
    .ks_ready_o      (bn_ks_ready),
    .ks_word_i       ('0),
    .kout_valid_o    (bn_kout_valid),
    .kout_ready_i    (1'b0),
    .kout_word_o     (bn_kout_word)
  );

  lzp_gfpmul #(
    .Cfg  (Cfg),
    .req_t(lzp_dp_req_t),
    .rsp_t(lzp_dp_rsp_t)
  ) u_gfpmul (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .curve_i    (curve),
    .req_valid_i(dp_valid[int'(U_GFPMUL)]),
    .req_ready_o(dp_ready[int'(U_GFPMUL)]),
    .req_i      (dp_req),
    .rsp_valid_o(dp_rsp_valid[int'(U_GFPMUL)]),
    .rsp_o      (dp_rsp[int'(U_GFPMUL)]),
    .lat_p_o    (lat_gp_p),
    .lat_n_o    (lat_gp_n),

    .long_req_valid_i (long_valid),
    .long_req_ready_o (long_ready),
    .long_req_i       (long_req),
    .long_rsp_valid_o (long_rsp_valid),
    .long_rsp_o       (long_rsp),
    .long_scrub_i     (bn_scrub),
    .long_scrub_busy_o(long_scrub_busy)
  );

  lzp_alu #(
    .Cfg  (Cfg),
    .req_t(lzp_dp_req_t),
    .rsp_t(lzp_dp_rsp_t)
  ) u_alu (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .curve_i    (curve),
    .req_valid_i(dp_valid[int'(U_ALU)]),
    .req_i      (dp_req),
    .rsp_valid_o(dp_rsp_valid[int'(U_ALU)]),
    .rsp_o      (dp_rsp[int'(U_ALU)])
  );

  lzp_inv #(
    .Cfg  (Cfg),
    .req_t(lzp_dp_req_t),
    .rsp_t(lzp_dp_rsp_t)
  ) u_inv (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .curve_i    (curve),
    .req_valid_i(dp_valid[int'(U_INV)]),
    .req_ready_o(dp_ready[int'(U_INV)]),
    .req_i      (dp_req),
    .rsp_valid_o(dp_rsp_valid[int'(U_INV)]),
    .rsp_ready_i(dp_rsp_ready[int'(U_INV)]),
    .rsp_o      (dp_rsp[int'(U_INV)])
  );

  lzp_rand #(
    .Cfg  (Cfg),
    .req_t(lzp_dp_req_t),
    .rsp_t(lzp_dp_rsp_t)
  ) u_rand (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ent_valid_i   (ent_valid_i),
    .ent_data_i    (ent_data_i),
    .ent_ready_o   (ent_ready_o),
    .curve_i       (curve),
    .timeout_i     (ent_timeout),
    .stop_i        (draw_stop),
    .cancel_o      (draw_cancel),
    .req_valid_i   (dp_valid[int'(U_RAND)]),
    .req_ready_o   (dp_ready[int'(U_RAND)]),
    .req_i         (dp_req),
    .rsp_valid_o   (dp_rsp_valid[int'(U_RAND)]),
    .rsp_ready_i   (dp_rsp_ready[int'(U_RAND)]),
    .rsp_o         (dp_rsp[int'(U_RAND)]),
    .scalar_valid_o(scalar_valid),
    .scalar_o      (scalar),
    .timeout_o     (entropy_timeout),
    .bn_valid_o    (rand_bn_valid),
    .bn_ready_i    (rand_bn_ready),
    .bn_req_o      (rand_bn_req)
  );

  // ===========================================================================
  // Key slots and curve table
  // ===========================================================================

  // The span streams wait for the sequencer's long-key programs, so they are
  // tied off and no span request reaches the key store yet.
  logic         span_rd_valid;
  lzp_ks_word_t span_rd;
  logic         span_wr_ready;
  logic         unused_span;

  assign unused_span = ^{span_rd_valid, span_rd, span_wr_ready};

  lzp_keystore #(
    .Cfg  (Cfg),
    .req_t(lzp_dp_req_t),
    .rsp_t(lzp_dp_rsp_t)
  ) u_keystore (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .hkey_valid_i     (hkey_valid),
    .hkey_ready_o     (hkey_ready),
    .hkey_slot_i      (hkey_slot),
    .hkey_ring_i      (hkey_ring),
    .hkey_meta_i      (hkey_meta),
    .hkey_data_i      (hkey_data),
    .hkey_done_o      (hkey_done),
    .hkey_ok_o        (hkey_ok),
    .skey_valid_i     (skey_valid_i),
    .skey_ready_o     (skey_ready_o),
    .skey_i           (skey_i),
    .skey_rsp_valid_o (skey_rsp_valid_o),
    .skey_rsp_status_o(skey_rsp_status_o),
    .zero_valid_i     (zero_valid),
    .zero_slot_i      (zero_slot),
    .ring_reset_i     (ring_reset),
    .job_active_i     (job_active),
    .job_ring_i       (job.ring),
    .job_slot_i       (job.desc.key_slot[SlotWidth-1:0]),
    .job_curve_i      (job.desc.curve[BindingWidth-1:0]),
    .job_span_len_i   ('0),
    .fault_zero_i     (fault_zero),
    .job_slot_lost_o  (slot_lost),
    .req_valid_i      (dp_valid[int'(U_KEYS)]),
    .req_ready_o      (dp_ready[int'(U_KEYS)]),
    .req_i            (dp_req),
    .rsp_valid_o      (dp_rsp_valid[int'(U_KEYS)]),
    .rsp_ready_i      (dp_rsp_ready[int'(U_KEYS)]),
    .rsp_o            (dp_rsp[int'(U_KEYS)]),
    .span_flush_i     (bn_flush),
    .span_rd_valid_o  (span_rd_valid),
    .span_rd_ready_i  (1'b0),
    .span_rd_o        (span_rd),
    .span_wr_valid_i  (1'b0),
    .span_wr_ready_o  (span_wr_ready),
    .span_wr_i        ('0),
    .slot_valid_o     (slot_valid),
    .slot_scrub_o     (slot_scrub),
    .slot_owner_o     (slot_owner),
    .entry_bound_o    (entry_bound),
    .scrub_done_o     (scrub_done)
  );

  lzp_curvetab #(
    .Cfg  (Cfg),
    .req_t(lzp_dp_req_t),
    .rsp_t(lzp_dp_rsp_t)
  ) u_curvetab (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .job_active_i (job_active),
    .job_load_i   (job_load),
    .load_open_i  (load_open),
    .job_curve_i  (job.desc.curve[CurveWidth-1:0]),
    .entry_bound_i(entry_bound),
    .req_valid_i  (dp_valid[int'(U_CTAB)]),
    .req_ready_o  (dp_ready[int'(U_CTAB)]),
    .req_i        (dp_req),
    .rsp_valid_o  (dp_rsp_valid[int'(U_CTAB)]),
    .rsp_ready_i  (dp_rsp_ready[int'(U_CTAB)]),
    .rsp_o        (dp_rsp[int'(U_CTAB)]),
    .curve_o      (curve),
    .valid_o      (curve_valid)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // A job stores at most two adjacent operands of out0, which cross at most one
  // 4 KiB boundary, and its last B response comes before its completion record
  // is written. That leaves three store bursts and one record.
  localparam int unsigned MaxWrites = 4;
  localparam int unsigned PortCntWidth = $clog2(Cfg.MaxReadsInFlight + 1) + 1;

  logic [PortCntWidth-1:0] port_reads_q;
  logic [PortCntWidth-1:0] port_writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_reads_q  <= '0;
      port_writes_q <= '0;
    end else begin
      port_reads_q <= port_reads_q + PortCntWidth'(axi_req_o.ar_valid && axi_rsp_i.ar_ready) -
                      PortCntWidth'(axi_rsp_i.r_valid && axi_req_o.r_ready && axi_rsp_i.r.last);
      port_writes_q <= port_writes_q + PortCntWidth'(axi_req_o.aw_valid && axi_rsp_i.aw_ready) -
                       PortCntWidth'(axi_rsp_i.b_valid && axi_req_o.b_ready);
    end
  end

  port_reads_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    port_reads_q <= PortCntWidth'(Cfg.MaxReadsInFlight));
  port_writes_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    port_writes_q <= PortCntWidth'(MaxWrites));

  dispatch_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(dp_valid));

  // A ZEROIZE write of the running job's slot raises the lost flag in the
  // cycle after the write's edge, from which the job's store beats are
  // withdrawn.
  zeroize_lost_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    zero_valid && job_active && zero_slot == job.desc.key_slot[SlotWidth-1:0] |=> slot_lost);
`endif

endmodule
