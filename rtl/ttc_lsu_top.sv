// ============================================================================
// ttc_lsu_top.sv
// Coalescing load-store unit
// ============================================================================

module ttc_lsu_top
  import ttc_lsu_pkg::*;
#(
  parameter ttc_lsu_cfg_t Cfg   = ttc_lsu_pkg::LsuCfg,
  parameter type          req_t = ttc_lsu_pkg::lsu_req_t,
  parameter type          wb_t  = ttc_lsu_pkg::lsu_wb_t
) (
  input  logic                        clk_i,
  // The reset also gates outputs and disables assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic                        rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Requests
  input  logic                        req_valid_i,
  output logic                        req_ready_o,
  input  req_t                        req_i,

  // Writeback
  output logic                        wb_valid_o,
  input  logic                        wb_ready_i,
  output wb_t                         wb_o,

  // AXI4 master, read address
  output logic                        m_axi_arvalid_o,
  input  logic                        m_axi_arready_i,
  output axi_id_t                     m_axi_arid_o,
  output lsu_addr_t                   m_axi_araddr_o,
  output logic [7:0]                  m_axi_arlen_o,
  output logic [2:0]                  m_axi_arsize_o,
  output logic [1:0]                  m_axi_arburst_o,

  // Read data
  input  logic                        m_axi_rvalid_i,
  // Both response readies are the synchronized reset
  /* verilator lint_off SYNCASYNCNET */
  output logic                        m_axi_rready_o,
  /* verilator lint_on SYNCASYNCNET */
  input  axi_id_t                     m_axi_rid_i,
  input  sector_data_t                m_axi_rdata_i,
  input  logic [1:0]                  m_axi_rresp_i,
  input  logic                        m_axi_rlast_i,

  // Write address
  output logic                        m_axi_awvalid_o,
  input  logic                        m_axi_awready_i,
  output axi_id_t                     m_axi_awid_o,
  output lsu_addr_t                   m_axi_awaddr_o,
  output logic [7:0]                  m_axi_awlen_o,
  output logic [2:0]                  m_axi_awsize_o,
  output logic [1:0]                  m_axi_awburst_o,

  // Write data
  output logic                        m_axi_wvalid_o,
  input  logic                        m_axi_wready_i,
  output sector_data_t                m_axi_wdata_o,
  output sector_strb_t                m_axi_wstrb_o,
  output logic                        m_axi_wlast_o,

  // Write response
  input  logic                        m_axi_bvalid_i,
  /* verilator lint_off SYNCASYNCNET */
  output logic                        m_axi_bready_o,
  /* verilator lint_on SYNCASYNCNET */
  input  axi_id_t                     m_axi_bid_i,
  input  logic [1:0]                  m_axi_bresp_i,

  // Configuration
  input  logic                        psel_i,
  input  logic                        penable_i,
  input  logic                        pwrite_i,
  input  logic [ApbAddrWidth-1:0]     paddr_i,
  input  logic [ApbDataWidth-1:0]     pwdata_i,
  input  logic [ApbDataWidth/8-1:0]   pstrb_i,
  input  logic [2:0]                  pprot_i,
  output logic [ApbDataWidth-1:0]     prdata_o,
  // APB ready is the synchronized reset, which also resets the flops
  /* verilator lint_off SYNCASYNCNET */
  output logic                        pready_o,
  /* verilator lint_on SYNCASYNCNET */
  output logic                        pslverr_o,
  output logic                        irq_o
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;

  ttc_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // ==========================================================================
  // Wires between units
  // ==========================================================================

  logic            intake_ready;

  logic            shared_valid;
  logic            shared_ready;
  lsu_shared_op_t  shared_op;

  logic            global_valid;
  logic            global_ready;
  lsu_global_op_t  global_op;

  logic            fence_valid;
  logic            fence_ready;
  lsu_warp_t       fence_warp;

  logic            smem_result_valid;
  logic            smem_result_ready;
  lsu_result_t     smem_result;
  lsu_count_ev_t   smem_done;

  logic            slot_free;
  slot_t           slot_id;
  logic            slot_alloc;
  lsu_slot_info_t  slot_info;
  logic            slot_fin;
  slot_t           slot_fin_id;
  lsu_count_ev_t   store_fin;

  logic            sreq_valid;
  logic            sreq_ready;
  lsu_sector_req_t sreq;

  logic            ar_push;
  lsu_ar_t         ar_entry;
  logic            ar_full;
  logic            aw_push;
  lsu_aw_t         aw_entry;
  logic            aw_full;

  logic            r_valid;
  lsu_r_t          r_beat;
  logic            b_valid;
  lsu_b_t          b_resp;

  logic            read_alloc;
  slot_t           read_alloc_slot;
  logic            beat_valid;
  lsu_beat_t       beat;
  lsu_count_ev_t   write_alloc;
  lsu_count_ev_t   write_done;

  logic            gather_result_valid;
  logic            gather_result_ready;
  lsu_result_t     gather_result;

  logic            wb_valid;
  lsu_count_ev_t   wb_done;

  logic            idle_intake;
  logic            idle_smem;
  logic            idle_coalesce;
  logic            idle_track;
  logic            idle_axi;
  logic            idle_gather;
  logic            idle_wb;
  logic            idle;

  logic                        arvalid;
  logic                        awvalid;
  logic                        wvalid;

  lsu_stat_t                   stat_intake;
  lsu_stat_t                   stat_smem;
  lsu_stat_t                   stat_coalesce;
  lsu_stat_t                   stat_track;
  lsu_stat_t                   stat_wb;
  lsu_stat_t                   stat;

  logic      [NumErrors-1:0]   err_set_intake;
  lsu_warp_t [NumErrors-1:0]   err_warp_intake;
  logic      [NumErrors-1:0]   err_set_track;
  lsu_warp_t [NumErrors-1:0]   err_warp_track;
  logic      [NumErrors-1:0]   err_set;
  lsu_warp_t [NumErrors-1:0]   err_warp;

  // ==========================================================================
  // Intake
  // ==========================================================================

  ttc_lsu_intake #(
    .Cfg   (Cfg),
    .req_t (req_t)
  ) u_intake (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .req_valid_i      (req_valid_i),
    .req_ready_o      (intake_ready),
    .req_i            (req_i),
    .shared_valid_o   (shared_valid),
    .shared_ready_i   (shared_ready),
    .shared_o         (shared_op),
    .global_valid_o   (global_valid),
    .global_ready_i   (global_ready),
    .global_o         (global_op),
    .fence_valid_o    (fence_valid),
    .fence_ready_i    (fence_ready),
    .fence_warp_o     (fence_warp),
    .shared_done_i    (smem_done),
    .wb_done_i        (wb_done),
    .store_fin_i      (store_fin),
    .write_alloc_i    (write_alloc),
    .write_done_i     (write_done),
    .idle_o           (idle_intake),
    .stat_o           (stat_intake),
    .err_set_o        (err_set_intake),
    .err_warp_o       (err_warp_intake)
  );

  // No port takes a transfer while the unit is in reset
  assign req_ready_o = intake_ready && rst_n;

  // ==========================================================================
  // Shared memory
  // ==========================================================================

  ttc_lsu_smem #(
    .Cfg (Cfg)
  ) u_smem (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .op_valid_i     (shared_valid),
    .op_ready_o     (shared_ready),
    .op_i           (shared_op),
    .result_valid_o (smem_result_valid),
    .result_ready_i (smem_result_ready),
    .result_o       (smem_result),
    .done_o         (smem_done),
    .idle_o         (idle_smem),
    .stat_o         (stat_smem)
  );

  // ==========================================================================
  // Global path
  // ==========================================================================

  ttc_lsu_coalesce #(
    .Cfg (Cfg)
  ) u_coalesce (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .op_valid_i    (global_valid),
    .op_ready_o    (global_ready),
    .op_i          (global_op),
    .slot_free_i   (slot_free),
    .slot_id_i     (slot_id),
    .slot_alloc_o  (slot_alloc),
    .slot_info_o   (slot_info),
    .sreq_valid_o  (sreq_valid),
    .sreq_ready_i  (sreq_ready),
    .sreq_o        (sreq),
    .slot_fin_o    (slot_fin),
    .slot_fin_id_o (slot_fin_id),
    .store_fin_o   (store_fin),
    .idle_o        (idle_coalesce),
    .stat_o        (stat_coalesce)
  );

  ttc_lsu_track #(
    .Cfg (Cfg)
  ) u_track (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .sreq_valid_i      (sreq_valid),
    .sreq_ready_o      (sreq_ready),
    .sreq_i            (sreq),
    .ar_push_o         (ar_push),
    .ar_o              (ar_entry),
    .ar_full_i         (ar_full),
    .aw_push_o         (aw_push),
    .aw_o              (aw_entry),
    .aw_full_i         (aw_full),
    .r_arrive_i        (m_axi_rvalid_i),
    .r_arrive_id_i     (m_axi_rid_i),
    .r_valid_i         (r_valid),
    .r_i               (r_beat),
    .b_valid_i         (b_valid),
    .b_i               (b_resp),
    .read_alloc_o      (read_alloc),
    .read_alloc_slot_o (read_alloc_slot),
    .beat_valid_o      (beat_valid),
    .beat_o            (beat),
    .write_alloc_o     (write_alloc),
    .write_done_o      (write_done),
    .idle_o            (idle_track),
    .stat_o            (stat_track),
    .err_set_o         (err_set_track),
    .err_warp_o        (err_warp_track)
  );

  ttc_lsu_axi #(
    .Cfg (Cfg)
  ) u_axi (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .ar_push_i       (ar_push),
    .ar_i            (ar_entry),
    .ar_full_o       (ar_full),
    .aw_push_i       (aw_push),
    .aw_i            (aw_entry),
    .aw_full_o       (aw_full),
    .r_valid_o       (r_valid),
    .r_o             (r_beat),
    .b_valid_o       (b_valid),
    .b_o             (b_resp),
    .m_axi_arvalid_o (arvalid),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .m_axi_awvalid_o (awvalid),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_wvalid_o  (wvalid),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .idle_o          (idle_axi)
  );

  // Responses never wait outside reset
  assign m_axi_arvalid_o = arvalid && rst_n;
  assign m_axi_awvalid_o = awvalid && rst_n;
  assign m_axi_wvalid_o  = wvalid && rst_n;
  assign m_axi_rready_o  = rst_n;
  assign m_axi_bready_o  = rst_n;

  ttc_lsu_gather #(
    .Cfg (Cfg)
  ) u_gather (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .slot_free_o       (slot_free),
    .slot_id_o         (slot_id),
    .slot_alloc_i      (slot_alloc),
    .slot_info_i       (slot_info),
    .read_alloc_i      (read_alloc),
    .read_alloc_slot_i (read_alloc_slot),
    .slot_fin_i        (slot_fin),
    .slot_fin_id_i     (slot_fin_id),
    .beat_valid_i      (beat_valid),
    .beat_i            (beat),
    .result_valid_o    (gather_result_valid),
    .result_ready_i    (gather_result_ready),
    .result_o          (gather_result),
    .idle_o            (idle_gather)
  );

  // ==========================================================================
  // Writeback
  // ==========================================================================

  ttc_lsu_wb #(
    .Cfg  (Cfg),
    .wb_t (wb_t)
  ) u_wb (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .shared_valid_i (smem_result_valid),
    .shared_ready_o (smem_result_ready),
    .shared_i       (smem_result),
    .global_valid_i (gather_result_valid),
    .global_ready_o (gather_result_ready),
    .global_i       (gather_result),
    .fence_valid_i  (fence_valid),
    .fence_ready_o  (fence_ready),
    .fence_warp_i   (fence_warp),
    .wb_valid_o     (wb_valid),
    .wb_ready_i     (wb_ready_i),
    .wb_o           (wb_o),
    .done_o         (wb_done),
    .idle_o         (idle_wb),
    .stat_o         (stat_wb)
  );

  assign wb_valid_o = wb_valid && rst_n;

  // ==========================================================================
  // Registers
  // ==========================================================================

  // Each unit drives only its own statistics and error kinds, and zero in
  // the others
  assign stat     = stat_intake | stat_smem | stat_coalesce | stat_track | stat_wb;
  assign err_set  = err_set_intake | err_set_track;
  assign err_warp = err_warp_intake | err_warp_track;
  assign idle     = idle_intake && idle_smem && idle_coalesce && idle_track && idle_axi
                 && idle_gather && idle_wb;

  ttc_lsu_csr #(
    .Cfg (Cfg)
  ) u_csr (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .psel_i     (psel_i),
    .penable_i  (penable_i),
    .pwrite_i   (pwrite_i),
    .paddr_i    (paddr_i),
    .pwdata_i   (pwdata_i),
    .pstrb_i    (pstrb_i),
    .pprot_i    (pprot_i),
    .prdata_o   (prdata_o),
    .pslverr_o  (pslverr_o),
    .idle_i     (idle),
    .stat_i     (stat),
    .err_set_i  (err_set),
    .err_warp_i (err_warp),
    .irq_o      (irq_o)
  );

  assign pready_o = rst_n;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_req_held : assert property (@(posedge clk_i) disable iff (!rst_n)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i));

  a_wb_held : assert property (@(posedge clk_i) disable iff (!rst_n)
    wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(wb_o));

  a_ar_held : assert property (@(posedge clk_i) disable iff (!rst_n)
    m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o
      && $stable({m_axi_arid_o, m_axi_araddr_o}));

  a_aw_held : assert property (@(posedge clk_i) disable iff (!rst_n)
    m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o
      && $stable({m_axi_awid_o, m_axi_awaddr_o}));

  a_w_held : assert property (@(posedge clk_i) disable iff (!rst_n)
    m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o
      && $stable({m_axi_wdata_o, m_axi_wstrb_o}));

  a_no_take_in_reset : assert property (@(posedge clk_i)
    !rst_n |-> !req_ready_o && !wb_valid_o && !m_axi_arvalid_o && !m_axi_awvalid_o
      && !m_axi_wvalid_o && !m_axi_rready_o && !m_axi_bready_o);
`endif
  // verilog_format: on

endmodule
