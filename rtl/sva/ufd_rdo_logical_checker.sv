// Pairing FIFO occupancy, result timing with and without a decoder, and stream ready rules of
// the logical unit
module ufd_rdo_logical_checker
  import ufd_rdo_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    decoder_enable,
    input logic                    pair_push,
    input logic [PAIR_LEVEL_W-1:0] pair_free,
    input logic [PAIR_LEVEL_W-1:0] level,
    input logic                    pop,
    input logic                    s_axis_tvalid,
    input logic                    s_axis_tready,
    input logic                    s_axis_tlast,
    input logic                    s_axis_tuser,
    input logic                    logical_valid,
    input logic                    pairing
);

  // Trailer to result, in cycles
  localparam int unsigned RESULT_DELAY = 2;

  logic                    closing;
  logic [PAIR_LEVEL_W-1:0] expected_level;
  logic                    raw_owed;
  logic                    was_reset;
  logic                    started;
  logic                    reset_seen;

  // The first edge compares against a start-up value, so we skip it, and the ready rule waits
  // for a first reset. Both flags are checker variables set up by the initial block and are
  // never part of the design.
  initial begin
    started    = 1'b0;
    reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Trailers count only while the decoder is enabled, and without it every owed entry is due
  assign closing = decoder_enable && s_axis_tvalid && s_axis_tready && s_axis_tuser && s_axis_tlast;
  assign raw_owed = !decoder_enable && level != '0;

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

  // One result per trailer, or per owed entry without a decoder
  a_result_follows_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) closing |-> ##RESULT_DELAY logical_valid);
  a_raw_result_next :
  assert property (@(posedge clk) disable iff (!rst_n) raw_owed && !logical_valid |=> logical_valid);
  a_results_apart :
  assert property (@(posedge clk) disable iff (!rst_n) logical_valid |=> !logical_valid);
  a_result_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) logical_valid && !was_reset |-> $past(
      closing, RESULT_DELAY
  ) || $past(
      raw_owed
  ));
  a_pairing_from_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) pairing && !was_reset |-> $past(
      closing, RESULT_DELAY
  ));

  // Ready from one edge into reset, and high from the next edge out of it
  a_ready_low_in_reset :
  assert property (@(posedge clk) started && was_reset |-> !s_axis_tready && !logical_valid);
  a_ready_high_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen && !was_reset |-> s_axis_tready);

endmodule

bind ufd_rdo_logical ufd_rdo_logical_checker u_logical_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .decoder_enable(decoder_enable),
    .pair_push     (pairs.push),
    .pair_free     (pairs.free),
    .level         (level),
    .pop           (pop),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tlast  (s_axis_tlast),
    .s_axis_tuser  (s_axis_tuser),
    .logical_valid (logical_valid),
    .pairing       (events.pairing)
);
