// ============================================================================
// ttc_credit_check.sv
// Scalar credit delay as a simulation assertion
// ============================================================================

// Bound into every ttc_top of a testbench, beside the other proved
// properties. It checks the delay that formal-credit proves on the writeback
// unit against the collector credit counts of the whole block.
module ttc_credit_check
  import ttc_pkg::*;
(
  input logic                                                        clk_i,
  input logic                                                        rst_ni,
  input logic [NumSpipes-1:0][$clog2(TtcCfg.SpipeQueueDepth+1)-1:0] credit_count_i,
  input logic [NumSpipes-1:0]                                        credit_i
);

  // verilog_format: off
  localparam int unsigned WriteBound  = NumWrReq * (TtcCfg.WriteStarveLimit + 1) - 1;
  localparam int unsigned CreditDelay = 2 * (WriteBound + 1);
  localparam int unsigned CountWidth  = 8;
  // verilog_format: on

  typedef logic [CountWidth-1:0] count_t;

  // Cycles with no credit and none returned
  for (genvar p = 0; p < NumSpipes; p++) begin : g_spipe
    count_t starve_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        starve_q <= '0;
      end else if (credit_count_i[p] != '0 || credit_i[p]) begin
        starve_q <= '0;
      end else if (starve_q != '1) begin
        starve_q <= starve_q + 1'b1;
      end
    end

    a_credit_delay : assert property (@(posedge clk_i) disable iff (!rst_ni)
      starve_q < count_t'(CreditDelay))
      else $error("scalar pipeline %0d without a credit past the delay", p);
  end

endmodule

bind ttc_top ttc_credit_check u_credit_check (
  .clk_i          (clk_i),
  .rst_ni         (rst_n),
  .credit_count_i (u_collect.credit_q),
  .credit_i       (spipe_credit)
);
