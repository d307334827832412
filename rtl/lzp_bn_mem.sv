// =============================================================================
// lzp_bn_mem.sv : bnmem banks, tags and written bits
// =============================================================================

module lzp_bn_mem
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t    Cfg      = LzpCfg,
  parameter int unsigned NumPorts = 5
) (
  input logic clk_i,
  input logic rst_ni,

  // accesses per port and bank, the lower port wins
  input  logic [NumPorts-1:0][1:0]                      acc_valid_i,
  input  logic [NumPorts-1:0][1:0]                      acc_write_i,
  input  logic [NumPorts-1:0][1:0][BnBankAddrWidth-1:0] acc_addr_i,
  input  logic [NumPorts-1:0][1:0]                      acc_secret_i,
  input  logic [NumPorts-1:0][1:0][    BnWordWidth-1:0] acc_data_i,
  output logic [NumPorts-1:0][1:0]                      acc_grant_o,

  // read data of the bank's granted read in the cycle before
  output logic [1:0][BnWordWidth-1:0] rd_data_o,
  output logic [1:0]                  rd_secret_o,

  // scrub clears every tag and written bit
  input  logic                   clear_i,
  output logic [Cfg.BnWords-1:0] secret_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankWords = Cfg.BnWords / NumBanks;

  // ===========================================================================
  // Grants
  // ===========================================================================

  logic [NumBanks-1:0]                      bank_valid;
  logic [NumBanks-1:0]                      bank_write;
  logic [NumBanks-1:0][BnBankAddrWidth-1:0] bank_addr;
  logic [NumBanks-1:0]                      bank_secret;
  logic [NumBanks-1:0][    BnWordWidth-1:0] bank_data;

  always_comb begin
    acc_grant_o = '0;
    bank_valid  = '0;
    bank_write  = '0;
    bank_addr   = '0;
    bank_secret = '0;
    bank_data   = '0;
    for (int x = 0; x < NumBanks; x++) begin
      for (int p = NumPorts - 1; p >= 0; p--) begin
        if (acc_valid_i[p][x]) begin
          bank_valid[x]  = 1'b1;
          bank_write[x]  = acc_write_i[p][x];
          bank_addr[x]   = acc_addr_i[p][x];
          bank_secret[x] = acc_secret_i[p][x];
          bank_data[x]   = acc_data_i[p][x];
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (acc_valid_i[p][x]) begin
          acc_grant_o[p][x] = 1'b1;
          break;
        end
      end
    end
  end

  // ===========================================================================
  // Tags and written bits
  // ===========================================================================

  logic [Cfg.BnWords-1:0] secret_q;
  logic [Cfg.BnWords-1:0] written_q;
  logic [NumBanks-1:0]    read_written_q;
  logic [NumBanks-1:0]    read_secret_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      secret_q       <= '0;
      written_q      <= '0;
      read_written_q <= '0;
      read_secret_q  <= '0;
    end else begin
      for (int x = 0; x < NumBanks; x++) begin
        if (bank_valid[x] && bank_write[x]) begin
          secret_q[{x[0], bank_addr[x]}]  <= bank_secret[x];
          written_q[{x[0], bank_addr[x]}] <= 1'b1;
        end
        read_written_q[x] <= bank_valid[x] && !bank_write[x] && written_q[{x[0], bank_addr[x]}];
        read_secret_q[x]  <= bank_valid[x] && !bank_write[x] && secret_q[{x[0], bank_addr[x]}];
      end
      if (clear_i) begin
        secret_q  <= '0;
        written_q <= '0;
      end
    end
  end

  assign secret_o = secret_q;

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [NumBanks-1:0][BnWordWidth-1:0] ram_data;

  for (genvar x = 0; x < NumBanks; x++) begin : gen_bank
    lzp_ram_1rw #(
      .Depth(BankWords),
      .Width(BnWordWidth)
    ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (bank_valid[x] && !bank_write[x]),
      .wr_en_i  (bank_valid[x] && bank_write[x]),
      .addr_i   (bank_addr[x]),
      .wr_data_i(bank_data[x]),
      .rd_data_o(ram_data[x])
    );

    // a word never written since the scrub reads as zero
    assign rd_data_o[x]   = read_written_q[x] ? ram_data[x] : '0;
    assign rd_secret_o[x] = read_secret_q[x];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar x = 0; x < NumBanks; x++) begin : gen_assert
    a_one_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {
          acc_grant_o[4][x],
          acc_grant_o[3][x],
          acc_grant_o[2][x],
          acc_grant_o[1][x],
          acc_grant_o[0][x]
        }
    ));
    a_grant_asked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_valid[x] == |{acc_grant_o[4][x], acc_grant_o[3][x], acc_grant_o[2][x],
                         acc_grant_o[1][x], acc_grant_o[0][x]});
    a_ctrl_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(bank_valid[x]));
  end

  // a cleared word is public
  a_clear_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> (secret_q == '0));

  initial assert (NumPorts == 5);
`endif

endmodule
