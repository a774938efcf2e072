// ============================================================================
// ttc_lsu_smem_check.sv
// Shared memory bank accesses and pass counts
// ============================================================================

// Bound into ttc_lsu_smem, so the pass loop and the banks are reached by
// upward names. The conflict degree is computed here from the lane addresses
// of the instruction, apart from the registered lane relations of the loop.
module ttc_lsu_smem_check
  import ttc_lsu_pkg::*;
(
  input logic                                 clk_i,
  input logic                                 rst_ni,
  // Result slots held by loads
  input logic [$clog2(ResultDepth + 1)-1:0]   reserved_i
);

  // verilog_format: off
  localparam int unsigned NumLanes      = LaneCount;
  localparam int unsigned NumBanks      = LsuCfg.NumBanks;
  localparam int unsigned WordAddrWidth = SharedAddrWidth - BankLsb;
  localparam int unsigned PassWidth     = $clog2(NumLanes + 1);
  localparam int unsigned CreditWidth   = $clog2(ResultDepth + 1);
  // verilog_format: on

  typedef logic [WordAddrWidth-1:0]  word_addr_t;
  typedef logic [PassWidth-1:0]      pass_count_t;
  typedef logic [CreditWidth-1:0]    credit_t;
  typedef word_addr_t [NumLanes-1:0] lane_words_t;

  function automatic bank_t bank_of(word_addr_t word);
    return word[BankWidth-1:0];
  endfunction

  // Most distinct words of one bank among the lanes of a mask, at least one
  function automatic pass_count_t degree(lane_mask_t lanes, lane_words_t words);
    pass_count_t [NumBanks-1:0] count;
    pass_count_t                most;
    count = '0;
    for (int unsigned j = 0; j < NumLanes; j++) begin
      logic first;
      first = lanes[j];
      for (int unsigned k = 0; k < j; k++) begin
        if (lanes[k] && words[k] == words[j]) begin
          first = 1'b0;
        end
      end
      count[bank_of(words[j])] += pass_count_t'(first);
    end
    most = pass_count_t'(1);
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (count[b] > most) begin
        most = count[b];
      end
    end
    return most;
  endfunction

  // ==========================================================================
  // Pass loop
  // ==========================================================================

  lane_words_t words;
  lane_mask_t  pending;
  lane_mask_t  served;
  lane_mask_t  live;
  logic        fire;
  logic        last;

  always_comb begin
    for (int unsigned i = 0; i < NumLanes; i++) begin
      words[i] = u_select.op_q.addr[i][SharedAddrWidth-1:BankLsb];
    end
  end

  assign pending = u_select.pending_q;
  assign served  = u_select.served;
  assign live    = u_select.op_q.live;
  assign fire    = u_select.pass_valid_o;
  assign last    = u_select.last;

  pass_count_t passes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_q <= '0;
    end else if (u_select.head_pop_o) begin
      passes_q <= '0;
    end else if (fire) begin
      passes_q <= passes_q + pass_count_t'(1);
    end
  end

  // A pass serves every pending lane of a word or none of them
  function automatic logic words_whole(lane_mask_t pend, lane_mask_t serve, lane_words_t lane_words);
    logic whole;
    whole = 1'b1;
    for (int unsigned i = 0; i < NumLanes; i++) begin
      for (int unsigned j = 0; j < NumLanes; j++) begin
        if (pend[i] && pend[j] && lane_words[i] == lane_words[j] && serve[i] != serve[j]) begin
          whole = 1'b0;
        end
      end
    end
    return whole;
  endfunction

  // ==========================================================================
  // Properties
  // ==========================================================================

  // verilog_format: off
  // An instruction takes max(1, D) passes, its last pass is the one that
  // leaves no lane, and an empty instruction takes one pass that serves none
  p_passes : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fire || (last == (passes_q + pass_count_t'(1) == degree(live, words))));

  p_pass_progress : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fire || pending == '0 || served != '0);

  p_words_whole : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fire || words_whole(pending, served, words));
  // verilog_format: on

  // Every bank has one row among the served lanes of the bank cycle, and a
  // bank that no lane uses is off
  logic bank_single;

  always_comb begin
    bank_single = 1'b1;
    for (int unsigned i = 0; i < NumLanes; i++) begin
      for (int unsigned j = 0; j < i; j++) begin
        if (u_bank.bank_q.served[i] && u_bank.bank_q.served[j]
            && u_bank.lane_bank[i] == u_bank.lane_bank[j]
            && u_bank.lane_row[i] != u_bank.lane_row[j]) begin
          bank_single = 1'b0;
        end
      end
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      logic used;
      used = 1'b0;
      for (int unsigned i = 0; i < NumLanes; i++) begin
        used |= u_bank.bank_q.served[i] && u_bank.lane_bank[i] == bank_t'(b);
      end
      if (u_bank.bank_ce[b] && !used) begin
        bank_single = 1'b0;
      end
    end
  end

  // verilog_format: off
  p_bank_single : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_bank.bank_valid_q || bank_single);

  p_bank_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_bank.bank_valid_q || u_bank.bank_ce == '0);
  // verilog_format: on

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // verilog_format: off
  // The passes so far and the degree of the pending lanes add up to the
  // degree of the instruction
  h_pass_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_select.valid_q
    || (passes_q + degree(pending, words) == degree(live, words)
        && (u_select.first_q == (passes_q == '0))));

  // A pass before the last leaves its instruction in the loop
  h_bank_in_loop : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_bank.bank_valid_q
    || (u_bank.bank_q.last ? (!u_select.valid_q || u_select.first_q)
                           : (u_select.valid_q && !u_select.first_q
                              && u_select.op_q == u_bank.bank_q.op)));

  // Result slots are held by the loads from their first pass to their result
  h_reserved : assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserved_i == credit_t'(u_result.count_q)
                  + credit_t'(u_select.valid_q && !u_select.op_q.store && !u_select.first_q)
                  + credit_t'(u_bank.bank_valid_q && u_bank.bank_q.last && !u_bank.bank_q.op.store)
                  + credit_t'(u_bank.read_valid_q && u_bank.read_q.last));

  // Queued results are loads
  for (genvar e = 0; e < ResultDepth; e++) begin : g_result
    h_result_load : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((e + ResultDepth - int'(u_result.read_ptr_q)) % ResultDepth) >= int'(u_result.count_q)
      || u_result.entry_q[e].wb.kind == WbLoad);
  end
  // verilog_format: on

endmodule
