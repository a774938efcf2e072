// ============================================================================
// ttc_lsu_smem_select.sv
// Shared memory lane relations and pass selection
// ============================================================================

module ttc_lsu_smem_select
  import ttc_lsu_pkg::*;
#(
  parameter ttc_lsu_cfg_t Cfg = ttc_lsu_pkg::LsuCfg
) (
  input logic clk_i,
  // The reset also disables the assertions, which read it as a sync net
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Pass queue head
  input  logic           head_valid_i,
  output logic           head_pop_o,
  input  lsu_shared_op_t head_i,

  // Room behind the loop
  input logic accept_i,
  input logic credit_i,

  // Selected pass
  output logic                                pass_valid_o,
  output lsu_shared_op_t                      pass_op_o,
  output lane_mask_t                          pass_served_o,
  output logic [LaneCount-1:0][WordBytes-1:0] pass_win_o,
  output logic                                pass_first_o,
  output logic                                pass_last_o,

  output logic idle_o
);

  // verilog_format: off
  localparam int unsigned NumLanes      = LaneCount;
  localparam int unsigned NumBanks      = Cfg.NumBanks;
  localparam int unsigned NumPairs      = NumLanes * (NumLanes - 1) / 2;
  localparam int unsigned WordAddrWidth = SharedAddrWidth - BankLsb;

  typedef logic [NumPairs-1:0]          pair_mask_t;
  typedef logic [WordAddrWidth-1:0]     word_addr_t;
  typedef logic [WordBytes-1:0]         byte_mask_t;
  typedef byte_mask_t [NumLanes-1:0]    lane_bytes_t;
  // verilog_format: on

  // Position of the lane pair (i, j), i > j, in the relation vectors
  function automatic int unsigned pair(int unsigned i, int unsigned j);
    return i * (i - 1) / 2 + j;
  endfunction

  // Bytes of its word that a store lane writes
  function automatic byte_mask_t bytes_of(lsu_size_e size, logic [1:0] offset);
    case (size)
      Size8:   return byte_mask_t'(1) << offset;
      Size16:  return offset[1] ? byte_mask_t'(4'b1100) : byte_mask_t'(4'b0011);
      default: return '1;
    endcase
  endfunction

  // ==========================================================================
  // Lane relations of the queue head
  // ==========================================================================

  bank_t      [NumLanes-1:0] head_bank;
  word_addr_t [NumLanes-1:0] head_word;
  pair_mask_t                same_bank;
  pair_mask_t                same_word;
  lane_bytes_t               writes;
  lane_bytes_t               win;

  always_comb begin
    for (int unsigned i = 0; i < NumLanes; i++) begin
      head_bank[i] = head_i.addr[i][BankLsb+:BankWidth];
      head_word[i] = head_i.addr[i][SharedAddrWidth-1:BankLsb];
    end

    for (int unsigned i = 1; i < NumLanes; i++) begin
      for (int unsigned j = 0; j < i; j++) begin
        same_bank[pair(i, j)] = head_bank[i] == head_bank[j];
        same_word[pair(i, j)] = head_word[i] == head_word[j];
      end
    end

    for (int unsigned i = 0; i < NumLanes; i++) begin
      writes[i] = '0;
      if (head_i.store && head_i.live[i]) begin
        writes[i] = bytes_of(head_i.size, head_i.addr[i][1:0]);
      end
    end

    // Lanes on one word are always served together, so the byte winners
    // do not depend on the pass and are settled here
    for (int unsigned i = 0; i < NumLanes; i++) begin
      win[i] = writes[i];
      for (int unsigned j = i + 1; j < NumLanes; j++) begin
        win[i] &= ~({WordBytes{same_word[pair(j, i)]}} & writes[j]);
      end
    end
  end

  // ==========================================================================
  // Pass loop
  // ==========================================================================

  logic           valid_q;
  logic           first_q;
  lane_mask_t     pending_q;
  lsu_shared_op_t op_q;
  pair_mask_t     same_bank_q;
  pair_mask_t     same_word_q;
  lane_bytes_t    win_q;

  lane_mask_t     leader;
  lane_mask_t     served;
  lane_mask_t     remaining;
  logic           last;
  logic           fire;
  logic           load;

  // Leader of a bank is its lowest pending lane, and every pending lane on
  // the leader's word is served
  always_comb begin
    for (int unsigned i = 0; i < NumLanes; i++) begin
      logic blocked;
      blocked = 1'b0;
      for (int unsigned j = 0; j < i; j++) begin
        blocked |= pending_q[j] && same_bank_q[pair(i, j)];
      end
      leader[i] = pending_q[i] && !blocked;
    end

    for (int unsigned i = 0; i < NumLanes; i++) begin
      logic on_leader;
      on_leader = leader[i];
      for (int unsigned j = 0; j < i; j++) begin
        on_leader |= leader[j] && same_word_q[pair(i, j)];
      end
      served[i] = pending_q[i] && on_leader;
    end

    remaining = pending_q & ~served;
    last      = remaining == '0;
  end

  // A load reserves its result slot with its first pass
  assign fire = valid_q && accept_i && (op_q.store || !first_q || credit_i);
  assign load = head_valid_i && (!valid_q || (fire && last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      first_q   <= 1'b0;
      pending_q <= '0;
    end else if (load) begin
      valid_q   <= 1'b1;
      first_q   <= 1'b1;
      pending_q <= head_i.live;
    end else if (fire) begin
      valid_q   <= !last;
      first_q   <= 1'b0;
      pending_q <= remaining;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      op_q        <= head_i;
      same_bank_q <= same_bank;
      same_word_q <= same_word;
      win_q       <= win;
    end
  end

  assign head_pop_o    = load;
  assign pass_valid_o  = fire;
  assign pass_op_o     = op_q;
  assign pass_served_o = served;
  assign pass_win_o    = win_q;
  assign pass_first_o  = first_q;
  assign pass_last_o   = last;
  assign idle_o        = !valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == LsuCfg)
    else $fatal(1, "ttc_lsu_smem_select: Cfg must be the package configuration");
  end

  // Every bank with a pending lane has exactly one leader, and no other bank has one
  function automatic logic leaders_legal(lane_mask_t lead, lane_mask_t pend,
                                         bank_t [NumLanes-1:0] banks);
    logic legal;
    legal = 1'b1;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      lane_mask_t in_bank;
      for (int unsigned i = 0; i < NumLanes; i++) begin
        in_bank[i] = banks[i] == bank_t'(b);
      end
      if (!$onehot0(lead & in_bank) || (((lead & in_bank) != '0) != ((pend & in_bank) != '0))) begin
        legal = 1'b0;
      end
    end
    return legal;
  endfunction

  bank_t [NumLanes-1:0] op_bank;

  for (genvar i = 0; i < NumLanes; i++) begin : g_op_bank
    assign op_bank[i] = op_q.addr[i][BankLsb+:BankWidth];
  end

  a_leader_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q |-> leaders_legal(leader, pending_q, op_bank));

  a_served_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q |-> (served & ~pending_q) == '0 && (leader & ~served) == '0);

  a_progress : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q && pending_q != '0 |-> served != '0);

  a_pop_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_pop_o |-> head_valid_i);

  a_fire_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_valid_o |-> accept_i && (pass_op_o.store || !pass_first_o || credit_i));

  a_known_control : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({valid_q, pass_valid_o, head_pop_o}));
