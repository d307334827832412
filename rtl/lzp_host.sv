// =============================================================================
// lzp_host.sv : registers, job rings, ring selection, completions, interrupts
// =============================================================================

module lzp_host
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg        = LzpCfg,
  parameter type      axil_req_t = lzp_axil_req_t,
  parameter type      axil_rsp_t = lzp_axil_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,

  input  axil_req_t axil_req_i,
  output axil_rsp_t axil_rsp_o,
  output logic      irq_o,

  // descriptor fetch and completion writes through lzp_dma
  output logic                              fetch_valid_o,
  input  logic                              fetch_ready_i,
  output lzp_fetch_req_t                    fetch_req_o,
  input  logic                              fetch_rsp_valid_i,
  input  lzp_fetch_rsp_t                    fetch_rsp_i,
  output logic                              cplw_valid_o,
  input  logic                              cplw_ready_i,
  output lzp_cplw_req_t                     cplw_req_o,
  input  logic                              cplw_rsp_valid_i,
  input  lzp_cplw_rsp_t                     cplw_rsp_i,
  input  logic           [Cfg.NumRings-1:0] dma_ring_busy_i,

  // sequencer
  output logic                         job_valid_o,
  input  logic                         job_ready_i,
  output lzp_job_t                     job_o,
  input  logic                         done_valid_i,
  output logic                         done_ready_o,
  input  lzp_done_t                    done_i,
  input  logic                         quiet_i,
  input  logic                         engine_idle_i,
  output logic      [Cfg.NumRings-1:0] kill_o,
  output logic      [Cfg.NumRings-1:0] curve_perm_o,
  output logic      [            31:0] ent_timeout_o,

  // key window, zeroize and ring resets to lzp_keystore
  output logic                             hkey_valid_o,
  input  logic                             hkey_ready_i,
  output slot_t                            hkey_slot_o,
  output ring_t                            hkey_ring_o,
  output lzp_key_meta_t                    hkey_meta_o,
  output operand_t                         hkey_data_o,
  input  logic                             hkey_done_i,
  input  logic                             hkey_ok_i,
  output logic                             zero_valid_o,
  output slot_t                            zero_slot_o,
  output logic          [Cfg.NumRings-1:0] ring_reset_o,

  // status
  input logic  [ Cfg.NumSlots-1:0] slot_valid_i,
  input logic  [ Cfg.NumSlots-1:0] slot_scrub_i,
  input ring_t                     slot_owner_i [Cfg.NumSlots],
  input logic                      scrub_done_i,
  input logic  [Cfg.NumCurves-1:0] curve_valid_i
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned NumRings = Cfg.NumRings;
  localparam int unsigned RingBits = (NumRings > 1) ? $clog2(NumRings) : 1;
  localparam int unsigned CplDepth = 2;
  localparam int unsigned StreakWidth = 5;

  typedef logic [AxilDataWidth-1:0] word_t;
  typedef logic [RingBits-1:0] ring_sel_t;

  // Ring fields of the shared structs are RingWidth bits wide and carry only
  // ring numbers of this build.
  function automatic ring_sel_t sel(ring_t ring);
    return ring_sel_t'(ring);
  endfunction

  if (NumRings < 1 || NumRings > 16 || RingBits > RingWidth) begin : g_bad_rings
    $error("lzp_host: NumRings must be 1 to 16");
  end

  // ===========================================================================
  // Register port and global registers
  // ===========================================================================

  logic  [NumRings-1:0] ring_wr;
  logic  [         5:0] ring_wr_offset;
  word_t                ring_wr_data;
  logic  [         5:0] ring_rd_offset;
  word_t                ring_rd_data    [NumRings];
  logic  [NumRings-1:0] ring_cause;
  logic  [NumRings-1:0] ring_halt;
  logic  [NumRings-1:0] ring_reset_done;
  logic  [NumRings-1:0] ring_wr_refused;
  logic                 quiesce;
  logic                 quiesce_set;
  logic                 idle;

  lzp_host_regs #(
    .Cfg       (Cfg),
    .axil_req_t(axil_req_t),
    .axil_rsp_t(axil_rsp_t)
  ) u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .axil_req_i       (axil_req_i),
    .axil_rsp_o       (axil_rsp_o),
    .irq_o            (irq_o),
    .ring_wr_o        (ring_wr),
    .ring_wr_offset_o (ring_wr_offset),
    .ring_wr_data_o   (ring_wr_data),
    .ring_rd_offset_o (ring_rd_offset),
    .ring_rd_data_i   (ring_rd_data),
    .ring_wr_refused_i(|ring_wr_refused),
    .ring_cause_i     (ring_cause),
    .ring_halt_i      (ring_halt),
    .ring_reset_done_i(ring_reset_done),
    .idle_i           (idle),
    .quiesce_o        (quiesce),
    .quiesce_set_o    (quiesce_set),
    .curve_perm_o     (curve_perm_o),
    .ent_timeout_o    (ent_timeout_o),
    .hkey_valid_o     (hkey_valid_o),
    .hkey_ready_i     (hkey_ready_i),
    .hkey_slot_o      (hkey_slot_o),
    .hkey_ring_o      (hkey_ring_o),
    .hkey_meta_o      (hkey_meta_o),
    .hkey_data_o      (hkey_data_o),
    .hkey_done_i      (hkey_done_i),
    .hkey_ok_i        (hkey_ok_i),
    .zero_valid_o     (zero_valid_o),
    .zero_slot_o      (zero_slot_o),
    .slot_valid_i     (slot_valid_i),
    .slot_scrub_i     (slot_scrub_i),
    .slot_owner_i     (slot_owner_i),
    .scrub_done_i     (scrub_done_i),
    .curve_valid_i    (curve_valid_i)
  );

  // ===========================================================================
  // Rings
  // ===========================================================================

  logic        [NumRings-1:0] ring_eligible;
  logic        [NumRings-1:0] ring_stopping;
  logic        [NumRings-1:0] ring_dropping;
  logic        [NumRings-1:0] ring_flush_ready;
  logic        [         3:0] ring_weight      [NumRings];
  logic        [         3:0] ring_size        [NumRings];
  ring_index_t                ring_cons        [NumRings];
  ring_index_t                ring_issued      [NumRings];
  logic        [        63:0] ring_desc_addr   [NumRings];
  logic        [        63:0] ring_cpl_base    [NumRings];
  logic        [NumRings-1:0] ring_fetch;
  logic        [NumRings-1:0] ring_record;
  logic        [NumRings-1:0] ring_flush;
  logic        [NumRings-1:0] ring_cpl_ok;
  logic        [NumRings-1:0] ring_cpl_error;
  logic        [NumRings-1:0] ring_in_block;
  logic        [NumRings-1:0] ring_busy;
  logic        [NumRings-1:0] ring_reset_start;
  logic        [NumRings-1:0] fetch_open;

  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    lzp_host_ring #(
      .Cfg(Cfg)
    ) u_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_valid_i   (ring_wr[r]),
      .wr_offset_i  (ring_wr_offset),
      .wr_data_i    (ring_wr_data),
      .rd_offset_i  (ring_rd_offset),
      .rd_data_o    (ring_rd_data[r]),
      .wr_refused_o (ring_wr_refused[r]),
      .fetch_i      (ring_fetch[r]),
      .fetch_open_i (fetch_open[r]),
      .record_i     (ring_record[r]),
      .flush_i      (ring_flush[r]),
      .cpl_ok_i     (ring_cpl_ok[r]),
      .cpl_error_i  (ring_cpl_error[r]),
      .cpl_cause_i  ({6'b0, cplw_rsp_i.resp}),
      .in_block_i   (ring_in_block[r]),
      .busy_i       (ring_busy[r]),
      .eligible_o   (ring_eligible[r]),
      .stopping_o   (ring_stopping[r]),
      .dropping_o   (ring_dropping[r]),
      .flush_ready_o(ring_flush_ready[r]),
      .weight_o     (ring_weight[r]),
      .size_o       (ring_size[r]),
      .cons_o       (ring_cons[r]),
      .issued_o     (ring_issued[r]),
      .desc_addr_o  (ring_desc_addr[r]),
      .cpl_base_o   (ring_cpl_base[r]),
      .cause_o      (ring_cause[r]),
      .halt_o       (ring_halt[r]),
      .reset_start_o(ring_reset_start[r]),
      .reset_done_o (ring_reset_done[r])
    );
  end

  // ===========================================================================
  // Weighted round-robin
  // ===========================================================================

  // The last granted ring keeps the grant for WEIGHT+1 consecutive fetches
  // while it stays eligible. Otherwise the search starts at the next ring up
  // and wraps around to the last ring itself.
  ring_sel_t                   last_q;
  logic      [StreakWidth-1:0] streak_q;
  logic                        keep;
  logic      [ 2*NumRings-1:0] rotated;
  ring_sel_t                   next_offset;
  logic      [     RingBits:0] next_sum;
  logic                        any_eligible;
  ring_sel_t                   grant;
  logic                        fetch_issue;

  assign keep    = ring_eligible[last_q] && (streak_q <= StreakWidth'(ring_weight[last_q]));
  assign rotated = {ring_eligible, ring_eligible} >> ((RingBits + 1)'(last_q) + 1'b1);

  always_comb begin
    next_offset = '0;
    for (int i = NumRings - 1; i >= 0; i--) begin
      if (rotated[i]) begin
        next_offset = ring_sel_t'(i);
      end
    end
  end

  // next ring up, wrapped to the ring count
  assign next_sum = (RingBits + 1)'(last_q) + (RingBits + 1)'(next_offset) + 1'b1;
  assign any_eligible = |ring_eligible;
  assign grant        = keep ? last_q :
                        (next_sum >= (RingBits + 1)'(NumRings)) ?
                        ring_sel_t'(next_sum - (RingBits + 1)'(NumRings)) : ring_sel_t'(next_sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q   <= ring_sel_t'(NumRings - 1);
      streak_q <= '0;
    end else if (fetch_issue) begin
      last_q   <= grant;
      streak_q <= keep ? streak_q + 1'b1 : StreakWidth'(1);
    end
  end

  // ===========================================================================
  // Descriptor fetch and the held job
  // ===========================================================================

  logic        fetch_wait_q;
  ring_sel_t   fetch_ring_q;
  ring_index_t fetch_index_q;
  logic        pend_valid_q;
  logic        pend_error_q;
  lzp_job_t    pend_job_q;
  logic        pend_discard;
  logic        run_valid_q;
  ring_sel_t   run_ring_q;
  logic        slot_busy;
  logic        job_fire;
  logic        done_fire;
  logic        done_push;
  logic        desc_error_push;
  logic        flush_push;
  ring_sel_t   flush_ring;
  logic        cq_full;
  logic        cq_empty;
  logic        record_out_q;

  assign slot_busy = fetch_valid_o || fetch_wait_q || pend_valid_q;
  assign fetch_issue = !slot_busy && !quiesce && scrub_done_i && any_eligible &&
                       (engine_idle_i && !run_valid_q || quiet_i);

  assign ring_fetch = fetch_issue ? (NumRings'(1) << grant) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_o <= 1'b0;
      fetch_req_o   <= '0;
      fetch_wait_q  <= 1'b0;
      fetch_ring_q  <= '0;
      fetch_index_q <= '0;
    end else begin
      if (fetch_issue) begin
        fetch_valid_o    <= 1'b1;
        fetch_req_o.ring <= ring_t'(grant);
        fetch_req_o.addr <= ring_desc_addr[grant];
        fetch_ring_q     <= grant;
        fetch_index_q    <= ring_cons[grant];
      end else if (fetch_valid_o && fetch_ready_i) begin
        fetch_valid_o <= 1'b0;
        fetch_wait_q  <= 1'b1;
      end
      if (fetch_rsp_valid_i) begin
        fetch_wait_q <= 1'b0;
      end
    end
  end

  // A descriptor of a ring that aborts, resets or halts is dropped, on arrival
  // or while held. The abort flush writes its record.
  assign pend_discard = pend_valid_q && ring_stopping[sel(pend_job_q.ring)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_error_q <= 1'b0;
      pend_job_q   <= '0;
    end else begin
      if (job_fire || desc_error_push || pend_discard) begin
        pend_valid_q <= 1'b0;
      end
      if (fetch_rsp_valid_i && fetch_wait_q && !ring_stopping[fetch_ring_q]) begin
        pend_valid_q     <= 1'b1;
        pend_error_q     <= fetch_rsp_i.error;
        pend_job_q.ring  <= ring_t'(fetch_ring_q);
        pend_job_q.index <= fetch_index_q;
        pend_job_q.desc  <= fetch_rsp_i.desc;
      end
    end
  end

  // A failed fetch completes behind the running job to keep ring order.
  assign job_valid_o = pend_valid_q && !pend_error_q && !run_valid_q && !pend_discard;
  assign job_o = pend_job_q;
  assign job_fire = job_valid_o && job_ready_i;
  assign desc_error_push = pend_valid_q && pend_error_q && !run_valid_q && !pend_discard &&
                           !cq_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
      run_ring_q  <= '0;
    end else begin
      if (done_fire) begin
        run_valid_q <= 1'b0;
      end
      if (job_fire) begin
        run_valid_q <= 1'b1;
        run_ring_q  <= sel(pend_job_q.ring);
      end
    end
  end

  // ===========================================================================
  // Abort flush
  // ===========================================================================

  // The flush serves the lowest ring that is ready and hands its record
  // straight to the idle writer once the queue is empty. A flush record held
  // by QUIESCE therefore never sits in the queue in front of job records. A
  // QUIESCE write holds the flush from its own edge on.
  logic [NumRings-1:0] flush_candidates;

  assign flush_candidates = (quiesce || quiesce_set) ? '0 : ring_flush_ready;

  always_comb begin
    flush_ring = '0;
    for (int r = NumRings - 1; r >= 0; r--) begin
      if (flush_candidates[r]) begin
        flush_ring = ring_sel_t'(r);
      end
    end
  end

  // Job records go first when both are ready in one cycle.
  assign flush_push = (flush_candidates != '0) && !done_push && !desc_error_push && cq_empty &&
                      !record_out_q;
  assign ring_flush = flush_push ? (NumRings'(1) << flush_ring) : '0;

  // ===========================================================================
  // Completion queue
  // ===========================================================================

  lzp_done_t                      cq_q         [CplDepth];
  logic      [$clog2(CplDepth):0] cq_wr_q;
  logic      [$clog2(CplDepth):0] cq_rd_q;
  logic      [      CplDepth-1:0] cq_live_q;
  lzp_done_t                      cq_head;
  logic                           cq_push;
  lzp_done_t                      cq_entry;
  logic                           cq_pop;
  logic                           cq_drop;
  logic                           cplw_load;
  logic                           record_take;
  lzp_done_t                      writer_entry;

  // The record of a job of a resetting or halted ring is not written.
  assign cq_full      = (cq_wr_q - cq_rd_q) == ($clog2(CplDepth) + 1)'(CplDepth);
  assign cq_empty     = (cq_wr_q == cq_rd_q);
  assign cq_head      = cq_q[cq_rd_q[$clog2(CplDepth)-1:0]];
  assign done_ready_o = !cq_full;
  assign done_fire    = done_valid_i && done_ready_o;
  assign done_push    = done_fire && !ring_dropping[sel(done_i.ring)];
  assign cq_push      = done_push || desc_error_push;
  assign record_take  = cq_push || flush_push;
  assign ring_record  = record_take ? (NumRings'(1) << cq_entry.ring) : '0;

  always_comb begin
    cq_entry = done_i;
    if (desc_error_push) begin
      cq_entry.ring   = pend_job_q.ring;
      cq_entry.index  = pend_job_q.index;
      cq_entry.status = ST_DESC_ERROR;
      cq_entry.cycles = '0;
    end else if (flush_push) begin
      cq_entry.ring   = ring_t'(flush_ring);
      cq_entry.index  = ring_issued[flush_ring];
      cq_entry.status = ST_ABORTED;
      cq_entry.cycles = '0;
    end
  end

  // Queued records of a ring that resets or halts are dropped at the head.
  // A record leaves the queue only once the previous one has its response,
  // because a failed response halts its ring and the records behind it must
  // still be here to be dropped.
  assign cq_drop   = !cq_empty && ring_dropping[sel(cq_head.ring)];
  assign cplw_load = !cq_empty && !cq_drop && !record_out_q;
  assign cq_pop    = cq_drop || cplw_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_wr_q   <= '0;
      cq_rd_q   <= '0;
      cq_live_q <= '0;
    end else begin
      if (cq_push) begin
        cq_q[cq_wr_q[$clog2(CplDepth)-1:0]]      <= cq_entry;
        cq_live_q[cq_wr_q[$clog2(CplDepth)-1:0]] <= 1'b1;
        cq_wr_q                                  <= cq_wr_q + 1'b1;
      end
      if (cq_pop) begin
        cq_live_q[cq_rd_q[$clog2(CplDepth)-1:0]] <= 1'b0;
        cq_rd_q <= cq_rd_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Completion record write
  // ===========================================================================

  logic        [3:0] head_size;
  ring_index_t       head_mask;
  lzp_cpl_t          head_record;
  logic              writer_load;

  assign writer_load  = cplw_load || flush_push;
  assign writer_entry = flush_push ? cq_entry : cq_head;
  assign head_size    = ring_size[sel(writer_entry.ring)];
  assign head_mask    = (ring_index_t'(1) << head_size) - 1'b1;

  always_comb begin
    head_record        = '0;
    head_record.index  = writer_entry.index;
    head_record.status = writer_entry.status;
    head_record.phase  = !writer_entry.index[head_size];
    head_record.cycles = writer_entry.cycles;
  end

  // record from load to response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_out_q <= 1'b0;
    end else if (writer_load) begin
      record_out_q <= 1'b1;
    end else if (cplw_rsp_valid_i) begin
      record_out_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cplw_valid_o <= 1'b0;
      cplw_req_o   <= '0;
    end else begin
      if (cplw_valid_o && cplw_ready_i) begin
        cplw_valid_o <= 1'b0;
      end
      if (writer_load) begin
        cplw_valid_o <= 1'b1;
        cplw_req_o.ring <= writer_entry.ring;
        cplw_req_o.addr <= ring_cpl_base[sel(
            writer_entry.ring
        )] + {44'b0, writer_entry.index & head_mask, 4'b0};
        cplw_req_o.record <= head_record;
      end
    end
  end

  always_comb begin
    ring_cpl_ok    = '0;
    ring_cpl_error = '0;
    if (cplw_rsp_valid_i) begin
      ring_cpl_ok[sel(cplw_rsp_i.ring)]    = !cplw_rsp_i.error;
      ring_cpl_error[sel(cplw_rsp_i.ring)] = cplw_rsp_i.error;
    end
  end

  // ===========================================================================
  // Ring activity, abort and ring reset
  // ===========================================================================

  // A ring is busy while any transaction of it is queued here or in flight
  // in lzp_dma, and it has a job in the block from fetch to done.
  always_comb begin
    ring_busy     = dma_ring_busy_i;
    ring_in_block = '0;
    for (int i = 0; i < CplDepth; i++) begin
      if (cq_live_q[i]) begin
        ring_busy[sel(cq_q[i].ring)] = 1'b1;
      end
    end
    if (cplw_valid_o) begin
      ring_busy[sel(cplw_req_o.ring)] = 1'b1;
    end
    if (fetch_valid_o || fetch_wait_q) begin
      ring_in_block[fetch_ring_q] = 1'b1;
    end
    fetch_open = '0;
    if (fetch_valid_o || fetch_wait_q) begin
      fetch_open[fetch_ring_q] = 1'b1;
    end
    if (pend_valid_q) begin
      ring_in_block[sel(pend_job_q.ring)] = 1'b1;
    end
    if (run_valid_q) begin
      ring_in_block[run_ring_q] = 1'b1;
    end
  end

  assign kill_o = ring_stopping;
  assign ring_reset_o = ring_reset_start;

  // ===========================================================================
  // Idle
  // ===========================================================================

  assign idle = !slot_busy && !run_valid_q && cq_empty && !cplw_valid_o &&
                (dma_ring_busy_i == '0) && engine_idle_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // completion index expected next on each ring
  ring_index_t expect_q[NumRings];
  logic [1:0] jobs_inside;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NumRings; r++) begin
        expect_q[r] <= '0;
      end
    end else begin
      if (record_take) begin
        expect_q[sel(cq_entry.ring)] <= cq_entry.index + 1'b1;
      end
      for (int r = 0; r < NumRings; r++) begin
        if (ring_reset_done[r]) begin
          expect_q[r] <= '0;
        end
      end
    end
  end

  assign jobs_inside = 2'(slot_busy) + 2'(run_valid_q);

  fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_valid_o && !fetch_ready_i |=> fetch_valid_o && $stable(
      fetch_req_o
  ));
  cplw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cplw_valid_o && !cplw_ready_i |=> cplw_valid_o && $stable(
      cplw_req_o
  ));
  job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));
  two_jobs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jobs_inside <= 2'd2);
  ring_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_take |-> cq_entry.index == expect_q[sel(
      cq_entry.ring
  )]);
  issued_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_take |-> cq_entry.index == ring_issued[sel(
      cq_entry.ring
  )]);
  one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {done_push, desc_error_push, flush_push}
  ));
  fetch_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_issue |-> !fetch_valid_o && !fetch_wait_q);
  done_of_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_fire |-> run_valid_q && done_i.ring == ring_t'(run_ring_q));
  fetch_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_rsp_valid_i |-> fetch_wait_q);
  record_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cplw_rsp_valid_i |-> record_out_q && !cplw_valid_o);
  writer_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cplw_load && flush_push));
  flush_held_by_quiesce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_push |-> !quiesce && !quiesce_set && !record_out_q);
`endif

endmodule
