module hvf_tb_apb_host (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [17:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  localparam int ACCESS_LIMIT = 64;

  int     log_fd = 0;
  longint switch_cycle = 0;
  longint cycle = 0;
  event   setup_ev;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  always @(posedge clk) cycle++;

  // a reset ends the access in progress
  task automatic idle_bus();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic open_log(input string path);
    log_fd = $fopen(path, "w");
  endtask

  // one access; signals change on the falling edge, away from the block's sampling edge
  task automatic access (input bit write, input logic [17:0] addr, input logic [31:0] data,
                         input logic [3:0] strobe, output logic [31:0] rdata, output bit err);
    int wait_cycles;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'h0;
    pstrb = write ? strobe : 4'h0;
    pprot = 3'b000;
    ->setup_ev;
    @(negedge clk);
    penable = 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > ACCESS_LIMIT)
        $fatal(1, "apb: no pready for %0d cycles at %05h", wait_cycles, addr);
    end while (!pready);
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(input logic [17:0] addr, input logic [31:0] data, input logic [3:0] strobe);
    logic [31:0] rdata;
    bit err;
    access (1'b1, addr, data, strobe, rdata, err);
    if (addr == 18'h00018 && data[0]) switch_cycle = cycle;
    $fwrite(log_fd, "w %05h %0d\n", addr, err);
  endtask

  task automatic read(input logic [17:0] addr);
    logic [31:0] rdata;
    bit err;
    access (1'b0, addr, 32'h0, 4'h0, rdata, err);
    $fwrite(log_fd, "r %05h %08h %0d\n", addr, rdata, err);
  endtask

endmodule
