// =============================================================================
// lzp_seq_ctrl.sv : job acceptance, status, drain and scrub
// =============================================================================

module lzp_seq_ctrl
  import lzp_pkg::*;
  import lzp_seq_pkg::*;
#(
  parameter lzp_cfg_t Cfg = LzpCfg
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
  output logic      idle_o,

  input logic [ Cfg.NumRings-1:0] kill_i,
  input logic [ Cfg.NumRings-1:0] curve_perm_i,
  input logic [Cfg.NumCurves-1:0] entry_bound_i,

  // running job
  output logic       job_active_o,
  output lzp_job_t   job_o,
  output logic       job_load_o,
  output logic       load_open_o,
  // admission reads the valid bit only
  /* verilator lint_off UNUSEDSIGNAL */
  input  lzp_curve_t curve_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // program entry from the ROM
  output lzp_opcode_e entry_opcode_o,
  input  pc_t         entry_pc_i,
  input  logic        entry_valid_i,

  // issue stage
  output logic        start_o,
  output pc_t         start_pc_o,
  output logic        stop_o,
  output logic        draw_stop_o,
  input  logic        end_i,
  input  lzp_status_e end_status_i,
  input  logic        drained_i,
  input  logic        key_used_i,
  output logic        clear_o,

  // register file scrub
  output logic rf_scrub_o,
  input  logic rf_scrub_busy_i,

  // events that end a job early
  input  logic slot_lost_i,
  input  logic bus_error_i,
  input  logic store_refused_i,
  input  logic entropy_timeout_i,
  input  logic dma_idle_i,
  output logic fault_zero_o,
  output logic withdraw_o,

  // long-integer unit
  output logic long_job_o,
  input  logic bn_idle_i,
  output logic bn_flush_o,
  output logic bn_scrub_o,
  input  logic bn_scrub_busy_i
);

  localparam int unsigned SettleCycles = 3;
  localparam int unsigned LengthWidth = 16;
  localparam int unsigned MinModBits = 256;

  typedef enum logic [2:0] {
    StIdle,
    StCheck,
    StRun,
    StDrain,
    StScrubReq,
    StScrubWait,
    StDone
  } state_e;

  // causes that end a job early, in order of precedence
  typedef enum logic [2:0] {
    StopZeroized = 3'd0,
    StopAborted  = 3'd1,
    StopBusError = 3'd2,
    StopFault    = 3'd3,
    StopEntropy  = 3'd4,
    StopNone     = 3'd7
  } stop_e;

  state_e            state_q;
  state_e            state_d;
  lzp_job_t          job_q;
  lzp_status_e       status_q;
  stop_e             stop_q;
  logic              zeroized_q;
  cycles_t           cycles_q;
  logic        [1:0] settle_q;
  logic              key_used_q;
  logic              refused_q;
  logic              perm_q;
  logic              bound_q;

  // ===========================================================================
  // Early-end events
  // ===========================================================================

  logic              killed;
  logic              event_now;
  stop_e             event_stop;
  lzp_status_e       event_status;
  logic              in_job;
  logic              watch_bus;
  logic              zeroize_seen;
  logic              is_keygen;
  logic              names_slot;

  // Bus error and entropy timeout are levels that their units clear only at
  // the next job or request, so only their rising edges count.
  logic              bus_error_q;
  logic              timeout_q;
  logic              bus_error_rise;
  logic              timeout_rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_error_q <= 1'b0;
      timeout_q   <= 1'b0;
    end else begin
      bus_error_q <= bus_error_i;
      timeout_q   <= entropy_timeout_i;
    end
  end

  assign bus_error_rise = bus_error_i && !bus_error_q;
  assign timeout_rise   = entropy_timeout_i && !timeout_q;
  assign killed         = kill_i[job_q.ring];
  assign in_job         = state_q inside {StCheck, StRun, StDrain};
  assign watch_bus      = state_q inside {StRun, StDrain};
  assign is_keygen      = (job_q.desc.opcode == OP_KEYGEN);

  // A zeroize of the named slot stops the job whether or not it has read the
  // key yet. One seen during the checks is held until the program runs, and
  // a job refused by its checks keeps its check status, also when its ring
  // is aborted while it drains.
  assign zeroize_seen   = names_slot && (slot_lost_i || zeroized_q) && !refused_q;

  always_comb begin
    event_stop = StopNone;
    if (watch_bus && zeroize_seen) begin
      event_stop = StopZeroized;
    end else if (killed && !refused_q) begin
      event_stop = StopAborted;
    end else if (watch_bus && bus_error_rise) begin
      event_stop = StopBusError;
    end else if (watch_bus && store_refused_i) begin
      event_stop = StopFault;
    end else if (watch_bus && timeout_rise) begin
      event_stop = StopEntropy;
    end
  end

  always_comb begin
    case (event_stop)
      StopZeroized: event_status = ST_KEY_ZEROIZED;
      StopBusError: event_status = ST_BUS_ERROR;
      StopFault:    event_status = ST_FAULT;
      StopEntropy:  event_status = ST_ENTROPY_ERROR;
      default:      event_status = ST_ABORTED;
    endcase
  end

  // A later cause that comes first in precedence replaces the recorded one
  // until the job has drained, because both are pending at its boundary.
  assign event_now = in_job && (event_stop < stop_q);

  // ===========================================================================
  // Admission checks
  // ===========================================================================

  logic                          curve_in_range;
  logic                          is_load;
  lzp_status_e                   check_status;
  logic                          check_ok;

  logic                          is_x25519;
  logic                          slot_in_range;
  logic                          is_long;
  logic                          length_ok;

  logic        [LengthWidth-1:0] mod_bits;
  logic        [LengthWidth-1:0] exp_bits;

  assign is_long = job_q.desc.opcode inside {OP_MODEXP_PUB, OP_MODEXP};
  assign mod_bits = job_q.desc.reserved[DescModBitsLsb+:LengthWidth];
  assign exp_bits = job_q.desc.reserved[DescExpBitsLsb+:LengthWidth];
  assign length_ok = mod_bits >= LengthWidth'(MinModBits) && mod_bits <= LengthWidth'(Cfg.LongMaxBits)
                  && exp_bits != '0 && exp_bits <= mod_bits;

  assign is_load = (job_q.desc.opcode == OP_CURVE_LOAD);

  // a valid EC slot bound to the entry that a new job names
  logic next_bound;

  assign next_bound = (32'(job_i.desc.curve) < Cfg.NumCurves)
                    && entry_bound_i[job_i.desc.curve[CurveWidth-1:0]];
  assign is_x25519 = (job_q.desc.opcode == OP_X25519);
  assign curve_in_range = (32'(job_q.desc.curve) < Cfg.NumCurves);

  // A long job reads no curve entry and names no slot.
  always_comb begin
    check_ok     = 1'b0;
    check_status = ST_OK;
    if (!(job_q.desc.opcode inside {[OP_CURVE_LOAD : OP_MODEXP]})) begin
      check_status = ST_BAD_OPCODE;
    end else if (is_long && !length_ok) begin
      check_status = ST_LENGTH_ERROR;
    end else if (!is_long && !curve_in_range) begin
      check_status = ST_BAD_CURVE;
    end else if (is_load && (!perm_q || bound_q)) begin
      check_status = ST_CURVE_ERROR;
    end else if (!is_load && !is_long && !curve_i.valid) begin
      check_status = ST_BAD_CURVE;
    end else if (!is_load && !is_long && (is_x25519 != (curve_i.field == FIELD_MONT))) begin
      check_status = ST_BAD_CURVE;
    end else if (names_slot && !slot_in_range) begin
      check_status = ST_KEY_ERROR;
    end else if (!entry_valid_i) begin
      check_status = ST_BAD_OPCODE;
    end else begin
      check_ok = 1'b1;
    end
  end

  assign entry_opcode_o = lzp_opcode_e'(job_q.desc.opcode);

  // slot byte of an opcode that uses a slot, against the slots of the build
  assign names_slot = job_q.desc.opcode inside {OP_KEYGEN, OP_ECDH, OP_SIGN}
                    || (job_q.desc.opcode inside {OP_POINT_MUL, OP_X25519}
                        && job_q.desc.flags[FlagKeyInSlot]);
  assign slot_in_range = (32'(job_q.desc.key_slot) < Cfg.NumSlots);

  // ===========================================================================
  // State machine
  // ===========================================================================

  always_comb begin
    state_d = state_q;
    case (state_q)
      StIdle: begin
        if (job_valid_i && job_ready_o) state_d = StCheck;
      end
      StCheck: begin
        if (event_now) begin
          state_d = StDrain;
        end else if (settle_q == '0) begin
          state_d = check_ok ? StRun : StDrain;
        end
      end
      StRun: begin
        if (event_now || end_i) state_d = StDrain;
      end
      StDrain: begin
        if (drained_i && dma_idle_i && bn_idle_i) state_d = StScrubReq;
      end
      StScrubReq: state_d = StScrubWait;
      StScrubWait: begin
        if (!rf_scrub_busy_i && !bn_scrub_busy_i) state_d = StDone;
      end
      StDone: begin
        if (done_ready_i) state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      job_q      <= '0;
      status_q   <= ST_OK;
      stop_q     <= StopNone;
      zeroized_q <= 1'b0;
      cycles_q   <= '0;
      settle_q   <= '0;
      key_used_q <= 1'b0;
      refused_q  <= 1'b0;
      perm_q     <= 1'b0;
      bound_q    <= 1'b0;
    end else begin
      state_q <= state_d;

      if (state_q != StIdle && state_q != StDone && !refused_q) cycles_q <= cycles_q + 1'b1;

      if (state_q == StIdle && job_valid_i && job_ready_o) begin
        job_q      <= job_i;
        status_q   <= ST_OK;
        stop_q     <= StopNone;
        zeroized_q <= 1'b0;
        cycles_q   <= '0;
        settle_q   <= 2'(SettleCycles - 1);
        key_used_q <= 1'b0;
        refused_q  <= 1'b0;
        perm_q     <= curve_perm_i[job_i.ring];
        bound_q    <= next_bound;
      end

      if (state_q == StCheck && settle_q != '0) settle_q <= settle_q - 1'b1;
      // a job refused by its checks executed nothing and reports no cycles
      if (state_q == StCheck && settle_q == '0 && !check_ok && !event_now) begin
        status_q  <= check_status;
        cycles_q  <= '0;
        refused_q <= 1'b1;
      end

      if (state_q == StRun && end_i && !event_now && stop_q == StopNone) status_q <= end_status_i;

      if (event_now) begin
        status_q <= event_status;
        stop_q   <= event_stop;
      end

      if (in_job && slot_lost_i) zeroized_q <= 1'b1;

      if (key_used_i) key_used_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign job_ready_o = (state_q == StIdle) && !rf_scrub_busy_i && !bn_scrub_busy_i;
  assign idle_o = (state_q == StIdle);
  assign job_active_o = (state_q != StIdle);
  assign job_o = job_q;
  assign job_load_o = job_active_o && is_load;

  // A permitted load invalidates its entry while the job is checked, so that
  // a kill before the program's first instruction leaves the entry invalid.
  // The permission and the key binding of the entry are sampled at acceptance
  // for this and for the check. A slot bound after acceptance is caught at
  // the commit instead.
  assign load_open_o = (state_q == StCheck) && is_load && curve_in_range && perm_q && !bound_q;

  assign start_o = (state_q == StCheck) && settle_q == '0 && check_ok && !event_now;
  assign start_pc_o = entry_pc_i;
  assign stop_o = event_now || (state_q inside {StDrain, StScrubReq, StScrubWait, StDone});
  assign clear_o = (state_q == StScrubReq);
  assign rf_scrub_o = (state_q == StScrubReq);

  // ===========================================================================
  // Long-integer unit
  // ===========================================================================

  // The flush is held from the cycle after the stop to the end of the job.
  // lzp_bn finishes the instruction that has started and drops the rest.
  logic bn_flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bn_flush_q <= 1'b0;
    end else begin
      bn_flush_q <= stop_o && job_active_o && is_long;
    end
  end

  assign long_job_o = job_active_o && is_long;
  assign bn_flush_o = bn_flush_q;
  assign bn_scrub_o = (state_q == StScrubReq) && is_long;

  // An abort, ring reset, halt or zeroization also cancels a draw that waits
  // for entropy, from the edge it is seen until the job leaves the drain. A
  // bus error or a refused store lets the draw finish, as before.
  assign draw_stop_o = in_job && (event_stop inside {StopZeroized, StopAborted}
                                  || stop_q inside {StopZeroized, StopAborted});

  // The keystore zeroizes the job's slot on this pulse when the job's ring
  // may write it. KEYGEN never reads its slot, so its destination is named
  // by the opcode instead.
  assign fault_zero_o = (state_q == StScrubReq) && status_q == ST_FAULT
                      && (key_used_q || is_keygen);

  // From the edge of a zeroization of the job's slot the memory manager
  // blanks the job's store beats. The drain waits for the store traffic, so
  // the level holds until the last beat and falls before the next job.
  assign withdraw_o = in_job && zeroize_seen;

  assign done_valid_o = (state_q == StDone);
  assign done_o.ring = job_q.ring;
  assign done_o.index = job_q.index;
  assign done_o.status = status_q;
  assign done_o.cycles = cycles_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_accept_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_i && job_ready_o |-> state_q == StIdle && !rf_scrub_busy_i);
  a_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));
  a_no_start_outside_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_o |-> state_q == StCheck);
  a_scrub_before_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StScrubReq |=> rf_scrub_busy_i);
  a_drained_before_scrub :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rf_scrub_o |-> drained_i && dma_idle_i);
  a_fault_zero_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_zero_o |=> !fault_zero_o);
  a_bound_load_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_load && bound_q |-> !load_open_o && !start_o);
  a_open_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_o && is_load |-> load_open_o);
  a_zeroized_job_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && zeroized_q && names_slot && !refused_q |-> done_o.status == ST_KEY_ZEROIZED);
  a_refused_keeps_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused_q && $past(
      refused_q
  ) |-> $stable(
      status_q
  ));
  a_withdraw_until_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) withdraw_o && !dma_idle_i |=> withdraw_o);
  a_withdraw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_bus && withdraw_o |=> withdraw_o || state_q == StScrubReq);
  a_draw_stop_in_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) draw_stop_o |-> stop_o);
  a_draw_stop_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) draw_stop_o |=> draw_stop_o || !in_job);
  a_stop_never_demoted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_job && stop_q != StopNone |=> stop_q <= $past(
      stop_q
  ));
`endif

endmodule
