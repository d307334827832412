// =============================================================================
// lzp_rf.sv : operand register file, 32 x 576, 2R1W
// =============================================================================

module lzp_rf
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t Cfg = LzpCfg
) (
  input logic clk_i,
  input logic rst_ni,

  // read ports, address in cycle t, data in cycle t+1
  input  reg_addr_t rd0_addr_i,
  input  reg_addr_t rd1_addr_i,
  output operand_t  rd0_data_o,
  output operand_t  rd1_data_o,
  output logic      rd0_secret_o,
  output logic      rd1_secret_o,

  // write port
  input logic      wr_en_i,
  input reg_addr_t wr_addr_i,
  input operand_t  wr_data_i,
  input logic      wr_secret_i,

  // scrub all entries to zero and clear tags
  input  logic scrub_req_i,
  output logic scrub_busy_o
);

  localparam int unsigned NumRegs = Cfg.NumRegs;
  localparam int unsigned ReadPorts = 2;

  // ===========================================================================
  // Scrub sequencer
  // ===========================================================================

  // The scrub runs from reset release, so the block starts from zeroed entries.
  logic      scrub_q;
  reg_addr_t scrub_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_q      <= 1'b1;
      scrub_addr_q <= '0;
    end else if (scrub_req_i) begin
      scrub_q      <= 1'b1;
      scrub_addr_q <= '0;
    end else if (scrub_q) begin
      scrub_q      <= (32'(scrub_addr_q) != NumRegs - 1);
      scrub_addr_q <= scrub_addr_q + 1'b1;
    end
  end

  assign scrub_busy_o = scrub_q;

  // ===========================================================================
  // Write port
  // ===========================================================================

  logic      write_en;
  reg_addr_t write_addr;
  operand_t  write_data;
  logic      write_secret;

  always_comb begin
    if (scrub_q) begin
      write_en     = 1'b1;
      write_addr   = scrub_addr_q;
      write_data   = '0;
      write_secret = 1'b0;
    end else begin
      write_en     = wr_en_i;
      write_addr   = wr_addr_i;
      write_data   = wr_data_i;
      write_secret = wr_secret_i;
    end
  end

  // last write, kept for the read that was launched in its cycle
  logic      last_en_q;
  reg_addr_t last_addr_q;
  operand_t  last_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_en_q <= 1'b0;
    end else begin
      last_en_q <= write_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_en) begin
      last_addr_q <= write_addr;
      last_data_q <= write_data;
    end
  end

  // ===========================================================================
  // Secret tags
  // ===========================================================================

  logic [NumRegs-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (write_en) begin
      tag_q[write_addr] <= write_secret;
    end
  end

  // ===========================================================================
  // Read ports
  // ===========================================================================

  reg_addr_t rd_addr  [ReadPorts];
  reg_addr_t rd_addr_q[ReadPorts];
  operand_t  ram_data [ReadPorts];
  operand_t  rd_data  [ReadPorts];
  logic      rd_secret[ReadPorts];

  assign rd_addr[0] = rd0_addr_i;
  assign rd_addr[1] = rd1_addr_i;

  for (genvar p = 0; p < ReadPorts; p++) begin : gen_port
    // one copy of the array per read port, written together
    lzp_ram_1r1w #(
      .Depth(NumRegs),
      .Width(OperandWidth)
    ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (1'b1),
      .rd_addr_i(rd_addr[p]),
      .rd_data_o(ram_data[p]),
      .wr_en_i  (write_en),
      .wr_addr_i(write_addr),
      .wr_data_i(write_data)
    );

    always_ff @(posedge clk_i) begin
      rd_addr_q[p] <= rd_addr[p];
    end

    // forwarding, data cycle first, then the launch cycle
    always_comb begin
      if (write_en && write_addr == rd_addr_q[p]) begin
        rd_data[p] = write_data;
      end else if (last_en_q && last_addr_q == rd_addr_q[p]) begin
        rd_data[p] = last_data_q;
      end else begin
        rd_data[p] = ram_data[p];
      end
    end

    // tags are flops, so the write of the launch cycle is already in them
    always_comb begin
      if (write_en && write_addr == rd_addr_q[p]) begin
        rd_secret[p] = write_secret;
      end else begin
        rd_secret[p] = tag_q[rd_addr_q[p]];
      end
    end
  end

  assign rd0_data_o   = rd_data[0];
  assign rd1_data_o   = rd_data[1];
  assign rd0_secret_o = rd_secret[0];
  assign rd1_secret_o = rd_secret[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_write_in_scrub :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_q |-> !wr_en_i);
  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      wr_en_i
  ) && (!wr_en_i || !$isunknown(
      wr_addr_i
  )));

  // The scrub length is counted down here, not written as a consecutive
  // repetition, because a repetition moves every assertion of the design to
  // the simulator's slow path.
  localparam int unsigned ScrubLeftWidth = $clog2(NumRegs);

  logic                      scrub_seen_q;
  logic [ScrubLeftWidth-1:0] scrub_left_q;

  always_ff @(posedge clk_i) begin
    scrub_seen_q <= scrub_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_left_q <= '0;
    end else if (scrub_q && !scrub_seen_q && !scrub_req_i) begin
      scrub_left_q <= ScrubLeftWidth'(NumRegs - 1);
    end else if (scrub_left_q != '0) begin
      scrub_left_q <= scrub_left_q - 1'b1;
    end
  end

  a_scrub_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_left_q != '0 |-> scrub_q);

  a_scrub_clears_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(scrub_q) |-> tag_q == '0);
`endif

endmodule
