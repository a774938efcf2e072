// ============================================================================
// tb_rt_box_core.sv
// Box test core testbench against exact vectors
// ============================================================================

module tb_rt_box_core;

  import ttc_fp_pkg::*;
  import ttc_rt_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned MaxKinds = 32;
  localparam longint DefaultWatchdog = 1_000_000;

  typedef struct {
    int unsigned    kind;
    logic           touched;
    rt_box_ray_t    ray;
    rt_word_t [2:0] lower;
    rt_word_t [2:0] upper;
    logic           hit;
  } vector_t;

  typedef struct {
    int unsigned index;
    longint      due;
  } flight_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic           clk;
  logic           rst_n;
  logic           valid;
  rt_box_ray_t    ray;
  rt_word_t [2:0] lower;
  rt_word_t [2:0] upper;
  logic           result_valid;
  logic           hit;

  ttc_rt_box_core u_dut (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .valid_i (valid),
    .ray_i   (ray),
    .lower_i (lower),
    .upper_i (upper),
    .valid_o (result_valid),
    .hit_o   (hit)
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

  task automatic load_vectors(input string path);
    int          fd;
    int          status;
    string       line;
    string       name;
    int unsigned line_number;
    int unsigned kind;
    logic [31:0] words[16];
    logic [38:0] rcp[3];
    vector_t     vector;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "rt-box-core: cannot open vector file %s", path);
    end
    declared    = 0;
    kind_count  = 0;
    line_number = 0;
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
        continue;
      end
      status = $sscanf(line, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", words[0],
                       words[1], words[2], words[3], words[4], rcp[0], rcp[1], rcp[2], words[5],
                       words[6], words[7], words[8], words[9], words[10], words[11], words[12],
                       words[13]);
      if (status != 17 || words[0] >= kind_count) begin
        $fatal(1, "rt-box-core: cannot parse line %0d of %s", line_number, path);
      end
      vector.kind    = words[0];
      vector.touched = words[1][0];
      for (int unsigned axis = 0; axis < 3; axis++) begin
        vector.ray.origin[axis] = words[2+axis];
        vector.ray.rcp[axis]    = fp_ext_t'(rcp[axis]);
        vector.lower[axis]      = words[7+axis];
        vector.upper[axis]      = words[10+axis];
      end
      vector.ray.tmin = words[5];
      vector.ray.tmax = words[6];
      vector.hit      = words[13][0];
      vectors.push_back(vector);
    end
    $fclose(fd);
    if (declared == 0 || declared != vectors.size()) begin
      $fatal(1, "rt-box-core: %s holds %0d cases, its header says %0d", path, vectors.size(),
             declared);
    end
  endtask

  // ==========================================================================
  // Stimulus and check
  // ==========================================================================

  flight_t     flight[$];
  longint      cycle;
  int unsigned next_case;
  int unsigned matched;
  int unsigned mismatched;
  int unsigned rejected;
  int unsigned gap_percent;
  bit          require_touched;
  bit          running;
  longint      watchdog_cycles;
  int unsigned kind_cases[MaxKinds];
  int unsigned kind_touched[MaxKinds];
  int unsigned kind_hits[MaxKinds];
  int unsigned kind_errors[MaxKinds];

  function automatic void report(input string text);
    mismatched++;
    if (mismatched <= MaxReports) begin
      $error("%s", text);
    end
  endfunction

  function automatic string describe(input int unsigned index);
    vector_t vector;
    vector = vectors[index];
    return $sformatf(
        "case %0d (%s) origin %h %h %h rcp %h %h %h tmin %h tmax %h lower %h %h %h upper %h %h %h",
        index, kind_names[vector.kind], vector.ray.origin[0], vector.ray.origin[1],
        vector.ray.origin[2], vector.ray.rcp[0], vector.ray.rcp[1], vector.ray.rcp[2],
        vector.ray.tmin, vector.ray.tmax, vector.lower[0], vector.lower[1], vector.lower[2],
        vector.upper[0], vector.upper[1], vector.upper[2]);
  endfunction

  function automatic rt_box_ray_t random_ray();
    logic [$bits(rt_box_ray_t)-1:0] bits;
    bits = '0;
    for (int unsigned i = 0; i < $bits(rt_box_ray_t); i += 32) begin
      bits = (bits << 32) | $bits(rt_box_ray_t)'($urandom);
    end
    return rt_box_ray_t'(bits);
  endfunction

  task automatic check_result(input flight_t entry);
    vector_t vector;
    vector = vectors[entry.index];
    kind_cases[vector.kind]++;
    kind_touched[vector.kind] += vector.touched;
    if (result_valid !== 1'b1) begin
      kind_errors[vector.kind]++;
      report($sformatf("rt-box-core: %s: no result after %0d cycles", describe(entry.index),
                       BoxCoreLatency));
      return;
    end
    kind_hits[vector.kind] += (hit === 1'b1);
    if (vector.touched && hit !== 1'b1) begin
      rejected++;
    end
    if (hit !== vector.hit) begin
      kind_errors[vector.kind]++;
      report($sformatf("rt-box-core: %s: expected hit %b seen %b%s", describe(entry.index),
                       vector.hit, hit, vector.touched ? " (touched box rejected)" : ""));
    end else begin
      matched++;
    end
  endtask

  always @(posedge clk) begin
    if (running) begin
      cycle = cycle + 1;
      if (cycle > watchdog_cycles) begin
        $fatal(1, "rt-box-core: watchdog after %0d cycles", cycle);
      end

      // Outputs of the cycle before this edge
      if (result_valid !== 1'b0 && result_valid !== 1'b1) begin
        report($sformatf("rt-box-core: valid_o unknown in cycle %0d", cycle - 1));
      end else if (flight.size() != 0 && flight[0].due == cycle) begin
        check_result(flight.pop_front());
      end else if (result_valid === 1'b1) begin
        report($sformatf("rt-box-core: result with no box in cycle %0d", cycle - 1));
      end

      // Box of the cycle after this edge, with rare idle cycles of random data
      if (next_case < vectors.size() && $urandom_range(99) >= gap_percent) begin
        valid <= 1'b1;
        ray   <= vectors[next_case].ray;
        lower <= vectors[next_case].lower;
        upper <= vectors[next_case].upper;
        flight.push_back('{index: next_case, due: cycle + BoxCoreLatency + 1});
        next_case++;
      end else begin
        valid <= 1'b0;
        ray   <= random_ray();
        lower <= {$urandom, $urandom, $urandom};
        upper <= {$urandom, $urandom, $urandom};
      end
    end
  end

  initial begin
    string       path;
    int unsigned touched_total;
    bit          kinds_ok;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "rt-box-core: no +vectors= file");
    end
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) begin
      watchdog_cycles = DefaultWatchdog;
    end
    if (!$value$plusargs("gap_percent=%d", gap_percent)) begin
      gap_percent = 2;
    end
    require_touched = $test$plusargs("require_touched");
    load_vectors(path);

    rst_n   = 1'b0;
    valid   = 1'b0;
    ray     = '0;
    lower   = '0;
    upper   = '0;
    running = 1'b0;
    cycle   = 0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    running = 1'b1;

    wait (next_case == vectors.size() && flight.size() == 0);
    repeat (BoxCoreLatency + 2) @(posedge clk);

    // Counters by kind
    touched_total = 0;
    kinds_ok      = 1'b1;
    for (int unsigned kind = 0; kind < kind_count; kind++) begin
      $display("rt-box-core: %s %0d cases %0d touched %0d hit %0d mismatches", kind_names[kind],
               kind_cases[kind], kind_touched[kind], kind_hits[kind], kind_errors[kind]);
      touched_total += kind_touched[kind];
      if (kind_cases[kind] == 0 || (require_touched && kind_touched[kind] == 0)) begin
        kinds_ok = 1'b0;
        $error("rt-box-core: kind %s has no %s case", kind_names[kind],
               require_touched ? "touched" : "");
      end
    end

    if (matched == vectors.size() && mismatched == 0 && rejected == 0 && kinds_ok) begin
      $display("rt-box-core: %0d of %0d cases match, %0d touched boxes, 0 rejected", matched,
               vectors.size(), touched_total);
    end else begin
      $error("rt-box-core: %0d of %0d cases match, %0d mismatches, %0d of %0d touched rejected",
             matched, vectors.size(), mismatched, rejected, touched_total);
    end
    $finish;
  end

endmodule
