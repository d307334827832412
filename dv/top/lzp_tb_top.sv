// =============================================================================
// lzp_tb_top.sv : flat-port testbench wrapper of lzp_top
// =============================================================================

module lzp_tb_top
  import lzp_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // register port
  input  logic [AxilAddrWidth-1:0] axil_aw_addr,
  input  logic [2:0]               axil_aw_prot,
  input  logic                     axil_aw_valid,
  output logic                     axil_aw_ready,
  input  logic [AxilDataWidth-1:0] axil_w_data,
  input  logic [3:0]               axil_w_strb,
  input  logic                     axil_w_valid,
  output logic                     axil_w_ready,
  output logic [1:0]               axil_b_resp,
  output logic                     axil_b_valid,
  input  logic                     axil_b_ready,
  input  logic [AxilAddrWidth-1:0] axil_ar_addr,
  input  logic [2:0]               axil_ar_prot,
  input  logic                     axil_ar_valid,
  output logic                     axil_ar_ready,
  output logic [AxilDataWidth-1:0] axil_r_data,
  output logic [1:0]               axil_r_resp,
  output logic                     axil_r_valid,
  input  logic                     axil_r_ready,

  // memory port, write channels
  output logic [AxiIdWidth-1:0]    axi_aw_id,
  output logic [AxiAddrWidth-1:0]  axi_aw_addr,
  output logic [7:0]               axi_aw_len,
  output logic [2:0]               axi_aw_size,
  output logic [1:0]               axi_aw_burst,
  output logic [3:0]               axi_aw_cache,
  output logic [2:0]               axi_aw_prot,
  output logic                     axi_aw_valid,
  input  logic                     axi_aw_ready,
  output logic [AxiDataWidth-1:0]  axi_w_data,
  output logic [AxiStrbWidth-1:0]  axi_w_strb,
  output logic                     axi_w_last,
  output logic                     axi_w_valid,
  input  logic                     axi_w_ready,
  input  logic [AxiIdWidth-1:0]    axi_b_id,
  input  logic [1:0]               axi_b_resp,
  input  logic                     axi_b_valid,
  output logic                     axi_b_ready,

  // memory port, read channels
  output logic [AxiIdWidth-1:0]    axi_ar_id,
  output logic [AxiAddrWidth-1:0]  axi_ar_addr,
  output logic [7:0]               axi_ar_len,
  output logic [2:0]               axi_ar_size,
  output logic [1:0]               axi_ar_burst,
  output logic [3:0]               axi_ar_cache,
  output logic [2:0]               axi_ar_prot,
  output logic                     axi_ar_valid,
  input  logic                     axi_ar_ready,
  input  logic [AxiIdWidth-1:0]    axi_r_id,
  input  logic [AxiDataWidth-1:0]  axi_r_data,
  input  logic [1:0]               axi_r_resp,
  input  logic                     axi_r_last,
  input  logic                     axi_r_valid,
  output logic                     axi_r_ready,

  // entropy source
  input  logic                     ent_valid_i,
  input  logic [WordWidth-1:0]     ent_data_i,
  output logic                     ent_ready_o,

  // secure key port
  input  logic                     skey_valid_i,
  input  logic [SlotWidth-1:0]     skey_slot_i,
  input  logic [RingWidth-1:0]     skey_ring_i,
  input  logic [WordWidth-1:0]     skey_data_i,
  input  logic                     skey_last_i,
  output logic                     skey_ready_o,
  output logic                     skey_rsp_valid_o,
  output logic [1:0]               skey_rsp_status_o,

  output logic                     irq_o
);

  // ===========================================================================
  // Struct packing
  // ===========================================================================

  lzp_axil_req_t    axil_req;
  lzp_axil_rsp_t    axil_rsp;
  lzp_axi_req_t     axi_req;
  lzp_axi_rsp_t     axi_rsp;
  lzp_skey_req_t    skey_req;
  lzp_skey_status_e skey_status;

  always_comb begin
    axil_req          = '0;
    axil_req.aw_addr  = axil_aw_addr;
    axil_req.aw_prot  = axil_aw_prot;
    axil_req.aw_valid = axil_aw_valid;
    axil_req.w_data   = axil_w_data;
    axil_req.w_strb   = axil_w_strb;
    axil_req.w_valid  = axil_w_valid;
    axil_req.b_ready  = axil_b_ready;
    axil_req.ar_addr  = axil_ar_addr;
    axil_req.ar_prot  = axil_ar_prot;
    axil_req.ar_valid = axil_ar_valid;
    axil_req.r_ready  = axil_r_ready;
  end

  assign axil_aw_ready = axil_rsp.aw_ready;
  assign axil_w_ready  = axil_rsp.w_ready;
  assign axil_b_resp   = axil_rsp.b_resp;
  assign axil_b_valid  = axil_rsp.b_valid;
  assign axil_ar_ready = axil_rsp.ar_ready;
  assign axil_r_data   = axil_rsp.r_data;
  assign axil_r_resp   = axil_rsp.r_resp;
  assign axil_r_valid  = axil_rsp.r_valid;

  assign axi_aw_id     = axi_req.aw.id;
  assign axi_aw_addr   = axi_req.aw.addr;
  assign axi_aw_len    = axi_req.aw.len;
  assign axi_aw_size   = axi_req.aw.size;
  assign axi_aw_burst  = axi_req.aw.burst;
  assign axi_aw_cache  = axi_req.aw.cache;
  assign axi_aw_prot   = axi_req.aw.prot;
  assign axi_aw_valid  = axi_req.aw_valid;
  assign axi_w_data    = axi_req.w.data;
  assign axi_w_strb    = axi_req.w.strb;
  assign axi_w_last    = axi_req.w.last;
  assign axi_w_valid   = axi_req.w_valid;
  assign axi_b_ready   = axi_req.b_ready;
  assign axi_ar_id     = axi_req.ar.id;
  assign axi_ar_addr   = axi_req.ar.addr;
  assign axi_ar_len    = axi_req.ar.len;
  assign axi_ar_size   = axi_req.ar.size;
  assign axi_ar_burst  = axi_req.ar.burst;
  assign axi_ar_cache  = axi_req.ar.cache;
  assign axi_ar_prot   = axi_req.ar.prot;
  assign axi_ar_valid  = axi_req.ar_valid;
  assign axi_r_ready   = axi_req.r_ready;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.aw_ready = axi_aw_ready;
    axi_rsp.w_ready  = axi_w_ready;
    axi_rsp.b.id     = axi_b_id;
    axi_rsp.b.resp   = axi_b_resp;
    axi_rsp.b_valid  = axi_b_valid;
    axi_rsp.ar_ready = axi_ar_ready;
    axi_rsp.r.id     = axi_r_id;
    axi_rsp.r.data   = axi_r_data;
    axi_rsp.r.resp   = axi_r_resp;
    axi_rsp.r.last   = axi_r_last;
    axi_rsp.r_valid  = axi_r_valid;
  end

  always_comb begin
    skey_req      = '0;
    skey_req.slot = skey_slot_i;
    skey_req.ring = skey_ring_i;
    skey_req.data = skey_data_i;
    skey_req.last = skey_last_i;
  end

  assign skey_rsp_status_o = skey_status;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  lzp_top #(
    .Cfg        (LzpCfg),
    .axil_req_t (lzp_axil_req_t),
    .axil_rsp_t (lzp_axil_rsp_t),
    .axi_req_t  (lzp_axi_req_t),
    .axi_rsp_t  (lzp_axi_rsp_t),
    .skey_req_t (lzp_skey_req_t)
  ) u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .axil_req_i        (axil_req),
    .axil_rsp_o        (axil_rsp),
    .axi_req_o         (axi_req),
    .axi_rsp_i         (axi_rsp),
    .ent_valid_i       (ent_valid_i),
    .ent_data_i        (ent_data_i),
    .ent_ready_o       (ent_ready_o),
    .skey_valid_i      (skey_valid_i),
    .skey_i            (skey_req),
    .skey_ready_o      (skey_ready_o),
    .skey_rsp_valid_o  (skey_rsp_valid_o),
    .skey_rsp_status_o (skey_status),
    .irq_o             (irq_o)
  );

  // ===========================================================================
  // Port protocol assertions
  // ===========================================================================

  // manager channels hold valid and payload until accepted
  property p_stable_aw;
    @(posedge clk_i) disable iff (!rst_ni)
      axi_aw_valid && !axi_aw_ready |=> axi_aw_valid && $stable(axi_req.aw);
  endproperty

  property p_stable_w;
    @(posedge clk_i) disable iff (!rst_ni)
      axi_w_valid && !axi_w_ready |=> axi_w_valid && $stable(axi_req.w);
  endproperty

  property p_stable_ar;
    @(posedge clk_i) disable iff (!rst_ni)
      axi_ar_valid && !axi_ar_ready |=> axi_ar_valid && $stable(axi_req.ar);
  endproperty

  property p_stable_axil_b;
    @(posedge clk_i) disable iff (!rst_ni)
      axil_b_valid && !axil_b_ready |=> axil_b_valid && $stable(axil_b_resp);
  endproperty

  property p_stable_axil_r;
    @(posedge clk_i) disable iff (!rst_ni)
      axil_r_valid && !axil_r_ready |=> axil_r_valid && $stable(axil_r_data)
                                        && $stable(axil_r_resp);
  endproperty

  a_stable_aw:     assert property (p_stable_aw);
  a_stable_w:      assert property (p_stable_w);
  a_stable_ar:     assert property (p_stable_ar);
  a_stable_axil_b: assert property (p_stable_axil_b);
  a_stable_axil_r: assert property (p_stable_axil_r);

endmodule
