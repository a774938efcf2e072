// ============================================================================
// ttc_credit_formal.sv
// Proof harness for the scalar credit delay
// ============================================================================

// The writeback unit is proved alone. Its inputs are free, except for the
// rules below. Grants follow the arbiter contract and the write bound, both
// proved on the arbiter. Each scalar pipeline is fed by a model of the
// collector credit count, so a result enters the pipeline only while its
// credit count is not zero, and comes out with the pipeline's timing.
module ttc_credit_formal
  import ttc_pkg::*;
(
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  input  ttc_mode_t                                            mode_i,
  input  logic       [NumWbPorts-1:0]                          wb_valid_i,
  input  ttc_wb_t    [NumWbPorts-1:0]                          wb_i,
  input  logic       [NumSpipes-1:0]                           spend_i,
  input  ttc_sreq_t  [NumSpipes-1:0]                           sreq_i,
  input  logic       [NumWrSources-1:0]                        lookup_pending_i,
  input  logic       [NumWrSources-1:0]                        lookup_u_i,
  input  quad_mask_t [NumWrReq-1:0]                            wgnt_i,
  input  quad_data_t [TtcCfg.NumBanks-1:0][TtcCfg.NumQuads-1:0] sub_rdata_i
);

  // verilog_format: off
  localparam int unsigned NumWrite    = NumWrReq;
  localparam int unsigned WriteLimit  = TtcCfg.WriteStarveLimit;
  localparam int unsigned WriteBound  = NumWrite * (WriteLimit + 1) - 1;
  localparam int unsigned CreditDepth = TtcCfg.SpipeQueueDepth;
  localparam int unsigned PipeStages  = 4;

  // A scalar result that expands a U register is taken with its credit and
  // then holds the write lane for an expansion read, a merge cycle and a
  // write. Each request waits at most WriteBound cycles and is granted in the
  // next. The spend of the returned credit, two cycles after the take, starts
  // the run without a credit, and the credit of the next result comes back
  // the cycle after the write's grant.
  localparam int unsigned CreditDelay = 2 * (WriteBound + 1);

  localparam int unsigned CountWidth  = 8;
  localparam int unsigned CreditWidth = $clog2(CreditDepth + 1);

  // Write lane state encodings
  localparam logic [2:0] LaneIdle     = 3'b000;
  localparam logic [2:0] LaneWrite    = 3'b001;
  localparam logic [2:0] LaneExpRead  = 3'b011;
  localparam logic [2:0] LaneExpMerge = 3'b100;
  // verilog_format: on

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [CreditWidth-1:0] credit_t;

  // ==========================================================================
  // Reset and mode
  // ==========================================================================

  logic      init_q = 1'b1;
  ttc_mode_t mode_q;
  logic      idle;
  logic      idle_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    mode_q <= mode_i;
    idle_q <= idle;
  end

  assume property (@(posedge clk_i) rst_ni == !init_q);

  // The mode changes only while the writeback unit is idle
  assume property (@(posedge clk_i) init_q || idle_q || mode_i == mode_q);

  // ==========================================================================
  // Scalar pipelines and the collector credit count
  // ==========================================================================

  logic      [NumSpipes-1:0]                  credit;
  logic      [NumSpipes-1:0]                  spend;
  logic      [NumSpipes-1:0]                  sent_q;
  ttc_sreq_t [NumSpipes-1:0]                  sreq_q;
  credit_t   [NumSpipes-1:0]                  credit_count_q;
  logic      [NumSpipes-1:0]                  sres_valid;
  ttc_sres_t [NumSpipes-1:0]                  sres;

  for (genvar p = 0; p < NumSpipes; p++) begin : g_spipe
    // Unused: the model keeps the timing of the pipeline only
    /* verilator lint_off UNUSEDSIGNAL */
    logic pipe_idle;
    /* verilator lint_on UNUSEDSIGNAL */

    assign spend[p] = spend_i[p] && credit_count_q[p] != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sent_q[p]         <= 1'b0;
        credit_count_q[p] <= credit_t'(CreditDepth);
      end else begin
        sent_q[p] <= spend[p];
        if (spend[p] && !credit[p]) begin
          credit_count_q[p] <= credit_count_q[p] - credit_t'(1);
        end else if (credit[p] && !spend[p]) begin
          credit_count_q[p] <= credit_count_q[p] + credit_t'(1);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (spend[p]) begin
        sreq_q[p] <= sreq_i[p];
      end
    end

    ttc_spipe u_spipe (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (sent_q[p]),
      .req_i   (sreq_q[p]),
      .valid_o (sres_valid[p]),
      .res_o   (sres[p]),
      .idle_o  (pipe_idle)
    );
  end

  // ==========================================================================
  // Writeback unit
  // ==========================================================================

  logic       [NumWbPorts-1:0]                   wb_ready;
  warp_t      [NumWrSources-1:0]                 lookup_warp;
  reg_t       [NumWrSources-1:0]                 lookup_reg;
  logic       [NumWrReq-1:0]                     wreq_valid;
  ttc_wreq_t  [NumWrReq-1:0]                     wreq;
  logic       [NumWrSources-1:0]                 wdone_valid;
  ttc_wdone_t [NumWrSources-1:0]                 wdone;
  logic       [$clog2(NumWrSources+1)-1:0]       retire;
  logic                                          err_wb;

  ttc_wb dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .mode_i           (mode_i),
    .wb_valid_i       (wb_valid_i),
    .wb_i             (wb_i),
    .wb_ready_o       (wb_ready),
    .sres_valid_i     (sres_valid),
    .sres_i           (sres),
    .spipe_credit_o   (credit),
    .lookup_warp_o    (lookup_warp),
    .lookup_reg_o     (lookup_reg),
    .lookup_pending_i (lookup_pending_i),
    .lookup_u_i       (lookup_u_i),
    .wreq_valid_o     (wreq_valid),
    .wreq_o           (wreq),
    .wgnt_i           (wgnt_i),
    .sub_rdata_i      (sub_rdata_i),
    .wdone_valid_o    (wdone_valid),
    .wdone_o          (wdone),
    .retire_o         (retire),
    .err_wb_o         (err_wb),
    .idle_o           (idle)
  );

  // ==========================================================================
  // Arbiter contract and write bound
  // ==========================================================================

  ttc_grant_rules #(
    .Assume (1'b1)
  ) u_rules (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rreq_valid_i ('0),
    .rreq_i       ('0),
    .rgnt_i       ('0),
    .wreq_valid_i (wreq_valid),
    .wreq_i       (wreq),
    .wgnt_i       (wgnt_i)
  );

  // Refused cycles of each write request, counted as formal-arb counts them
  logic       [NumWrite-1:0] write_open;
  logic       [NumWrite-1:0] write_open_q;
  bank_t      [NumWrite-1:0] write_bank_q;
  quad_mask_t [NumWrite-1:0] write_left_q;
  count_t     [NumWrite-1:0] write_mon_q;

  always_comb begin
    for (int unsigned i = 0; i < NumWrite; i++) begin
      write_open[i] = wreq_valid[i] && (wreq[i].quads & ~wgnt_i[i]) != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumWrite; i++) begin
      write_open_q[i] <= rst_ni && write_open[i];
      write_bank_q[i] <= wreq[i].bank;
      write_left_q[i] <= wreq[i].quads & ~wgnt_i[i];
      if (!rst_ni || !write_open[i]) begin
        write_mon_q[i] <= '0;
      end else begin
        write_mon_q[i] <= write_mon_q[i] + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < NumWrite; i++) begin : g_write
    assume property (@(posedge clk_i) !rst_ni || !write_open[i]
                                      || write_mon_q[i] < count_t'(WriteBound));

    // The requester rule under which formal-arb proves the write bound
    p_request_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !write_open_q[i]
      || (wreq_valid[i] && wreq[i].bank == write_bank_q[i] && wreq[i].quads == write_left_q[i]));

    h_write_mon : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (write_mon_q[i] == '0) == !write_open_q[i] && write_mon_q[i] <= count_t'(WriteBound));
  end

  // ==========================================================================
  // Credit delay
  // ==========================================================================

  // A pipeline has no credit when its collector count is zero. The run
  // counts the earlier cycles of the current stretch with no credit and none
  // returned, so the credit arrives at the latest in cycle CreditDelay of the
  // stretch.
  logic   [NumSpipes-1:0] spent;
  count_t [NumSpipes-1:0] starve_q;

  for (genvar p = 0; p < NumSpipes; p++) begin : g_delay
    assign spent[p] = credit_count_q[p] == '0;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !spent[p] || credit[p]) begin
        starve_q[p] <= '0;
      end else begin
        starve_q[p] <= starve_q[p] + 1'b1;
      end
    end

    p_credit_delay : assert property (@(posedge clk_i) disable iff (!rst_ni)
      starve_q[p] < count_t'(CreditDelay));

    p_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sres_valid[p] || !dut.g_spipe[p].full);
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================

  // Cycles since the scalar write lane took its result
  for (genvar p = 0; p < NumSpipes; p++) begin : g_help
    localparam int unsigned Source = NumWbPorts + p;

    logic [2:0] state;
    logic       lane_idle;
    logic       exp_read;
    logic       exp_merge;
    logic       write;
    logic       merged;
    logic       take;
    logic       last_grant;
    count_t     age_q;
    count_t     mon;
    logic [3:0] in_flight;

    assign state      = dut.g_lane[Source].u_lane.state_q;
    assign lane_idle  = state == LaneIdle;
    assign write      = state == LaneWrite;
    assign exp_read   = state == LaneExpRead;
    assign exp_merge  = state == LaneExpMerge;
    assign merged     = dut.g_spipe[p].merged_q;
    assign take       = dut.take[Source];
    assign last_grant = dut.g_lane[Source].u_lane.last_grant;
    assign mon        = write_mon_q[Source];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        age_q <= '0;
      end else if (take) begin
        age_q <= count_t'(1);
      end else if (!lane_idle && !last_grant) begin
        age_q <= age_q + 1'b1;
      end else begin
        age_q <= '0;
      end
    end

    // Every credit is with the collector, in the pipeline, queued or on its
    // way back
    always_comb begin
      in_flight = 4'(sent_q[p]) + 4'(credit[p]) + 4'(dut.g_spipe[p].u_queue.count_q);
      for (int unsigned k = 0; k < PipeStages; k++) begin
        in_flight = in_flight + 4'(g_spipe[p].u_spipe.valid_q[k]);
      end
    end

    h_conserve : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(credit_count_q[p]) + 32'(in_flight) == 32'(CreditDepth));

    h_state : assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_idle || write || exp_read || exp_merge);

    h_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lane_idle || (age_q == '0 && (starve_q[p] == '0 || credit[p])));

    h_age_one : assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_idle || age_q != count_t'(1) || credit[p]);

    h_age_two : assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_idle || age_q != count_t'(2) || !spent[p]);

    h_starve : assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_idle || age_q < count_t'(2) || starve_q[p] == '0 || starve_q[p] + 3 <= age_q);

    h_exp_read : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !exp_read || (!merged && age_q == mon + 1'b1));

    h_exp_merge : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !exp_merge || (!merged && mon == '0 && age_q >= count_t'(2)
                     && age_q <= count_t'(WriteBound + 2)));

    h_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !write || (merged ? (age_q >= mon + count_t'(3) && age_q <= mon + count_t'(WriteBound + 3))
                        : age_q == mon + 1'b1));
  end

`ifdef CREDIT_NARROW
  // ==========================================================================
  // Reachability
  // ==========================================================================

  // The writeback ports stay idle and the second pipeline unused, which only
  // narrows the search. The cover shows that the delay is reached, so the
  // bound is exact.
  assume property (@(posedge clk_i) wb_valid_i == '0 && !spend_i[1]);

  c_full_delay : cover property (@(posedge clk_i) disable iff (!rst_ni)
    starve_q[0] == count_t'(CreditDelay - 1));
`endif

endmodule
