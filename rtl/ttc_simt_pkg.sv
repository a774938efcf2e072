// ============================================================================
// ttc_simt_pkg.sv
// SIMT reconvergence unit configuration and types
// ============================================================================

package ttc_simt_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned NumWarps;
    int unsigned NumThreads;
    int unsigned NumBarriers;
    int unsigned PcWidth;
    int unsigned LimitWidth;
    int unsigned CounterWidth;
    int unsigned RespDepth;
  } ttc_simt_cfg_t;

  // One of the three is selected by a define, so each build leaves two unread
  /* verilator lint_off UNUSEDPARAM */
  // verilog_format: off
  localparam ttc_simt_cfg_t SimtCfgFull = '{
    NumWarps:     32,
    NumThreads:   32,
    NumBarriers:  16,
    PcWidth:      32,
    LimitWidth:   8,
    CounterWidth: 64,
    RespDepth:    8
  };

  localparam ttc_simt_cfg_t SimtCfgSmall = '{
    NumWarps:     4,
    NumThreads:   8,
    NumBarriers:  4,
    PcWidth:      16,
    LimitWidth:   8,
    CounterWidth: 64,
    RespDepth:    8
  };

  localparam ttc_simt_cfg_t SimtCfgProof = '{
    NumWarps:     2,
    NumThreads:   4,
    NumBarriers:  2,
    PcWidth:      8,
    LimitWidth:   2,
    CounterWidth: 16,
    RespDepth:    8
  };
  // verilog_format: on
  /* verilator lint_on UNUSEDPARAM */

`ifdef TTC_SIMT_CFG_PROOF
  localparam ttc_simt_cfg_t SimtCfg = SimtCfgProof;
`elsif TTC_SIMT_CFG_SMALL
  localparam ttc_simt_cfg_t SimtCfg = SimtCfgSmall;
