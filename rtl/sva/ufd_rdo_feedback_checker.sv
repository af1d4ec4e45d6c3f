// Feedback beats against the discriminated groups they come from
module ufd_rdo_feedback_checker
  import ufd_rdo_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          feedback_enable,
    input logic                          state_valid,
    input kind_e                         state_kind,
    input group_t                        state_group,
    input logic   [         COUNT_W-1:0] state_count,
    input logic                          state_start,
    input logic                          state_finish,
    input logic                          state_stray,
    input logic                          state_cut,
    input logic                          feedback_valid,
    input kind_e                         feedback_kind,
    input group_t                        feedback_group,
    input logic   [LANES*CODEWORD_W-1:0] feedback_codewords,
    input logic   [           LANES-1:0] feedback_mask,
    input logic   [         COUNT_W-1:0] codewords_sent
);

  logic               has_results;
  logic   [LANES-1:0] present;
  logic   [LANES-1:0] present_q;
  logic   [LANES-1:0] nonzero;
  logic               start_q;
  logic               end_q;
  logic               sent_open;
  group_t             last_group;

  assign has_results = state_valid && state_count != '0;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      present[lane] = COUNT_W'(lane) < state_count;
      nonzero[lane] = feedback_codewords[lane*CODEWORD_W+:CODEWORD_W] != '0;
    end
  end

  // Group of the beat on the port, and the readout it belongs to
  always_ff @(posedge clk) begin
    present_q <= present;
    start_q   <= state_valid && state_start;
    end_q     <= state_valid && (state_finish || state_stray || state_cut);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_open <= 1'b0;
    end else if (start_q) begin
      sent_open <= feedback_valid && !end_q;
    end else if (end_q) begin
      sent_open <= 1'b0;
    end else if (feedback_valid) begin
      sent_open <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (feedback_valid) begin
      last_group <= feedback_group;
    end
  end

  // One beat for each group with results, only while enabled
  a_beat_has_group :
  assert property (@(posedge clk) disable iff (!rst_n) feedback_valid |-> $past(
      has_results && feedback_enable
  ));
  a_group_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   has_results && feedback_enable |=> feedback_valid);
  a_beat_fields :
  assert property (@(posedge clk) disable iff (!rst_n) feedback_valid |-> feedback_kind == $past(
      state_kind
  ) && feedback_group == $past(
      state_group
  ));

  // Lanes
  a_mask_present :
  assert property (@(posedge clk) disable iff (!rst_n)
                   feedback_valid |-> (feedback_mask & ~present_q) == '0);
  a_codeword_where_mask :
  assert property (@(posedge clk) disable iff (!rst_n) feedback_mask == nonzero);
  a_quiet_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !feedback_valid |-> feedback_mask == '0);
  a_codewords_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
                   codewords_sent == COUNT_W'(unsigned'($countones(
      feedback_mask
  ))));

  // Group order within a readout
  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   feedback_valid && !start_q && sent_open |-> feedback_group > last_group);

endmodule

bind ufd_rdo_feedback ufd_rdo_feedback_checker u_feedback_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .feedback_enable   (cfg.feedback_enable),
    .state_valid       (states.valid),
    .state_kind        (states.kind),
    .state_group       (states.group),
    .state_count       (states.count),
    .state_start       (states.start),
    .state_finish      (states.finish),
    .state_stray       (states.stray),
    .state_cut         (states.cut),
    .feedback_valid    (feedback_valid),
    .feedback_kind     (feedback_kind),
    .feedback_group    (feedback_group),
    .feedback_codewords(feedback_codewords),
    .feedback_mask     (feedback_mask),
    .codewords_sent    (events.codewords)
);
