// =============================================================================
// lzp_keystore_load.sv : secure key port loads of one slot
// =============================================================================

module lzp_keystore_load
  import lzp_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // secure key load port
  input  logic             skey_valid_i,
  output logic             skey_ready_o,
  input  lzp_skey_req_t    skey_i,
  output logic             skey_rsp_valid_o,
  output lzp_skey_status_e skey_rsp_status_o,

  // slot of the first beat, judged by the slot array
  input logic scrub_done_i,
  input logic first_waits_i,
  input logic first_permitted_i,
  input logic first_struck_i,
  input logic load_struck_i,
  input logic ram_busy_i,

  // slot updates
  output logic          first_accept_o,
  output logic          first_scrub_o,
  output logic          load_abort_o,
  output logic          write_commit_o,
  output logic          load_pending_o,
  output logic          load_held_o,
  output slot_t         load_slot_o,
  output ring_t         load_ring_o,
  output lzp_key_meta_t load_meta_o,
  output operand_t      load_data_o,
  output logic          load_zero_o,
  output slot_t         load_zero_slot_o
);

  localparam int unsigned BeatWidth = $clog2(KeyBeats + 1);

  // outcome of the load on the secure port
  typedef enum logic [1:0] {
    LoadAccepted = 2'd0,
    LoadRefused  = 2'd1,
    LoadAborted  = 2'd2
  } load_mode_e;

  logic                          load_active_q;
  logic                          drain_q;
  load_mode_e                    load_mode_q;
  slot_t                         load_slot_q;
  ring_t                         load_ring_q;
  lzp_key_meta_t                 load_meta_q;
  logic          [BeatWidth-1:0] load_beats_q;
  operand_t                      load_data_q;
  logic                          load_pending_q;

  logic                          skey_fire;
  logic                          skey_first;
  logic                          skey_ninth;
  logic                          first_accept;
  logic                          load_killed;

  // ===========================================================================
  // Beats
  // ===========================================================================

  // A ninth beat without last ends the load at once. The source's beats up
  // to its last are then taken and dropped without a response, so that the
  // port never waits on a source that overruns the slot.
  assign skey_first = !load_active_q && !drain_q;
  assign skey_ninth = load_active_q && (32'(load_beats_q) == KeyBeats - 1);

  assign skey_ready_o = scrub_done_i && !load_pending_q && !(skey_first && first_waits_i);
  assign skey_fire = skey_valid_i && skey_ready_o;

  assign load_killed  = (load_active_q || load_pending_q) && load_mode_q == LoadAccepted
                      && load_struck_i;

  logic load_complete;
  logic load_abort;
  logic load_end;
  logic write_grant;
  logic write_commit;

  always_comb begin
    first_accept  = skey_fire && skey_first && first_permitted_i;
    load_complete = 1'b0;
    load_abort    = 1'b0;
    load_end      = skey_fire && !drain_q && (skey_i.last || skey_ninth);

    // a first beat that is also the last is scrubbed by the first-beat update
    if (skey_fire && load_active_q && load_mode_q == LoadAccepted && !load_killed) begin
      if (skey_ninth) begin
        load_complete = skey_i.last;
        load_abort    = !skey_i.last;
      end else begin
        load_abort = skey_i.last;
      end
    end
  end

  assign write_grant  = load_pending_q && !ram_busy_i;
  assign write_commit = write_grant && !load_killed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_active_q  <= 1'b0;
      drain_q        <= 1'b0;
      load_pending_q <= 1'b0;
      load_mode_q    <= LoadAccepted;
      load_beats_q   <= '0;
      load_slot_q    <= '0;
      load_ring_q    <= '0;
      load_meta_q    <= '0;
    end else begin
      if (skey_fire && skey_first) begin
        load_active_q <= !skey_i.last;
        load_slot_q   <= skey_i.slot;
        load_ring_q   <= skey_i.ring;
        load_meta_q   <= skey_i.meta;
        load_beats_q  <= BeatWidth'(1);
      end else if (skey_fire && load_active_q) begin
        load_active_q <= !skey_i.last && !skey_ninth;
        load_beats_q  <= load_beats_q + 1'b1;
      end

      if (skey_fire && skey_ninth && !skey_i.last) begin
        drain_q <= 1'b1;
      end else if (skey_fire && drain_q && skey_i.last) begin
        drain_q <= 1'b0;
      end

      if (skey_fire && skey_first) begin
        if (!first_permitted_i) begin
          load_mode_q <= LoadRefused;
        end else if (skey_i.last || first_struck_i) begin
          load_mode_q <= LoadAborted;
        end else begin
          load_mode_q <= LoadAccepted;
        end
      end else if (load_abort || load_killed) begin
        load_mode_q <= LoadAborted;
      end

      if (load_complete) begin
        load_pending_q <= 1'b1;
      end else if (write_grant || load_killed) begin
        load_pending_q <= 1'b0;
      end
    end
  end

  // Beats are gathered and written to the RAM as one word. The buffer is
  // cleared when the load ends, so no key stays in it.
  always_ff @(posedge clk_i) begin
    if ((load_pending_q && (write_grant || load_killed)) || (load_end && !load_complete)) begin
      load_data_q <= '0;
    end else begin
      for (int w = 0; w < KeyBeats; w++) begin
        if (skey_fire && (skey_first ? (w == 0) : (load_active_q && 32'(load_beats_q) == w))) begin
          load_data_q[w*WordWidth+:WordWidth] <= skey_i.data;
        end
      end
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================

  logic             skey_rsp_valid_q;
  lzp_skey_status_e skey_rsp_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skey_rsp_valid_q  <= 1'b0;
      skey_rsp_status_q <= SKEY_OK;
    end else begin
      skey_rsp_valid_q <= 1'b0;
      if (load_pending_q && (write_grant || load_killed)) begin
        skey_rsp_valid_q  <= 1'b1;
        skey_rsp_status_q <= write_commit ? SKEY_OK : SKEY_ABORTED;
      end else if (load_end && !load_complete) begin
        skey_rsp_valid_q <= 1'b1;
        if (skey_first) begin
          skey_rsp_status_q <= first_permitted_i ? SKEY_ABORTED : SKEY_REFUSED;
        end else begin
          skey_rsp_status_q <= (load_mode_q == LoadRefused) ? SKEY_REFUSED : SKEY_ABORTED;
        end
      end
    end
  end

  assign skey_rsp_valid_o  = skey_rsp_valid_q;
  assign skey_rsp_status_o = skey_rsp_status_q;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // An accepted load that ends without its key zeroizes its slot in the edge
  // of its ending beat, or of its first beat when an event strikes it there.
  assign first_accept_o    = first_accept;
  assign first_scrub_o     = first_accept && (skey_i.last || first_struck_i);
  assign load_abort_o      = load_abort;
  assign write_commit_o    = write_commit;
  assign load_pending_o    = load_pending_q;
  assign load_held_o       = (load_active_q || load_pending_q) && load_mode_q == LoadAccepted;
  assign load_slot_o       = load_slot_q;
  assign load_ring_o       = load_ring_q;
  assign load_meta_o       = load_meta_q;
  assign load_data_o       = load_data_q;
  assign load_zero_o       = first_scrub_o || load_abort;
  assign load_zero_slot_o  = load_active_q ? load_slot_q : skey_i.slot;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_skey_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skey_valid_i && !skey_ready_o |=> skey_valid_i && $stable(
      skey_i
  ));
  a_no_port_before_scrub :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !scrub_done_i |-> !skey_ready_o);
  a_drain_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_q |-> !load_active_q && !load_pending_q);
  a_overrun_ends_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skey_fire && skey_ninth && !skey_i.last
      |=> skey_rsp_valid_o && skey_rsp_status_o != SKEY_OK && !load_active_q);
  a_drain_silent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skey_fire && drain_q |=> !skey_rsp_valid_o);
  a_first_struck_aborted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_accept && first_struck_i |=> load_mode_q == LoadAborted && !load_pending_q);
  a_commit_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_commit |-> load_pending_q);
`endif

endmodule
