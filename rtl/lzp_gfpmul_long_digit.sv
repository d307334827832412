// =============================================================================
// lzp_gfpmul_long_digit.sv : quotient digits of the long mode
// =============================================================================

module lzp_gfpmul_long_digit
  import lzp_pkg::*;
  import lzp_gfpmul_long_pkg::*;
#(
  parameter lzp_cfg_t Cfg   = LzpCfg,
  parameter type      row_t = lm_row_t
) (
  input logic clk_i,
  input logic rst_ni,

  // -m^-1 of a context from LM_CONTEXT, cleared by the scrub
  input logic                     ctx_write_i,
  input logic                     ctx_i,
  input logic [Cfg.WordWidth-1:0] n0inv_i,
  input logic                     scrub_clear_i,

  // row out of the shared multipliers and its word that resolves q
  input row_t                     update_row_i,
  input logic [Cfg.WordWidth-1:0] update_word_i,

  // quotient digit through the shared low-half multiplier
  output logic                     digit_valid_o,
  output logic [Cfg.WordWidth-1:0] digit_o,
  output logic [Cfg.WordWidth-1:0] digit_n0inv_o,
  input  logic [Cfg.WordWidth-1:0] digit_q_i,

  // latest q of each lane
  output logic [NumLanes-1:0][Cfg.WordWidth-1:0] q_next_o
);

  localparam int unsigned Word = Cfg.WordWidth;
  localparam int unsigned Contexts = Cfg.LongContexts;

  typedef logic [Word-1:0] word_t;

  // ===========================================================================
  // Context constants
  // ===========================================================================

  word_t ctx_n0inv_q[Contexts];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int x = 0; x < Contexts; x++) begin
        ctx_n0inv_q[x] <= '0;
      end
    end else if (scrub_clear_i) begin
      for (int x = 0; x < Contexts; x++) begin
        ctx_n0inv_q[x] <= '0;
      end
    end else if (ctx_write_i) begin
      ctx_n0inv_q[ctx_i] <= n0inv_i;
    end
  end

  // ===========================================================================
  // Quotient digit
  // ===========================================================================

  logic                    digit_valid_q;
  lane_id_t                digit_lane_q;
  word_t                   digit_q;
  word_t                   digit_n0inv_q;
  logic                    q_valid_q;
  lane_id_t                q_lane_q;
  word_t    [NumLanes-1:0] q_next_q;
  logic                    update_ctx;

  assign update_ctx = update_row_i.lane[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      digit_valid_q <= 1'b0;
      digit_lane_q  <= '0;
      q_valid_q     <= 1'b0;
      q_lane_q      <= '0;
    end else begin
      digit_valid_q <= update_row_i.valid && !update_row_i.low && update_row_i.chunk == '0;
      digit_lane_q  <= update_row_i.lane;
      q_valid_q     <= digit_valid_q;
      q_lane_q      <= digit_lane_q;
    end
  end

  always_ff @(posedge clk_i) begin
    digit_q       <= update_word_i;
    digit_n0inv_q <= ctx_n0inv_q[update_ctx];
    if (q_valid_q) begin
      q_next_q[q_lane_q] <= digit_q_i;
    end
  end

  assign digit_valid_o = digit_valid_q;
  assign digit_o       = digit_q;
  assign digit_n0inv_o = digit_n0inv_q;
  assign q_next_o      = q_next_q;

  // the other fields of the row are read by the accumulator and the lanes
  logic unused;

  assign unused = ^{update_row_i.reduce, update_row_i.fetch_a, update_row_i.window,
                    update_row_i.last};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The quotient wait puts the reduction rows of a lane between two of its
  // digits, so one lane never has digits in consecutive cycles.
  property digits_apart;
    @(posedge clk_i) disable iff (!rst_ni) digit_valid_q && q_valid_q |-> digit_lane_q != q_lane_q;
  endproperty

  assert property (digits_apart);
`endif

endmodule
