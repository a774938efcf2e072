// ============================================================================
// ttc_lsu_model_pkg.sv
// Transaction-level model of the load-store unit
// ============================================================================

package ttc_lsu_model_pkg;

  import ttc_lsu_pkg::*;

  // ==========================================================================
  // Sizes and timing
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned ModelLanes       = LsuCfg.NumLanes;
  localparam int unsigned ModelWarps       = LsuCfg.NumWarps;
  localparam int unsigned ModelRegs        = LsuCfg.NumRegs;
  localparam int unsigned ModelBanks       = LsuCfg.NumBanks;
  localparam int unsigned ModelSector      = LsuCfg.SectorBytes;
  localparam int unsigned CounterBits      = LsuCfg.CounterWidth;

  // Latencies of an otherwise idle unit with the writeback port ready
  localparam int unsigned SharedOnePass    = 7;
  localparam int unsigned SharedPassBase   = 6;
  localparam int unsigned GlobalFirstIssue = 5;
  localparam int unsigned GlobalIssueBase  = 4;
  localparam int unsigned GatherLatency    = 4;
  localparam int unsigned ReleaseLatency   = 3;
  localparam int unsigned FenceIdle        = 3;
  localparam int unsigned FenceAfterLoad   = 2;
  localparam int unsigned FenceAfterWrite  = 3;
  // verilog_format: on

  typedef lsu_addr_t [LaneCount-1:0] lane_addrs_t;
  typedef lsu_word_t [LaneCount-1:0] lane_words_t;

  // Starting contents of the testbench's global memory, also known to the
  // model
  function automatic logic [7:0] global_initial_byte(lsu_addr_t address);
    logic [31:0] mixed = 32'(address) * 32'h9e37_79b1;
    return mixed[31:24] ^ mixed[7:0] ^ 8'h5a;
  endfunction

  function automatic lsu_addr_t sector_base(lsu_addr_t address);
    return address & ~lsu_addr_t'(ModelSector - 1);
  endfunction

  function automatic int unsigned size_bytes(lsu_size_e size);
    return 1 << int'(size);
  endfunction

  typedef class lsu_instr;

  // ==========================================================================
  // One sector request
  // ==========================================================================

  class lsu_sector;
    bit              write;
    lsu_addr_t       address;
    lane_mask_t      lanes;
    sector_data_t    data;
    sector_strb_t    strb;
    bit              error;
    int unsigned     seq;
    lsu_instr        owner;

    // Filled in by the testbench
    bit              seen_valid;
    longint unsigned valid_cycle;
    longint unsigned take_cycle;
    bit              data_taken;
    bit              responded;
    longint unsigned resp_cycle;
  endclass

  // ==========================================================================
  // One accepted request and its predicted outcome
  // ==========================================================================

  class lsu_instr;
    int unsigned     id;
    lsu_req_t        req;
    int unsigned     warp;
    bit              illegal;
    bit              load;
    bit              store;
    bit              fence;
    bit              global_space;
    lane_addrs_t     address;
    lane_mask_t      live;
    lane_mask_t      misaligned;
    lane_mask_t      out_of_range;
    int unsigned     live_count;
    int unsigned     degree;
    int unsigned     passes;
    int unsigned     sector_count;
    lsu_sector       sectors[$];
    bit              has_wb;
    lsu_wb_t         wb;
    lane_mask_t      compare;
    string           tag;

    // Filled in by the testbench
    longint unsigned take_cycle;
    longint unsigned wb_valid_cycle;
    longint unsigned wb_cycle;
    bit              done;
    int unsigned     reads_done;
    int unsigned     writes_done;
    int unsigned     aw_taken;
    lsu_instr        ordered[$];
    int unsigned     later_loads_seen;

    function bit stores_complete();
      return writes_done == sector_count;
    endfunction
  endclass

  // ==========================================================================
  // Reference model
  // ==========================================================================

  class lsu_model;

    // Memories. Shared memory is not reset and starts unknown.
    logic [7:0]      smem          [SharedBytes];
    bit              sknown        [SharedBytes];
    logic [7:0]      gmem          [lsu_addr_t];
    bit              gunknown      [lsu_addr_t];

    // Sectors at which the testbench memory answers with an error
    bit              read_error    [lsu_addr_t];
    bit              write_error   [lsu_addr_t];

    // Registers
    bit              count_enable;
    logic [NumErrors-1:0] irq_enable;
    logic [NumErrors-1:0] err_bits;
    int unsigned     err_warps[$];
    longint unsigned counter       [NumCounters];
    longint unsigned high_latch    [NumCounters];

    int unsigned     next_seq;
    int unsigned     error_events  [NumErrors];

    function new();
      for (int b = 0; b < SharedBytes; b++) begin
        smem[b]   = '0;
        sknown[b] = 0;
      end
      reset();
    endfunction

    // ========================================================================
    // Reset and error addresses
    // ========================================================================

    // Registers and counters only. The memories keep their contents, and the
    // testbench marks the bytes of stores in flight with forget_*.
    function void reset();
      count_enable = 1;
      irq_enable   = '0;
      err_bits     = '0;
      err_warps.delete();
      for (int n = 0; n < NumCounters; n++) begin
        counter[n]    = 0;
        high_latch[n] = 0;
      end
      for (int e = 0; e < NumErrors; e++) error_events[e] = 0;
      next_seq = 0;
    endfunction

    function void set_read_error(lsu_addr_t address, bit on);
      if (on) read_error[sector_base(address)] = 1;
      else if (read_error.exists(sector_base(address))) read_error.delete(sector_base(address));
    endfunction

    function void set_write_error(lsu_addr_t address, bit on);
      if (on) write_error[sector_base(address)] = 1;
      else if (write_error.exists(sector_base(address))) write_error.delete(sector_base(address));
    endfunction

    function bit reads_fail(lsu_addr_t address);
      return read_error.exists(sector_base(address));
    endfunction

    function bit writes_fail(lsu_addr_t address);
      return write_error.exists(sector_base(address));
    endfunction

    // ========================================================================
    // Memory images
    // ========================================================================

    function logic [7:0] global_byte(lsu_addr_t address);
      return gmem.exists(address) ? gmem[address] : global_initial_byte(address);
    endfunction

    function bit global_known(lsu_addr_t address);
      return !gunknown.exists(address);
    endfunction

    function void write_global(lsu_addr_t address, logic [7:0] value, bit known);
      gmem[address] = value;
      if (known && gunknown.exists(address)) gunknown.delete(address);
      if (!known) gunknown[address] = 1;
    endfunction

    function void write_shared(int unsigned address, logic [7:0] value);
      smem[address]   = value;
      sknown[address] = 1;
    endfunction

    // A word written by a shared store in flight at a reset is undefined
    function void forget_shared_store(lsu_instr it);
      for (int i = 0; i < ModelLanes; i++) begin
        if (!it.live[i]) continue;
        for (int k = 0; k < WordBytes; k++) begin
          sknown[(int'(it.address[i]) & ~3) + k] = 0;
        end
      end
    endfunction

    function void forget_sector(lsu_sector s);
      for (int k = 0; k < ModelSector; k++) begin
        if (s.strb[k]) gunknown[s.address + lsu_addr_t'(k)] = 1;
      end
    endfunction

    // ========================================================================
    // Counters and errors
    // ========================================================================

    function void count(int unsigned n, int unsigned amount);
      if (count_enable) counter[n] += amount;
    endfunction

    function void raise(int unsigned kind, int unsigned warp);
      if (err_bits == '0) err_warps.delete();
      err_bits[kind] = 1'b1;
      err_warps.push_back(warp);
      error_events[kind]++;
      count(CntErrorBase + kind, 1);
    endfunction

    function void stray_read();
      raise(ErrStrayRead, 0);
    endfunction

    function void stray_write();
      raise(ErrStrayWrite, 0);
    endfunction

    function bit counter_exact(int unsigned n);
      return !(n inside {CntHazardStalls, CntFullStalls, CntSlotStalls});
    endfunction

    // WARP may hold the warp of any error since the bits were last all clear,
    // because the model does not time the errors
    function bit err_warp_allowed(int unsigned warp);
      foreach (err_warps[i]) if (err_warps[i] == warp) return 1;
      return 0;
    endfunction

    // ========================================================================
    // Requests
    // ========================================================================

    function lsu_instr accept(lsu_req_t req, int unsigned id);
      lsu_instr it = new();
      it.id      = id;
      it.req     = req;
      it.warp    = int'(req.warp);
      it.load    = req.op == OpLoad;
      it.store   = req.op == OpStore;
      it.fence   = req.op == OpFence;
      it.global_space  = req.space == SpaceGlobal;
      it.compare = '1;
      it.wb      = '0;

      // Illegal requests
      if (req.op == OpIllegal || ((it.load || it.store) && req.size == SizeIllegal)) begin
        it.illegal = 1;
        it.load    = 0;
        it.store   = 0;
        it.fence   = 0;
        raise(ErrIllegal, it.warp);
        return it;
      end

      // Fences
      if (it.fence) begin
        it.global_space  = 0;
        it.has_wb  = 1;
        it.wb.warp = req.warp;
        it.wb.kind = WbFence;
        count(CntFences, 1);
        return it;
      end

      check_lanes(it);
      if (it.global_space) run_global(it);
      else run_shared(it);

      if (it.load) begin
        it.has_wb  = 1;
        it.wb.warp = req.warp;
        it.wb.dst  = req.dst;
        it.wb.kind = WbLoad;
        it.wb.mask = req.mask;
        it.wb.error = it.wb.error || (req.mask & ~it.live) != '0;
      end
      return it;
    endfunction

    // Address checks of every lane of the mask
    local function void check_lanes(lsu_instr it);
      int unsigned bytes = size_bytes(it.req.size);
      it.live         = '0;
      it.misaligned   = '0;
      it.out_of_range = '0;
      it.live_count   = 0;
      for (int i = 0; i < ModelLanes; i++) begin
        it.address[i] = it.req.base[i] + it.req.offset;
        if (!it.req.mask[i]) continue;
        if ((int'(it.address[i]) & (bytes - 1)) != 0) begin
          it.misaligned[i] = 1'b1;
        end else if (!it.global_space && (it.address[i] >> SharedAddrWidth) != '0) begin
          it.out_of_range[i] = 1'b1;
        end else begin
          it.live[i] = 1'b1;
          it.live_count++;
        end
      end
      if (it.misaligned != '0) raise(ErrMisaligned, it.warp);
      if (it.out_of_range != '0) raise(ErrSharedRange, it.warp);
    endfunction

    local function lsu_word_t extend(logic [31:0] raw, lsu_size_e size, bit sign);
      case (size)
        Size8:   return {{24{sign & raw[7]}}, raw[7:0]};
        Size16:  return {{16{sign & raw[15]}}, raw[15:0]};
        default: return raw;
      endcase
    endfunction

    // ========================================================================
    // Shared space
    // ========================================================================

    // Largest count of distinct words touched in one bank by the live lanes
    function int unsigned shared_degree(lane_addrs_t address, lane_mask_t live);
      int unsigned worst = 0;
      int unsigned per_bank[ModelBanks];
      for (int b = 0; b < ModelBanks; b++) per_bank[b] = 0;
      for (int i = 0; i < ModelLanes; i++) begin
        bit repeated = 0;
        int unsigned bank;
        if (!live[i]) continue;
        for (int j = 0; j < i; j++) begin
          if (live[j] && (address[j] >> 2) == (address[i] >> 2)) repeated = 1;
        end
        if (repeated) continue;
        bank = (int'(address[i]) >> BankLsb) % ModelBanks;
        per_bank[bank]++;
        if (per_bank[bank] > worst) worst = per_bank[bank];
      end
      return worst;
    endfunction

    local function void run_shared(lsu_instr it);
      int unsigned bytes = size_bytes(it.req.size);
      it.degree = shared_degree(it.address, it.live);
      it.passes = it.degree > 1 ? it.degree : 1;
      count(it.load ? CntSharedLoads : CntSharedStores, 1);
      count(CntSharedPasses, it.passes);
      count(CntConflictPass, it.passes - 1);
      if (it.store && it.req.size != Size32) count(CntRmwPasses, it.degree);

      // Ascending lanes, so that the highest lane of a byte wins
      for (int i = 0; i < ModelLanes; i++) begin
        int unsigned address = int'(it.address[i]);
        if (!it.live[i]) continue;
        if (it.store) begin
          for (int k = 0; k < bytes; k++) write_shared(address + k, it.req.data[i][8*k+:8]);
        end else begin
          logic [31:0] raw = '0;
          bit          known = 1;
          for (int k = 0; k < bytes; k++) begin
            raw[8*k+:8] = smem[address + k];
            if (!sknown[address + k]) known = 0;
          end
          it.wb.data[i] = extend(raw, it.req.size, it.req.sign);
          if (!known) it.compare[i] = 1'b0;
        end
      end
    endfunction

    // ========================================================================
    // Global space
    // ========================================================================

    local function void run_global(lsu_instr it);
      int unsigned bytes = size_bytes(it.req.size);
      lane_mask_t  pending = it.live;
      count(it.load ? CntGlobalLoads : CntGlobalStores, 1);
      count(CntGlobalLanes, it.live_count);

      // One sector request per distinct sector, in the order of their lowest
      // lanes
      while (pending != '0) begin
        lsu_sector s = new();
        int unsigned leader = 0;
        while (!pending[leader]) leader++;
        s.write   = it.store;
        s.address = sector_base(it.address[leader]);
        s.lanes   = '0;
        s.data    = '0;
        s.strb    = '0;
        s.owner   = it;
        s.seq     = next_seq;
        next_seq++;
        for (int i = leader; i < ModelLanes; i++) begin
          if (pending[i] && sector_base(it.address[i]) == s.address) begin
            s.lanes[i] = 1'b1;
            pending[i] = 1'b0;
          end
        end
        for (int i = 0; i < ModelLanes; i++) begin
          int unsigned offset = int'(it.address[i] - s.address);
          if (!s.lanes[i] || !it.store) continue;
          for (int k = 0; k < bytes; k++) begin
            s.data[8*(offset+k)+:8] = it.req.data[i][8*k+:8];
            s.strb[offset+k]        = 1'b1;
          end
        end
        if (it.store) begin
          s.error = writes_fail(s.address);
          if (s.error) raise(ErrWriteResp, it.warp);
          for (int k = 0; k < ModelSector; k++) begin
            if (s.strb[k]) write_global(s.address + lsu_addr_t'(k), s.data[8*k+:8], !s.error);
          end
        end else begin
          s.error = reads_fail(s.address);
          if (s.error) raise(ErrReadResp, it.warp);
        end
        it.sectors.push_back(s);
      end
      it.sector_count = it.sectors.size();
      count(it.load ? CntSectorReads : CntSectorWrites, it.sector_count);

      // Load data, lane by lane
      if (it.load) begin
        foreach (it.sectors[n]) begin
          lsu_sector s = it.sectors[n];
          if (s.error) it.wb.error = 1'b1;
          for (int i = 0; i < ModelLanes; i++) begin
            logic [31:0] raw = '0;
            bit          known = 1;
            if (!s.lanes[i] || s.error) continue;
            for (int k = 0; k < bytes; k++) begin
              raw[8*k+:8] = global_byte(it.address[i] + lsu_addr_t'(k));
              if (!global_known(it.address[i] + lsu_addr_t'(k))) known = 0;
            end
            it.wb.data[i] = extend(raw, it.req.size, it.req.sign);
            if (!known) it.compare[i] = 1'b0;
          end
        end
      end
    endfunction

    // ========================================================================
    // Registers
    // ========================================================================

    function logic [ApbDataWidth-1:0] config0();
      return {8'(LsuCfg.SectorBytes), 8'(LsuCfg.NumBanks), 8'(LsuCfg.NumLanes),
              8'(LsuCfg.NumWarps)};
    endfunction

    function logic [ApbDataWidth-1:0] config1();
      return {8'(LsuCfg.NumSlots), 8'(LsuCfg.NumEntries), 16'(LsuCfg.BankWords)};
    endfunction

    function longint unsigned counter_value(int unsigned n);
      if (CounterBits >= 64) return counter[n];
      return counter[n] & ((64'd1 << CounterBits) - 1);
    endfunction

    // Returns the pslverr that the access must give. ERR_STATUS.WARP is
    // returned as 0 and compared with err_warp_allowed.
    function bit apb_read(logic [ApbAddrWidth-1:0] address, bit idle,
                          output logic [ApbDataWidth-1:0] data);
      data = '0;
      if (address[1:0] != 2'b00) return 1;
      if (address >= RegCntBase && address < RegCntBase + 12'(8 * NumCounters)) begin
        int unsigned n = (int'(address) - int'(RegCntBase)) / 8;
        if (address[2] == 1'b0) begin
          longint unsigned value = counter_value(n);
          high_latch[n] = value >> 32;
          data = value[31:0];
        end else begin
          data = high_latch[n][31:0];
        end
        return 0;
      end
      case (address)
        RegId:        data = LsuId;
        RegStatus:    data = {31'b0, idle};
        RegErrStatus: data = 32'(err_bits);
        RegIrqEnable: data = 32'(irq_enable);
        RegCntCtrl:   data = {31'b0, count_enable};
        RegConfig0:   data = config0();
        RegConfig1:   data = config1();
        default:      return 1;
      endcase
      return 0;
    endfunction

    function bit apb_write(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] data,
                           logic [ApbDataWidth/8-1:0] strobe);
      if (address[1:0] != 2'b00 || strobe != '1) return 1;
      case (address)
        RegErrStatus: begin
          err_bits &= ~data[NumErrors-1:0];
          if (err_bits == '0) err_warps.delete();
        end
        RegIrqEnable: irq_enable = data[NumErrors-1:0];
        RegCntCtrl: begin
          count_enable = data[0];
          if (data[1]) begin
            for (int n = 0; n < NumCounters; n++) begin
              counter[n]    = 0;
              high_latch[n] = 0;
            end
          end
        end
        default: return 1;
      endcase
      return 0;
    endfunction

    function bit irq_expected();
      return (err_bits & irq_enable) != '0;
    endfunction

  endclass

endpackage
