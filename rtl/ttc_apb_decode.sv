// ============================================================================
// ttc_apb_decode.sv
// APB4 register decode and response
// ============================================================================

module ttc_apb_decode #(
  parameter int unsigned                         AddrWidth   = 12,
  parameter int unsigned                         DataWidth   = 32,
  parameter int unsigned                         OffsetWidth = 12,
  parameter int unsigned                         NumRegs     = 1,
  parameter logic [NumRegs-1:0][OffsetWidth-1:0] RegOffsets  = '0,
  parameter logic [NumRegs-1:0]                  RegReadOnly = '0,
  parameter logic [OffsetWidth-1:0]              CntBase     = '0,
  parameter int unsigned                         NumCounters = 1,

  localparam int unsigned CntIndexWidth = (NumCounters > 1) ? $clog2(NumCounters) : 1
) (
  // The clock, the reset and the write data are read by the assertions only
  input logic clk_i,
  input logic rst_ni,

  // APB4
  input  logic                   psel_i,
  input  logic                   penable_i,
  input  logic                   pwrite_i,
  input  logic [  AddrWidth-1:0] paddr_i,
  input  logic [  DataWidth-1:0] pwdata_i,
  input  logic [DataWidth/8-1:0] pstrb_i,
  input  logic [            2:0] pprot_i,
  output logic [  DataWidth-1:0] prdata_o,
  output logic                   pslverr_o,

  // Register side
  input  logic                                   refuse_i,
  output logic [      NumRegs-1:0]               sel_o,
  output logic                                   sel_cnt_o,
  output logic [CntIndexWidth-1:0]               cnt_index_o,
  output logic                                   cnt_high_o,
  output logic                                   write_ok_o,
  output logic                                   read_ok_o,
  input  logic [      NumRegs-1:0][DataWidth-1:0] reg_data_i,
  input  logic [    DataWidth-1:0]               cnt_data_i
);

  // Counter window: index in offset bits [7:3], high half in bit 2
  // verilog_format: off
  localparam int unsigned CntHighBit     = 2;
  localparam int unsigned CntIndexLsb    = 3;
  localparam int unsigned CntWindowLsb   = 8;
  localparam int unsigned CntSlotWidth   = CntWindowLsb - CntIndexLsb;
  localparam int unsigned CntWindowWidth = OffsetWidth - CntWindowLsb;

  localparam logic [CntWindowWidth-1:0] CntWindow = CntBase[OffsetWidth-1:CntWindowLsb];

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [DataWidth-1:0]   data_t;
  // verilog_format: on

  // ==========================================================================
  // Address decode
  // ==========================================================================

  offset_t            offset;
  logic [NumRegs-1:0] sel;
  logic               sel_cnt;
  logic               access;
  logic               mapped;
  logic               read_only;
  logic               error;

  assign offset = paddr_i[OffsetWidth-1:0];
  assign access = psel_i && penable_i;

  // Full-offset compares also refuse misaligned addresses
  for (genvar r = 0; r < NumRegs; r++) begin : g_sel
    assign sel[r] = (offset == RegOffsets[r]);
  end

  assign sel_cnt = (offset[OffsetWidth-1:CntWindowLsb] == CntWindow)
                && (offset[1:0] == 2'b00)
                && (offset[CntIndexLsb+:CntSlotWidth] < CntSlotWidth'(NumCounters));

  assign mapped    = (sel != '0) || sel_cnt;
  assign read_only = ((sel & RegReadOnly) != '0) || sel_cnt;

  assign error = !mapped || (pwrite_i && (read_only || (pstrb_i != '1) || refuse_i));

  assign sel_o       = sel;
  assign sel_cnt_o   = sel_cnt;
  assign cnt_index_o = offset[CntIndexLsb+:CntIndexWidth];
  assign cnt_high_o  = offset[CntHighBit];
  assign write_ok_o  = access && pwrite_i && !error;
  assign read_ok_o   = access && !pwrite_i && !error;

  // ==========================================================================
  // Read data and response
  // ==========================================================================

  // The selects are one-hot, so the read data is an AND-OR of the registers
  data_t read_data;

  always_comb begin
    read_data = '0;
    for (int r = 0; r < NumRegs; r++) begin
      if (sel[r]) begin
        read_data = read_data | reg_data_i[r];
      end
    end
    if (sel_cnt) begin
      read_data = read_data | cnt_data_i;
    end
  end

  assign prdata_o  = read_ok_o ? read_data : '0;
  assign pslverr_o = access && error;

  // Address bits above the offset belong to the interconnect, and protection
  // is not checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AddrWidth-1:0] paddr_unused;
  logic [          2:0] pprot_unused;
  assign paddr_unused = paddr_i;
  assign pprot_unused = pprot_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (AddrWidth >= OffsetWidth && OffsetWidth > CntWindowLsb)
    else $fatal(1, "ttc_apb_decode: the offset must fit the address");
    assert (NumCounters <= 2 ** CntSlotWidth)
    else $fatal(1, "ttc_apb_decode: the counters must fit the counter window");
  end

  a_enable_needs_select : assert property (@(posedge clk_i) disable iff (!rst_ni)
    penable_i |-> psel_i);

  a_setup_then_access : assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i |=> psel_i && penable_i);

  a_access_then_idle_or_setup : assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && penable_i |=> !penable_i);

  a_access_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i
    |=> $stable(paddr_i) && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i));

  a_one_select : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({sel, sel_cnt}));

  a_known_response : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access |-> !$isunknown({prdata_o, pslverr_o}));
`endif
  // verilog_format: on

endmodule
