// ============================================================================
// ttc_lsu_pkg.sv
// Load-store unit configuration and types
// ============================================================================

package ttc_lsu_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned NumWarps;
    int unsigned NumLanes;
    int unsigned NumRegs;
    int unsigned NumBanks;
    int unsigned BankWords;
    int unsigned SectorBytes;
    int unsigned NumEntries;
    int unsigned NumSlots;
    int unsigned AddrWidth;
    int unsigned SharedDepth;
    int unsigned GlobalDepth;
    int unsigned AxiDepth;
    int unsigned EpochCountWidth;
    int unsigned CounterWidth;
  } ttc_lsu_cfg_t;

  // One of the three is selected by a define, so each build leaves two unread
  /* verilator lint_off UNUSEDPARAM */
  // verilog_format: off
  localparam ttc_lsu_cfg_t LsuCfgFull = '{
    NumWarps:        32,
    NumLanes:        32,
    NumRegs:         64,
    NumBanks:        32,
    BankWords:       256,
    SectorBytes:     32,
    NumEntries:      32,
    NumSlots:        16,
    AddrWidth:       32,
    SharedDepth:     4,
    GlobalDepth:     4,
    AxiDepth:        4,
    EpochCountWidth: 8,
    CounterWidth:    64
  };

  localparam ttc_lsu_cfg_t LsuCfgSmall = '{
    NumWarps:        4,
    NumLanes:        8,
    NumRegs:         64,
    NumBanks:        8,
    BankWords:       32,
    SectorBytes:     16,
    NumEntries:      8,
    NumSlots:        4,
    AddrWidth:       32,
    SharedDepth:     4,
    GlobalDepth:     4,
    AxiDepth:        4,
    EpochCountWidth: 8,
    CounterWidth:    64
  };

  localparam ttc_lsu_cfg_t LsuCfgProof = '{
    NumWarps:        2,
    NumLanes:        4,
    NumRegs:         4,
    NumBanks:        4,
    BankWords:       4,
    SectorBytes:     8,
    NumEntries:      4,
    NumSlots:        2,
    AddrWidth:       8,
    SharedDepth:     2,
    GlobalDepth:     2,
    AxiDepth:        2,
    EpochCountWidth: 6,
    CounterWidth:    16
  };
  // verilog_format: on
  /* verilator lint_on UNUSEDPARAM */

`ifdef TTC_LSU_CFG_PROOF
  localparam ttc_lsu_cfg_t LsuCfg = LsuCfgProof;
`elsif TTC_LSU_CFG_SMALL
  localparam ttc_lsu_cfg_t LsuCfg = LsuCfgSmall;
