// Pairing FIFO occupancy, result timing and stream ready rules of the logical unit
module ufd_rdo_logical_checker
  import ufd_rdo_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    pair_push,
    input logic [PAIR_LEVEL_W-1:0] pair_free,
    input logic [PAIR_LEVEL_W-1:0] level,
    input logic                    pop,
    input logic                    s_axis_tvalid,
    input logic                    s_axis_tready,
    input logic                    s_axis_tlast,
    input logic                    s_axis_tuser,
    input logic                    logical_valid
);

  // Trailer to result, in cycles
  localparam int unsigned RESULT_DELAY = 2;

  logic                    closing;
  logic [PAIR_LEVEL_W-1:0] expected_level;
  logic                    was_reset;
  logic                    started;

  // The first edge compares against a start-up value, so we skip it. The flag is a checker
  // variable set up by the initial block and is never part of the design.
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  assign closing = s_axis_tvalid && s_axis_tready && s_axis_tuser && s_axis_tlast;

  // Occupancy from the pushes offered and the pops taken
  always_ff @(posedge clk) begin
    was_reset <= !rst_n;
    if (!rst_n) begin
      expected_level <= '0;
    end else begin
      expected_level <= expected_level + PAIR_LEVEL_W'(pair_push) - PAIR_LEVEL_W'(pop);
    end
  end

  a_level_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) level == expected_level);
  a_free_is_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level) + 32'(pair_free) == PAIR_DEPTH);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pair_push && !pop |-> level < PAIR_LEVEL_W'(PAIR_DEPTH));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> level != '0);

  // One result per trailer
  a_result_follows_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) closing |-> ##RESULT_DELAY logical_valid);
  a_result_has_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) logical_valid && !was_reset |-> $past(
      closing, RESULT_DELAY
  ));

  // Ready from one edge into reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) started && was_reset |-> !s_axis_tready && !logical_valid);

endmodule

bind ufd_rdo_logical ufd_rdo_logical_checker u_logical_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .pair_push    (pairs.push),
    .pair_free    (pairs.free),
    .level        (level),
    .pop          (pop),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tuser (s_axis_tuser),
    .logical_valid(logical_valid)
);
