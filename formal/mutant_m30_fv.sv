// =============================================================================
// mutant_m30_fv.sv : Montgomery multiplier lane number stays in range
// =============================================================================

module mutant_m30_fv
  import lzp_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  lzp_curve_t  curve_i,
  input  logic        req_valid_i,
  input  lzp_dp_req_t req_i
);

  localparam int unsigned NumLanes = 5;

  logic                    req_ready;
  logic                    rsp_valid;
  lzp_dp_rsp_t             rsp;
  logic [LatencyWidth-1:0] lat_p;
  logic [LatencyWidth-1:0] lat_n;

  lzp_gfpmul #(
    .Cfg (LzpCfg)
  ) u_mul (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .curve_i     (curve_i),
    .req_valid_i (req_valid_i),
    .req_ready_o (req_ready),
    .req_i       (req_i),
    .rsp_valid_o (rsp_valid),
    .rsp_o       (rsp),
    .lat_p_o     (lat_p),
    .lat_n_o     (lat_n),
    .long_req_valid_i (1'b0),
    .long_req_ready_o (),
    .long_req_i       ('0),
    .long_rsp_valid_o (),
    .long_rsp_o       (),
    .long_scrub_i     (1'b0),
    .long_scrub_busy_o()
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // update_ctx takes its default only for a lane number of 5 to 7, which
  // needs two lanes to issue a row in one cycle.
  always_comb begin
    assume (rst_ni == started_q);
    if (started_q && rst_ni) begin
      assert ((u_mul.row_valid & (u_mul.row_valid - 1'b1)) == '0);
      assert (32'(u_mul.update.lane) < NumLanes);
    end
  end

endmodule
