// =============================================================================
// lzp_gfpmul_long_pkg.sv : lane and row types of the long mode
// =============================================================================

package lzp_gfpmul_long_pkg;

  import lzp_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned ChunkWords = LongChunkWidth / WordWidth;
  localparam int unsigned HalfWords = LongMaxWords / 2;
  localparam int unsigned NumLanes = 4;
  localparam int unsigned LaneWidth = 2;
  localparam int unsigned CountWidth = 5;
  localparam int unsigned WindowWidth = LongWordsWidth;
  localparam int unsigned StepWidth = 5;
  localparam int unsigned WaitWidth = 3;

  typedef logic [LaneWidth-1:0] lane_id_t;

  // ===========================================================================
  // Lanes and rows
  // ===========================================================================

  // product held in one lane (context, bank)
  typedef struct packed {
    logic                      busy;
    logic                      plain;
    logic [LongIdWidth-1:0]    id;
    logic                      secret;
    logic [LongWordsWidth-1:0] words;
    logic [CountWidth-1:0]     chunks;
    logic [WindowWidth-1:0]    windows;
    logic [WindowWidth-1:0]    window;
    logic [StepWidth-1:0]      step;
    logic [WaitWidth-1:0]      quotient_wait;
    logic                      issued;
    logic                      summed;
    logic                      queued;
    logic [CountWidth-1:0]     sign_ready;
  } lm_lane_t;

  // one row on its way from the fetch to the accumulator
  typedef struct packed {
    logic                   valid;
    lane_id_t               lane;
    logic                   reduce;
    logic                   low;
    logic [CountWidth-1:0]  chunk;
    logic                   fetch_a;
    logic [WindowWidth-1:0] window;
    logic                   last;
  } lm_row_t;

  // words of chunk at and above the length read as zero
  function automatic logic [LongChunkWidth-1:0] keep_words(logic [LongChunkWidth-1:0] value,
                                                           logic [CountWidth-1:0] chunk,
                                                           logic [LongWordsWidth-1:0] words);
    logic [LongChunkWidth-1:0] kept;
    for (int k = 0; k < ChunkWords; k++) begin
      kept[k*WordWidth+:WordWidth] = ((32'(chunk) * ChunkWords + k) < 32'(words))
                                   ? value[k*WordWidth+:WordWidth] : '0;
    end
    return kept;
  endfunction

endpackage
