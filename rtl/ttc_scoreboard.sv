// ============================================================================
// ttc_scoreboard.sv
// Pending writes, pending-read counts and uniform tags
// ============================================================================

module ttc_scoreboard
  import ttc_pkg::*;
#(
  parameter ttc_cfg_t Cfg      = ttc_pkg::TtcCfg,
  parameter type      decode_t = ttc_pkg::ttc_decode_t
) (
  input logic clk_i,
  input logic rst_ni,

  // Head lookups
  input  logic    [Cfg.NumWarps-1:0]             head_valid_i,
  // Only the operand fields of a head are read here.
  // verilator lint_off UNUSEDSIGNAL
  input  decode_t [Cfg.NumWarps-1:0]             head_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic    [Cfg.NumWarps-1:0]             head_hazard_o,
  output logic    [Cfg.NumWarps-1:0][NumSrc-1:0] head_src_u_o,

  // Issue
  // Only the register fields of an issue are recorded.
  // verilator lint_off UNUSEDSIGNAL
  input logic       vec_issue_valid_i,
  input ttc_issue_t vec_issue_i,
  input logic       sca_issue_valid_i,
  input ttc_issue_t sca_issue_i,
  // verilator lint_on UNUSEDSIGNAL

  // Read releases
  input logic         [NumRelease-1:0] release_valid_i,
  input ttc_release_t [NumRelease-1:0] release_i,

  // Write completions
  input logic       [NumWrSources-1:0] wdone_valid_i,
  input ttc_wdone_t [NumWrSources-1:0] wdone_i,

  // Warp launch
  input logic  clear_valid_i,
  input warp_t clear_warp_i,

  // Writeback lookups
  input  warp_t [NumWrSources-1:0] lookup_warp_i,
  input  reg_t  [NumWrSources-1:0] lookup_reg_i,
  output logic  [NumWrSources-1:0] lookup_pending_o,
  output logic  [NumWrSources-1:0] lookup_u_o,

  // Status
  output logic [Cfg.NumWarps-1:0] warp_pending_o,
  output logic                    idle_o
);

  // verilog_format: off
  localparam int unsigned NumWarps = Cfg.NumWarps;
  localparam int unsigned NumRegs = Cfg.NumRegs;
  localparam int unsigned CountWidth = Cfg.ReadCountWidth;

  typedef logic [NumRegs-1:0] reg_vec_t;
  typedef logic [CountWidth-1:0] count_t;
  // verilog_format: on

  typedef struct packed {
    warp_t                           warp;
    logic                            dst_valid;
    reg_t                            dst;
    logic [NumSrc-1:0][RegWidth-1:0] src;
    logic [NumSrc-1:0]               src_reg;
  } record_t;

  function automatic reg_vec_t reg_hot(reg_t register);
    reg_vec_t hot;
    for (int unsigned r = 0; r < NumRegs; r++) begin
      hot[r] = register == reg_t'(r);
    end
    return hot;
  endfunction

  // A register named twice by one instruction sets one bit, so it counts once
  function automatic reg_vec_t src_hot(logic [NumSrc-1:0][RegWidth-1:0] src,
                                       logic [NumSrc-1:0] src_reg);
    reg_vec_t hot;
    hot = '0;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (src_reg[s]) begin
        hot = hot | reg_hot(src[s]);
      end
    end
    return hot;
  endfunction

  // ==========================================================================
  // Issue records
  // ==========================================================================

  // Issues reach the arrays one cycle late, which takes the array update off
  // the pick path. The record stands in for them meanwhile.

  logic       [NumIssue-1:0]               rec_valid_q;
  record_t    [NumIssue-1:0]               rec_q;
  logic       [NumIssue-1:0]               issue_valid;
  ttc_issue_t [NumIssue-1:0]               issue;
  logic       [NumIssue-1:0][NumWarps-1:0] rec_hit;
  logic       [NumWarps-1:0]               rec_any;

  assign issue_valid = {sca_issue_valid_i, vec_issue_valid_i};
  assign issue       = {sca_issue_i, vec_issue_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
    end else begin
      rec_valid_q <= issue_valid;
    end
  end

  for (genvar k = 0; k < NumIssue; k++) begin : g_record
    always_ff @(posedge clk_i) begin
      if (issue_valid[k]) begin
        rec_q[k].warp      <= issue[k].warp;
        rec_q[k].dst_valid <= issue[k].dst_valid;
        rec_q[k].dst       <= issue[k].dst;
        rec_q[k].src       <= issue[k].src;
        rec_q[k].src_reg   <= issue[k].src_reg;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumIssue; k++) begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        rec_hit[k][w] = rec_valid_q[k] && rec_q[k].warp == warp_t'(w);
      end
    end
    rec_any = '0;
    for (int unsigned k = 0; k < NumIssue; k++) begin
      rec_any = rec_any | rec_hit[k];
    end
  end

  // ==========================================================================
  // Arrays
  // ==========================================================================

  reg_vec_t [  NumWarps-1:0]               write_q;
  reg_vec_t [  NumWarps-1:0]               uniform_q;
  count_t   [  NumWarps-1:0][ NumRegs-1:0] reads_q;
  reg_vec_t [  NumWarps-1:0]               reads_nz;

  reg_vec_t [  NumWarps-1:0]               write_d;
  reg_vec_t [  NumWarps-1:0]               uniform_d;
  reg_vec_t [  NumWarps-1:0]               read_inc;
  reg_vec_t [NumRelease-1:0][NumWarps-1:0] read_dec;

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      reg_vec_t write_set;
      reg_vec_t write_clr;
      reg_vec_t uniform_set;

      // Issue records
      write_set   = '0;
      read_inc[w] = '0;
      for (int unsigned k = 0; k < NumIssue; k++) begin
        if (rec_hit[k][w]) begin
          if (rec_q[k].dst_valid) begin
            write_set = write_set | reg_hot(rec_q[k].dst);
          end
          read_inc[w] = read_inc[w] | src_hot(rec_q[k].src, rec_q[k].src_reg);
        end
      end

      // Read releases
      for (int unsigned p = 0; p < NumRelease; p++) begin
        read_dec[p][w] = '0;
        if (release_valid_i[p] && release_i[p].warp == warp_t'(w)) begin
          read_dec[p][w] = src_hot(release_i[p].src, release_i[p].src_reg);
        end
      end

      // Write completions
      write_clr   = '0;
      uniform_set = '0;
      for (int unsigned i = 0; i < NumWrSources; i++) begin
        if (wdone_valid_i[i] && wdone_i[i].warp == warp_t'(w)) begin
          write_clr   = write_clr | reg_hot(wdone_i[i].dst);
          uniform_set = uniform_set | (reg_hot(wdone_i[i].dst) & {NumRegs{wdone_i[i].uniform}});
        end
      end

      write_d[w]   = (write_q[w] | write_set) & ~write_clr;
      uniform_d[w] = uniform_set;
      if (!(clear_valid_i && clear_warp_i == warp_t'(w))) begin
        uniform_d[w] = uniform_d[w] | (uniform_q[w] & ~write_clr);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q   <= '0;
      uniform_q <= '0;
    end else begin
      write_q   <= write_d;
      uniform_q <= uniform_d;
    end
  end

  count_t   [NumWarps-1:0][NumRegs-1:0] reads_d;
  reg_vec_t [NumWarps-1:0]              reads_load;

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      reads_load[w] = read_inc[w];
      for (int unsigned p = 0; p < NumRelease; p++) begin
        reads_load[w] = reads_load[w] | read_dec[p][w];
      end
      for (int unsigned r = 0; r < NumRegs; r++) begin
        reads_d[w][r] = reads_q[w][r] + count_t'(read_inc[w][r]);
        for (int unsigned p = 0; p < NumRelease; p++) begin
          reads_d[w][r] = reads_d[w][r] - count_t'(read_dec[p][w][r]);
        end
        reads_nz[w][r] = |reads_q[w][r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        for (int unsigned r = 0; r < NumRegs; r++) begin
          if (reads_load[w][r]) begin
            reads_q[w][r] <= reads_d[w][r];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Head hazards and source tags
  // ==========================================================================

  // Lookups decode the register number to one-hot and reduce with AND-OR, so
  // that each stays a few levels deep on the pick path.

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      logic     [NumSrc-1:0] src_reg;
      logic                  dst_valid;
      reg_vec_t              dst_hot;
      logic                  raw;
      logic                  waw;
      logic                  war;

      src_reg = op_src_regs(head_i[w].op, head_i[w].imm_valid);
      dst_valid = op_has_dst(head_i[w].op);
      dst_hot = reg_hot(head_i[w].dst);

      // Arrays
      raw = 1'b0;
      for (int unsigned s = 0; s < NumSrc; s++) begin
        reg_vec_t hot;
        hot                = reg_hot(head_i[w].src[s]);
        raw                = raw | (src_reg[s] && |(write_q[w] & hot));
        head_src_u_o[w][s] = src_reg[s] && |(uniform_q[w] & hot);
      end
      waw = dst_valid && |(write_q[w] & dst_hot);
      war = dst_valid && |(reads_nz[w] & dst_hot);

      // Same-warp bypass
      for (int unsigned k = 0; k < NumIssue; k++) begin
        if (rec_hit[k][w]) begin
          for (int unsigned s = 0; s < NumSrc; s++) begin
            raw = raw | (rec_q[k].dst_valid && src_reg[s] && head_i[w].src[s] == rec_q[k].dst);
            war = war | (dst_valid && rec_q[k].src_reg[s] && rec_q[k].src[s] == head_i[w].dst);
          end
          waw = waw | (rec_q[k].dst_valid && dst_valid && head_i[w].dst == rec_q[k].dst);
        end
      end

      head_hazard_o[w] = head_valid_i[w] && (raw || waw || war);
    end
  end

  // ==========================================================================
  // Writeback lookups and status
  // ==========================================================================

  always_comb begin
    for (int unsigned i = 0; i < NumWrSources; i++) begin
      lookup_pending_o[i] = write_q[lookup_warp_i[i]][lookup_reg_i[i]];
      for (int unsigned k = 0; k < NumIssue; k++) begin
        lookup_pending_o[i] = lookup_pending_o[i]
                           || (rec_valid_q[k] && rec_q[k].dst_valid
                               && rec_q[k].warp == lookup_warp_i[i]
                               && rec_q[k].dst == lookup_reg_i[i]);
      end
      lookup_u_o[i] = uniform_q[lookup_warp_i[i]][lookup_reg_i[i]];
    end

    for (int unsigned w = 0; w < NumWarps; w++) begin
      warp_pending_o[w] = (|write_q[w]) || (|reads_nz[w]) || rec_any[w];
    end
  end

  assign idle_o = ~|warp_pending_o;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  logic count_wrap;

  always_comb begin
    count_wrap = 1'b0;
    for (int unsigned w = 0; w < NumWarps; w++) begin
      for (int unsigned r = 0; r < NumRegs; r++) begin
        int total;
        total = int'(reads_q[w][r]) + int'(read_inc[w][r]);
        for (int unsigned p = 0; p < NumRelease; p++) begin
          total = total - int'(read_dec[p][w][r]);
        end
        if (total < 0 || total >= (1 << CountWidth)) begin
          count_wrap = 1'b1;
        end
      end
    end
  end

  // The assertions sample the reset as a disable condition only.
  // verilator lint_off SYNCASYNCNET
  a_count_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !count_wrap);

  a_issues_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vec_issue_valid_i && sca_issue_valid_i |-> vec_issue_i.warp != sca_issue_i.warp);

  a_clear_idle_warp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_valid_i |-> !warp_pending_o[clear_warp_i]);

  for (genvar k = 0; k < NumIssue; k++) begin : g_assert_issue
    a_record_no_waw :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_q[k] && rec_q[k].dst_valid |-> !write_q[rec_q[k].warp][rec_q[k].dst]);
  end

  for (genvar i = 0; i < NumWrSources; i++) begin : g_assert_wdone
    a_wdone_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wdone_valid_i[i] |-> write_q[wdone_i[i].warp][wdone_i[i].dst]);

    for (genvar j = i + 1; j < NumWrSources; j++) begin : g_pair
      a_wdone_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        wdone_valid_i[i] && wdone_valid_i[j]
          |-> {wdone_i[i].warp, wdone_i[i].dst} != {wdone_i[j].warp, wdone_i[j].dst});
    end
  end
  // verilator lint_on SYNCASYNCNET
`endif

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Simulation and the proofs both read these, so each is one clocked
  // expression.
`ifndef SYNTHESIS
`define TTC_INVARIANTS
`endif
`ifdef FORMAL
`define TTC_INVARIANTS
`endif
`ifdef TTC_INVARIANTS
  // verilator lint_off SYNCASYNCNET
  a_records_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(&rec_valid_q) || rec_q[0].warp != rec_q[1].warp);
  // verilator lint_on SYNCASYNCNET
`undef TTC_INVARIANTS
`endif
// verilog_format: on

endmodule
