// =============================================================================
// lzp_keystore.sv : 64 write-only typed key slots
// =============================================================================

module lzp_keystore
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg   = LzpCfg,
  parameter type      req_t = lzp_dp_req_t,
  parameter type      rsp_t = lzp_dp_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,

  // host key window commit
  input  logic          hkey_valid_i,
  output logic          hkey_ready_o,
  input  slot_t         hkey_slot_i,
  input  ring_t         hkey_ring_i,
  input  lzp_key_meta_t hkey_meta_i,
  input  operand_t      hkey_data_i,
  output logic          hkey_done_o,
  output logic          hkey_ok_o,

  // secure key load port
  input  logic             skey_valid_i,
  output logic             skey_ready_o,
  input  lzp_skey_req_t    skey_i,
  output logic             skey_rsp_valid_o,
  output lzp_skey_status_e skey_rsp_status_o,

  // zeroize command and ring resets
  input logic                     zero_valid_i,
  input slot_t                    zero_slot_i,
  input logic  [Cfg.NumRings-1:0] ring_reset_i,

  // running job and the slots of its span
  input  logic                         job_active_i,
  input  ring_t                        job_ring_i,
  input  slot_t                        job_slot_i,
  input  span_len_t                    job_span_len_i,
  input  logic      [BindingWidth-1:0] job_curve_i,
  input  logic                         fault_zero_i,
  output logic                         job_slot_lost_o,

  // sequencer requests (KS_READ, KS_WRITE, KS_SPAN, KS_SPANW)
  input  logic req_valid_i,
  output logic req_ready_o,
  input  req_t req_i,
  output logic rsp_valid_o,
  input  logic rsp_ready_i,
  output rsp_t rsp_o,

  // span words to and from bnmem, dropped by a long flush
  input  logic         span_flush_i,
  output logic         span_rd_valid_o,
  input  logic         span_rd_ready_i,
  output lzp_ks_word_t span_rd_o,
  input  logic         span_wr_valid_i,
  output logic         span_wr_ready_o,
  input  lzp_ks_word_t span_wr_i,

  // status for the register map and the curve table
  output logic  [ Cfg.NumSlots-1:0] slot_valid_o,
  output logic  [ Cfg.NumSlots-1:0] slot_scrub_o,
  output ring_t                     slot_owner_o [Cfg.NumSlots],
  output logic  [Cfg.NumCurves-1:0] entry_bound_o,
  output logic                      scrub_done_o
);

  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam int unsigned NumRings = Cfg.NumRings;
  localparam int unsigned NumCurves = Cfg.NumCurves;
  localparam int unsigned KsCheckBindingBit = 11;

  // A smaller build refuses every slot and ring number it lacks, so no
  // index into the slot state or the key RAM wraps onto another slot.
  function automatic logic slot_present(slot_t slot);
    return 32'(slot) < NumSlots;
  endfunction

  function automatic logic ring_present(ring_t ring);
    return 32'(ring) < NumRings;
  endfunction

  function automatic logic kind_known(lzp_key_kind_e kind);
    return 3'(kind) <= 3'(KIND_CONT);
  endfunction

  typedef enum logic [1:0] {
    SlotEmpty     = 2'd0,
    SlotLoading   = 2'd1,
    SlotValid     = 2'd2,
    SlotScrubbing = 2'd3
  } slot_state_e;

  slot_state_e                   state_q           [NumSlots];
  ring_t                         owner_q           [NumSlots];
  lzp_key_meta_t                 meta_q            [NumSlots];
  logic          [NumCurves-1:0] bound_q;
  logic                          scrub_done_q;

  // secure load events
  slot_t                         skey_slot;
  logic                          first_accept;
  logic                          first_scrub;
  logic                          load_abort;
  logic                          write_commit;
  logic                          load_pending;
  logic                          load_held;
  slot_t                         load_slot;
  ring_t                         load_ring;
  lzp_key_meta_t                 load_meta;
  operand_t                      load_data;
  logic                          load_zero;
  slot_t                         load_zero_slot;

  // span requests
  logic                          span_busy;
  logic          [ NumSlots-1:0] span_lock;
  logic          [ NumSlots-1:0] span_claim;
  logic                          span_answer;
  logic                          span_error;
  span_len_t                     span_len;
  logic                          span_ram_rd;
  logic                          span_ram_wr;
  slot_t                         span_ram_addr;
  operand_t                      span_ram_data;
  lzp_key_meta_t                 span_ram_meta;
  logic                          span_ram;

  // ===========================================================================
  // Zeroize sources
  // ===========================================================================

  logic          [ NumSlots-1:0] zero_hit;
  logic          [ NumSlots-1:0] job_may_write;
  logic          [ NumSlots-1:0] job_window;
  logic          [ NumSlots-1:0] job_window_q;
  slot_t                         job_window_slot_q;
  span_len_t                     job_slots;

  // The job's slots are its key slot and the rest of its span. The span part
  // is registered from the sequencer's length, and a passed span check
  // claims the span in its own edge.
  assign job_slots = (job_span_len_i == '0) ? span_len_t'(1) : job_span_len_i;
  assign job_window = (NumSlots'(1) << job_slot_i) | span_claim
                    | ((job_window_slot_q == job_slot_i) ? job_window_q : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_window_q      <= '0;
      job_window_slot_q <= '0;
    end else begin
      job_window_q      <= job_active_i ? ~({NumSlots{1'b1}} << job_slots) << job_slot_i : '0;
      job_window_slot_q <= job_slot_i;
    end
  end

  // A fault zeroizes the job's slots only where the job's ring could write
  // them, so a job that names another ring's slot leaves that key alone.
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      job_may_write[s] = (state_q[s] == SlotEmpty)
                       || (state_q[s] == SlotValid && owner_q[s] == job_ring_i);
      zero_hit[s] = (zero_valid_i && zero_slot_i == slot_t'(s))
                  || (fault_zero_i && job_window[s] && job_may_write[s])
                  || (ring_reset_i[owner_q[s]]
                      && (state_q[s] == SlotValid || state_q[s] == SlotLoading));
    end
  end

  // ===========================================================================
  // Job requests
  // ===========================================================================

  // One request at a time. The job owns the RAM port in its accept cycle,
  // which gives key reads priority over every write path.
  logic          s1_valid_q;
  logic          s1_read_q;
  logic          s1_ok_q;
  reg_addr_t     s1_dst_q;
  logic          rsp_valid_q;
  rsp_t          rsp_q;

  logic          job_fire;
  logic          job_read;
  logic          job_write;
  logic          job_span;
  logic          job_present;
  logic          job_owned;
  logic          job_typed;
  logic          job_readable;
  logic          job_read_ok;
  logic          job_write_ok;
  lzp_key_meta_t job_meta;

  assign req_ready_o = !s1_valid_q && !rsp_valid_q && !span_busy;
  assign job_fire = req_valid_i && req_ready_o;
  assign job_read = (req_i.op == KS_READ);
  assign job_write = (req_i.op == KS_WRITE);
  assign job_span = (req_i.op == KS_SPAN) || (req_i.op == KS_SPANW);

  // An elliptic-curve read needs an EC key bound to the job's curve entry.
  // The type is checked with the owner, so a wrong key is refused in the
  // same cycle as a foreign one.
  assign job_present = slot_present(job_slot_i) && ring_present(job_ring_i);
  assign job_owned = job_present && (state_q[job_slot_i] == SlotValid)
                   && (owner_q[job_slot_i] == job_ring_i);
  assign job_typed = (meta_q[job_slot_i].kind == KIND_EC)
                   && (meta_q[job_slot_i].binding == job_curve_i);
  assign job_readable = job_owned && job_typed && !zero_hit[job_slot_i];
  assign job_read_ok = job_fire && job_read && job_readable;

  // A ring reset zeroizes by the owners before its edge, so a keygen write of
  // that ring in the same edge is refused. Its job is stopped by the reset
  // and its key must not outlive it.
  assign job_write_ok = job_fire && job_write && job_present && !zero_hit[job_slot_i]
                      && (job_owned || state_q[job_slot_i] == SlotEmpty)
                      && !(first_accept && skey_slot == job_slot_i)
                      && !ring_reset_i[job_ring_i];

  always_comb begin
    job_meta         = '0;
    job_meta.kind    = KIND_EC;
    job_meta.binding = job_curve_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_read_q  <= 1'b0;
      s1_ok_q    <= 1'b0;
      s1_dst_q   <= '0;
    end else begin
      s1_valid_q <= job_fire && !job_span;
      if (job_fire) begin
        s1_read_q <= job_read;
        s1_ok_q   <= job_read ? job_read_ok : job_write_ok;
        s1_dst_q  <= req_i.dst;
      end
    end
  end

  // ===========================================================================
  // Secure load port
  // ===========================================================================

  logic skey_present;
  logic skey_waits;
  logic skey_permitted;
  logic first_struck;
  logic load_struck;

  // A first beat waits while its slot is scrubbing. A host or keygen write to
  // the slot that a first beat takes in the same cycle is refused instead, so
  // the port's ready does not wait on the other write paths.
  assign skey_slot = skey_i.slot;
  assign skey_present = slot_present(skey_slot) && ring_present(skey_i.ring);
  assign skey_waits = skey_present && (state_q[skey_slot] == SlotScrubbing || span_lock[skey_slot]);

  // A zeroization of the slot or a reset of the load's ring in the edge of
  // the first beat is taken to follow that beat, so it aborts the load just
  // started. This keeps the register port's write decodes out of skey_ready_o.
  assign first_struck = zero_hit[skey_slot] || ring_reset_i[skey_i.ring];
  assign load_struck = zero_hit[load_slot];

  assign skey_permitted = skey_present && kind_known(
      skey_i.meta.kind
  ) && ((state_q[skey_slot] == SlotEmpty) ||
        (state_q[skey_slot] == SlotValid && owner_q[skey_slot] == skey_i.ring));

  lzp_keystore_load u_load (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .skey_valid_i     (skey_valid_i),
    .skey_ready_o     (skey_ready_o),
    .skey_i           (skey_i),
    .skey_rsp_valid_o (skey_rsp_valid_o),
    .skey_rsp_status_o(skey_rsp_status_o),
    .scrub_done_i     (scrub_done_q),
    .first_waits_i    (skey_waits),
    .first_permitted_i(skey_permitted),
    .first_struck_i   (first_struck),
    .load_struck_i    (load_struck),
    .ram_busy_i       (job_fire || span_ram),
    .first_accept_o   (first_accept),
    .first_scrub_o    (first_scrub),
    .load_abort_o     (load_abort),
    .write_commit_o   (write_commit),
    .load_pending_o   (load_pending),
    .load_held_o      (load_held),
    .load_slot_o      (load_slot),
    .load_ring_o      (load_ring),
    .load_meta_o      (load_meta),
    .load_data_o      (load_data),
    .load_zero_o      (load_zero),
    .load_zero_slot_o (load_zero_slot)
  );

  // ===========================================================================
  // Host commit
  // ===========================================================================

  logic host_fire;
  logic host_present;
  logic host_ok;
  logic hkey_done_q;
  logic hkey_ok_q;

  assign hkey_ready_o = !job_fire && !load_pending && !span_busy;
  assign host_fire = hkey_valid_i && hkey_ready_o;
  assign host_present = slot_present(hkey_slot_i) && ring_present(hkey_ring_i);
  assign host_ok      = host_fire && scrub_done_q && host_present && !zero_hit[hkey_slot_i]
                      && kind_known(
      hkey_meta_i.kind
  ) && ((state_q[hkey_slot_i] == SlotEmpty) ||
        (state_q[hkey_slot_i] == SlotValid && owner_q[hkey_slot_i] == hkey_ring_i)) &&
      !(first_accept && skey_slot == hkey_slot_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hkey_done_q <= 1'b0;
      hkey_ok_q   <= 1'b0;
    end else begin
      hkey_done_q <= host_fire;
      hkey_ok_q   <= host_ok;
    end
  end

  assign hkey_done_o = hkey_done_q;
  assign hkey_ok_o   = hkey_ok_q;

  // ===========================================================================
  // Scrub
  // ===========================================================================

  logic  [NumSlots-1:0] scrubbing;
  logic                 scrub_any;
  slot_t                scrub_slot;
  logic                 scrub_write;

  always_comb begin
    scrub_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      scrubbing[s] = (state_q[s] == SlotScrubbing);
      if (scrubbing[s]) begin
        scrub_slot = slot_t'(s);
      end
    end
  end

  assign scrub_any   = |scrubbing;
  assign scrub_write = scrub_any && !job_fire && !load_pending && !host_fire && !span_ram;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_done_q <= 1'b0;
    end else if (!scrub_any) begin
      scrub_done_q <= 1'b1;
    end
  end

  assign scrub_done_o = scrub_done_q;

  // ===========================================================================
  // Spans
  // ===========================================================================

  logic     [NumSlots-1:0] slot_valid;
  logic     [NumSlots-1:0] slot_owned;
  logic     [NumSlots-1:0] slot_writable;
  operand_t                ram_rd_data;

  // A span write is judged by the ownership rule of KS_WRITE on every slot.
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_valid[s] = (state_q[s] == SlotValid);
      slot_owned[s] = (owner_q[s] == job_ring_i);
      slot_writable[s] = job_may_write[s] && !zero_hit[s] && ring_present(job_ring_i) &&
          !(first_accept && skey_slot == slot_t'(s)) && !ring_reset_i[job_ring_i];
    end
  end

  lzp_keystore_span #(
    .Cfg(Cfg)
  ) u_span (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .start_i              (job_fire && job_span),
    .start_write_i        (req_i.op == KS_SPANW),
    .start_kind_i         (lzp_key_kind_e'(req_i.imm[KsKindLsb+:3])),
    .start_len_i          (req_i.b[KsSpanLsb+:KeySpanWidth]),
    .start_binding_i      (req_i.b[KsBindingLsb+:BindingWidth]),
    .start_check_binding_i(req_i.b[KsCheckBindingBit]),
    .flush_i              (span_flush_i),
    .job_active_i         (job_active_i),
    .job_slot_i           (job_slot_i),
    .slot_valid_i         (slot_valid),
    .slot_owned_i         (slot_owned),
    .slot_writable_i      (slot_writable),
    .slot_zero_i          (zero_hit),
    .slot_meta_i          (meta_q),
    .ring_reset_i         (ring_reset_i[job_ring_i]),
    .busy_o               (span_busy),
    .lock_o               (span_lock),
    .claim_o              (span_claim),
    .answer_valid_o       (span_answer),
    .answer_error_o       (span_error),
    .answer_len_o         (span_len),
    .ram_rd_o             (span_ram_rd),
    .ram_wr_o             (span_ram_wr),
    .ram_addr_o           (span_ram_addr),
    .ram_wr_data_o        (span_ram_data),
    .ram_wr_meta_o        (span_ram_meta),
    .ram_rd_data_i        (ram_rd_data),
    .rd_valid_o           (span_rd_valid_o),
    .rd_ready_i           (span_rd_ready_i),
    .rd_word_o            (span_rd_o),
    .wr_valid_i           (span_wr_valid_i),
    .wr_ready_o           (span_wr_ready_o),
    .wr_word_i            (span_wr_i)
  );

  assign span_ram = span_ram_rd || span_ram_wr;

  // ===========================================================================
  // Key RAM
  // ===========================================================================

  logic     ram_rd_en;
  logic     ram_wr_en;
  slot_t    ram_addr;
  operand_t ram_wr_data;

  // Span reads and writes of the job come first, as its KS_READ does.
  always_comb begin
    ram_rd_en   = job_read_ok;
    ram_wr_en   = 1'b0;
    ram_addr    = scrub_slot;
    ram_wr_data = '0;
    if (span_ram) begin
      ram_rd_en   = span_ram_rd;
      ram_wr_en   = span_ram_wr;
      ram_addr    = span_ram_addr;
      ram_wr_data = span_ram_data;
    end else if (job_fire) begin
      ram_wr_en   = job_write_ok;
      ram_addr    = job_slot_i;
      ram_wr_data = req_i.a;
    end else if (load_pending) begin
      ram_wr_en   = write_commit;
      ram_addr    = load_slot;
      ram_wr_data = load_data;
    end else if (host_fire) begin
      ram_wr_en   = host_ok;
      ram_addr    = hkey_slot_i;
      ram_wr_data = hkey_data_i;
    end else begin
      ram_wr_en = scrub_write;
    end
  end

  lzp_ram_1rw #(
    .Depth(NumSlots),
    .Width(OperandWidth)
  ) u_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (ram_rd_en),
    .wr_en_i  (ram_wr_en),
    .addr_i   (ram_addr),
    .wr_data_i(ram_wr_data),
    .rd_data_o(ram_rd_data)
  );

  // ===========================================================================
  // Slot state and metadata
  // ===========================================================================

  // The metadata is written with the key and cleared with it. An EC key
  // binds its curve entry, and the bound vector is taken from the next state
  // so that it matches the slots in every cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin : slot_update
    slot_state_e                   state_next;
    ring_t                         owner_next;
    lzp_key_meta_t                 meta_next;
    logic          [NumCurves-1:0] bound_next;

    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        state_q[s] <= SlotScrubbing;
        owner_q[s] <= '0;
        meta_q[s]  <= '0;
      end
      bound_q <= '0;
    end else begin
      bound_next = '0;
      for (int s = 0; s < NumSlots; s++) begin
        state_next = state_q[s];
        owner_next = owner_q[s];
        meta_next  = meta_q[s];
        if (zero_hit[s]) begin
          state_next = SlotScrubbing;
          meta_next  = '0;
        end else if (scrub_write && scrub_slot == slot_t'(s)) begin
          state_next = SlotEmpty;
          owner_next = '0;
          meta_next  = '0;
        end else if (first_accept && skey_slot == slot_t'(s)) begin
          state_next = first_scrub ? SlotScrubbing : SlotLoading;
          owner_next = skey_i.ring;
          meta_next  = '0;
        end else if (load_abort && load_slot == slot_t'(s)) begin
          state_next = SlotScrubbing;
          meta_next  = '0;
        end else if (write_commit && load_slot == slot_t'(s)) begin
          state_next = SlotValid;
          owner_next = load_ring;
          meta_next  = load_meta;
        end else if (host_ok && hkey_slot_i == slot_t'(s)) begin
          state_next = SlotValid;
          owner_next = hkey_ring_i;
          meta_next  = hkey_meta_i;
        end else if (job_write_ok && job_slot_i == slot_t'(s)) begin
          state_next = SlotValid;
          owner_next = job_ring_i;
          meta_next  = job_meta;
        end else if (span_ram_wr && span_ram_addr == slot_t'(s)) begin
          state_next = SlotValid;
          owner_next = job_ring_i;
          meta_next  = span_ram_meta;
        end

        state_q[s] <= state_next;
        owner_q[s] <= owner_next;
        meta_q[s]  <= meta_next;

        if (state_next == SlotValid && meta_next.kind == KIND_EC
            && 32'(meta_next.binding) < NumCurves) begin
          bound_next[meta_next.binding[CurveWidth-1:0]] = 1'b1;
        end
      end
      bound_q <= bound_next;
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : gen_status
    assign slot_valid_o[s] = (state_q[s] == SlotValid);
    assign slot_scrub_o[s] = (state_q[s] == SlotScrubbing);
    assign slot_owner_o[s] = owner_q[s];
  end

  assign entry_bound_o = bound_q;

  // ===========================================================================
  // Job response
  // ===========================================================================

  // The slot is checked again in the data cycle, so a zeroize that lands
  // between the two cycles returns zero and an error instead of the key.
  logic s1_still_owned;

  assign s1_still_owned = s1_ok_q && job_readable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (s1_valid_q || span_answer) begin
      rsp_valid_q <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      rsp_q        <= '0;
      rsp_q.dst    <= s1_dst_q;
      rsp_q.wen    <= s1_read_q;
      rsp_q.secret <= s1_read_q;
      if (s1_read_q) begin
        rsp_q.data             <= s1_still_owned ? ram_rd_data : '0;
        rsp_q.flags[FlagError] <= !s1_still_owned;
      end else begin
        rsp_q.flags[FlagError] <= !s1_ok_q;
      end
    end else if (span_answer) begin
      rsp_q                  <= '0;
      rsp_q.dst              <= s1_dst_q;
      rsp_q.flags[FlagError] <= span_error;
      rsp_q.flags[FlagZero]  <= span_error;
      if (!span_error) begin
        rsp_q.data[KeySpanWidth-1:0] <= span_len;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  // ===========================================================================
  // Job slot loss
  // ===========================================================================

  logic [NumSlots-1:0] load_zero_vec;
  logic                slot_lost_q;

  assign load_zero_vec = load_zero ? NumSlots'(1) << load_zero_slot : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_lost_q <= 1'b0;
    end else begin
      slot_lost_q <= job_active_i && ((job_window & (zero_hit | load_zero_vec)) != '0);
    end
  end

  assign job_slot_lost_o = slot_lost_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));
  a_req_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> job_active_i);
  a_req_op_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i |-> (job_read || job_write || job_span));
  a_hkey_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hkey_valid_i && !hkey_ready_o |=> hkey_valid_i);
  a_hkey_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hkey_done_o |-> $past(host_fire));
  a_no_port_before_scrub :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !scrub_done_q |-> !skey_ready_o && !host_ok);
  a_scrub_done_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_done_q |=> scrub_done_q);
  a_read_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_read_q && s1_still_owned
      |-> state_q[job_slot_i] == SlotValid && owner_q[job_slot_i] == job_ring_i
          && meta_q[job_slot_i].kind == KIND_EC);
  a_missing_job_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_fire && !job_present |=> s1_valid_q && !s1_ok_q);
  a_missing_skey_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !skey_present |-> !first_accept);
  a_unknown_kind_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !kind_known(
      skey_i.meta.kind
  ) |-> !first_accept);
  a_missing_host_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    host_fire && (!host_present || !kind_known(
      hkey_meta_i.kind
  )) |-> !host_ok);
  a_error_data_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.flags[FlagError] |-> rsp_o.data == '0);

  // Every zeroization of the running job's slot raises the lost flag in its
  // edge, and nothing else does.
  logic  [NumSlots-1:0] watched_q;
  logic  [NumSlots-1:0] job_window_seen_q;
  logic                 load_zero_q;
  slot_t                load_zero_slot_q;
  logic  [NumSlots-1:0] scrubbing_now;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      scrubbing_now[s] = (state_q[s] == SlotScrubbing);
    end
  end

  always_ff @(posedge clk_i) begin
    watched_q <= job_active_i ? job_window & ~scrubbing_now : '0;
    job_window_seen_q <= job_active_i ? job_window : '0;
    load_zero_q <= load_zero;
    load_zero_slot_q <= load_zero_slot;
  end

  a_lost_on_zeroization :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (watched_q & scrubbing_now) != '0 |-> job_slot_lost_o);
  a_lost_only_on_zeroization :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_slot_lost_o |-> (job_window_seen_q & scrubbing_now) != '0);
  a_span_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(span_ram && (job_fire && !job_span)));
  a_span_write_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    span_ram_wr |-> !zero_hit[span_ram_addr]
                    && (state_q[span_ram_addr] == SlotEmpty
                        || (state_q[span_ram_addr] == SlotValid
                            && owner_q[span_ram_addr] == job_ring_i)));
  a_span_answer_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) span_answer |-> !s1_valid_q);
  a_load_zero_scrubs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_zero_q |-> state_q[load_zero_slot_q] == SlotScrubbing);

  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot_asserts
    a_owner_present :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q[s] == SlotValid || state_q[s] == SlotLoading) |-> 32'(owner_q[s]) < NumRings);
    a_loading_is_load_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[s] == SlotLoading |-> load_held && load_slot == slot_t'(s));
    a_meta_cleared :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[s] != SlotValid |-> meta_q[s] == '0);
  end

  // the bound vector follows the slots
  logic [NumCurves-1:0] bound_now;

  always_comb begin
    bound_now = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (state_q[s] == SlotValid && meta_q[s].kind == KIND_EC && 32'(meta_q[s].binding) < NumCurves) begin
        bound_now[meta_q[s].binding[CurveWidth-1:0]] = 1'b1;
      end
    end
  end

  a_bound_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_bound_o == bound_now);
`endif

endmodule
