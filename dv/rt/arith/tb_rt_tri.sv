// ============================================================================
// tb_rt_tri.sv
// Triangle pipeline rate and latency testbench
// ============================================================================

module tb_rt_tri;

  import ttc_fp_pkg::*;
  import ttc_rt_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned MaxReports = 20;
  localparam longint WatchdogCycles = 1_000_000;

  typedef struct {
    rt_beat_t beat;
    logic     hit;
    logic     check_hit;
  } stimulus_t;

  typedef struct {
    int unsigned index;
    longint      due;
  } flight_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic           clk;
  logic           rst_n;
  logic           beat_valid;
  rt_beat_t       beat;
  logic           ray_rd_en;
  slot_t          ray_rd_slot;
  rt_tri_ray_t    ray;
  logic           result_valid;
  rt_tri_result_t result;

  ttc_rt_tri u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .beat_valid_i   (beat_valid),
    .beat_i         (beat),
    .ray_rd_en_o    (ray_rd_en),
    .ray_rd_slot_o  (ray_rd_slot),
    .ray_i          (ray),
    .result_valid_o (result_valid),
    .result_o       (result)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = !clk;
  end

  // ==========================================================================
  // Stream file
  // ==========================================================================

  rt_tri_ray_t ray_ram[NumSlots];
  bit          ray_loaded[NumSlots];
  stimulus_t   beats[$];
  int unsigned declared;

  task automatic load_stream(input string path);
    int          fd;
    string       line;
    int unsigned line_number;
    logic [31:0] words[16];
    logic [38:0] shear[3];
    stimulus_t   stimulus;
    bit          error_first[NumSlots];

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "rt-tri-rate: cannot open stream file %s", path);
    end
    declared    = 0;
    line_number = 0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      if (line.len() <= 1) begin
        continue;
      end
      if (line.getc(0) == "#") begin
        void'($sscanf(line, "# beats %d", declared));
        continue;
      end
      if ($sscanf(line, "ray %h %h %h %h %h %h %h %h %h %h %h %h", words[0], words[1], words[2],
                  words[3], words[4], words[5], words[6], shear[0], shear[1], shear[2], words[7],
                  words[8]) == 12) begin
        if (words[0] >= NumSlots) begin
          $fatal(1, "rt-tri-rate: slot %0d on line %0d is not in this size", words[0],
                 line_number);
        end
        for (int unsigned axis = 0; axis < 3; axis++) begin
          ray_ram[words[0]].origin[axis] = words[1+axis];
        end
        ray_ram[words[0]].kx   = rt_axis_e'(words[4][1:0]);
        ray_ram[words[0]].ky   = rt_axis_e'(words[5][1:0]);
        ray_ram[words[0]].kz   = rt_axis_e'(words[6][1:0]);
        ray_ram[words[0]].sx   = fp_ext_t'(shear[0]);
        ray_ram[words[0]].sy   = fp_ext_t'(shear[1]);
        ray_ram[words[0]].sz   = fp_ext_t'(shear[2]);
        ray_ram[words[0]].tmin = words[7];
        ray_ram[words[0]].tmax = words[8];
        ray_loaded[words[0]]   = 1'b1;
      end else if ($sscanf(line, "beat %h %h %h %h %h %h %h %h %h %h %h %h %h %h", words[0],
                           words[1], words[2], words[3], words[4], words[5], words[6], words[7],
                           words[8], words[9], words[10], words[11], words[12], words[13])
                   == 14) begin
        if (!ray_loaded[words[0]]) begin
          $fatal(1, "rt-tri-rate: beat of slot %0d with no ray on line %0d", words[0],
                 line_number);
        end
        stimulus.beat.slot   = slot_t'(words[0]);
        stimulus.beat.index  = rt_index_t'(words[1]);
        stimulus.beat.second = words[2][0];
        stimulus.beat.last   = words[3][0];
        stimulus.beat.error  = words[4][0];
        for (int unsigned word = 0; word < WordsPerBeat; word++) begin
          stimulus.beat.data[WordWidth*word+:WordWidth] = words[5+word];
        end
        stimulus.hit = words[13][0];
        // A hit is checked on a second beat when neither beat of its triangle
        // carries an error mark, because the contract leaves it open there.
        if (!stimulus.beat.second) begin
          error_first[words[0]] = stimulus.beat.error;
          stimulus.check_hit    = 1'b0;
        end else begin
          stimulus.check_hit = !stimulus.beat.error && !error_first[words[0]];
        end
        beats.push_back(stimulus);
      end else begin
        $fatal(1, "rt-tri-rate: cannot parse line %0d of %s", line_number, path);
      end
    end
    $fclose(fd);
    if (declared == 0 || declared != beats.size()) begin
      $fatal(1, "rt-tri-rate: %s holds %0d beats, its header says %0d", path, beats.size(),
             declared);
    end
  endtask

  function automatic rt_tri_ray_t random_ray();
    logic [$bits(rt_tri_ray_t)-1:0] bits;
    bits = '0;
    for (int unsigned i = 0; i < $bits(rt_tri_ray_t); i += 32) begin
      bits = (bits << 32) | $bits(rt_tri_ray_t)'($urandom);
    end
    return rt_tri_ray_t'(bits);
  endfunction

  // ==========================================================================
  // Stimulus, ray data read and check
  // ==========================================================================

  flight_t     flight[$];
  longint      cycle;
  longint      first_cycle;
  longint      last_cycle;
  int unsigned next_beat;
  int unsigned results;
  int unsigned hits_checked;
  int unsigned mismatched;
  int unsigned reads;
  int unsigned back_to_back_seconds;
  bit          running;

  function automatic void report(input string text);
    mismatched++;
    if (mismatched <= MaxReports) begin
      $error("%s", text);
    end
  endfunction

  task automatic check_result(input flight_t entry);
    stimulus_t stimulus;
    stimulus = beats[entry.index];
    if (result_valid !== 1'b1) begin
      report($sformatf("rt-tri-rate: beat %0d slot %0d: no result %0d cycles after it",
                       entry.index, stimulus.beat.slot, TriLatency));
      return;
    end
    results++;
    if (result.slot !== stimulus.beat.slot || result.index !== stimulus.beat.index
        || result.second !== stimulus.beat.second || result.last !== stimulus.beat.last
        || result.error !== stimulus.beat.error) begin
      report($sformatf({"rt-tri-rate: beat %0d: result slot %0d index %0d second %b last %b",
                        " error %b, expected %0d %0d %b %b %b"}, entry.index, result.slot,
                       result.index, result.second, result.last, result.error,
                       stimulus.beat.slot, stimulus.beat.index, stimulus.beat.second,
                       stimulus.beat.last, stimulus.beat.error));
    end else if (!stimulus.beat.second && result.hit !== 1'b0) begin
      report($sformatf("rt-tri-rate: beat %0d slot %0d: hit %b on a first beat", entry.index,
                       stimulus.beat.slot, result.hit));
    end else if (stimulus.check_hit) begin
      hits_checked++;
      if (result.hit !== stimulus.hit) begin
        report($sformatf("rt-tri-rate: beat %0d slot %0d triangle %0d: expected hit %b seen %b",
                         entry.index, stimulus.beat.slot, stimulus.beat.index, stimulus.hit,
                         result.hit));
      end
    end
  endtask

  always @(posedge clk) begin
    if (running) begin
      cycle = cycle + 1;
      if (cycle > WatchdogCycles) begin
        $fatal(1, "rt-tri-rate: watchdog after %0d cycles", cycle);
      end

      // Ray data RAM: a read in the cycle before this edge is answered in the next
      if (ray_rd_en === 1'b1) begin
        reads++;
        if (ray_rd_slot >= NumSlots) begin
          report($sformatf("rt-tri-rate: ray read of slot %0d", ray_rd_slot));
        end
        ray <= ray_ram[ray_rd_slot];
      end else if (ray_rd_en === 1'b0) begin
        ray <= random_ray();
      end else begin
        report($sformatf("rt-tri-rate: ray_rd_en_o unknown in cycle %0d", cycle - 1));
      end

      // Results of the cycle before this edge
      if (result_valid !== 1'b0 && result_valid !== 1'b1) begin
        report($sformatf("rt-tri-rate: result_valid_o unknown in cycle %0d", cycle - 1));
      end else if (flight.size() != 0 && flight[0].due == cycle) begin
        check_result(flight.pop_front());
        last_cycle = cycle;
      end else if (result_valid === 1'b1) begin
        report($sformatf("rt-tri-rate: result with no beat in cycle %0d", cycle - 1));
      end

      // A beat in every cycle until the stream ends
      if (next_beat < beats.size()) begin
        if (next_beat == 0) begin
          first_cycle = cycle;
        end
        if (next_beat > 0 && beats[next_beat].beat.second && beats[next_beat-1].beat.second
            && beats[next_beat].beat.slot != beats[next_beat-1].beat.slot) begin
          back_to_back_seconds++;
        end
        beat_valid <= 1'b1;
        beat       <= beats[next_beat].beat;
        flight.push_back('{index: next_beat, due: cycle + TriLatency + 1});
        next_beat++;
      end else begin
        beat_valid <= 1'b0;
        beat       <= '0;
      end
    end
  end

  initial begin
    string  path;
    longint span;
    if (!$value$plusargs("stream=%s", path)) begin
      $fatal(1, "rt-tri-rate: no +stream= file");
    end
    load_stream(path);

    rst_n      = 1'b0;
    beat_valid = 1'b0;
    beat       = '0;
    ray        = '0;
    running    = 1'b0;
    cycle      = 0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    running = 1'b1;

    wait (next_beat == beats.size() && flight.size() == 0);
    repeat (TriLatency + 2) @(posedge clk);

    // The first result comes TriLatency cycles after the first beat and the
    // results of the back-to-back beats follow in consecutive cycles.
    span = last_cycle - first_cycle - TriLatency;
    $display("rt-tri-rate: %0d beats in %0d cycles, %0d results in %0d cycles, %0d ray reads",
             beats.size(), beats.size(), results, span, reads);
    $display("rt-tri-rate: %0d second beats after one of another slot, %0d hits checked",
             back_to_back_seconds, hits_checked);
    if (results == beats.size() && mismatched == 0 && span == beats.size()
        && back_to_back_seconds != 0) begin
      $display("rt-tri-rate: %0d of %0d beats at one per cycle, latency %0d", results,
               beats.size(), TriLatency);
    end else begin
      $error("rt-tri-rate: %0d of %0d results, %0d mismatches", results, beats.size(),
             mismatched);
    end
    $finish;
  end

endmodule
