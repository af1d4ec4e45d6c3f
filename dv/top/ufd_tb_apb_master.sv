// APB4 master for register accesses from the test program, with the response checks of every cycle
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
  longint      last_setup_cycle;
  int          last_wait_states;
  bit          busy;

  // rst_n as sampled at the previous edge, so low in every cycle that the block spends in reset
  bit          reset_before;
  bit          setup_in_reset;
  bit          first_access_cycle;

  function automatic void configure(int unsigned stream_seed);
    random_state = mix_seed(stream_seed, 3);
  endfunction

  // The bus changes one time unit after the clock edge, by blocking assignments. With nonblocking
  // ones, the end of one access and the setup phase of the next, back to back in one time step,
  // left psel low in that setup phase under Verilator.
  task automatic drive(bit select, bit enable, bit is_write, logic [7:0] address,
                       logic [31:0] write_data, logic [3:0] strobe, logic [2:0] protection);
    psel = select;
    penable = enable;
    pwrite = is_write;
    paddr = address;
    pwdata = write_data;
    pstrb = strobe;
    pprot = protection;
  endtask

  // Setup phase in the current cycle, access phase in the next. Call it right after a clock edge,
  // either after an idle cycle or straight after the previous access. A setup phase in a cycle
  // where the block is still in reset takes exactly one wait state, and every other access none.
  task automatic access_now(input bit is_write, input logic [7:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output bit error);
    bit in_reset;
    int wait_states;
    logic [31:0] write_data;
    logic [3:0] lanes;
    logic [2:0] protection;
    in_reset = !rst_n;
    busy = 1'b1;
    write_data = is_write ? data : 32'(next_random(random_state));
    lanes = is_write ? strobe : 4'd0;
    protection = 3'(next_random(random_state));
    #1;
    drive(1'b1, 1'b0, is_write, address, write_data, lanes, protection);
    @(posedge clk);
    last_setup_cycle = cycle_count;
    if (!rst_n) fail($sformatf("APB access to %h cut by reset", address));
    #1;
    penable = 1'b1;
    wait_states = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      if (wait_states >= int'(in_reset)) begin
        fail($sformatf("PREADY low in the access phase to %h after %0d wait states, setup phase %s",
                       address, wait_states, in_reset ? "in reset" : "out of reset"));
      end
      if (!rst_n) fail($sformatf("APB access to %h cut by reset", address));
      wait_states++;
    end
    if (wait_states != int'(in_reset)) begin
      fail($sformatf("access to %h with its setup phase in reset took no wait state", address));
    end
    read_data = prdata;
    error = pslverr;
    accesses++;
    last_access_cycle = cycle_count;
    last_wait_states = wait_states;

    // Idle unless the caller starts the next access in this time step
    busy = 1'b0;
    fork
      begin
        #1;
        if (!busy) drive(1'b0, 1'b0, 1'b0, address, write_data, lanes, protection);
      end
    join_none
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
    last_setup_cycle = 0;
    last_wait_states = 0;
    busy = 1'b0;
  end

  // Response in every cycle. The first edge after power-up is skipped, because nothing has
  // been sampled before it.
  initial begin
    bit started;
    started = 1'b0;
    reset_before = 1'b1;
    setup_in_reset = 1'b0;
    first_access_cycle = 1'b0;
    forever begin
      @(posedge clk);
      if (started) begin
        if (!reset_before && (pready || pslverr || prdata != '0)) begin
          fail($sformatf("during reset: pready %0d pslverr %0d prdata %h", pready, pslverr, prdata));
        end
        if (!(psel && penable) && (pready || pslverr || prdata != '0)) begin
          fail($sformatf("outside the access phase: pready %0d pslverr %0d prdata %h", pready,
                         pslverr, prdata));
        end
        if (psel && penable && first_access_cycle && setup_in_reset && pready) begin
          fail("PREADY high in the first access cycle after a setup phase in reset");
        end
        if (psel && penable && pwrite && prdata != '0) begin
          fail($sformatf("PRDATA %h in the access phase of a write", prdata));
        end
      end
      started = 1'b1;

      // Phase of the next cycle
      first_access_cycle = psel && !penable;
      if (psel && !penable) setup_in_reset = !reset_before;
      reset_before = rst_n;
    end
  end

endmodule
