// We keep the X and Z Pauli frames of the running experiment and a two-window buffer of
// finished windows. The head window is sent as one record per committed round, and a last
// window is followed by the nine trailer beats read straight from the frames. A registered
// output stage holds each beat until the sink takes it.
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
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned FRAME_BEATS = 4;
  localparam int unsigned FRAME_BITS = FRAME_BEATS * AXIS_W;
  localparam logic [BEAT_W-1:0] STATUS_BEAT = BEAT_W'(TRAILER_BEATS - 1);

  typedef struct packed {
    round_t                   first_round;
    logic [LAYER_COUNT_W-1:0] rounds;
    flip_row_t                flips_x;
    flip_row_t                flips_z;
    logic                     error;
    logic                     capacity;
    logic                     last;
    exp_flags_t               flags;
  } window_record_t;

  typedef logic [FRAME_BEATS-1:0][AXIS_W-1:0] frame_words_t;

  typedef enum logic {
    PHASE_RECORDS,
    PHASE_TRAILER
  } phase_e;

  frame_t                             frame_x;
  frame_t                             frame_z;
  frame_t                             frame_x_next;
  frame_t                             frame_z_next;
  frame_words_t                       frame_x_words;
  frame_words_t                       frame_z_words;
  logic                               experiment_capacity;

  window_record_t                     buffer              [BUFFER_DEPTH];
  logic                               write_ptr;
  logic                               read_ptr;
  logic           [              1:0] buffer_count;
  window_record_t                     head;
  window_record_t                     incoming;
  logic                               accept;
  logic                               pop;

  phase_e                             phase;
  logic           [LAYER_COUNT_W-1:0] record_index;
  logic           [       BEAT_W-1:0] trailer_beat;
  logic           [       AXIS_W-1:0] next_data;
  logic                               next_last;
  logic                               next_user;
  logic                               load;
  logic                               valid_q;
  logic                               sent_last;

  // Frames
  assign frame_x_next = (handoff.frame_clear ? '0 : frame_x) ^
      ((handoff.frame_valid && handoff.frame_basis == BASIS_X) ? handoff.frame_delta : '0);
  assign frame_z_next = (handoff.frame_clear ? '0 : frame_z) ^
      ((handoff.frame_valid && handoff.frame_basis == BASIS_Z) ? handoff.frame_delta : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_x <= '0;
      frame_z <= '0;
    end else begin
      frame_x <= frame_x_next;
      frame_z <= frame_z_next;
    end
  end

  assign frame_x_words = frame_words_t'(FRAME_BITS'(frame_x));
  assign frame_z_words = frame_words_t'(FRAME_BITS'(frame_z));

  // Window buffer
  assign handoff.ready = (buffer_count != 2'(BUFFER_DEPTH));
  assign accept = handoff.valid && handoff.ready;

  always_comb begin
    incoming.first_round = handoff.first_round;
    incoming.rounds      = handoff.rounds;
    incoming.flips_x     = handoff.flips_x;
    incoming.flips_z     = handoff.flips_z;
    incoming.error       = handoff.abort_x || handoff.abort_z;
    incoming.capacity    = incoming.error || (experiment_capacity && !handoff.frame_clear);
    incoming.last        = handoff.last;
    incoming.flags       = handoff.flags;
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      buffer[write_ptr] <= incoming;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr           <= 1'b0;
      read_ptr            <= 1'b0;
      buffer_count        <= '0;
      experiment_capacity <= 1'b0;
    end else begin
      if (accept) begin
        write_ptr <= !write_ptr;
      end
      if (pop) begin
        read_ptr <= !read_ptr;
      end
      buffer_count <= buffer_count + 2'(accept) - 2'(pop);

      if (accept) begin
        experiment_capacity <= incoming.capacity;
      end else if (handoff.frame_clear) begin
        experiment_capacity <= 1'b0;
      end
    end
  end

  assign head = buffer[read_ptr];

  // Next beat
  always_comb begin
    next_data = '0;
    next_last = 1'b0;
    next_user = 1'b0;
    if (phase == PHASE_RECORDS) begin
      next_data[ROUND_W-1:0] = head.first_round + ROUND_W'(record_index);
      next_data[ROUND_W]     = head.flips_x[record_index];
      next_data[ROUND_W+1]   = head.flips_z[record_index];
      next_data[ROUND_W+2]   = head.error;
    end else begin
      next_user = 1'b1;
      if (trailer_beat < BEAT_W'(FRAME_BEATS)) begin
        next_data = frame_x_words[trailer_beat[1:0]];
      end else if (trailer_beat < STATUS_BEAT) begin
        next_data = frame_z_words[trailer_beat[1:0]];
      end else begin
        next_data[ROUND_W-1:0] = head.first_round + ROUND_W'(head.rounds);
        next_data[ROUND_W]     = head.capacity;
        next_data[ROUND_W+1]   = head.flags.framing;
        next_data[ROUND_W+2]   = head.flags.out_of_sequence;
        next_data[ROUND_W+3]   = head.flags.lost_final;
        next_last              = 1'b1;
      end
    end
  end

  // Beat sequencing
  assign load = (buffer_count != '0) && (!valid_q || m_axis_tready);
  assign pop = load && (phase == PHASE_RECORDS ?
      (record_index == head.rounds - 1'b1) && !head.last : trailer_beat == STATUS_BEAT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase        <= PHASE_RECORDS;
      record_index <= '0;
      trailer_beat <= '0;
    end else if (load) begin
      if (phase == PHASE_RECORDS) begin
        if (record_index == head.rounds - 1'b1) begin
          record_index <= '0;
          if (head.last) begin
            phase        <= PHASE_TRAILER;
            trailer_beat <= '0;
          end
        end else begin
          record_index <= record_index + 1'b1;
        end
      end else if (trailer_beat == STATUS_BEAT) begin
        phase <= PHASE_RECORDS;
      end else begin
        trailer_beat <= trailer_beat + 1'b1;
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
    if (load) begin
      m_axis_tdata <= next_data;
      m_axis_tlast <= next_last;
      m_axis_tuser <= next_user;
    end
  end

  // Gated with rst_n so that TVALID is low from the first reset cycle, before any edge has
  // reset the flop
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
