// ============================================================================
// ttc_fp_mul.sv
// Two-stage 24 x 24 significand multiplier
// ============================================================================

module ttc_fp_mul
  import ttc_fp_pkg::*;
#(
  // CarrySave registers the high part of the product as a sum and a carry
  // row after the first stage and leaves their add to the second
  parameter bit CarrySave = 1'b0
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 en_i,
  input  logic [SigWidth-1:0]  a_i,
  input  logic [SigWidth-1:0]  b_i,
  input  logic                 bypass_i,
  input  logic [ProdWidth-1:0] bypass_value_i,
  output logic [ProdWidth-1:0] product_o
);

  // verilog_format: off
  localparam int unsigned HalfWidth = SigWidth / 2;
  localparam int unsigned PartWidth = SigWidth + HalfWidth;
  // verilog_format: on

  // The caller holds a_i and b_i at zero during a bypass, so the arrays stay
  // still while an add or a conversion passes its value through here.
  if (CarrySave) begin : g_carry_save

    // ========================================================================
    // Carry-save tree, first stage
    // ========================================================================

    // Rows of three are summed into two by full adders, level by level,
    // until two rows are left. The count of each level is a constant.
    localparam int unsigned RowCount = SigWidth;
    localparam int unsigned TreeLevels = 7;
    localparam int unsigned LowBits = 16;

    typedef logic [ProdWidth-1:0] row_t;

    row_t rows[TreeLevels+1][RowCount];
    logic [LowBits:0]             low_d;
    logic [LowBits:0]             low_q;
    logic [ProdWidth-LowBits-1:0] sum_d;
    logic [ProdWidth-LowBits-1:0] carry_d;
    logic [ProdWidth-LowBits-1:0] sum_q;
    logic [ProdWidth-LowBits-1:0] carry_q;

    always_comb begin
      int unsigned count;
      int unsigned next;

      rows = '{default: '{default: '0}};
      for (int unsigned j = 0; j < RowCount; j++) begin
        rows[0][j] = b_i[j] ? (ProdWidth'(a_i) << j) : '0;
      end

      count = RowCount;
      for (int unsigned level = 0; level < TreeLevels; level++) begin
        next = 0;
        for (int unsigned j = 0; j < RowCount; j++) begin
          if (j % 3 == 0 && j + 2 < count) begin
            rows[level+1][next]   = rows[level][j] ^ rows[level][j+1] ^ rows[level][j+2];
            rows[level+1][next+1] = ((rows[level][j] & rows[level][j+1])
                                   | (rows[level][j] & rows[level][j+2])
                                   | (rows[level][j+1] & rows[level][j+2])) << 1;
            next += 2;
          end else if (j % 3 == 0 && j < count) begin
            for (int unsigned k = j; k < count; k++) begin
              rows[level+1][next] = rows[level][k];
              next += 1;
            end
          end
        end
        count = next;
      end

      // The low bits are added here, where the tree leaves time
      low_d   = (LowBits + 1)'(rows[TreeLevels][0][LowBits-1:0])
              + (LowBits + 1)'(rows[TreeLevels][1][LowBits-1:0]);
      sum_d   = rows[TreeLevels][0][ProdWidth-1:LowBits];
      carry_d = rows[TreeLevels][1][ProdWidth-1:LowBits];
      if (bypass_i) begin
        low_d   = (LowBits + 1)'(bypass_value_i[LowBits-1:0]);
        sum_d   = bypass_value_i[ProdWidth-1:LowBits];
        carry_d = '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        low_q   <= low_d;
        sum_q   <= sum_d;
        carry_q <= carry_d;
      end
    end

    // ========================================================================
    // Final add, second stage
    // ========================================================================

    assign product_o = {
      sum_q + carry_q + (ProdWidth - LowBits)'(low_q[LowBits]), low_q[LowBits-1:0]
    };

  end else begin : g_parts

    // ========================================================================
    // Partial products, first stage
    // ========================================================================

    logic [PartWidth-1:0] part_high_d;
    logic [PartWidth-1:0] part_low_d;
    logic [PartWidth-1:0] part_high_q;
    logic [PartWidth-1:0] part_low_q;

    always_comb begin
      part_high_d = a_i * b_i[SigWidth-1:HalfWidth];
      part_low_d  = a_i * b_i[HalfWidth-1:0];
      if (bypass_i) begin
        part_high_d = bypass_value_i[ProdWidth-1:HalfWidth];
        part_low_d  = PartWidth'(bypass_value_i[HalfWidth-1:0]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        part_high_q <= part_high_d;
        part_low_q  <= part_low_d;
      end
    end

    // ========================================================================
    // Final add, second stage
    // ========================================================================

    assign product_o = {part_high_q, HalfWidth'(0)} + ProdWidth'(part_low_q);

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_product : assert property (@(posedge clk_i) disable iff (!rst_ni)
    en_i && !bypass_i |=> product_o == $past(a_i) * $past(b_i))
    else $error("multiplier result differs from its operands");

  a_bypass : assert property (@(posedge clk_i) disable iff (!rst_ni)
    en_i && bypass_i |=> product_o == $past(bypass_value_i))
    else $error("multiplier bypass value changed");

  a_bypass_quiet : assert property (@(posedge clk_i) disable iff (!rst_ni)
    en_i && bypass_i |-> a_i == '0 && b_i == '0)
    else $error("multiplier operands not isolated during bypass");

  a_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !en_i |=> $stable(product_o))
    else $error("multiplier changed while idle");
`endif
// verilog_format: on

endmodule
