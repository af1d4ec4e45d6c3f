// Round assembler rules: one round per admitted readout in order, sent or dropped without a
// decoder, output stream framing, admission against the buffer and the pairing FIFO
module ufd_rdo_round_checker
  import ufd_rdo_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     decoder_enable,
    input logic                     state_valid,
    input kind_e                    state_kind,
    input logic                     state_first,
    input logic                     state_start,
    input logic                     state_finish,
    input logic                     state_stray,
    input logic                     state_cut,
    input logic                     admit_request,
    input kind_e                    admit_kind,
    input logic                     admit_first,
    input logic                     admit_grant,
    input logic                     admit_take,
    input logic                     pair_push,
    input logic  [PAIR_LEVEL_W-1:0] pair_free,
    input logic  [      AXIS_W-1:0] m_axis_tdata,
    input logic                     m_axis_tvalid,
    input logic                     m_axis_tready,
    input logic                     m_axis_tlast,
    input logic  [ROUND_USER_W-1:0] m_axis_tuser,
    input logic  [             1:0] rounds_buffered,
    input logic                     receiving,
    input logic                     framing,
    input logic                     sequence_error,
    input logic                     build_valid,
    input logic                     round_drop,
    input logic                     preempt_push,
    input logic                     final_push
);

  localparam int unsigned SHADOW_DEPTH = 4;
  localparam int unsigned SHADOW_PTR_W = 2;
  localparam int unsigned TALLY_W = 3;
  localparam int unsigned PAD_BITS = AXIS_W - (STABILIZERS - AXIS_W);

  typedef logic [TALLY_W-1:0] tally_t;

  logic                      readout_beat;
  logic                      start_beat;
  logic                      readout_ends;
  logic                      beat_fire;
  logic                      round_fire;
  logic                      round_gone;

  // Shadow of the readouts and rounds
  logic                      shadow_receiving;
  logic                      shadow_open;
  tally_t                    unstarted;
  tally_t                    outstanding;
  tally_t                    finished;
  logic   [ROUND_USER_W-1:0] expected_marks   [SHADOW_DEPTH];
  logic   [SHADOW_PTR_W-1:0] shadow_head;
  logic   [SHADOW_PTR_W-1:0] shadow_tail;
  tally_t                    shadow_count;
  logic   [ROUND_USER_W-1:0] kept_marks       [SHADOW_DEPTH];
  logic   [SHADOW_PTR_W-1:0] kept_head;
  logic   [SHADOW_PTR_W-1:0] kept_tail;
  tally_t                    kept_count;
  logic   [             1:0] beat;
  logic   [             1:0] buffered_left;
  logic   [ROUND_USER_W-1:0] start_marks;

  assign readout_beat = state_valid && !state_stray && !state_cut;
  assign start_beat = readout_beat && state_start;
  assign readout_ends = (readout_beat && state_finish && (state_start || shadow_receiving))
      || (state_valid && state_cut && shadow_receiving);
  assign beat_fire = m_axis_tvalid && m_axis_tready;
  assign round_fire = beat_fire && m_axis_tlast;
  assign round_gone = round_fire || round_drop;
  assign start_marks = {state_kind == KIND_DATA, state_first || !shadow_open};

  ufd_handshake_checker #(
      .WIDTH(AXIS_W + 1 + ROUND_USER_W)
  ) u_round_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axis_tvalid),
      .ready  (m_axis_tready),
      .payload({m_axis_tdata, m_axis_tlast, m_axis_tuser})
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_receiving <= 1'b0;
      shadow_open      <= 1'b0;
    end else if (start_beat) begin
      shadow_receiving <= !state_finish;
      shadow_open      <= state_kind == KIND_MEASURE;
    end else if (readout_ends) begin
      shadow_receiving <= 1'b0;
    end
  end

  // Admitted readouts not yet started, admitted readouts whose round is not yet sent, and
  // finished readouts whose round is not yet sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unstarted   <= '0;
      outstanding <= '0;
      finished    <= '0;
    end else begin
      unstarted   <= unstarted + tally_t'(admit_take) - tally_t'(start_beat);
      outstanding <= outstanding + tally_t'(admit_take) - tally_t'(round_gone);
      finished    <= finished + tally_t'(readout_ends) - tally_t'(round_gone);
    end
  end

  // Marks expected of each started readout's round, in order. Rounds are built in start order,
  // and the ones kept for the output move to a second queue in the order they are sent.
  always_ff @(posedge clk) begin
    if (start_beat) begin
      expected_marks[shadow_tail] <= start_marks;
    end
    if (build_valid && !round_drop) begin
      kept_marks[kept_tail] <= expected_marks[shadow_head];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_head  <= '0;
      shadow_tail  <= '0;
      shadow_count <= '0;
      kept_head    <= '0;
      kept_tail    <= '0;
      kept_count   <= '0;
      beat         <= '0;
    end else begin
      if (start_beat) begin
        shadow_tail <= shadow_tail + 1'b1;
      end
      if (build_valid) begin
        shadow_head <= shadow_head + 1'b1;
      end
      shadow_count <= shadow_count + tally_t'(start_beat) - tally_t'(build_valid);
      if (build_valid && !round_drop) begin
        kept_tail <= kept_tail + 1'b1;
      end
      if (round_fire) begin
        kept_head <= kept_head + 1'b1;
      end
      kept_count <= kept_count + tally_t'(build_valid && !round_drop) - tally_t'(round_fire);
      if (beat_fire) begin
        beat <= beat + 1'b1;
      end
    end
  end

  // Rounds left in the buffer after this cycle's send, were nothing added
  always_ff @(posedge clk) begin
    buffered_left <= rounds_buffered - 2'(round_fire);
  end

  // Readouts and rounds
  a_start_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) start_beat |-> unstarted != '0);

  a_start_outside_readout :
  assert property (@(posedge clk) disable iff (!rst_n) start_beat |-> !shadow_receiving);

  a_round_of_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) round_fire |-> finished != '0);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= tally_t'(ROUND_BUFFER_DEPTH));

  a_build_started :
  assert property (@(posedge clk) disable iff (!rst_n) build_valid |-> shadow_count != '0);

  a_round_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> kept_count != '0 && m_axis_tuser == kept_marks[kept_head]);

  a_round_presented :
  assert property (@(posedge clk) disable iff (!rst_n)
      finished != tally_t'(round_drop) && !m_axis_tvalid |=> m_axis_tvalid);

  // Without a decoder
  a_drop_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_valid |-> round_drop == !decoder_enable);

  a_drop_takes_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n) round_drop |=> rounds_buffered == buffered_left);

  a_quiet_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !decoder_enable && rounds_buffered == '0 |=> !m_axis_tvalid);

  a_receiving :
  assert property (@(posedge clk) disable iff (!rst_n) receiving == shadow_receiving);

  // Round framing
  a_last_on_fourth :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (beat == 2'd3));

  a_high_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && beat[0] |-> m_axis_tdata[AXIS_W-1-:PAD_BITS] == '0);

  a_marks_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire && !m_axis_tlast |=> m_axis_tvalid && $stable(
      m_axis_tuser
  ));

  // Buffer
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rounds_buffered <= 2'(ROUND_BUFFER_DEPTH));

  a_buffer_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_valid |-> rounds_buffered < 2'(ROUND_BUFFER_DEPTH) || round_fire);

  a_buffer_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid == (rounds_buffered != '0));

  // Admission
  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_grant |-> outstanding < tally_t'(ROUND_BUFFER_DEPTH));

  a_grant_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_request && admit_grant && (admit_first || admit_kind == KIND_DATA) |->
      pair_free >= PAIR_LEVEL_W'(2'd2));

  a_take_granted :
  assert property (@(posedge clk) disable iff (!rst_n) admit_take |-> admit_grant);

  // Pairing entries
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) pair_push |-> pair_free != '0);

  a_push_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(preempt_push && final_push));

  // Events
  a_cut_framing :
  assert property (@(posedge clk) disable iff (!rst_n) state_valid && state_cut |=> framing);

  a_events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {framing, sequence_error, pair_push, admit_grant}
  ));

endmodule

bind ufd_rdo_round ufd_rdo_round_checker u_round_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .decoder_enable (cfg.decoder_enable),
    .state_valid    (states.valid),
    .state_kind     (states.kind),
    .state_first    (states.first),
    .state_start    (states.start),
    .state_finish   (states.finish),
    .state_stray    (states.stray),
    .state_cut      (states.cut),
    .admit_request  (admit.request),
    .admit_kind     (admit.kind),
    .admit_first    (admit.first),
    .admit_grant    (admit.grant),
    .admit_take     (admit.take),
    .pair_push      (pairs.push),
    .pair_free      (pairs.free),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tuser   (m_axis_tuser),
    .rounds_buffered(events.rounds_buffered),
    .receiving      (events.receiving),
    .framing        (events.framing),
    .sequence_error (events.sequence_error),
    .build_valid    (build_valid),
    .round_drop     (build_valid && !build_kept),
    .preempt_push   (beat_start && preempts),
    .final_push     (final_push)
);
