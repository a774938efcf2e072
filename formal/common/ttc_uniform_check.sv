// ============================================================================
// ttc_uniform_check.sv
// Uniform reads of one tracked register return one value
// ============================================================================

// A collector captures a source in the cycle after its grant, from the read
// data of its requester. When the collector carries U for a source that
// names the tracked register, quad 0 must hold one value in every lane, and
// a vector collector must load that one value into every active lane.
module ttc_uniform_check
  import ttc_pkg::*;
#(
  localparam int unsigned NumColl = TtcCfg.NumVcu + TtcCfg.NumScu
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // Tracked register, held for the whole run, or every register
  input  logic                                   track_all_i,
  input  warp_t                                  track_warp_i,
  input  reg_t                                   track_reg_i,

  // Collector state, vector collectors first
  input  logic       [NumColl-1:0]               valid_i,
  input  warp_t      [NumColl-1:0]               warp_i,
  // Only the vector collectors' masks select lanes.
  /* verilator lint_off UNUSEDSIGNAL */
  input  lane_mask_t [NumColl-1:0]               mask_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic       [NumColl-1:0][NumSrc-1:0][RegWidth-1:0] src_i,
  input  logic       [NumColl-1:0][NumSrc-1:0]   src_reg_i,
  input  logic       [NumColl-1:0][NumSrc-1:0]   src_u_i,
  input  quad_mask_t [NumColl-1:0][NumSrc-1:0]   pend_i,

  // Read data of every requester
  input  vec_t       [NumRdReq-1:0]              rdata_i,

  // Operand loads of the vector collectors
  input  quad_mask_t [TtcCfg.NumVcu-1:0][NumSrc-1:0] load_i,
  input  vec_t       [TtcCfg.NumVcu-1:0][NumSrc-1:0] load_data_i,

  // Stored value of the tracked register: its U bit, whether a write of it
  // is in flight, and quad 0 as the register file holds it
  input  logic                                   track_u_i,
  input  logic                                   track_pending_i,
  input  quad_data_t                             stored_i
);

  localparam int unsigned NumLanes  = TtcCfg.NumLanes;
  localparam int unsigned QuadLanes = TtcCfg.NumLanes / TtcCfg.NumQuads;

  // ==========================================================================
  // Stored value
  // ==========================================================================

  logic stored_equal;

  always_comb begin
    stored_equal = 1'b1;
    for (int unsigned l = 1; l < QuadLanes; l++) begin
      stored_equal = stored_equal && stored_i[l] == stored_i[0];
    end
  end

  // A register with U set and no write in flight holds one value in every
  // lane of quad 0
  p_stored_uniform : assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_all_i || !track_u_i || track_pending_i || stored_equal);

  // ==========================================================================
  // Captures
  // ==========================================================================

  for (genvar c = 0; c < NumColl; c++) begin : g_coll
    for (genvar s = 0; s < NumSrc; s++) begin : g_src
      localparam int unsigned K = c * NumSrc + s;

      logic capture;
      logic quad0_equal;

      // Capture of a U source that names the tracked register
      assign capture = valid_i[c] && src_reg_i[c][s] && src_u_i[c][s] && pend_i[c][s] != '0
                    && (track_all_i || (warp_i[c] == track_warp_i && src_i[c][s] == track_reg_i));

      always_comb begin
        quad0_equal = 1'b1;
        for (int unsigned l = 1; l < QuadLanes; l++) begin
          quad0_equal = quad0_equal && rdata_i[K][l] == rdata_i[K][0];
        end
      end

      // Quad 0 of a U register holds one value in every lane
      p_quad0_uniform : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !capture || quad0_equal);

      if (c < TtcCfg.NumVcu) begin : g_vector
        logic       lanes_equal;
        logic       quads_loaded;
        lane_mask_t first;
        word_t      first_value;

        // Every quad with an active lane loads, and every active lane loads
        // the value of the lowest active lane
        always_comb begin
          first        = mask_i[c] & (~mask_i[c] + lane_mask_t'(1));
          first_value  = '0;
          lanes_equal  = 1'b1;
          quads_loaded = 1'b1;
          for (int unsigned q = 0; q < TtcCfg.NumQuads; q++) begin
            if (mask_i[c][q*QuadLanes+:QuadLanes] != '0 && !load_i[c][s][q]) begin
              quads_loaded = 1'b0;
            end
          end
          for (int unsigned l = 0; l < NumLanes; l++) begin
            first_value = first_value | (load_data_i[c][s][l] & {DataWidth{first[l]}});
          end
          for (int unsigned l = 0; l < NumLanes; l++) begin
            if (mask_i[c][l] && load_data_i[c][s][l] != first_value) begin
              lanes_equal = 1'b0;
            end
          end
        end

        p_lanes_uniform : assert property (@(posedge clk_i) disable iff (!rst_ni)
          !capture || (quads_loaded && lanes_equal));
      end
    end
  end

endmodule
