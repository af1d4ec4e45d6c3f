// Output stream: AXI4-Stream source rules, records in round order, trailer after the last
module ufd_frame_out_stream_checker
  import ufd_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       handoff_valid,
    input logic                       handoff_ready,
    input round_t                     first_round,
    input logic   [LAYER_COUNT_W-1:0] rounds,
    input logic                       last,
    input logic   [       AXIS_W-1:0] tdata,
    input logic                       tvalid,
    input logic                       tready,
    input logic                       tlast,
    input logic                       tuser
);

  localparam int unsigned BUFFER_DEPTH = 2;

  typedef struct packed {
    round_t                   first_round;
    logic [LAYER_COUNT_W-1:0] rounds;
    logic                     last;
  } window_t;

  window_t     windows        [$];
  window_t     current;
  int unsigned window_count;
  logic        beat;
  logic        in_trailer;
  int unsigned record_sent;
  int unsigned trailer_sent;
  logic        window_done;
  round_t      expected_round;

  assign beat = tvalid && tready;

  always_comb begin
    window_count = unsigned'(windows.size());
    current = (windows.size() != 0) ? windows[0] : '0;
    window_done = beat && (in_trailer ? (trailer_sent == TRAILER_BEATS - 1)
        : ((record_sent + 1 == 32'(current.rounds)) && !current.last));
    expected_round = in_trailer ? current.first_round + ROUND_W'(current.rounds)
                                : current.first_round + ROUND_W'(record_sent);
  end

  // Reference queue of accepted windows and the position in the head window
  always @(posedge clk) begin
    if (!rst_n) begin
      windows.delete();
      in_trailer   <= 1'b0;
      record_sent  <= 0;
      trailer_sent <= 0;
    end else begin
      if (beat) begin
        if (in_trailer) begin
          trailer_sent <= trailer_sent + 1;
          if (window_done) in_trailer <= 1'b0;
        end else if (record_sent + 1 == 32'(current.rounds)) begin
          record_sent  <= 0;
          trailer_sent <= 0;
          in_trailer   <= current.last;
        end else begin
          record_sent <= record_sent + 1;
        end
      end
      if (window_done && (windows.size() != 0)) void'(windows.pop_front());
      if (handoff_valid && handoff_ready) begin
        windows.push_back('{first_round: first_round, rounds: rounds, last: last});
      end
    end
  end

  property p_valid_low_in_reset;
    @(posedge clk) !rst_n |-> !tvalid;
  endproperty

  property p_payload_held;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
        tdata
    ) && $stable(
        tlast
    ) && $stable(
        tuser
    );
  endproperty

  property p_buffer_bound;
    @(posedge clk) disable iff (!rst_n)
      window_count <= BUFFER_DEPTH + 1 && (handoff_ready || window_count >= BUFFER_DEPTH);
  endproperty

  property p_beat_has_window;
    @(posedge clk) disable iff (!rst_n) tvalid |-> window_count != 0;
  endproperty

  property p_records_in_order;
    @(posedge clk) disable iff (!rst_n)
      tvalid && !in_trailer |-> !tuser && !tlast && tdata[ROUND_W-1:0] == expected_round;
  endproperty

  property p_trailer_shape;
    @(posedge clk) disable iff (!rst_n)
      tvalid && in_trailer |-> tuser && tlast == (trailer_sent == TRAILER_BEATS - 1);
  endproperty

  property p_trailer_status;
    @(posedge clk) disable iff (!rst_n)
      tvalid && in_trailer && tlast |-> tdata[ROUND_W-1:0] == expected_round;
  endproperty

  a_valid_low_in_reset :
  assert property (p_valid_low_in_reset)
  else $error("TEST FAILED: tvalid high in reset");

  a_payload_held :
  assert property (p_payload_held)
  else $error("TEST FAILED: stream beat changed while stalled");

  a_buffer_bound :
  assert property (p_buffer_bound)
  else $error("TEST FAILED: window buffer bound");

  a_beat_has_window :
  assert property (p_beat_has_window)
  else $error("TEST FAILED: stream beat without a window");

  a_records_in_order :
  assert property (p_records_in_order)
  else $error("TEST FAILED: record out of round order");

  a_trailer_shape :
  assert property (p_trailer_shape)
  else $error("TEST FAILED: trailer beats");

  a_trailer_status :
  assert property (p_trailer_status)
  else $error("TEST FAILED: trailer status round");

endmodule

bind ufd_frame_out ufd_frame_out_stream_checker u_frame_out_stream_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .handoff_valid(handoff.valid),
    .handoff_ready(handoff.ready),
    .first_round  (handoff.first_round),
    .rounds       (handoff.rounds),
    .last         (handoff.last),
    .tdata        (m_axis_tdata),
    .tvalid       (m_axis_tvalid),
    .tready       (m_axis_tready),
    .tlast        (m_axis_tlast),
    .tuser        (m_axis_tuser)
);
