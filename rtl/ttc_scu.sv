// ============================================================================
// ttc_scu.sv
// Scalar collector unit
// ============================================================================

module ttc_scu
  import ttc_pkg::*;
#(
  parameter ttc_cfg_t Cfg = ttc_pkg::TtcCfg
) (
  input  logic                       clk_i,
  // The assertions sample the reset in their disable condition.
  // verilator lint_off SYNCASYNCNET
  input  logic                       rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Allocation
  input  logic                       alloc_i,
  // The immediate slot and destination flag are decoded in ttc_collect.
  // verilator lint_off UNUSEDSIGNAL
  input  ttc_issue_t                 issue_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic         [NumSrc-1:0]  imm_slot_i,

  // Register file reads
  output logic         [NumSrc-1:0]  rreq_valid_o,
  output ttc_rreq_t    [NumSrc-1:0]  rreq_o,
  input  quad_mask_t   [NumSrc-1:0]  rgnt_i,
  input  vec_t         [NumSrc-1:0]  rdata_i,

  // Read release
  output logic                       release_wait_o,
  output ttc_release_t               release_o,
  input  logic                       release_take_i,

  // Dispatch
  input  logic                       ftz_i,
  output logic                       valid_o,
  output logic                       complete_o,
  output warp_t                      warp_o,
  output ttc_sreq_t                  sreq_o,
  input  logic                       go_i
);

  // verilog_format: off
  localparam int unsigned NumQuads  = Cfg.NumQuads;
  localparam int unsigned NumLanes  = Cfg.NumLanes;
  localparam int unsigned QuadLanes = Cfg.NumLanes / Cfg.NumQuads;
  localparam quad_mask_t  QuadZero  = quad_mask_t'(1);

  typedef logic [QuadLanes-1:0] quad_lanes_t;
  // verilog_format: on

  // ==========================================================================
  // Instruction
  // ==========================================================================

  logic                            valid_q;
  logic                            released_q;
  logic [NumSrc-1:0]               src_reg_q;
  logic [NumSrc-1:0]               src_u_q;
  warp_t                           warp_q;
  logic [OpWidth-1:0]              op_q;
  ttc_rm_e                         rm_q;
  reg_t                            dst_q;
  lane_mask_t                      mask_q;
  logic [NumSrc-1:0][RegWidth-1:0] src_q;

  // A collector that dispatches can take a new instruction in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      released_q <= 1'b0;
      src_reg_q  <= '0;
      src_u_q    <= '0;
    end else if (alloc_i) begin
      valid_q    <= 1'b1;
      released_q <= 1'b0;
      src_reg_q  <= issue_i.src_reg;
      src_u_q    <= issue_i.src_u & issue_i.src_reg;
    end else begin
      if (go_i) begin
        valid_q <= 1'b0;
      end
      if (release_take_i) begin
        released_q <= 1'b1;
      end
    end
  end

  // Payload loads on allocation only
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      warp_q <= issue_i.warp;
      op_q   <= issue_i.op;
      rm_q   <= issue_i.rm;
      dst_q  <= issue_i.dst;
      mask_q <= issue_i.mask;
      src_q  <= issue_i.src;
    end
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================

  quad_mask_t [NumSrc-1:0] want_q;
  quad_mask_t [NumSrc-1:0] pend_q;
  logic       [NumSrc-1:0] flex_q;
  logic       [NumSrc-1:0] rvalid_q;
  bank_t      [NumSrc-1:0] bank_q;
  row_t       [NumSrc-1:0] row_q;
  logic                    reads_done;

  for (genvar s = 0; s < NumSrc; s++) begin : g_req
    quad_mask_t want_left;
    logic       capture_last;

    // A flexible read is complete with its one granted quad
    always_comb begin
      if (flex_q[s] && rgnt_i[s] != '0) begin
        want_left = '0;
      end else begin
        want_left = want_q[s] & ~rgnt_i[s];
      end
    end

    assign capture_last = (pend_q[s] != '0) && (want_q[s] == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        want_q[s]   <= '0;
        pend_q[s]   <= '0;
        flex_q[s]   <= 1'b0;
        rvalid_q[s] <= 1'b0;
      end else if (alloc_i) begin
        want_q[s]   <= !issue_i.src_reg[s] ? '0
                     : issue_i.src_u[s]    ? QuadZero
                     :                       lane_quads(issue_i.mask);
        pend_q[s]   <= '0;
        flex_q[s]   <= issue_i.src_reg[s] && !issue_i.src_u[s];
        rvalid_q[s] <= issue_i.src_reg[s];
      end else begin
        want_q[s]   <= want_left;
        pend_q[s]   <= rgnt_i[s] & want_q[s];
        flex_q[s]   <= flex_q[s] && (want_left != '0);
        rvalid_q[s] <= |want_left;
      end
    end

    // Bank and row stay put until the capture, because the read crossbar
    // selects on them in the capture cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_q[s] <= '0;
        row_q[s]  <= '0;
      end else if (alloc_i && issue_i.src_reg[s]) begin
        bank_q[s] <= reg_bank(issue_i.warp, issue_i.src[s]);
        row_q[s]  <= reg_row(issue_i.warp, issue_i.src[s]);
      end else if (capture_last || alloc_i) begin
        bank_q[s] <= '0;
        row_q[s]  <= '0;
      end
    end

    assign rreq_valid_o[s] = rvalid_q[s];
    assign rreq_o[s].bank  = bank_q[s];
    assign rreq_o[s].row   = row_q[s];
    assign rreq_o[s].quads = want_q[s];
    assign rreq_o[s].flex  = flex_q[s];
  end

  assign reads_done = (want_q == '0);

  // ==========================================================================
  // Operands
  // ==========================================================================

  // First active lane of every quad
  lane_mask_t first_lane;

  always_comb begin
    for (int unsigned q = 0; q < NumQuads; q++) begin
      quad_lanes_t lanes;
      lanes = mask_q[q*QuadLanes+:QuadLanes];
      first_lane[q*QuadLanes+:QuadLanes] = lanes & (~lanes + quad_lanes_t'(1));
    end
  end

  // Captured operands, bypassed to the scalar request in the capture cycle.
  // A collector that dispatches in its capture cycle skips the load.
  word_t [NumSrc-1:0] operand_q;
  word_t [NumSrc-1:0] operand_view;

  for (genvar s = 0; s < NumSrc; s++) begin : g_operand
    lane_mask_t lane_pick;
    word_t      captured;
    logic       capture;
    logic       load;

    always_comb begin
      if (src_u_q[s]) begin
        lane_pick    = '0;
        lane_pick[0] = pend_q[s][0];
      end else begin
        for (int unsigned q = 0; q < NumQuads; q++) begin
          lane_pick[q*QuadLanes+:QuadLanes] =
            first_lane[q*QuadLanes+:QuadLanes] & {QuadLanes{pend_q[s][q]}};
        end
      end
    end

    always_comb begin
      captured = '0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        captured |= rdata_i[s][l] & {DataWidth{lane_pick[l]}};
      end
    end

    assign capture = (pend_q[s] != '0);
    assign load    = (alloc_i && imm_slot_i[s]) || (capture && !go_i);

    always_ff @(posedge clk_i) begin
      if (load) begin
        operand_q[s] <= alloc_i ? issue_i.imm : captured;
      end
    end

    assign operand_view[s] = capture ? captured : operand_q[s];
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign release_wait_o    = valid_q && reads_done && !released_q;
  assign release_o.warp    = warp_q;
  assign release_o.src     = src_q;
  assign release_o.src_reg = src_reg_q;

  assign valid_o    = valid_q;
  assign complete_o = valid_q && reads_done;
  assign warp_o     = warp_q;

  assign sreq_o.warp    = warp_q;
  assign sreq_o.op      = op_q;
  assign sreq_o.rm      = rm_q;
  assign sreq_o.ftz     = ftz_i;
  assign sreq_o.dst     = dst_q;
  assign sreq_o.mask    = mask_q;
  assign sreq_o.operand = operand_view;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // Each assertion is one expression, so the proofs read them as well.
  a_alloc_free    : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !alloc_i || !valid_q || go_i);
  a_alloc_mask    : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !alloc_i || issue_i.mask != '0);
  a_go_complete   : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !go_i || (valid_q && reads_done && (released_q || release_take_i)));
  a_release_once  : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !release_take_i || release_wait_o);
  a_grant_wanted  : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rgnt_i & ~want_q) == '0);
  a_idle_quiet    : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q || (want_q == '0 && pend_q == '0 && flex_q == '0
                && bank_q == '0 && row_q == '0));

  // Requests hold until granted in full, the requester rule under which the
  // arbiter's read bound is proved
  logic       [NumSrc-1:0] open_q;
  logic       [NumSrc-1:0] open_flex_q;
  quad_mask_t [NumSrc-1:0] open_left_q;
  bank_t      [NumSrc-1:0] open_bank_q;
  row_t       [NumSrc-1:0] open_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSrc; s++) begin
        open_q[s] <= rreq_valid_o[s]
                  && (flex_q[s] ? rgnt_i[s] == '0 : (rreq_o[s].quads & ~rgnt_i[s]) != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSrc; s++) begin
      open_left_q[s] <= rreq_o[s].quads & ~rgnt_i[s];
      open_bank_q[s] <= rreq_o[s].bank;
      open_row_q[s]  <= rreq_o[s].row;
      open_flex_q[s] <= rreq_o[s].flex;
    end
  end

  // Release only after the last capture, and scalar work only
  a_released_done : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid_q || !released_q || want_q == '0);
  a_scalar_op     : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid_q || op_is_scalar(op_q));

  for (genvar s = 0; s < NumSrc; s++) begin : g_assert_src
    a_flex_onehot  : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flex_q[s] || (rgnt_i[s] & (rgnt_i[s] - 1'b1)) == '0);
    a_flex_wanted  : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flex_q[s] || want_q[s] != '0);
    a_rvalid_quads : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rvalid_q[s] == (want_q[s] != '0));
    a_request_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !open_q[s] || (rreq_valid_o[s] && rreq_o[s].quads == open_left_q[s]
                     && rreq_o[s].bank == open_bank_q[s] && rreq_o[s].row == open_row_q[s]
                     && rreq_o[s].flex == open_flex_q[s]));
    a_row_cleared  : assert property (@(posedge clk_i) disable iff (!rst_ni)
      want_q[s] != '0 || pend_q[s] != '0 || (bank_q[s] == '0 && row_q[s] == '0));
  end
`endif
// verilog_format: on

endmodule
