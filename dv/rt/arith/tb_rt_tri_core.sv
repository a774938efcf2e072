// ============================================================================
// tb_rt_tri_core.sv
// Triangle test core testbench against exact vectors
// ============================================================================

module tb_rt_tri_core;

  import ttc_fp_pkg::*;
  import ttc_rt_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned MaxKinds = 32;
  localparam int unsigned PhaseCycles = 1000;
  localparam longint DefaultWatchdog = 2_000_000;

  typedef struct {
    int unsigned    kind;
    int unsigned    group;
    rt_tri_ray_t    ray;
    rt_word_t [8:0] vertices;
    logic           hit;
  } vector_t;

  typedef struct {
    int unsigned index;
    bit          second;
    longint      due;
  } flight_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic          clk;
  logic          rst_n;
  logic          valid;
  logic          second;
  slot_t         slot;
  rt_tri_ray_t   ray;
  rt_beat_data_t data;
  logic          result_valid;
  logic          hit;

  ttc_rt_tri_core u_dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .valid_i  (valid),
    .second_i (second),
    .slot_i   (slot),
    .ray_i    (ray),
    .data_i   (data),
    .valid_o  (result_valid),
    .hit_o    (hit)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = !clk;
  end

  // ==========================================================================
  // Vector file
  // ==========================================================================

  vector_t     vectors[$];
  string       kind_names[MaxKinds];
  int unsigned kind_count;
  int unsigned declared;
  int unsigned declared_groups;

  task automatic load_vectors(input string path);
    int          fd;
    int          status;
    string       line;
    string       name;
    int unsigned line_number;
    int unsigned kind;
    logic [31:0] words[20];
    logic [38:0] shear[3];
    vector_t     vector;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "rt-tri-core: cannot open vector file %s", path);
    end
    declared        = 0;
    declared_groups = 0;
    kind_count      = 0;
    line_number     = 0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      if (line.len() <= 1) begin
        continue;
      end
      if (line.getc(0) == "#") begin
        if ($sscanf(line, "# kind %d %s", kind, name) == 2 && kind < MaxKinds) begin
          kind_names[kind] = name;
          kind_count = (kind + 1 > kind_count) ? kind + 1 : kind_count;
        end
        void'($sscanf(line, "# cases %d", declared));
        void'($sscanf(line, "# groups %d", declared_groups));
        continue;
      end
      status = $sscanf(
          line, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", words[0],
          words[1], words[2], words[3], words[4], words[5], words[6], words[7], shear[0], shear[1],
          shear[2], words[8], words[9], words[10], words[11], words[12], words[13], words[14],
          words[15], words[16], words[17], words[18], words[19]);
      if (status != 23 || words[0] >= kind_count || words[5] > 2 || words[6] > 2
          || words[7] > 2) begin
        $fatal(1, "rt-tri-core: cannot parse line %0d of %s", line_number, path);
      end
      vector.kind  = words[0];
      vector.group = words[1];
      for (int unsigned axis = 0; axis < 3; axis++) begin
        vector.ray.origin[axis] = words[2+axis];
      end
      vector.ray.kx   = rt_axis_e'(words[5][1:0]);
      vector.ray.ky   = rt_axis_e'(words[6][1:0]);
      vector.ray.kz   = rt_axis_e'(words[7][1:0]);
      vector.ray.sx   = fp_ext_t'(shear[0]);
      vector.ray.sy   = fp_ext_t'(shear[1]);
      vector.ray.sz   = fp_ext_t'(shear[2]);
      vector.ray.tmin = words[8];
      vector.ray.tmax = words[9];
      for (int unsigned i = 0; i < 9; i++) begin
        vector.vertices[i] = words[10+i];
      end
      vector.hit = words[19][0];
      vectors.push_back(vector);
    end
    $fclose(fd);
    if (declared == 0 || declared != vectors.size()) begin
      $fatal(1, "rt-tri-core: %s holds %0d cases, its header says %0d", path, vectors.size(),
             declared);
    end
  endtask

  // ==========================================================================
  // Beats
  // ==========================================================================

  // First beat: v0, v1, v2.x, v2.y. Second beat: v2.z, the rest is reserved.
  function automatic rt_beat_data_t first_beat(input vector_t vector);
    rt_beat_data_t beat;
    for (int unsigned word = 0; word < WordsPerBeat; word++) begin
      beat[WordWidth*word+:WordWidth] = vector.vertices[word];
    end
    return beat;
  endfunction

  function automatic rt_beat_data_t second_beat(input vector_t vector);
    rt_beat_data_t beat;
    beat[WordWidth-1:0] = vector.vertices[8];
    for (int unsigned word = 1; word < WordsPerBeat; word++) begin
      beat[WordWidth*word+:WordWidth] = $urandom;
    end
    return beat;
  endfunction

  function automatic rt_tri_ray_t random_ray();
    logic [$bits(rt_tri_ray_t)-1:0] bits;
    bits = '0;
    for (int unsigned i = 0; i < $bits(rt_tri_ray_t); i += 32) begin
      bits = (bits << 32) | $bits(rt_tri_ray_t)'($urandom);
    end
    return rt_tri_ray_t'(bits);
  endfunction

  function automatic rt_beat_data_t random_data();
    rt_beat_data_t beat;
    for (int unsigned word = 0; word < WordsPerBeat; word++) begin
      beat[WordWidth*word+:WordWidth] = $urandom;
    end
    return beat;
  endfunction

  // ==========================================================================
  // Stimulus and check
  // ==========================================================================

  flight_t     flight[$];
  longint      cycle;
  int unsigned next_case;
  int unsigned matched;
  int unsigned mismatched;
  int unsigned gap_percent;
  bit          watertight;
  bit          running;
  longint      watchdog_cycles;
  int unsigned kind_cases[MaxKinds];
  int unsigned kind_hits[MaxKinds];
  int unsigned kind_errors[MaxKinds];

  // Slots holding a first beat, and the case each holds
  int          slot_case[NumSlots];
  int unsigned pending[$];
  int unsigned pending_limit;
  int          last_freed;
  int unsigned back_to_back_seconds;
  int unsigned first_valid;
  logic        previous_second;
  int unsigned previous_slot;

  // Occlusion per group (ray) of the watertightness vectors
  bit          group_rtl[int unsigned];
  bit          group_model[int unsigned];

  function automatic void report(input string text);
    mismatched++;
    if (mismatched <= MaxReports) begin
      $error("%s", text);
    end
  endfunction

  function automatic string describe(input int unsigned index);
    vector_t vector;
    vector = vectors[index];
    return $sformatf({"case %0d (%s) origin %h %h %h axes %0d %0d %0d shear %h %h %h",
                      " tmin %h tmax %h v0 %h %h %h v1 %h %h %h v2 %h %h %h"}, index,
                     kind_names[vector.kind], vector.ray.origin[0], vector.ray.origin[1],
                     vector.ray.origin[2], vector.ray.kx, vector.ray.ky, vector.ray.kz,
                     vector.ray.sx, vector.ray.sy, vector.ray.sz, vector.ray.tmin,
                     vector.ray.tmax, vector.vertices[0], vector.vertices[1],
                     vector.vertices[2], vector.vertices[3], vector.vertices[4],
                     vector.vertices[5], vector.vertices[6], vector.vertices[7],
                     vector.vertices[8]);
  endfunction

  task automatic check_result(input flight_t entry);
    vector_t vector;
    vector = vectors[entry.index];
    kind_cases[vector.kind]++;
    if (result_valid !== 1'b1) begin
      kind_errors[vector.kind]++;
      report($sformatf("rt-tri-core: %s: no result after %0d cycles", describe(entry.index),
                       TriCoreLatency));
      return;
    end
    kind_hits[vector.kind] += (hit === 1'b1);
    group_rtl[vector.group] = group_rtl[vector.group] | (hit === 1'b1);
    if (hit !== vector.hit) begin
      kind_errors[vector.kind]++;
      report($sformatf("rt-tri-core: %s: expected hit %b seen %b", describe(entry.index),
                       vector.hit, hit));
    end else begin
      matched++;
    end
  endtask

  // A new first beat goes to a free slot, often the one freed last, so that a
  // slot's buffer is written again right after its second beat was read.
  function automatic int unsigned pick_free_slot();
    int unsigned free[$];
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (slot_case[s] < 0) begin
        free.push_back(s);
      end
    end
    if (last_freed >= 0 && slot_case[last_freed] < 0 && $urandom_range(99) < 30) begin
      return last_freed;
    end
    return free[$urandom_range(free.size() - 1)];
  endfunction

  always @(posedge clk) begin
    bit          can_first;
    bit          do_first;
    int unsigned position;
    int unsigned s;
    int unsigned index;
    if (running) begin
      cycle = cycle + 1;
      if (cycle > watchdog_cycles) begin
        $fatal(1, "rt-tri-core: watchdog after %0d cycles", cycle);
      end

      // Outputs of the cycle before this edge
      if (result_valid !== 1'b0 && result_valid !== 1'b1) begin
        report($sformatf("rt-tri-core: valid_o unknown in cycle %0d", cycle - 1));
      end else if (flight.size() != 0 && flight[0].due == cycle && !flight[0].second) begin
        // The contract leaves valid_o open for a first beat
        void'(flight.pop_front());
        first_valid += result_valid;
      end else if (flight.size() != 0 && flight[0].due == cycle) begin
        check_result(flight.pop_front());
      end else if (result_valid === 1'b1) begin
        report($sformatf("rt-tri-core: result with no second beat in cycle %0d", cycle - 1));
      end

      // Interleaving depth of this phase
      if (cycle % PhaseCycles == 0) begin
        case ($urandom_range(4))
          0: pending_limit = 1;
          1: pending_limit = 2;
          2: pending_limit = 4;
          3: pending_limit = 8;
          default: pending_limit = NumSlots;
        endcase
        if (pending_limit > NumSlots) begin
          pending_limit = NumSlots;
        end
      end

      // Beat of the cycle after this edge: a first beat of the next case on a
      // free slot, or the second beat of any slot holding a first beat
      can_first = next_case < vectors.size() && pending.size() < pending_limit;
      if (!can_first && pending.size() == 0) begin
        valid  <= 1'b0;
        second <= 1'b0;
        slot   <= slot_t'($urandom);
        ray    <= random_ray();
        data   <= random_data();
        previous_second = 1'b0;
      end else if ($urandom_range(99) < gap_percent) begin
        valid  <= 1'b0;
        second <= 1'($urandom);
        slot   <= slot_t'($urandom);
        ray    <= random_ray();
        data   <= random_data();
        previous_second = 1'b0;
      end else begin
        do_first = can_first && (pending.size() == 0 || $urandom_range(1) == 0);
        if (do_first) begin
          s     = pick_free_slot();
          index = next_case;
          next_case++;
          slot_case[s] = index;
          pending.push_back(s);
          flight.push_back('{index: index, second: 1'b0, due: cycle + TriCoreLatency + 1});
          valid  <= 1'b1;
          second <= 1'b0;
          slot   <= slot_t'(s);
          ray    <= vectors[index].ray;
          data   <= first_beat(vectors[index]);
          previous_second = 1'b0;
        end else begin
          position = $urandom_range(pending.size() - 1);
          s        = pending[position];
          pending.delete(position);
          index = slot_case[s];
          slot_case[s] = -1;
          last_freed = s;
          valid  <= 1'b1;
          second <= 1'b1;
          slot   <= slot_t'(s);
          ray    <= vectors[index].ray;
          data   <= second_beat(vectors[index]);
          flight.push_back('{index: index, second: 1'b1, due: cycle + TriCoreLatency + 1});
          if (previous_second && previous_slot != s) begin
            back_to_back_seconds++;
          end
          previous_second = 1'b1;
          previous_slot   = s;
        end
      end
    end
  end

  initial begin
    string       path;
    int unsigned open_rtl;
    int unsigned open_model;
    int unsigned group;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "rt-tri-core: no +vectors= file");
    end
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) begin
      watchdog_cycles = DefaultWatchdog;
    end
    if (!$value$plusargs("gap_percent=%d", gap_percent)) begin
      gap_percent = 2;
    end
    watertight = $test$plusargs("watertight");
    load_vectors(path);
    foreach (vectors[i]) begin
      group_model[vectors[i].group] = group_model.exists(vectors[i].group)
                                      ? (group_model[vectors[i].group] | vectors[i].hit)
                                      : vectors[i].hit;
      if (!group_rtl.exists(vectors[i].group)) begin
        group_rtl[vectors[i].group] = 1'b0;
      end
    end

    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_case[s] = -1;
    end
    pending_limit        = (NumSlots < 4) ? NumSlots : 4;
    last_freed           = -1;
    back_to_back_seconds = 0;
    first_valid          = 0;
    previous_second      = 1'b0;
    previous_slot        = 0;

    rst_n   = 1'b0;
    valid   = 1'b0;
    second  = 1'b0;
    slot    = '0;
    ray     = '0;
    data    = '0;
    running = 1'b0;
    cycle   = 0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    running = 1'b1;

    wait (next_case == vectors.size() && pending.size() == 0 && flight.size() == 0);
    repeat (TriCoreLatency + 2) @(posedge clk);

    for (int unsigned kind = 0; kind < kind_count; kind++) begin
      $display("rt-tri-core: %s %0d cases %0d hit %0d mismatches", kind_names[kind],
               kind_cases[kind], kind_hits[kind], kind_errors[kind]);
    end
    $display("rt-tri-core: %0d second beats of two different slots in consecutive cycles",
             back_to_back_seconds);
    $display("rt-tri-core: valid_o set for %0d of %0d first beats", first_valid, vectors.size());
    if (back_to_back_seconds == 0) begin
      $error("rt-tri-core: no second beats of different slots in consecutive cycles");
    end

    // Every ray of a closed mesh must be occluded, in the model and in the RTL
    if (watertight) begin
      open_rtl   = 0;
      open_model = 0;
      foreach (group_rtl[g]) begin
        if (!group_rtl[g]) begin
          open_rtl++;
          if (open_rtl <= MaxReports) begin
            $error("rt-tri-core: ray %0d not occluded by the RTL", g);
          end
        end
        if (!group_model[g]) begin
          open_model++;
          if (open_model <= MaxReports) begin
            $error("rt-tri-core: ray %0d not occluded by the model", g);
          end
        end
      end
      if (group_rtl.size() != declared_groups) begin
        $error("rt-tri-core: %0d rays seen, the header says %0d", group_rtl.size(),
               declared_groups);
      end
      $display("rt-tri-core: %0d rays, %0d not occluded by the RTL, %0d by the model",
               group_rtl.size(), open_rtl, open_model);
      if (open_rtl == 0 && open_model == 0 && group_rtl.size() == declared_groups
          && matched == vectors.size() && mismatched == 0) begin
        $display("rt-tri-core: watertight, %0d of %0d rays occluded, %0d of %0d cases match",
                 group_rtl.size(), declared_groups, matched, vectors.size());
      end else begin
        $error("rt-tri-core: not watertight or mismatched");
      end
    end

    if (matched == vectors.size() && mismatched == 0 && back_to_back_seconds != 0) begin
      $display("rt-tri-core: %0d of %0d cases match, latency %0d", matched, vectors.size(),
               TriCoreLatency);
    end else begin
      $error("rt-tri-core: %0d of %0d cases match, %0d mismatches", matched, vectors.size(),
             mismatched);
    end
    $finish;
  end

endmodule
