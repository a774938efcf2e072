// ============================================================================
// ttc_apb_if.sv
// APB4 bus and driver of the testbenches
// ============================================================================

interface ttc_apb_if #(
  parameter int unsigned AddrWidth = 32,
  parameter int unsigned DataWidth = 32
) (
  input logic clk_i
);

  // verilog_format: off
  localparam int unsigned StrbWidth = DataWidth / 8;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [StrbWidth-1:0] strb_t;
  // verilog_format: on

  logic        psel;
  logic        penable;
  logic        pwrite;
  addr_t       paddr;
  data_t       pwdata;
  strb_t       pstrb;
  logic [2:0]  pprot;
  data_t       prdata;
  logic        pready;
  logic        pslverr;

  int unsigned wait_states;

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
  // falling edge of the access phase. The blocks have no wait states, so a
  // low pready there is counted and waited out.
  task automatic setup(input logic write, input addr_t address, input data_t data,
                       input strb_t strobe);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = write ? data : DataWidth'($urandom());
    pstrb   = write ? strobe : '0;
    pprot   = 3'($urandom());
  endtask

  task automatic finish(output data_t rdata, output logic error, output logic ready_first);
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

  task automatic access(input logic write, input addr_t address, input data_t data,
                        input strb_t strobe, output data_t rdata, output logic error);
    logic ready_first;
    @(posedge clk_i);
    #1;
    setup(write, address, data, strobe);
    @(posedge clk_i);
    #1;
    finish(rdata, error, ready_first);
  endtask

  // ==========================================================================
  // First cycle after reset
  // ==========================================================================

  // A read whose access phase falls in the first cycle after reset. The
  // caller places the setup phase, and finish_read returns pready as sampled
  // instead of waiting for it.
  task automatic setup_only(input addr_t address);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = address;
    pstrb   = '0;
  endtask

  task automatic finish_read(output data_t rdata, output logic ready, output logic error);
    #1;
    penable = 1'b1;
    @(negedge clk_i);
    rdata = prdata;
    ready = pready;
    error = pslverr;
    @(posedge clk_i);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

endinterface
