// APB4 master for register accesses from the test program
module ufd_tb_apb_master
  import ufd_tb_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,
  output logic        psel,
  output logic        penable,
  output logic        pwrite,
  output logic [7:0]  paddr,
  output logic [31:0] pwdata,
  output logic [3:0]  pstrb,
  output logic [2:0]  pprot,
  input  logic [31:0] prdata,
  input  logic        pready,
  input  logic        pslverr
);

  int unsigned random_state;
  longint      accesses;
  longint      last_access_cycle;

  function automatic void configure(int unsigned stream_seed);
    random_state = mix_seed(stream_seed, 3);
  endfunction

  // Setup phase in the current cycle, access phase in the next. Call it right after a clock edge.
  task automatic access_now(input bit is_write, input logic [7:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output bit error);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= is_write;
    paddr <= address;
    pwdata <= is_write ? data : 32'(next_random(random_state));
    pstrb <= is_write ? strobe : 4'd0;
    pprot <= 3'(next_random(random_state));
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    if (!rst_n) fail("APB access cut by reset");
    if (!pready) fail($sformatf("PREADY low in the access phase to %h", address));
    read_data = prdata;
    error = pslverr;
    accesses++;
    last_access_cycle = cycle_count;
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
  endtask

  task automatic write(input logic [7:0] address, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hF);
    logic [31:0] ignored;
    bit error;
    @(posedge clk);
    access_now(1'b1, address, data, strobe, ignored, error);
    if (error) fail($sformatf("PSLVERR on a write to %h", address));
  endtask

  task automatic read(input logic [7:0] address, output logic [31:0] data);
    bit error;
    @(posedge clk);
    access_now(1'b0, address, 32'd0, 4'd0, data, error);
    if (error) fail($sformatf("PSLVERR on a read of %h", address));
  endtask

  task automatic access(input bit is_write, input logic [7:0] address, input logic [31:0] data,
                        input logic [3:0] strobe, output logic [31:0] read_data, output bit error);
    @(posedge clk);
    access_now(is_write, address, data, strobe, read_data, error);
  endtask

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    random_state = 32'h3;
    accesses = 0;
    last_access_cycle = 0;
  end

endmodule
