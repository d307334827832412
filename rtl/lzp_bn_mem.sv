// =============================================================================
// lzp_bn_mem.sv : bnmem banks, tags and written bits
// =============================================================================

module lzp_bn_mem
  import lzp_pkg::*;
#(
  parameter lzp_cfg_t    Cfg      = LzpCfg,
  parameter int unsigned NumPorts = 5,
  parameter int unsigned NumSpans = 3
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
  input logic clear_i,

  // clears the tag of one word
  input logic     release_valid_i,
  input bn_addr_t release_addr_i,

  // OR of the tags of words addr to addr + words - 1, in the same cycle
  input  bn_addr_t [NumSpans-1:0] span_addr_i,
  input  bn_len_t  [NumSpans-1:0] span_words_i,
  output logic     [NumSpans-1:0] span_secret_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankWords = Cfg.BnWords / NumBanks;
  localparam int unsigned RegionWords = Cfg.BnRegionWords;
  localparam int unsigned NumRegions = Cfg.BnWords / RegionWords;
  localparam int unsigned RegionShift = $clog2(RegionWords);
  localparam int unsigned RegionIdWidth = BnAddrWidth - RegionShift;
  localparam int unsigned EndWidth = BnAddrWidth + 1;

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
      if (release_valid_i) begin
        secret_q[release_addr_i] <= 1'b0;
      end
      if (clear_i) begin
        secret_q  <= '0;
        written_q <= '0;
      end
    end
  end

  // ===========================================================================
  // Span lookups
  // ===========================================================================

  // A span of up to 31 words covers a partial first region, whole regions and
  // a partial last one. Whole regions are read from an OR per region, so only
  // the two edge regions need a word select.
  logic [NumRegions-1:0][RegionWords-1:0] tag_groups;
  logic [NumRegions-1:0]                  region_secret;

  assign tag_groups = secret_q;

  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      region_secret[r] = |tag_groups[r];
    end
  end

  for (genvar k = 0; k < NumSpans; k++) begin : gen_span
    logic [RegionIdWidth-1:0] first;
    logic [     EndWidth-1:0] stop;
    logic [  RegionIdWidth:0] stop_region_high;
    logic [RegionIdWidth-1:0] stop_region;
    logic                     stop_inside;
    logic [   NumRegions-1:0] middle;
    logic [  RegionWords-1:0] first_mask;
    logic [  RegionWords-1:0] stop_mask;

    always_comb begin
      first            = span_addr_i[k][BnAddrWidth-1:RegionShift];
      stop             = EndWidth'(span_addr_i[k]) + EndWidth'(span_words_i[k]);
      stop_region      = stop[BnAddrWidth-1:RegionShift];
      stop_region_high = {stop[BnAddrWidth], stop_region};
      stop_inside      = !stop[BnAddrWidth] && stop_region != first;
      for (int r = 0; r < NumRegions; r++) begin
        middle[r] = (RegionIdWidth + 1)'(r) > {1'b0, first}
                 && (RegionIdWidth + 1)'(r) < stop_region_high;
      end
      for (int j = 0; j < RegionWords; j++) begin
        first_mask[j] = j >= int'(span_addr_i[k][RegionShift-1:0])
                     && (stop_region_high != {1'b0, first} || j < int'(stop[RegionShift-1:0]));
        stop_mask[j] = j < int'(stop[RegionShift-1:0]);
      end
      span_secret_o[k] = |(region_secret & middle) || |(tag_groups[first] & first_mask)
                      || (stop_inside && |(tag_groups[stop_region] & stop_mask));
    end
  end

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
  // a released word is not written in the same cycle
  a_release_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_valid_i |-> !(bank_valid[release_addr_i[BnAddrWidth-1]] &&
      bank_write[release_addr_i[BnAddrWidth-1]] &&
      bank_addr[release_addr_i[BnAddrWidth-1]] == release_addr_i[BnBankAddrWidth-1:0]));
  a_clear_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> (secret_q == '0));

  initial assert (NumPorts == 5);
`endif

endmodule
