// ============================================================================
// ttc_lsu_checkers.sv
// Proved load-store unit properties, bound into ttc_lsu_top
// ============================================================================

// The simulation bind and the proof harness bind this module into the unit
// with the same connections.
module ttc_lsu_checkers
  import ttc_lsu_pkg::*;
#(
  // Incomplete accesses per warp and epoch, and the fence rule
  parameter bit Fences = 1'b1,
  // Per-warp invariants of one warp a cycle in turn, or of every warp
  parameter bit Sweep  = 1'b0
) (
  input logic            clk_i,
  input logic            rst_ni,

  // Request and writeback ports
  input logic            req_valid_i,
  input logic            req_ready_i,
  input lsu_req_t        req_i,
  input logic            wb_valid_i,
  input logic            wb_ready_i,
  input lsu_wb_t         wb_i,

  // AXI port
  input logic            arvalid_i,
  input logic            arready_i,
  input axi_id_t         arid_i,
  input lsu_addr_t       araddr_i,
  input logic            awvalid_i,
  input logic            awready_i,
  input axi_id_t         awid_i,
  input lsu_addr_t       awaddr_i,
  input logic            wvalid_i,
  input logic            wready_i,
  input logic            rvalid_i,
  input logic            rready_i,
  input axi_id_t         rid_i,
  input logic            bvalid_i,
  input logic            bready_i,
  input axi_id_t         bid_i,

  // Between units
  input lsu_sector_req_t sreq_i,
  input logic            ar_push_i,
  input lsu_ar_t         ar_i,
  input logic            aw_push_i,
  input lsu_aw_t         aw_i,
  input logic            r_valid_i,
  input lsu_r_t          r_i,
  input logic            b_valid_i,
  input lsu_b_t          b_i,
  input logic            beat_valid_i,
  input lsu_beat_t       beat_i,
  input lsu_count_ev_t   write_done_i,
  input lsu_count_ev_t   shared_done_i,
  input lsu_count_ev_t   store_fin_i,
  input logic            fence_valid_i,
  input logic            fence_ready_i,
  input lsu_warp_t       fence_warp_i
);

  // ==========================================================================
  // Sector requests
  // ==========================================================================

  logic      [LsuCfg.NumEntries-1:0] sent_read;
  logic      [LsuCfg.NumEntries-1:0] sent_write;
  logic      [LsuCfg.NumEntries-1:0] write_busy;
  lsu_warp_t [LsuCfg.NumEntries-1:0] entry_warp;
  logic      [LsuCfg.NumEntries-1:0] entry_epoch;

  ttc_lsu_table_check u_table (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sreq_i       (sreq_i),
    .ar_push_i    (ar_push_i),
    .ar_i         (ar_i),
    .aw_push_i    (aw_push_i),
    .aw_i         (aw_i),
    .arvalid_i    (arvalid_i),
    .arready_i    (arready_i),
    .arid_i       (arid_i),
    .araddr_i     (araddr_i),
    .awvalid_i    (awvalid_i),
    .awready_i    (awready_i),
    .awid_i       (awid_i),
    .awaddr_i     (awaddr_i),
    .wvalid_i     (wvalid_i),
    .wready_i     (wready_i),
    .rvalid_i     (rvalid_i),
    .rready_i     (rready_i),
    .rid_i        (rid_i),
    .bvalid_i     (bvalid_i),
    .bready_i     (bready_i),
    .bid_i        (bid_i),
    .r_valid_i    (r_valid_i),
    .r_i          (r_i),
    .b_valid_i    (b_valid_i),
    .b_i          (b_i),
    .beat_valid_i (beat_valid_i),
    .beat_i       (beat_i),
    .write_done_i (write_done_i),
    .sent_read_o  (sent_read),
    .sent_write_o (sent_write),
    .write_busy_o (write_busy),
    .warp_o       (entry_warp),
    .epoch_o      (entry_epoch)
  );

  // ==========================================================================
  // Writebacks and fences
  // ==========================================================================

  logic [LsuCfg.NumWarps-1:0][LsuCfg.NumRegs-1:0] load_pending;

  ttc_lsu_order_check #(
    .Fences (Fences),
    .Sweep  (Sweep)
  ) u_order (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_valid_i    (req_valid_i),
    .req_ready_i    (req_ready_i),
    .req_i          (req_i),
    .wb_valid_i     (wb_valid_i),
    .wb_ready_i     (wb_ready_i),
    .wb_i           (wb_i),
    .shared_done_i  (shared_done_i),
    .store_fin_i    (store_fin_i),
    .aw_push_i      (aw_push_i),
    .sreq_i         (sreq_i),
    .write_done_i   (write_done_i),
    .fence_valid_i  (fence_valid_i),
    .fence_ready_i  (fence_ready_i),
    .fence_warp_i   (fence_warp_i),
    .write_busy_i   (write_busy),
    .entry_warp_i   (entry_warp),
    .entry_epoch_i  (entry_epoch),
    .load_pending_o (load_pending)
  );

  // ==========================================================================
  // Global path links
  // ==========================================================================

  ttc_lsu_links u_links (
    .clk_i  (clk_i),
    .rst_ni (rst_ni)
  );

endmodule
