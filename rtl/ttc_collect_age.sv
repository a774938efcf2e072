// ============================================================================
// ttc_collect_age.sv
// Allocation-order age matrix for a collector pool
// ============================================================================

module ttc_collect_age #(
  parameter int unsigned NumEntries = 8
) (
  input  logic                                  clk_i,
  // The assertions sample the reset in their disable condition.
  // verilator lint_off SYNCASYNCNET
  input  logic                                  rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic [NumEntries-1:0]                 alloc_i,
  output logic [NumEntries-1:0][NumEntries-1:0] older_o
);

  // Only the upper triangle is stored. older_q of pair (i, j), i < j, is set
  // while entry i was allocated before entry j, and the lower triangle is its
  // complement.
  for (genvar i = 0; i < NumEntries; i++) begin : g_row
    for (genvar j = 0; j < NumEntries; j++) begin : g_col
      if (i < j) begin : g_upper
        logic older_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            older_q <= 1'b0;
          end else if (alloc_i[j]) begin
            older_q <= 1'b1;
          end else if (alloc_i[i]) begin
            older_q <= 1'b0;
          end
        end

        assign older_o[i][j] = older_q;
        assign older_o[j][i] = ~older_q;
      end else if (i == j) begin : g_diag
        assign older_o[i][j] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // The order is the allocation order, so it stays total and transitive
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      for (int unsigned j = 0; j < NumEntries; j++) begin
        for (int unsigned k = 0; k < NumEntries; k++) begin
          if (older_o[i][j] && older_o[j][k] && !older_o[i][k]) begin
            order_ok = 1'b0;
          end
        end
      end
    end
  end

  a_alloc_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (alloc_i & (alloc_i - 1'b1)) == '0);
  a_order        : assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_ok);
`endif
// verilog_format: on

endmodule
