module ag_tb_apb
  import ag_pkg::*;
  import ag_tb_pkg::*;
#(
  parameter string Name = "A"
) (
  input  logic        clk_i,
  output logic        psel_o,
  output logic        penable_o,
  output logic        pwrite_o,
  output logic [11:0] paddr_o,
  output logic [31:0] pwdata_o,
  output logic [3:0]  pstrb_o,
  output logic [2:0]  pprot_o,
  input  logic        pready_i,
  input  logic [31:0] prdata_i,
  input  logic        pslverr_i
);

  localparam int unsigned ReadyTimeout = 1000;

  bit busy;
  bit trace;
  int unsigned accesses;

  initial begin
    busy = 0;
    trace = $test$plusargs("apb_trace");
    accesses = 0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  always @(posedge clk_i)
    if (trace && psel_o)
      $display("%0.3fns: APB %s pins sel=%0b en=%0b wr=%0b addr=%03h ready=%0b rdata=%08h", $realtime, Name, psel_o,
               penable_o, pwrite_o, paddr_o, pready_i, prdata_i);

  // One access. Pins change only at falling edges with blocking assignments, because two processes that
  // hand the bus over in one time step must not race on nonblocking updates. The setup phase is the cycle
  // after the next falling edge.
  task automatic access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                        output logic [31:0] rdata, output logic slverr, output int unsigned waits);
    @(negedge clk_i);
    while (busy) @(negedge clk_i);
    busy = 1;
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = write;
    paddr_o = addr;
    pwdata_o = write ? wdata : 32'h0;
    pstrb_o = write ? 4'hF : 4'h0;
    pprot_o = 3'b000;
    @(negedge clk_i);
    penable_o = 1'b1;
    waits = 0;
    @(posedge clk_i);
    while (pready_i !== 1'b1 && waits < ReadyTimeout) begin
      waits++;
      @(posedge clk_i);
    end
    if (pready_i !== 1'b1) tb_error($sformatf("APB %s: no PREADY for address %03h", Name, addr));
    rdata = prdata_i;
    slverr = pslverr_i;
    if (trace)
      $display("%0.3fns: APB %s %s %03h data %08h waits %0d", $realtime, Name, write ? "write" : "read", addr,
               write ? wdata : rdata, waits);
    @(negedge clk_i);
    psel_o = 1'b0;
    penable_o = 1'b0;
    accesses++;
    busy = 0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic slverr;
    int unsigned waits;
    access(1'b1, addr, data, rdata, slverr, waits);
    if (slverr) tb_error($sformatf("APB %s: PSLVERR on write of %08h to %03h", Name, data, addr));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    int unsigned waits;
    access(1'b0, addr, 32'h0, data, slverr, waits);
    if (slverr) tb_error($sformatf("APB %s: PSLVERR on read of %03h", Name, addr));
  endtask

endmodule
