// Ingest collects four beats per round, checks their framing against TLAST and applies the
// experiment rules before a round goes to the window store. A finished round, or the marks of
// a dropped one, waits as an event, and the experiment logic turns it into at most two store
// writes (a made-up final round ahead of the real one). A write leaves straight from the
// collection registers, with detection events formed against the raw outcomes of the last
// stored round of the same experiment.
module ufd_ingest
  import ufd_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic               [AXIS_W-1:0] s_axis_tdata,
    input  logic                            s_axis_tvalid,
    output logic                            s_axis_tready,
    input  logic                            s_axis_tlast,
    input  logic               [       1:0] s_axis_tuser,
           ufd_round_if.source              round_out,
    output logic                            experiment_open,
    output logic                            framing_event,
    output logic                            sequence_event,
    output logic                            overflow_event,
    output logic                            round_event
);

  localparam int unsigned LOW_W = AXIS_W;
  localparam int unsigned HIGH_W = DETECTORS - LOW_W;

  typedef enum logic [1:0] {
    BEAT_X_LOW  = 2'd0,
    BEAT_X_HIGH = 2'd1,
    BEAT_Z_LOW  = 2'd2,
    BEAT_Z_HIGH = 2'd3
  } beat_e;

  typedef enum logic {
    FRAME_COLLECT,
    FRAME_DISCARD
  } frame_state_e;

  typedef enum logic {
    EVENT_ROUND,
    EVENT_DROP
  } event_kind_e;

  typedef enum logic {
    EXP_CLOSED,
    EXP_OPEN
  } exp_state_e;

  typedef enum logic [2:0] {
    ACTION_SKIP,
    ACTION_PREEMPT,
    ACTION_STORE,
    ACTION_FINISH,
    ACTION_OPEN
  } action_e;

  // TUSER bit 1 is the final mark, bit 0 the first mark
  typedef struct packed {
    logic final_mark;
    logic first_mark;
  } marks_t;

  // Beat collection
  frame_state_e              frame_state;
  beat_e                     beat;
  marks_t                    marks_seen;
  logic         [ LOW_W-1:0] x_low;
  logic         [HIGH_W-1:0] x_high;
  logic         [ LOW_W-1:0] z_low;
  logic         [HIGH_W-1:0] z_high;

  // Event stage
  logic                      event_valid;
  event_kind_e               event_kind;
  marks_t                    event_marks;

  // Experiment state
  exp_state_e                exp_state;
  logic                      exp_empty;
  exp_flags_t                exp_flags;
  round_t                    last_round;
  det_row_t                  previous_x;
  det_row_t                  previous_z;

  logic                      beat_accept;
  marks_t                    beat_marks;
  logic                      event_create;
  event_kind_e               create_kind;
  logic                      framing_error;

  action_e                   action;
  logic                      ctx_empty;
  round_t                    ctx_round;
  exp_flags_t                ctx_flags;
  exp_flags_t                write_flags;
  logic                      write_needed;
  logic                      action_fires;
  logic                      event_consume;
  logic                      write_fires;
  logic                      store_round;
  logic                      relative;
  det_row_t                  outcome_x;
  det_row_t                  outcome_z;

  // Input handshake
  // TREADY looks only at the event stage and the store, never at TVALID. The top registers
  // reset, so the gate here is a flop and TREADY is low from the first edge of reset.
  assign s_axis_tready = rst_n && (!event_valid || event_consume);
  assign beat_accept   = s_axis_tvalid && s_axis_tready;
  assign beat_marks    = marks_seen | marks_t'(s_axis_tuser);

  // Beat classification
  always_comb begin
    event_create  = 1'b0;
    create_kind   = EVENT_DROP;
    framing_error = 1'b0;
    if (beat_accept) begin
      if (frame_state == FRAME_DISCARD) begin
        event_create = s_axis_tlast;
      end else if (beat == BEAT_Z_HIGH) begin
        event_create  = 1'b1;
        create_kind   = s_axis_tlast ? EVENT_ROUND : EVENT_DROP;
        framing_error = !s_axis_tlast;
      end else begin
        event_create  = s_axis_tlast;
        framing_error = s_axis_tlast;
      end
    end
  end

  // Input events
  // The overflow and framing events are registered, so the paths from the stream inputs end
  // here rather than in the 32-bit counters of the register block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_event <= 1'b0;
      framing_event  <= 1'b0;
    end else begin
      overflow_event <= s_axis_tvalid && !s_axis_tready && !round_out.ready;
      framing_event  <= framing_error;
    end
  end

  // Beat counter and resynchronization
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_state <= FRAME_COLLECT;
      beat        <= BEAT_X_LOW;
      marks_seen  <= '0;
    end else if (beat_accept) begin
      marks_seen <= event_create ? '0 : beat_marks;
      if (frame_state == FRAME_DISCARD) begin
        if (s_axis_tlast) begin
          frame_state <= FRAME_COLLECT;
        end
      end else if (beat == BEAT_Z_HIGH || s_axis_tlast) begin
        beat <= BEAT_X_LOW;
        if (!s_axis_tlast) begin
          frame_state <= FRAME_DISCARD;
        end
      end else begin
        beat <= beat_e'(2'(beat) + 2'd1);
      end
    end
  end

  // Outcome collection
  always_ff @(posedge clk) begin
    if (beat_accept && frame_state == FRAME_COLLECT) begin
      unique case (beat)
        BEAT_X_LOW:  x_low <= s_axis_tdata;
        BEAT_X_HIGH: x_high <= s_axis_tdata[HIGH_W-1:0];
        BEAT_Z_LOW:  z_low <= s_axis_tdata;
        BEAT_Z_HIGH: z_high <= s_axis_tdata[HIGH_W-1:0];
      endcase
    end
  end

  assign outcome_x = {x_high, x_low};
  assign outcome_z = {z_high, z_low};

  // Event register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
    end else if (event_create) begin
      event_valid <= 1'b1;
    end else if (event_consume) begin
      event_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (event_create) begin
      event_kind  <= create_kind;
      event_marks <= beat_marks;
    end
  end

  // Experiment decision
  // A first mark inside an open experiment takes two passes over the same event: the first
  // pass writes the made-up final round and closes the experiment, the second pass then sees
  // no experiment open and handles the event as a fresh start.
  always_comb begin
    action = ACTION_SKIP;
    if (exp_state == EXP_OPEN && event_marks.first_mark) begin
      action = ACTION_PREEMPT;
    end else if (event_kind == EVENT_ROUND) begin
      if (exp_state == EXP_OPEN || event_marks.first_mark) begin
        action = ACTION_STORE;
      end
    end else if (event_marks.final_mark && (exp_state == EXP_OPEN || event_marks.first_mark)) begin
      action = ACTION_FINISH;
    end else if (event_marks.first_mark) begin
      action = ACTION_OPEN;
    end
  end

  // Context of the write: the open experiment, or the one this event opens. A dropped event
  // marks either of them as framing-damaged.
  always_comb begin
    if (exp_state == EXP_OPEN) begin
      ctx_empty = exp_empty;
      ctx_round = exp_empty ? '0 : last_round + 1'b1;
      ctx_flags = exp_flags;
    end else begin
      ctx_empty = 1'b1;
      ctx_round = '0;
      ctx_flags = '0;
    end
    if (event_kind == EVENT_DROP) begin
      ctx_flags.framing = 1'b1;
    end
  end

  always_comb begin
    write_flags = ctx_flags;
    if (action == ACTION_PREEMPT || action == ACTION_FINISH) begin
      write_flags.lost_final = 1'b1;
    end
    if (action == ACTION_PREEMPT && event_kind == EVENT_ROUND) begin
      write_flags.out_of_sequence = 1'b1;
    end
  end

  assign write_needed = action == ACTION_PREEMPT || action == ACTION_STORE ||
      action == ACTION_FINISH;
  assign action_fires = event_valid && (round_out.ready || !write_needed);
  assign event_consume = action_fires && action != ACTION_PREEMPT;
  assign write_fires = action_fires && write_needed;

  assign sequence_event = action_fires && event_kind == EVENT_ROUND &&
      (action == ACTION_PREEMPT || action == ACTION_SKIP);

  // Experiment registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_state <= EXP_CLOSED;
      exp_empty <= 1'b1;
      exp_flags <= '0;
    end else if (action_fires) begin
      exp_flags <= ctx_flags;
      unique case (action)
        ACTION_PREEMPT, ACTION_FINISH: begin
          exp_state <= EXP_CLOSED;
        end
        ACTION_STORE: begin
          exp_state <= event_marks.final_mark ? EXP_CLOSED : EXP_OPEN;
          exp_empty <= 1'b0;
        end
        ACTION_OPEN: begin
          exp_state <= EXP_OPEN;
          exp_empty <= 1'b1;
        end
        ACTION_SKIP: begin
        end
      endcase
    end
  end

  // Store write
  // The collection registers stay put while a write waits, because TREADY is low until the
  // event is consumed. A made-up final round has all-zero events, and the first round of an
  // experiment goes out as it came, since S(-1) = 0.
  assign store_round = action == ACTION_STORE;
  assign relative = !ctx_empty;

  assign round_out.valid = event_valid && write_needed;
  assign round_out.row_x = store_round ? outcome_x ^ (relative ? previous_x : '0) : '0;
  assign round_out.row_z = store_round ? outcome_z ^ (relative ? previous_z : '0) : '0;
  assign round_out.round = ctx_round;
  assign round_out.first = ctx_empty;
  assign round_out.last = !store_round || event_marks.final_mark;
  assign round_out.flags = write_flags;

  always_ff @(posedge clk) begin
    if (write_fires) begin
      last_round <= ctx_round;
    end
    if (write_fires && store_round) begin
      previous_x <= outcome_x;
      previous_z <= outcome_z;
    end
  end

  assign round_event     = write_fires;
  assign experiment_open = exp_state == EXP_OPEN;

endmodule
