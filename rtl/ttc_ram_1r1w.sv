// ============================================================================
// ttc_ram_1r1w.sv
// RAM with one read and one write port
// ============================================================================

module ttc_ram_1r1w #(
  parameter  int unsigned Width,
  parameter  int unsigned Depth,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                   clk_i,
  // verilator lint_off SYNCASYNCNET
  // verilator lint_off UNUSEDSIGNAL
  // Assertions sample rst_ni for disable iff. Only the macro body has a
  // control flop to reset.
  input  logic                   rst_ni,
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on SYNCASYNCNET

  // Read port
  input  logic                   rd_en_i,
  input  logic [AddrWidth-1:0]   rd_addr_i,
  output logic [Width-1:0]       rd_data_o,

  // Write port
  input  logic                   wr_en_i,
  input  logic [AddrWidth-1:0]   wr_addr_i,
  input  logic [Width-1:0]       wr_data_i
);

  // The array has no reset and holds unknown values until written.

`ifdef TTC_ASAP7_MACROS

  // ==========================================================================
  // ASAP7 register file macros, a grid wide and deep enough for the array
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned MacroWidth     = 46;
  localparam int unsigned MacroDepth     = 32;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned NumWide        = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned NumDeep        = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned DeepWidth      = (NumDeep > 1) ? $clog2(NumDeep) : 1;
  localparam int unsigned GridWidth      = NumWide * MacroWidth;
  localparam int unsigned FullAddrWidth  = MacroAddrWidth + DeepWidth;
  // verilog_format: on

  typedef logic [MacroWidth-1:0] macro_word_t;

  logic        [FullAddrWidth-1:0]              rd_addr_full;
  logic        [FullAddrWidth-1:0]              wr_addr_full;
  logic        [MacroAddrWidth-1:0]             rd_macro_addr;
  logic        [MacroAddrWidth-1:0]             wr_macro_addr;
  logic        [DeepWidth-1:0]                  rd_deep;
  logic        [DeepWidth-1:0]                  wr_deep;
  logic        [DeepWidth-1:0]                  rd_deep_q;
  logic        [GridWidth-1:0]                  wr_data_grid;
  macro_word_t [NumDeep-1:0][NumWide-1:0]       macro_rdata;
  // verilator lint_off UNUSEDSIGNAL
  // The pad bits of the last column are never read
  logic        [GridWidth-1:0]                  rd_data_grid;
  // verilator lint_on UNUSEDSIGNAL

  // Address split
  assign rd_addr_full  = FullAddrWidth'(rd_addr_i);
  assign wr_addr_full  = FullAddrWidth'(wr_addr_i);
  assign rd_macro_addr = rd_addr_full[MacroAddrWidth-1:0];
  assign wr_macro_addr = wr_addr_full[MacroAddrWidth-1:0];
  assign rd_deep       = rd_addr_full[FullAddrWidth-1:MacroAddrWidth];
  assign wr_deep       = wr_addr_full[FullAddrWidth-1:MacroAddrWidth];

  // Pad bits of the last column are written as zero
  assign wr_data_grid = GridWidth'(wr_data_i);

  // Only the addressed row of macros is enabled, so the other rows hold their
  // read data for the output mux.
  for (genvar d = 0; d < NumDeep; d++) begin : g_deep
    logic row_rd_en;
    logic row_wr_en;

    assign row_rd_en = rd_en_i && (rd_deep == DeepWidth'(d));
    assign row_wr_en = wr_en_i && (wr_deep == DeepWidth'(d));

    for (genvar c = 0; c < NumWide; c++) begin : g_wide
      fakeregfile_32x46 u_macro (
        .rdata_out (macro_rdata[d][c]),
        .raddr_in  (rd_macro_addr),
        .ren_in    (row_rd_en),
        .wdata_in  (wr_data_grid[c*MacroWidth+:MacroWidth]),
        .waddr_in  (wr_macro_addr),
        .wen_in    (row_wr_en),
        .wmask_in  ({MacroWidth{1'b1}}),
        .rclk      (clk_i),
        .wclk      (clk_i)
      );
    end
  end

  // Row of the last read
  if (NumDeep > 1) begin : g_deep_sel
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_deep_q <= '0;
      end else if (rd_en_i) begin
        rd_deep_q <= rd_deep;
      end
    end
  end else begin : g_one_row
    assign rd_deep_q = '0;
  end

  // Read mux, safe for a row count that is not a power of two
  always_comb begin
    rd_data_grid = macro_rdata[0];
    for (int unsigned d = 1; d < NumDeep; d++) begin
      if (rd_deep_q == DeepWidth'(d)) begin
        rd_data_grid = macro_rdata[d];
      end
    end
  end

  assign rd_data_o = rd_data_grid[Width-1:0];

`else

  // ==========================================================================
  // Behavioural array
  // ==========================================================================

  logic [Width-1:0] mem_q [Depth];
  logic [Width-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Width > 0 && Depth > 1)
    else $fatal(1, "ttc_ram_1r1w: Width must be positive and Depth at least 2");
  end

  // A read and a write of one row in the same cycle return undefined data in
  // the macros, so the users must keep them apart.
  a_read_write_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_en_i && wr_en_i |-> rd_addr_i != wr_addr_i);

  a_read_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_en_i |-> {1'b0, rd_addr_i} < (AddrWidth + 1)'(Depth));

  a_write_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_en_i |-> {1'b0, wr_addr_i} < (AddrWidth + 1)'(Depth));

`ifndef FORMAL
  a_known_control : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({rd_en_i, wr_en_i})
    && (!rd_en_i || !$isunknown(rd_addr_i))
    && (!wr_en_i || !$isunknown(wr_addr_i)));

  a_read_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !rd_en_i |=> $stable(rd_data_o));
`endif
`endif
// verilog_format: on

endmodule
