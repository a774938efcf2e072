// ============================================================================
// ttc_arb_vrf.sv
// Bank arbiter and register file, for layout
// ============================================================================

module ttc_arb_vrf
  import ttc_pkg::*;
#(
  parameter  ttc_cfg_t    Cfg      = ttc_pkg::TtcCfg,
  localparam int unsigned NumRead  = (Cfg.NumVcu + Cfg.NumScu) * NumSrc,
  localparam int unsigned NumWrite = NumWrSources,
  localparam int unsigned NumBanks = Cfg.NumBanks,
  localparam int unsigned NumQuads = Cfg.NumQuads
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,

  // Collector reads
  input  logic         [NumRead-1:0]              rreq_valid_i,
  input  ttc_rreq_t    [NumRead-1:0]              rreq_i,
  output quad_mask_t   [NumRead-1:0]              rgnt_o,
  output vec_t         [NumRead-1:0]              rdata_o,

  // Writes and expansion reads
  input  logic         [NumWrite-1:0]             wreq_valid_i,
  input  ttc_wreq_t    [NumWrite-1:0]             wreq_i,
  output quad_mask_t   [NumWrite-1:0]             wgnt_o,
  output quad_data_t   [NumBanks-1:0][NumQuads-1:0] sub_rdata_o,

  // Activity
  output ttc_act_ev_t                             act_o
);

  // The arbiter drives the subarrays the same way as in ttc_top
  ttc_sub_cmd_t [NumBanks-1:0][NumQuads-1:0] sub_cmd;

  ttc_bank_arb #(
    .Cfg(Cfg)
  ) u_bank_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rreq_valid_i (rreq_valid_i),
    .rreq_i       (rreq_i),
    .rgnt_o       (rgnt_o),
    .wreq_valid_i (wreq_valid_i),
    .wreq_i       (wreq_i),
    .wgnt_o       (wgnt_o),
    .sub_cmd_o    (sub_cmd),
    .act_o        (act_o)
  );

  ttc_vrf #(
    .Cfg(Cfg)
  ) u_vrf (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sub_cmd_i    (sub_cmd),
    .sub_rdata_o  (sub_rdata_o),
    .xbar_rreq_i  (rreq_i),
    .xbar_rdata_o (rdata_o)
  );

endmodule
