// ============================================================================
// ttc_rt_pkg.sv
// Traversal unit configuration and types
// ============================================================================

package ttc_rt_pkg;

  import ttc_fp_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned NumSlots;
    int unsigned StackRecords;
    int unsigned MaxLeafTriangles;
    int unsigned TagWidth;
    int unsigned AddrWidth;
    int unsigned StepWidth;
    int unsigned CounterWidth;
  } ttc_rt_cfg_t;

  // One of the three is selected by a define, so each build leaves two unread.
  // The literals are positional because Verilator resolves a member label
  // that matches a package parameter (NumSlots) as that parameter.
  /* verilator lint_off UNUSEDPARAM */
  // verilog_format: off
  localparam ttc_rt_cfg_t RtCfgFull = '{
    32,  // NumSlots
    16,  // StackRecords
    8,   // MaxLeafTriangles
    16,  // TagWidth
    32,  // AddrWidth
    16,  // StepWidth
    64   // CounterWidth
  };

  localparam ttc_rt_cfg_t RtCfgSmall = '{
    4,   // NumSlots
    4,   // StackRecords
    4,   // MaxLeafTriangles
    16,  // TagWidth
    32,  // AddrWidth
    16,  // StepWidth
    64   // CounterWidth
  };

  localparam ttc_rt_cfg_t RtCfgProof = '{
    2,   // NumSlots
    2,   // StackRecords
    2,   // MaxLeafTriangles
    2,   // TagWidth
    12,  // AddrWidth
    4,   // StepWidth
    16   // CounterWidth
  };
  // verilog_format: on
  /* verilator lint_on UNUSEDPARAM */

`ifdef TTC_RT_CFG_PROOF
  localparam ttc_rt_cfg_t RtCfg = RtCfgProof;
`elsif TTC_RT_CFG_SMALL
  localparam ttc_rt_cfg_t RtCfg = RtCfgSmall;
