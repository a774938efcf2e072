// ============================================================================
// ttc_rt_mem_pkg.sv
// AXI read memory of the traversal unit's testbench
// ============================================================================

package ttc_rt_mem_pkg;

  import ttc_rt_pkg::*;
  import ttc_rt_case_pkg::*;
  import ttc_tb_random_pkg::tb_random;

  // ==========================================================================
  // Bursts and beats
  // ==========================================================================

  class rt_burst;
    int unsigned     id;
    logic [31:0]     address;
    int unsigned     length;
    int unsigned     sent;
    bit              early;
    bit              no_last;
    longint unsigned take_cycle;
    longint unsigned due;
  endclass

  typedef struct {
    bit              valid;
    bit              stray;
    int unsigned     id;
    logic [31:0]     address;
    int unsigned     index;
    rt_beat_data_t   data;
    logic [1:0]      resp;
    logic            last;
    bit              protocol;
  } rt_r_beat_t;

  // ==========================================================================
  // Memory
  // ==========================================================================

  class rt_memory;
    rt_case          scene;
    tb_random        rng;

    // Settings
    int unsigned     latency_min;
    int unsigned     latency_max;
    int unsigned     gap_min;
    int unsigned     gap_max;
    bit              interleave;
    int unsigned     group_size;
    int unsigned     group_wait;
    int unsigned     ar_ready_percent;
    int unsigned     stray_budget;
    int unsigned     stray_percent;

    // State
    rt_burst         queue[$];
    rt_burst         group[$];
    int unsigned     group_next;
    rt_burst         current;
    rt_burst         offer_burst;
    rt_r_beat_t      offer;

    // Counts since the last clear
    longint unsigned bursts;
    longint unsigned beats;
    longint unsigned strays;
    longint unsigned first_protocol_cycle;
    bit              protocol_seen;
    string           problems[$];

    function new(tb_random rng);
      this.rng = rng;
      defaults();
      reset();
      clear_counts();
    endfunction

    // ------------------------------------------------------------------------
    // Settings
    // ------------------------------------------------------------------------

    function void defaults();
      latency_min      = 2;
      latency_max      = 40;
      gap_min          = 0;
      gap_max          = 2;
      interleave       = 1;
      group_size       = 0;
      group_wait       = 0;
      ar_ready_percent = 100;
      stray_budget     = 0;
      stray_percent    = 0;
    endfunction

    // Every first beat exactly the given cycles after its AR when the channel
    // is free, beats of a burst back to back, oldest burst first
    function void fixed(int unsigned latency);
      latency_min = latency;
      latency_max = latency;
      gap_min     = 0;
      gap_max     = 0;
      interleave  = 0;
      group_size  = 0;
    endfunction

    // Bursts that are due together are released as a group and served one
    // beat each in turn, so that the second beats of the group's leaves come
    // in consecutive cycles
    function void grouped(int unsigned size, int unsigned wait_cycles);
      group_size = size;
      group_wait = wait_cycles;
      gap_min    = 0;
      gap_max    = 0;
    endfunction

    function void reset();
      queue.delete();
      group.delete();
      group_next  = 0;
      current     = null;
      offer_burst = null;
      offer.valid = 0;
    endfunction

    function void clear_counts();
      bursts               = 0;
      beats                = 0;
      strays               = 0;
      first_protocol_cycle = 0;
      protocol_seen        = 0;
    endfunction

    function bit quiet();
      return queue.size() == 0 && !offer.valid;
    endfunction

    function bit id_busy(int unsigned id);
      foreach (queue[n]) if (queue[n].id == id) return 1;
      return 0;
    endfunction

    // ------------------------------------------------------------------------
    // AR
    // ------------------------------------------------------------------------

    function bit ar_ready();
      return rng.chance(ar_ready_percent);
    endfunction

    function void take_ar(longint unsigned cycle, int unsigned id, logic [31:0] address,
                          logic [7:0] len);
      rt_burst b;
      if (id_busy(id)) begin
        problems.push_back($sformatf("AR of ID %0d at %h while its burst is outstanding", id,
                                     address));
      end
      b            = new();
      b.id         = id;
      b.address    = address;
      b.length     = int'(len) + 1;
      b.sent       = 0;
      b.early      = 0;
      b.no_last    = 0;
      b.take_cycle = cycle;
      b.due        = cycle + rng.between(latency_min, latency_max);
      if (scene != null && scene.rlast_early.exists(address) &&
          scene.rlast_early[address] < b.length) begin
        b.length = scene.rlast_early[address];
        b.early  = 1;
      end
      if (scene != null && scene.rlast_missing.exists(address)) b.no_last = 1;
      queue.push_back(b);
      bursts++;
    endfunction

    // ------------------------------------------------------------------------
    // R
    // ------------------------------------------------------------------------

    // Bursts whose next beat may go now, the oldest of each ID only
    function void due_bursts(longint unsigned cycle, ref rt_burst due[$]);
      bit seen[int unsigned];
      due.delete();
      foreach (queue[n]) begin
        if (seen.exists(queue[n].id)) continue;
        seen[queue[n].id] = 1;
        if (queue[n].due <= cycle) due.push_back(queue[n]);
      end
    endfunction

    function rt_burst pick(longint unsigned cycle);
      rt_burst due[$];
      due_bursts(cycle, due);

      // Grouped bursts, in turn
      if (group_size != 0) begin
        if (group.size() == 0 && due.size() != 0 &&
            (due.size() >= group_size || due.size() == queue.size() ||
             cycle >= due[0].due + group_wait)) begin
          group      = due;
          group_next = 0;
        end
        if (group.size() == 0) return null;
        if (group_next >= group.size()) group_next = 0;
        return group[group_next];
      end

      // One burst at a time
      if (!interleave) begin
        if (current != null) return current.due <= cycle ? current : null;
        if (due.size() == 0) return null;
        current = due[0];
        return current;
      end

      if (due.size() == 0) return null;
      return due[rng.below(due.size())];
    endfunction

    // Beat on R in this cycle. A beat stays offered until it is taken. The
    // ID of an AR offered in this cycle is never used for a stray beat.
    function void drive(longint unsigned cycle, bit ar_offered, int unsigned ar_id);
      rt_burst b;
      if (offer.valid) return;
      b = pick(cycle);
      if (b != null) begin
        logic [31:0] address;
        address           = b.address + 32'(BeatBytes * b.sent);
        offer_burst       = b;
        offer.valid       = 1;
        offer.stray       = 0;
        offer.id          = b.id;
        offer.address     = address;
        offer.index       = b.sent;
        offer.data        = scene != null && scene.beat.exists(address) ? scene.beat[address] : '0;
        offer.resp        = scene != null && scene.rresp.exists(address) ? scene.rresp[address] :
                                                                            RespOkay;
        offer.last        = b.sent + 1 == b.length && !b.no_last;
        offer.protocol    = b.sent + 1 == b.length && (b.early || b.no_last);
        return;
      end

      // A beat whose ID has no outstanding burst
      if (stray_budget != 0 && rng.chance(stray_percent)) begin
        int unsigned free_ids[$];
        for (int unsigned id = 0; id < NumSlots; id++) begin
          if (!id_busy(id) && !(ar_offered && ar_id == id)) free_ids.push_back(id);
        end
        if (free_ids.size() == 0) return;
        offer_burst    = null;
        offer.valid    = 1;
        offer.stray    = 1;
        offer.id       = free_ids[rng.below(free_ids.size())];
        offer.address  = '0;
        offer.index    = 0;
        offer.data     = {8{rng.next()}};
        offer.resp     = RespOkay;
        offer.last     = rng.chance(50);
        offer.protocol = 1;
      end
    endfunction

    // The offered beat was taken at the end of the cycle
    function void accept(longint unsigned cycle);
      rt_burst b;
      if (!offer.valid) return;
      beats++;
      if (offer.protocol && !protocol_seen) begin
        protocol_seen        = 1;
        first_protocol_cycle = cycle;
      end
      if (offer.stray) begin
        strays++;
        stray_budget--;
        offer.valid = 0;
        return;
      end
      b = offer_burst;
      b.sent++;
      b.due = cycle + 1 + rng.between(gap_min, gap_max);
      if (b.sent == b.length) begin
        foreach (queue[n]) begin
          if (queue[n] == b) begin
            queue.delete(n);
            break;
          end
        end
        foreach (group[n]) begin
          if (group[n] == b) begin
            group.delete(n);
            if (group_next > n) group_next--;
            break;
          end
        end
        if (current == b) current = null;
      end else if (group_size != 0) begin
        group_next++;
      end
      if (group_size != 0 && group_next >= group.size()) group_next = 0;
      offer.valid = 0;
      offer_burst = null;
    endfunction

  endclass

endpackage