`else
  localparam ttc_lsu_cfg_t LsuCfg = LsuCfgFull;
`endif

  // ==========================================================================
  // Widths
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned ApbAddrWidth    = 12;
  localparam int unsigned ApbDataWidth    = 32;
  localparam int unsigned WordWidth       = 32;
  localparam int unsigned WordBytes       = 4;

  localparam int unsigned LaneCount       = LsuCfg.NumLanes;
  localparam int unsigned WarpWidth       = $clog2(LsuCfg.NumWarps);
  localparam int unsigned LaneWidth       = $clog2(LsuCfg.NumLanes);
  localparam int unsigned LaneCountWidth  = $clog2(LsuCfg.NumLanes + 1);
  localparam int unsigned RegWidth        = $clog2(LsuCfg.NumRegs);
  localparam int unsigned AddrBits        = LsuCfg.AddrWidth;
  localparam int unsigned BankWidth       = $clog2(LsuCfg.NumBanks);
  localparam int unsigned RowWidth        = $clog2(LsuCfg.BankWords);
  localparam int unsigned SharedBytes     = LsuCfg.NumBanks * LsuCfg.BankWords * WordBytes;
  localparam int unsigned SharedAddrWidth = $clog2(SharedBytes);
  localparam int unsigned BankLsb         = 2;
  localparam int unsigned RowLsb          = BankLsb + BankWidth;
  localparam int unsigned SectorSize      = LsuCfg.SectorBytes;
  localparam int unsigned SectorOffWidth  = $clog2(LsuCfg.SectorBytes);
  localparam int unsigned SectorWidth     = AddrBits - SectorOffWidth;
  localparam int unsigned AxiDataWidth    = 8 * LsuCfg.SectorBytes;
  localparam int unsigned AxiStrbWidth    = LsuCfg.SectorBytes;
  localparam int unsigned IdWidth         = $clog2(LsuCfg.NumEntries);
  localparam int unsigned SlotWidth       = $clog2(LsuCfg.NumSlots);
  localparam int unsigned EpochCountBits  = LsuCfg.EpochCountWidth;

  // Shared result queue at every size. Four slots cover the three cycles from
  // a load's first pass to its result, so one-pass loads run at one per cycle.
  localparam int unsigned ResultDepth     = 4;
  // verilog_format: on

  typedef logic [WarpWidth-1:0]          lsu_warp_t;
  typedef logic [RegWidth-1:0]           lsu_reg_t;
  typedef logic [LaneCount-1:0]          lane_mask_t;
  typedef logic [LaneWidth-1:0]          lane_t;
  typedef logic [LaneCountWidth-1:0]     lane_count_t;
  typedef logic [WordWidth-1:0]          lsu_word_t;
  typedef logic [AddrBits-1:0]           lsu_addr_t;
  typedef logic [SharedAddrWidth-1:0]    shared_addr_t;
  typedef logic [BankWidth-1:0]          bank_t;
  typedef logic [RowWidth-1:0]           row_t;
  typedef logic [SectorWidth-1:0]        sector_t;
  typedef logic [SectorOffWidth-1:0]     sector_off_t;
  typedef logic [AxiDataWidth-1:0]       sector_data_t;
  typedef logic [AxiStrbWidth-1:0]       sector_strb_t;
  typedef logic [IdWidth-1:0]            axi_id_t;
  typedef logic [SlotWidth-1:0]          slot_t;
  typedef logic [EpochCountBits-1:0]     epoch_count_t;

  // ==========================================================================
  // Encodings
  // ==========================================================================

  // Operation 3 is illegal, and so is size 3 on a load or a store
  typedef enum logic [1:0] {
    OpLoad    = 2'd0,
    OpStore   = 2'd1,
    OpFence   = 2'd2,
    OpIllegal = 2'd3
  } lsu_op_e;

  typedef enum logic {
    SpaceShared = 1'b0,
    SpaceGlobal = 1'b1
  } lsu_space_e;

  typedef enum logic [1:0] {
    Size8       = 2'd0,
    Size16      = 2'd1,
    Size32      = 2'd2,
    SizeIllegal = 2'd3
  } lsu_size_e;

  typedef enum logic {
    WbLoad  = 1'b0,
    WbFence = 1'b1
  } lsu_wb_kind_e;

  // AXI response codes. The unit tests only bit 1, and the testbench and
  // the register header name all four.
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [1:0] RespOkay   = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;
  /* verilator lint_on UNUSEDPARAM */

  // AXI burst fields of every transfer
  localparam logic [7:0] AxiLen   = 8'd0;
  localparam logic [2:0] AxiSize  = 3'($clog2(LsuCfg.SectorBytes));
  localparam logic [1:0] AxiBurst = 2'b01;

  // ==========================================================================
  // Port structs
  // ==========================================================================

  typedef struct packed {
    lsu_warp_t                  warp;
    lsu_op_e                    op;
    lsu_space_e                 space;
    lsu_size_e                  size;
    logic                       sign;
    lsu_reg_t                   dst;
    lane_mask_t                 mask;
    lsu_addr_t [LaneCount-1:0]  base;
    lsu_word_t [LaneCount-1:0]  data;
    lsu_addr_t                  offset;
  } lsu_req_t;

  typedef struct packed {
    lsu_warp_t                  warp;
    lsu_reg_t                   dst;
    lsu_wb_kind_e               kind;
    lane_mask_t                 mask;
    logic                       error;
    lsu_word_t [LaneCount-1:0]  data;
  } lsu_wb_t;

  // ==========================================================================
  // Between units
  // ==========================================================================

  // Every instruction carries the epoch of its warp that counts it. live
  // holds the lanes to perform, fail the lanes refused by a check.
  typedef struct packed {
    lsu_warp_t                     warp;
    logic                          store;
    lsu_size_e                     size;
    logic                          sign;
    lsu_reg_t                      dst;
    logic                          epoch;
    lane_mask_t                    mask;
    lane_mask_t                    live;
    lane_mask_t                    fail;
    shared_addr_t [LaneCount-1:0]  addr;
    lsu_word_t [LaneCount-1:0]     data;
  } lsu_shared_op_t;

  typedef struct packed {
    lsu_warp_t                  warp;
    logic                       store;
    lsu_size_e                  size;
    logic                       sign;
    lsu_reg_t                   dst;
    logic                       epoch;
    lane_mask_t                 mask;
    lane_mask_t                 live;
    lane_mask_t                 fail;
    lsu_addr_t [LaneCount-1:0]  addr;
    lsu_word_t [LaneCount-1:0]  data;
  } lsu_global_op_t;

  // A result on its way to the writeback port, with the epoch that a load
  // leaves when it is accepted
  typedef struct packed {
    lsu_wb_t wb;
    logic    epoch;
  } lsu_result_t;

  // Count update of one warp and epoch
  typedef struct packed {
    logic      valid;
    lsu_warp_t warp;
    logic      epoch;
  } lsu_count_ev_t;

  // Gather slot as the coalescer allocates it
  typedef struct packed {
    lsu_warp_t                    warp;
    lsu_reg_t                     dst;
    logic                         epoch;
    lsu_size_e                    size;
    logic                         sign;
    lane_mask_t                   mask;
    lane_mask_t                   fail;
    sector_off_t [LaneCount-1:0]  offset;
  } lsu_slot_info_t;

  // One sector request of the coalescer, merged
  typedef struct packed {
    logic          write;
    sector_t       sector;
    lsu_warp_t     warp;
    logic          epoch;
    slot_t         slot;
    lane_mask_t    lanes;
    sector_data_t  data;
    sector_strb_t  strb;
  } lsu_sector_req_t;

  // AXI request queue entries
  typedef struct packed {
    axi_id_t    id;
    lsu_addr_t  addr;
  } lsu_ar_t;

  typedef struct packed {
    axi_id_t       id;
    lsu_addr_t     addr;
    sector_data_t  data;
    sector_strb_t  strb;
  } lsu_aw_t;

  // Responses as the AXI master registers them
  typedef struct packed {
    axi_id_t       id;
    sector_data_t  data;
    logic [1:0]    resp;
  } lsu_r_t;

  typedef struct packed {
    axi_id_t     id;
    logic [1:0]  resp;
  } lsu_b_t;

  // One read beat for the gather slot that waits on it
  typedef struct packed {
    slot_t         slot;
    lane_mask_t    lanes;
    sector_data_t  data;
    logic          error;
  } lsu_beat_t;

  // Statistics of one cycle, for the counters
  typedef struct packed {
    logic         shared_load;
    logic         shared_store;
    logic         global_load;
    logic         global_store;
    logic         fence;
    logic         shared_pass;
    logic         conflict_pass;
    logic         rmw_pass;
    logic         sector_read;
    logic         sector_write;
    lane_count_t  lanes_served;
    logic         stall_hazard;
    logic         stall_full;
    logic         stall_slot;
    logic         stall_wb;
  } lsu_stat_t;

  // ==========================================================================
  // Errors and registers
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned ErrMisaligned  = 0;
  localparam int unsigned ErrSharedRange = 1;
  localparam int unsigned ErrReadResp    = 2;
  localparam int unsigned ErrWriteResp   = 3;
  localparam int unsigned ErrStrayRead   = 4;
  localparam int unsigned ErrStrayWrite  = 5;
  localparam int unsigned ErrIllegal     = 6;
  localparam int unsigned NumErrors      = 7;

  localparam logic [ApbDataWidth-1:0] LsuId = 32'h5454_4c01;

  localparam logic [ApbAddrWidth-1:0] RegId        = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegStatus    = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegErrStatus = 12'h00c;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegCntCtrl   = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegConfig0   = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegConfig1   = 12'h01c;
  localparam logic [ApbAddrWidth-1:0] RegCntBase   = 12'h100;

  localparam int unsigned CntSharedLoads   = 0;
  localparam int unsigned CntSharedStores  = 1;
  localparam int unsigned CntGlobalLoads   = 2;
  localparam int unsigned CntGlobalStores  = 3;
  localparam int unsigned CntFences        = 4;
  localparam int unsigned CntSharedPasses  = 5;
  localparam int unsigned CntConflictPass  = 6;
  localparam int unsigned CntRmwPasses     = 7;
  localparam int unsigned CntSectorReads   = 8;
  localparam int unsigned CntSectorWrites  = 9;
  localparam int unsigned CntGlobalLanes   = 10;
  localparam int unsigned CntHazardStalls  = 11;
  localparam int unsigned CntFullStalls    = 12;
  localparam int unsigned CntSlotStalls    = 13;
  localparam int unsigned CntWbStalls      = 14;
  localparam int unsigned CntErrorBase     = 15;
  localparam int unsigned NumCounters      = CntErrorBase + NumErrors;
  // verilog_format: on

endpackage
