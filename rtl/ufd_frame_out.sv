// We keep the X and Z Pauli frames of the running experiment and a two-window buffer of
// finished windows. The head window is sent as one record per committed round, and a last
// window is followed by the nine trailer beats read straight from the frames. An output stage
// holds each beat until the sink takes it.
module ufd_frame_out
  import ufd_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
           ufd_handoff_if.output_unit              handoff,
    output logic                      [AXIS_W-1:0] m_axis_tdata,
    output logic                                   m_axis_tvalid,
    input  logic                                   m_axis_tready,
    output logic                                   m_axis_tlast,
    output logic                                   m_axis_tuser
);

  localparam int unsigned BUFFER_DEPTH = 2;
  localparam int unsigned FRAME_BEATS = 4;
  localparam int unsigned FRAME_BITS = FRAME_BEATS * AXIS_W;
  localparam int unsigned STATUS_W = ROUND_W + 4;
  localparam logic [LAYER_COUNT_W-1:0] COMMIT_ROUNDS = LAYER_COUNT_W'(COMMIT_LAYERS);

  typedef logic [COMMIT_LAYERS-1:0] commit_flips_t;

  typedef struct packed {
    commit_flips_t flips_x;
    commit_flips_t flips_z;
    logic          error;
  } window_record_t;

  typedef logic [FRAME_BEATS-1:0][AXIS_W-1:0] frame_words_t;

  typedef enum logic {
    PHASE_RECORDS,
    PHASE_TRAILER
  } phase_e;

  frame_t                             frame_x;
  frame_t                             frame_z;
  frame_words_t                       frame_x_words;
  frame_words_t                       frame_z_words;
  logic                               experiment_capacity;
  logic                               window_capacity;

  window_record_t                     buffer              [BUFFER_DEPTH];
  logic                               write_ptr;
  logic                               read_ptr;
  logic                               buffer_full;
  logic           [              1:0] buffer_count;
  logic                               head_last;
  window_record_t                     head;
  window_record_t                     incoming;
  flip_row_t                          head_flips_x;
  flip_row_t                          head_flips_z;
  logic           [LAYER_COUNT_W-1:0] head_rounds;
  logic                               head_done;
  logic                               accept;
  logic                               pop;

  phase_e                             phase;
  logic           [LAYER_COUNT_W-1:0] record_index;
  logic                               round_restart;
  round_t                             next_round;
  logic                               data_load;
  logic           [       AXIS_W-1:0] frame_word;
  logic           [TRAILER_BEATS-1:0] trailer_step;
  logic           [     STATUS_W-1:0] next_data;
  logic           [     STATUS_W-1:0] out_data;
  logic           [TRAILER_BEATS-1:0] present_step;
  logic                               next_last;
  logic                               next_user;
  logic                               load;
  logic                               valid_q;
  logic                               sent_last;
  logic                               unused_first_round;

  // Record numbers count on from the previous record and restart after each trailer, because
  // each window of an experiment starts where the previous one ended
  assign unused_first_round = ^handoff.first_round;

  // Frames
  always_ff @(posedge clk) begin
    if (!rst_n || handoff.frame_clear) begin
      frame_x <= '0;
      frame_z <= '0;
    end else if (handoff.frame_valid) begin
      if (handoff.frame_basis == BASIS_X) begin
        frame_x <= frame_x ^ handoff.frame_delta;
      end else begin
        frame_z <= frame_z ^ handoff.frame_delta;
      end
    end
  end

  assign frame_x_words = frame_words_t'(FRAME_BITS'(frame_x));
  assign frame_z_words = frame_words_t'(FRAME_BITS'(frame_z));

  // Window buffer
  // Two pointers and a full flag, with the count formed for the checkers
  assign buffer_count = {buffer_full, write_ptr ^ read_ptr};
  assign handoff.ready = !buffer_full;
  assign accept = handoff.valid && handoff.ready;

  always_comb begin
    incoming.flips_x = handoff.flips_x[COMMIT_LAYERS-1:0];
    incoming.flips_z = handoff.flips_z[COMMIT_LAYERS-1:0];
    incoming.error   = handoff.abort_x || handoff.abort_z;
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      buffer[write_ptr] <= incoming;
    end
  end

  assign window_capacity = incoming.error || (experiment_capacity && !handoff.frame_clear);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr           <= 1'b0;
      read_ptr            <= 1'b0;
      buffer_full         <= 1'b0;
      experiment_capacity <= 1'b0;
    end else begin
      if (accept) begin
        write_ptr <= !write_ptr;
      end
      if (pop) begin
        read_ptr <= !read_ptr;
      end
      if (pop) begin
        buffer_full <= 1'b0;
      end else if (accept && (write_ptr != read_ptr)) begin
        buffer_full <= 1'b1;
      end

      if (accept) begin
        experiment_capacity <= window_capacity;
      end else if (handoff.frame_clear) begin
        experiment_capacity <= 1'b0;
      end
    end
  end

  // Head window
  // An entry holds the flips of 11 rounds. Records past those belong to a last window and read
  // the commit unit's flips, which stay put until the trailer has left. No window follows a last
  // one until then, so a last window is the head when it is alone in the buffer, and its length
  // and flags are read from the hand-off port, where the scheduler holds them meanwhile.
  assign head = buffer[read_ptr];
  assign head_last = handoff.trailer_busy && (buffer_count == 2'd1);

  always_comb begin
    head_flips_x = handoff.flips_x;
    head_flips_z = handoff.flips_z;
    head_flips_x[COMMIT_LAYERS-1:0] = head.flips_x;
    head_flips_z[COMMIT_LAYERS-1:0] = head.flips_z;
  end

  assign head_rounds = head_last ? handoff.rounds : COMMIT_ROUNDS;
  assign head_done   = (record_index == head_rounds - 1'b1);

  // Next beat
  always_comb begin
    next_data = '0;
    next_last = 1'b0;
    next_user = (phase == PHASE_TRAILER);
    if (phase == PHASE_RECORDS) begin
      next_data[ROUND_W-1:0] = next_round;
      next_data[ROUND_W]     = head_flips_x[record_index];
      next_data[ROUND_W+1]   = head_flips_z[record_index];
      next_data[ROUND_W+2]   = head.error;
    end else if (trailer_step[TRAILER_BEATS-1]) begin
      next_data[ROUND_W-1:0] = next_round;
      next_data[ROUND_W]     = experiment_capacity;
      next_data[ROUND_W+1]   = handoff.flags.framing;
      next_data[ROUND_W+2]   = handoff.flags.out_of_sequence;
      next_data[ROUND_W+3]   = handoff.flags.lost_final;
      next_last              = 1'b1;
    end
  end

  // Beat sequencing
  // The step register holds the trailer beat in the output register, so the next beat is the
  // first one when a record is there and the following one otherwise
  assign trailer_step = (present_step == '0) ? TRAILER_BEATS'(1) : present_step << 1;

  assign load = (buffer_count != '0) && (!valid_q || m_axis_tready);
  assign pop = load && (phase == PHASE_RECORDS ?
      head_done && !head_last : trailer_step[TRAILER_BEATS-1]);

  // The output register keeps the last record's number through the frame beats, so the next
  // record or the status beat counts on from it
  assign next_round = round_restart ? '0 : out_data[ROUND_W-1:0] + 1'b1;
  assign data_load = load && (phase == PHASE_RECORDS || trailer_step[TRAILER_BEATS-1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase         <= PHASE_RECORDS;
      record_index  <= '0;
      round_restart <= 1'b1;
      present_step  <= '0;
    end else if (load) begin
      present_step <= (phase == PHASE_TRAILER) ? trailer_step : '0;
      if (phase == PHASE_RECORDS) begin
        round_restart <= 1'b0;
        if (head_done) begin
          record_index <= '0;
          if (head_last) begin
            phase <= PHASE_TRAILER;
          end
        end else begin
          record_index <= record_index + 1'b1;
        end
      end else if (trailer_step[TRAILER_BEATS-1]) begin
        phase         <= PHASE_RECORDS;
        round_restart <= 1'b1;
      end
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (load) begin
      valid_q <= 1'b1;
    end else if (m_axis_tready) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (data_load) begin
      out_data <= next_data;
    end
    if (load) begin
      m_axis_tlast <= next_last;
      m_axis_tuser <= next_user;
    end
  end

  // Frame words bypass the output register and are selected by the beat it holds, which is
  // safe because the frames stay put while a trailer is pending
  always_comb begin
    frame_word = '0;
    for (int unsigned word = 0; word < FRAME_BEATS; word++) begin
      if (present_step[word]) begin
        frame_word = frame_word | frame_x_words[word];
      end
      if (present_step[word+FRAME_BEATS]) begin
        frame_word = frame_word | frame_z_words[word];
      end
    end
  end

  assign m_axis_tdata = (present_step[2*FRAME_BEATS-1:0] != '0) ? frame_word : AXIS_W'(out_data);

  // Gated with reset so that TVALID is low from the edge that starts reset, before the next
  // edge has reset the flop
  assign m_axis_tvalid = valid_q && rst_n;

  // Trailer in flight
  assign sent_last = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handoff.trailer_busy <= 1'b0;
    end else if (accept && handoff.last) begin
      handoff.trailer_busy <= 1'b1;
    end else if (sent_last) begin
      handoff.trailer_busy <= 1'b0;
    end
  end

endmodule
