// =============================================================================
// lzp_host_regs.sv : register port, global registers and key window
// =============================================================================

module lzp_host_regs
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg        = LzpCfg,
  parameter type      axil_req_t = lzp_axil_req_t,
  parameter type      axil_rsp_t = lzp_axil_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,

  input  axil_req_t axil_req_i,
  output axil_rsp_t axil_rsp_o,
  output logic      irq_o,

  // ring register access
  output logic [ Cfg.NumRings-1:0] ring_wr_o,
  output logic [              5:0] ring_wr_offset_o,
  output logic [AxilDataWidth-1:0] ring_wr_data_o,
  output logic [              5:0] ring_rd_offset_o,
  input  logic [AxilDataWidth-1:0] ring_rd_data_i   [Cfg.NumRings],
  input  logic                     ring_wr_refused_i,

  // ring events and engine state
  input  logic [Cfg.NumRings-1:0] ring_cause_i,
  input  logic [Cfg.NumRings-1:0] ring_halt_i,
  input  logic [Cfg.NumRings-1:0] ring_reset_done_i,
  input  logic                    idle_i,
  output logic                    quiesce_o,
  output logic                    quiesce_set_o,
  output logic [Cfg.NumRings-1:0] curve_perm_o,
  output logic [            31:0] ent_timeout_o,

  // key window and zeroize
  output logic          hkey_valid_o,
  input  logic          hkey_ready_i,
  output slot_t         hkey_slot_o,
  output ring_t         hkey_ring_o,
  output lzp_key_meta_t hkey_meta_o,
  output operand_t      hkey_data_o,
  input  logic          hkey_done_i,
  input  logic          hkey_ok_i,
  output logic          zero_valid_o,
  output slot_t         zero_slot_o,

  // status
  input logic  [ Cfg.NumSlots-1:0] slot_valid_i,
  input logic  [ Cfg.NumSlots-1:0] slot_scrub_i,
  input ring_t                     slot_owner_i [Cfg.NumSlots],
  input logic                      scrub_done_i,
  input logic  [Cfg.NumCurves-1:0] curve_valid_i
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned NumRings = Cfg.NumRings;
  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam int unsigned RingBits = (NumRings > 1) ? $clog2(NumRings) : 1;
  localparam int unsigned MapRings = 16;
  localparam int unsigned MapSlots = 64;
  localparam int unsigned KeyWords = OperandWidth / AxilDataWidth;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [31:0] EntTimeoutReset = 32'h0010_0000;

  typedef logic [AxilDataWidth-1:0] word_t;
  typedef logic [RingBits-1:0] ring_sel_t;

  // The register map has room for 16 rings and 64 slots. A smaller build
  // reads zero for the ring blocks and slots it lacks and ignores writes to
  // them.
  localparam logic [MapRings-1:0] RingPresent = {MapRings{1'b1}} >> (MapRings - NumRings);
  localparam logic [MapSlots-1:0] SlotPresent = {MapSlots{1'b1}} >> (MapSlots - NumSlots);

  if (NumRings < 1 || NumRings > MapRings || NumSlots < 1 || NumSlots > MapSlots) begin : g_bad_size
    $error("lzp_host_regs: at most 16 rings and 64 slots fit the register map");
  end

  typedef enum logic [1:0] {
    KeyIdle,
    KeyRequest,
    KeyWait
  } key_state_e;

  // ===========================================================================
  // Register port handshakes
  // ===========================================================================

  // AW and W are taken independently and the write happens once both are in.
  // Ready is combinational on state so that the port accepts in the first
  // cycle after reset. It is gated with rst_ni to stay low during reset.
  logic                           b_valid_q;
  logic       [              1:0] b_resp_q;
  logic                           r_valid_q;
  word_t                          r_data_q;
  key_state_e                     key_state_q;
  logic                           aw_held_q;
  logic       [AxilAddrWidth-1:0] aw_addr_q;
  logic                           w_held_q;
  word_t                          w_data_q;
  logic                           write_open;
  logic                           aw_take;
  logic                           w_take;
  logic                           wr_fire;
  logic                           rd_fire;
  logic       [AxilAddrWidth-1:0] wr_addr;
  word_t                          wr_data;
  logic       [AxilAddrWidth-1:0] rd_addr;
  word_t                          rd_data;

  // Writes are whole words, so the strobes are not used.
  logic                           unused_axil;
  assign unused_axil = ^{axil_req_i.aw_prot, axil_req_i.ar_prot, axil_req_i.w_strb,
                         axil_req_i.aw_addr[1:0], axil_req_i.ar_addr[1:0]};

  assign write_open = rst_ni && !b_valid_q && (key_state_q == KeyIdle);
  assign aw_take = write_open && !aw_held_q && axil_req_i.aw_valid;
  assign w_take = write_open && !w_held_q && axil_req_i.w_valid;
  assign wr_fire = (aw_held_q || aw_take) && (w_held_q || w_take);
  assign rd_fire = rst_ni && !r_valid_q && axil_req_i.ar_valid;
  assign wr_addr = aw_held_q ? aw_addr_q : {axil_req_i.aw_addr[AxilAddrWidth-1:2], 2'b00};
  assign wr_data = w_held_q ? w_data_q : axil_req_i.w_data;
  assign rd_addr = {axil_req_i.ar_addr[AxilAddrWidth-1:2], 2'b00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
    end else if (wr_fire) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= {axil_req_i.aw_addr[AxilAddrWidth-1:2], 2'b00};
      end
      if (w_take) begin
        w_held_q <= 1'b1;
        w_data_q <= axil_req_i.w_data;
      end
    end
  end

  always_comb begin
    axil_rsp_o          = '0;
    axil_rsp_o.aw_ready = write_open && !aw_held_q;
    axil_rsp_o.w_ready  = write_open && !w_held_q;
    axil_rsp_o.b_valid  = b_valid_q;
    axil_rsp_o.b_resp   = b_resp_q;
    axil_rsp_o.ar_ready = rst_ni && !r_valid_q;
    axil_rsp_o.r_valid  = r_valid_q;
    axil_rsp_o.r_data   = r_data_q;
    axil_rsp_o.r_resp   = RespOkay;
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic       wr_ring_space;
  logic [3:0] wr_block;
  logic [5:0] wr_offset;
  logic       wr_key_data;
  logic [4:0] wr_key_word;
  logic       rd_ring_space;
  logic [3:0] rd_block;

  // 16 ring blocks of 0x40 bytes fill 0x400 to 0x7FF
  assign wr_ring_space = (wr_addr[11:10] == RegRingBase[11:10]);
  assign wr_block = wr_addr[9:6];
  assign wr_offset = wr_addr[5:0];
  assign wr_key_data   = (wr_addr >= RegKeyData) &&
                         (wr_addr < RegKeyData + AxilAddrWidth'(4 * KeyWords));
  assign wr_key_word = 5'((wr_addr - RegKeyData) >> 2);
  assign rd_ring_space = (rd_addr[11:10] == RegRingBase[11:10]);
  assign rd_block = rd_addr[9:6];

  assign ring_wr_o        = (wr_fire && wr_ring_space && RingPresent[wr_block]) ?
                            (NumRings'(1) << ring_sel_t'(wr_block)) : '0;
  assign ring_wr_offset_o = wr_offset;
  assign ring_wr_data_o = wr_data;
  assign ring_rd_offset_o = rd_addr[5:0];

  // ===========================================================================
  // Global registers
  // ===========================================================================

  logic                quiesce_q;
  logic [NumRings-1:0] irq_cause_q;
  logic [NumRings-1:0] irq_err_q;
  logic [NumRings-1:0] irq_enable_q;
  logic [NumRings-1:0] irq_err_en_q;
  logic [NumRings-1:0] curve_perm_q;
  logic [        31:0] ent_timeout_q;
  logic                wr_global;

  assign wr_global = wr_fire && !wr_ring_space;

  // A hardware event in the cycle of a W1C write wins, so no cause is lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiesce_q     <= 1'b0;
      irq_cause_q   <= '0;
      irq_err_q     <= '0;
      irq_enable_q  <= '0;
      irq_err_en_q  <= '0;
      curve_perm_q  <= NumRings'(1);
      ent_timeout_q <= EntTimeoutReset;
    end else begin
      irq_cause_q <= irq_cause_q & ~ring_reset_done_i &
                     ~((wr_global && wr_addr == RegIrqCause) ? wr_data[NumRings-1:0] : '0) |
                     ring_cause_i;
      irq_err_q   <= irq_err_q & ~ring_reset_done_i &
                     ~((wr_global && wr_addr == RegIrqErr) ? wr_data[NumRings-1:0] : '0) |
                     ring_halt_i;
      if (wr_global) begin
        unique case (wr_addr)
          RegCtrl:       quiesce_q <= wr_data[0];
          RegIrqEnable:  irq_enable_q <= wr_data[NumRings-1:0];
          RegIrqErrEn:   irq_err_en_q <= wr_data[NumRings-1:0];
          RegCurvePerm:  curve_perm_q <= wr_data[NumRings-1:0];
          RegEntTimeout: ent_timeout_q <= wr_data;
          default:       ;
        endcase
      end
    end
  end

  assign curve_perm_o  = curve_perm_q;
  assign ent_timeout_o = ent_timeout_q;
  assign quiesce_o     = quiesce_q;
  assign quiesce_set_o = wr_global && (wr_addr == RegCtrl) && wr_data[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_o <= 1'b0;
    end else begin
      irq_o <= |(irq_cause_q & irq_enable_q) || |(irq_err_q & irq_err_en_q);
    end
  end

  // zeroize command, of a slot that the build has
  logic zero_write;

  assign zero_write   = wr_global && (wr_addr == RegZeroize) && SlotPresent[wr_data[SlotWidth-1:0]];

  // The command goes out in the cycle of the write, as a ring reset does, so
  // the slot and the running job's lost flag change in the write's own edge.
  // The slot field is gated so that no other write data, key words included,
  // reaches the slot decoders.
  assign zero_valid_o = zero_write;
  assign zero_slot_o  = zero_write ? wr_data[SlotWidth-1:0] : '0;

  // ===========================================================================
  // Key window
  // ===========================================================================

  operand_t      key_data_q;
  logic          key_cmd;
  logic          key_target;
  logic          key_start;
  logic          key_refused_now;
  slot_t         key_slot_q;
  ring_t         key_ring_q;
  lzp_key_meta_t key_meta_q;
  lzp_key_meta_t key_meta;
  logic          key_finish;

  always_comb begin
    key_meta         = '0;
    key_meta.kind    = lzp_key_kind_e'(wr_data[KeyCmdKindLsb+:3]);
    key_meta.binding = wr_data[KeyCmdBindingLsb+:BindingWidth];
    key_meta.span    = wr_data[KeyCmdSpanLsb+:KeySpanWidth];
  end

  // A commit naming a slot or ring that the build lacks, or a kind of 5 to 7,
  // is refused at once.
  assign key_cmd = wr_global && (wr_addr == RegKeyCmd);
  assign key_target = SlotPresent[wr_data[SlotWidth-1:0]] && RingPresent[wr_data[8+:RingWidth]]
                    && (wr_data[KeyCmdKindLsb+:3] <= 3'(KIND_CONT));
  assign key_start = key_cmd && scrub_done_i && key_target;
  assign key_refused_now = key_cmd && !key_start;
  assign key_finish      = (key_state_q == KeyWait) && hkey_done_i ||
                           (key_state_q == KeyRequest) && hkey_ready_i && hkey_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_state_q <= KeyIdle;
      key_slot_q  <= '0;
      key_ring_q  <= '0;
      key_meta_q  <= '0;
      key_data_q  <= '0;
    end else begin
      unique case (key_state_q)
        KeyIdle: begin
          if (key_start) begin
            key_state_q <= KeyRequest;
            key_slot_q  <= wr_data[SlotWidth-1:0];
            key_ring_q  <= wr_data[8+:RingWidth];
            key_meta_q  <= key_meta;
          end
        end
        KeyRequest: begin
          if (hkey_ready_i) begin
            key_state_q <= hkey_done_i ? KeyIdle : KeyWait;
          end
        end
        default: begin
          if (hkey_done_i) begin
            key_state_q <= KeyIdle;
          end
        end
      endcase

      // staged words are wiped after every commit attempt
      if (key_refused_now || key_finish) begin
        key_data_q <= '0;
      end else if (wr_global && wr_key_data) begin
        key_data_q[wr_key_word*AxilDataWidth+:AxilDataWidth] <= wr_data;
      end
    end
  end

  assign hkey_valid_o = (key_state_q == KeyRequest);
  assign hkey_slot_o  = key_slot_q;
  assign hkey_ring_o  = key_ring_q;
  assign hkey_meta_o  = key_meta_q;
  assign hkey_data_o  = key_data_q;

  // write response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= RespOkay;
    end else begin
      if (b_valid_q && axil_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end
      if (wr_fire && !key_start) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= (key_refused_now || ring_wr_refused_i) ? RespSlvErr : RespOkay;
      end else if (key_finish) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= hkey_ok_i ? RespOkay : RespSlvErr;
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic  [MapSlots-1:0] slot_valid_map;
  logic  [MapSlots-1:0] slot_scrub_map;
  ring_t                slot_owner_map [MapSlots];

  assign slot_valid_map = MapSlots'(slot_valid_i);
  assign slot_scrub_map = MapSlots'(slot_scrub_i);

  for (genvar s = 0; s < MapSlots; s++) begin : g_owner_map
    if (s < NumSlots) begin : g_present
      assign slot_owner_map[s] = slot_owner_i[s];
    end else begin : g_absent
      assign slot_owner_map[s] = '0;
    end
  end

  always_comb begin
    rd_data = '0;
    if (rd_ring_space) begin
      if (RingPresent[rd_block]) begin
        rd_data = ring_rd_data_i[ring_sel_t'(rd_block)];
      end
    end else begin
      unique case (rd_addr)
        RegId:          rd_data = IdValue;
        RegVersion:     rd_data = VersionValue;
        RegCtrl:        rd_data = {31'b0, quiesce_q};
        RegStatus:      rd_data = {29'b0, quiesce_q && idle_i, scrub_done_i, idle_i};
        RegIrqCause:    rd_data = word_t'(irq_cause_q);
        RegIrqErr:      rd_data = word_t'(irq_err_q);
        RegIrqEnable:   rd_data = word_t'(irq_enable_q);
        RegIrqErrEn:    rd_data = word_t'(irq_err_en_q);
        RegCurvePerm:   rd_data = word_t'(curve_perm_q);
        RegEntTimeout:  rd_data = ent_timeout_q;
        RegCurveValid:  rd_data = word_t'(curve_valid_i);
        RegSlotValidLo: rd_data = slot_valid_map[31:0];
        RegSlotValidHi: rd_data = slot_valid_map[63:32];
        RegSlotScrubLo: rd_data = slot_scrub_map[31:0];
        RegSlotScrubHi: rd_data = slot_scrub_map[63:32];
        default: begin
          if (rd_addr >= RegSlotOwner && rd_addr < RegSlotOwner + 12'h020) begin
            for (int j = 0; j < 8; j++) begin
              rd_data[4*j+:4] = slot_owner_map[{rd_addr[4:2], 3'(j)}];
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
    end else begin
      if (r_valid_q && axil_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
      if (rd_fire) begin
        r_valid_q <= 1'b1;
        r_data_q  <= rd_data;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // A $stable of the metadata struct sends every assertion of the top level
  // to the simulator's slow general engine, so the held check reads a copy
  // of its bits.
  logic [$bits(lzp_key_meta_t)-1:0] key_meta_bits;

  assign key_meta_bits = hkey_meta_o;

  b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axil_rsp_o.b_valid && !axil_req_i.b_ready |=> axil_rsp_o.b_valid && $stable(
      axil_rsp_o.b_resp
  ));
  r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axil_rsp_o.r_valid && !axil_req_i.r_ready |=> axil_rsp_o.r_valid && $stable(
      axil_rsp_o.r_data
  ));
  one_write_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire |-> !b_valid_q);
  key_commit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hkey_valid_o && !hkey_ready_i |=> hkey_valid_o && $stable(
      hkey_slot_o
  ) && $stable(
      hkey_ring_o
  ));
  key_meta_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hkey_valid_o && !hkey_ready_i |=> $stable(
      key_meta_bits
  ));
  no_write_in_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_state_q != KeyIdle |-> !aw_take && !w_take && !wr_fire);
  zero_in_write_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    zero_valid_o |-> wr_fire && wr_addr == RegZeroize);
  key_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_state_q != KeyIdle |=> $stable(
      hkey_data_o
  ) || key_state_q == KeyIdle);
`endif

endmodule
