// =============================================================================
// lzp_host_tb.sv : flat-port wrapper of lzp_host for the unit testbench
// =============================================================================

module lzp_host_tb
  import lzp_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // register port
  input  logic [AxilAddrWidth-1:0] aw_addr_i,
  input  logic                     aw_valid_i,
  output logic                     aw_ready_o,
  input  logic [31:0]              w_data_i,
  input  logic                     w_valid_i,
  output logic                     w_ready_o,
  output logic                     b_valid_o,
  input  logic                     b_ready_i,
  output logic [1:0]               b_resp_o,
  input  logic [AxilAddrWidth-1:0] ar_addr_i,
  input  logic                     ar_valid_i,
  output logic                     ar_ready_o,
  output logic                     r_valid_o,
  input  logic                     r_ready_i,
  output logic [31:0]              r_data_o,
  output logic [1:0]               r_resp_o,
  output logic                     irq_o,

  // DMA client ports
  output logic                     fetch_valid_o,
  input  logic                     fetch_ready_i,
  output logic [RingWidth-1:0]     fetch_ring_o,
  output logic [63:0]              fetch_addr_o,
  input  logic                     fetch_rsp_valid_i,
  input  logic                     fetch_rsp_error_i,
  input  logic [DescBytes*8-1:0]   fetch_rsp_desc_i,
  output logic                     cplw_valid_o,
  input  logic                     cplw_ready_i,
  output logic [RingWidth-1:0]     cplw_ring_o,
  output logic [63:0]              cplw_addr_o,
  output logic [CplBytes*8-1:0]    cplw_record_o,
  input  logic                     cplw_rsp_valid_i,
  input  logic [RingWidth-1:0]     cplw_rsp_ring_i,
  input  logic                     cplw_rsp_error_i,
  input  logic [15:0]              dma_ring_busy_i,

  // sequencer
  output logic                     job_valid_o,
  input  logic                     job_ready_i,
  output logic [RingWidth-1:0]     job_ring_o,
  output logic [IndexWidth-1:0]    job_index_o,
  output logic [DescBytes*8-1:0]   job_desc_o,
  input  logic                     done_valid_i,
  output logic                     done_ready_o,
  input  logic [RingWidth-1:0]     done_ring_i,
  input  logic [IndexWidth-1:0]    done_index_i,
  input  logic [StatusWidth-1:0]   done_status_i,
  input  logic [CycleWidth-1:0]    done_cycles_i,
  input  logic                     quiet_i,
  input  logic                     engine_idle_i,
  output logic [15:0]              kill_o,
  output logic [15:0]              curve_perm_o,
  output logic [31:0]              ent_timeout_o,

  // keystore
  output logic                     hkey_valid_o,
  input  logic                     hkey_ready_i,
  output logic [SlotWidth-1:0]     hkey_slot_o,
  output logic [RingWidth-1:0]     hkey_ring_o,
  output logic [13:0]              hkey_meta_o,
  output logic [OperandWidth-1:0]  hkey_data_o,
  input  logic                     hkey_done_i,
  input  logic                     hkey_ok_i,
  output logic                     zero_valid_o,
  output logic [SlotWidth-1:0]     zero_slot_o,
  output logic [15:0]              ring_reset_o,
  input  logic [63:0]              slot_valid_i,
  input  logic [63:0]              slot_scrub_i,
  input  logic [255:0]             slot_owner_i,
  input  logic                     scrub_done_i,
  input  logic [15:0]              curve_valid_i
);

  lzp_axil_req_t  axil_req;
  lzp_axil_rsp_t  axil_rsp;
  lzp_fetch_req_t fetch_req;
  lzp_fetch_rsp_t fetch_rsp;
  lzp_cplw_req_t  cplw_req;
  lzp_cplw_rsp_t  cplw_rsp;
  lzp_job_t       job;
  lzp_done_t      done;
  ring_t          slot_owner [64];

  always_comb begin
    axil_req          = '0;
    axil_req.aw_addr  = aw_addr_i;
    axil_req.aw_valid = aw_valid_i;
    axil_req.w_data   = w_data_i;
    axil_req.w_strb   = 4'hF;
    axil_req.w_valid  = w_valid_i;
    axil_req.b_ready  = b_ready_i;
    axil_req.ar_addr  = ar_addr_i;
    axil_req.ar_valid = ar_valid_i;
    axil_req.r_ready  = r_ready_i;
    done.ring         = done_ring_i;
    done.index        = done_index_i;
    done.status       = lzp_status_e'(done_status_i);
    done.cycles       = done_cycles_i;
    fetch_rsp.error   = fetch_rsp_error_i;
    fetch_rsp.desc    = fetch_rsp_desc_i;
    cplw_rsp.ring     = cplw_rsp_ring_i;
    cplw_rsp.error    = cplw_rsp_error_i;
    cplw_rsp.resp     = cplw_rsp_error_i ? AxiRespSlvErr : AxiRespOkay;
  end

  for (genvar s = 0; s < 64; s++) begin : g_owner
    assign slot_owner[s] = slot_owner_i[4*s+:4];
  end

  assign aw_ready_o    = axil_rsp.aw_ready;
  assign w_ready_o     = axil_rsp.w_ready;
  assign b_valid_o     = axil_rsp.b_valid;
  assign b_resp_o      = axil_rsp.b_resp;
  assign ar_ready_o    = axil_rsp.ar_ready;
  assign r_valid_o     = axil_rsp.r_valid;
  assign r_data_o      = axil_rsp.r_data;
  assign r_resp_o      = axil_rsp.r_resp;
  assign fetch_ring_o  = fetch_req.ring;
  assign fetch_addr_o  = fetch_req.addr;
  assign cplw_ring_o   = cplw_req.ring;
  assign cplw_addr_o   = cplw_req.addr;
  assign cplw_record_o = cplw_req.record;
  assign job_ring_o    = job.ring;
  assign job_index_o   = job.index;
  assign job_desc_o    = job.desc;

  lzp_host #(
    .Cfg        (LzpCfg),
    .axil_req_t (lzp_axil_req_t),
    .axil_rsp_t (lzp_axil_rsp_t)
  ) u_host (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .axil_req_i        (axil_req),
    .axil_rsp_o        (axil_rsp),
    .irq_o             (irq_o),
    .fetch_valid_o     (fetch_valid_o),
    .fetch_ready_i     (fetch_ready_i),
    .fetch_req_o       (fetch_req),
    .fetch_rsp_valid_i (fetch_rsp_valid_i),
    .fetch_rsp_i       (fetch_rsp),
    .cplw_valid_o      (cplw_valid_o),
    .cplw_ready_i      (cplw_ready_i),
    .cplw_req_o        (cplw_req),
    .cplw_rsp_valid_i  (cplw_rsp_valid_i),
    .cplw_rsp_i        (cplw_rsp),
    .dma_ring_busy_i   (dma_ring_busy_i),
    .job_valid_o       (job_valid_o),
    .job_ready_i       (job_ready_i),
    .job_o             (job),
    .done_valid_i      (done_valid_i),
    .done_ready_o      (done_ready_o),
    .done_i            (done),
    .quiet_i           (quiet_i),
    .engine_idle_i     (engine_idle_i),
    .kill_o            (kill_o),
    .curve_perm_o      (curve_perm_o),
    .ent_timeout_o     (ent_timeout_o),
    .hkey_valid_o      (hkey_valid_o),
    .hkey_ready_i      (hkey_ready_i),
    .hkey_slot_o       (hkey_slot_o),
    .hkey_ring_o       (hkey_ring_o),
    .hkey_meta_o       (hkey_meta_o),
    .hkey_data_o       (hkey_data_o),
    .hkey_done_i       (hkey_done_i),
    .hkey_ok_i         (hkey_ok_i),
    .zero_valid_o      (zero_valid_o),
    .zero_slot_o       (zero_slot_o),
    .ring_reset_o      (ring_reset_o),
    .slot_valid_i      (slot_valid_i),
    .slot_scrub_i      (slot_scrub_i),
    .slot_owner_i      (slot_owner),
    .scrub_done_i      (scrub_done_i),
    .curve_valid_i     (curve_valid_i)
  );

endmodule
