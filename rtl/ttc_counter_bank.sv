// ============================================================================
// ttc_counter_bank.sv
// Event counters with latched high halves
// ============================================================================

module ttc_counter_bank #(
  parameter int unsigned NumCounters  = 1,
  parameter int unsigned CounterWidth = 64,
  parameter int unsigned IncWidth     = 1,
  parameter int unsigned DataWidth    = 32,

  localparam int unsigned IndexWidth = (NumCounters > 1) ? $clog2(NumCounters) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // Events
  input logic                                clear_i,
  input logic [NumCounters-1:0][IncWidth-1:0] increment_i,

  // Read port
  input  logic                  read_i,
  input  logic [IndexWidth-1:0] read_index_i,
  input  logic                  read_high_i,
  output logic [ DataWidth-1:0] read_data_o
);

  // verilog_format: off
  localparam bit          HasHighHalf = CounterWidth > DataWidth;
  localparam int unsigned LowWidth    = HasHighHalf ? DataWidth : CounterWidth;
  localparam int unsigned HighWidth   = HasHighHalf ? CounterWidth - DataWidth : 1;

  typedef logic [DataWidth-1:0] data_t;
  typedef logic [LowWidth-1:0]  low_t;
  typedef logic [HighWidth-1:0] high_t;
  // verilog_format: on

  // ==========================================================================
  // Counters and high-half latches
  // ==========================================================================

  // The low half adds the increment and registers its carry, and the high
  // half takes the carry one cycle later, because a 64-bit add in one cycle
  // missed the clock at the slow corner. The counter value is the high half
  // plus the pending carry, which is what a low-half read latches.
  low_t  [NumCounters-1:0] low_q;
  data_t [NumCounters-1:0] low_word;
  data_t [NumCounters-1:0] high_word;

  for (genvar c = 0; c < NumCounters; c++) begin : g_counter
    logic [LowWidth:0] low_sum;

    assign low_sum = {1'b0, low_q[c]} + (LowWidth + 1)'(increment_i[c]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_q[c] <= '0;
      end else if (clear_i) begin
        low_q[c] <= '0;
      end else if (increment_i[c] != '0) begin
        low_q[c] <= low_sum[LowWidth-1:0];
      end
    end

    assign low_word[c] = data_t'(low_q[c]);

    if (HasHighHalf) begin : g_high
      logic  carry_q;
      high_t high_q;
      high_t high_now;
      high_t high_latch_q;
      logic  latch;

      assign high_now = high_q + high_t'(carry_q);
      assign latch    = read_i && !read_high_i && (read_index_i == IndexWidth'(c));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          carry_q      <= 1'b0;
          high_q       <= '0;
          high_latch_q <= '0;
        end else if (clear_i) begin
          carry_q      <= 1'b0;
          high_q       <= '0;
          high_latch_q <= '0;
        end else begin
          carry_q <= low_sum[LowWidth];
          if (carry_q) begin
            high_q <= high_now;
          end
          if (latch) begin
            high_latch_q <= high_now;
          end
        end
      end

      assign high_word[c] = data_t'(high_latch_q);
    end else begin : g_no_high
      // Counters no wider than the data word wrap, so their carry is
      // dropped, and no read latches anything
      /* verilator lint_off UNUSEDSIGNAL */
      logic carry_unused;
      logic read_unused;
      assign carry_unused = low_sum[LowWidth];
      assign read_unused  = read_i;
      /* verilator lint_on UNUSEDSIGNAL */

      assign high_word[c] = '0;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_comb begin
    read_data_o = '0;
    for (int c = 0; c < NumCounters; c++) begin
      if (read_index_i == IndexWidth'(c)) begin
        read_data_o = read_high_i ? high_word[c] : low_word[c];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (CounterWidth <= 2 * DataWidth)
    else $fatal(1, "ttc_counter_bank: a counter must fit two data words");
    assert (IncWidth <= LowWidth)
    else $fatal(1, "ttc_counter_bank: an increment must fit the low half");
  end
`endif
  // verilog_format: on

endmodule
