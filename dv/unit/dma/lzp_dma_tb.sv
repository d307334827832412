// =============================================================================
// lzp_dma_tb.sv : flat-port wrapper of lzp_dma for the unit testbench
// =============================================================================

module lzp_dma_tb
  import lzp_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // AXI4 manager
  output logic                    aw_valid_o,
  input  logic                    aw_ready_i,
  output logic [AxiIdWidth-1:0]   aw_id_o,
  output logic [AxiAddrWidth-1:0] aw_addr_o,
  output logic [7:0]              aw_len_o,
  output logic [2:0]              aw_size_o,
  output logic [1:0]              aw_burst_o,
  output logic [3:0]              aw_cache_o,
  output logic [2:0]              aw_prot_o,
  output logic                    w_valid_o,
  input  logic                    w_ready_i,
  output logic [AxiDataWidth-1:0] w_data_o,
  output logic [AxiStrbWidth-1:0] w_strb_o,
  output logic                    w_last_o,
  input  logic                    b_valid_i,
  output logic                    b_ready_o,
  input  logic [AxiIdWidth-1:0]   b_id_i,
  input  logic [1:0]              b_resp_i,
  output logic                    ar_valid_o,
  input  logic                    ar_ready_i,
  output logic [AxiIdWidth-1:0]   ar_id_o,
  output logic [AxiAddrWidth-1:0] ar_addr_o,
  output logic [7:0]              ar_len_o,
  output logic [2:0]              ar_size_o,
  output logic [1:0]              ar_burst_o,
  output logic [3:0]              ar_cache_o,
  output logic [2:0]              ar_prot_o,
  input  logic                    r_valid_i,
  output logic                    r_ready_o,
  input  logic [AxiIdWidth-1:0]   r_id_i,
  input  logic [AxiDataWidth-1:0] r_data_i,
  input  logic [1:0]              r_resp_i,
  input  logic                    r_last_i,

  // descriptor fetch
  input  logic                    fetch_valid_i,
  output logic                    fetch_ready_o,
  input  logic [RingWidth-1:0]    fetch_ring_i,
  input  logic [AxiAddrWidth-1:0] fetch_addr_i,
  output logic                    fetch_rsp_valid_o,
  output logic                    fetch_rsp_error_o,
  output logic [DescBytes*8-1:0]  fetch_rsp_desc_o,

  // completion writes
  input  logic                    cplw_valid_i,
  output logic                    cplw_ready_o,
  input  logic [RingWidth-1:0]    cplw_ring_i,
  input  logic [AxiAddrWidth-1:0] cplw_addr_i,
  input  logic [CplBytes*8-1:0]   cplw_record_i,
  output logic                    cplw_rsp_valid_o,
  output logic [RingWidth-1:0]    cplw_rsp_ring_o,
  output logic                    cplw_rsp_error_o,

  // job and curve
  input  logic                    job_active_i,
  input  logic [RingWidth-1:0]    job_ring_i,
  input  logic [7:0]              desc_flags_i,
  input  logic [31:0]             desc_lengths_i,
  input  logic [63:0]             ptr0_i,
  input  logic [63:0]             ptr1_i,
  input  logic [63:0]             ptr2_i,
  input  logic [63:0]             ptr3_i,
  input  logic [63:0]             ptr4_i,
  input  logic [63:0]             ptr5_i,
  input  logic [7:0]              field_bytes_i,
  input  logic [7:0]              scalar_bytes_i,
  input  logic                    withdraw_i,

  // sequencer requests
  input  logic                    req_valid_i,
  output logic                    req_ready_o,
  input  logic [UnitOpWidth-1:0]  req_op_i,
  input  logic [RegAddrWidth-1:0] req_dst_i,
  input  logic [ImmWidth-1:0]     req_imm_i,
  input  logic                    req_a_secret_i,
  input  logic [OperandWidth-1:0] req_a_i,
  input  logic [31:0]             req_b_i,
  output logic                    rsp_valid_o,
  input  logic                    rsp_ready_i,
  output logic [RegAddrWidth-1:0] rsp_dst_o,
  output logic                    rsp_wen_o,
  output logic                    rsp_secret_o,
  output logic [FlagWidth-1:0]    rsp_flags_o,
  output logic [OperandWidth-1:0] rsp_data_o,

  output logic                    job_idle_o,
  output logic                    bus_error_o,
  output logic                    store_refused_o,
  output logic [15:0]             ring_busy_o,

  // bnmem transfer port
  output logic                    bn_valid_o,
  input  logic                    bn_ready_i,
  output logic                    bn_write_o,
  output logic [BnAddrWidth-1:0]  bn_addr_o,
  output logic                    bn_secret_o,
  output logic [BnWordWidth-1:0]  bn_data_o,
  input  logic                    bn_rsp_valid_i,
  input  logic                    bn_rsp_secret_i,
  input  logic [BnWordWidth-1:0]  bn_rsp_data_i,

  // bnmem tag lookup
  output logic                    span_valid_o,
  output logic [BnAddrWidth-1:0]  span_addr_o,
  output logic [BnLenWidth-1:0]   span_words_o,
  input  logic                    span_rsp_valid_i,
  input  logic                    span_secret_i,

  // configured write limit
  output logic [7:0]              write_limit_o
);

  lzp_axi_req_t   axi_req;
  lzp_axi_rsp_t   axi_rsp;
  lzp_fetch_req_t fetch_req;
  lzp_fetch_rsp_t fetch_rsp;
  lzp_cplw_req_t  cplw_req;
  lzp_cplw_rsp_t  cplw_rsp;
  lzp_job_t       job;
  lzp_curve_t     curve;
  lzp_dp_req_t    req;
  lzp_dp_rsp_t    rsp;
  lzp_bn_dma_req_t bn_req;
  lzp_bn_dma_rsp_t bn_rsp;
  lzp_bn_span_req_t span;

  // AXI
  assign aw_valid_o = axi_req.aw_valid;
  assign aw_id_o    = axi_req.aw.id;
  assign aw_addr_o  = axi_req.aw.addr;
  assign aw_len_o   = axi_req.aw.len;
  assign aw_size_o  = axi_req.aw.size;
  assign aw_burst_o = axi_req.aw.burst;
  assign aw_cache_o = axi_req.aw.cache;
  assign aw_prot_o  = axi_req.aw.prot;
  assign w_valid_o  = axi_req.w_valid;
  assign w_data_o   = axi_req.w.data;
  assign w_strb_o   = axi_req.w.strb;
  assign w_last_o   = axi_req.w.last;
  assign b_ready_o  = axi_req.b_ready;
  assign ar_valid_o = axi_req.ar_valid;
  assign ar_id_o    = axi_req.ar.id;
  assign ar_addr_o  = axi_req.ar.addr;
  assign ar_len_o   = axi_req.ar.len;
  assign ar_size_o  = axi_req.ar.size;
  assign ar_burst_o = axi_req.ar.burst;
  assign ar_cache_o = axi_req.ar.cache;
  assign ar_prot_o  = axi_req.ar.prot;
  assign r_ready_o  = axi_req.r_ready;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.aw_ready = aw_ready_i;
    axi_rsp.w_ready  = w_ready_i;
    axi_rsp.b_valid  = b_valid_i;
    axi_rsp.b.id     = b_id_i;
    axi_rsp.b.resp   = b_resp_i;
    axi_rsp.ar_ready = ar_ready_i;
    axi_rsp.r_valid  = r_valid_i;
    axi_rsp.r.id     = r_id_i;
    axi_rsp.r.data   = r_data_i;
    axi_rsp.r.resp   = r_resp_i;
    axi_rsp.r.last   = r_last_i;
  end

  // client ports
  assign fetch_req.ring    = fetch_ring_i;
  assign fetch_req.addr    = fetch_addr_i;
  assign fetch_rsp_error_o = fetch_rsp.error;
  assign fetch_rsp_desc_o  = fetch_rsp.desc;
  assign cplw_req.ring     = cplw_ring_i;
  assign cplw_req.addr     = cplw_addr_i;
  assign cplw_req.record   = cplw_record_i;
  assign cplw_rsp_ring_o   = cplw_rsp.ring;
  assign cplw_rsp_error_o  = cplw_rsp.error;

  always_comb begin
    job                = '0;
    job.ring           = job_ring_i;
    job.desc.flags     = desc_flags_i;
    job.desc.reserved  = desc_lengths_i;
    job.desc.in0       = ptr0_i;
    job.desc.in1       = ptr1_i;
    job.desc.in2       = ptr2_i;
    job.desc.in3       = ptr3_i;
    job.desc.out0      = ptr4_i;
    job.desc.out1      = ptr5_i;
    curve              = '0;
    curve.field_bytes  = field_bytes_i;
    curve.scalar_bytes = scalar_bytes_i;
    req                = '0;
    req.op             = req_op_i;
    req.dst            = req_dst_i;
    req.imm            = req_imm_i;
    req.a_secret       = req_a_secret_i;
    req.a              = req_a_i;
    req.b              = OperandWidth'(req_b_i);
  end

  assign rsp_dst_o    = rsp.dst;
  assign rsp_wen_o    = rsp.wen;
  assign rsp_secret_o = rsp.secret;
  assign rsp_flags_o  = rsp.flags;
  assign rsp_data_o   = rsp.data;

  assign bn_write_o    = bn_req.write;
  assign bn_addr_o     = bn_req.addr;
  assign bn_secret_o   = bn_req.secret;
  assign bn_data_o     = bn_req.data;
  assign bn_rsp.secret = bn_rsp_secret_i;
  assign bn_rsp.data   = bn_rsp_data_i;

  assign span_addr_o   = span.addr;
  assign span_words_o  = span.words;
  assign write_limit_o = 8'(LzpCfg.MaxWritesInFlight);

  lzp_dma #(
    .Cfg       (LzpCfg),
    .axi_req_t (lzp_axi_req_t),
    .axi_rsp_t (lzp_axi_rsp_t),
    .req_t     (lzp_dp_req_t),
    .rsp_t     (lzp_dp_rsp_t)
  ) u_dma (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .axi_req_o         (axi_req),
    .axi_rsp_i         (axi_rsp),
    .fetch_valid_i     (fetch_valid_i),
    .fetch_ready_o     (fetch_ready_o),
    .fetch_req_i       (fetch_req),
    .fetch_rsp_valid_o (fetch_rsp_valid_o),
    .fetch_rsp_o       (fetch_rsp),
    .cplw_valid_i      (cplw_valid_i),
    .cplw_ready_o      (cplw_ready_o),
    .cplw_req_i        (cplw_req),
    .cplw_rsp_valid_o  (cplw_rsp_valid_o),
    .cplw_rsp_o        (cplw_rsp),
    .job_active_i      (job_active_i),
    .job_i             (job),
    .curve_i           (curve),
    .withdraw_i        (withdraw_i),
    .req_valid_i       (req_valid_i),
    .req_ready_o       (req_ready_o),
    .req_i             (req),
    .rsp_valid_o       (rsp_valid_o),
    .rsp_ready_i       (rsp_ready_i),
    .rsp_o             (rsp),
    .job_idle_o        (job_idle_o),
    .bus_error_o       (bus_error_o),
    .store_refused_o   (store_refused_o),
    .ring_busy_o       (ring_busy_o),
    .bn_valid_o        (bn_valid_o),
    .bn_ready_i        (bn_ready_i),
    .bn_req_o          (bn_req),
    .bn_rsp_valid_i    (bn_rsp_valid_i),
    .bn_rsp_i          (bn_rsp),
    .span_valid_o      (span_valid_o),
    .span_o            (span),
    .span_rsp_valid_i  (span_rsp_valid_i),
    .span_secret_i     (span_secret_i)
  );

endmodule
