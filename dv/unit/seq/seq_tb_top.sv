// =============================================================================
// seq_tb_top.sv : sequencer and register file with flat unit ports
// =============================================================================

module seq_tb_top
  import lzp_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // job
  input  logic                        job_valid_i,
  output logic                        job_ready_o,
  input  logic [RingWidth-1:0]        job_ring_i,
  input  logic [IndexWidth-1:0]       job_index_i,
  input  logic [DescBytes*8-1:0]      job_desc_i,
  output logic                        done_valid_o,
  input  logic                        done_ready_i,
  output logic [StatusWidth-1:0]      done_status_o,
  output logic [CycleWidth-1:0]       done_cycles_o,
  output logic                        quiet_o,
  output logic                        idle_o,
  input  logic [15:0]                 kill_i,
  input  logic [15:0]                 curve_perm_i,
  output logic                        job_active_o,
  output logic                        job_load_o,
  output logic                        load_open_o,

  // curve of the running job, flattened
  input  logic                        cv_valid_i,
  input  logic [1:0]                  cv_field_i,
  input  logic [DegreeWidth-1:0]      cv_m_i,
  input  logic [DegreeWidth-1:0]      cv_k1_i,
  input  logic [DegreeWidth-1:0]      cv_k2_i,
  input  logic [DegreeWidth-1:0]      cv_k3_i,
  input  logic                        cv_pentanomial_i,
  input  logic [3:0]                  cv_folds_i,
  input  logic [BitLenWidth-1:0]      cv_p_bits_i,
  input  logic [BitLenWidth-1:0]      cv_n_bits_i,
  input  logic [3:0]                  cv_p_words_i,
  input  logic [3:0]                  cv_n_words_i,
  input  logic [WordWidth-1:0]        cv_p_n0inv_i,
  input  logic [WordWidth-1:0]        cv_n_n0inv_i,
  input  logic [5:0]                  cv_candidates_i,
  input  logic [5:0]                  cv_field_candidates_i,
  input  logic [3:0]                  cv_cofactor_i,
  input  logic [BitLenWidth-1:0]      cv_ladder_len_i,
  input  logic                        cv_ladder_i,
  input  logic [7:0]                  cv_field_bytes_i,
  input  logic [7:0]                  cv_scalar_bytes_i,

  // dispatch
  output logic [NumUnits-1:0]         dp_valid_o,
  input  logic [NumUnits-1:0]         dp_ready_i,
  output logic [UnitOpWidth-1:0]      req_op_o,
  output logic [1:0]                  req_ctx_o,
  output logic [RegAddrWidth-1:0]     req_dst_o,
  output logic                        req_acc_o,
  output logic [1:0]                  req_csel_o,
  output logic                        req_swap_o,
  output logic [ImmWidth-1:0]         req_imm_o,
  output logic                        req_a_secret_o,
  output logic                        req_b_secret_o,
  output logic [OperandWidth-1:0]     req_a_o,
  output logic [OperandWidth-1:0]     req_b_o,

  // responses
  input  logic [NumUnits-1:0]         rsp_valid_i,
  output logic [NumUnits-1:0]         rsp_ready_o,
  input  logic [NumUnits*5-1:0]       rsp_dst_i,
  input  logic [NumUnits-1:0]         rsp_wen_i,
  input  logic [NumUnits-1:0]         rsp_secret_i,
  input  logic [NumUnits*4-1:0]       rsp_flags_i,
  input  logic [NumUnits*OperandWidth-1:0] rsp_data_i,

  input  logic [LatencyWidth-1:0]     lat_g2_mul_i,
  input  logic [LatencyWidth-1:0]     lat_g2_sqr_i,
  input  logic [LatencyWidth-1:0]     lat_gp_p_i,
  input  logic [LatencyWidth-1:0]     lat_gp_n_i,

  input  logic                        scalar_valid_i,
  input  logic                        scalar_sel_i,
  input  logic [ScalarWidth-1:0]      scalar_value_i,

  input  logic                        slot_lost_i,
  input  logic                        bus_error_i,
  input  logic                        store_refused_i,
  input  logic                        entropy_timeout_i,
  input  logic                        dma_idle_i,
  output logic                        fault_zero_o,
  output logic                        withdraw_o,

  // stop of a waiting draw, and the entropy model's draw that it cancels
  output logic                        draw_stop_o,
  input  logic                        rand_waiting_i,

  // register-file write port, for the trace
  output logic                        rf_wr_en_o,
  output logic [RegAddrWidth-1:0]     rf_wr_addr_o,

  // effective unit readiness and latencies, for the harness
  output logic [NumUnits-1:0]         dp_ready_o,
  output logic [LatencyWidth-1:0]     lat_g2_mul_o,
  output logic [LatencyWidth-1:0]     lat_g2_sqr_o,

  // entropy and host key window, used when lzp_rand and lzp_keystore are RTL
  input  logic                        ent_valid_i,
  input  logic [31:0]                 ent_timeout_i,
  input  logic [WordWidth-1:0]        ent_data_i,
  output logic                        ent_ready_o,
  input  logic                        hkey_valid_i,
  output logic                        hkey_ready_o,
  input  logic [SlotWidth-1:0]        hkey_slot_i,
  input  logic [RingWidth-1:0]        hkey_ring_i,
  input  lzp_key_meta_t               hkey_meta_i,
  input  logic [OperandWidth-1:0]     hkey_data_i,
  output logic                        hkey_done_o,
  output logic                        hkey_ok_o,
  output logic                        ks_scrub_done_o,
  input  logic                        corrupt_arm_i,

  // curve table readback, used when lzp_curvetab is RTL
  output logic [7:0]                  ct_field_bytes_o,
  output logic [7:0]                  ct_scalar_bytes_o,
  output logic [BitLenWidth-1:0]      ct_ladder_len_o,
  output logic [15:0]                 ct_valid_o,
  input  logic [7:0]                  ct_peek_addr_i,
  output logic [OperandWidth-1:0]     ct_peek_data_o,

  // program counter and flags, for debug prints
  output logic [9:0]                  dbg_pc_o,
  output logic [3:0]                  dbg_flags_o,
  output logic [1:0]                  dbg_slot_state_o
);

  assign dbg_pc_o    = u_seq.u_issue.pc_q;
  assign dbg_flags_o = u_seq.u_issue.flags_q;

  // ===========================================================================
  // Struct assembly
  // ===========================================================================

  lzp_job_t        job;
  lzp_done_t       done;
  lzp_curve_t      curve;
  lzp_curve_t      curve_model;
  lzp_dp_req_t     req;
  lzp_dp_rsp_t     rsp [NumUnits];
  lzp_dp_rsp_t     model_rsp [NumUnits];
  logic [NumUnits-1:0] rsp_valid;
  logic [NumUnits-1:0] rsp_ready;
  logic [NumUnits-1:0] unit_ready;
  logic [LatencyWidth-1:0] lat_g2_mul;
  logic [LatencyWidth-1:0] lat_g2_sqr;
  logic [LatencyWidth-1:0] lat_gp_p;
  logic [LatencyWidth-1:0] lat_gp_n;
  logic            scalar_valid;
  logic            timeout;
  logic            slot_lost;
  logic            fault_zero;
  logic            draw_stop;
  logic            draw_cancel;
  lzp_scalar_rsp_t scalar;
  lzp_job_t        job_running;

  assign job.ring  = job_ring_i;
  assign job.index = job_index_i;
  assign job.desc  = lzp_desc_t'(job_desc_i);

  always_comb begin
    curve_model            = '0;
    curve_model.valid            = cv_valid_i;
    curve_model.field            = lzp_field_e'(cv_field_i);
    curve_model.m                = cv_m_i;
    curve_model.k1               = cv_k1_i;
    curve_model.k2               = cv_k2_i;
    curve_model.k3               = cv_k3_i;
    curve_model.pentanomial      = cv_pentanomial_i;
    curve_model.folds            = cv_folds_i;
    curve_model.p_bits           = cv_p_bits_i;
    curve_model.n_bits           = cv_n_bits_i;
    curve_model.p_words          = cv_p_words_i;
    curve_model.n_words          = cv_n_words_i;
    curve_model.p_n0inv          = cv_p_n0inv_i;
    curve_model.n_n0inv          = cv_n_n0inv_i;
    curve_model.candidates       = cv_candidates_i;
    curve_model.field_candidates = cv_field_candidates_i;
    curve_model.cofactor         = cv_cofactor_i;
    curve_model.ladder_len       = cv_ladder_len_i;
    curve_model.ladder           = lzp_ladder_e'(cv_ladder_i);
    curve_model.field_bytes      = cv_field_bytes_i;
    curve_model.scalar_bytes     = cv_scalar_bytes_i;
  end

  for (genvar u = 0; u < NumUnits; u++) begin : gen_rsp
    assign model_rsp[u].dst    = rsp_dst_i[u*5+:5];
    assign model_rsp[u].wen    = rsp_wen_i[u];
    assign model_rsp[u].secret = rsp_secret_i[u];
    assign model_rsp[u].flags  = rsp_flags_i[u*4+:4];
    assign model_rsp[u].data   = rsp_data_i[u*OperandWidth+:OperandWidth];
  end

  assign rsp_ready_o  = rsp_ready;
  assign dp_ready_o   = unit_ready;
  assign fault_zero_o = fault_zero;
  assign draw_stop_o  = draw_stop;
  assign lat_g2_mul_o = lat_g2_mul;
  assign lat_g2_sqr_o = lat_g2_sqr;

  assign req_op_o       = req.op;
  assign req_ctx_o      = req.ctx;
  assign req_dst_o      = req.dst;
  assign req_acc_o      = req.acc;
  assign req_csel_o     = req.csel;
  assign req_swap_o     = req.swap;
  assign req_imm_o      = req.imm;
  assign req_a_secret_o = req.a_secret;
  assign req_b_secret_o = req.b_secret;
  assign req_a_o        = req.a;
  assign req_b_o        = req.b;

  assign done_status_o = done.status;
  assign done_cycles_o = done.cycles;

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

  assign rf_wr_en_o   = wr_en;
  assign rf_wr_addr_o = wr_addr;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  // curve entries that a valid EC slot is bound to, from the RTL key store
  logic [15:0] entry_bound;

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
    .idle_o           (idle_o),
    .kill_i           (kill_i),
    .curve_perm_i     (curve_perm_i),
    .entry_bound_i    (entry_bound),
    .job_active_o     (job_active_o),
    .job_o            (job_running),
    .job_load_o       (job_load_o),
    .load_open_o      (load_open_o),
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
    .dp_req_o         (req),
    .dp_valid_o       (dp_valid_o),
    .dp_ready_i       (unit_ready),
    .dp_rsp_valid_i   (rsp_valid),
    .dp_rsp_ready_o   (rsp_ready),
    .dp_rsp_i         (rsp),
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
    .bus_error_i      (bus_error_i),
    .store_refused_i  (store_refused_i),
    .entropy_timeout_i(entropy_timeout_i || timeout),
    .dma_idle_i       (dma_idle_i),
    .fault_zero_o     (fault_zero),
    .bn_req_valid_o   (),
    .bn_req_ready_i   (1'b0),
    .bn_req_o         (),
    .bn_rsp_valid_i   (1'b0),
    .bn_rsp_i         ('0),
    .bn_idle_i        (1'b1),
    .bn_flush_o       (),
    .bn_scrub_o       (),
    .bn_scrub_busy_i  (1'b0),
    .withdraw_o       (withdraw_o)
  );

`ifndef SEQ_RTL
  assign lat_g2_mul      = lat_g2_mul_i;
  assign lat_g2_sqr      = lat_g2_sqr_i;
  assign lat_gp_p        = lat_gp_p_i;
  assign lat_gp_n        = lat_gp_n_i;
  assign scalar_valid    = scalar_valid_i;
  assign scalar.sel      = scalar_sel_i;
  assign scalar.value    = scalar_value_i;
  assign timeout         = 1'b0;
  assign draw_cancel     = draw_stop && rand_waiting_i;
  assign slot_lost       = slot_lost_i;
  assign ent_ready_o     = 1'b0;
  assign hkey_ready_o    = 1'b0;
  assign hkey_done_o     = 1'b0;
  assign hkey_ok_o       = 1'b0;
  assign ks_scrub_done_o = 1'b1;
  assign entry_bound     = '0;
  assign dbg_slot_state_o = '0;
`else

  // ===========================================================================
  // RTL units
  // ===========================================================================

  logic        g2_ready;
  logic        g2_rsp_valid;
  lzp_dp_rsp_t g2_rsp;
  logic        gp_ready;
  logic        gp_rsp_valid;
  lzp_dp_rsp_t gp_rsp;
  logic        al_rsp_valid;
  lzp_dp_rsp_t al_rsp;
  logic        iv_ready;
  logic        iv_rsp_valid;
  lzp_dp_rsp_t iv_rsp;
  logic        rn_ready;
  logic        rn_rsp_valid;
  lzp_dp_rsp_t rn_rsp;
  logic        ks_ready;
  logic        ks_rsp_valid;
  lzp_dp_rsp_t ks_rsp;
  logic        ks_slot_lost;

  lzp_gf2mul u_gf2mul (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .curve_i    (curve),
    .req_valid_i(dp_valid_o[U_GF2MUL]),
    .req_ready_o(g2_ready),
    .req_i      (req),
    .rsp_valid_o(g2_rsp_valid),
    .rsp_o      (g2_rsp),
    .lat_mul_o  (lat_g2_mul),
    .lat_sqr_o  (lat_g2_sqr)
  );

  lzp_gfpmul u_gfpmul (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .curve_i    (curve),
    .req_valid_i(dp_valid_o[U_GFPMUL]),
    .req_ready_o(gp_ready),
    .req_i      (req),
    .rsp_valid_o(gp_rsp_valid),
    .rsp_o      (gp_rsp),
    .lat_p_o    (lat_gp_p),
    .lat_n_o    (lat_gp_n)
  );

  lzp_alu u_alu (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .curve_i    (curve),
    .req_valid_i(dp_valid_o[U_ALU]),
    .req_i      (req),
    .rsp_valid_o(al_rsp_valid),
    .rsp_o      (al_rsp)
  );

  lzp_inv u_inv (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .curve_i    (curve),
    .req_valid_i(dp_valid_o[U_INV]),
    .req_ready_o(iv_ready),
    .req_i      (req),
    .rsp_valid_o(iv_rsp_valid),
    .rsp_ready_i(rsp_ready[U_INV]),
    .rsp_o      (iv_rsp)
  );

  lzp_rand u_rand (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ent_valid_i   (ent_valid_i),
    .ent_data_i    (ent_data_i),
    .ent_ready_o   (ent_ready_o),
    .curve_i       (curve),
    .timeout_i     (ent_timeout_i),
    .stop_i        (draw_stop),
    .cancel_o      (draw_cancel),
    .req_valid_i   (dp_valid_o[U_RAND]),
    .req_ready_o   (rn_ready),
    .req_i         (req),
    .rsp_valid_o   (rn_rsp_valid),
    .rsp_ready_i   (rsp_ready[U_RAND]),
    .rsp_o         (rn_rsp),
    .scalar_valid_o(scalar_valid),
    .scalar_o      (scalar),
    .timeout_o     (timeout),
    .bn_valid_o    (),
    .bn_ready_i    (1'b1),
    .bn_req_o      ()
  );

  lzp_keystore u_keystore (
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
    .skey_valid_i     (1'b0),
    .skey_ready_o     (),
    .skey_i           ('0),
    .skey_rsp_valid_o (),
    .skey_rsp_status_o(),
    .zero_valid_i     (1'b0),
    .zero_slot_i      ('0),
    .ring_reset_i     ('0),
    .job_active_i     (job_active_o),
    .job_ring_i       (job_running.ring),
    .job_slot_i       (job_running.desc.key_slot[SlotWidth-1:0]),
    .job_curve_i      (job_running.desc.curve[BindingWidth-1:0]),
    .job_span_len_i   ('0),
    .fault_zero_i     (fault_zero),
    .job_slot_lost_o  (ks_slot_lost),
    .req_valid_i      (dp_valid_o[U_KEYS]),
    .req_ready_o      (ks_ready),
    .req_i            (req),
    .rsp_valid_o      (ks_rsp_valid),
    .rsp_ready_i      (rsp_ready[U_KEYS]),
    .rsp_o            (ks_rsp),
    .span_flush_i     (1'b0),
    .span_rd_valid_o  (),
    .span_rd_ready_i  (1'b0),
    .span_rd_o        (),
    .span_wr_valid_i  (1'b0),
    .span_wr_ready_o  (),
    .span_wr_i        ('0),
    .slot_valid_o     (),
    .slot_scrub_o     (),
    .slot_owner_o     (),
    .entry_bound_o    (entry_bound),
    .scrub_done_o     (ks_scrub_done_o)
  );

  assign slot_lost = slot_lost_i || ks_slot_lost;
  assign dbg_slot_state_o = u_keystore.state_q[hkey_slot_i];

  // the first gf2mul result written after the arm pulse is corrupted
  logic corrupt_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrupt_armed_q <= 1'b0;
    end else if (corrupt_arm_i) begin
      corrupt_armed_q <= 1'b1;
    end else if (g2_rsp_valid && g2_rsp.wen) begin
      corrupt_armed_q <= 1'b0;
    end
  end
`endif

`ifdef SEQ_RTL_CTAB
  logic        ct_ready;
  logic        ct_rsp_valid;
  lzp_dp_rsp_t ct_rsp;
  lzp_curve_t  ct_curve;

  lzp_curvetab u_curvetab (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_active_i(job_active_o),
    .job_load_i  (job_load_o),
    .load_open_i (load_open_o),
    .job_curve_i (job_running.desc.curve[CurveWidth-1:0]),
    .entry_bound_i(entry_bound),
    .req_valid_i (dp_valid_o[U_CTAB]),
    .req_ready_o (ct_ready),
    .req_i       (req),
    .rsp_valid_o (ct_rsp_valid),
    .rsp_ready_i (rsp_ready[U_CTAB]),
    .rsp_o       (ct_rsp),
    .curve_o     (ct_curve),
    .valid_o     (ct_valid_o)
  );

  // entry values straight from the RAM model, for the harness checks only
  assign curve             = ct_curve;
  assign ct_peek_data_o    = u_curvetab.u_ram.mem_q[ct_peek_addr_i];
  assign ct_field_bytes_o  = ct_curve.field_bytes;
  assign ct_scalar_bytes_o = ct_curve.scalar_bytes;
  assign ct_ladder_len_o   = u_curvetab.entry_q[ct_peek_addr_i[7:4]].ladder_len;
`else
  assign curve             = curve_model;
  assign ct_peek_data_o    = '0;
  assign ct_field_bytes_o  = '0;
  assign ct_scalar_bytes_o = '0;
  assign ct_ladder_len_o   = '0;
  assign ct_valid_o        = '0;
`endif

  // ===========================================================================
  // Units, C++ models by default
  // ===========================================================================

  // Every unit defaults to its C++ model. With SEQ_RTL the datapath units
  // that are RTL replace their models, and the harness stops driving them.
  always_comb begin
    unit_ready = dp_ready_i;
    rsp_valid  = rsp_valid_i;
    for (int u = 0; u < NumUnits; u++) rsp[u] = model_rsp[u];
`ifdef SEQ_RTL
    unit_ready[U_GF2MUL] = g2_ready;
    unit_ready[U_GFPMUL] = gp_ready;
    unit_ready[U_ALU]    = 1'b1;
    unit_ready[U_INV]    = iv_ready;
    unit_ready[U_RAND]   = rn_ready;
    unit_ready[U_KEYS]   = ks_ready;
    rsp_valid[U_GF2MUL]  = g2_rsp_valid;
    rsp_valid[U_GFPMUL]  = gp_rsp_valid;
    rsp_valid[U_ALU]     = al_rsp_valid;
    rsp_valid[U_INV]     = iv_rsp_valid;
    rsp_valid[U_RAND]    = rn_rsp_valid;
    rsp_valid[U_KEYS]    = ks_rsp_valid;
    rsp[U_GF2MUL]        = g2_rsp;
    if (corrupt_armed_q && g2_rsp_valid && g2_rsp.wen) rsp[U_GF2MUL].data[0] = !g2_rsp.data[0];
    rsp[U_GFPMUL]        = gp_rsp;
    rsp[U_ALU]           = al_rsp;
    rsp[U_INV]           = iv_rsp;
    rsp[U_RAND]          = rn_rsp;
    rsp[U_KEYS]          = ks_rsp;
`endif
`ifdef SEQ_RTL_CTAB
    unit_ready[U_CTAB]   = ct_ready;
    rsp_valid[U_CTAB]    = ct_rsp_valid;
    rsp[U_CTAB]          = ct_rsp;
`endif
  end

endmodule
