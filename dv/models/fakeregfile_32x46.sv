// ============================================================================
// fakeregfile_32x46.sv
// Simulation model of the ASAP7 32x46 register file macro
// ============================================================================

module fakeregfile_32x46 (
  output logic [45:0] rdata_out,
  input  logic [4:0]  raddr_in,
  input  logic        ren_in,
  input  logic [45:0] wdata_in,
  input  logic [4:0]  waddr_in,
  input  logic        wen_in,
  input  logic [45:0] wmask_in,
  input  logic        rclk,
  input  logic        wclk
);

  logic [45:0] mem_q[32];

  // A write replaces the masked bits and keeps the others
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // rdata_out changes only on a read
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

`ifndef SYNTHESIS
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && ($isunknown(waddr_in) || $isunknown(wmask_in)))) begin
      $error("fakeregfile_32x46: unknown write control wen_in=%b waddr_in=%h wmask_in=%h", wen_in,
             waddr_in, wmask_in);
    end
  end

  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      $error("fakeregfile_32x46: unknown read control ren_in=%b raddr_in=%h", ren_in, raddr_in);
    end
  end
`endif

endmodule
