// The feedback unit turns every discriminated group with results into one feedback beat while
// CTRL.FEEDBACK_EN is set. Each present lane gets its kind's codeword for its state when the
// calibration entry enables feedback for that state, and the beat is registered once onto the
// flat ports.
module ufd_rdo_feedback
  import ufd_rdo_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  cfg_t                                            cfg,
           ufd_rdo_state_if.sink                            states,
           ufd_rdo_event_if.feedback                        events,
    output logic                                            feedback_valid,
    output kind_e                                           feedback_kind,
    output group_t                                          feedback_group,
    output logic                     [LANES*CODEWORD_W-1:0] feedback_codewords,
    output logic                     [           LANES-1:0] feedback_mask
);

  logic                  send;
  logic      [LANES-1:0] present;
  codeword_t [LANES-1:0] codewords;
  logic      [LANES-1:0] mask;
  logic                  unused_cfg;

  assign unused_cfg = ^{cfg.decoder_enable, cfg.leak_value, cfg.next_basis, cfg.next_mode};

  // Lane codewords
  assign send = states.valid && states.count != '0 && cfg.feedback_enable;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      present[lane]   = COUNT_W'(lane) < states.count;
      codewords[lane] = '0;
      if (present[lane] && states.feedback_en[lane]) begin
        codewords[lane] = codeword_of(cfg.codewords, states.kind, states.states[lane]);
      end
      mask[lane] = codewords[lane] != '0;
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feedback_valid     <= 1'b0;
      feedback_kind      <= KIND_MEASURE;
      feedback_group     <= '0;
      feedback_codewords <= '0;
      feedback_mask      <= '0;
    end else begin
      feedback_valid     <= send;
      feedback_codewords <= send ? codewords : '0;
      feedback_mask      <= send ? mask : '0;
      if (send) begin
        feedback_kind  <= states.kind;
        feedback_group <= states.group;
      end
    end
  end

  // Codewords sent
  always_comb begin
    events.codewords = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      events.codewords = events.codewords + COUNT_W'(feedback_mask[lane]);
    end
  end

endmodule
