// ============================================================================
// rbd_tb_apb_if.sv : APB4 bus with master tasks
// ============================================================================

interface rbd_tb_apb_if (
    input logic clk
);

  localparam int TIMEOUT_CLOCKS = 50_000;

  logic [15:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  initial begin
    paddr   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // Signals change on the falling edge and the DUT's reply is sampled on the
  // rising edge. Nonblocking drives from this task were found to lose a
  // psel assertion in Verilator when a deassertion and the next setup phase
  // fell in the same time step, so blocking drives are used.
  task automatic transfer(input logic write, input logic [15:0] address, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] rdata, output logic error);
    int waited = 0;

    // Setup phase
    @(negedge clk);
    paddr   = address;
    pwrite  = write;
    pwdata  = data;
    pstrb   = write ? strobe : 4'h0;
    psel    = 1'b1;
    penable = 1'b0;

    // Access phase
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(posedge clk);
      waited++;
      if (waited > TIMEOUT_CLOCKS) $fatal(1, "APB transfer to %h never completed", address);
    end while (!pready);
    rdata = prdata;
    error = pslverr;

    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(input logic [15:0] address, input logic [31:0] data, output logic error);
    logic [31:0] unused;
    transfer(1'b1, address, data, 4'hF, unused, error);
  endtask

  task automatic read(input logic [15:0] address, output logic [31:0] data, output logic error);
    transfer(1'b0, address, 32'h0, 4'h0, data, error);
  endtask

endinterface
