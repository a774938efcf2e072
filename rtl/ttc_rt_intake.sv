// ============================================================================
// ttc_rt_intake.sv
// Ray intake, checks, slots, setup and ray data
// ============================================================================

module ttc_rt_intake
  import ttc_fp_pkg::*;
  import ttc_rt_pkg::*;
#(
  parameter ttc_rt_cfg_t Cfg   = ttc_rt_pkg::RtCfg,
  parameter type         req_t = ttc_rt_pkg::rt_req_t
) (
  input  logic        clk_i,
  // The assertions sample the reset, and ready follows it
  /* verilator lint_off SYNCASYNCNET */
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Requests
  input  logic        req_valid_i,
  output logic        req_ready_o,
  input  req_t        req_i,

  // Slots
  input  slot_mask_t  release_i,
  output slot_mask_t  busy_o,
  output logic        alloc_valid_o,
  output slot_t       alloc_slot_o,
  output rt_tag_t     alloc_tag_o,

  // Root fetch and traversal start
  output logic        root_valid_o,
  output rt_fetch_t   root_o,
  output logic        start_valid_o,
  output rt_start_t   start_o,

  // Rays that end without a fetch
  output logic        end_valid_o,
  output rt_end_t     end_o,

  // Ray data reads, one cycle to the data
  input  logic        box_rd_en_i,
  input  slot_t       box_rd_slot_i,
  output rt_box_ray_t box_ray_o,
  input  logic        tri_rd_en_i,
  input  slot_t       tri_rd_slot_i,
  output rt_tri_ray_t tri_ray_o,

  // Events
  output logic        event_taken_o,
  output logic        event_no_slot_o
);

  // verilog_format: off
  localparam int unsigned ExpMsb       = WordWidth - 2;
  localparam int unsigned ExpLsb       = FracBits;
  localparam int unsigned PageLsb      = LeafAddrLsb;
  localparam int unsigned PageWidth    = $clog2(PageBytes) - PageLsb;
  localparam int unsigned PageSumWidth = PageWidth + 1;
  localparam int unsigned BoxWidth     = $bits(rt_box_ray_t);
  localparam int unsigned TriWidth     = $bits(rt_tri_ray_t);

  // Take to root push, with setup as the long part. The AR queue adds one
  // cycle before ARVALID.
  localparam int unsigned RootDelay       = 4 + RcpLatency + ExtMulLatency;
  localparam int unsigned FirstFetchLimit = 16;
  // verilog_format: on

  typedef logic [PageSumWidth-1:0] page_sum_t;

  localparam page_sum_t PageTriangles = page_sum_t'(PageBytes / TriangleBytes);
  localparam rt_leaf_count_t MaxLeaf = rt_leaf_count_t'(Cfg.MaxLeafTriangles);
  localparam rt_ref_t AddrMask = rt_ref_t'((64'(1) << AddrBits) - 64'(1));

  // ==========================================================================
  // Slot allocation
  // ==========================================================================

  slot_mask_t busy_q;
  slot_mask_t free;
  slot_mask_t alloc_mask;
  logic       slot_free;
  slot_t      alloc_slot;
  logic       stage_leaves;
  logic       take;

  assign free       = ~busy_q;
  assign slot_free  = free != '0;
  assign alloc_mask = free & (~free + slot_mask_t'(1));

  always_comb begin
    alloc_slot = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (alloc_mask[s]) begin
        alloc_slot = alloc_slot | slot_t'(s);
      end
    end
  end

  logic stage_valid_q;

  // Ready is gated by the reset, so no request is taken in reset and one can
  // be taken in the first cycle after it
  assign req_ready_o = rst_ni && slot_free && (!stage_valid_q || stage_leaves);
  assign take        = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~release_i) | (take ? alloc_mask : '0);
    end
  end

  assign busy_o        = busy_q;
  assign alloc_valid_o = take;
  assign alloc_slot_o  = alloc_slot;
  assign alloc_tag_o   = req_i.tag;

  assign event_taken_o   = take;
  assign event_no_slot_o = req_valid_i && !slot_free;

  // ==========================================================================
  // Intake stage
  // ==========================================================================

  req_t  stage_q;
  slot_t stage_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (take || stage_leaves) begin
      stage_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      stage_q      <= req_i;
      stage_slot_q <= alloc_slot;
    end
  end

  // ==========================================================================
  // Ray checks
  // ==========================================================================

  rt_word_t [2:0] origin;
  rt_word_t [2:0] dir;
  rt_word_t       tmin;
  rt_word_t       tmax;
  rt_ref_t        root;

  assign origin = {stage_q.origin_z, stage_q.origin_y, stage_q.origin_x};
  assign dir    = {stage_q.dir_z, stage_q.dir_y, stage_q.dir_x};
  assign tmin   = stage_q.tmin;
  assign tmax   = stage_q.tmax;
  assign root   = stage_q.root;

  // Origin, direction, tmin and tmax words
  localparam int unsigned NumWords = 8;
  localparam int unsigned TminWord = 6;
  localparam int unsigned TmaxWord = 7;

  rt_word_t [NumWords-1:0] word;
  logic     [NumWords-1:0] word_special;
  logic     [NumWords-1:0] word_nan;
  logic     [NumWords-1:0] word_zero;

  assign word = {tmax, tmin, dir, origin};

  always_comb begin
    for (int unsigned w = 0; w < NumWords; w++) begin
      word_special[w] = word[w][ExpMsb:ExpLsb] == '1;
      word_nan[w]     = word_special[w] && word[w][FracBits-1:0] != '0;
      word_zero[w]    = word[w][WordWidth-2:0] == '0;
    end
  end

  logic invalid;
  logic empty_interval;
  logic root_empty;
  logic root_broken;

  // Origin and direction must be finite, tmin and tmax only not NaN
  assign invalid = (word_special[5:0] != '0) || word_nan[TminWord] || word_nan[TmaxWord]
                || (word_zero[5:3] == '1);

  // Binary32 order with -0 equal to +0, on operands that are not NaN
  logic tmin_negative;
  logic tmax_negative;
  logic tmin_larger;
  logic tmax_larger;

  assign tmin_negative = tmin[WordWidth-1];
  assign tmax_negative = tmax[WordWidth-1];
  assign tmin_larger   = tmin[WordWidth-2:0] > tmax[WordWidth-2:0];
  assign tmax_larger   = tmax[WordWidth-2:0] > tmin[WordWidth-2:0];

  always_comb begin
    if (word_zero[TminWord] && word_zero[TmaxWord]) begin
      empty_interval = 1'b0;
    end else if (tmin_negative != tmax_negative) begin
      empty_interval = tmax_negative;
    end else begin
      empty_interval = tmin_negative ? tmax_larger : tmin_larger;
    end
  end

  // ==========================================================================
  // Root reference
  // ==========================================================================

  rt_ref_kind_e   root_kind;
  rt_leaf_count_t root_count;
  page_sum_t      page_end;
  logic           high_bits;
  logic           node_broken;
  logic           leaf_broken;
  rt_fetch_t      root_fetch;

  assign root_kind  = rt_ref_kind_e'(root[RefKindLsb+:2]);
  assign root_count = root[RefCountLsb+:LeafCountWidth];
  assign page_end   = page_sum_t'(root[PageLsb+:PageWidth]) + page_sum_t'(root_count);
  assign high_bits  = (root & ~AddrMask) != '0;

  assign node_broken = root[NodeAddrLsb-1:RefCountLsb] != '0;
  assign leaf_broken = (root_count == '0) || (root_count > MaxLeaf) || (page_end > PageTriangles);

  always_comb begin
    unique case (root_kind)
      RefEmpty:    root_broken = 1'b0;
      RefNode:     root_broken = high_bits || node_broken;
      RefLeaf:     root_broken = high_bits || leaf_broken;
      default:     root_broken = 1'b1;
    endcase
  end

  assign root_empty = root_kind == RefEmpty;

  always_comb begin
    root_fetch.slot  = stage_slot_q;
    root_fetch.leaf  = root_kind == RefLeaf;
    root_fetch.count = (root_kind == RefLeaf) ? root_count : '0;
    if (root_kind == RefLeaf) begin
      root_fetch.addr = rt_addr_t'(root) & ~rt_addr_t'(TriangleBytes - 1);
    end else begin
      root_fetch.addr = rt_addr_t'(root) & ~rt_addr_t'(NodeBytes - 1);
    end
  end

  // ==========================================================================
  // Stage outcome
  // ==========================================================================

  // Checks in priority order: invalid ray, empty interval, empty root, broken
  // root. Any of them ends the ray here with no fetch.
  logic stage_end;
  logic setup_valid;
  logic setup_ready;

  assign stage_end    = stage_valid_q && (invalid || empty_interval || root_empty || root_broken);
  assign setup_valid  = stage_valid_q && !stage_end;
  assign stage_leaves = stage_end || (setup_valid && setup_ready);

  always_comb begin
    end_o          = '0;
    end_o.slot     = stage_slot_q;
    end_o.occluded = 1'b0;
    if (invalid) begin
      end_o.error = ErrInvalid;
    end else if (empty_interval || root_empty) begin
      end_o.error = ErrNone;
    end else begin
      end_o.error = ErrReference;
    end
  end

  assign end_valid_o = stage_end;

  // ==========================================================================
  // Setup
  // ==========================================================================

  logic        write_valid;
  rt_fetch_t   write_root;
  rt_box_ray_t write_box;
  rt_tri_ray_t write_tri;

  ttc_rt_setup #(
    .Cfg(Cfg)
  ) u_setup (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (setup_valid),
    .ready_o       (setup_ready),
    .root_i        (root_fetch),
    .origin_i      (origin),
    .dir_i         (dir),
    .tmin_i        (tmin),
    .tmax_i        (tmax),
    .write_valid_o (write_valid),
    .root_o        (write_root),
    .box_ray_o     (write_box),
    .tri_ray_o     (write_tri)
  );

  // ==========================================================================
  // Ray data
  // ==========================================================================

  ttc_ram_1r1w #(
    .Width (BoxWidth),
    .Depth (NumSlots)
  ) u_box_ram (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rd_en_i   (box_rd_en_i),
    .rd_addr_i (box_rd_slot_i),
    .rd_data_o (box_ray_o),
    .wr_en_i   (write_valid),
    .wr_addr_i (write_root.slot),
    .wr_data_i (write_box)
  );

  ttc_ram_1r1w #(
    .Width (TriWidth),
    .Depth (NumSlots)
  ) u_tri_ram (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rd_en_i   (tri_rd_en_i),
    .rd_addr_i (tri_rd_slot_i),
    .rd_data_o (tri_ray_o),
    .wr_en_i   (write_valid),
    .wr_addr_i (write_root.slot),
    .wr_data_i (write_tri)
  );

  // ==========================================================================
  // Root fetch
  // ==========================================================================

  // The root fetch leaves in the cycle of the RAM writes. The AR queue and
  // memory each add at least a cycle, so no beat can read the ray data
  // before it lands.
  assign root_valid_o  = write_valid;
  assign root_o        = write_root;
  assign start_valid_o = write_valid;
  assign start_o.slot  = write_root.slot;
  assign start_o.root  = write_root;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == RtCfg)
    else $fatal(1, "ttc_rt_intake: Cfg must be the package configuration");
    assert (RootDelay + 1 <= FirstFetchLimit)
    else $fatal(1, "ttc_rt_intake: setup is too long for the first fetch limit");
  end

  // Per-slot ray state, for the checks below
  slot_mask_t setup_q;
  slot_mask_t written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q   <= '0;
      written_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (setup_valid && setup_ready && stage_slot_q == slot_t'(s)) begin
          setup_q[s] <= 1'b1;
        end else if (write_valid && write_root.slot == slot_t'(s)) begin
          setup_q[s] <= 1'b0;
        end
        if (write_valid && write_root.slot == slot_t'(s)) begin
          written_q[s] <= 1'b1;
        end else if (release_i[s]) begin
          written_q[s] <= 1'b0;
        end
      end
    end
  end

  a_no_take_in_reset : assert property (@(posedge clk_i)
    !rst_ni |-> !req_ready_o);

  a_req_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_ready_o |=> req_valid_i);

  a_alloc_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> $onehot(alloc_mask) && (alloc_mask & busy_q) == '0);

  a_release_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (release_i & ~busy_q) == '0);

  // A slot is released only after its end, which the stage and setup have
  // not yet given
  a_release_settled : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (release_i & setup_q) == '0 && !(stage_valid_q && release_i[stage_slot_q]));

  a_stage_slot_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_q |-> busy_q[stage_slot_q] && !setup_q[stage_slot_q]);

  a_write_in_setup : assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_valid |-> setup_q[write_root.slot] && busy_q[write_root.slot]);

  a_box_read_written : assert property (@(posedge clk_i) disable iff (!rst_ni)
    box_rd_en_i |-> written_q[box_rd_slot_i]);

  a_tri_read_written : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tri_rd_en_i |-> written_q[tri_rd_slot_i]);

  a_one_way_out : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(stage_end && setup_valid) && !(end_valid_o && write_valid
      && end_o.slot == write_root.slot));

  a_root_fetchable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup_valid |-> root_kind inside {RefNode, RefLeaf} && !root_broken && !invalid);

  a_stage_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_q && !stage_leaves |=> stage_valid_q && $stable(stage_q)
      && $stable(stage_slot_q));

`ifndef FORMAL
  a_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({req_ready_o, end_valid_o, root_valid_o, release_i, box_rd_en_i, tri_rd_en_i})
    && (!req_valid_i || !$isunknown(req_i.tag))
    && (!end_valid_o || !$isunknown(end_o))
    && (!root_valid_o || !$isunknown(root_o)));
`endif
`endif
  // verilog_format: on

endmodule
