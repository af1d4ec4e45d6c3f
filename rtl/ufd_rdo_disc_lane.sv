// One lane of the discriminator. It computes both discriminants of one result and its state in
// three stages after the calibration row arrives from the bank. A lane that was not looked up
// gives state 0 with its feedback enable low.
module ufd_rdo_disc_lane
  import ufd_rdo_pkg::*;
(
    input  logic                clk,
    input  logic                load,
    input  logic    [CAL_W-1:0] cal_row,
    input  result_t             result,
    output state_e              state,
    output logic                feedback_en
);

  typedef logic signed [PRODUCT_W-1:0] product_t;

  cal_entry_t              cal;
  logic                    unused_cal;

  // Row register
  coef_t                   a0;
  coef_t                   b0;
  offset_t                 c0;
  coef_t                   a1;
  coef_t                   b1;
  offset_t                 c1;
  logic                    leak_en;
  logic       [STATES-1:0] state_feedback;
  result_t                 sample;
  logic                    row_active;

  // Product register
  product_t                a0_i;
  product_t                b0_q;
  product_t                a1_i;
  product_t                b1_q;
  offset_t                 c0_sum;
  offset_t                 c1_sum;
  logic                    leak_en_sum;
  logic       [STATES-1:0] state_feedback_sum;
  logic                    sum_active;

  disc_t                   f0;
  disc_t                   f1;
  state_e                  state_next;
  logic                    feedback_next;

  // The bank's read data arrives late in the cycle, so it goes straight into flops
  assign cal = cal_entry_t'(cal_row);
  assign unused_cal = ^{cal.unused_a0, cal.unused_b0, cal.unused_c0, cal.unused_a1, cal.unused_b1};

  always_ff @(posedge clk) begin
    row_active <= load;
    if (load) begin
      a0             <= cal.a0;
      b0             <= cal.b0;
      c0             <= cal.c0;
      a1             <= cal.a1;
      b1             <= cal.b1;
      c1             <= cal.c1;
      leak_en        <= cal.leak_en;
      state_feedback <= cal.feedback_en;
      sample         <= result;
    end
  end

  // Both operands are widened to the product width, so the multiply is signed and exact
  always_ff @(posedge clk) begin
    a0_i               <= product_t'(a0) * product_t'(sample.i);
    b0_q               <= product_t'(b0) * product_t'(sample.q);
    a1_i               <= product_t'(a1) * product_t'(sample.i);
    b1_q               <= product_t'(b1) * product_t'(sample.q);
    c0_sum             <= c0;
    c1_sum             <= c1;
    leak_en_sum        <= leak_en;
    state_feedback_sum <= state_feedback;
    sum_active         <= row_active;
  end

  // Sums and compares
  assign f0 = disc_t'(a0_i) + disc_t'(b0_q) + disc_t'(c0_sum);
  assign f1 = disc_t'(a1_i) + disc_t'(b1_q) + disc_t'(c1_sum);

  always_comb begin
    if (leak_en_sum && !f1[DISC_W-1]) begin
      state_next    = STATE_LEAKED;
      feedback_next = state_feedback_sum[STATE_LEAKED];
    end else if (!f0[DISC_W-1]) begin
      state_next    = STATE_1;
      feedback_next = state_feedback_sum[STATE_1];
    end else begin
      state_next    = STATE_0;
      feedback_next = state_feedback_sum[STATE_0];
    end
  end

  always_ff @(posedge clk) begin
    state       <= sum_active ? state_next : STATE_0;
    feedback_en <= sum_active && feedback_next;
  end

endmodule
