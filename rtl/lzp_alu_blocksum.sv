// =============================================================================
// lzp_alu_blocksum.sv : block sums of a split wide adder
// =============================================================================

module lzp_alu_blocksum #(
  parameter  int unsigned Width      = 640,
  parameter  int unsigned BlockWidth = 64,
  localparam int unsigned NumBlocks  = Width / BlockWidth
) (
  input  logic [    Width-1:0] x_i,
  input  logic [    Width-1:0] y_i,
  output logic [    Width-1:0] sum_o,
  output logic [NumBlocks-1:0] generate_o,
  output logic [NumBlocks-1:0] propagate_o,
  output logic [NumBlocks-1:0] zero_o
);

  // Each block adds with a carry-in of zero. The block carries are resolved
  // in the next pipeline stage by lzp_alu_blockcarry.
  for (genvar j = 0; j < NumBlocks; j++) begin : g_block
    logic [BlockWidth-1:0] x_block;
    logic [BlockWidth-1:0] y_block;
    logic [BlockWidth-1:0] sum_block;
    logic                  carry;

    assign x_block = x_i[j*BlockWidth+:BlockWidth];
    assign y_block = y_i[j*BlockWidth+:BlockWidth];
    assign {carry, sum_block} = {1'b0, x_block} + {1'b0, y_block};

    assign sum_o[j*BlockWidth+:BlockWidth] = sum_block;
    assign generate_o[j] = carry;
    assign propagate_o[j] = &(x_block ^ y_block);
    assign zero_o[j] = ~|sum_block;
  end

endmodule
