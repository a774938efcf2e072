// ============================================================================
// ttc_simt_apb_if.sv
// APB4 bus and driver of the SIMT testbench
// ============================================================================

interface ttc_simt_apb_if (
  input logic clk_i
);

  import ttc_simt_pkg::*;

  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [ApbAddrWidth-1:0]   paddr;
  logic [ApbDataWidth-1:0]   pwdata;
  logic [ApbDataWidth/8-1:0] pstrb;
  logic [2:0]                pprot;
  logic [ApbDataWidth-1:0]   prdata;
  logic                      pready;
  logic                      pslverr;

  int unsigned               wait_states;

  // ==========================================================================
  // Idle bus
  // ==========================================================================

  task automatic idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  endtask

  // ==========================================================================
  // Transfers
  // ==========================================================================

  // Inputs change just after the rising edge and outputs are read at the
  // falling edge of the access phase. The unit has no wait states, so a low
  // pready there is counted and waited out.
  task automatic setup(input logic write, input logic [ApbAddrWidth-1:0] address,
                       input logic [ApbDataWidth-1:0] data,
                       input logic [ApbDataWidth/8-1:0] strobe);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = write ? data : ApbDataWidth'($urandom());
    pstrb   = write ? strobe : '0;
    pprot   = 3'($urandom());
  endtask

  task automatic finish(output logic [ApbDataWidth-1:0] rdata, output logic error,
                        output logic ready_first);
    int unsigned waits = 0;
    penable = 1'b1;
    @(negedge clk_i);
    ready_first = pready;
    while (!pready && waits < 16) begin
      waits++;
      @(negedge clk_i);
    end
    if (waits != 0) wait_states++;
    rdata = prdata;
    error = pslverr;
    @(posedge clk_i);
    #1;
    idle();
  endtask

  task automatic access(input logic write, input logic [ApbAddrWidth-1:0] address,
                        input logic [ApbDataWidth-1:0] data,
                        input logic [ApbDataWidth/8-1:0] strobe,
                        output logic [ApbDataWidth-1:0] rdata, output logic error);
    logic ready_first;
    @(posedge clk_i);
    #1;
    setup(write, address, data, strobe);
    @(posedge clk_i);
    #1;
    finish(rdata, error, ready_first);
  endtask

endinterface
