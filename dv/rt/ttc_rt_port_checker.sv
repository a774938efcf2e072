// ============================================================================
// ttc_rt_port_checker.sv
// Handshake assertions on the traversal unit's ports
// ============================================================================

module ttc_rt_port_checker
  import ttc_rt_pkg::*;
(
  input logic                    clk_i,
  input logic                    in_reset_i,
  input logic                    req_valid_i,
  input logic                    req_ready_i,
  input rt_req_t                 req_i,
  input logic                    resp_valid_i,
  input logic                    resp_ready_i,
  input rt_resp_t                resp_i,
  input logic                    arvalid_i,
  input logic                    arready_i,
  input slot_t                   arid_i,
  input rt_addr_t                araddr_i,
  input logic [7:0]              arlen_i,
  input logic [2:0]              arsize_i,
  input logic [1:0]              arburst_i,
  input logic                    rvalid_i,
  input logic                    rready_i,
  input slot_t                   rid_i,
  input rt_beat_data_t           rdata_i,
  input logic [1:0]              rresp_i,
  input logic                    rlast_i,
  input logic                    psel_i,
  input logic                    penable_i,
  input logic                    pwrite_i,
  input logic [ApbAddrWidth-1:0] paddr_i,
  input logic [ApbDataWidth-1:0] prdata_i,
  input logic                    pready_i,
  input logic                    pslverr_i,
  input logic                    irq_i
);

  // verilog_format: off
  localparam int unsigned LongestLen = 2 * RtCfg.MaxLeafTriangles - 1;
  // verilog_format: on

  int unsigned failures = 0;

  function automatic void failed(string message);
    failures++;
    $error("port check: %s", message);
  endfunction

  // verilog_format: off

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_reset_quiet : assert property (@(posedge clk_i)
    in_reset_i |-> !req_ready_i && !resp_valid_i && !arvalid_i && !rready_i && !pready_i)
    else failed("a port is ready or valid in reset");

  a_rready_high : assert property (@(posedge clk_i) disable iff (in_reset_i)
    rready_i)
    else failed("RREADY low outside reset");

  a_known : assert property (@(posedge clk_i) disable iff (in_reset_i)
    !$isunknown({req_ready_i, resp_valid_i, arvalid_i, rready_i, pready_i, irq_i}))
    else failed("a ready, valid or interrupt output is unknown");

  // ==========================================================================
  // Ray requests, driven by the testbench
  // ==========================================================================

  a_req_hold : assert property (@(posedge clk_i) disable iff (in_reset_i)
    req_valid_i && !req_ready_i |=> req_valid_i && $stable(req_i))
    else failed("the testbench withdrew or changed a request");

  // ==========================================================================
  // Responses
  // ==========================================================================

  a_resp_hold : assert property (@(posedge clk_i) disable iff (in_reset_i)
    resp_valid_i && !resp_ready_i |=> resp_valid_i && $stable(resp_i))
    else failed("a stalled response was withdrawn or changed");

  a_resp_known : assert property (@(posedge clk_i) disable iff (in_reset_i)
    resp_valid_i |-> !$isunknown(resp_i))
    else failed("a response has unknown bits");

  a_resp_error : assert property (@(posedge clk_i) disable iff (in_reset_i)
    resp_valid_i |-> resp_i.error <= ErrStepLimit && !(resp_i.occluded && resp_i.error != ErrNone))
    else failed("a response has an unknown error kind or is occluded with an error");

  a_resp_triangle : assert property (@(posedge clk_i) disable iff (in_reset_i)
    resp_valid_i && !resp_i.occluded |-> resp_i.triangle == '0)
    else failed("a response that is not occluded names a triangle");

  // ==========================================================================
  // AR
  // ==========================================================================

  a_ar_hold : assert property (@(posedge clk_i) disable iff (in_reset_i)
    arvalid_i && !arready_i |=> arvalid_i && $stable({arid_i, araddr_i, arlen_i, arsize_i, arburst_i}))
    else failed("a stalled AR was withdrawn or changed");

  a_ar_known : assert property (@(posedge clk_i) disable iff (in_reset_i)
    arvalid_i |-> !$isunknown({arid_i, araddr_i, arlen_i, arsize_i, arburst_i}))
    else failed("an AR has unknown bits");

  a_ar_size : assert property (@(posedge clk_i) disable iff (in_reset_i)
    arvalid_i |-> arsize_i == AxiSize && arburst_i == AxiBurst)
    else failed("an AR is not an INCR burst of 32-byte beats");

  a_ar_len : assert property (@(posedge clk_i) disable iff (in_reset_i)
    arvalid_i |-> arlen_i[0] && arlen_i <= 8'(LongestLen))
    else failed("an AR length is neither a node nor a leaf");

  a_ar_align : assert property (@(posedge clk_i) disable iff (in_reset_i)
    arvalid_i |-> araddr_i[LeafAddrLsb-1:0] == '0 &&
                  32'(araddr_i[11:0]) + BeatBytes * (32'(arlen_i) + 1) <= PageBytes)
    else failed("an AR is misaligned or crosses 4 KiB");

  // ==========================================================================
  // R, driven by the testbench
  // ==========================================================================

  a_r_hold : assert property (@(posedge clk_i) disable iff (in_reset_i)
    rvalid_i && !rready_i |=> rvalid_i && $stable({rid_i, rdata_i, rresp_i, rlast_i}))
    else failed("the testbench withdrew or changed an R beat");

  // ==========================================================================
  // APB
  // ==========================================================================

  a_apb_access : assert property (@(posedge clk_i) disable iff (in_reset_i)
    psel_i && !penable_i |=> psel_i && penable_i && $stable({pwrite_i, paddr_i}))
    else failed("an APB setup phase was not followed by its access phase");

  a_apb_known : assert property (@(posedge clk_i) disable iff (in_reset_i)
    psel_i && penable_i && pready_i |-> !$isunknown(pslverr_i) &&
                                        (pwrite_i || !$isunknown(prdata_i)))
    else failed("an APB response has unknown bits");

  // verilog_format: on

endmodule
