// =============================================================================
// lzp_seq_length.sv : length registers of the long contexts
// =============================================================================

module lzp_seq_length
  import lzp_pkg::*;
  import lzp_seq_pkg::*;
#(
  parameter lzp_cfg_t Cfg = LzpCfg
) (
  input logic clk_i,
  input logic rst_ni,

  input logic      load_i,
  // only the opcode, PRIME and the length fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  input lzp_desc_t desc_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output lzp_long_len_t len_o[Cfg.LongContexts]
);

  localparam int unsigned FieldWidth = 16;
  localparam int unsigned BlindBits = 64;

  typedef logic [FieldWidth:0] field_t;

  field_t        mod_bits;
  field_t        exp_bits;
  field_t        mod_words;
  field_t        words;
  field_t        window_bits;
  field_t        windows;
  field_t        doublings;
  logic          blinded;
  lzp_long_len_t len_d;

  // ===========================================================================
  // Lengths from the descriptor
  // ===========================================================================

  // The admission check refuses every length that the narrow registers would
  // cut, so the values are only held for jobs that pass it.
  always_comb begin
    mod_bits        = field_t'(desc_i.reserved[DescModBitsLsb+:FieldWidth]);
    exp_bits        = field_t'(desc_i.reserved[DescExpBitsLsb+:FieldWidth]);
    blinded         = desc_i.opcode == OP_MODEXP && desc_i.flags[FlagPrime];
    mod_words       = (mod_bits + field_t'(63)) >> 6;
    words           = (mod_words + field_t'(3)) >> 2;
    window_bits     = blinded ? mod_bits + field_t'(BlindBits) : exp_bits;
    windows         = (window_bits + field_t'(3)) >> 2;
    doublings       = (mod_words << 6) - mod_bits + field_t'(1);

    len_d.mod_bits  = bn_bit_t'(mod_bits);
    len_d.mod_words = LongWordsWidth'(mod_words);
    len_d.words     = bn_len_t'(words);
    len_d.exp_bits  = bn_bit_t'(exp_bits);
    len_d.windows   = WindowCountWidth'(windows);
    len_d.doublings = DoublingWidth'(doublings);
  end

  logic unused;
  assign unused = ^{words[FieldWidth:BnLenWidth], windows[FieldWidth:WindowCountWidth],
                    doublings[FieldWidth:DoublingWidth]};

  // ===========================================================================
  // Registers
  // ===========================================================================

  // The first stage loads every context with the descriptor's lengths.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Cfg.LongContexts; c++) len_o[c] <= '0;
    end else if (load_i) begin
      for (int c = 0; c < Cfg.LongContexts; c++) len_o[c] <= len_d;
    end
  end

endmodule
