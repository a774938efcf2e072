// ============================================================================
// ttc_wb_lane.sv
// Write request and expansion for one source
// ============================================================================

module ttc_wb_lane
  import ttc_pkg::*;
#(
  parameter ttc_cfg_t Cfg = ttc_pkg::TtcCfg
) (
  input logic clk_i,
  // The reset also disables the assertions, which reads it as a sync net.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Mode
  input logic detect_i,
  input logic compress_i,

  // Queue head
  input  logic       head_valid_i,
  input  warp_t      head_warp_i,
  input  reg_t       head_dst_i,
  input  lane_mask_t head_mask_i,
  input  logic       head_equal_i,
  output logic       take_o,
  output logic       drop_o,

  // Scoreboard lookup of the head
  input logic lookup_pending_i,
  input logic lookup_u_i,

  // Request data, held outside the lane
  input  vec_t       data_i,
  output logic       last_grant_o,
  output logic       merge_o,
  output lane_mask_t merge_keep_o,
  output word_t      merge_word_o,

  // Write request
  output logic                          wreq_valid_o,
  output ttc_wreq_t                     wreq_o,
  input  quad_mask_t                    wgnt_i,
  input  word_t      [Cfg.NumBanks-1:0] exp_word_i,

  // Completion
  output logic       wdone_valid_o,
  output ttc_wdone_t wdone_o,
  output logic       busy_o
);

  // verilog_format: off
  localparam quad_mask_t QuadZero = quad_mask_t'(1);
  localparam quad_mask_t AllQuads = '1;
  localparam lane_mask_t AllLanes = '1;
  // verilog_format: on

  // Bit 0 of the encoding is the request valid and bit 1 the expansion read,
  // so both outputs come straight from the state flops.
  typedef enum logic [2:0] {
    LANE_IDLE      = 3'b000,
    LANE_WRITE     = 3'b001,
    LANE_EXP_READ  = 3'b011,
    LANE_EXP_MERGE = 3'b100
  } lane_state_e;

  // verilog_format: off
  localparam int unsigned StateValidBit = 0;
  localparam int unsigned StateExpReadBit = 1;
  // verilog_format: on

  // ==========================================================================
  // Head decode
  // ==========================================================================

  logic        head_full;
  logic        head_uniform;
  logic        head_expand;
  quad_mask_t  head_quads;
  lane_mask_t  head_lane_we;
  lane_state_e head_state;

  always_comb begin
    head_full    = &head_mask_i;
    head_uniform = head_full && head_equal_i && detect_i;
    head_expand  = !head_full && lookup_u_i;

    // An expansion keeps the mask in lane_we until the merge.
    head_lane_we = head_full ? AllLanes : head_mask_i;

    if (head_expand) begin
      head_quads = QuadZero;
    end else if (!head_full) begin
      head_quads = lane_quads(head_mask_i);
    end else if (head_uniform && compress_i) begin
      head_quads = QuadZero;
    end else begin
      head_quads = AllQuads;
    end

    head_state = head_expand ? LANE_EXP_READ : LANE_WRITE;
  end

  // ==========================================================================
  // Request control
  // ==========================================================================

  lane_state_e state_q;
  lane_state_e state_d;
  quad_mask_t  quads_q;
  logic        last_grant;
  logic        exp_granted;
  logic        merge;
  logic        free;
  logic        take;
  logic        drop;

  assign last_grant   = (state_q == LANE_WRITE) && ((quads_q & ~wgnt_i) == '0);
  assign exp_granted  = (state_q == LANE_EXP_READ) && (wgnt_i != '0);
  assign merge        = (state_q == LANE_EXP_MERGE);
  assign free         = (state_q == LANE_IDLE) || last_grant;

  // A result with no pending write leaves when the request is free, like a
  // written one, so that the port queue releases its slots in order.
  assign drop         = head_valid_i && !lookup_pending_i && free;
  assign take         = head_valid_i && lookup_pending_i && free;
  assign take_o       = take;
  assign drop_o       = drop;
  assign last_grant_o = last_grant;
  assign merge_o      = merge;

  always_comb begin
    state_d = state_q;
    if (take) begin
      state_d = head_state;
    end else if (last_grant) begin
      state_d = LANE_IDLE;
    end else if (exp_granted) begin
      state_d = LANE_EXP_MERGE;
    end else if (merge) begin
      state_d = LANE_WRITE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LANE_IDLE;
      quads_q <= '0;
    end else begin
      state_q <= state_d;
      if (take) begin
        quads_q <= head_quads;
      end else if (merge) begin
        quads_q <= AllQuads;
      end else if (wreq_valid_o && (wgnt_i != '0)) begin
        quads_q <= quads_q & ~wgnt_i;
      end
    end
  end

  // ==========================================================================
  // Request address and tag
  // ==========================================================================

  bank_t      bank_q;
  row_t       row_q;
  warp_t      warp_q;
  reg_t       dst_q;
  logic       uniform_q;
  lane_mask_t lane_we_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q    <= '0;
      row_q     <= '0;
      warp_q    <= '0;
      dst_q     <= '0;
      uniform_q <= 1'b0;
    end else if (take) begin
      bank_q    <= reg_bank(head_warp_i, head_dst_i);
      row_q     <= reg_row(head_warp_i, head_dst_i);
      warp_q    <= head_warp_i;
      dst_q     <= head_dst_i;
      uniform_q <= head_uniform;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      lane_we_q <= head_lane_we;
    end else if (merge) begin
      lane_we_q <= AllLanes;
    end
  end

  // ==========================================================================
  // Expansion merge
  // ==========================================================================

  // Lane 0 of quad 0 holds the old uniform value, and lane_we still holds
  // the mask of the result.
  assign merge_word_o = exp_word_i[bank_q];
  assign merge_keep_o = ~lane_we_q;

  // ==========================================================================
  // Request outputs
  // ==========================================================================

  assign wreq_valid_o = state_q[StateValidBit];

  always_comb begin
    wreq_o          = '0;
    wreq_o.exp_read = state_q[StateExpReadBit];
    wreq_o.bank     = bank_q;
    wreq_o.row      = row_q;
    wreq_o.quads    = quads_q;
    wreq_o.lane_we  = lane_we_q;
    wreq_o.data     = data_i;
  end

  // ==========================================================================
  // Completion
  // ==========================================================================

  logic       done_valid_q;
  ttc_wdone_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= last_grant;
      if (last_grant) begin
        done_q.warp    <= warp_q;
        done_q.dst     <= dst_q;
        done_q.uniform <= uniform_q;
      end
    end
  end

  assign wdone_valid_o = done_valid_q;
  assign wdone_o       = done_q;
  assign busy_o        = (state_q != LANE_IDLE) || done_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_state_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {LANE_IDLE, LANE_WRITE, LANE_EXP_READ, LANE_EXP_MERGE});

  a_grant_requested : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wgnt_i & ~(wreq_valid_o ? quads_q : '0)) == '0);

  a_request_quads : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wreq_valid_o |-> quads_q != '0);

  a_exp_read_quad0 : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wreq_valid_o && wreq_o.exp_read |-> quads_q == QuadZero);

  a_request_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wreq_valid_o && !last_grant && !exp_granted
    |=> wreq_valid_o && $stable(wreq_o.exp_read) && $stable(wreq_o.bank)
        && $stable(wreq_o.row) && $stable(wreq_o.lane_we) && $stable(wreq_o.data)
        && quads_q == $past(quads_q & ~wgnt_i));

  a_merge_after_read : assert property (@(posedge clk_i) disable iff (!rst_ni)
    exp_granted |=> merge);

  a_wdone_after_grant : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wdone_valid_o |-> $past(last_grant));
`endif
// verilog_format: on

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Simulation and the proofs both read these, so each is one clocked
  // expression.
  // verilog_format: off
`ifndef SYNTHESIS
`define TTC_INVARIANTS
`endif
`ifdef FORMAL
`define TTC_INVARIANTS
`endif
`ifdef TTC_INVARIANTS
  a_exp_partial : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(state_q == LANE_EXP_READ || state_q == LANE_EXP_MERGE)
    || (!uniform_q && lane_we_q != AllLanes));

  a_exp_read_quads : assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q != LANE_EXP_READ || quads_q == QuadZero);

  a_exp_merge_quads : assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q != LANE_EXP_MERGE || quads_q == '0);

  a_uniform_full : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(state_q == LANE_WRITE && uniform_q) || lane_we_q == AllLanes);

  a_home : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_q == reg_bank(warp_q, dst_q) && row_q == reg_row(warp_q, dst_q));
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
