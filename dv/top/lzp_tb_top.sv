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
  input  logic [2:0]               skey_kind_i,
  input  logic [BindingWidth-1:0]  skey_binding_i,
  input  logic [KeySpanWidth-1:0]  skey_span_i,
  input  logic [WordWidth-1:0]     skey_data_i,
  input  logic                     skey_last_i,
  output logic                     skey_ready_o,
  output logic                     skey_rsp_valid_o,
  output logic [1:0]               skey_rsp_status_o,

  output logic                     irq_o,

  // fault injection
  input  logic                     fault_arm_i,
  input  logic [1:0]               fault_target_i,
  input  logic [31:0]              fault_index_i,
  input  logic [9:0]               fault_bit_i,
  output logic [31:0]              fault_count_o,
  output logic                     fault_done_o,
  output logic [RegAddrWidth-1:0]  fault_addr_o,

  // events seen by the C++ bench, for the cover points
  input  logic                     tb_event_valid_i,
  input  logic [7:0]               tb_event_i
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
    skey_req.meta.kind    = lzp_key_kind_e'(skey_kind_i);
    skey_req.meta.binding = skey_binding_i;
    skey_req.meta.span    = skey_span_i;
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
  // Fault injection
  // ===========================================================================

  // One bit of one intermediate value is flipped while armed: the write or
  // response numbered fault_index_i since arming, counted on the chosen
  // target. The value is taken before the falling edge, forced until the next
  // falling edge and so seen at exactly one rising edge, then released. The
  // forces slow every case, so the injector is built only with
  // LZP_FAULT_INJECT defined.
  localparam logic [1:0] FaultRegFile = 2'd0;
  localparam logic [1:0] FaultGf2mul  = 2'd1;
  localparam logic [1:0] FaultGfpmul  = 2'd2;
  localparam logic [1:0] FaultAlu     = 2'd3;

`ifdef LZP_FAULT_INJECT
  operand_t    fault_data;
  lzp_dp_rsp_t fault_rsp;
  logic        fault_forced;
  logic        fault_event;

  initial begin
    fault_count_o = '0;
    fault_done_o  = 1'b0;
    fault_addr_o  = '0;
    fault_forced  = 1'b0;
  end

  always @(negedge clk_i) begin
    if (fault_forced) begin
      release u_dut.u_rf.wr_data_i;
      release u_dut.u_gf2mul.rsp_o;
      release u_dut.u_gfpmul.rsp_o;
      release u_dut.u_alu.rsp_o;
      fault_forced = 1'b0;
    end

    if (!fault_arm_i || !rst_ni) begin
      fault_count_o = '0;
      fault_done_o  = 1'b0;
    end else begin
      unique case (fault_target_i)
        FaultRegFile: fault_event = u_dut.u_rf.wr_en_i;
        FaultGf2mul:  fault_event = u_dut.u_gf2mul.rsp_valid_o && u_dut.u_gf2mul.rsp_o.wen;
        FaultGfpmul:  fault_event = u_dut.u_gfpmul.rsp_valid_o && u_dut.u_gfpmul.rsp_o.wen;
        default:      fault_event = u_dut.u_alu.rsp_valid_o && u_dut.u_alu.rsp_o.wen;
      endcase

      if (fault_event && !fault_done_o && fault_count_o == fault_index_i) begin
        unique case (fault_target_i)
          FaultRegFile: begin
            fault_data               = u_dut.u_rf.wr_data_i;
            fault_data[fault_bit_i]  = !fault_data[fault_bit_i];
            fault_addr_o             = u_dut.u_rf.wr_addr_i;
            force u_dut.u_rf.wr_data_i = fault_data;
          end
          FaultGf2mul: begin
            fault_rsp                   = u_dut.u_gf2mul.rsp_o;
            fault_rsp.data[fault_bit_i] = !fault_rsp.data[fault_bit_i];
            fault_addr_o                = fault_rsp.dst;
            force u_dut.u_gf2mul.rsp_o = fault_rsp;
          end
          FaultGfpmul: begin
            fault_rsp                   = u_dut.u_gfpmul.rsp_o;
            fault_rsp.data[fault_bit_i] = !fault_rsp.data[fault_bit_i];
            fault_addr_o                = fault_rsp.dst;
            force u_dut.u_gfpmul.rsp_o = fault_rsp;
          end
          default: begin
            fault_rsp                   = u_dut.u_alu.rsp_o;
            fault_rsp.data[fault_bit_i] = !fault_rsp.data[fault_bit_i];
            fault_addr_o                = fault_rsp.dst;
            force u_dut.u_alu.rsp_o = fault_rsp;
          end
        endcase
        fault_forced = 1'b1;
        fault_done_o = 1'b1;
      end
      if (fault_event) fault_count_o = fault_count_o + 1;
    end
  end
`else
  assign fault_count_o = '0;
  assign fault_done_o  = 1'b0;
  assign fault_addr_o  = '0;
