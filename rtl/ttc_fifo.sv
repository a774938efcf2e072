// ============================================================================
// ttc_fifo.sv
// Flop-based FIFO with enabled entry loads
// ============================================================================

module ttc_fifo #(
  parameter type         entry_t = logic,
  parameter int unsigned Depth   = 2
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic   push_i,
  input  entry_t data_i,
  output logic   full_o,

  input  logic   pop_i,
  output logic   valid_o,
  output entry_t data_o
);

  // verilog_format: off
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam ptr_t LastPtr = ptr_t'(Depth - 1);
  localparam count_t FullCount = count_t'(Depth);
  // verilog_format: on

  // ==========================================================================
  // Storage
  // ==========================================================================

  entry_t [Depth-1:0] entry_q;
  ptr_t               write_ptr_q;
  ptr_t               read_ptr_q;
  count_t             count_q;

  for (genvar e = 0; e < Depth; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (push_i && (write_ptr_q == ptr_t'(e))) begin
        entry_q[e] <= data_i;
      end
    end
  end

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + ptr_t'(1);
      end
      if (pop_i) begin
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + ptr_t'(1);
      end
      if (push_i != pop_i) begin
        count_q <= push_i ? count_q + count_t'(1) : count_q - count_t'(1);
      end
    end
  end

  assign full_o  = (count_q == FullCount);
  assign valid_o = (count_q != '0);
  // Read mux, safe for a depth that is not a power of two
  always_comb begin
    data_o = entry_q[0];
    for (int unsigned e = 1; e < Depth; e++) begin
      if (read_ptr_q == ptr_t'(e)) begin
        data_o = entry_q[e];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Depth > 0)
    else $fatal(1, "ttc_fifo: Depth must be at least 1");
  end

  a_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> !full_o);

  a_no_underflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i |-> valid_o);

  a_count_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= FullCount);

  a_head_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && !pop_i |=> valid_o && $stable(data_o));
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
  // The write pointer leads the read pointer by the count
  logic [PtrWidth:0] write_lead;

  always_comb begin
    write_lead = {1'b0, read_ptr_q} + (PtrWidth + 1)'(count_q);
    if (write_lead >= (PtrWidth + 1)'(Depth)) begin
      write_lead = write_lead - (PtrWidth + 1)'(Depth);
    end
  end

  a_count_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= FullCount && write_ptr_q == write_lead[PtrWidth-1:0]);
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