`else
  localparam ttc_simt_cfg_t SimtCfg = SimtCfgFull;
`endif

  // ==========================================================================
  // Widths
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned InstrShift     = 3;
  localparam int unsigned ApbAddrWidth   = 12;
  localparam int unsigned ApbDataWidth   = 32;
  localparam int unsigned GroupSize      = 8;

  localparam int unsigned ThreadCount    = SimtCfg.NumThreads;
  localparam int unsigned WarpWidth      = $clog2(SimtCfg.NumWarps);
  localparam int unsigned ThreadWidth    = $clog2(SimtCfg.NumThreads);
  localparam int unsigned BarrierWidth   = $clog2(SimtCfg.NumBarriers);
  localparam int unsigned WaitWidth      = $clog2(SimtCfg.NumBarriers + 1);
  localparam int unsigned PcBits         = SimtCfg.PcWidth;
  localparam int unsigned PcWordWidth    = SimtCfg.PcWidth - InstrShift;
  localparam int unsigned LimitBits      = SimtCfg.LimitWidth;
  localparam int unsigned ActiveWidth    = $clog2(SimtCfg.NumThreads + 1);
  localparam int unsigned ReleaseWidth   = $clog2(SimtCfg.NumBarriers + 2);

  // The sync barrier takes the wait index after the convergence barriers
  localparam int unsigned SyncBarrier    = SimtCfg.NumBarriers;
  // verilog_format: on

  typedef logic [WarpWidth-1:0]    simt_warp_t;
  typedef logic [ThreadWidth-1:0]    thread_t;
  typedef logic [BarrierWidth-1:0]   barrier_t;
  typedef logic [WaitWidth-1:0]      wait_t;
  typedef logic [ThreadCount-1:0]    thread_mask_t;
  typedef logic [PcBits-1:0]         pc_t;
  typedef logic [PcWordWidth-1:0]    pc_word_t;
  typedef logic [LimitBits-1:0]      limit_t;
  typedef logic [ActiveWidth-1:0]    active_t;
  typedef logic [ReleaseWidth-1:0]   release_count_t;

  // ==========================================================================
  // Encodings
  // ==========================================================================

  typedef enum logic [2:0] {
    OpBra      = 3'd0,
    OpBrx      = 3'd1,
    OpBssy     = 3'd2,
    OpBsync    = 3'd3,
    OpBreak    = 3'd4,
    OpWarpsync = 3'd5,
    OpYield    = 3'd6,
    OpExit     = 3'd7
  } simt_op_e;

  localparam int unsigned NumOps = 8;

  typedef enum logic [1:0] {
    RespGroup = 2'd0,
    RespDone  = 2'd1,
    RespFault = 2'd2
  } simt_resp_e;

  typedef enum logic [1:0] {
    ThreadExited  = 2'd0,
    ThreadReady   = 2'd1,
    ThreadRunning = 2'd2,
    ThreadWaiting = 2'd3
  } thread_kind_e;

  typedef enum logic {
    PolicyMinPc      = 1'b0,
    PolicyRoundRobin = 1'b1
  } simt_policy_e;

  // ==========================================================================
  // Port structs
  // ==========================================================================

  typedef struct packed {
    simt_warp_t   warp;
    pc_t          pc;
    thread_mask_t mask;
  } simt_launch_t;

  typedef struct packed {
    simt_warp_t                   warp;
    simt_op_e                     op;
    barrier_t                     barrier;
    pc_t                          pc;
    pc_t                          target;
    thread_mask_t                 pred;
    thread_mask_t                 sync;
    pc_t [SimtCfg.NumThreads-1:0] targets;
  } simt_event_t;

  typedef struct packed {
    simt_warp_t   warp;
    simt_resp_e   kind;
    pc_t          pc;
    thread_mask_t mask;
  } simt_resp_t;

  // ==========================================================================
  // State rows
  // ==========================================================================

  typedef struct packed {
    thread_kind_e kind;
    wait_t        barrier;
  } thread_state_t;

  typedef struct packed {
    pc_word_t      [SimtCfg.NumThreads-1:0] pc;
    thread_state_t [SimtCfg.NumThreads-1:0] state;
  } thread_row_t;

  typedef struct packed {
    thread_mask_t [SimtCfg.NumThreads-1:0]  sync;
    thread_mask_t [SimtCfg.NumBarriers-1:0] member;
  } barrier_row_t;

  // ==========================================================================
  // Pass through the pipeline
  // ==========================================================================

  // The intake builds one pass per accepted launch or event. PCs are carried
  // as instruction words, without the always-zero low bits.
  typedef struct packed {
    logic                               launch;
    simt_warp_t                         warp;
    simt_op_e                           op;
    barrier_t                           barrier;
    pc_word_t                           fall;
    pc_word_t                           target;
    thread_mask_t                       mask;
    thread_mask_t                       sync;
    pc_word_t [SimtCfg.NumThreads-1:0]  targets;
    simt_policy_e                       policy;
    limit_t                             limit;
  } simt_pass_t;

  // Pass after the event and the barrier releases, as group select takes it
  typedef struct packed {
    logic                               launch;
    simt_warp_t                         warp;
    simt_op_e                           op;
    simt_policy_e                       policy;
    limit_t                             limit;
    thread_row_t                        threads;
    barrier_row_t                       barriers;
    thread_mask_t                       ready;
    thread_mask_t                       conv_wait;
    thread_mask_t                       waiting;
    thread_mask_t                       old_group;
  } simt_released_t;

  // Statistics of one pass, for the counters
  typedef struct packed {
    logic           launch;
    logic           event_valid;
    simt_op_e       event_op;
    logic           drop;
    logic           divergent;
    release_count_t releases;
    logic           rotation;
    logic           early_release;
    logic           group;
    active_t        active;
    logic           fault;
  } simt_stat_t;

  // ==========================================================================
  // Registers
  // ==========================================================================

  // verilog_format: off
  localparam logic [ApbDataWidth-1:0] SimtId = 32'h5454_5301;

  localparam logic [ApbAddrWidth-1:0] RegId        = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegCtrl      = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegStatus    = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegErrStatus = 12'h00c;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegCntCtrl   = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegConfig    = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegCntBase   = 12'h100;

  localparam int unsigned ErrEventDrop  = 0;
  localparam int unsigned ErrLaunchDrop = 1;
  localparam int unsigned ErrFault      = 2;
  localparam int unsigned NumErrors     = 3;

  localparam int unsigned CntLaunches  = 0;
  localparam int unsigned CntEventBase = 1;
  localparam int unsigned CntDivergent = 9;
  localparam int unsigned CntReleases  = 10;
  localparam int unsigned CntRotations = 11;
  localparam int unsigned CntEarly     = 12;
  localparam int unsigned CntGroups    = 13;
  localparam int unsigned CntActive    = 14;
  localparam int unsigned CntFaults    = 15;
  localparam int unsigned CntDrops     = 16;
  localparam int unsigned NumCounters  = 17;
  // verilog_format: on

endpackage
