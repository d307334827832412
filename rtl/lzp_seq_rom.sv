// =============================================================================
// lzp_seq_rom.sv : microcode programs and entry table
// =============================================================================

module lzp_seq_rom
  import lzp_pkg::*;
  import lzp_seq_pkg::*;
  import lzp_seq_rom_pkg::*;
(
  input  pc_t         addr_i,
  output lzp_uinstr_t data_o,

  input  lzp_opcode_e opcode_i,
  input  lzp_field_e  field_i,
  output pc_t         entry_o,
  output logic        entry_valid_o
);

  // ===========================================================================
  // Entry table
  // ===========================================================================

  always_comb begin
    entry_o       = ClEntry;
    entry_valid_o = 1'b0;
    case (opcode_i)
      OP_CURVE_LOAD: begin
        entry_o       = ClEntry;
        entry_valid_o = 1'b1;
      end
      OP_ECDH, OP_POINT_MUL, OP_VALIDATE: begin
        entry_o       = (field_i == FIELD_BINARY) ? PmEntry : PpEntry;
        entry_valid_o = (field_i != FIELD_MONT);
      end
      OP_SIGN: begin
        entry_o       = (field_i == FIELD_BINARY) ? SgEntry : SpEntry;
        entry_valid_o = (field_i != FIELD_MONT);
      end
      OP_VERIFY: begin
        entry_o       = VfEntry;
        entry_valid_o = (field_i != FIELD_MONT);
      end
      OP_X25519: begin
        entry_o       = XgEntry;
        entry_valid_o = (field_i == FIELD_MONT);
      end
      OP_KEYGEN: begin
        entry_o       = (field_i == FIELD_BINARY) ? KgEntry : PkEntry;
        entry_valid_o = (field_i != FIELD_MONT);
      end
      OP_MODEXP_PUB, OP_MODEXP: begin
        entry_o       = LgEntry;
        entry_valid_o = 1'b1;
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Program groups
  // ===========================================================================

  localparam int unsigned NumGroups = 8;

  lzp_uinstr_t                 group_data[NumGroups];
  logic        [NumGroups-1:0] group_hit;

  lzp_seq_rom_curve u_curve (
    .addr_i(addr_i),
    .data_o(group_data[0]),
    .hit_o (group_hit[0])
  );

  lzp_seq_rom_shared u_shared (
    .addr_i(addr_i),
    .data_o(group_data[1]),
    .hit_o (group_hit[1])
  );

  lzp_seq_rom_binary u_binary (
    .addr_i(addr_i),
    .data_o(group_data[2]),
    .hit_o (group_hit[2])
  );

  lzp_seq_rom_prime u_prime (
    .addr_i(addr_i),
    .data_o(group_data[3]),
    .hit_o (group_hit[3])
  );

  lzp_seq_rom_sign u_sign (
    .addr_i(addr_i),
    .data_o(group_data[4]),
    .hit_o (group_hit[4])
  );

  lzp_seq_rom_verify u_verify (
    .addr_i(addr_i),
    .data_o(group_data[5]),
    .hit_o (group_hit[5])
  );

  lzp_seq_rom_mont u_mont (
    .addr_i(addr_i),
    .data_o(group_data[6]),
    .hit_o (group_hit[6])
  );

  lzp_seq_rom_long u_long (
    .addr_i(addr_i),
    .data_o(group_data[7]),
    .hit_o (group_hit[7])
  );

  // groups hold disjoint addresses and drive zero elsewhere
  always_comb begin
    data_o = '0;
    for (int g = 0; g < NumGroups; g++) begin
      data_o |= group_data[g];
    end
    if (group_hit == '0) data_o = fin(ST_BAD_OPCODE);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  always_comb begin
    assert ($onehot0(group_hit))
    else $error("microcode address %0d in more than one group", addr_i);
  end
`endif

endmodule
