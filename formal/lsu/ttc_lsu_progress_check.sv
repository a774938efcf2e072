// ============================================================================
// ttc_lsu_progress_check.sv
// Completion bound of loads and fences
// ============================================================================

// Counts the cycles of every pending load, known by its warp and destination
// register, and of every fence of a warp, from its take on the request port
// until its writeback is taken. Fences of one warp complete in order, so
// their counts queue per warp.
module ttc_lsu_progress_check
  import ttc_lsu_pkg::*;
#(
  // Cycles from the take to the writeback, exclusive
  parameter int unsigned Bound = 64
) (
  input logic     clk_i,
  input logic     rst_ni,

  // Request and writeback ports
  input logic     req_valid_i,
  input logic     req_ready_i,
  input lsu_req_t req_i,
  input logic     wb_valid_i,
  input logic     wb_ready_i,
  input lsu_wb_t  wb_i
);

  // verilog_format: off
  localparam int unsigned NumWarps  = LsuCfg.NumWarps;
  localparam int unsigned NumRegs   = LsuCfg.NumRegs;
  localparam int unsigned MaxFences = 3;
  localparam int unsigned AgeWidth  = $clog2(Bound + 1);
  // verilog_format: on

  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [1:0]          fence_count_t;

  function automatic age_t older(age_t age);
    return (age == age_t'(Bound)) ? age : age + age_t'(1);
  endfunction

  // ==========================================================================
  // Ages
  // ==========================================================================

  logic take;
  logic load_take;
  logic fence_take;
  logic wb_load;
  logic wb_fence;

  assign take       = req_valid_i && req_ready_i;
  assign load_take  = take && req_i.op == OpLoad && req_i.size != SizeIllegal;
  assign fence_take = take && req_i.op == OpFence;
  assign wb_load    = wb_valid_i && wb_ready_i && wb_i.kind == WbLoad;
  assign wb_fence   = wb_valid_i && wb_ready_i && wb_i.kind == WbFence;

  logic         [NumWarps-1:0][NumRegs-1:0]   load_q;
  age_t         [NumWarps-1:0][NumRegs-1:0]   load_age_q;
  fence_count_t [NumWarps-1:0]                fence_q;
  age_t         [NumWarps-1:0][MaxFences-1:0] fence_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q      <= '0;
      load_age_q  <= '0;
      fence_q     <= '0;
      fence_age_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        for (int unsigned d = 0; d < NumRegs; d++) begin
          if (load_take && req_i.warp == lsu_warp_t'(w) && req_i.dst == lsu_reg_t'(d)) begin
            load_q[w][d]     <= 1'b1;
            load_age_q[w][d] <= '0;
          end else if (wb_load && wb_i.warp == lsu_warp_t'(w) && wb_i.dst == lsu_reg_t'(d)) begin
            load_q[w][d]     <= 1'b0;
            load_age_q[w][d] <= '0;
          end else if (load_q[w][d]) begin
            load_age_q[w][d] <= older(load_age_q[w][d]);
          end
        end

        begin
          logic                         done;
          logic                         arrives;
          age_t         [MaxFences-1:0] ages;
          fence_count_t                 count;
          done    = wb_fence && wb_i.warp == lsu_warp_t'(w);
          arrives = fence_take && req_i.warp == lsu_warp_t'(w);
          ages    = fence_age_q[w];
          count   = fence_q[w];
          for (int unsigned k = 0; k < MaxFences; k++) begin
            ages[k] = (k < count) ? older(ages[k]) : '0;
          end
          if (done) begin
            for (int unsigned k = 0; k + 1 < MaxFences; k++) begin
              ages[k] = ages[k+1];
            end
            ages[MaxFences-1] = '0;
            count = count - fence_count_t'(1);
          end
          if (arrives) begin
            ages[count] = '0;
            count = count + fence_count_t'(1);
          end
          fence_age_q[w] <= ages;
          fence_q[w]     <= count;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  for (genvar w = 0; w < NumWarps; w++) begin : g_warp
    for (genvar d = 0; d < NumRegs; d++) begin : g_reg
      p_load_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !load_q[w][d] || load_age_q[w][d] < age_t'(Bound));
    end

    p_fence_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      fence_q[w] == '0 || fence_age_q[w][0] < age_t'(Bound));
  end

endmodule