`endif

  // ===========================================================================
  // Cover points
  // ===========================================================================

  // transfers in flight on the memory port
  logic [4:0] reads_in_flight;
  logic [4:0] writes_in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_in_flight  <= '0;
      writes_in_flight <= '0;
    end else begin
      reads_in_flight  <= reads_in_flight + 5'(axi_ar_valid && axi_ar_ready)
                          - 5'(axi_r_valid && axi_r_ready && axi_r_last);
      writes_in_flight <= writes_in_flight + 5'(axi_aw_valid && axi_aw_ready)
                          - 5'(axi_b_valid && axi_b_ready);
    end
  end

  // port events
  c_reads_8_in_flight:  cover property (@(posedge clk_i) rst_ni && reads_in_flight == 5'd8);
  c_writes_4_in_flight: cover property (@(posedge clk_i) rst_ni && writes_in_flight == 5'd4);
  c_stall_aw:           cover property (@(posedge clk_i) rst_ni && axi_aw_valid && !axi_aw_ready);
  c_stall_w:            cover property (@(posedge clk_i) rst_ni && axi_w_valid && !axi_w_ready);
  c_stall_ar:           cover property (@(posedge clk_i) rst_ni && axi_ar_valid && !axi_ar_ready);
  c_stall_r:            cover property (@(posedge clk_i) rst_ni && axi_r_valid && !axi_r_ready);
  c_axil_b_held:        cover property (@(posedge clk_i) rst_ni && axil_b_valid && !axil_b_ready);
  c_axil_r_held:        cover property (@(posedge clk_i) rst_ni && axil_r_valid && !axil_r_ready);
  c_skey_stall:         cover property (@(posedge clk_i) rst_ni && skey_valid_i && !skey_ready_o);
  c_skey_ok:            cover property (@(posedge clk_i) skey_rsp_valid_o && skey_rsp_status_o == 2'd0);
  c_skey_refused:       cover property (@(posedge clk_i) skey_rsp_valid_o && skey_rsp_status_o == 2'd1);
  c_skey_aborted:       cover property (@(posedge clk_i) skey_rsp_valid_o && skey_rsp_status_o == 2'd2);
  c_entropy_stall:      cover property (@(posedge clk_i) rst_ni && ent_ready_o && !ent_valid_i);

  // error responses by traffic class
  c_slverr_fetch:       cover property (@(posedge clk_i) axi_r_valid && axi_r_ready && axi_r_id == 4'd0 && axi_r_resp == 2'd2);
  c_decerr_fetch:       cover property (@(posedge clk_i) axi_r_valid && axi_r_ready && axi_r_id == 4'd0 && axi_r_resp == 2'd3);
  c_slverr_load:        cover property (@(posedge clk_i) axi_r_valid && axi_r_ready && axi_r_id == 4'd1 && axi_r_resp == 2'd2);
  c_decerr_load:        cover property (@(posedge clk_i) axi_r_valid && axi_r_ready && axi_r_id == 4'd1 && axi_r_resp == 2'd3);
  c_slverr_store:       cover property (@(posedge clk_i) axi_b_valid && axi_b_ready && axi_b_id == 4'd2 && axi_b_resp == 2'd2);
  c_decerr_store:       cover property (@(posedge clk_i) axi_b_valid && axi_b_ready && axi_b_id == 4'd2 && axi_b_resp == 2'd3);
  c_slverr_record:      cover property (@(posedge clk_i) axi_b_valid && axi_b_ready && axi_b_id == 4'd3 && axi_b_resp == 2'd2);
  c_decerr_record:      cover property (@(posedge clk_i) axi_b_valid && axi_b_ready && axi_b_id == 4'd3 && axi_b_resp == 2'd3);

  // Events known only to the C++ bench arrive one per cycle on tb_event_i,
  // numbered as in tb/cover.h. Each gets its own statement because the
  // simulator merges the points of a generate loop into one.
`define LZP_EVENT(name, number) \
  c_``name: cover property (@(posedge clk_i) tb_event_valid_i && tb_event_i == 8'(number));

  `LZP_EVENT(curve_load_binary,                 0)
  `LZP_EVENT(curve_load_prime,                  1)
  `LZP_EVENT(curve_load_montgomery,             2)
  `LZP_EVENT(keygen_binary,                     3)
  `LZP_EVENT(keygen_prime,                      4)
  `LZP_EVENT(validate_binary,                   5)
  `LZP_EVENT(validate_prime,                    6)
  `LZP_EVENT(ecdh_binary,                       7)
  `LZP_EVENT(ecdh_prime,                        8)
  `LZP_EVENT(sign_binary,                       9)
  `LZP_EVENT(sign_prime,                        10)
  `LZP_EVENT(verify_binary,                     11)
  `LZP_EVENT(verify_prime,                      12)
  `LZP_EVENT(point_mul_binary,                  13)
  `LZP_EVENT(point_mul_prime,                   14)
  `LZP_EVENT(x25519_montgomery,                 15)
  `LZP_EVENT(status_ok,                         16)
  `LZP_EVENT(status_verify_fail,                17)
  `LZP_EVENT(status_desc_error,                 18)
  `LZP_EVENT(status_bus_error,                  19)
  `LZP_EVENT(status_bad_opcode,                 20)
  `LZP_EVENT(status_bad_curve,                  21)
  `LZP_EVENT(status_key_error,                  22)
  `LZP_EVENT(status_point_invalid,              23)
  `LZP_EVENT(status_point_infinity,             24)
  `LZP_EVENT(status_fault,                      25)
  `LZP_EVENT(status_curve_error,                26)
  `LZP_EVENT(status_entropy_error,              27)
  `LZP_EVENT(status_aborted,                    28)
  `LZP_EVENT(status_key_zeroized,               29)
  `LZP_EVENT(status_scalar_range,               30)
  `LZP_EVENT(cpl_ring_full,                     31)
  `LZP_EVENT(coalesce_count,                    32)
  `LZP_EVENT(coalesce_timeout,                  33)
  `LZP_EVENT(abort_idle,                        34)
  `LZP_EVENT(abort_queued,                      35)
  `LZP_EVENT(abort_fetch,                       36)
  `LZP_EVENT(abort_load,                        37)
  `LZP_EVENT(abort_store,                       38)
  `LZP_EVENT(abort_flush_wait,                  39)
  `LZP_EVENT(reset_idle,                        40)
  `LZP_EVENT(reset_fetch,                       41)
  `LZP_EVENT(reset_load,                        42)
  `LZP_EVENT(reset_store,                       43)
  `LZP_EVENT(reset_record,                      44)
  `LZP_EVENT(reset_during_abort,                45)
  `LZP_EVENT(quiesce,                           46)
  `LZP_EVENT(doorbell_during_abort,             47)
  `LZP_EVENT(doorbell_during_reset,             48)
  `LZP_EVENT(dma_load_aligned_little_short,     49)
  `LZP_EVENT(dma_load_aligned_little_long,      50)
  `LZP_EVENT(dma_load_aligned_big_short,        51)
  `LZP_EVENT(dma_load_aligned_big_long,         52)
  `LZP_EVENT(dma_load_misaligned_little_short,  53)
  `LZP_EVENT(dma_load_misaligned_little_long,   54)
  `LZP_EVENT(dma_load_misaligned_big_short,     55)
  `LZP_EVENT(dma_load_misaligned_big_long,      56)
  `LZP_EVENT(dma_store_aligned_little_short,    57)
  `LZP_EVENT(dma_store_aligned_little_long,     58)
  `LZP_EVENT(dma_store_aligned_big_short,       59)
  `LZP_EVENT(dma_store_aligned_big_long,        60)
  `LZP_EVENT(dma_store_misaligned_little_short, 61)
  `LZP_EVENT(dma_store_misaligned_little_long,  62)
  `LZP_EVENT(dma_store_misaligned_big_short,    63)
  `LZP_EVENT(dma_store_misaligned_big_long,     64)
  `LZP_EVENT(skey_wait_scrub,                   65)
  `LZP_EVENT(zeroize_during_load,               66)
  `LZP_EVENT(ring_reset_during_load,            67)
  `LZP_EVENT(commit_during_load,                68)
  `LZP_EVENT(zeroize_during_job,                69)
  `LZP_EVENT(scalar_zero,                       70)
  `LZP_EVENT(scalar_one,                        71)
  `LZP_EVENT(scalar_order_minus_one,            72)
  `LZP_EVENT(scalar_not_below_order,            73)
  `LZP_EVENT(key_zero,                          74)
  `LZP_EVENT(key_not_below_order,               75)
  `LZP_EVENT(point_off_curve,                   76)
  `LZP_EVENT(point_all_zero,                    77)
  `LZP_EVENT(point_binary_x_zero,               78)
  `LZP_EVENT(point_out_of_range,                79)
  `LZP_EVENT(point_outside_group,               80)
  `LZP_EVENT(status_operand_invalid,            81)
  `LZP_EVENT(status_length_error,               82)
  `LZP_EVENT(modexp_pub,                        83)
  `LZP_EVENT(modexp,                            84)
  `LZP_EVENT(modexp_prime,                      85)
  `LZP_EVENT(opcode_reserved,                   86)

`undef LZP_EVENT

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

  // BREADY high from the second cycle after reset
  logic b_ready_armed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) b_ready_armed <= 1'b0;
    else b_ready_armed <= 1'b1;
  end

  property p_b_ready_high;
    @(posedge clk_i) disable iff (!rst_ni) b_ready_armed |-> axi_b_ready;
  endproperty

  a_stable_aw:     assert property (p_stable_aw);
  a_stable_w:      assert property (p_stable_w);
  a_stable_ar:     assert property (p_stable_ar);
  a_stable_axil_b: assert property (p_stable_axil_b);
  a_stable_axil_r: assert property (p_stable_axil_r);
  a_b_ready_high:  assert property (p_b_ready_high);

endmodule
