// =============================================================================
// lzp_dma.sv : 128-bit AXI4 manager
// =============================================================================

module lzp_dma
  import lzp_pkg::*;
  import lzp_dma_pkg::*;
#(
  parameter lzp_cfg_t Cfg       = LzpCfg,
  parameter type      axi_req_t = lzp_axi_req_t,
  parameter type      axi_rsp_t = lzp_axi_rsp_t,
  parameter type      req_t     = lzp_dp_req_t,
  parameter type      rsp_t     = lzp_dp_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,

  output axi_req_t axi_req_o,
  input  axi_rsp_t axi_rsp_i,

  // descriptor fetch
  input  logic           fetch_valid_i,
  output logic           fetch_ready_o,
  input  lzp_fetch_req_t fetch_req_i,
  output logic           fetch_rsp_valid_o,
  output lzp_fetch_rsp_t fetch_rsp_o,

  // completion record write
  input  logic          cplw_valid_i,
  output logic          cplw_ready_o,
  input  lzp_cplw_req_t cplw_req_i,
  output logic          cplw_rsp_valid_o,
  output lzp_cplw_rsp_t cplw_rsp_o,

  // running job
  input logic       job_active_i,
  input lzp_job_t   job_i,
  input lzp_curve_t curve_i,
  input logic       withdraw_i,

  // sequencer loads (DM_LOAD) and stores (DM_STORE)
  input  logic req_valid_i,
  output logic req_ready_o,
  input  req_t req_i,
  output logic rsp_valid_o,
  input  logic rsp_ready_i,
  output rsp_t rsp_o,

  // job traffic state
  output logic                    job_idle_o,
  output logic                    bus_error_o,
  output logic                    store_refused_o,
  output logic [Cfg.NumRings-1:0] ring_busy_o,

  // long operands in bnmem
  output logic            bn_valid_o,
  input  logic            bn_ready_i,
  output lzp_bn_dma_req_t bn_req_o,
  input  logic            bn_rsp_valid_i,
  input  lzp_bn_dma_rsp_t bn_rsp_i,

  // tag lookup of a long store's words
  output logic             span_valid_o,
  output lzp_bn_span_req_t span_o,
  input  logic             span_rsp_valid_i,
  input  logic             span_secret_i
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  // Every accepted load holds an order entry until its data is taken.
  localparam int unsigned OrderDepth = Cfg.MaxReadsInFlight;
  localparam int unsigned OrderPtrWidth = $clog2(OrderDepth);
  localparam int unsigned PostedWidth = $clog2(OrderDepth + 1);
  localparam int unsigned XferLenWidth = $bits(lzp_xfer_len_t);

  typedef enum logic [2:0] {
    KindLoad      = 3'd0,
    KindStore     = 3'd1,
    KindRefused   = 3'd2,
    KindLongLoad  = 3'd3,
    KindLongStore = 3'd4
  } kind_e;

  typedef struct packed {
    kind_e     kind;
    reg_addr_t dst;
  } order_t;

  // ===========================================================================
  // Request decode
  // ===========================================================================

  logic      [ 1:0] req_kind;
  logic      [ 3:0] req_element;
  logic      [ 2:0] req_pointer;
  logic             req_store;
  logic             req_long_store;
  logic             req_long;
  dma_addr_t        req_base;
  logic      [10:0] req_offset;
  dma_len_t         req_len;
  logic             req_big;
  dma_len_t         long_len;
  dma_cmd_t         req_cmd;

  assign req_kind       = req_i.imm[8:7];
  assign req_element    = req_i.imm[6:3];
  assign req_pointer    = req_i.imm[DmLongPointerLsb+:3];
  assign req_store      = (req_i.op == DM_STORE);
  assign req_long_store = (req_i.op == DM_LSTORE);
  assign req_long       = (req_i.op == DM_LLOAD) || req_long_store;

  // pointers 6 and 7 do not exist and read as out1
  always_comb begin
    unique case (req_pointer)
      3'd0:    req_base = job_i.desc.in0;
      3'd1:    req_base = job_i.desc.in1;
      3'd2:    req_base = job_i.desc.in2;
      3'd3:    req_base = job_i.desc.in3;
      3'd4:    req_base = job_i.desc.out0;
      default: req_base = job_i.desc.out1;
    endcase
  end

  // Lengths above one operand are cut to 72 bytes.
  always_comb begin
    req_len    = dma_len_t'(OperandBytes);
    req_offset = '0;
    req_big    = 1'b0;
    unique case (req_kind)
      2'd0, 2'd1: begin
        if (req_kind == 2'd0) begin
          req_len = (curve_i.field_bytes > 8'(OperandBytes)) ? dma_len_t'(OperandBytes) :
                                                                dma_len_t'(curve_i.field_bytes);
        end else begin
          req_len = (curve_i.scalar_bytes > 8'(OperandBytes)) ? dma_len_t'(OperandBytes) :
                                                                 dma_len_t'(curve_i.scalar_bytes);
        end
        req_offset = 11'(req_element) * 11'(req_len);
        req_big    = req_store ? job_i.desc.flags[FlagOutBig] : job_i.desc.flags[FlagInBig];
      end
      2'd2: begin
        req_offset = 11'd16 + 11'(req_element) * 11'(OperandBytes);
      end
      default: begin
        req_len = dma_len_t'(16);
      end
    endcase
  end

  // Long lengths come from the descriptor in bits, or from the sequencer in
  // bytes with an offset from the pointer. Lengths above 512 bytes are cut
  // to 512, and a zero length is taken as one byte.
  lzp_xfer_len_t        req_xfer;
  logic                 req_seq_len;
  logic          [11:0] long_offset;
  logic                 long_big;

  assign req_xfer    = lzp_xfer_len_t'(req_i.b[XferLenWidth-1:0]);
  assign req_seq_len = req_i.imm[DmLongSeqLenLsb];
  assign long_offset = req_seq_len ? req_xfer.offset : '0;

  always_comb begin
    logic [15:0] bits;
    logic [13:0] bytes;
    bits = req_i.imm[DmLongExpLen] ? job_i.desc.reserved[DescExpBitsLsb+:16] :
                                     job_i.desc.reserved[DescModBitsLsb+:16];
    bytes = req_seq_len ? 14'(req_xfer.bytes) : 14'((17'(bits) + 17'd7) >> 3);
    if (bytes > 14'(LongBytes)) begin
      long_len = dma_len_t'(LongBytes);
    end else if (bytes == '0) begin
      long_len = dma_len_t'(1);
    end else begin
      long_len = dma_len_t'(bytes);
    end
  end

  // A key image is little-endian whatever the descriptor's byte order.
  always_comb begin
    long_big = req_long_store ? job_i.desc.flags[FlagOutBig] : job_i.desc.flags[FlagInBig];
    if (req_seq_len && req_xfer.le) begin
      long_big = 1'b0;
    end
  end

  // only the operand sizes of the curve and the a operand are used
  logic unused_inputs;
  assign unused_inputs = ^{curve_i, req_i.b[OperandWidth-1:XferLenWidth], req_i.ctx, req_i.acc,
                           req_i.csel, req_i.swap, req_i.b_secret};

  // one adder for the element offset and the offset of a long part
  dma_addr_t req_addr;

  assign req_addr = req_base + (req_long ? dma_addr_t'(long_offset) : dma_addr_t'(req_offset));

  always_comb begin
    if (req_long) begin
      req_cmd        = shape(req_addr, long_len, long_big);
      req_cmd.bn     = 1'b1;
      req_cmd.key    = req_i.imm[DmLongKeyLsb] && !req_long_store;
      req_cmd.region = req_i.imm[DmLongRegionLsb+:BnRegionWidth];
    end else begin
      req_cmd = shape(req_addr, req_len, req_big);
    end
  end

  // ===========================================================================
  // Acceptance and response order
  // ===========================================================================

  order_t                   order_q           [OrderDepth];
  logic   [OrderPtrWidth:0] order_wr_q;
  logic   [OrderPtrWidth:0] order_rd_q;
  logic                     order_full;
  logic                     order_empty;
  order_t                   order_head;
  logic                     load_full;
  logic                     load_empty;
  logic                     store_ready;
  logic                     req_fire;
  logic                     accept_load;
  logic                     accept_store;
  logic                     accept_refused;
  logic                     accept_long_store;
  logic                     long_store_busy;
  logic                     long_refused;
  logic                     rsp_fire;
  kind_e                    accept_kind;

  assign order_full        = (order_wr_q - order_rd_q) == (OrderPtrWidth + 1)'(OrderDepth);
  assign order_empty       = (order_wr_q == order_rd_q);
  assign order_head        = order_q[order_rd_q[OrderPtrWidth-1:0]];

  assign req_ready_o       = !order_full && !load_full && store_ready && !long_store_busy;
  assign req_fire          = req_valid_i && req_ready_o;
  assign accept_load       = req_fire && !req_store && !req_long_store;
  assign accept_store      = req_fire && req_store && !req_i.a_secret;
  assign accept_refused    = req_fire && req_store && req_i.a_secret;
  assign accept_long_store = req_fire && req_long_store;

  always_comb begin
    if (accept_load) begin
      accept_kind = req_long ? KindLongLoad : KindLoad;
    end else if (accept_store) begin
      accept_kind = KindStore;
    end else if (accept_long_store) begin
      accept_kind = KindLongStore;
    end else begin
      accept_kind = KindRefused;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_wr_q      <= '0;
      order_rd_q      <= '0;
      store_refused_o <= 1'b0;
    end else begin
      store_refused_o <= accept_refused || long_refused;
      if (req_fire) begin
        order_q[order_wr_q[OrderPtrWidth-1:0]] <= '{kind: accept_kind, dst: req_i.dst};
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (rsp_fire) begin
        order_rd_q <= order_rd_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Job ring and sticky bus error
  // ===========================================================================

  // A new job is seen as a rise of job_active_i or a change of ring or index.
  ring_t       job_ring_q;
  logic        job_active_q;
  ring_t       job_seen_ring_q;
  ring_index_t job_seen_index_q;
  logic        job_start;
  logic        load_error;
  logic        store_error;

  assign job_start = job_active_i &&
                     (!job_active_q || job_i.ring != job_seen_ring_q || job_i.index != job_seen_index_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_ring_q       <= '0;
      job_active_q     <= 1'b0;
      job_seen_ring_q  <= '0;
      job_seen_index_q <= '0;
      bus_error_o      <= 1'b0;
    end else begin
      job_active_q     <= job_active_i;
      job_seen_ring_q  <= job_i.ring;
      job_seen_index_q <= job_i.index;
      if (req_fire) begin
        job_ring_q <= job_i.ring;
      end
      if (job_start) begin
        bus_error_o <= 1'b0;
      end else if (load_error || store_error) begin
        bus_error_o <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Read and write sides
  // ===========================================================================

  logic                         result_valid;
  logic                         result_take;
  operand_t                     result_data;
  logic                         result_error;
  logic                         store_posted;
  logic                         store_idle;
  logic      [Cfg.NumRings-1:0] fetch_rings;
  logic      [Cfg.NumRings-1:0] cpl_rings;
  logic                         long_head;
  dma_cmd_t                     long_cmd;
  logic                         long_ready;
  logic                         long_take;
  dma_beat_t                    long_beat;
  logic                         long_done;
  logic                         long_retire;
  logic                         long_store_done;
  logic                         long_store_error;
  logic                         long_write_valid;
  logic                         long_write_take;
  dma_cmd_t                     long_write;
  logic                         long_wbeat_valid;
  dma_beat_t                    long_wbeat;
  dma_strb_t                    long_wbeat_strb;
  logic                         long_wbeat_take;

  lzp_dma_read #(
    .Cfg (Cfg),
    .ax_t(lzp_axi_ax_t),
    .r_t (lzp_axi_r_t)
  ) u_read (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ar_valid_o       (axi_req_o.ar_valid),
    .ar_ready_i       (axi_rsp_i.ar_ready),
    .ar_o             (axi_req_o.ar),
    .r_valid_i        (axi_rsp_i.r_valid),
    .r_ready_o        (axi_req_o.r_ready),
    .r_i              (axi_rsp_i.r),
    .load_valid_i     (accept_load),
    .load_i           (req_cmd),
    .load_full_o      (load_full),
    .load_empty_o     (load_empty),
    .result_valid_o   (result_valid),
    .result_take_i    (result_take),
    .result_data_o    (result_data),
    .result_error_o   (result_error),
    .load_error_o     (load_error),
    .long_head_o      (long_head),
    .long_cmd_o       (long_cmd),
    .long_ready_i     (long_ready),
    .long_take_o      (long_take),
    .long_beat_o      (long_beat),
    .long_done_i      (long_done),
    .long_retire_o    (long_retire),
    .fetch_valid_i    (fetch_valid_i),
    .fetch_ready_o    (fetch_ready_o),
    .fetch_req_i      (fetch_req_i),
    .fetch_rsp_valid_o(fetch_rsp_valid_o),
    .fetch_rsp_o      (fetch_rsp_o),
    .fetch_rings_o    (fetch_rings)
  );

  lzp_dma_write #(
    .Cfg (Cfg),
    .ax_t(lzp_axi_ax_t),
    .w_t (lzp_axi_w_t),
    .b_t (lzp_axi_b_t)
  ) u_write (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .aw_valid_o       (axi_req_o.aw_valid),
    .aw_ready_i       (axi_rsp_i.aw_ready),
    .aw_o             (axi_req_o.aw),
    .w_valid_o        (axi_req_o.w_valid),
    .w_ready_i        (axi_rsp_i.w_ready),
    .w_o              (axi_req_o.w),
    .b_valid_i        (axi_rsp_i.b_valid),
    .b_ready_o        (axi_req_o.b_ready),
    .b_i              (axi_rsp_i.b),
    .store_valid_i    (accept_store),
    .store_ready_o    (store_ready),
    .store_i          (req_cmd),
    .store_data_i     (req_i.a),
    .store_posted_o   (store_posted),
    .store_error_o    (store_error),
    .store_idle_o     (store_idle),
    .withdraw_i       (withdraw_i),
    .long_valid_i     (long_write_valid),
    .long_take_o      (long_write_take),
    .long_i           (long_write),
    .long_beat_valid_i(long_wbeat_valid),
    .long_beat_i      (long_wbeat),
    .long_strb_i      (long_wbeat_strb),
    .long_beat_take_o (long_wbeat_take),
    .cplw_valid_i     (cplw_valid_i),
    .cplw_ready_o     (cplw_ready_o),
    .cplw_req_i       (cplw_req_i),
    .cplw_rsp_valid_o (cplw_rsp_valid_o),
    .cplw_rsp_o       (cplw_rsp_o),
    .cpl_rings_o      (cpl_rings)
  );

  lzp_dma_bn #(
    .bn_req_t(lzp_bn_dma_req_t),
    .bn_rsp_t(lzp_bn_dma_rsp_t),
    .span_t  (lzp_bn_span_req_t)
  ) u_bn (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .load_valid_i    (long_head),
    .load_i          (long_cmd),
    .beat_ready_o    (long_ready),
    .beat_take_i     (long_take),
    .beat_i          (long_beat),
    .load_done_o     (long_done),
    .load_retire_i   (long_retire),
    .loads_idle_i    (load_empty),
    .store_valid_i   (accept_long_store),
    .store_i         (req_cmd),
    .store_busy_o    (long_store_busy),
    .store_refused_o (long_refused),
    .store_done_o    (long_store_done),
    .store_error_o   (long_store_error),
    .store_taken_i   (rsp_fire && order_head.kind == KindLongStore),
    .write_valid_o   (long_write_valid),
    .write_take_i    (long_write_take),
    .write_o         (long_write),
    .wbeat_valid_o   (long_wbeat_valid),
    .wbeat_o         (long_wbeat),
    .wbeat_strb_o    (long_wbeat_strb),
    .wbeat_take_i    (long_wbeat_take),
    .bn_valid_o      (bn_valid_o),
    .bn_ready_i      (bn_ready_i),
    .bn_req_o        (bn_req_o),
    .bn_rsp_valid_i  (bn_rsp_valid_i),
    .bn_rsp_i        (bn_rsp_i),
    .span_valid_o    (span_valid_o),
    .span_o          (span_o),
    .span_rsp_valid_i(span_rsp_valid_i),
    .span_secret_i   (span_secret_i)
  );

  // ===========================================================================
  // Responses to the sequencer
  // ===========================================================================

  logic [PostedWidth-1:0] posted_q;
  logic                   head_ready;

  always_comb begin
    unique case (order_head.kind)
      KindLoad, KindLongLoad: head_ready = result_valid;
      KindStore:              head_ready = (posted_q != '0);
      KindLongStore:          head_ready = long_store_done;
      default:                head_ready = 1'b1;
    endcase
  end

  assign rsp_valid_o = !order_empty && head_ready;
  assign rsp_fire    = rsp_valid_o && rsp_ready_i;
  assign result_take = rsp_fire && (order_head.kind inside {KindLoad, KindLongLoad});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_q <= '0;
    end else begin
      posted_q <= posted_q + PostedWidth'(store_posted) -
                  PostedWidth'(rsp_fire && order_head.kind == KindStore);
    end
  end

  always_comb begin
    rsp_o        = '0;
    rsp_o.dst    = order_head.dst;
    rsp_o.wen    = (order_head.kind == KindLoad);
    rsp_o.secret = 1'b0;
    if (order_head.kind == KindLoad) begin
      rsp_o.data             = result_data;
      rsp_o.flags[FlagError] = result_error;
      rsp_o.flags[FlagZero]  = (result_data == '0);
    end else if (order_head.kind == KindLongLoad) begin
      rsp_o.flags[FlagError] = result_error;
    end else if (order_head.kind == KindLongStore) begin
      rsp_o.flags[FlagError] = long_store_error;
    end else if (order_head.kind == KindRefused) begin
      rsp_o.flags[FlagError] = 1'b1;
    end
  end

  // ===========================================================================
  // Idle and ring activity
  // ===========================================================================

  assign job_idle_o = order_empty && load_empty && store_idle && !long_store_busy;

  always_comb begin
    ring_busy_o = fetch_rings | cpl_rings;
    if (!job_idle_o) begin
      ring_busy_o[job_ring_q] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));
  order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_fire |-> !order_full);
  posted_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_fire && order_head.kind == KindStore |-> posted_q != '0);
  seq_len_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && req_long && req_seq_len |-> req_xfer.bytes inside {[1 : LongBytes]});
  no_store_while_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_refused |-> !accept_store);
`endif

endmodule
