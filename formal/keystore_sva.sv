// =============================================================================
// keystore_sva.sv : key slot isolation checker bound into lzp_keystore
// =============================================================================

module lzp_keystore_sva
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg = LzpCfg
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,

  input  logic                    hkey_valid_i,
  input  logic                    hkey_ready_o,
  input  slot_t                   hkey_slot_i,
  input  ring_t                   hkey_ring_i,
  input  logic                    hkey_ok_o,

  input  logic                    skey_valid_i,
  input  logic                    skey_ready_o,
  input  lzp_skey_req_t           skey_i,
  input  logic                    skey_rsp_valid_o,
  input  lzp_skey_status_e        skey_rsp_status_o,

  input  logic                    zero_valid_i,
  input  slot_t                   zero_slot_i,
  input  logic [Cfg.NumRings-1:0] ring_reset_i,

  input  ring_t                   job_ring_i,
  input  slot_t                   job_slot_i,
  input  logic                    fault_zero_i,

  input  logic                    req_valid_i,
  input  logic                    req_ready_o,
  input  logic [UnitOpWidth-1:0]  req_op,
  input  logic                    rsp_valid_o,
  input  logic                    rsp_error,
  input  logic                    rsp_secret,
  input  operand_t                rsp_data,

  input  logic [Cfg.NumSlots-1:0] slot_valid_o,
  input  ring_t                   slot_owner_o [Cfg.NumSlots]
);

  localparam int unsigned NumSlots = Cfg.NumSlots;

  // ===========================================================================
  // Writer of each slot's contents
  // ===========================================================================

  // The ring whose accepted write put the slot's contents there. A commit
  // reports one cycle after its RAM write, so the reporting cycle is folded
  // in to give the view a read in that cycle sees.
  ring_t writer_q [NumSlots];
  ring_t writer   [NumSlots];

  logic  host_open_q;
  slot_t host_slot_q;
  ring_t host_ring_q;
  logic  load_open_q;
  slot_t load_slot_q;
  ring_t load_ring_q;
  logic  keygen_s1_q;
  logic  keygen_s2_q;
  slot_t keygen_slot_q [2];
  ring_t keygen_ring_q [2];

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      writer[s] = writer_q[s];
      if (host_open_q && hkey_ok_o && host_slot_q == slot_t'(s)) begin
        writer[s] = host_ring_q;
      end
      if (skey_rsp_valid_o && skey_rsp_status_o == SKEY_OK && load_slot_q == slot_t'(s)) begin
        writer[s] = load_ring_q;
      end
      if (keygen_s2_q && rsp_valid_o && !rsp_error
          && keygen_slot_q[1] == slot_t'(s)) begin
        writer[s] = keygen_ring_q[1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        writer_q[s] <= '0;
      end
      host_open_q <= 1'b0;
      host_slot_q <= '0;
      host_ring_q <= '0;
      load_open_q <= 1'b0;
      load_slot_q <= '0;
      load_ring_q <= '0;
      keygen_s1_q <= 1'b0;
      keygen_s2_q <= 1'b0;
      keygen_slot_q <= '{default: '0};
      keygen_ring_q <= '{default: '0};
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        writer_q[s] <= writer[s];
      end

      host_open_q <= hkey_valid_i && hkey_ready_o;
      host_slot_q <= hkey_slot_i;
      host_ring_q <= hkey_ring_i;

      if (skey_valid_i && skey_ready_o) begin
        load_open_q <= !skey_i.last;
        if (!load_open_q) begin
          load_slot_q <= skey_i.slot;
          load_ring_q <= skey_i.ring;
        end
      end

      // a keygen write reports in the first cycle of its response
      keygen_s1_q      <= req_valid_i && req_ready_o && req_op == KS_WRITE;
      keygen_s2_q      <= keygen_s1_q;
      keygen_slot_q[0] <= job_slot_i;
      keygen_ring_q[0] <= job_ring_i;
      keygen_slot_q[1] <= keygen_slot_q[0];
      keygen_ring_q[1] <= keygen_ring_q[0];
    end
  end

  // ===========================================================================
  // Job reads
  // ===========================================================================

  logic  zero_now;
  logic  owned_now;
  logic  req_s1_q;
  logic  span_q;
  logic  read_s1_q;
  logic  read_ok_s1_q;
  logic  written_s1_q;
  ring_t read_ring_s1_q;
  logic  read_s2_q;
  logic  read_ok_s2_q;
  logic  written_s2_q;

  assign zero_now  = (zero_valid_i && zero_slot_i == job_slot_i)
                   || fault_zero_i
                   || ring_reset_i[slot_owner_o[job_slot_i]];
  assign owned_now = slot_valid_o[job_slot_i] && slot_owner_o[job_slot_i] == job_ring_i
                   && !zero_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_s1_q       <= 1'b0;
      span_q         <= 1'b0;
      read_s1_q      <= 1'b0;
      read_ok_s1_q   <= 1'b0;
      written_s1_q   <= 1'b0;
      read_ring_s1_q <= '0;
      read_s2_q      <= 1'b0;
      read_ok_s2_q   <= 1'b0;
      written_s2_q   <= 1'b0;
    end else begin
      req_s1_q       <= req_valid_i && req_ready_o;
      if (req_valid_i && req_ready_o) begin
        span_q <= req_op == KS_SPAN || req_op == KS_SPANW;
      end
      read_s1_q      <= req_valid_i && req_ready_o && req_op == KS_READ;
      read_ok_s1_q   <= owned_now;
      written_s1_q   <= writer[job_slot_i] == job_ring_i;
      read_ring_s1_q <= job_ring_i;
      if (req_s1_q) begin
        read_s2_q    <= read_s1_q;
        read_ok_s2_q <= read_ok_s1_q && owned_now && job_ring_i == read_ring_s1_q;
        written_s2_q <= written_s1_q;
      end
    end
  end

  // ===========================================================================
  // Overrun of one slot
  // ===========================================================================

  // Beats of the source's open transfer, held at ten once the ninth has
  // passed without last.
  logic [3:0] beats_q;
  logic       skey_take;
  logic       overrun_beat;
  logic       dropped_beat;

  assign skey_take    = skey_valid_i && skey_ready_o;
  assign overrun_beat = skey_take && load_open_q && beats_q == 4'd8 && !skey_i.last;
  assign dropped_beat = skey_take && load_open_q && beats_q >= 4'd9;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
    end else if (skey_take) begin
      if (!load_open_q) begin
        beats_q <= 4'd1;
      end else if (beats_q < 4'd10) begin
        beats_q <= beats_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A span answer carries its length in the low bits and nothing above.
  key_only_to_owner : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_data != '0 |-> (read_s2_q && read_ok_s2_q)
                                      || (span_q && rsp_data[OperandWidth-1:KeySpanWidth] == '0));
  key_of_own_ring : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && read_s2_q && rsp_data != '0 |-> written_s2_q);
  // An owned slot can still be refused for its kind or binding.
  read_error_flag : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && read_s2_q |-> (read_ok_s2_q || rsp_error) && rsp_secret);
  error_data_zero : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_error |-> rsp_data == '0);
  overrun_answered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    overrun_beat |=> skey_rsp_valid_o && (skey_rsp_status_o == SKEY_REFUSED
                     || skey_rsp_status_o == SKEY_ABORTED && !slot_valid_o[load_slot_q]));
  overrun_dropped : assert property (@(posedge clk_i) disable iff (!rst_ni)
    dropped_beat |=> !skey_rsp_valid_o);
  overrun_never_waits : assert property (@(posedge clk_i) disable iff (!rst_ni)
    skey_valid_i && load_open_q && beats_q >= 4'd9 |-> skey_ready_o);

endmodule

// The unit's request and response types are type parameters, so the fields
// the checker needs are connected one by one.
bind lzp_keystore lzp_keystore_sva #(
  .Cfg (Cfg)
) u_keystore_sva (
  .req_op     (req_i.op),
  .rsp_error  (rsp_o.flags[FlagError]),
  .rsp_secret (rsp_o.secret),
  .rsp_data   (rsp_o.data),
  .*
);
