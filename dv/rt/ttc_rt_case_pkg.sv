// ============================================================================
// ttc_rt_case_pkg.sv
// Reader of the traversal unit's test cases
// ============================================================================

package ttc_rt_case_pkg;

  import ttc_rt_pkg::*;

  // ==========================================================================
  // Expected results
  // ==========================================================================

  // Count columns of an expected line, after tag, occluded, error and triangle
  // verilog_format: off
  localparam int unsigned ColNodeFetches = 0;
  localparam int unsigned ColLeafFetches = 1;
  localparam int unsigned ColBoxesTested = 2;
  localparam int unsigned ColBoxesHit    = 3;
  localparam int unsigned ColTrisTested  = 4;
  localparam int unsigned ColTrisHit     = 5;
  localparam int unsigned ColBeats       = 6;
  localparam int unsigned ColDropped     = 7;
  localparam int unsigned NumColumns     = 8;
  // verilog_format: on

  class rt_expect;
    rt_tag_t         tag;
    logic            occluded;
    rt_err_e         error;
    rt_addr_t        triangle;
    int unsigned     count[NumColumns];
    int unsigned     line;
    longint unsigned take_cycle;
  endclass

  // ==========================================================================
  // Text helpers
  // ==========================================================================

  // Space, tab, line feed and carriage return, by code
  function automatic bit is_space(byte c);
    return c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13;
  endfunction

  // Words of a line, with a trailing comment removed
  function automatic void split_words(string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      byte c;
      c = line.getc(i);
      if (c == "#") break;
      if (is_space(c)) begin
        if (word.len() != 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() != 0) words.push_back(word);
  endfunction

  function automatic bit parse_hex(string word, output logic [63:0] value);
    value = '0;
    if (word.len() == 0 || word.len() > 16) return 0;
    for (int i = 0; i < word.len(); i++) begin
      byte c;
      logic [3:0] digit;
      c = word.getc(i);
      if (c >= "0" && c <= "9") digit = 4'(c - "0");
      else if (c >= "a" && c <= "f") digit = 4'(c - "a" + 10);
      else if (c >= "A" && c <= "F") digit = 4'(c - "A" + 10);
      else return 0;
      value = {value[59:0], digit};
    end
    return 1;
  endfunction

  function automatic bit parse_dec(string word, output longint unsigned value);
    value = 0;
    if (word.len() == 0 || word.len() > 18) return 0;
    for (int i = 0; i < word.len(); i++) begin
      byte c;
      c = word.getc(i);
      if (c < "0" || c > "9") return 0;
      value = value * 10 + longint'(c - "0");
    end
    return 1;
  endfunction

  // Lines of a file; a missing file gives 0
  function automatic bit read_lines(string path, ref string lines[$]);
    int    fd;
    string line;
    lines.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fgets(line, fd) != 0) lines.push_back(line);
    $fclose(fd);
    return 1;
  endfunction

  // ==========================================================================
  // One case folder
  // ==========================================================================

  class rt_case;
    string           name;
    string           dir;
    string           size;
    bit              has_step_limit;
    int unsigned     step_limit;
    rt_beat_data_t   beat[logic [31:0]];
    logic [1:0]      rresp[logic [31:0]];
    int unsigned     rlast_early[logic [31:0]];
    bit              rlast_missing[logic [31:0]];
    rt_req_t         rays[$];
    rt_expect        expected[$];
    string           problems[$];

    // Node and leaf addresses reachable from the roots, so that a burst of
    // four beats can be told from a leaf of two triangles
    bit              node_address[logic [31:0]];
    bit              leaf_address[logic [31:0]];
    int unsigned     leaf_triangles[logic [31:0]];

    function new(string dir);
      int slash;
      this.dir = dir;
      slash    = -1;
      for (int i = 0; i < dir.len(); i++) if (dir.getc(i) == "/" && i + 1 < dir.len()) slash = i;
      name           = dir.substr(slash + 1, dir.len() - 1);
      if (name.len() != 0 && name.getc(name.len() - 1) == "/") name = name.substr(0, name.len() - 2);
      size           = "any";
      has_step_limit = 0;
      step_limit     = 0;
    endfunction

    function void problem(string file, int unsigned line, string message);
      problems.push_back($sformatf("%s/%s:%0d: %s", dir, file, line, message));
    endfunction

    // ------------------------------------------------------------------------
    // Files
    // ------------------------------------------------------------------------

    function void read_config();
      string lines[$];
      string words[$];
      longint unsigned value;
      if (!read_lines({dir, "/config.txt"}, lines)) begin
        problem("config.txt", 0, "missing");
        return;
      end
      foreach (lines[n]) begin
        split_words(lines[n], words);
        if (words.size() == 0) continue;
        if (words.size() == 2 && words[0] == "step_limit" && parse_dec(words[1], value) &&
            value < (64'd1 << StepBits)) begin
          has_step_limit = 1;
          step_limit     = int'(value);
        end else if (words.size() == 2 && words[0] == "size" &&
                     (words[1] == "full" || words[1] == "small" || words[1] == "any")) begin
          size = words[1];
        end else begin
          problem("config.txt", n + 1, "line not understood");
        end
      end
    endfunction

    function void read_memory();
      string lines[$];
      string words[$];
      logic [63:0] value;
      if (!read_lines({dir, "/mem.hex"}, lines)) begin
        problem("mem.hex", 0, "missing");
        return;
      end
      foreach (lines[n]) begin
        logic [31:0]   address;
        rt_beat_data_t data;
        bit            ok;
        split_words(lines[n], words);
        if (words.size() == 0) continue;
        ok = words.size() == 1 + WordsPerBeat && parse_hex(words[0], value) && value < 64'h1_0000_0000;
        address = value[31:0];
        for (int w = 0; w < WordsPerBeat && ok; w++) begin
          ok = parse_hex(words[1+w], value) && value < 64'h1_0000_0000;
          data[WordWidth*w+:WordWidth] = value[31:0];
        end
        if (!ok || address[4:0] != '0) begin
          problem("mem.hex", n + 1, "not an aligned address and eight words");
        end else begin
          if (beat.exists(address)) problem("mem.hex", n + 1, "beat listed twice");
          beat[address] = data;
        end
      end
    endfunction

    function void read_faults();
      string lines[$];
      string words[$];
      logic [63:0] value;
      longint unsigned count;
      if (!read_lines({dir, "/faults.txt"}, lines)) begin
        problem("faults.txt", 0, "missing");
        return;
      end
      foreach (lines[n]) begin
        bit ok;
        split_words(lines[n], words);
        if (words.size() == 0) continue;
        ok = words.size() >= 2 && parse_hex(words[1], value) && value < 64'h1_0000_0000 &&
             value[4:0] == '0;
        if (ok && words.size() == 2 && words[0] == "slverr") rresp[value[31:0]] = RespSlvErr;
        else if (ok && words.size() == 2 && words[0] == "decerr") rresp[value[31:0]] = RespDecErr;
        else if (ok && words.size() == 2 && words[0] == "rlast_missing")
          rlast_missing[value[31:0]] = 1;
        else if (ok && words.size() == 3 && words[0] == "rlast_early" &&
                 parse_dec(words[2], count) && count >= 1 && count < 256)
          rlast_early[value[31:0]] = int'(count);
        else problem("faults.txt", n + 1, "line not understood");
      end
    endfunction

    function void read_rays();
      string lines[$];
      string words[$];
      logic [63:0] value;
      if (!read_lines({dir, "/rays.txt"}, lines)) begin
        problem("rays.txt", 0, "missing");
        return;
      end
      foreach (lines[n]) begin
        rt_req_t    req;
        logic [31:0] field[10];
        bit          ok;
        split_words(lines[n], words);
        if (words.size() == 0) continue;
        ok = words.size() == 10;
        for (int k = 0; k < 10 && ok; k++) begin
          ok       = parse_hex(words[k], value) && value < 64'h1_0000_0000;
          field[k] = value[31:0];
        end
        if (!ok || field[0] >= (64'd1 << TagBits)) begin
          problem("rays.txt", n + 1, "not a tag, nine words and a root");
          continue;
        end
        req.tag      = rt_tag_t'(field[0]);
        req.origin_x = field[1];
        req.origin_y = field[2];
        req.origin_z = field[3];
        req.dir_x    = field[4];
        req.dir_y    = field[5];
        req.dir_z    = field[6];
        req.tmin     = field[7];
        req.tmax     = field[8];
        req.root     = field[9];
        rays.push_back(req);
      end
    endfunction

    function void read_expected(bit full_size);
      string lines[$];
      string words[$];
      string file;
      logic [63:0] value;
      longint unsigned number;
      file = "expected.txt";
      if (!read_lines({dir, "/", file}, lines)) begin
        file = full_size ? "expected_full.txt" : "expected_small.txt";
        if (!read_lines({dir, "/", file}, lines)) begin
          problem("expected.txt", 0, $sformatf("missing, and so is %s", file));
          return;
        end
      end
      foreach (lines[n]) begin
        rt_expect e;
        bit       ok;
        split_words(lines[n], words);
        if (words.size() == 0) continue;
        e      = new();
        e.line = n + 1;
        ok     = words.size() == 4 + NumColumns;
        if (ok) begin
          ok    = parse_hex(words[0], value) && value < (64'd1 << TagBits);
          e.tag = rt_tag_t'(value);
        end
        if (ok) begin
          ok         = parse_dec(words[1], number) && number <= 1;
          e.occluded = number[0];
        end
        if (ok) begin
          ok      = parse_dec(words[2], number) && number <= ErrStepLimit;
          e.error = rt_err_e'(number);
        end
        if (ok) begin
          ok         = parse_hex(words[3], value) && value < (64'd1 << AddrBits);
          e.triangle = rt_addr_t'(value);
        end
        for (int k = 0; k < NumColumns && ok; k++) begin
          ok         = parse_dec(words[4+k], number) && number < 64'h1_0000_0000;
          e.count[k] = int'(number);
        end
        if (!ok) begin
          problem(file, n + 1, "not a tag, occluded, error, triangle and eight counts");
          continue;
        end
        expected.push_back(e);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Burst kinds
    // ------------------------------------------------------------------------

    // Node and leaf addresses reachable from the roots, and the shape of
    // every burst that a ray may fetch (address and ARLEN)
    bit              fetch_shape[logic [39:0]];

    function void find_references();
      rt_ref_t work[$];
      foreach (rays[n]) work.push_back(rays[n].root);
      while (work.size() != 0) begin
        rt_ref_t     child;
        logic [31:0] address;
        int unsigned count;
        child = work.pop_front();
        if (child[1:0] == RefNode && child[NodeAddrLsb-1:RefCountLsb] == '0) begin
          address = {child[31:NodeAddrLsb], NodeAddrLsb'(0)};
          fetch_shape[{address, 8'd3}] = 1;
          if (node_address.exists(address)) continue;
          node_address[address] = 1;
          for (int c = 0; c < NodeChildren; c++) begin
            logic [31:0] entry;
            entry = address + 32'(BeatBytes * c);
            if (beat.exists(entry)) work.push_back(beat[entry][6*WordWidth+:WordWidth]);
          end
        end else if (child[1:0] == RefLeaf) begin
          address = {child[31:LeafAddrLsb], LeafAddrLsb'(0)};
          count   = int'(child[RefCountLsb+:LeafCountWidth]);
          if (count >= 1 && count <= RtCfg.MaxLeafTriangles) begin
            fetch_shape[{address, 8'(2 * count - 1)}] = 1;
            leaf_address[address]   = 1;
            leaf_triangles[address] = count;
          end
        end
      end
    endfunction

    // Triangles of every leaf reachable from the roots
    function int unsigned triangles();
      int unsigned total = 0;
      foreach (leaf_triangles[address]) total += leaf_triangles[address];
      return total;
    endfunction

    // ------------------------------------------------------------------------
    // Load
    // ------------------------------------------------------------------------

    function bit load(bit full_size);
      read_config();
      read_memory();
      read_faults();
      read_rays();
      read_expected(full_size);
      if (size == "full" && !full_size || size == "small" && full_size) begin
        problem("config.txt", 0, $sformatf("the case is for the %s size", size));
      end
      if (problems.size() == 0 && rays.size() != expected.size()) begin
        problem("expected.txt", 0, $sformatf("%0d rays but %0d expected lines", rays.size(),
                                             expected.size()));
      end
      foreach (rays[n]) begin
        if (problems.size() == 0 && rays[n].tag != expected[n].tag) begin
          problem("expected.txt", expected[n].line,
                  $sformatf("tag %h, the ray of that line has tag %h", expected[n].tag,
                            rays[n].tag));
        end
      end
      if (problems.size() == 0 && rays.size() == 0) problem("rays.txt", 0, "no ray");
      find_references();
      return problems.size() == 0;
    endfunction

  endclass

endpackage
