// ============================================================================
// ttc_vcu.sv
// Vector collector unit
// ============================================================================

module ttc_vcu
  import ttc_pkg::*;
#(
  parameter ttc_cfg_t Cfg        = ttc_pkg::TtcCfg,
  parameter type      dispatch_t = ttc_pkg::ttc_dispatch_t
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
  input  ttc_class_e                 class_i,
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
  output logic                       ready_o,
  output ttc_class_e                 class_o,
  output warp_t                      warp_o,
  output logic         [OpWidth-1:0] op_o,
  output dispatch_t                  payload_o,
  input  logic                       free_i
);

  // verilog_format: off
  localparam int unsigned NumQuads     = Cfg.NumQuads;
  localparam int unsigned QuadLanes    = Cfg.NumLanes / Cfg.NumQuads;
  localparam quad_mask_t  QuadZero     = quad_mask_t'(1);
  // verilog_format: on

  // ==========================================================================
  // Instruction
  // ==========================================================================

  logic                            valid_q;
  logic                            released_q;
  ttc_class_e                      class_q;
  logic [NumSrc-1:0]               src_reg_q;
  logic [NumSrc-1:0]               src_u_q;
  warp_t                           warp_q;
  logic [OpWidth-1:0]              op_q;
  ttc_rm_e                         rm_q;
  reg_t                            dst_q;
  lane_mask_t                      mask_q;
  logic [NumSrc-1:0][RegWidth-1:0] src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      released_q <= 1'b0;
      class_q    <= CLS_CTRL;
      src_reg_q  <= '0;
      src_u_q    <= '0;
    end else if (alloc_i) begin
      valid_q    <= 1'b1;
      released_q <= 1'b0;
      class_q    <= class_i;
      src_reg_q  <= issue_i.src_reg;
      src_u_q    <= issue_i.src_u & issue_i.src_reg;
    end else begin
      if (free_i) begin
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
  logic       [NumSrc-1:0] rvalid_q;
  bank_t      [NumSrc-1:0] bank_q;
  row_t       [NumSrc-1:0] row_q;
  logic                    reads_done;

  for (genvar s = 0; s < NumSrc; s++) begin : g_req
    quad_mask_t want_left;
    quad_mask_t want_new;
    logic       capture_last;

    assign want_left    = want_q[s] & ~rgnt_i[s];
    assign want_new     = issue_i.src_u[s] ? QuadZero : lane_quads(issue_i.mask);
    assign capture_last = (pend_q[s] != '0) && (want_q[s] == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        want_q[s]   <= '0;
        pend_q[s]   <= '0;
        rvalid_q[s] <= 1'b0;
      end else if (alloc_i) begin
        want_q[s]   <= issue_i.src_reg[s] ? want_new : '0;
        pend_q[s]   <= '0;
        rvalid_q[s] <= issue_i.src_reg[s];
      end else begin
        want_q[s]   <= want_left;
        pend_q[s]   <= rgnt_i[s] & want_q[s];
        rvalid_q[s] <= |want_left;
      end
    end

    // Bank and row stay put until the last quad is captured, because the
    // read crossbar selects on them in the capture cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_q[s] <= '0;
        row_q[s]  <= '0;
      end else if (alloc_i && issue_i.src_reg[s]) begin
        bank_q[s] <= reg_bank(issue_i.warp, issue_i.src[s]);
        row_q[s]  <= reg_row(issue_i.warp, issue_i.src[s]);
      end else if (capture_last) begin
        bank_q[s] <= '0;
        row_q[s]  <= '0;
      end
    end

    assign rreq_valid_o[s]  = rvalid_q[s];
    assign rreq_o[s].bank   = bank_q[s];
    assign rreq_o[s].row    = row_q[s];
    assign rreq_o[s].quads  = want_q[s];
    assign rreq_o[s].flex   = 1'b0;
  end

  assign reads_done = (want_q == '0);

  // ==========================================================================
  // Operands
  // ==========================================================================

  // A quad loads on capture, or in the cycle after allocation for an
  // immediate. A U source loads every quad from the captured quad 0. The
  // immediate waits one cycle in its own register so that the issue pick does
  // not drive the enables of every operand flop.
  vec_t [NumSrc-1:0]  operand_q;
  logic [NumSrc-1:0]  imm_load_q;
  word_t              imm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      imm_load_q <= '0;
    end else begin
      imm_load_q <= alloc_i ? imm_slot_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      imm_q <= issue_i.imm;
    end
  end

  for (genvar s = 0; s < NumSrc; s++) begin : g_operand
    for (genvar q = 0; q < NumQuads; q++) begin : g_quad
      logic       load;
      quad_data_t data;

      assign load = imm_load_q[s] || (src_u_q[s] ? pend_q[s][0] : pend_q[s][q]);

      always_comb begin
        if (imm_load_q[s]) begin
          data = {QuadLanes{imm_q}};
        end else if (src_u_q[s]) begin
          data = rdata_i[s][0+:QuadLanes];
        end else begin
          data = rdata_i[s][q*QuadLanes+:QuadLanes];
        end
      end

      always_ff @(posedge clk_i) begin
        if (load) begin
          operand_q[s][q*QuadLanes+:QuadLanes] <= data;
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign release_wait_o    = valid_q && reads_done && !released_q;
  assign release_o.warp    = warp_q;
  assign release_o.src     = src_q;
  assign release_o.src_reg = src_reg_q;

  assign valid_o = valid_q;
  assign ready_o = valid_q && released_q;
  assign class_o = class_q;
  assign warp_o  = warp_q;
  assign op_o    = op_q;

  always_comb begin
    payload_o         = '0;
    payload_o.warp    = warp_q;
    payload_o.op      = op_q;
    payload_o.rm      = rm_q;
    payload_o.ftz     = ftz_i;
    payload_o.dst     = dst_q;
    payload_o.mask    = mask_q;
    payload_o.operand = operand_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // Each assertion is one expression, so the proofs read them as well.
  a_alloc_free     : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !alloc_i || !valid_q);
  a_alloc_mask     : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !alloc_i || issue_i.mask != '0);
  a_free_ready     : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !free_i || ready_o);
  a_release_once   : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !release_take_i || release_wait_o);
  a_grant_wanted   : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rgnt_i & ~want_q) == '0);
  a_released_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !released_q || (pend_q == '0 && want_q == '0));
  a_idle_quiet     : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q || (want_q == '0 && pend_q == '0 && bank_q == '0 && row_q == '0));

  // Requests hold until granted in full, the requester rule under which the
  // arbiter's read bound is proved
  logic       [NumSrc-1:0] open_q;
  quad_mask_t [NumSrc-1:0] open_left_q;
  bank_t      [NumSrc-1:0] open_bank_q;
  row_t       [NumSrc-1:0] open_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSrc; s++) begin
        open_q[s] <= rreq_valid_o[s] && (rreq_o[s].quads & ~rgnt_i[s]) != '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSrc; s++) begin
      open_left_q[s] <= rreq_o[s].quads & ~rgnt_i[s];
      open_bank_q[s] <= rreq_o[s].bank;
      open_row_q[s]  <= rreq_o[s].row;
    end
  end

  // Class follows the opcode while the collector holds it
  a_class_op       : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid_q || (class_q == op_class(op_q) && class_q != CLS_CTRL));

  for (genvar s = 0; s < NumSrc; s++) begin : g_assert_src
    a_rvalid_quads : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rvalid_q[s] == (want_q[s] != '0));
    a_request_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !open_q[s] || (rreq_valid_o[s] && rreq_o[s].quads == open_left_q[s]
                     && rreq_o[s].bank == open_bank_q[s] && rreq_o[s].row == open_row_q[s]));
    a_row_cleared  : assert property (@(posedge clk_i) disable iff (!rst_ni)
      want_q[s] != '0 || pend_q[s] != '0 || (bank_q[s] == '0 && row_q[s] == '0));
  end
`endif
// verilog_format: on

endmodule
