// =============================================================================
// keystore_fv.sv : key slot isolation proof harness
// =============================================================================

module keystore_fv
  import lzp_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  input  logic                   hkey_valid_i,
  input  slot_t                  hkey_slot_i,
  input  ring_t                  hkey_ring_i,
  input  lzp_key_meta_t          hkey_meta_i,
  input  operand_t               hkey_data_i,

  input  logic                   skey_valid_i,
  input  slot_t                  skey_slot_i,
  input  ring_t                  skey_ring_i,
  input  lzp_key_meta_t          skey_meta_i,
  input  logic [WordWidth-1:0]   skey_data_i,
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
  input  logic                   rsp_ready_i,

  input  ring_t                  secret_ring_i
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
  // Unit
  // ===========================================================================

  logic             hkey_ready;
  logic             hkey_done;
  logic             hkey_ok;
  logic             skey_ready;
  logic             skey_rsp_valid;
  lzp_skey_status_e skey_rsp_status;
  logic             job_slot_lost;
  logic             req_ready;
  logic             rsp_valid;
  lzp_dp_req_t      req;
  lzp_dp_rsp_t      rsp;
  lzp_skey_req_t    skey;
  logic [NumSlots-1:0] slot_valid;
  logic [NumSlots-1:0] slot_scrub;
  ring_t               slot_owner [NumSlots];
  logic                scrub_done;

  always_comb begin
    req     = '0;
    req.op  = req_op_i;
    req.dst = req_dst_i;
    req.a   = req_a_i;
  end

  assign skey.slot = skey_slot_i;
  assign skey.ring = skey_ring_i;
  assign skey.data = skey_data_i;
  assign skey.last = skey_last_i;
  assign skey.meta = skey_meta_i;

  lzp_keystore #(
    .Cfg (FvCfg)
  ) u_keystore (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .hkey_valid_i      (hkey_valid_i),
    .hkey_ready_o      (hkey_ready),
    .hkey_slot_i       (hkey_slot_i),
    .hkey_ring_i       (hkey_ring_i),
    .hkey_meta_i       (hkey_meta_i),
    .hkey_data_i       (hkey_data_i),
    .hkey_done_o       (hkey_done),
    .hkey_ok_o         (hkey_ok),
    .skey_valid_i      (skey_valid_i),
    .skey_ready_o      (skey_ready),
    .skey_i            (skey),
    .skey_rsp_valid_o  (skey_rsp_valid),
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
    .job_slot_lost_o   (job_slot_lost),
    .req_valid_i       (req_valid_i),
    .req_ready_o       (req_ready),
    .req_i             (req),
    .rsp_valid_o       (rsp_valid),
    .rsp_ready_i       (rsp_ready_i),
    .rsp_o             (rsp),
    .span_flush_i      (1'b0),
    .span_rd_valid_o   (),
    .span_rd_ready_i   (1'b0),
    .span_rd_o         (),
    .span_wr_valid_i   (1'b0),
    .span_wr_ready_o   (),
    .span_wr_i         ('0),
    .slot_valid_o      (slot_valid),
    .slot_scrub_o      (slot_scrub),
    .slot_owner_o      (slot_owner),
    .entry_bound_o     (),
    .scrub_done_o      (scrub_done)
  );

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
  // Secret marker
  // ===========================================================================

  // Key data of every ring but the marked one is zero, so a nonzero word seen
  // anywhere can only be a key of the marked ring. The marked ring is a free
  // input held constant, because read_slang ignores the anyconst attribute.
  ring_t secret_ring;
  ring_t secret_ring_q;

  assign secret_ring = secret_ring_i;

  always_ff @(posedge clk_i) begin
    secret_ring_q <= secret_ring_i;
  end

  // first beat of a secure load, mirrored from the handshake
  logic  load_open_q;
  ring_t load_ring_q;
  ring_t beat_ring;

  assign beat_ring = load_open_q ? load_ring_q : skey_ring_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_open_q <= 1'b0;
      load_ring_q <= '0;
    end else if (skey_valid_i && skey_ready) begin
      load_open_q <= !skey_last_i;
      if (!load_open_q) begin
        load_ring_q <= skey_ring_i;
      end
    end
  end

  // ===========================================================================
  // Sequencer and host behaviour
  // ===========================================================================

  // A job holds its ring and slot, and stays active until its key response
  // has been taken.
  logic      req_fire;
  logic      rsp_fire;
  logic      job_open_q;
  logic      job_held_q;
  ring_t     job_ring_q;
  slot_t     job_slot_q;

  assign req_fire = req_valid_i && req_ready;
  assign rsp_fire = rsp_valid && rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
      job_held_q <= 1'b0;
      job_ring_q <= '0;
      job_slot_q <= '0;
    end else begin
      if (req_fire) begin
        job_open_q <= 1'b1;
      end else if (rsp_fire) begin
        job_open_q <= 1'b0;
      end
      job_held_q <= job_active_i;
      job_ring_q <= job_ring_i;
      job_slot_q <= job_slot_i;
    end
  end

  always_comb begin
    if (started_q) begin
      assume (secret_ring_i == secret_ring_q);
      assume (secret_ring_i < NumRings);

      // The host gives a job only its own ring. Every other ring and slot
      // number is free, so the unit must refuse those the build lacks.
      assume (job_ring_i < NumRings);

      assume (!req_valid_i || job_active_i);
      assume (!req_valid_i || req_op_i == KS_READ || req_op_i == KS_WRITE);
      assume (!job_open_q || job_active_i);
      assume (!(job_held_q && job_active_i) || (job_ring_i == job_ring_q && job_slot_i == job_slot_q));

      assume (hkey_ring_i == secret_ring || hkey_data_i == '0);
      assume (!skey_valid_i || beat_ring == secret_ring || skey_data_i == '0);
      assume (!req_valid_i || job_ring_i == secret_ring || req_a_i == '0);
    end
  end

  // ===========================================================================
  // Readable slot tracking
  // ===========================================================================

  // A read is allowed when the slot is valid, owned by the job's ring and not
  // zeroized in the same edge, both in the accept cycle and the data cycle.
  logic zero_now;
  logic owned_now;
  logic read_s1_q;
  logic read_ok_s1_q;
  logic read_s2_q;
  logic read_ok_s2_q;
  ring_t read_ring_s1_q;
  ring_t read_ring_s2_q;
  logic req_s1_q;

  assign zero_now  = (zero_valid_i && zero_slot_i == job_slot_i)
                   || fault_zero_i
                   || ring_reset_i[1'(slot_owner[2'(job_slot_i)])];
  assign owned_now = job_slot_i < NumSlots && slot_valid[2'(job_slot_i)]
                   && slot_owner[2'(job_slot_i)] == job_ring_i && !zero_now;

  // requests that name a slot or ring the build lacks
  logic host_missing_q;
  logic skey_missing_q;
  logic missing_s1_q;
  logic missing_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_missing_q <= 1'b0;
      skey_missing_q <= 1'b0;
      missing_s1_q   <= 1'b0;
      missing_s2_q   <= 1'b0;
    end else begin
      host_missing_q <= hkey_valid_i && hkey_ready
                        && !(hkey_slot_i < NumSlots && hkey_ring_i < NumRings);
      if (skey_valid_i && skey_ready && !load_open_q) begin
        skey_missing_q <= !(skey_slot_i < NumSlots && skey_ring_i < NumRings);
      end
      missing_s1_q <= req_fire && !(job_slot_i < NumSlots);
      if (req_s1_q) begin
        missing_s2_q <= missing_s1_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_s1_q       <= 1'b0;
      read_s1_q      <= 1'b0;
      read_ok_s1_q   <= 1'b0;
      read_s2_q      <= 1'b0;
      read_ok_s2_q   <= 1'b0;
      read_ring_s1_q <= '0;
      read_ring_s2_q <= '0;
    end else begin
      req_s1_q       <= req_fire;
      read_s1_q      <= req_fire && req_op_i == KS_READ;
      read_ok_s1_q   <= owned_now;
      read_ring_s1_q <= job_ring_i;
      if (req_s1_q) begin
        read_s2_q      <= read_s1_q;
        read_ok_s2_q   <= read_ok_s1_q && owned_now;
        read_ring_s2_q <= read_ring_s1_q;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_ni) begin
      // another ring's job never receives key data
      if (rsp_valid && read_ring_s2_q != secret_ring) begin
        assert (rsp.data == '0);
      end

      // key data only for a readable slot, with the error flag otherwise
      if (rsp_valid && rsp.data != '0) begin
        assert (read_s2_q && read_ok_s2_q);
      end
      // an owned slot can still be refused for its kind or binding
      if (rsp_valid && read_s2_q) begin
        assert (read_ok_s2_q || rsp.flags[FlagError]);
        assert (rsp.secret);
      end

      // an error response carries no data
      assert (!rsp_valid || !rsp.flags[FlagError] || rsp.data == '0);

      // a slot or ring the build lacks is refused on every port
      assert (!host_missing_q || (hkey_done && !hkey_ok));
      assert (!skey_rsp_valid || !skey_missing_q || skey_rsp_status == SKEY_REFUSED);
      assert (!rsp_valid || !missing_s2_q || rsp.flags[FlagError]);
    end
  end

  // ===========================================================================
  // Inductive strengthening
  // ===========================================================================

  // These hold in every reachable state and make the properties above
  // provable by k-induction. They name internal state of the unit.
  localparam int unsigned KeyWords = OperandWidth / WordWidth;

  logic [1:0] slot_state [NumSlots];
  ring_t      slot_ring  [NumSlots];
  operand_t   slot_data  [NumSlots];

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_view
    assign slot_state[s] = u_keystore.state_q[s];
    assign slot_ring[s]  = u_keystore.owner_q[s];
    assign slot_data[s]  = u_keystore.u_ram.u_tiles.gen_flops.mem_q[s];
  end

  logic       load_active;
  logic       load_pending;
  logic [1:0] load_mode;
  ring_t      load_ring;
  logic [3:0] load_beats;
  operand_t   load_data;
  operand_t   ram_rd_data;

  assign load_active  = u_keystore.u_load.load_active_q;
  assign load_pending = u_keystore.u_load.load_pending_q;
  assign load_mode    = u_keystore.u_load.load_mode_q;
  assign load_ring    = u_keystore.u_load.load_ring_q;
  assign load_beats   = u_keystore.u_load.load_beats_q;
  assign load_data    = u_keystore.u_load.load_data_q;
  assign ram_rd_data  = u_keystore.ram_rd_data;

  always_comb begin
    if (started_q && rst_ni) begin
      assert (load_open_q == (load_active || u_keystore.u_load.drain_q));
      assert (!u_keystore.u_load.drain_q || (!load_active && !load_pending));
      assert (!load_active || (load_beats >= 4'd1 && load_beats < 4'(KeyWords)));
      assert (load_mode == 2'd1 || (load_ring < NumRings && u_keystore.u_load.load_slot_q < NumSlots));
      assert (!load_open_q || skey_missing_q == (load_mode == 2'd1 && (load_ring >= NumRings
              || u_keystore.u_load.load_slot_q >= NumSlots)));
      assert (!load_pending || (load_mode == 2'd0 && !load_active));
      assert (!load_active || load_ring_q == load_ring);
      // the harness sends no span request, so the span unit stays idle
      assert (!u_keystore.u_span.busy_o && u_keystore.u_span.out_count_q == '0);
      assert (!u_keystore.u_span.inflight_q && u_keystore.u_span.claim_q == '0);
      assert (u_keystore.s1_valid_q == req_s1_q);
      assert (!req_s1_q || u_keystore.s1_read_q == read_s1_q);
      // a read refused for its kind or binding is owned all the same
      assert (!read_s1_q || !u_keystore.s1_ok_q || read_ok_s1_q);
      assert (!read_s1_q || read_ring_s1_q == job_ring_i);
      assert (!read_s1_q || !u_keystore.s1_ok_q || ram_rd_data == '0
              || read_ring_s1_q == secret_ring);
      assert (!(req_s1_q || rsp_valid) || job_open_q);
      assert (!job_open_q || job_held_q);
      assert (!rsp_valid || !read_s2_q || read_ring_s2_q == job_ring_q);
      assert (!rsp_valid || rsp.wen == read_s2_q);
      for (int s = 0; s < NumSlots; s++) begin
        assert (slot_ring[s] < NumRings);
        if (slot_state[s] == 2'd0) begin
          assert (slot_data[s] == '0 && slot_ring[s] == '0);
        end
        if (slot_state[s] == 2'd1) begin
          assert ((load_active || load_pending) && load_mode == 2'd0);
          assert (u_keystore.u_load.load_slot_q == slot_t'(s) && slot_ring[s] == load_ring);
        end
        assert (slot_data[s] == '0 || slot_ring[s] == secret_ring || slot_state[s] == 2'd3);
      end
      for (int w = 0; w < KeyWords; w++) begin
        if (load_pending || (load_active && load_mode == 2'd0 && w < load_beats)) begin
          assert (load_data[w*WordWidth+:WordWidth] == '0 || load_ring == secret_ring);
        end
      end
    end
  end

endmodule
