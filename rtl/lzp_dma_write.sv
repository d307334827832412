// =============================================================================
// lzp_dma_write.sv : write channels, result stores and completion records
// =============================================================================

module lzp_dma_write
  import lzp_pkg::*;
  import lzp_dma_pkg::*;
#(
  parameter lzp_cfg_t Cfg  = LzpCfg,
  parameter type      ax_t = lzp_axi_ax_t,
  parameter type      w_t  = lzp_axi_w_t,
  parameter type      b_t  = lzp_axi_b_t
) (
  input logic clk_i,
  input logic rst_ni,

  // AW, W and B channels
  output logic aw_valid_o,
  input  logic aw_ready_i,
  output ax_t  aw_o,
  output logic w_valid_o,
  input  logic w_ready_i,
  output w_t   w_o,
  input  logic b_valid_i,
  output logic b_ready_o,
  input  b_t   b_i,

  // result stores
  input  logic     store_valid_i,
  output logic     store_ready_o,
  input  dma_cmd_t store_i,
  input  operand_t store_data_i,
  output logic     store_posted_o,
  output logic     store_error_o,
  output logic     store_idle_o,
  input  logic     withdraw_i,

  // long stores, whose beats come from bnmem
  input  logic      long_valid_i,
  output logic      long_take_o,
  input  dma_cmd_t  long_i,
  input  logic      long_beat_valid_i,
  input  dma_beat_t long_beat_i,
  input  dma_strb_t long_strb_i,
  output logic      long_beat_take_o,

  // completion records
  input  logic                             cplw_valid_i,
  output logic                             cplw_ready_o,
  input  lzp_cplw_req_t                    cplw_req_i,
  output logic                             cplw_rsp_valid_o,
  output lzp_cplw_rsp_t                    cplw_rsp_o,
  output logic          [Cfg.NumRings-1:0] cpl_rings_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned DataWidth = Cfg.AxiDataWidth;
  localparam int unsigned MaxWrites = Cfg.MaxWritesInFlight;
  localparam int unsigned StoreBWidth = $clog2(MaxWrites + 1) + 1;

  // a store across a 4 KiB boundary needs room for two bursts
  if (MaxWrites < 2) begin : g_limit_check
    $error("lzp_dma_write: MaxWritesInFlight must be at least 2");
  end

  // ===========================================================================
  // Store command
  // ===========================================================================

  logic     store_cmd_valid_q;
  dma_cmd_t store_cmd_q;
  operand_t store_data_q;
  logic     take_store;

  assign store_ready_o = !store_cmd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_cmd_valid_q <= 1'b0;
    end else begin
      if (take_store) begin
        store_cmd_valid_q <= 1'b0;
      end
      if (store_valid_i) begin
        store_cmd_valid_q <= 1'b1;
      end
    end
  end

  // byte order is applied here, the shift to the address happens at take
  always_ff @(posedge clk_i) begin
    if (store_valid_i) begin
      store_cmd_q  <= store_i;
      store_data_q <= store_i.big ? swap_bytes(store_data_i, store_i.len) : store_data_i;
    end
  end

  // ===========================================================================
  // Completion record command
  // ===========================================================================

  logic          cpl_cmd_valid_q;
  lzp_cplw_req_t cpl_cmd_q;
  logic          cpl_open_q;
  ring_t         cpl_open_ring_q;
  logic          take_cpl;

  assign cplw_ready_o = !cpl_cmd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_cmd_valid_q <= 1'b0;
      cpl_cmd_q       <= '0;
    end else begin
      if (take_cpl) begin
        cpl_cmd_valid_q <= 1'b0;
      end
      if (cplw_valid_i && cplw_ready_o) begin
        cpl_cmd_valid_q <= 1'b1;
        cpl_cmd_q       <= cplw_req_i;
      end
    end
  end

  // ===========================================================================
  // Write engine
  // ===========================================================================

  // One write at a time keeps W beats in AW order without a reorder table.
  // Stores go first because they are job traffic.
  logic                         busy_q;
  logic                         is_cpl_q;
  logic                         is_long_q;
  logic                         take_long;
  dma_cmd_t                     job_cmd;
  ring_t                        cpl_ring_q;
  logic       [BufferWidth-1:0] data_q;
  logic       [BufferBytes-1:0] strb_q;
  dma_addr_t                    addr_q;
  dma_beats_t                   beats_q;
  dma_beats_t                   first_q;
  logic                         split_q;
  logic                         aw_valid_q;
  logic                         aw_second_q;
  logic                         aw_done_q;
  dma_beats_t                   w_beat_q;
  logic                         aw_fire;
  logic                         aw_final;
  logic                         w_fire;
  logic                         w_second;
  logic                         w_final;
  logic                         write_done;
  logic       [StoreBWidth-1:0] store_b_q;
  logic       [StoreBWidth-1:0] writes_open;
  logic                         store_fits;
  logic                         long_fits;
  logic       [BufferWidth-1:0] store_shifted;
  logic       [BufferBytes-1:0] store_strobes;
  logic       [BufferBytes-1:0] store_mask;

  // byte order was applied when the command was taken
  logic                         unused_fields;
  assign unused_fields = ^{
    store_cmd_q.big, store_cmd_q.bn, store_cmd_q.key, store_cmd_q.region, job_cmd.len, job_cmd.big,
    job_cmd.bn, job_cmd.key, job_cmd.region, job_cmd.addr[OffsetWidth-1:0]
  };

  // A write starts only with room for all of its bursts, one or two. A
  // record starts only when the previous one has its response.
  assign writes_open = store_b_q + StoreBWidth'(cpl_open_q);
  assign store_fits = writes_open + StoreBWidth'(store_cmd_q.split) < StoreBWidth'(MaxWrites);
  assign long_fits = writes_open + StoreBWidth'(long_i.split) < StoreBWidth'(MaxWrites);
  assign take_store = !busy_q && store_cmd_valid_q && store_fits;
  assign take_long = !busy_q && !store_cmd_valid_q && long_valid_i && long_fits;
  assign take_cpl    = !busy_q && !store_cmd_valid_q && !long_valid_i && cpl_cmd_valid_q &&
                       !cpl_open_q && (writes_open < StoreBWidth'(MaxWrites));
  assign job_cmd = take_long ? long_i : store_cmd_q;
  assign long_take_o = take_long;

  always_comb begin
    for (int i = 0; i < BufferBytes; i++) begin
      store_mask[i] = (dma_len_t'(i) < store_cmd_q.len);
    end
  end

  assign store_shifted = BufferWidth'(store_data_q) << {store_cmd_q.addr[OffsetWidth-1:0], 3'b000};
  assign store_strobes = store_mask << store_cmd_q.addr[OffsetWidth-1:0];

  assign aw_fire       = aw_valid_q && aw_ready_i;
  assign aw_final      = aw_fire && !(split_q && !aw_second_q);
  assign w_second      = split_q && (w_beat_q >= first_q);
  assign w_fire        = w_valid_o && w_ready_i;
  assign w_final       = w_fire && (w_beat_q == beats_q - 1'b1);
  assign write_done    = busy_q && (aw_done_q || aw_final) && (w_final || w_beat_q == beats_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      is_cpl_q    <= 1'b0;
      is_long_q   <= 1'b0;
      cpl_ring_q  <= '0;
      addr_q      <= '0;
      beats_q     <= '0;
      first_q     <= '0;
      split_q     <= 1'b0;
      aw_valid_q  <= 1'b0;
      aw_second_q <= 1'b0;
      aw_done_q   <= 1'b0;
      w_beat_q    <= '0;
    end else if (take_store || take_long || take_cpl) begin
      busy_q <= 1'b1;
      is_cpl_q <= take_cpl;
      is_long_q <= take_long;
      if (take_cpl) begin
        cpl_ring_q <= cpl_cmd_q.ring;
      end
      addr_q <= take_cpl ? beat_base(
          cpl_cmd_q.addr[AxiAddrWidth-1:OffsetWidth]
      ) : beat_base(
          job_cmd.addr[AxiAddrWidth-1:OffsetWidth]
      );
      beats_q <= take_cpl ? dma_beats_t'(1) : job_cmd.beats;
      first_q <= take_cpl ? dma_beats_t'(1) : job_cmd.first_beats;
      split_q <= take_cpl ? 1'b0 : job_cmd.split;
      aw_valid_q <= 1'b1;
      aw_second_q <= 1'b0;
      aw_done_q <= 1'b0;
      w_beat_q <= '0;
    end else begin
      if (aw_fire && !aw_final) begin
        aw_second_q <= 1'b1;
      end
      if (aw_final) begin
        aw_valid_q <= 1'b0;
        aw_done_q  <= 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
      if (write_done) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_store) begin
      data_q <= store_shifted;
      strb_q <= store_strobes;
    end else if (take_cpl) begin
      data_q <= BufferWidth'(cpl_cmd_q.record);
      strb_q <= BufferBytes'({BeatBytes{1'b1}});
    end
  end

  assign store_posted_o   = w_final && !is_cpl_q && !is_long_q;
  assign long_beat_take_o = w_fire && is_long_q;

  // ===========================================================================
  // Withdrawn results
  // ===========================================================================

  // A store beat of a withdrawn job goes out with no strobes and zero data,
  // so its bursts and responses stay as issued. A beat that was presented
  // before the withdrawal keeps its contents until WREADY, as AXI requires.
  logic w_held_q;
  logic w_held_blank_q;
  logic w_blank;

  assign w_blank = w_held_q ? w_held_blank_q : (withdraw_i && !is_cpl_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_held_q       <= 1'b0;
      w_held_blank_q <= 1'b0;
    end else begin
      w_held_q       <= w_valid_o && !w_ready_i;
      w_held_blank_q <= w_blank;
    end
  end

  // ===========================================================================
  // Channel outputs
  // ===========================================================================

  always_comb begin
    aw_o       = '0;
    aw_o.id    = is_cpl_q ? IdCpl : IdStore;
    aw_o.addr  = aw_second_q ? next_page(addr_q[AxiAddrWidth-1:PageBits]) : addr_q;
    aw_o.len   = aw_second_q ? 8'(beats_q - first_q) - 8'd1 : 8'(first_q) - 8'd1;
    aw_o.size  = AxiSize16;
    aw_o.burst = AxiIncr;
    aw_o.cache = AxiCache;
    aw_o.prot  = AxiProt;

    w_o        = '0;
    w_o.data   = w_blank ? '0 : data_q[w_beat_q[BufferBeatWidth-1:0]*DataWidth+:DataWidth];
    w_o.strb   = w_blank ? '0 : strb_q[w_beat_q[BufferBeatWidth-1:0]*BeatBytes+:BeatBytes];
    if (is_long_q && !w_blank) begin
      w_o.data = long_beat_i;
      w_o.strb = long_strb_i;
    end
    w_o.last = (w_beat_q == beats_q - 1'b1) || (split_q && w_beat_q == first_q - 1'b1);
  end

  logic running_q;

  // a W beat of the second burst waits for that burst's AW to be presented
  assign aw_valid_o = aw_valid_q;
  assign w_valid_o  = busy_q && (w_beat_q < beats_q) && (!w_second || aw_second_q) &&
                      (!is_long_q || long_beat_valid_i);
  assign b_ready_o = running_q;

  // no response is taken while the block is in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Write responses
  // ===========================================================================

  logic cpl_aw_fire;
  logic store_aw_fire;
  logic cpl_b_fire;
  logic store_b_fire;

  assign cpl_aw_fire   = aw_fire && is_cpl_q;
  assign store_aw_fire = aw_fire && !is_cpl_q;
  assign cpl_b_fire    = b_valid_i && (b_i.id == IdCpl);
  assign store_b_fire  = b_valid_i && (b_i.id == IdStore);
  assign store_error_o = store_b_fire && b_i.resp[1];
  assign store_idle_o  = !store_cmd_valid_q && !(busy_q && !is_cpl_q) && (store_b_q == '0);

  // The record response is passed on in the cycle of its B handshake, so
  // CPL_PROD moves in that edge.
  assign cplw_rsp_valid_o = cpl_b_fire;
  assign cplw_rsp_o.ring  = cpl_open_ring_q;
  assign cplw_rsp_o.error = b_i.resp[1];
  assign cplw_rsp_o.resp  = b_i.resp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_b_q       <= '0;
      cpl_open_q      <= 1'b0;
      cpl_open_ring_q <= '0;
    end else begin
      store_b_q <= store_b_q + StoreBWidth'(store_aw_fire) - StoreBWidth'(store_b_fire);
      if (cpl_aw_fire) begin
        cpl_open_q      <= 1'b1;
        cpl_open_ring_q <= cpl_ring_q;
      end
      if (cpl_b_fire) begin
        cpl_open_q <= 1'b0;
      end
    end
  end

  always_comb begin
    cpl_rings_o = '0;
    if (cpl_cmd_valid_q) begin
      cpl_rings_o[cpl_cmd_q.ring] = 1'b1;
    end
    if (busy_q && is_cpl_q) begin
      cpl_rings_o[cpl_ring_q] = 1'b1;
    end
    if (cpl_open_q) begin
      cpl_rings_o[cpl_open_ring_q] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [3:0] aw_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 4'(aw_fire) - 4'(w_fire && w_o.last);
    end
  end

  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));
  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));
  w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o |-> aw_valid_o || aw_open_q != '0);
  store_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_valid_i |-> store_ready_o);
  cpl_b_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_aw_fire |-> !cpl_open_q);
  cpl_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_b_fire |-> cpl_open_q);
  writes_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_open <= StoreBWidth'(MaxWrites));
  w_withdrawn_blank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && withdraw_i && !is_cpl_q && !$past(
      w_valid_o && !w_ready_i
  ) |-> w_o.strb == '0 && w_o.data == '0);
  w_record_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && is_cpl_q |-> w_o.strb == BeatBytes'({BeatBytes{1'b1}}));
  w_blank_only_withdrawn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && w_blank |-> withdraw_i || $past(
      w_valid_o && !w_ready_i
  ));
  store_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_b_fire |-> store_b_q != '0 || store_aw_fire);
`endif

endmodule
