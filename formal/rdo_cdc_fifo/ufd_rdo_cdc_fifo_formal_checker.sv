// Pointer, occupancy and flush handshake rules of the crossing FIFO, as immediate assertions
module ufd_rdo_cdc_fifo_formal_checker #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PTR_W = 3
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_ready,
    input logic             wr_flushing,
    input logic             wr_fire,
    input logic             wr_clear,
    input logic             wr_settled,
    input logic             wr_hold,
    input logic             wr_request,
    input logic             wr_acknowledge,
    input logic [PTR_W-1:0] wr_gray,
    input logic             rd_hold_seen,
    input logic             rd_request_seen,
    input logic             rd_acknowledge_seen,
    input logic [PTR_W-1:0] rd_gray_seen,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_valid,
    input logic             rd_flushing,
    input logic             rd_cut,
    input logic             rd_fire,
    input logic             rd_clear,
    input logic             rd_settled,
    input logic             rd_hold,
    input logic             rd_request,
    input logic             rd_acknowledge,
    input logic [PTR_W-1:0] rd_gray,
    input logic             wr_hold_seen,
    input logic             wr_request_seen,
    input logic             wr_acknowledge_seen,
    input logic [PTR_W-1:0] wr_gray_seen
);

  localparam logic [PTR_W-1:0] FULL_FLIP = PTR_W'(3) << (PTR_W - 2);
  localparam logic [PTR_W-1:0] CAPACITY = PTR_W'(DEPTH);

  function automatic logic [PTR_W-1:0] binary_of(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    for (int unsigned bit_index = 0; bit_index < PTR_W; bit_index++) begin
      binary[bit_index] = ^(gray >> bit_index);
    end
    return binary;
  endfunction

  // Values just before the last edge of each side
  logic             wr_edge;
  logic [PTR_W-1:0] wr_gray_before;
  logic             wr_clear_before;
  logic             wr_in_reset_before;
  logic             wr_hold_before;
  logic             wr_request_before;
  logic             wr_held_before;
  logic             wr_may_raise_before;
  logic             wr_owed_before;
  logic             wr_acknowledge_before;
  logic             wr_may_run_before;
  logic             wr_may_withdraw_before;
  logic             wr_may_answer_before;
  logic             wr_may_release_before;

  logic             rd_edge;
  logic [PTR_W-1:0] rd_gray_before;
  logic             rd_clear_before;
  logic             rd_in_reset_before;
  logic             rd_hold_before;
  logic             rd_request_before;
  logic             rd_held_before;
  logic             rd_may_raise_before;
  logic             rd_owed_before;
  logic             rd_acknowledge_before;
  logic             rd_may_run_before;
  logic             rd_may_withdraw_before;
  logic             rd_may_answer_before;
  logic             rd_may_release_before;
  logic             rd_cut_before;
  logic             rd_cut_due_before;

  initial wr_edge = 1'b0;
  initial rd_edge = 1'b0;
  initial wr_owed_before = 1'b0;
  initial rd_owed_before = 1'b0;

  // A reset owes a flush until the side withdraws its request
  logic wr_owed;
  logic rd_owed;

  assign wr_owed = wr_edge &&
      (wr_in_reset_before || (wr_owed_before && !(wr_request_before && !wr_request)));
  assign rd_owed = rd_edge &&
      (rd_in_reset_before || (rd_owed_before && !(rd_request_before && !rd_request)));

  always_ff @(posedge wr_clk) begin
    wr_edge <= 1'b1;
    wr_gray_before <= wr_gray;
    wr_clear_before <= wr_clear;
    wr_in_reset_before <= !wr_rst_n;
    wr_hold_before <= wr_hold;
    wr_request_before <= wr_request;
    wr_held_before <= rd_hold_seen;
    wr_may_raise_before <= wr_rst_n && wr_settled && !rd_acknowledge_seen;
    wr_owed_before <= wr_owed;
    wr_acknowledge_before <= wr_acknowledge;
    wr_may_run_before <= wr_rst_n && wr_settled && !rd_hold_seen &&
        !rd_request_seen && !rd_acknowledge_seen;
    wr_may_withdraw_before <= wr_rst_n && wr_settled && rd_acknowledge_seen;
    wr_may_answer_before <= wr_rst_n && wr_settled && rd_request_seen;
    wr_may_release_before <= !rd_request_seen && (rd_gray_seen == '0);
  end

  always_ff @(posedge rd_clk) begin
    rd_edge <= 1'b1;
    rd_gray_before <= rd_gray;
    rd_clear_before <= rd_clear;
    rd_in_reset_before <= !rd_rst_n;
    rd_hold_before <= rd_hold;
    rd_request_before <= rd_request;
    rd_held_before <= wr_hold_seen;
    rd_may_raise_before <= rd_rst_n && rd_settled && !wr_acknowledge_seen;
    rd_owed_before <= rd_owed;
    rd_acknowledge_before <= rd_acknowledge;
    rd_may_run_before <= rd_rst_n && rd_settled && !wr_hold_seen &&
        !wr_request_seen && !wr_acknowledge_seen;
    rd_may_withdraw_before <= rd_rst_n && rd_settled && wr_acknowledge_seen;
    rd_may_answer_before <= rd_rst_n && rd_settled && wr_request_seen;
    rd_may_release_before <= !wr_request_seen && (wr_gray_seen == '0);
    rd_cut_before <= rd_cut;
    rd_cut_due_before <= !rd_flushing && rd_rst_n && (wr_hold_seen || wr_request_seen);
  end

  logic [PTR_W-1:0] occupancy;

  assign occupancy = binary_of(wr_gray) - binary_of(rd_gray);

  always_comb begin
    // Write side steps
    if (wr_edge) begin
      if (wr_clear_before) begin
        assert (wr_gray == '0);
      end else begin
        assert (((wr_gray ^ wr_gray_before) & ((wr_gray ^ wr_gray_before) - 1'b1)) == '0);
      end
      if (wr_in_reset_before && !wr_clear_before) begin
        assert (wr_gray == wr_gray_before);
      end
      if (wr_in_reset_before) begin
        assert (wr_flushing && !wr_ready && wr_hold && !wr_acknowledge);
        assert (wr_request == wr_request_before);
      end
      if (wr_held_before) begin
        assert (wr_flushing && !wr_ready);
      end
      if (wr_hold_before && !wr_hold) begin
        assert (wr_request_before && !wr_in_reset_before);
      end
      if (!wr_request_before && wr_request) begin
        assert (wr_owed_before && wr_may_raise_before);
      end
      if (wr_request_before && !wr_request) begin
        assert (wr_may_withdraw_before && (wr_gray == '0));
      end
      if (!wr_acknowledge_before && wr_acknowledge) begin
        assert (wr_may_answer_before && !wr_held_before);
      end
      if (wr_acknowledge_before && !wr_in_reset_before && !wr_may_release_before) begin
        assert (wr_acknowledge);
      end
      if (!wr_flushing) begin
        assert (wr_may_run_before);
      end
    end

    // Read side steps
    if (rd_edge) begin
      if (rd_clear_before) begin
        assert (rd_gray == '0);
      end else begin
        assert (((rd_gray ^ rd_gray_before) & ((rd_gray ^ rd_gray_before) - 1'b1)) == '0);
      end
      if (rd_in_reset_before && !rd_clear_before) begin
        assert (rd_gray == rd_gray_before);
      end
      if (rd_in_reset_before) begin
        assert (rd_flushing && !rd_valid && rd_hold && !rd_acknowledge);
        assert (rd_request == rd_request_before);
      end
      if (rd_held_before) begin
        assert (rd_flushing && !rd_valid);
      end
      if (rd_hold_before && !rd_hold) begin
        assert (rd_request_before && !rd_in_reset_before);
      end
      if (!rd_request_before && rd_request) begin
        assert (rd_owed_before && rd_may_raise_before);
      end
      if (rd_request_before && !rd_request) begin
        assert (rd_may_withdraw_before && (rd_gray == '0));
      end
      if (!rd_acknowledge_before && rd_acknowledge) begin
        assert (rd_may_answer_before && !rd_held_before);
      end
      if (rd_acknowledge_before && !rd_in_reset_before && !rd_may_release_before) begin
        assert (rd_acknowledge);
      end
      if (!rd_flushing) begin
        assert (rd_may_run_before);
      end

      // The cut
      if (rd_cut) begin
        assert (rd_cut_due_before && !rd_cut_before);
      end
      if (rd_cut_due_before) begin
        assert (rd_cut);
      end
    end

    // Each side's own view
    if (wr_fire) begin
      assert (wr_gray != (rd_gray_seen ^ FULL_FLIP));
    end
    if (rd_fire) begin
      assert (rd_gray != wr_gray_seen);
    end
    if (wr_flushing) begin
      assert (!wr_ready);
    end
    if (rd_flushing) begin
      assert (!rd_valid);
    end
    if (wr_hold) begin
      assert (wr_owed);
    end
    if (wr_owed || wr_request || wr_acknowledge) begin
      assert (wr_flushing);
    end
    if (rd_hold) begin
      assert (rd_owed);
    end
    if (rd_owed || rd_request || rd_acknowledge) begin
      assert (rd_flushing);
    end
    if (wr_acknowledge) begin
      assert (wr_gray == '0);
    end
    if (rd_acknowledge) begin
      assert (rd_gray == '0);
    end
    if (rd_cut) begin
      assert (rd_flushing);
    end

    // A pointer is cleared away from zero only while the other side is stopped
    if (wr_clear && (wr_gray != '0)) begin
      assert (rd_flushing && !rd_valid);
    end
    if (rd_clear && (rd_gray != '0)) begin
      assert (wr_flushing && !wr_ready);
    end

    // Both sides
    if (!wr_flushing || !rd_flushing) begin
      assert (occupancy <= CAPACITY);
    end
    if (rd_fire) begin
      assert (occupancy != '0);
    end
    if (wr_fire && !rd_flushing) begin
      assert (occupancy < CAPACITY);
    end
  end

endmodule
