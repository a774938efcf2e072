// ============================================================================
// ttc_simt_state.sv
// Thread and barrier state RAMs, one row per warp
// ============================================================================

module ttc_simt_state
  import ttc_simt_pkg::*;
#(
  parameter ttc_simt_cfg_t Cfg = ttc_simt_pkg::SimtCfg
) (
  input  logic         clk_i,
  // verilator lint_off SYNCASYNCNET
  // The RAMs and the assertions sample the reset for disable iff
  input  logic         rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Read, rows one cycle later
  input  logic         rd_en_i,
  input  simt_warp_t   rd_warp_i,
  output thread_row_t  rd_threads_o,
  output barrier_row_t rd_barriers_o,

  // Write
  input  logic         wr_en_i,
  input  simt_warp_t   wr_warp_i,
  input  thread_row_t  wr_threads_i,
  input  barrier_row_t wr_barriers_i
);

  // verilog_format: off
  localparam int unsigned NumWarps        = Cfg.NumWarps;
  localparam int unsigned ThreadRowWidth  = $bits(thread_row_t);
  localparam int unsigned BarrierRowWidth = $bits(barrier_row_t);
  // verilog_format: on

  // ==========================================================================
  // Thread rows
  // ==========================================================================

  ttc_ram_1r1w #(
    .Width (ThreadRowWidth),
    .Depth (NumWarps)
  ) u_threads (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rd_en_i   (rd_en_i),
    .rd_addr_i (rd_warp_i),
    .rd_data_o (rd_threads_o),
    .wr_en_i   (wr_en_i),
    .wr_addr_i (wr_warp_i),
    .wr_data_i (wr_threads_i)
  );

  // ==========================================================================
  // Barrier rows
  // ==========================================================================

  ttc_ram_1r1w #(
    .Width (BarrierRowWidth),
    .Depth (NumWarps)
  ) u_barriers (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rd_en_i   (rd_en_i),
    .rd_addr_i (rd_warp_i),
    .rd_data_o (rd_barriers_o),
    .wr_en_i   (wr_en_i),
    .wr_addr_i (wr_warp_i),
    .wr_data_i (wr_barriers_i)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (NumWarps == SimtCfg.NumWarps)
    else $fatal(1, "ttc_simt_state: Cfg must be the package configuration");
  end

  // Rows written since reset. A reset frees every warp, so a row is read only
  // after the launch that follows the reset has written it.
  logic [NumWarps-1:0] row_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_written_q <= '0;
    end else if (wr_en_i) begin
      row_written_q[wr_warp_i] <= 1'b1;
    end
  end

  a_read_after_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_en_i |-> row_written_q[rd_warp_i]);
`endif
// verilog_format: on

endmodule
