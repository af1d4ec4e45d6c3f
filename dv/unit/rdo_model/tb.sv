// Readout model self-tests, run over DPI
module tb;

  import "DPI-C" function int rdo_model_selftest(
    input string name,
    input int    seed
  );

  localparam int unsigned WATCHDOG_CYCLES = 1000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The watchdog cannot interrupt a DPI call, so the runner's own time limit covers a hang in C
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin
    string name;
    int seed;
    int errors;

    if (!$value$plusargs("test=%s", name)) begin
      $display("TEST FAILED: no +test=NAME given");
      $fatal(1, "no test");
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      $display("TEST FAILED: no +seed=N given");
      $fatal(1, "no seed");
    end

    repeat (2) @(posedge clk);
    errors = rdo_model_selftest(name, seed);
    if (errors != 0) begin
      $display("TEST FAILED: %s seed %0d, %0d errors", name, seed, errors);
      $fatal(1, "self-test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
