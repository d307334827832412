// =============================================================================
// lzp_dma_pkg.sv : transfer shapes and byte order of lzp_dma
// =============================================================================

package lzp_dma_pkg;

  import lzp_pkg::*;

  // ===========================================================================
  // Sizes and AXI fields
  // ===========================================================================

  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned OperandBytes = OperandWidth / 8;
  localparam int unsigned MaxBeats = 6;
  localparam int unsigned BufferBytes = MaxBeats * BeatBytes;
  localparam int unsigned BufferWidth = BufferBytes * 8;
  localparam int unsigned BufferBeatWidth = $clog2(MaxBeats);
  localparam int unsigned LenWidth = 10;
  localparam int unsigned BeatWidth = 6;
  localparam int unsigned OffsetWidth = 4;
  localparam int unsigned PageBits = 12;
  localparam int unsigned LongBytes = 512;
  localparam int unsigned WordBytes = BnWordWidth / 8;
  localparam int unsigned WordIndexWidth = 4;

  localparam logic [AxiIdWidth-1:0] IdDesc = 4'd0;
  localparam logic [AxiIdWidth-1:0] IdLoad = 4'd1;
  localparam logic [AxiIdWidth-1:0] IdStore = 4'd2;
  localparam logic [AxiIdWidth-1:0] IdCpl = 4'd3;

  localparam logic [2:0] AxiSize16 = 3'd4;
  localparam logic [1:0] AxiIncr = 2'b01;
  localparam logic [3:0] AxiCache = 4'b0010;
  localparam logic [2:0] AxiProt = 3'b000;

  typedef logic [LenWidth-1:0] dma_len_t;
  typedef logic [BeatWidth-1:0] dma_beats_t;
  typedef logic [AxiAddrWidth-1:0] dma_addr_t;
  typedef logic [AxiDataWidth-1:0] dma_beat_t;
  typedef logic [BeatBytes-1:0] dma_strb_t;
  typedef logic [WordIndexWidth-1:0] dma_word_t;

  // One operand transfer, split in at most two bursts at a 4 KiB boundary.
  // A long transfer (bn) moves whole words of a bnmem region, and a long
  // load of key data (key) tags every word it writes.
  typedef struct packed {
    dma_addr_t  addr;
    dma_len_t   len;
    logic       big;
    dma_beats_t beats;
    dma_beats_t first_beats;
    logic       split;
    logic       bn;
    logic       key;
    bn_region_t region;
  } dma_cmd_t;

  // Placement of the 32-byte words of a long operand in its burst
  typedef struct packed {
    dma_word_t  top;
    logic [1:0] first;
    logic [3:0] shift;
    dma_beats_t total;
  } dma_frame_t;

  // ===========================================================================
  // Byte order
  // ===========================================================================

  // Reverses the first len bytes of value. Bytes at len and above become zero.
  function automatic operand_t swap_bytes(operand_t value, dma_len_t len);
    operand_t                reversed;
    logic     [LenWidth+2:0] shift;
    reversed = {<<8{value}};
    shift = {dma_len_t'(OperandBytes) - len, 3'b000};
    return reversed >> shift;
  endfunction

  function automatic operand_t keep_bytes(operand_t value, dma_len_t len);
    operand_t mask;
    for (int i = 0; i < OperandBytes; i++) begin
      mask[8*i+:8] = (dma_len_t'(i) < len) ? 8'hFF : 8'h00;
    end
    return value & mask;
  endfunction

  // ===========================================================================
  // Transfer shape
  // ===========================================================================

  // A zero length still moves one beat, with no strobe set on a store.
  function automatic dma_cmd_t shape(dma_addr_t addr, dma_len_t len, logic big);
    dma_cmd_t              cmd;
    logic     [LenWidth:0] span;
    dma_len_t              used;
    logic     [       8:0] page_beats;
    used = (len == '0) ? dma_len_t'(1) : len;
    span = {1'b0, used} + (LenWidth + 1)'(addr[OffsetWidth-1:0]) + (LenWidth + 1)'(BeatBytes - 1);
    page_beats = 9'd256 - {1'b0, addr[PageBits-1:OffsetWidth]};
    cmd.addr = addr;
    cmd.len = len;
    cmd.big = big;
    cmd.beats = dma_beats_t'(span >> OffsetWidth);
    cmd.split = 9'(cmd.beats) > page_beats;
    cmd.first_beats = cmd.split ? dma_beats_t'(page_beats) : cmd.beats;
    cmd.bn = 1'b0;
    cmd.key = 1'b0;
    cmd.region = '0;
    return cmd;
  endfunction

  function automatic dma_addr_t beat_base(logic [AxiAddrWidth-1:OffsetWidth] beat);
    return {beat, OffsetWidth'(0)};
  endfunction

  function automatic dma_addr_t next_page(logic [AxiAddrWidth-1:PageBits] page);
    return {page + 1'b1, PageBits'(0)};
  endfunction

  // ===========================================================================
  // Long operands
  // ===========================================================================

  // The m-th word of the burst ends in beat first + 2m and starts shift + 1
  // bytes into the last three beats up to that one. A big-endian operand puts
  // its short top word first and a little-endian one last, so only the
  // little-endian top word can end past the burst, in one of up to two zero
  // beats that bring the count to total.
  function automatic dma_frame_t frame(logic [OffsetWidth-1:0] offset, dma_len_t len, logic big);
    dma_frame_t       result;
    logic       [5:0] top_bytes;
    logic       [5:0] start;
    result.top = dma_word_t'((len - 1'b1) >> $clog2(WordBytes));
    top_bytes = big ? 6'(5'(len - 1'b1)) + 6'd1 : 6'(WordBytes);
    start = 6'(offset) + top_bytes - 6'd1;
    result.first = start[5:4];
    result.shift = start[3:0];
    result.total = dma_beats_t'(result.first) + dma_beats_t'({result.top, 1'b0}) + 1'b1;
    return result;
  endfunction

  // operand bytes of one beat of a long transfer
  function automatic dma_strb_t beat_strobes(logic [OffsetWidth-1:0] offset,
                                             logic [OffsetWidth-1:0] len, dma_beats_t beats,
                                             dma_beats_t beat);
    dma_strb_t                   result;
    logic      [OffsetWidth-1:0] last_byte;
    last_byte = offset + len - 1'b1;
    for (int i = 0; i < BeatBytes; i++) begin
      result[i] = (beat != '0 || OffsetWidth'(i) >= offset) &&
          (beat != beats - 1'b1 || OffsetWidth'(i) <= last_byte);
    end
    return result;
  endfunction

  function automatic dma_beat_t byte_mask(dma_strb_t strobes);
    dma_beat_t result;
    for (int i = 0; i < BeatBytes; i++) begin
      result[8*i+:8] = {8{strobes[i]}};
    end
    return result;
  endfunction

  function automatic bn_addr_t word_addr(bn_region_t region, logic big, dma_word_t index,
                                         dma_word_t top);
    dma_word_t word;
    word = big ? top - index : index;
    return {region, 3'b000} + bn_addr_t'(word);
  endfunction

endpackage
