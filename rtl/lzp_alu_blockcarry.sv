// =============================================================================
// lzp_alu_blockcarry.sv : carry resolution of a split wide adder
// =============================================================================

module lzp_alu_blockcarry #(
  parameter  int unsigned Width      = 640,
  parameter  int unsigned BlockWidth = 64,
  localparam int unsigned NumBlocks  = Width / BlockWidth
) (
  input  logic [    Width-1:0] sum_i,
  input  logic [NumBlocks-1:0] generate_i,
  input  logic [NumBlocks-1:0] propagate_i,
  input  logic [NumBlocks-1:0] zero_i,
  input  logic                 carry_i,
  output logic [    Width-1:0] sum_o,
  output logic [NumBlocks-1:0] zero_o,
  output logic                 carry_o
);

  logic [NumBlocks:0] carry;

  assign carry[0] = carry_i;
  assign carry_o  = carry[NumBlocks];

  // block carries
  for (genvar j = 0; j < NumBlocks; j++) begin : g_carry
    assign carry[j+1] = generate_i[j] | (propagate_i[j] & carry[j]);
  end

  // increment each block by its carry-in
  for (genvar j = 0; j < NumBlocks; j++) begin : g_block
    assign sum_o[j*BlockWidth+:BlockWidth] = sum_i[j*BlockWidth+:BlockWidth] + BlockWidth'(carry[j]);
    assign zero_o[j] = carry[j] ? propagate_i[j] : zero_i[j];
  end

endmodule
