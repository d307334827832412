// =============================================================================
// lzp_dma_read.sv : read channels, operand loads and descriptor fetch
// =============================================================================

module lzp_dma_read
  import lzp_pkg::*;
  import lzp_dma_pkg::*;
#(
  parameter lzp_cfg_t Cfg  = LzpCfg,
  parameter type      ax_t = lzp_axi_ax_t,
  parameter type      r_t  = lzp_axi_r_t
) (
  input logic clk_i,
  input logic rst_ni,

  // AR and R channels
  output logic ar_valid_o,
  input  logic ar_ready_i,
  output ax_t  ar_o,
  input  logic r_valid_i,
  output logic r_ready_o,
  input  r_t   r_i,

  // operand loads, results in request order
  input  logic     load_valid_i,
  input  dma_cmd_t load_i,
  output logic     load_full_o,
  output logic     load_empty_o,
  output logic     result_valid_o,
  input  logic     result_take_i,
  output operand_t result_data_o,
  output logic     result_error_o,
  output logic     load_error_o,

  // beats of a long load, whose words go to bnmem
  output logic      long_head_o,
  output dma_cmd_t  long_cmd_o,
  input  logic      long_ready_i,
  output logic      long_take_o,
  output dma_beat_t long_beat_o,
  input  logic      long_done_i,
  output logic      long_retire_o,

  // descriptor fetch
  input  logic                              fetch_valid_i,
  output logic                              fetch_ready_o,
  input  lzp_fetch_req_t                    fetch_req_i,
  output logic                              fetch_rsp_valid_o,
  output lzp_fetch_rsp_t                    fetch_rsp_o,
  output logic           [Cfg.NumRings-1:0] fetch_rings_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned MaxReads = Cfg.MaxReadsInFlight;
  localparam int unsigned LoadDepth = MaxReads;
  localparam int unsigned FetchDepth = 2;
  localparam int unsigned DescBeats = DescBytes / BeatBytes;
  localparam int unsigned DataWidth = Cfg.AxiDataWidth;
  localparam int unsigned ReadCntWidth = $clog2(MaxReads + 1);
  localparam int unsigned LoadPtrWidth = $clog2(LoadDepth);
  localparam int unsigned FetchPtrWidth = $clog2(FetchDepth);

  typedef struct packed {
    ring_t     ring;
    dma_addr_t addr;
  } fetch_cmd_t;

  // the queue pointers wrap at the depth
  if (LoadDepth < 2 || (LoadDepth & (LoadDepth - 1)) != 0) begin : g_depth_check
    $error("lzp_dma_read: MaxReadsInFlight must be a power of two, at least 2");
  end

  // ===========================================================================
  // Load queue
  // ===========================================================================

  // Entries stay from acceptance until their data leaves for the result
  // register. A separate pointer walks them to issue the read bursts.
  dma_cmd_t                  load_q       [LoadDepth];
  logic     [LoadPtrWidth:0] load_wr_q;
  logic     [LoadPtrWidth:0] load_issue_q;
  logic     [LoadPtrWidth:0] load_rd_q;

  assign load_full_o  = (load_wr_q - load_rd_q) == (LoadPtrWidth + 1)'(LoadDepth);
  assign load_empty_o = (load_wr_q == load_rd_q);

  always_ff @(posedge clk_i) begin
    if (load_valid_i) begin
      load_q[load_wr_q[LoadPtrWidth-1:0]] <= load_i;
    end
  end

  // ===========================================================================
  // Descriptor fetch queue
  // ===========================================================================

  fetch_cmd_t                   fetch_q       [FetchDepth];
  logic       [FetchPtrWidth:0] fetch_wr_q;
  logic       [FetchPtrWidth:0] fetch_issue_q;
  logic       [FetchPtrWidth:0] fetch_rd_q;
  logic       [ FetchDepth-1:0] fetch_live_q;
  logic                         fetch_accept;

  assign fetch_ready_o = (fetch_wr_q - fetch_rd_q) != (FetchPtrWidth + 1)'(FetchDepth);
  assign fetch_accept  = fetch_valid_i && fetch_ready_o;

  always_ff @(posedge clk_i) begin
    if (fetch_accept) begin
      fetch_q[fetch_wr_q[FetchPtrWidth-1:0]] <= '{
          ring: fetch_req_i.ring,
          addr: {fetch_req_i.addr[AxiAddrWidth-1:6], 6'b0}
      };
    end
  end

  always_comb begin
    fetch_rings_o = '0;
    for (int i = 0; i < FetchDepth; i++) begin
      if (fetch_live_q[i]) begin
        fetch_rings_o[fetch_q[i].ring] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Read address channel
  // ===========================================================================

  // Loads win over descriptor fetches, so a prefetch never delays a job.
  logic                        ar_valid_q;
  ax_t                         ar_q;
  logic                        load_second_q;
  logic     [ReadCntWidth-1:0] reads_q;
  logic                        ar_fire;
  logic                        ar_free;
  logic                        r_last_fire;
  dma_cmd_t                    issue_cmd;
  logic                        load_pending;
  logic                        fetch_pending;
  logic                        read_room;

  assign issue_cmd     = load_q[load_issue_q[LoadPtrWidth-1:0]];
  assign load_pending  = (load_issue_q != load_wr_q);
  assign fetch_pending = (fetch_issue_q != fetch_wr_q);
  assign ar_fire       = ar_valid_q && ar_ready_i;
  assign ar_free       = !ar_valid_q || ar_ready_i;
  assign read_room     = (reads_q + ReadCntWidth'(ar_valid_q)) < ReadCntWidth'(MaxReads);
  assign ar_valid_o    = ar_valid_q;
  assign ar_o          = ar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q    <= 1'b0;
      ar_q          <= '0;
      load_second_q <= 1'b0;
      load_issue_q  <= '0;
      fetch_issue_q <= '0;
      reads_q       <= '0;
    end else begin
      reads_q <= reads_q + ReadCntWidth'(ar_fire) - ReadCntWidth'(r_last_fire);
      if (ar_free) begin
        ar_valid_q <= 1'b0;
        ar_q.size  <= AxiSize16;
        ar_q.burst <= AxiIncr;
        ar_q.cache <= AxiCache;
        ar_q.prot  <= AxiProt;
        if (read_room && load_pending) begin
          ar_valid_q <= 1'b1;
          ar_q.id    <= IdLoad;
          if (!load_second_q) begin
            ar_q.addr <= beat_base(issue_cmd.addr[AxiAddrWidth-1:OffsetWidth]);
            ar_q.len  <= 8'(issue_cmd.first_beats) - 8'd1;
          end else begin
            ar_q.addr <= next_page(issue_cmd.addr[AxiAddrWidth-1:PageBits]);
            ar_q.len  <= 8'(issue_cmd.beats - issue_cmd.first_beats) - 8'd1;
          end
          if (issue_cmd.split && !load_second_q) begin
            load_second_q <= 1'b1;
          end else begin
            load_second_q <= 1'b0;
            load_issue_q  <= load_issue_q + 1'b1;
          end
        end else if (read_room && fetch_pending) begin
          ar_valid_q    <= 1'b1;
          ar_q.id       <= IdDesc;
          ar_q.addr     <= fetch_q[fetch_issue_q[FetchPtrWidth-1:0]].addr;
          ar_q.len      <= 8'(DescBeats - 1);
          fetch_issue_q <= fetch_issue_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Read data: descriptors
  // ===========================================================================

  logic                   r_fire;
  logic                   r_load;
  logic                   r_desc;
  logic [            1:0] desc_beat_q;
  logic [3*DataWidth-1:0] desc_data_q;
  logic                   desc_error_q;
  logic                   desc_last;

  assign r_fire      = r_valid_i && r_ready_o;
  assign r_load      = r_fire && (r_i.id == IdLoad);
  assign r_desc      = r_fire && (r_i.id == IdDesc);
  assign r_last_fire = r_fire && r_i.last;
  assign desc_last   = r_desc && (desc_beat_q == 2'(DescBeats - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_beat_q       <= '0;
      desc_error_q      <= 1'b0;
      desc_data_q       <= '0;
      fetch_wr_q        <= '0;
      fetch_rd_q        <= '0;
      fetch_live_q      <= '0;
      fetch_rsp_valid_o <= 1'b0;
      fetch_rsp_o       <= '0;
    end else begin
      fetch_rsp_valid_o <= 1'b0;
      if (fetch_accept) begin
        fetch_wr_q <= fetch_wr_q + 1'b1;
        fetch_live_q[fetch_wr_q[FetchPtrWidth-1:0]] <= 1'b1;
      end
      if (r_desc) begin
        if (!desc_last) begin
          desc_data_q[desc_beat_q*DataWidth+:DataWidth] <= r_i.data;
        end
        desc_beat_q  <= desc_beat_q + 1'b1;
        desc_error_q <= desc_error_q | r_i.resp[1];
        if (desc_last) begin
          desc_error_q                                <= 1'b0;
          fetch_rd_q                                  <= fetch_rd_q + 1'b1;
          fetch_live_q[fetch_rd_q[FetchPtrWidth-1:0]] <= 1'b0;
          fetch_rsp_valid_o                           <= 1'b1;
          fetch_rsp_o.error                           <= desc_error_q | r_i.resp[1];
          fetch_rsp_o.desc                            <= {r_i.data, desc_data_q};
        end
      end
    end
  end

  // ===========================================================================
  // Read data: operand loads
  // ===========================================================================

  // Beats of one load gather in a buffer. The last beat stops R until the
  // aligned value has moved to the result register. A long load sends its
  // beats on and leaves an empty result once its last word is in bnmem.
  dma_cmd_t                     load_head;
  logic                         long_head;
  dma_beats_t                   load_beat_q;
  logic       [BufferWidth-1:0] load_buffer_q;
  logic                         load_error_q;
  logic                         load_complete_q;
  logic                         result_fill;
  operand_t                     load_aligned;
  operand_t                     load_value;
  logic                         running_q;

  assign load_head = load_q[load_rd_q[LoadPtrWidth-1:0]];
  assign load_error_o = r_load && r_i.resp[1];
  assign long_head = !load_empty_o && load_head.bn;
  assign result_fill  = load_complete_q && (!result_valid_o || result_take_i) &&
                        (!long_head || long_done_i);
  assign r_ready_o = !load_complete_q && running_q && !(long_head && !long_ready_i);

  assign long_head_o = long_head;
  assign long_cmd_o = load_head;
  assign long_take_o = r_load && long_head;
  assign long_beat_o = r_i.data;
  assign long_retire_o = result_fill && long_head;

  // no beat is taken while the block is in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // fields each stage does not need
  logic unused_fields;
  assign unused_fields = ^{
    issue_cmd.len, issue_cmd.big, issue_cmd.bn, issue_cmd.key, issue_cmd.region,
    load_head.first_beats, load_head.split, load_head.key, load_head.region
  };

  assign load_aligned = keep_bytes(
      operand_t'(load_buffer_q >> {load_head.addr[OffsetWidth-1:0], 3'b000}), load_head.len
  );
  assign load_value = load_head.big ? swap_bytes(load_aligned, load_head.len) : load_aligned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_beat_q     <= '0;
      load_error_q    <= 1'b0;
      load_complete_q <= 1'b0;
      load_wr_q       <= '0;
      load_rd_q       <= '0;
      result_valid_o  <= 1'b0;
      result_error_o  <= 1'b0;
    end else begin
      if (load_valid_i) begin
        load_wr_q <= load_wr_q + 1'b1;
      end
      if (r_load) begin
        load_beat_q  <= load_beat_q + 1'b1;
        load_error_q <= load_error_q | r_i.resp[1];
        if (load_beat_q == load_head.beats - 1'b1) begin
          load_beat_q     <= '0;
          load_complete_q <= 1'b1;
        end
      end
      if (result_take_i) begin
        result_valid_o <= 1'b0;
      end
      if (result_fill) begin
        result_valid_o  <= 1'b1;
        result_error_o  <= load_error_q;
        load_error_q    <= 1'b0;
        load_complete_q <= 1'b0;
        load_rd_q       <= load_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_load && !long_head) begin
      load_buffer_q[load_beat_q[BufferBeatWidth-1:0]*DataWidth+:DataWidth] <= r_i.data;
    end
    if (result_fill) begin
      result_data_o <= load_value;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));
  reads_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_q <= ReadCntWidth'(MaxReads));
  load_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_valid_i |-> !load_full_o);
  load_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_load |-> load_rd_q != load_issue_q || load_second_q);
  desc_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_desc |-> fetch_rd_q != fetch_issue_q);
  last_beat_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_last_fire |-> reads_q != '0);
`endif

endmodule
