// ============================================================================
// tb_rt_rcp.sv
// Reciprocal testbench against exact vectors
// ============================================================================

module tb_rt_rcp;

  import ttc_fp_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned MaxReports = 20;
  localparam longint DefaultWatchdog = 1_000_000;

  typedef struct {
    fp_word_t operand;
    fp_ext_t  expected;
  } vector_t;

  typedef struct {
    int unsigned index;
    longint      due;
  } flight_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic     clk;
  logic     rst_n;
  logic     valid;
  fp_word_t operand;
  logic     result_valid;
  fp_ext_t  result;

  ttc_fp_rcp u_dut (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .valid_i (valid),
    .value_i (operand),
    .valid_o (result_valid),
    .value_o (result)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = !clk;
  end

  // ==========================================================================
  // Vector file
  // ==========================================================================

  vector_t     vectors[$];
  int unsigned declared;

  task automatic load_vectors(input string path);
    int          fd;
    int          status;
    string       line;
    int unsigned line_number;
    fp_word_t    word;
    logic [38:0] ext;
    vector_t     vector;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "rt-rcp: cannot open vector file %s", path);
    end
    declared    = 0;
    line_number = 0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      if (line.len() <= 1) begin
        continue;
      end
      if (line.getc(0) == "#") begin
        void'($sscanf(line, "# cases %d", declared));
        continue;
      end
      status = $sscanf(line, "%h %h", word, ext);
      if (status != 2) begin
        $fatal(1, "rt-rcp: cannot parse line %0d of %s", line_number, path);
      end
      vector.operand  = word;
      vector.expected = fp_ext_t'(ext);
      vectors.push_back(vector);
    end
    $fclose(fd);
    if (declared == 0 || declared != vectors.size()) begin
      $fatal(1, "rt-rcp: %s holds %0d cases, its header says %0d", path, vectors.size(), declared);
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
  int unsigned gap_percent;
  bit          running;
  longint      watchdog_cycles;

  function automatic void report(input string text);
    mismatched++;
    if (mismatched <= MaxReports) begin
      $error("%s", text);
    end
  endfunction

  always @(posedge clk) begin
    flight_t entry;
    vector_t vector;
    if (running) begin
      cycle = cycle + 1;
      if (cycle > watchdog_cycles) begin
        $fatal(1, "rt-rcp: watchdog after %0d cycles", cycle);
      end

      // Outputs of the cycle before this edge
      if (result_valid !== 1'b0 && result_valid !== 1'b1) begin
        report($sformatf("rt-rcp: valid_o unknown in cycle %0d", cycle - 1));
      end else if (flight.size() != 0 && flight[0].due == cycle) begin
        entry  = flight.pop_front();
        vector = vectors[entry.index];
        if (result_valid !== 1'b1) begin
          report($sformatf("rt-rcp: case %0d operand %h: no result after %0d cycles", entry.index,
                           vector.operand, RcpLatency));
        end else if (result !== vector.expected) begin
          report($sformatf("rt-rcp: case %0d operand %h: expected %h seen %h", entry.index,
                           vector.operand, vector.expected, result));
        end else begin
          matched++;
        end
      end else if (result_valid === 1'b1) begin
        report($sformatf("rt-rcp: result with no operand in cycle %0d", cycle - 1));
      end

      // Operand of the cycle after this edge, with rare idle cycles
      if (next_case < vectors.size() && $urandom_range(99) >= gap_percent) begin
        valid   <= 1'b1;
        operand <= vectors[next_case].operand;
        flight.push_back('{index: next_case, due: cycle + RcpLatency + 1});
        next_case++;
      end else begin
        valid   <= 1'b0;
        operand <= $urandom;
      end
    end
  end

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "rt-rcp: no +vectors= file");
    end
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) begin
      watchdog_cycles = DefaultWatchdog;
    end
    if (!$value$plusargs("gap_percent=%d", gap_percent)) begin
      gap_percent = 2;
    end
    load_vectors(path);

    rst_n   = 1'b0;
    valid   = 1'b0;
    operand = '0;
    running = 1'b0;
    cycle   = 0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    running = 1'b1;

    wait (next_case == vectors.size() && flight.size() == 0);
    repeat (RcpLatency + 2) @(posedge clk);

    if (matched == vectors.size() && mismatched == 0) begin
      $display("rt-rcp: %0d of %0d cases match, latency %0d", matched, vectors.size(), RcpLatency);
    end else begin
      $error("rt-rcp: %0d of %0d cases match, %0d mismatches", matched, vectors.size(), mismatched);
    end
    $finish;
  end

endmodule
