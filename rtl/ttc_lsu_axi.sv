// ============================================================================
// ttc_lsu_axi.sv
// AXI4 master request queues and response registers
// ============================================================================

module ttc_lsu_axi
  import ttc_lsu_pkg::*;
#(
  parameter ttc_lsu_cfg_t Cfg = ttc_lsu_pkg::LsuCfg
) (
  input  logic         clk_i,
  // The assertions sample the reset for disable iff
  /* verilator lint_off SYNCASYNCNET */
  input  logic         rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Read requests from the outstanding table
  input  logic         ar_push_i,
  input  lsu_ar_t      ar_i,
  output logic         ar_full_o,

  // Write requests from the outstanding table
  input  logic         aw_push_i,
  input  lsu_aw_t      aw_i,
  output logic         aw_full_o,

  // Registered responses
  output logic         r_valid_o,
  output lsu_r_t       r_o,
  output logic         b_valid_o,
  output lsu_b_t       b_o,

  // Read address
  output logic         m_axi_arvalid_o,
  input  logic         m_axi_arready_i,
  output axi_id_t      m_axi_arid_o,
  output lsu_addr_t    m_axi_araddr_o,
  output logic [7:0]   m_axi_arlen_o,
  output logic [2:0]   m_axi_arsize_o,
  output logic [1:0]   m_axi_arburst_o,

  // Read data
  input  logic         m_axi_rvalid_i,
  input  axi_id_t      m_axi_rid_i,
  input  sector_data_t m_axi_rdata_i,
  input  logic [1:0]   m_axi_rresp_i,
  // Every transfer is a single beat, so the last flag carries nothing
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic         m_axi_rlast_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Write address
  output logic         m_axi_awvalid_o,
  input  logic         m_axi_awready_i,
  output axi_id_t      m_axi_awid_o,
  output lsu_addr_t    m_axi_awaddr_o,
  output logic [7:0]   m_axi_awlen_o,
  output logic [2:0]   m_axi_awsize_o,
  output logic [1:0]   m_axi_awburst_o,

  // Write data
  output logic         m_axi_wvalid_o,
  input  logic         m_axi_wready_i,
  output sector_data_t m_axi_wdata_o,
  output sector_strb_t m_axi_wstrb_o,
  output logic         m_axi_wlast_o,

  // Write response
  input  logic         m_axi_bvalid_i,
  input  axi_id_t      m_axi_bid_i,
  input  logic [1:0]   m_axi_bresp_i,

  // Status
  output logic         idle_o
);

  // ==========================================================================
  // Read address queue
  // ==========================================================================

  logic    ar_valid;
  logic    ar_pop;
  lsu_ar_t ar_head;

  ttc_fifo #(
    .entry_t (lsu_ar_t),
    .Depth   (Cfg.AxiDepth)
  ) u_ar_queue (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (ar_push_i),
    .data_i  (ar_i),
    .full_o  (ar_full_o),
    .pop_i   (ar_pop),
    .valid_o (ar_valid),
    .data_o  (ar_head)
  );

  assign ar_pop = ar_valid && m_axi_arready_i;

  assign m_axi_arvalid_o = ar_valid;
  assign m_axi_arid_o    = ar_head.id;
  assign m_axi_araddr_o  = ar_head.addr;
  assign m_axi_arlen_o   = AxiLen;
  assign m_axi_arsize_o  = AxiSize;
  assign m_axi_arburst_o = AxiBurst;

  // ==========================================================================
  // Write address and data queue
  // ==========================================================================

  logic    aw_valid;
  logic    aw_pop;
  lsu_aw_t aw_head;
  logic    aw_taken_q;
  logic    w_taken_q;
  logic    aw_fire;
  logic    w_fire;
  logic    aw_done;
  logic    w_done;

  ttc_fifo #(
    .entry_t (lsu_aw_t),
    .Depth   (Cfg.AxiDepth)
  ) u_aw_queue (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (aw_push_i),
    .data_i  (aw_i),
    .full_o  (aw_full_o),
    .pop_i   (aw_pop),
    .valid_o (aw_valid),
    .data_o  (aw_head)
  );

  // AW and W of the head leave independently, and the entry stays until both
  // have gone
  assign m_axi_awvalid_o = aw_valid && !aw_taken_q;
  assign m_axi_wvalid_o  = aw_valid && !w_taken_q;

  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire  = m_axi_wvalid_o && m_axi_wready_i;
  assign aw_done = aw_taken_q || aw_fire;
  assign w_done  = w_taken_q || w_fire;
  assign aw_pop  = aw_valid && aw_done && w_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_taken_q <= 1'b0;
      w_taken_q  <= 1'b0;
    end else if (aw_pop) begin
      aw_taken_q <= 1'b0;
      w_taken_q  <= 1'b0;
    end else begin
      aw_taken_q <= aw_done;
      w_taken_q  <= w_done;
    end
  end

  assign m_axi_awid_o    = aw_head.id;
  assign m_axi_awaddr_o  = aw_head.addr;
  assign m_axi_awlen_o   = AxiLen;
  assign m_axi_awsize_o  = AxiSize;
  assign m_axi_awburst_o = AxiBurst;
  assign m_axi_wdata_o   = aw_head.data;
  assign m_axi_wstrb_o   = aw_head.strb;
  assign m_axi_wlast_o   = 1'b1;

  // ==========================================================================
  // Response registers
  // ==========================================================================

  // The top holds RREADY and BREADY high outside reset, so a valid beat is
  // always a handshake here
  logic   r_valid_q;
  lsu_r_t r_q;
  logic   b_valid_q;
  lsu_b_t b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid_i;
      b_valid_q <= m_axi_bvalid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i) begin
      r_q.id   <= m_axi_rid_i;
      r_q.data <= m_axi_rdata_i;
      r_q.resp <= m_axi_rresp_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_bvalid_i) begin
      b_q.id   <= m_axi_bid_i;
      b_q.resp <= m_axi_bresp_i;
    end
  end

  assign r_valid_o = r_valid_q;
  assign r_o       = r_q;
  assign b_valid_o = b_valid_q;
  assign b_o       = b_q;

  // ==========================================================================
  // Status
  // ==========================================================================

  assign idle_o = !ar_valid && !aw_valid && !r_valid_q && !b_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == LsuCfg)
    else $fatal(1, "ttc_lsu_axi: Cfg must be the package configuration");
  end

  a_ar_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o
      && $stable({m_axi_arid_o, m_axi_araddr_o}));

  a_aw_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o
      && $stable({m_axi_awid_o, m_axi_awaddr_o}));

  a_w_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o
      && $stable({m_axi_wdata_o, m_axi_wstrb_o}));

  a_ar_push_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_push_i |-> !ar_full_o);

  a_aw_push_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_push_i |-> !aw_full_o);

  // A taken channel stays quiet until its entry leaves
  a_aw_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire && !aw_pop |=> !m_axi_awvalid_o);

  a_w_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire && !aw_pop |=> !m_axi_wvalid_o);

  a_aw_pop_both : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_pop |-> aw_done && w_done);

  a_fixed_fields : assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arlen_o == AxiLen && m_axi_awlen_o == AxiLen
    && m_axi_arsize_o == AxiSize && m_axi_awsize_o == AxiSize
    && m_axi_arburst_o == AxiBurst && m_axi_awburst_o == AxiBurst && m_axi_wlast_o);

  a_idle_in_reset : assert property (@(posedge clk_i)
    !rst_ni |-> !m_axi_arvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o
      && !r_valid_o && !b_valid_o);

`ifndef FORMAL
  a_known_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({ar_push_i, aw_push_i, m_axi_rvalid_i, m_axi_bvalid_i})
    && !$isunknown({m_axi_arvalid_o, m_axi_awvalid_o, m_axi_wvalid_o})
    && (!m_axi_arvalid_o || !$isunknown(m_axi_arready_i))
    && (!m_axi_awvalid_o || !$isunknown(m_axi_awready_i))
    && (!m_axi_wvalid_o || !$isunknown(m_axi_wready_i))
    && (!m_axi_rvalid_i || !$isunknown(m_axi_rid_i)));
`endif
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
  // Both taken bits set would mean an entry that should have left
  a_taken_state : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(aw_taken_q && w_taken_q) && (!(aw_taken_q || w_taken_q) || aw_valid));
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
