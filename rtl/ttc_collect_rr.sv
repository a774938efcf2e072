// ============================================================================
// ttc_collect_rr.sv
// Round-robin pick of two requesters
// ============================================================================

module ttc_collect_rr #(
  parameter int unsigned NumReq = 8
) (
  input  logic              clk_i,
  // The assertions sample the reset in their disable condition.
  // verilator lint_off SYNCASYNCNET
  input  logic              rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic [NumReq-1:0] req_i,
  input  logic [NumReq-1:0] take_i,
  output logic [NumReq-1:0] first_o,
  output logic [NumReq-1:0] second_o
);

  // Requesters at or above the pointer go first
  logic [NumReq-1:0] high_q;
  logic [NumReq-1:0] high_d;
  logic [NumReq-1:0] rest;
  logic [NumReq-1:0] last;

  function automatic logic [NumReq-1:0] lowest(logic [NumReq-1:0] vector);
    return vector & (~vector + NumReq'(1));
  endfunction

  // Two picks in rotated order
  always_comb begin
    if (|(req_i & high_q)) begin
      first_o = lowest(req_i & high_q);
    end else begin
      first_o = lowest(req_i);
    end

    rest = req_i & ~first_o;
    if (|(rest & high_q)) begin
      second_o = lowest(rest & high_q);
    end else begin
      second_o = lowest(rest);
    end
  end

  // Pointer moves past the last requester taken
  always_comb begin
    last   = |(take_i & second_o) ? second_o : first_o;
    high_d = ~((last - NumReq'(1)) | last);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q <= '1;
    end else if (|take_i) begin
      high_q <= high_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_take_picked : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take_i & ~(first_o | second_o)) == '0);
  a_take_first  : assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i == '0 || (take_i & first_o) != '0);

  // The pointer mask is every requester from one index upward, or none
  a_high_suffix : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (high_q + lowest(high_q)) == '0);
`endif
// verilog_format: on

endmodule