`endif
  // verilog_format: on

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Simulation and the proofs both read these, so each is one clocked
  // expression.
  // verilog_format: off
`ifndef SYNTHESIS
`define TTC_INVARIANTS
`endif
`ifdef FORMAL
`define TTC_INVARIANTS
`endif
`ifdef TTC_INVARIANTS
  a_pending_live : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid_q || (pending_q & ~op_q.live) == '0);

  a_first_whole : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid_q || !first_q || pending_q == op_q.live);

  a_later_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid_q || first_q || pending_q != '0);

  a_empty_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q || (!first_q && pending_q == '0));

  // The registered relations are those of the loop's own lanes
  pair_mask_t op_same_bank;
  pair_mask_t op_same_word;

  always_comb begin
    for (int unsigned i = 1; i < NumLanes; i++) begin
      for (int unsigned j = 0; j < i; j++) begin
        op_same_bank[pair(i, j)] = op_q.addr[i][BankLsb+:BankWidth]
                                == op_q.addr[j][BankLsb+:BankWidth];
        op_same_word[pair(i, j)] = op_q.addr[i][SharedAddrWidth-1:BankLsb]
                                == op_q.addr[j][SharedAddrWidth-1:BankLsb];
      end
    end
  end

  a_relations : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid_q || (same_bank_q == op_same_bank && same_word_q == op_same_word));
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
