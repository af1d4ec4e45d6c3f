// The receiver frames the results stream into readouts and packs two beats into each entry of
// the crossing FIFO. A beat is classified against the framing state as it is accepted and gives
// up to two entries (the end of the readout it interrupts, then its own), which wait in a
// three-entry queue in front of the FIFO. TREADY is a flop, so it is set only when the queue can
// take whatever the next beat could produce without counting on a write in that cycle.
module ufd_rdo_rx
  import ufd_rdo_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                   [RX_DATA_W-1:0] s_axis_tdata,
    input  logic                                   s_axis_tvalid,
    output logic                                   s_axis_tready,
    input  logic                                   s_axis_tlast,
    input  logic                   [RX_USER_W-1:0] s_axis_tuser,
    input  logic                                   flushing,
           ufd_rdo_entry_if.source                 entries
);

  localparam int unsigned QUEUE_DEPTH = 3;
  localparam logic [BEAT_W-1:0] MEASURE_LAST = BEAT_W'(MEASURE_BEATS - 1);
  localparam logic [BEAT_W-1:0] DATA_LAST = BEAT_W'(DATA_BEATS - 1);

  typedef result_t [RESULTS_PER_BEAT-1:0] beat_data_t;
  typedef result_t [LANES-1:0] lane_data_t;

  // Framing state
  logic                         in_readout;
  logic                         stray_armed;
  logic                         half_valid;
  beat_data_t                   half_data;
  logic       [     BEAT_W-1:0] beat_index;
  logic                         at_last;
  kind_e                        readout_kind;
  logic                         readout_first;

  // Entry queue, slot 0 faces the FIFO
  logic       [QUEUE_DEPTH-1:0] slot_valid;
  entry_t     [QUEUE_DEPTH-1:0] slot_entry;
  logic                         ready_q;

  // Beat classification
  beat_data_t                   beat_data;
  logic                         beat_fire;
  logic                         beat_start;
  kind_e                        beat_kind;
  logic                         beat_first;
  logic                         opens;
  logic                         interrupts;
  logic                         continues;
  logic                         stray_beat;
  logic                         ends;
  logic                         ends_well;
  logic                         pairs;
  logic                         holds;
  logic                         one_result;
  logic       [     BEAT_W-1:0] next_index;
  kind_e                        next_kind;
  logic                         next_in_readout;

  // Entries of this beat
  logic                         push_close;
  logic                         push_beat;
  entry_t                       close_entry;
  entry_t                       beat_entry;
  group_t                       beat_group;

  // Queue update
  logic                         pop;
  logic       [QUEUE_DEPTH-1:0] kept_valid;
  entry_t     [QUEUE_DEPTH-1:0] kept_entry;
  logic       [QUEUE_DEPTH-1:0] first_free;
  logic       [QUEUE_DEPTH-1:0] second_free;
  logic       [QUEUE_DEPTH-1:0] slot_valid_next;
  entry_t     [QUEUE_DEPTH-1:0] slot_entry_next;

  // Input handshake
  assign s_axis_tready = ready_q && !flushing;
  assign beat_fire     = s_axis_tvalid && s_axis_tready;
  assign beat_data     = beat_data_t'(s_axis_tdata);
  assign beat_start    = s_axis_tuser[RX_USER_START];
  assign beat_kind     = kind_e'(s_axis_tuser[RX_USER_KIND]);
  assign beat_first    = s_axis_tuser[RX_USER_FIRST];

  // Beat classification
  // A start beat inside a readout both closes the old readout and opens a new one. The beat
  // index of a continuing beat is beat_index, and at_last tells whether it is the last one the
  // kind allows, so no comparison sits behind the inputs.
  assign opens         = beat_fire && beat_start;
  assign interrupts    = opens && in_readout;
  assign continues     = beat_fire && !beat_start && in_readout;
  assign stray_beat    = beat_fire && !beat_start && !in_readout && stray_armed;
  assign ends          = (opens && s_axis_tlast) || (continues && (s_axis_tlast || at_last));
  assign ends_well     = continues && s_axis_tlast && at_last;
  assign pairs         = continues && half_valid;
  assign holds         = (opens && !s_axis_tlast) || (continues && !half_valid && !ends);
  assign one_result    = continues && at_last && !half_valid;

  assign push_close    = interrupts || stray_beat;
  assign push_beat     = pairs || ends;

  // Closing entry of an interrupted readout, or the marker of a stray run
  always_comb begin
    close_entry = '0;
    if (stray_beat) begin
      close_entry.stray = 1'b1;
    end else begin
      close_entry.group   = beat_index[BEAT_W-1:1];
      close_entry.kind    = readout_kind;
      close_entry.first   = readout_first;
      close_entry.start   = beat_index[BEAT_W-1:1] == '0;
      close_entry.finish  = 1'b1;
      close_entry.damaged = 1'b1;
      if (half_valid) begin
        close_entry.results[1:0] = half_data;
        close_entry.count        = COUNT_W'(RESULTS_PER_BEAT);
      end
    end
  end

  // Entry completed by this beat, as a pair or alone
  assign beat_group = opens ? '0 : beat_index[BEAT_W-1:1];

  always_comb begin
    beat_entry         = '0;
    beat_entry.group   = beat_group;
    beat_entry.kind    = opens ? beat_kind : readout_kind;
    beat_entry.first   = opens ? beat_first : readout_first;
    beat_entry.start   = beat_group == '0;
    beat_entry.finish  = ends;
    beat_entry.damaged = ends && !ends_well;
    if (pairs) begin
      beat_entry.results = lane_data_t'({beat_data, half_data});
      beat_entry.count   = COUNT_W'(LANES);
    end else if (one_result) begin
      beat_entry.results[0] = beat_data[0];
      beat_entry.count      = COUNT_W'(1);
    end else begin
      beat_entry.results[1:0] = beat_data;
      beat_entry.count        = COUNT_W'(RESULTS_PER_BEAT);
    end
  end

  // Framing registers
  assign next_index = opens ? BEAT_W'(1) : beat_index + 1'b1;
  assign next_kind = opens ? beat_kind : readout_kind;
  assign next_in_readout = beat_fire ? holds || (continues && !ends) : in_readout;

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      in_readout  <= 1'b0;
      stray_armed <= 1'b0;
      half_valid  <= 1'b0;
    end else begin
      in_readout <= next_in_readout;
      if (ends_well) begin
        stray_armed <= 1'b1;
      end else if (beat_fire && !in_readout) begin
        stray_armed <= 1'b0;
      end
      if (beat_fire) begin
        half_valid <= holds;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (holds) begin
      half_data <= beat_data;
    end
    if (opens || continues) begin
      beat_index <= next_index;
      at_last    <= next_index == (next_kind == KIND_DATA ? DATA_LAST : MEASURE_LAST);
    end
    if (opens) begin
      readout_kind  <= beat_kind;
      readout_first <= beat_first;
    end
  end

  // Entry queue
  // Entries left after the pop move down, and new entries land above them in order. The close
  // entry goes ahead of the beat's own entry.
  assign entries.valid = slot_valid[0] && !flushing;
  assign entries.entry = slot_entry[0];
  assign pop = entries.valid && entries.ready;

  always_comb begin
    kept_valid = pop ? slot_valid >> 1 : slot_valid;
    for (int unsigned slot = 0; slot + 1 < QUEUE_DEPTH; slot++) begin
      kept_entry[slot] = pop ? slot_entry[slot+1] : slot_entry[slot];
    end
    kept_entry[QUEUE_DEPTH-1] = slot_entry[QUEUE_DEPTH-1];
  end

  assign first_free  = ~kept_valid & {kept_valid[QUEUE_DEPTH-2:0], 1'b1};
  assign second_free = {first_free[QUEUE_DEPTH-2:0], 1'b0};

  always_comb begin
    slot_valid_next = kept_valid;
    slot_entry_next = kept_entry;
    for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (first_free[slot]) begin
        slot_valid_next[slot] = push_close || push_beat;
        slot_entry_next[slot] = push_close ? close_entry : beat_entry;
      end else if (second_free[slot]) begin
        slot_valid_next[slot] = push_close && push_beat;
        slot_entry_next[slot] = beat_entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      slot_valid <= '0;
    end else begin
      slot_valid <= slot_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    slot_entry <= slot_entry_next;
  end

  // Registered ready
  // A beat inside a readout can add two entries (a start beat with TLAST closes the old readout
  // and writes itself), and any other beat at most one. Ready is set for the next cycle only if
  // that much room remains when the FIFO takes nothing. The queue is thermometer coded, so room
  // for two is a free second-to-last slot.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (flushing) begin
      ready_q <= 1'b1;
    end else if (next_in_readout) begin
      ready_q <= !slot_valid_next[QUEUE_DEPTH-2];
    end else begin
      ready_q <= !slot_valid_next[QUEUE_DEPTH-1];
    end
  end

endmodule