`else
  localparam ttc_rt_cfg_t RtCfg = RtCfgFull;
`endif

  // ==========================================================================
  // Widths
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned ApbAddrWidth   = 12;
  localparam int unsigned ApbDataWidth   = 32;
  localparam int unsigned WordWidth      = 32;
  localparam int unsigned RefWidth       = 32;
  localparam int unsigned BeatBytes      = 32;
  localparam int unsigned BeatWidth      = 8 * BeatBytes;
  localparam int unsigned WordsPerBeat   = BeatWidth / WordWidth;
  localparam int unsigned NodeChildren   = 4;
  localparam int unsigned NodeBytes      = NodeChildren * BeatBytes;
  localparam int unsigned TriangleBytes  = 2 * BeatBytes;
  localparam int unsigned PageBytes      = 4096;
  localparam int unsigned RecordRefs     = NodeChildren - 1;

  localparam int unsigned NumSlots       = RtCfg.NumSlots;
  localparam int unsigned SlotWidth      = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  localparam int unsigned TagBits        = RtCfg.TagWidth;
  localparam int unsigned AddrBits       = RtCfg.AddrWidth;
  localparam int unsigned StepBits       = RtCfg.StepWidth;
  localparam int unsigned DepthWidth     = $clog2(RtCfg.StackRecords + 1);
  localparam int unsigned TriIndexWidth  = $clog2(RtCfg.MaxLeafTriangles);
  localparam int unsigned ChildWidth     = $clog2(NodeChildren);
  localparam int unsigned IndexWidth     = (TriIndexWidth > ChildWidth) ? TriIndexWidth : ChildWidth;
  localparam int unsigned LeafCountWidth = 4;
  localparam int unsigned MaxBurstBeats  = 2 * RtCfg.MaxLeafTriangles;
  localparam int unsigned BeatCountWidth = $clog2(MaxBurstBeats + 1);
  // verilog_format: on

  typedef logic [SlotWidth-1:0]      slot_t;
  typedef logic [NumSlots-1:0]       slot_mask_t;
  typedef logic [TagBits-1:0]        rt_tag_t;
  typedef logic [AddrBits-1:0]       rt_addr_t;
  typedef logic [WordWidth-1:0]      rt_word_t;
  typedef logic [RefWidth-1:0]       rt_ref_t;
  typedef logic [StepBits-1:0]       rt_step_t;
  typedef logic [DepthWidth-1:0]     rt_depth_t;
  typedef logic [IndexWidth-1:0]     rt_index_t;
  typedef logic [LeafCountWidth-1:0] rt_leaf_count_t;
  typedef logic [BeatCountWidth-1:0] rt_beat_count_t;
  typedef logic [BeatWidth-1:0]      rt_beat_data_t;

  // ==========================================================================
  // Encodings
  // ==========================================================================

  // Reference: kind in bits [1:0]. A node is 128-byte aligned, so bits [6:2]
  // must be zero. A leaf is 64-byte aligned and keeps its triangle count in
  // bits [5:2]. Bits at and above the address width must be zero.
  typedef enum logic [1:0] {
    RefEmpty    = 2'd0,
    RefNode     = 2'd1,
    RefLeaf     = 2'd2,
    RefReserved = 2'd3
  } rt_ref_kind_e;

  // verilog_format: off
  localparam int unsigned RefKindLsb   = 0;
  localparam int unsigned RefCountLsb  = 2;
  localparam int unsigned NodeAddrLsb  = 7;
  localparam int unsigned LeafAddrLsb  = 6;
  // verilog_format: on

  typedef enum logic [2:0] {
    ErrNone      = 3'd0,
    ErrInvalid   = 3'd1,
    ErrReference = 3'd2,
    ErrMemory    = 3'd3,
    ErrStack     = 3'd4,
    ErrStepLimit = 3'd5
  } rt_err_e;

  // Sticky error bits of the error status register
  // verilog_format: off
  localparam int unsigned NumErrorBits   = 6;
  localparam int unsigned ErrBitInvalid  = 0;
  localparam int unsigned ErrBitRef      = 1;
  localparam int unsigned ErrBitMemory   = 2;
  localparam int unsigned ErrBitStack    = 3;
  localparam int unsigned ErrBitStep     = 4;
  localparam int unsigned ErrBitProtocol = 5;
  // verilog_format: on

  // AXI read fields. The unit tests only bit 1 of RRESP.
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [1:0] RespOkay   = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;
  /* verilator lint_on UNUSEDPARAM */
  localparam logic [2:0] AxiSize    = 3'($clog2(BeatBytes));
  localparam logic [1:0] AxiBurst   = 2'b01;

  // Counter indices
  typedef enum logic [4:0] {
    CntRays         = 5'd0,
    CntOccluded     = 5'd1,
    CntErrInvalid   = 5'd2,
    CntErrReference = 5'd3,
    CntErrMemory    = 5'd4,
    CntErrStack     = 5'd5,
    CntErrStep      = 5'd6,
    CntNodeFetches  = 5'd7,
    CntLeafFetches  = 5'd8,
    CntBoxesTested  = 5'd9,
    CntBoxesHit     = 5'd10,
    CntTrisTested   = 5'd11,
    CntTrisHit      = 5'd12,
    CntBeats        = 5'd13,
    CntBeatsDropped = 5'd14,
    CntNoSlot       = 5'd15,
    CntRespStall    = 5'd16,
    CntArWait       = 5'd17
  } rt_counter_e;

  localparam int unsigned NumCounters = 18;

  // ==========================================================================
  // Port structs
  // ==========================================================================

  typedef struct packed {
    rt_tag_t     tag;
    rt_word_t    origin_x;
    rt_word_t    origin_y;
    rt_word_t    origin_z;
    rt_word_t    dir_x;
    rt_word_t    dir_y;
    rt_word_t    dir_z;
    rt_word_t    tmin;
    rt_word_t    tmax;
    rt_ref_t     root;
  } rt_req_t;

  typedef struct packed {
    rt_tag_t  tag;
    logic     occluded;
    rt_err_e  error;
    rt_addr_t triangle;
  } rt_resp_t;

  // ==========================================================================
  // Ray data, written once by setup
  // ==========================================================================

  typedef enum logic [1:0] {
    AxisX = 2'd0,
    AxisY = 2'd1,
    AxisZ = 2'd2
  } rt_axis_e;

  // Box pipeline: origin, reciprocals and interval
  typedef struct packed {
    rt_word_t [2:0] origin;
    fp_ext_t  [2:0] rcp;
    rt_word_t       tmin;
    rt_word_t       tmax;
  } rt_box_ray_t;

  // Triangle pipeline: origin, axes and shear constants
  typedef struct packed {
    rt_word_t [2:0] origin;
    rt_axis_e       kx;
    rt_axis_e       ky;
    rt_axis_e       kz;
    fp_ext_t        sx;
    fp_ext_t        sy;
    fp_ext_t        sz;
    rt_word_t       tmin;
    rt_word_t       tmax;
  } rt_tri_ray_t;

  // ==========================================================================
  // Transfers between units
  // ==========================================================================

  // A fetch request into the AR queue
  typedef struct packed {
    slot_t          slot;
    rt_addr_t       addr;
    logic           leaf;
    rt_leaf_count_t count;
  } rt_fetch_t;

  // An R beat routed to a test pipeline. For a node, index is the child; for
  // a leaf, the triangle and second marks its second beat. error marks a
  // beat that ends the ray as a memory error where it leaves the pipeline.
  typedef struct packed {
    slot_t         slot;
    rt_index_t     index;
    logic          second;
    logic          last;
    logic          error;
    rt_beat_data_t data;
  } rt_beat_t;

  // Box pipeline result, one per node beat
  typedef struct packed {
    slot_t     slot;
    rt_index_t index;
    logic      last;
    logic      error;
    logic      hit;
    rt_ref_t   child;
  } rt_box_result_t;

  // Triangle pipeline result, one per leaf beat; hit only on a second beat
  typedef struct packed {
    slot_t     slot;
    rt_index_t index;
    logic      second;
    logic      last;
    logic      error;
    logic      hit;
  } rt_tri_result_t;

  // A ray taken by the intake and sent to traversal with its root fetch
  typedef struct packed {
    slot_t     slot;
    rt_fetch_t root;
  } rt_start_t;

  // A ray's end, into the response queue
  typedef struct packed {
    slot_t    slot;
    logic     occluded;
    rt_err_e  error;
    rt_addr_t triangle;
  } rt_end_t;

  // ==========================================================================
  // Box pipeline latency
  // ==========================================================================

  // The core runs the slab differences and products, then the slab, interval
  // and decision stages. The pipeline adds the ray data read.
  localparam int unsigned BoxCoreLatency = ExtAddLatency + ExtMulLatency + 3;
  localparam int unsigned BoxLatency = BoxCoreLatency + 1;

  // ==========================================================================
  // Triangle pipeline latency
  // ==========================================================================

  // The core runs translate, shear and edge stages, then the longer of the T
  // chain (with a register before its product) and the det and bounds chain,
  // and a compare. The pipeline adds the ray data read.
  localparam int unsigned TriCoreLatency =
      ExtAddLatency + ((Dot2Latency > ExtMulLatency) ? Dot2Latency : ExtMulLatency) + Dot2Latency
      + ((2 * Dot2Latency + 1 > 2 * ExtAddLatency + ExtMulLatency) ? 2 * Dot2Latency + 1
                                                                   : 2 * ExtAddLatency + ExtMulLatency)
      + 1;
  localparam int unsigned TriLatency = TriCoreLatency + 1;

endpackage
