// ============================================================================
// ttc_ibuf.sv
// Per-warp instruction buffer for two decode slots
// ============================================================================

module ttc_ibuf
  import ttc_pkg::*;
#(
  parameter ttc_cfg_t Cfg      = ttc_pkg::TtcCfg,
  parameter type      decode_t = ttc_pkg::ttc_decode_t
) (
  input logic clk_i,
  input logic rst_ni,

  // Decode slots
  input  logic    [             1:0] slot_valid_i,
  input  decode_t [             1:0] slot_i,
  output logic    [             1:0] slot_ready_o,
  output logic    [Cfg.NumWarps-1:0] space_o,
  output logic    [Cfg.NumWarps-1:0] credit_o,

  // Warp states
  input logic [Cfg.NumWarps-1:0] warp_accept_i,
  input logic [Cfg.NumWarps-1:0] warp_launched_i,
  input gen_t [Cfg.NumWarps-1:0] warp_gen_i,

  // Heads
  output logic    [Cfg.NumWarps-1:0] head_valid_o,
  output decode_t [Cfg.NumWarps-1:0] head_o,
  input  logic    [Cfg.NumWarps-1:0] pop_i,
  input  logic    [Cfg.NumWarps-1:0] flush_i,

  // Status
  output logic err_decode_o,
  output logic idle_o
);

  // verilog_format: off
  localparam int unsigned NumWarps = Cfg.NumWarps;
  localparam int unsigned Depth = Cfg.IbufDepth;
  localparam int unsigned NumSlots = 2;

  typedef logic [Depth-1:0] fill_t;
  // verilog_format: on

  // ==========================================================================
  // Slot acceptance
  // ==========================================================================

  fill_t   [NumWarps-1:0]            valid_q;
  decode_t [NumWarps-1:0][Depth-1:0] entry_q;

  logic    [NumSlots-1:0]            slot_known;
  logic    [NumSlots-1:0]            slot_live;
  logic    [NumSlots-1:0]            slot_room;
  logic    [NumSlots-1:0]            slot_take;
  logic                              same_warp;

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      slot_known[k] = warp_launched_i[slot_i[k].warp];
      slot_live[k] = warp_accept_i[slot_i[k].warp] && (slot_i[k].gen == warp_gen_i[slot_i[k].warp]);
    end

    same_warp = slot_i[0].warp == slot_i[1].warp;

    // Slot 1 counts the entry that slot 0 takes in the same warp, which also
    // keeps it behind a slot 0 that has to wait.
    slot_room[0] = !valid_q[slot_i[0].warp][Depth-1];
    slot_take[0] = slot_valid_i[0] && slot_known[0] && slot_live[0] && slot_room[0];
    if (same_warp && slot_take[0]) begin
      slot_room[1] = !valid_q[slot_i[1].warp][Depth-2];
    end else begin
      slot_room[1] = !valid_q[slot_i[1].warp][Depth-1];
    end
    slot_take[1] = slot_valid_i[1] && slot_known[1] && slot_live[1] && slot_room[1];

    for (int unsigned k = 0; k < NumSlots; k++) begin
      slot_ready_o[k] = !(slot_known[k] && slot_live[k]) || slot_room[k];
    end
  end

  // ==========================================================================
  // Per-warp FIFOs
  // ==========================================================================

  fill_t [NumWarps-1:0] valid_d;
  fill_t [NumWarps-1:0] load;
  decode_t [NumWarps-1:0][Depth-1:0] entry_d;

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      logic                write_first;
      logic                write_second;
      fill_t               shifted_valid;
      fill_t               occupied_before;
      fill_t               at_first;
      fill_t               at_second;
      decode_t [Depth-1:0] shifted_entry;
      decode_t             first_slot;

      write_first  = (slot_take[0] && slot_i[0].warp == warp_t'(w))
                  || (slot_take[1] && slot_i[1].warp == warp_t'(w));
      write_second = slot_take[0] && slot_take[1] && same_warp && slot_i[0].warp == warp_t'(w);
      first_slot = (slot_take[0] && slot_i[0].warp == warp_t'(w)) ? slot_i[0] : slot_i[1];

      // Pop shifts toward the head
      for (int unsigned i = 0; i < Depth; i++) begin
        if (pop_i[w]) begin
          shifted_valid[i] = (i + 1 < Depth) ? valid_q[w][i+1] : 1'b0;
          shifted_entry[i] = (i + 1 < Depth) ? entry_q[w][i+1] : entry_q[w][i];
        end else begin
          shifted_valid[i] = valid_q[w][i];
          shifted_entry[i] = entry_q[w][i];
        end
      end

      // New slots fill the first free positions
      occupied_before = {shifted_valid[Depth-2:0], 1'b1};
      at_first        = occupied_before & ~shifted_valid;
      at_second       = {at_first[Depth-2:0], 1'b0};
      for (int unsigned i = 0; i < Depth; i++) begin
        valid_d[w][i] = shifted_valid[i]
                     || (at_first[i] && write_first)
                     || (at_second[i] && write_second);
        load[w][i]    = (pop_i[w] && shifted_valid[i])
                     || (at_first[i] && write_first)
                     || (at_second[i] && write_second);
        if (shifted_valid[i]) begin
          entry_d[w][i] = shifted_entry[i];
        end else if (at_first[i]) begin
          entry_d[w][i] = first_slot;
        end else begin
          entry_d[w][i] = slot_i[1];
        end
      end

      // EXIT removes the younger entries and any slot taken this cycle
      if (flush_i[w]) begin
        valid_d[w] = '0;
        load[w]    = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  for (genvar w = 0; w < NumWarps; w++) begin : g_warp
    for (genvar i = 0; i < Depth; i++) begin : g_entry
      always_ff @(posedge clk_i) begin
        if (load[w][i]) begin
          entry_q[w][i] <= entry_d[w][i];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      head_valid_o[w] = valid_q[w][0];
      head_o[w]       = entry_q[w][0];
    end
  end

  // ==========================================================================
  // Credits, space and status
  // ==========================================================================

  localparam int unsigned OwedWidth = $clog2(Depth + 1);

  typedef logic [OwedWidth-1:0] owed_t;
  typedef logic [OwedWidth:0] owed_sum_t;

  logic      [NumWarps-1:0] credit_q;
  logic      [NumWarps-1:0] credit_d;
  owed_t     [NumWarps-1:0] owed_q;
  owed_t     [NumWarps-1:0] owed_d;
  owed_sum_t [NumWarps-1:0] owed_sum;
  logic      [NumWarps-1:0] space_q;
  logic      [NumWarps-1:0] space_d;
  logic                     err_decode_q;

  // A slot of an older launch that arrives after a relaunch was paid for with
  // a credit of the new launch, so its credit is owed back. Owed credits go
  // out one per cycle in cycles without a pop, and an EXIT cancels them
  // because the fetch side starts again at the next launch.
  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      owed_sum[w] = owed_sum_t'(owed_q[w]);
      for (int unsigned k = 0; k < NumSlots; k++) begin
        if (slot_valid_i[k] && slot_i[k].warp == warp_t'(w)
            && warp_accept_i[w] && slot_i[k].gen != warp_gen_i[w]) begin
          owed_sum[w] = owed_sum[w] + owed_sum_t'(1);
        end
      end

      if (flush_i[w]) begin
        credit_d[w] = pop_i[w];
        owed_d[w]   = '0;
      end else if (pop_i[w]) begin
        credit_d[w] = 1'b1;
        owed_d[w]   = owed_t'(owed_sum[w]);
      end else if (owed_sum[w] != '0) begin
        credit_d[w] = 1'b1;
        owed_d[w]   = owed_t'(owed_sum[w] - owed_sum_t'(1));
      end else begin
        credit_d[w] = 1'b0;
        owed_d[w]   = '0;
      end
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      space_d[w] = warp_accept_i[w] && !flush_i[w] && !valid_d[w][Depth-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q     <= '0;
      owed_q       <= '0;
      space_q      <= '0;
      err_decode_q <= 1'b0;
    end else begin
      credit_q     <= credit_d;
      owed_q       <= owed_d;
      space_q      <= space_d;
      err_decode_q <= |(slot_valid_i & ~slot_known);
    end
  end

  assign credit_o     = credit_q;
  assign space_o      = space_q;
  assign err_decode_o = err_decode_q;
  assign idle_o       = ~|valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // The assertions sample the reset as a disable condition only.
  // verilator lint_off SYNCASYNCNET
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "ttc_ibuf: IbufDepth must be at least 2");
  end

  for (genvar w = 0; w < NumWarps; w++) begin : g_assert
    a_pop_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i[w] |-> valid_q[w][0]);

    a_flush_pop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i[w] |-> pop_i[w]);

    a_fill_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((valid_q[w] + 1'b1) & valid_q[w]) == '0);

    a_credit_after_pop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_o[w] |-> $past(pop_i[w] || (!flush_i[w] && owed_sum[w] != '0)));

    // A fetch side that keeps to its credits is never owed more than Depth
    a_owed_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) owed_sum[w] <= owed_sum_t'(Depth));
  end

  a_take_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_take & ~slot_ready_o) == '0);

  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_valid_i[0] && !slot_ready_o[0] && same_warp |-> !slot_take[1]);

  a_no_overfill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_take[0] && slot_take[1] && same_warp |-> !valid_q[slot_i[0].warp][Depth-2]);
  // verilator lint_on SYNCASYNCNET
`endif
// verilog_format: on

endmodule
