// =============================================================================
// lzp_seq_issue.sv : fetch, scoreboard, dispatch and write port
// =============================================================================

module lzp_seq_issue
  import lzp_pkg::*;
  import lzp_seq_pkg::*;
#(
  parameter lzp_cfg_t Cfg   = LzpCfg,
  parameter type      req_t = lzp_dp_req_t,
  parameter type      rsp_t = lzp_dp_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,

  // program control
  input  logic        start_i,
  input  pc_t         entry_i,
  input  logic        stop_i,
  input  logic        draw_cancel_i,
  output logic        end_o,
  output lzp_status_e end_status_o,
  output logic        drained_o,
  output logic        key_used_o,
  output logic        quiet_o,

  // only the fields that branches and loop counts test are read
  /* verilator lint_off UNUSEDSIGNAL */
  input lzp_job_t   job_i,
  input lzp_curve_t curve_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // microcode
  output pc_t         rom_addr_o,
  input  lzp_uinstr_t rom_data_i,

  // scalar registers
  input  logic           swap_i,
  input  logic     [1:0] scalar_bit_i,
  output logic           scalar_step_o,
  output logic           scalar_load_o,
  output logic           scalar_load_sel_o,
  output operand_t       scalar_load_data_o,
  input  logic           scalar_valid_i,

  // register file
  output reg_addr_t rf_rd0_addr_o,
  output reg_addr_t rf_rd1_addr_o,
  input  operand_t  rf_rd0_data_i,
  input  operand_t  rf_rd1_data_i,
  input  logic      rf_rd0_secret_i,
  input  logic      rf_rd1_secret_i,
  output logic      rf_wr_en_o,
  output reg_addr_t rf_wr_addr_o,
  output operand_t  rf_wr_data_o,
  output logic      rf_wr_secret_o,

  // units
  output req_t                dp_req_o,
  output logic [NumUnits-1:0] dp_valid_o,
  input  logic [NumUnits-1:0] dp_ready_i,
  input  logic [NumUnits-1:0] dp_rsp_valid_i,
  output logic [NumUnits-1:0] dp_rsp_ready_o,
  input  rsp_t                dp_rsp_i      [NumUnits],

  input logic [LatencyWidth-1:0] lat_g2_mul_i,
  input logic [LatencyWidth-1:0] lat_g2_sqr_i,
  input logic [LatencyWidth-1:0] lat_gp_p_i,
  input logic [LatencyWidth-1:0] lat_gp_n_i,

  // long-integer unit
  input  logic          long_job_i,
  input  lzp_long_len_t long_len_i    [Cfg.LongContexts],
  output logic          bn_req_valid_o,
  input  logic          bn_req_ready_i,
  output lzp_bn_req_t   bn_req_o,
  input  logic          bn_rsp_valid_i,
  // responses come in order, so their operation is not read
  /* verilator lint_off UNUSEDSIGNAL */
  input  lzp_bn_rsp_t   bn_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic          bn_idle_i
);

  localparam int unsigned NumRegs = Cfg.NumRegs;
  // the DMA must be able to hold every read the memory port allows
  localparam int unsigned VarSlots = (Cfg.MaxReadsInFlight > VarDepth) ? Cfg.MaxReadsInFlight :
                                                                         VarDepth;
  localparam int unsigned VarCntWidth = $clog2(VarSlots + 1);
  localparam int unsigned PendingWidth = 6;
  localparam int unsigned UnitWidth = $clog2(NumUnits);
  localparam int unsigned LongSlots = 8;
  localparam int unsigned LongCntWidth = $clog2(LongSlots + 1);

  typedef logic [UnitWidth-1:0] unit_idx_t;

  // ===========================================================================
  // Fetch
  // ===========================================================================

  logic        running_q;
  pc_t         pc_q;
  pc_t         pc_d;
  lzp_uinstr_t ir;
  logic        r_valid;
  logic        r_adv;

  count_t      loop_cnt_q;
  count_t      loop_cnt_d;
  pc_t         loop_start_q;
  pc_t         loop_start_d;

  // An accumulating product and the multiply that consumes it are never split
  // by a stop, so a killed job leaves no open accumulator in lzp_gf2mul.
  logic        acc_open_q;
  logic        halt;

  assign halt       = stop_i && !acc_open_q;
  assign rom_addr_o = pc_q;
  assign ir         = rom_data_i;
  assign r_valid    = running_q && !halt;

  // ===========================================================================
  // Dispatch stage registers
  // ===========================================================================

  // the branch and loop fields of a dispatched instruction are not read again
  logic                             x_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  lzp_uinstr_t                      x_ir_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             x_swap_q;
  reg_addr_t                        x_ra_q;
  reg_addr_t                        x_rb_q;
  logic                             x_go;

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================

  logic          [     NumRegs-1:0] busy_q;
  lzp_res_t                         res_q           [ResDepth];
  logic          [ VarCntWidth-1:0] var_cnt_q       [NumUnits];
  logic          [    VarSlots-1:0] var_fl_q        [NumUnits];
  logic          [PendingWidth-1:0] flag_pend_q;
  logic          [   FlagWidth-1:0] flags_q;
  logic          [             1:0] scalar_pend_q;

  // long instructions
  logic          [LongCntWidth-1:0] long_cnt_q;
  logic          [   LongSlots-1:0] long_fl_q;
  logic                             long_push;
  logic                             long_ok;
  logic                             long_product;
  logic                             transfers_quiet;
  logic                             bn_quiet;
  lzp_long_len_t                    long_len;

  // write of the current cycle
  logic                             wr_fixed;
  logic                             wr_var;
  logic          [    NumUnits-1:0] var_grant;
  unit_idx_t                        var_unit;
  logic                             var_any;
  rsp_t                             var_rsp;
  // destination and enable of a fixed result come from its reservation
  /* verilator lint_off UNUSEDSIGNAL */
  rsp_t                             fixed_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Write port
  // ===========================================================================

  function automatic unit_idx_t fixed_unit(lzp_fixed_e f);
    case (f)
      FX_GF2MUL: fixed_unit = unit_idx_t'(U_GF2MUL);
      FX_GFPMUL: fixed_unit = unit_idx_t'(U_GFPMUL);
      default:   fixed_unit = unit_idx_t'(U_ALU);
    endcase
  endfunction

  assign fixed_rsp = dp_rsp_i[fixed_unit(res_q[0].unit)];
  assign wr_fixed  = res_q[0].port && res_q[0].wr;

  // variable-latency units take the port in cycles without a reservation
  always_comb begin
    var_grant = '0;
    var_unit  = unit_idx_t'(U_INV);
    var_any   = 1'b0;
    if (!res_q[0].port) begin
      for (int u = int'(U_CTAB); u >= int'(U_INV); u--) begin
        if (dp_rsp_valid_i[u]) begin
          var_unit = unit_idx_t'(u);
          var_any  = 1'b1;
        end
      end
    end
    if (var_any) begin
      var_grant[var_unit] = 1'b1;
    end
  end

  assign var_rsp        = dp_rsp_i[var_unit];
  assign wr_var         = var_any && var_rsp.wen;
  assign dp_rsp_ready_o = var_grant;

  always_comb begin
    rf_wr_en_o     = 1'b0;
    rf_wr_addr_o   = '0;
    rf_wr_data_o   = '0;
    rf_wr_secret_o = 1'b0;
    if (wr_fixed) begin
      rf_wr_en_o     = 1'b1;
      rf_wr_addr_o   = res_q[0].dst;
      rf_wr_data_o   = fixed_rsp.data;
      rf_wr_secret_o = fixed_rsp.secret;
    end else if (wr_var) begin
      rf_wr_en_o     = 1'b1;
      rf_wr_addr_o   = var_rsp.dst;
      rf_wr_data_o   = var_rsp.data;
      rf_wr_secret_o = var_rsp.secret;
    end
  end

  // ===========================================================================
  // Operand readiness
  // ===========================================================================

  // A register is ready for a dispatch in the next cycle when it has no
  // pending write, or when its write lands this cycle or the next, because
  // the register file forwards both.
  function automatic logic reg_ready(reg_addr_t r);
    logic ok;
    ok = !busy_q[r];
    if (res_q[0].port && res_q[0].wr && res_q[0].dst == r) ok = 1'b1;
    if (res_q[1].port && res_q[1].wr && res_q[1].dst == r) ok = 1'b1;
    if (wr_var && var_rsp.dst == r) ok = 1'b1;
    if (x_valid_q && x_ir_q.wr && x_ir_q.dst == r) ok = 1'b0;
    return ok;
  endfunction

  // A swap-selected source waits for both registers of its pair, so the
  // stall pattern never depends on the ladder bit.
  function automatic logic src_ready(reg_addr_t r, logic en, logic sw);
    logic ok;
    ok = 1'b1;
    if (en) begin
      ok = reg_ready({r[RegAddrWidth-1:1], 1'b0}) && reg_ready({r[RegAddrWidth-1:1], 1'b1});
      if (!sw) ok = reg_ready(r);
    end
    return ok;
  endfunction

  logic      r_swap;
  logic      r_uses_scalar;
  reg_addr_t r_ra;
  reg_addr_t r_rb;
  logic      flags_settled;
  logic      r_unit_ok;

  assign flags_settled = (flag_pend_q == '0) && !(x_valid_q && x_ir_q.fl) && (long_fl_q == '0);
  assign r_swap = ir.fsel ? flags_q[FlagZero] : swap_i;
  assign r_uses_scalar = ir.sbit
                      || (!ir.fsel && (ir.ra_sw || ir.rb_sw
                                       || (ir.unit == U_ALU && ir.op == AL_SEL)));
  assign r_ra = {ir.ra[RegAddrWidth-1:1], ir.ra[0] ^ (ir.ra_sw & r_swap)};
  assign r_rb = {ir.rb[RegAddrWidth-1:1], ir.rb[0] ^ (ir.rb_sw & r_swap)};

  always_comb begin
    r_unit_ok = src_ready(ir.ra, ir.ra_en, ir.ra_sw) && src_ready(ir.rb, ir.rb_en, ir.rb_sw) &&
        (!ir.wr || reg_ready(ir.dst)) && (!x_valid_q || x_go);
    if (ir.fsel && !flags_settled) r_unit_ok = 1'b0;
    if (r_uses_scalar && scalar_pend_q != '0) r_unit_ok = 1'b0;
    if (r_uses_scalar && x_valid_q && x_ir_q.cls == UC_SLOAD) r_unit_ok = 1'b0;
    if (long_job_i && ir.unit inside {U_DMA, U_RAND} && !bn_quiet) r_unit_ok = 1'b0;
  end

  // ===========================================================================
  // Branch conditions and loop counts
  // ===========================================================================

  logic   cond_true;
  logic   long_prime;
  count_t loop_count;

  assign long_prime = job_i.desc.flags[FlagPrime] && job_i.desc.opcode == OP_MODEXP;

  always_comb begin
    case (ir.cond)
      CdZero:     cond_true = flags_q[FlagZero];
      CdLess:     cond_true = flags_q[FlagLess];
      CdEqual:    cond_true = flags_q[FlagEqual];
      CdError:    cond_true = flags_q[FlagError];
      CdCofactor: cond_true = job_i.desc.flags[FlagCofactor] && job_i.desc.opcode == OP_ECDH;
      CdKeySlot:  cond_true = job_i.desc.flags[FlagKeyInSlot];
      CdH1:       cond_true = (curve_i.cofactor == 4'd1);
      CdBinary:   cond_true = (curve_i.field == FIELD_BINARY);
      CdMont:     cond_true = (curve_i.field == FIELD_MONT);
      CdPointMul: cond_true = (job_i.desc.opcode == OP_POINT_MUL);
      CdLoad:     cond_true = (job_i.desc.opcode == OP_CURVE_LOAD);
      CdValidate: cond_true = (job_i.desc.opcode == OP_VALIDATE);
      CdScalar0:  cond_true = scalar_bit_i[0];
      CdScalar1:  cond_true = scalar_bit_i[1];
      CdCoz:      cond_true = (curve_i.field == FIELD_PRIME) && (curve_i.ladder == LADDER_COZ);
      CdPrime:    cond_true = long_prime;
      CdModexp:   cond_true = (job_i.desc.opcode == OP_MODEXP);
      CdWide:     cond_true = 32'(long_len_i[0].mod_words) > LongMaxWords / 2;
      CdRange:    cond_true = flags_q[FlagZero] && flags_q[FlagLess] && flags_q[FlagEqual];
      CdBase:     cond_true = flags_q[FlagLess] && !(flags_q[FlagZero] && long_prime);
      default:    cond_true = 1'b1;
    endcase
  end

  always_comb begin
    case (ir.cond)
      LcLadder:    loop_count = count_t'(curve_i.ladder_len);
      LcM:         loop_count = count_t'(curve_i.m);
      LcM1:        loop_count = count_t'(curve_i.m) - 1'b1;
      LcPWords64:  loop_count = count_t'({curve_i.p_words, 6'd0});
      LcNWords64:  loop_count = count_t'({curve_i.n_words, 6'd0});
      LcCoz:       loop_count = count_t'(curve_i.ladder_len) - count_t'(CozTail);
      LcCozTail:   loop_count = count_t'(CozTail);
      LcLogH: begin
        case (curve_i.cofactor)
          4'd2:    loop_count = count_t'(1);
          4'd4:    loop_count = count_t'(2);
          4'd8:    loop_count = count_t'(3);
          default: loop_count = count_t'(0);
        endcase
      end
      LcRest:      loop_count = loop_cnt_q - 1'b1;
      LcWindows1:  loop_count = count_t'(long_len.windows) - 1'b1;
      LcExpBits1:  loop_count = count_t'(long_len.exp_bits) - 1'b1;
      LcDoublings: loop_count = count_t'(long_len.doublings);
      LcModWords:  loop_count = count_t'(long_len.mod_words);
      LcLeft:      loop_count = loop_cnt_q;
      LcImm:       loop_count = count_t'(ir.imm);
      default:     loop_count = count_t'(ir.imm);
    endcase
  end

  // ===========================================================================
  // Long instructions
  // ===========================================================================

  // Long instructions never pass a transfer or draw, in either direction, and
  // a product or context load is only issued to an idle unit. At a stop the
  // unit then holds at most one product, which bounds the drain, and a
  // context never changes under a product.
  assign long_len = long_len_i[ir.ctx[0]];
  assign long_product = ir.op inside {BN_LMUL, BN_LSQR, BN_LMULW, BN_LPMUL, BN_LMODLD};
  assign bn_quiet = (long_cnt_q == '0) && bn_idle_i;
  assign transfers_quiet = !x_valid_q && var_cnt_q[int'(U_DMA)] == '0
                        && var_cnt_q[int'(U_RAND)] == '0;
  assign long_ok = transfers_quiet && (!long_product || bn_quiet) && 32'(long_cnt_q) < LongSlots;
  assign bn_req_valid_o = r_valid && ir.cls == UC_LONG && long_ok;
  assign long_push = bn_req_valid_o && bn_req_ready_i;

  always_comb begin
    bn_req_o            = '0;
    bn_req_o.op         = lzp_bn_op_e'(ir.op);
    bn_req_o.ctx        = ir.ctx[0];
    bn_req_o.a          = ir.la;
    bn_req_o.b          = ir.lb;
    bn_req_o.d          = ir.ld;
    bn_req_o.words      = long_len.words;
    bn_req_o.long_words = long_len.mod_words;
    // The plain mode of the multiplier takes B of at most 32 words, as many
    // as its context holds, so a wider plain product is formed in halves.
    case (ir.csel)
      2'd1:    bn_req_o.words = long_len.words + 1'b1;
      2'd2: begin
        bn_req_o.words      = bn_len_t'(Cfg.BnRegionWords);
        bn_req_o.long_words = LongWordsWidth'(LongMaxWords / 2);
      end
      default: ;
    endcase
    bn_req_o.bit_mode = ir.lbit;
    case (ir.cond)
      LxModBits:   bn_req_o.index = long_len.mod_bits;
      LxModTop:    bn_req_o.index = long_len.mod_bits - 1'b1;
      LxExpBits:   bn_req_o.index = long_len.exp_bits;
      LxExpTop:    bn_req_o.index = long_len.exp_bits - 1'b1;
      LxWindowTop: bn_req_o.index = {long_len.windows - 1'b1, 2'b00};
      default:     bn_req_o.index = bn_bit_t'(ir.imm);
    endcase
  end

  // Every long instruction answers once, in order. The flag bits of the
  // outstanding ones queue as those of the variable-latency units do.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_cnt_q <= '0;
      long_fl_q  <= '0;
    end else if (start_i) begin
      long_cnt_q <= '0;
      long_fl_q  <= '0;
    end else begin
      logic [LongCntWidth-1:0] count;
      logic [   LongSlots-1:0] pending;
      count   = long_cnt_q;
      pending = long_fl_q;
      if (bn_rsp_valid_i && count != '0) begin
        count   = count - 1'b1;
        pending = pending >> 1;
      end
      if (long_push) begin
        pending[count[$clog2(LongSlots)-1:0]] = ir.fl;
        count = count + 1'b1;
      end
      long_cnt_q <= count;
      long_fl_q  <= pending;
    end
  end

  // ===========================================================================
  // Issue stage
  // ===========================================================================

  logic r_to_x;
  logic r_end;

  always_comb begin
    r_adv  = 1'b0;
    r_to_x = 1'b0;
    r_end  = 1'b0;
    if (r_valid) begin
      case (ir.cls)
        UC_UNIT, UC_SLOAD: begin
          r_adv  = r_unit_ok;
          r_to_x = r_unit_ok;
        end
        UC_JUMP: r_adv = flags_settled;
        UC_LOOP: r_adv = 1'b1;
        UC_LONG: r_adv = long_ok && bn_req_ready_i;
        UC_END: begin
          r_adv = !x_valid_q || x_go;
          r_end = r_adv;
        end
        default: r_adv = 1'b0;
      endcase
    end
  end

  always_comb begin
    pc_d         = pc_q;
    loop_cnt_d   = loop_cnt_q;
    loop_start_d = loop_start_q;
    if (start_i) begin
      pc_d = entry_i;
    end else if (r_adv) begin
      pc_d = pc_q + 1'b1;
      case (ir.cls)
        UC_JUMP: begin
          if (cond_true ^ ir.neg) pc_d = pc_t'(ir.imm);
        end
        UC_LOOP: begin
          loop_cnt_d   = loop_count;
          loop_start_d = pc_q + 1'b1;
          if (loop_count == '0) pc_d = pc_t'(ir.imm) + 1'b1;
        end
        default: begin
          if (ir.lend) begin
            loop_cnt_d = loop_cnt_q - 1'b1;
            if (loop_cnt_q > count_t'(1)) pc_d = loop_start_q;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      pc_q         <= '0;
      loop_cnt_q   <= '0;
      loop_start_q <= '0;
    end else begin
      pc_q         <= pc_d;
      loop_cnt_q   <= loop_cnt_d;
      loop_start_q <= loop_start_d;
      if (start_i) begin
        running_q <= 1'b1;
      end else if (halt || r_end) begin
        running_q <= 1'b0;
      end
    end
  end

  assign end_o         = r_end && !halt;
  assign end_status_o  = lzp_status_e'(ir.imm[StatusWidth-1:0]);
  assign scalar_step_o = r_adv && ir.sbit && ir.cls == UC_UNIT;

  // ===========================================================================
  // Dispatch stage
  // ===========================================================================

  logic                          x_fixed;
  logic                          x_port;
  logic       [LatencyWidth-1:0] x_lat;
  lzp_fixed_e                    x_fixed_unit;
  logic                          x_res_ok;
  logic                          x_var_ok;
  logic                          x_unit_valid;
  logic                          x_unit_ready;
  unit_idx_t                     x_unit;

  assign x_unit = unit_idx_t'(x_ir_q.unit);

  always_comb begin
    x_fixed      = 1'b0;
    x_fixed_unit = FX_ALU;
    x_lat        = LatencyWidth'(AluLatency);
    case (x_ir_q.unit)
      U_GF2MUL: begin
        x_fixed      = 1'b1;
        x_fixed_unit = FX_GF2MUL;
        x_lat        = (x_ir_q.op == G2_SQR || x_ir_q.op == G2_SQR2) ? lat_g2_sqr_i : lat_g2_mul_i;
      end
      U_GFPMUL: begin
        x_fixed      = 1'b1;
        x_fixed_unit = FX_GFPMUL;
        x_lat        = (x_ir_q.ctx == CTX_N) ? lat_gp_n_i : lat_gp_p_i;
      end
      U_ALU: begin
        x_fixed      = 1'b1;
        x_fixed_unit = FX_ALU;
        x_lat        = LatencyWidth'(AluLatency);
      end
      default: ;
    endcase
  end

  assign x_port       = x_ir_q.wr || x_ir_q.fl;
  assign x_res_ok     = !x_fixed || !x_port || !res_q[x_lat[$clog2(ResDepth)-1:0]].port;
  assign x_var_ok     = x_fixed || (var_cnt_q[x_unit] != VarCntWidth'(VarSlots));
  assign x_unit_valid = x_valid_q && x_ir_q.cls == UC_UNIT && x_res_ok && x_var_ok && !halt;
  assign x_unit_ready = dp_ready_i[x_unit];

  always_comb begin
    x_go = 1'b0;
    if (x_valid_q && !halt) begin
      x_go = (x_ir_q.cls == UC_SLOAD) || (x_unit_valid && x_unit_ready);
    end
  end

  always_comb begin
    dp_valid_o = '0;
    if (x_unit_valid) dp_valid_o[x_unit] = 1'b1;
  end

  always_comb begin
    dp_req_o          = '0;
    dp_req_o.op       = x_ir_q.op;
    dp_req_o.ctx      = x_ir_q.ctx;
    dp_req_o.dst      = x_ir_q.dst;
    dp_req_o.acc      = x_ir_q.acc;
    dp_req_o.csel     = x_ir_q.csel;
    dp_req_o.swap     = x_swap_q;
    dp_req_o.imm      = x_ir_q.imm;
    dp_req_o.a        = x_ir_q.xab ? (rf_rd0_data_i ^ rf_rd1_data_i) : rf_rd0_data_i;
    dp_req_o.b        = rf_rd1_data_i;
    dp_req_o.a_secret = rf_rd0_secret_i || (x_ir_q.xab && rf_rd1_secret_i);
    dp_req_o.b_secret = rf_rd1_secret_i;
  end

  assign scalar_load_o      = x_go && x_ir_q.cls == UC_SLOAD;
  assign scalar_load_sel_o  = x_ir_q.csel[0];
  assign scalar_load_data_o = rf_rd0_data_i;

  // a held instruction reads its operands again, with forwarding
  always_comb begin
    if (x_valid_q && !x_go) begin
      rf_rd0_addr_o = x_ra_q;
      rf_rd1_addr_o = x_rb_q;
    end else begin
      rf_rd0_addr_o = r_ra;
      rf_rd1_addr_o = r_rb;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q <= 1'b0;
      x_ir_q    <= '0;
      x_swap_q  <= 1'b0;
      x_ra_q    <= '0;
      x_rb_q    <= '0;
    end else if (halt || start_i) begin
      x_valid_q <= 1'b0;
    end else if (r_to_x) begin
      x_valid_q <= 1'b1;
      x_ir_q    <= ir;
      x_swap_q  <= r_swap;
      x_ra_q    <= r_ra;
      x_rb_q    <= r_rb;
    end else if (x_go) begin
      x_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Reservations, busy bits and flags
  // ===========================================================================

  logic fixed_go;
  logic var_go;
  logic fl_fixed;
  logic fl_var;
  logic fl_cancel;

  assign fixed_go = x_go && x_ir_q.cls == UC_UNIT && x_fixed;
  assign var_go   = x_go && x_ir_q.cls == UC_UNIT && !x_fixed;
  assign fl_fixed = res_q[0].port && res_q[0].fl;
  assign fl_var   = var_any && var_fl_q[var_unit][0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < ResDepth; k++) res_q[k] <= '0;
    end else begin
      for (int k = 0; k < ResDepth - 1; k++) res_q[k] <= res_q[k+1];
      res_q[ResDepth-1] <= '0;
      if (fixed_go) begin
        res_q[x_lat-1].inflight <= 1'b1;
        if (x_port) begin
          res_q[x_lat-1].port <= 1'b1;
          res_q[x_lat-1].wr   <= x_ir_q.wr;
          res_q[x_lat-1].fl   <= x_ir_q.fl;
          res_q[x_lat-1].unit <= x_fixed_unit;
          res_q[x_lat-1].dst  <= x_ir_q.dst;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      if (rf_wr_en_o) busy_q[rf_wr_addr_o] <= 1'b0;
      if (x_go && x_ir_q.cls == UC_UNIT && x_ir_q.wr) busy_q[x_ir_q.dst] <= 1'b1;
      if (start_i) busy_q <= '0;
    end
  end

  // Per-unit queues of flag-latch bits, responses return in order. A draw
  // cancelled by a stop leaves the entropy unit's queue without a response.
  logic [VarCntWidth-1:0] var_cnt_d [NumUnits];
  logic [VarSlots-1:0]    var_fl_d  [NumUnits];
  logic [NumUnits-1:0]    var_leave;

  always_comb begin
    var_leave = var_grant;
    if (draw_cancel_i) var_leave[int'(U_RAND)] = 1'b1;
  end

  assign fl_cancel = draw_cancel_i && var_fl_q[int'(U_RAND)][0];

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      var_cnt_d[u] = var_cnt_q[u];
      var_fl_d[u]  = var_fl_q[u];
      if (var_leave[u]) begin
        var_cnt_d[u] = var_cnt_d[u] - 1'b1;
        var_fl_d[u]  = var_fl_d[u] >> 1;
      end
      if (var_go && x_unit == unit_idx_t'(u)) begin
        var_fl_d[u][var_cnt_d[u][$clog2(VarSlots)-1:0]] = x_ir_q.fl;
        var_cnt_d[u] = var_cnt_d[u] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int u = 0; u < NumUnits; u++) begin
        var_cnt_q[u] <= '0;
        var_fl_q[u]  <= '0;
      end
    end else begin
      var_cnt_q <= var_cnt_d;
      var_fl_q  <= var_fl_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_pend_q <= '0;
      flags_q     <= '0;
    end else begin
      flag_pend_q <= flag_pend_q
                   + PendingWidth'(x_go && x_ir_q.cls == UC_UNIT && x_ir_q.fl)
                   - PendingWidth'(fl_fixed)
                   - PendingWidth'(fl_var)
                   - PendingWidth'(fl_cancel);
      if (fl_fixed) begin
        flags_q <= fixed_rsp.flags;
      end else if (fl_var) begin
        flags_q <= var_rsp.flags;
      end else if (bn_rsp_valid_i && long_fl_q[0] && long_cnt_q != '0) begin
        flags_q <= bn_rsp_i.flags;
      end
      if (start_i) flags_q <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_open_q <= 1'b0;
    end else if (x_go && x_ir_q.cls == UC_UNIT && x_ir_q.unit == U_GF2MUL
                 && x_ir_q.op inside {G2_MUL, G2_MULC, G2_MULCX}) begin
      acc_open_q <= x_ir_q.acc;
    end
  end

  // Blinding results are awaited before the first scalar step. A blinding
  // draw that times out returns no scalar, so the count restarts per job.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scalar_pend_q <= '0;
    end else if (start_i) begin
      scalar_pend_q <= '0;
    end else begin
      scalar_pend_q <= scalar_pend_q
                     + 2'(var_go && x_ir_q.unit == U_RAND && x_ir_q.op == RN_BLIND)
                     - 2'(scalar_valid_i && scalar_pend_q != '0);
    end
  end

  // ===========================================================================
  // Job-level outputs
  // ===========================================================================

  logic any_inflight;
  logic any_var;
  logic quiet_q;
  logic key_used_q;

  always_comb begin
    any_inflight = 1'b0;
    any_var      = 1'b0;
    for (int k = 0; k < ResDepth; k++) any_inflight |= res_q[k].inflight;
    for (int u = 0; u < NumUnits; u++) any_var |= (var_cnt_q[u] != '0);
  end

  assign drained_o = !x_valid_q && !any_inflight && !any_var;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q    <= 1'b0;
      key_used_q <= 1'b0;
    end else begin
      if (r_adv && ir.quiet) quiet_q <= 1'b1;
      if (x_go && x_ir_q.unit == U_DMA && x_ir_q.op inside {DM_STORE, DM_LSTORE}) quiet_q <= 1'b0;
      if (x_go && x_ir_q.unit == U_KEYS && x_ir_q.op == KS_READ) key_used_q <= 1'b1;
      if (start_i || halt || end_o) quiet_q <= 1'b0;
      if (start_i) key_used_q <= 1'b0;
    end
  end

  assign quiet_o    = quiet_q;
  assign key_used_o = key_used_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(dp_valid_o));
  a_fixed_rsp_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_q[0].port |-> dp_rsp_valid_i[fixed_unit(
      res_q[0].unit
  )]);
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      var_grant
  ) && !(res_q[0].port && var_grant != '0));
  a_no_write_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_fixed && wr_var));
  a_write_was_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rf_wr_en_o |-> busy_q[rf_wr_addr_o]);
  a_no_waw_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    x_go && x_ir_q.wr && x_ir_q.cls == UC_UNIT
    |-> !busy_q[x_ir_q.dst] || (rf_wr_en_o && rf_wr_addr_o == x_ir_q.dst));
  a_latency_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fixed_go |-> x_lat >= 2 && 32'(x_lat) < ResDepth);
  a_loop_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_adv && ir.cls != UC_JUMP && ir.cls != UC_LOOP && ir.lend |-> loop_cnt_q != '0);
  a_flag_pending_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(flag_pend_q) >= 32'(fl_fixed) + 32'(fl_var) + 32'(fl_cancel));
  a_cancel_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    draw_cancel_i |-> stop_i && var_cnt_q[int'(U_RAND)] != '0 && !var_grant[int'(U_RAND)]);
  a_cancel_acc_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) draw_cancel_i |-> !acc_open_q);
  a_var_queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    var_go |-> var_cnt_q[x_unit] < VarCntWidth'(VarSlots));
  a_no_stray_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) var_any |-> var_cnt_q[var_unit] != '0);
  a_acc_closed_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drained_o && !running_q |-> !acc_open_q);
  a_scalar_step_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scalar_step_o |-> scalar_pend_q == '0);
  a_long_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bn_rsp_valid_i && long_fl_q[0] && long_cnt_q != '0 |-> !fl_fixed && !fl_var);
  a_long_in_long_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bn_req_valid_o |-> long_job_i);
  a_coz_count_positive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid && ir.cls == UC_LOOP && ir.cond == LcCoz |-> 32'(curve_i.ladder_len) > CozTail);
`endif

endmodule
