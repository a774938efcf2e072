// ============================================================================
// ttc_simt_min_tree.sv
// Two-level minimum tournament over candidate values
// ============================================================================

module ttc_simt_min_tree #(
  parameter int unsigned NumValues = 32,
  parameter int unsigned GroupSize = 8,
  parameter int unsigned Width     = 29
) (
  input logic clk_i,
  // Only the assertions read the reset
  /* verilator lint_off SYNCASYNCNET */
  /* verilator lint_off UNUSEDSIGNAL */
  input logic rst_ni,
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on SYNCASYNCNET */

  // First level, loaded into the stage register
  input logic                            load_i,
  input logic [NumValues-1:0]            cand_i,
  input logic [NumValues-1:0][Width-1:0] value_i,

  // Second level, in the next cycle
  output logic             found_o,
  output logic [Width-1:0] min_o
);

  // verilog_format: off
  localparam int unsigned NumGroups = (NumValues + GroupSize - 1) / GroupSize;
  localparam int unsigned PadValues = NumGroups * GroupSize;
  // verilog_format: on

  typedef logic [Width-1:0] value_t;

  // ==========================================================================
  // First level: all pairs within each group
  // ==========================================================================

  logic   [PadValues-1:0] cand;
  value_t [PadValues-1:0] value;

  always_comb begin
    cand  = '0;
    value = '0;
    for (int unsigned i = 0; i < NumValues; i++) begin
      cand[i]  = cand_i[i];
      value[i] = value_i[i];
    end
  end

  logic   [NumGroups-1:0]                group_found;
  value_t [NumGroups-1:0]                group_min;
  logic   [NumGroups-1:0][GroupSize-1:0] group_win;

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    localparam int unsigned Base = g * GroupSize;

    // One compare per pair: ahead[i][j] for i < j, ties go to the lower index
    logic [GroupSize-1:0][GroupSize-1:0] ahead;

    always_comb begin
      ahead = '0;
      for (int unsigned i = 0; i < GroupSize; i++) begin
        for (int unsigned j = i + 1; j < GroupSize; j++) begin
          ahead[i][j] = value[Base+i] <= value[Base+j];
        end
      end

      for (int unsigned i = 0; i < GroupSize; i++) begin
        group_win[g][i] = cand[Base+i];
        for (int unsigned j = 0; j < GroupSize; j++) begin
          if (j > i) begin
            group_win[g][i] &= !cand[Base+j] || ahead[i][j];
          end
          if (j < i) begin
            group_win[g][i] &= !cand[Base+j] || !ahead[j][i];
          end
        end
      end

      group_min[g] = '0;
      for (int unsigned i = 0; i < GroupSize; i++) begin
        group_min[g] |= {Width{group_win[g][i]}} & value[Base+i];
      end
      group_found[g] = cand[Base+:GroupSize] != '0;
    end
  end

  logic   [NumGroups-1:0] group_found_q;
  value_t [NumGroups-1:0] group_min_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      group_found_q <= group_found;
      group_min_q   <= group_min;
    end
  end

  // ==========================================================================
  // Second level: all pairs across the group winners
  // ==========================================================================

  logic [NumGroups-1:0][NumGroups-1:0] final_ahead;
  logic [NumGroups-1:0]                final_win;

  always_comb begin
    final_ahead = '0;
    for (int unsigned i = 0; i < NumGroups; i++) begin
      for (int unsigned j = i + 1; j < NumGroups; j++) begin
        final_ahead[i][j] = group_min_q[i] <= group_min_q[j];
      end
    end

    for (int unsigned i = 0; i < NumGroups; i++) begin
      final_win[i] = group_found_q[i];
      for (int unsigned j = 0; j < NumGroups; j++) begin
        if (j > i) begin
          final_win[i] &= !group_found_q[j] || final_ahead[i][j];
        end
        if (j < i) begin
          final_win[i] &= !group_found_q[j] || !final_ahead[j][i];
        end
      end
    end

    min_o = '0;
    for (int unsigned i = 0; i < NumGroups; i++) begin
      min_o |= {Width{final_win[i]}} & group_min_q[i];
    end
    found_o = group_found_q != '0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (GroupSize > 0 && GroupSize <= NumValues)
    else $fatal(1, "ttc_simt_min_tree: GroupSize must be 1 to NumValues");
  end

  // Reference: the result is a candidate's value and no candidate is lower
  function automatic logic is_lowest(logic [NumValues-1:0] present,
                                     logic [NumValues-1:0][Width-1:0] values, value_t low);
    logic hit;
    logic under;
    hit   = 1'b0;
    under = 1'b0;
    for (int unsigned i = 0; i < NumValues; i++) begin
      hit   |= present[i] && values[i] == low;
      under |= present[i] && values[i] < low;
    end
    return hit && !under;
  endfunction

  for (genvar g = 0; g < NumGroups; g++) begin : g_assert_group
    a_group_win_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_i |-> $onehot0(group_win[g]) && (group_found[g] == (group_win[g] != '0)));
  end

  a_final_win_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |=> $onehot0(final_win) && (found_o == (final_win != '0)));

  a_found : assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |=> found_o == ($past(cand_i) != '0));

  a_lowest : assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |=> !found_o || is_lowest($past(cand_i), $past(value_i), min_o));
`endif
  // verilog_format: on

endmodule
