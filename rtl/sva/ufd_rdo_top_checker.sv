// Port rules of ufd_rdo_top: stream handshakes, round framing, feedback beats and reset values
module ufd_rdo_top_checker
  import ufd_rdo_pkg::*;
(
    input logic                          fe_clk,
    input logic                          fe_rst_n,
    input logic                          result_axis_tready,
    input logic                          clk,
    input logic                          rst_n,
    input logic   [          AXIS_W-1:0] round_axis_tdata,
    input logic                          round_axis_tvalid,
    input logic                          round_axis_tready,
    input logic                          round_axis_tlast,
    input logic   [    ROUND_USER_W-1:0] round_axis_tuser,
    input logic                          decoder_axis_tready,
    input logic                          feedback_valid,
    input kind_e                         feedback_kind,
    input group_t                        feedback_group,
    input logic   [LANES*CODEWORD_W-1:0] feedback_codewords,
    input logic   [           LANES-1:0] feedback_mask,
    input logic                          logical_valid,
    input logic                          logical_outcome,
    input logic                          logical_raw,
    input basis_e                        logical_basis,
    input logic                          logical_ok,
    input logic   [    EXPERIMENT_W-1:0] logical_experiment,
    input logic                          dec_rst_n,
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic   [      APB_DATA_W-1:0] prdata,
    input logic                          pready,
    input logic                          pslverr,
    input logic                          irq
);

  localparam group_t LAST_MEASURE_GROUP = group_t'(MEASURE_GROUPS - 1);
  localparam group_t LAST_DATA_GROUP = group_t'(DATA_GROUPS - 1);
  localparam logic [1:0] EDGES_ARMED = 2'd3;

  // Reset history per domain. The handshake outputs are gated by the reset register and the
  // units are reset at the edge after it, so an output sampled at edge E is quiet when the reset
  // was sampled low at E - 1 or E - 2. The edge counts start from an initial value because
  // everything else starts random.
  logic [1:0] core_edges;
  logic [1:0] fe_edges;
  logic       rst_q1;
  logic       rst_q2;
  logic       fe_rst_q1;
  logic       fe_rst_q2;

  initial begin
    core_edges = '0;
    fe_edges   = '0;
  end

  always @(posedge clk) begin
    if (core_edges != EDGES_ARMED) core_edges <= core_edges + 2'd1;
    rst_q1 <= rst_n;
    rst_q2 <= rst_q1;
  end

  always @(posedge fe_clk) begin
    if (fe_edges != EDGES_ARMED) fe_edges <= fe_edges + 2'd1;
    fe_rst_q1 <= fe_rst_n;
    fe_rst_q2 <= fe_rst_q1;
  end

  logic core_armed;
  logic core_quiet;
  logic core_live;
  logic fe_armed;

  assign core_armed = core_edges == EDGES_ARMED;
  assign core_quiet = core_armed && !(rst_q1 && rst_q2);
  assign core_live  = core_armed && rst_q1 && rst_q2;
  assign fe_armed   = fe_edges == EDGES_ARMED;

  // Reset values and dec_rst_n

  a_core_quiet :
  assert property (@(posedge clk) core_quiet |->
      !round_axis_tvalid && !decoder_axis_tready && !feedback_valid && !logical_valid &&
      !pready && !pslverr && !irq && prdata == '0)
  else $error("core output active while the core is in reset");

  a_dec_rst_n :
  assert property (@(posedge clk) core_armed |-> dec_rst_n == rst_q1)
  else $error("dec_rst_n %0d, rst_n was %0d at the previous edge", dec_rst_n, rst_q1);

  a_fe_ready_in_reset :
  assert property (@(posedge fe_clk) fe_armed && !(fe_rst_q1 && fe_rst_q2) |-> !result_axis_tready)
  else $error("result_axis_tready high while the fe domain is in reset");

  a_decoder_ready :
  assert property (@(posedge clk) core_live |-> decoder_axis_tready)
  else $error("decoder_axis_tready low with the core out of reset");

  a_core_known :
  assert property (@(posedge clk) core_live |-> !$isunknown(
      {
        round_axis_tvalid,
        round_axis_tdata,
        round_axis_tlast,
        round_axis_tuser,
        decoder_axis_tready,
        feedback_valid,
        feedback_kind,
        feedback_group,
        feedback_codewords,
        feedback_mask,
        logical_valid,
        logical_outcome,
        logical_raw,
        logical_basis,
        logical_ok,
        logical_experiment,
        prdata,
        pready,
        pslverr,
        irq
      }
  ))
  else $error("core output unknown");

  a_fe_known :
  assert property (@(posedge fe_clk) fe_armed && fe_rst_q2 |-> !$isunknown(result_axis_tready))
  else $error("result_axis_tready unknown");

  // Rounds: handshake, four beats with TLAST on the fourth, spare bits zero, marks on every beat

  logic [1:0] round_beat;
  logic [ROUND_USER_W-1:0] round_marks;

  always @(posedge clk) begin
    if (!core_live) begin
      round_beat <= '0;
    end else if (round_axis_tvalid && round_axis_tready) begin
      round_beat <= round_axis_tlast ? 2'd0 : round_beat + 2'd1;
      if (round_beat == 2'd0) round_marks <= round_axis_tuser;
    end
  end

  a_round_valid_holds :
  assert property (@(posedge clk)
      core_live && rst_n && round_axis_tvalid && !round_axis_tready |=> round_axis_tvalid)
  else $error("round_axis_tvalid dropped before its beat was taken");

  a_round_payload_stable :
  assert property (@(posedge clk)
      core_live && rst_n && round_axis_tvalid && !round_axis_tready |=>
      $stable(
      round_axis_tdata
  ) && $stable(
      round_axis_tlast
  ) && $stable(
      round_axis_tuser
  ))
  else $error("round_axis payload changed while waiting");

  a_round_last :
  assert property (@(posedge clk)
      core_live && round_axis_tvalid |-> round_axis_tlast == (round_beat == 2'd3))
  else $error("round beat %0d with TLAST %0d", round_beat, round_axis_tlast);

  a_round_spare_bits :
  assert property (@(posedge clk)
      core_live && round_axis_tvalid && round_beat[0] |-> round_axis_tdata[AXIS_W-1:STABILIZERS-32] == '0)
  else $error("round beat %0d has bits 31:28 set", round_beat);

  a_round_marks :
  assert property (@(posedge clk)
      core_live && round_axis_tvalid && round_beat != 2'd0 |-> round_axis_tuser == round_marks)
  else
    $error("round marks %0d on beat %0d, %0d on beat 0", round_axis_tuser, round_beat, round_marks);

  // Feedback: codeword fields match the mask, groups in range and in order. A CTRL write can
  // stop and restart feedback inside a readout, so only beats in consecutive cycles are held to
  // the order, which no write can interrupt.

  logic   previous_valid;
  kind_e  previous_kind;
  group_t previous_group;

  always @(posedge clk) begin
    previous_valid <= core_live && feedback_valid;
    previous_kind  <= feedback_kind;
    previous_group <= feedback_group;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_mask_matches_codeword :
    assert property (@(posedge clk) core_live && feedback_valid |->
        feedback_mask[lane] == (feedback_codewords[CODEWORD_W*lane+:CODEWORD_W] != '0))
    else
      $error(
          "feedback group %0d lane %0d: mask %0d with codeword %h",
          feedback_group,
          lane,
          feedback_mask[lane],
          feedback_codewords[CODEWORD_W*lane+:CODEWORD_W]
      );
  end

  a_feedback_group_range :
  assert property (@(posedge clk) core_live && feedback_valid |->
      feedback_group <= (feedback_kind == KIND_DATA ? LAST_DATA_GROUP : LAST_MEASURE_GROUP))
  else $error("feedback group %0d out of range", feedback_group);

  a_feedback_last_data_group :
  assert property (@(posedge clk)
      core_live && feedback_valid && feedback_kind == KIND_DATA && feedback_group == LAST_DATA_GROUP
      |-> feedback_mask[LANES-1:1] == '0)
  else $error("data group %0d has lanes past qubit 120", feedback_group);

  a_feedback_order :
  assert property (@(posedge clk) core_live && feedback_valid && previous_valid |->
      feedback_group == '0 ||
      (feedback_kind == previous_kind && feedback_group == previous_group + 1'b1))
  else $error("feedback group %0d straight after group %0d", feedback_group, previous_group);

  // Logical results: one cycle each, numbered from 0 after reset

  logic [EXPERIMENT_W-1:0] next_experiment;

  always @(posedge clk) begin
    if (!core_live) next_experiment <= '0;
    else if (logical_valid) next_experiment <= next_experiment + 1'b1;
  end

  a_logical_one_cycle :
  assert property (@(posedge clk) core_live && rst_n && logical_valid |=> !logical_valid)
  else $error("logical_valid high for two cycles");

  a_logical_number :
  assert property (@(posedge clk) core_live && logical_valid |-> logical_experiment == next_experiment)
  else $error("logical result %0d, expected number %0d", logical_experiment, next_experiment);

  // APB response only in the access phase

  a_apb_idle :
  assert property (@(posedge clk) core_live && !(psel && penable) |->
      !pready && !pslverr && prdata == '0)
  else $error("APB response outside the access phase");

  a_apb_error_with_ready :
  assert property (@(posedge clk) core_live && pslverr |-> pready)
  else $error("PSLVERR without PREADY");

  a_apb_write_data :
  assert property (@(posedge clk) core_live && psel && penable && pwrite |-> prdata == '0)
  else $error("PRDATA %h in a write", prdata);

endmodule

bind ufd_rdo_top ufd_rdo_top_checker u_top_checker (
    .fe_clk             (fe_clk),
    .fe_rst_n           (fe_rst_n),
    .result_axis_tready (result_axis_tready),
    .clk                (clk),
    .rst_n              (rst_n),
    .round_axis_tdata   (round_axis_tdata),
    .round_axis_tvalid  (round_axis_tvalid),
    .round_axis_tready  (round_axis_tready),
    .round_axis_tlast   (round_axis_tlast),
    .round_axis_tuser   (round_axis_tuser),
    .decoder_axis_tready(decoder_axis_tready),
    .feedback_valid     (feedback_valid),
    .feedback_kind      (feedback_kind),
    .feedback_group     (feedback_group),
    .feedback_codewords (feedback_codewords),
    .feedback_mask      (feedback_mask),
    .logical_valid      (logical_valid),
    .logical_outcome    (logical_outcome),
    .logical_raw        (logical_raw),
    .logical_basis      (logical_basis),
    .logical_ok         (logical_ok),
    .logical_experiment (logical_experiment),
    .dec_rst_n          (dec_rst_n),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .prdata             (prdata),
    .pready             (pready),
    .pslverr            (pslverr),
    .irq                (irq)
);
