// =============================================================================
// keystore_status_fv.sv : key data never reaches keystore status outputs
// =============================================================================

module keystore_status_fv
  import lzp_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  input  logic                   hkey_valid_i,
  input  slot_t                  hkey_slot_i,
  input  ring_t                  hkey_ring_i,
  input  lzp_key_meta_t          hkey_meta_i,
  input  operand_t               hkey_data_i,
  input  operand_t               hkey_data_other_i,

  input  logic                   skey_valid_i,
  input  slot_t                  skey_slot_i,
  input  ring_t                  skey_ring_i,
  input  lzp_key_meta_t          skey_meta_i,
  input  logic [WordWidth-1:0]   skey_data_i,
  input  logic [WordWidth-1:0]   skey_data_other_i,
  input  logic                   skey_last_i,

  input  logic                   zero_valid_i,
  input  slot_t                  zero_slot_i,
  input  logic [1:0]             ring_reset_i,

  input  logic                   job_active_i,
  input  ring_t                  job_ring_i,
  input  slot_t                  job_slot_i,
  input  logic [BindingWidth-1:0] job_curve_i,
  input  logic                   fault_zero_i,

  input  logic                   req_valid_i,
  input  logic [UnitOpWidth-1:0] req_op_i,
  input  reg_addr_t              req_dst_i,
  input  operand_t               req_a_i,
  input  operand_t               req_a_other_i,
  input  logic                   rsp_ready_i
);

  // ===========================================================================
  // Small configuration
  // ===========================================================================

  function automatic lzp_cfg_t small_cfg();
    lzp_cfg_t cfg;
    cfg          = LzpCfg;
    cfg.NumRings = 2;
    cfg.NumSlots = 4;
    return cfg;
  endfunction

  localparam lzp_cfg_t    FvCfg    = small_cfg();
  localparam int unsigned NumRings = FvCfg.NumRings;
  localparam int unsigned NumSlots = FvCfg.NumSlots;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // ===========================================================================
  // Two copies with different key data
  // ===========================================================================

  // Every control input is shared. Only the key data of the host commit, the
  // secure port and keygen writes differ between the copies.
  typedef struct packed {
    logic             hkey_ready;
    logic             hkey_done;
    logic             hkey_ok;
    logic             skey_ready;
    logic             skey_rsp_valid;
    lzp_skey_status_e skey_rsp_status;
    logic             job_slot_lost;
    logic             req_ready;
    logic             rsp_valid;
    logic [NumSlots-1:0]   slot_valid;
    logic [NumSlots-1:0]   slot_scrub;
    logic [4*NumSlots-1:0] slot_owner;
    logic [LzpCfg.NumCurves-1:0] entry_bound;
    logic             scrub_done;
  } status_t;

  // response fields beside the data, defined while rsp_valid_o is high
  typedef struct packed {
    reg_addr_t            dst;
    logic                 wen;
    logic                 secret;
    logic [FlagWidth-1:0] flags;
  } rsp_side_t;

  status_t       status [2];
  rsp_side_t     rsp_side [2];
  operand_t      rsp_data [2];
  lzp_dp_req_t   req [2];
  lzp_skey_req_t skey [2];

  for (genvar c = 0; c < 2; c++) begin : g_copy
    lzp_dp_rsp_t      rsp;
    lzp_skey_status_e skey_rsp_status;
    ring_t            slot_owner [NumSlots];

    always_comb begin
      req[c]     = '0;
      req[c].op  = req_op_i;
      req[c].dst = req_dst_i;
      req[c].a   = (c == 0) ? req_a_i : req_a_other_i;
    end

    assign skey[c].slot = skey_slot_i;
    assign skey[c].ring = skey_ring_i;
    assign skey[c].data = (c == 0) ? skey_data_i : skey_data_other_i;
    assign skey[c].last = skey_last_i;
    assign skey[c].meta = skey_meta_i;

    lzp_keystore #(
      .Cfg (FvCfg)
    ) u_keystore (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .hkey_valid_i      (hkey_valid_i),
      .hkey_ready_o      (status[c].hkey_ready),
      .hkey_slot_i       (hkey_slot_i),
      .hkey_ring_i       (hkey_ring_i),
      .hkey_meta_i       (hkey_meta_i),
      .hkey_data_i       ((c == 0) ? hkey_data_i : hkey_data_other_i),
      .hkey_done_o       (status[c].hkey_done),
      .hkey_ok_o         (status[c].hkey_ok),
      .skey_valid_i      (skey_valid_i),
      .skey_ready_o      (status[c].skey_ready),
      .skey_i            (skey[c]),
      .skey_rsp_valid_o  (status[c].skey_rsp_valid),
      .skey_rsp_status_o (skey_rsp_status),
      .zero_valid_i      (zero_valid_i),
      .zero_slot_i       (zero_slot_i),
      .ring_reset_i      (ring_reset_i),
      .job_active_i      (job_active_i),
      .job_ring_i        (job_ring_i),
      .job_slot_i        (job_slot_i),
      .job_curve_i       (job_curve_i),
      .job_span_len_i    ('0),
      .fault_zero_i      (fault_zero_i),
      .job_slot_lost_o   (status[c].job_slot_lost),
      .req_valid_i       (req_valid_i),
      .req_ready_o       (status[c].req_ready),
      .req_i             (req[c]),
      .rsp_valid_o       (status[c].rsp_valid),
      .rsp_ready_i       (rsp_ready_i),
      .rsp_o             (rsp),
      .span_flush_i      (1'b0),
      .span_rd_valid_o   (),
      .span_rd_ready_i   (1'b0),
      .span_rd_o         (),
      .span_wr_valid_i   (1'b0),
      .span_wr_ready_o   (),
      .span_wr_i         ('0),
      .slot_valid_o      (status[c].slot_valid),
      .slot_scrub_o      (status[c].slot_scrub),
      .slot_owner_o      (slot_owner),
      .entry_bound_o     (status[c].entry_bound),
      .scrub_done_o      (status[c].scrub_done)
    );

    assign status[c].skey_rsp_status = skey_rsp_status;
    assign rsp_side[c].dst           = rsp.dst;
    assign rsp_side[c].wen           = rsp.wen;
    assign rsp_side[c].secret        = rsp.secret;
    assign rsp_side[c].flags         = rsp.flags;
    assign rsp_data[c]               = rsp.data;

    for (genvar s = 0; s < NumSlots; s++) begin : g_owner
      assign status[c].slot_owner[4*s+:4] = slot_owner[s];
    end
  end

  // ===========================================================================
  // Legal inputs
  // ===========================================================================

  // The host gives a job only its own ring. Every other ring and slot number
  // is free, so numbers that the build lacks reach the unit too.
  always_comb begin
    if (started_q) begin
      assume (job_ring_i < NumRings);
      assume (!req_valid_i || job_active_i);
      assume (!req_valid_i || req_op_i == KS_READ || req_op_i == KS_WRITE);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_ni) begin
      // every output but the job read data is free of key data
      assert (status[0] == status[1]);
      assert (!status[0].rsp_valid || rsp_side[0] == rsp_side[1]);
    end
  end

  // ===========================================================================
  // Inductive strengthening
  // ===========================================================================

  // The copies agree on all control state. They name internal state of the
  // unit.
  always_comb begin
    if (started_q && rst_ni) begin
      // a refused load may hold a number that the build lacks
      assert (g_copy[0].u_keystore.u_load.load_mode_q == 2'd1
              || (g_copy[0].u_keystore.u_load.load_slot_q < NumSlots
                  && g_copy[0].u_keystore.u_load.load_ring_q < NumRings));
      for (int s = 0; s < NumSlots; s++) begin
        assert (g_copy[0].u_keystore.owner_q[s] < NumRings);
        assert (g_copy[0].u_keystore.state_q[s] == g_copy[1].u_keystore.state_q[s]);
        assert (g_copy[0].u_keystore.owner_q[s] == g_copy[1].u_keystore.owner_q[s]);
      end
      for (int s = 0; s < NumSlots; s++) begin
        assert (g_copy[0].u_keystore.meta_q[s] == g_copy[1].u_keystore.meta_q[s]);
      end
      assert (g_copy[0].u_keystore.bound_q           == g_copy[1].u_keystore.bound_q);
      assert (g_copy[0].u_keystore.u_load.load_meta_q == g_copy[1].u_keystore.u_load.load_meta_q);
      assert (!g_copy[0].u_keystore.u_span.busy_o && !g_copy[1].u_keystore.u_span.busy_o);
      assert (g_copy[0].u_keystore.u_span.out_count_q == '0
              && g_copy[1].u_keystore.u_span.out_count_q == '0);
      assert (g_copy[0].u_keystore.u_span.claim_q == '0 && g_copy[1].u_keystore.u_span.claim_q == '0);
      assert (g_copy[0].u_keystore.job_window_q      == g_copy[1].u_keystore.job_window_q);
      assert (g_copy[0].u_keystore.job_window_slot_q == g_copy[1].u_keystore.job_window_slot_q);
      assert (g_copy[0].u_keystore.scrub_done_q      == g_copy[1].u_keystore.scrub_done_q);
      assert (g_copy[0].u_keystore.s1_valid_q        == g_copy[1].u_keystore.s1_valid_q);
      assert (g_copy[0].u_keystore.s1_read_q         == g_copy[1].u_keystore.s1_read_q);
      assert (g_copy[0].u_keystore.s1_ok_q           == g_copy[1].u_keystore.s1_ok_q);
      assert (g_copy[0].u_keystore.s1_dst_q          == g_copy[1].u_keystore.s1_dst_q);
      assert (g_copy[0].u_keystore.u_load.load_active_q     == g_copy[1].u_keystore.u_load.load_active_q);
      assert (g_copy[0].u_keystore.u_load.drain_q           == g_copy[1].u_keystore.u_load.drain_q);
      assert (g_copy[0].u_keystore.u_load.load_mode_q       == g_copy[1].u_keystore.u_load.load_mode_q);
      assert (g_copy[0].u_keystore.u_load.load_slot_q       == g_copy[1].u_keystore.u_load.load_slot_q);
      assert (g_copy[0].u_keystore.u_load.load_ring_q       == g_copy[1].u_keystore.u_load.load_ring_q);
      assert (g_copy[0].u_keystore.u_load.load_beats_q      == g_copy[1].u_keystore.u_load.load_beats_q);
      assert (g_copy[0].u_keystore.u_load.load_pending_q    == g_copy[1].u_keystore.u_load.load_pending_q);
      assert (g_copy[0].u_keystore.u_load.skey_rsp_valid_q  == g_copy[1].u_keystore.u_load.skey_rsp_valid_q);
      assert (g_copy[0].u_keystore.u_load.skey_rsp_status_q == g_copy[1].u_keystore.u_load.skey_rsp_status_q);
      assert (g_copy[0].u_keystore.hkey_done_q       == g_copy[1].u_keystore.hkey_done_q);
      assert (g_copy[0].u_keystore.hkey_ok_q         == g_copy[1].u_keystore.hkey_ok_q);
      assert (g_copy[0].u_keystore.slot_lost_q       == g_copy[1].u_keystore.slot_lost_q);
      assert (g_copy[0].u_keystore.rsp_valid_q       == g_copy[1].u_keystore.rsp_valid_q);
      assert (!g_copy[0].u_keystore.rsp_valid_q || rsp_side[0] == rsp_side[1]);
    end
  end

endmodule
