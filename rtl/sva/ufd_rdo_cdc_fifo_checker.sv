// Pointer, occupancy and flush handshake rules of the crossing FIFO
module ufd_rdo_cdc_fifo_checker #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PTR_W = 4
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_ready,
    input logic             wr_flushing,
    input logic             wr_fire,
    input logic             wr_clear,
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

  // Both resets low together. The pointers start from arbitrary values, so the rules that relate
  // the two pointers are armed only once both sides have run after such a reset.
  logic both_low;
  logic armed_q;

  assign both_low = !wr_rst_n && !rd_rst_n;

  always_ff @(posedge rd_clk) begin
    if (both_low) begin
      armed_q <= 1'b0;
    end else if (!wr_flushing && !rd_flushing) begin
      armed_q <= 1'b1;
    end
  end

  logic [PTR_W-1:0] occupancy;

  assign occupancy = binary_of(wr_gray) - binary_of(rd_gray);

  // A reset of the side since its last request was withdrawn
  logic wr_reset_since_q;
  logic rd_reset_since_q;
  logic wr_request_before_q;
  logic wr_rst_n_before_q;
  logic rd_request_before_q;
  logic rd_rst_n_before_q;

  always_ff @(posedge wr_clk) begin
    wr_request_before_q <= wr_request;
    wr_rst_n_before_q   <= wr_rst_n;
    if (!wr_rst_n) begin
      wr_reset_since_q <= 1'b1;
    end else if (wr_request_before_q && !wr_request && wr_rst_n_before_q) begin
      wr_reset_since_q <= 1'b0;
    end
  end

  always_ff @(posedge rd_clk) begin
    rd_request_before_q <= rd_request;
    rd_rst_n_before_q   <= rd_rst_n;
    if (!rd_rst_n) begin
      rd_reset_since_q <= 1'b1;
    end else if (rd_request_before_q && !rd_request && rd_rst_n_before_q) begin
      rd_reset_since_q <= 1'b0;
    end
  end

  // Write side
  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (both_low) !wr_clear |=> $onehot0(
      wr_gray ^ $past(wr_gray)
  ));
  a_wr_no_write_when_full :
  assert property (@(posedge wr_clk) disable iff (both_low)
    wr_fire |-> (wr_gray != (rd_gray_seen ^ FULL_FLIP)));
  a_wr_pointer_in_reset :
  assert property (@(posedge wr_clk) disable iff (both_low) !wr_rst_n && !wr_clear |=> $stable(
      wr_gray
  ));
  a_wr_flags_in_reset :
  assert property (@(posedge wr_clk) !wr_rst_n |=> wr_hold && !wr_acknowledge &&
      $stable(wr_request));
  a_wr_hold_until_request :
  assert property (@(posedge wr_clk) disable iff (both_low) wr_hold ##1 !wr_hold |->
      $past(wr_request));
  a_wr_request_only_from_reset :
  assert property (@(posedge wr_clk) disable iff (both_low) !wr_request ##1 wr_request |->
      wr_reset_since_q && $past(
      !rd_acknowledge_seen
  ));
  a_wr_withdraw_when_answered :
  assert property (@(posedge wr_clk) disable iff (both_low) wr_request ##1 !wr_request |->
      $past(wr_rst_n && rd_acknowledge_seen) && (wr_gray == '0));
  a_wr_acknowledge_answers :
  assert property (@(posedge wr_clk) disable iff (both_low)
    !wr_acknowledge ##1 wr_acknowledge |-> $past(
      rd_request_seen && !rd_hold_seen
  ) && (wr_gray == '0));
  a_wr_acknowledge_cleared :
  assert property (@(posedge wr_clk) disable iff (both_low) wr_acknowledge |-> (wr_gray == '0));
  a_wr_flushing_after_reset :
  assert property (@(posedge wr_clk) !wr_rst_n |=> wr_flushing && !wr_ready);
  a_wr_flushing_not_ready :
  assert property (@(posedge wr_clk) wr_flushing |-> !wr_ready);
  a_wr_flushing_with_flags :
  assert property (@(posedge wr_clk) wr_hold || wr_request || wr_acknowledge |->
      wr_flushing);
  a_wr_stops_on_hold :
  assert property (@(posedge wr_clk) rd_hold_seen |=> wr_flushing && !wr_ready);
  a_wr_clear_reader_stopped :
  assert property (@(posedge wr_clk) disable iff (both_low)
    wr_clear && (wr_gray != '0) |-> rd_flushing && !rd_valid);

  // Read side
  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (both_low) !rd_clear |=> $onehot0(
      rd_gray ^ $past(rd_gray)
  ));
  a_rd_no_read_when_empty :
  assert property (@(posedge rd_clk) disable iff (both_low) rd_fire |-> (rd_gray != wr_gray_seen));
  a_rd_pointer_in_reset :
  assert property (@(posedge rd_clk) disable iff (both_low) !rd_rst_n && !rd_clear |=> $stable(
      rd_gray
  ));
  a_rd_flags_in_reset :
  assert property (@(posedge rd_clk) !rd_rst_n |=> rd_hold && !rd_acknowledge &&
      $stable(rd_request));
  a_rd_hold_until_request :
  assert property (@(posedge rd_clk) disable iff (both_low) rd_hold ##1 !rd_hold |->
      $past(rd_request));
  a_rd_request_only_from_reset :
  assert property (@(posedge rd_clk) disable iff (both_low) !rd_request ##1 rd_request |->
      rd_reset_since_q && $past(
      !wr_acknowledge_seen
  ));
  a_rd_withdraw_when_answered :
  assert property (@(posedge rd_clk) disable iff (both_low) rd_request ##1 !rd_request |->
      $past(rd_rst_n && wr_acknowledge_seen) && (rd_gray == '0));
  a_rd_acknowledge_answers :
  assert property (@(posedge rd_clk) disable iff (both_low)
    !rd_acknowledge ##1 rd_acknowledge |-> $past(
      wr_request_seen && !wr_hold_seen
  ) && (rd_gray == '0));
  a_rd_acknowledge_cleared :
  assert property (@(posedge rd_clk) disable iff (both_low) rd_acknowledge |-> (rd_gray == '0));
  a_rd_flushing_after_reset :
  assert property (@(posedge rd_clk) !rd_rst_n |=> rd_flushing && !rd_valid);
  a_rd_flushing_not_valid :
  assert property (@(posedge rd_clk) rd_flushing |-> !rd_valid);
  a_rd_flushing_with_flags :
  assert property (@(posedge rd_clk) rd_hold || rd_request || rd_acknowledge |->
      rd_flushing);
  a_rd_stops_on_hold :
  assert property (@(posedge rd_clk) wr_hold_seen |=> rd_flushing && !rd_valid);
  a_rd_clear_writer_stopped :
  assert property (@(posedge rd_clk) disable iff (both_low)
    rd_clear && (rd_gray != '0) |-> wr_flushing && !wr_ready);

  // The cut marks a flush that the write side requests while the read side runs
  a_rd_cut_from_run :
  assert property (@(posedge rd_clk) rd_cut |-> $past(
      !rd_flushing && rd_rst_n && (wr_hold_seen || wr_request_seen)
  ));
  a_rd_cut_stops_reads :
  assert property (@(posedge rd_clk) rd_cut |-> rd_flushing && !rd_valid);
  a_rd_cut_single :
  assert property (@(posedge rd_clk) rd_cut |=> !rd_cut);
  a_rd_peer_request_cuts :
  assert property (@(posedge rd_clk) !rd_flushing && rd_rst_n && (wr_hold_seen || wr_request_seen)
      |=> rd_cut);

  // Both sides, once armed. While one side has cleared its pointer and the other still holds its
  // own, both are stopped and the difference means nothing.
  a_occupancy_wr :
  assert property (@(posedge wr_clk) disable iff (both_low || !armed_q)
    !wr_flushing || !rd_flushing |-> (occupancy <= CAPACITY));
  a_occupancy_rd :
  assert property (@(posedge rd_clk) disable iff (both_low || !armed_q)
    !wr_flushing || !rd_flushing |-> (occupancy <= CAPACITY));
  a_read_written :
  assert property (@(posedge rd_clk) disable iff (both_low || !armed_q)
    rd_fire |-> (occupancy != '0));
  a_write_room :
  assert property (@(posedge wr_clk) disable iff (both_low || !armed_q)
    wr_fire && !rd_flushing |-> (occupancy < CAPACITY));

  // After both resets have been low together, seen by at least one edge of each clock, exactly
  // one flush runs on each side and the read side reports no cut, until either reset falls again
  // after both have risen. Each side samples the other side's reset directly, which is fine in a
  // checker. These monitors use plain always blocks because of their initial values.
  logic wr_saw_both_low_q;
  logic rd_saw_both_low_q;
  logic power_up_seen;
  logic wr_window_q;
  logic rd_window_q;
  logic wr_released_q;
  logic rd_released_q;
  logic wr_reset_again_q;
  logic rd_reset_again_q;
  logic window;
  logic wr_flushing_before_q;
  logic rd_flushing_before_q;
  logic wr_flush_ended_q;
  logic rd_flush_ended_q;

  initial begin
    wr_saw_both_low_q = 1'b0;
    rd_saw_both_low_q = 1'b0;
    wr_window_q = 1'b0;
    rd_window_q = 1'b0;
    wr_reset_again_q = 1'b0;
    rd_reset_again_q = 1'b0;
  end

  assign power_up_seen = wr_saw_both_low_q && rd_saw_both_low_q;
  assign window = wr_window_q && rd_window_q && !wr_reset_again_q && !rd_reset_again_q &&
      !(wr_released_q && !wr_rst_n) && !(rd_released_q && !rd_rst_n);

  always @(posedge wr_clk) begin
    wr_saw_both_low_q <= both_low;
    wr_flushing_before_q <= wr_flushing;
    if (power_up_seen && both_low) begin
      wr_window_q      <= 1'b1;
      wr_released_q    <= 1'b0;
      wr_reset_again_q <= 1'b0;
      wr_flush_ended_q <= 1'b0;
    end else if (wr_window_q && !wr_reset_again_q) begin
      if (wr_rst_n) begin
        wr_released_q <= 1'b1;
      end else if (wr_released_q) begin
        wr_reset_again_q <= 1'b1;
      end
      if (wr_flushing_before_q && !wr_flushing) begin
        wr_flush_ended_q <= 1'b1;
      end
    end
  end

  always @(posedge rd_clk) begin
    rd_saw_both_low_q <= both_low;
    rd_flushing_before_q <= rd_flushing;
    if (power_up_seen && both_low) begin
      rd_window_q      <= 1'b1;
      rd_released_q    <= 1'b0;
      rd_reset_again_q <= 1'b0;
      rd_flush_ended_q <= 1'b0;
    end else if (rd_window_q && !rd_reset_again_q) begin
      if (rd_rst_n) begin
        rd_released_q <= 1'b1;
      end else if (rd_released_q) begin
        rd_reset_again_q <= 1'b1;
      end
      if (rd_flushing_before_q && !rd_flushing) begin
        rd_flush_ended_q <= 1'b1;
      end
    end
  end

  a_power_up_no_cut :
  assert property (@(posedge rd_clk) window |-> !rd_cut);
  a_power_up_one_flush_wr :
  assert property (@(posedge wr_clk) window && wr_flush_ended_q |-> !wr_flushing);
  a_power_up_one_flush_rd :
  assert property (@(posedge rd_clk) window && rd_flush_ended_q |-> !rd_flushing);
  a_power_up_flushing_wr :
  assert property (@(posedge wr_clk) window && !rd_rst_n |-> wr_flushing);
  a_power_up_flushing_rd :
  assert property (@(posedge rd_clk) window && !wr_rst_n |-> rd_flushing);

endmodule

bind ufd_rdo_cdc_fifo ufd_rdo_cdc_fifo_checker #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_cdc_fifo_checker (
    .wr_clk             (wr_clk),
    .wr_rst_n           (wr_rst_n),
    .wr_ready           (wr_ready),
    .wr_flushing        (wr_flushing),
    .wr_fire            (wr_fire),
    .wr_clear           (wr_clear),
    .wr_hold            (wr_hold),
    .wr_request         (wr_request),
    .wr_acknowledge     (wr_acknowledge),
    .wr_gray            (wr_gray_q),
    .rd_hold_seen       (rd_hold_seen),
    .rd_request_seen    (rd_request_seen),
    .rd_acknowledge_seen(rd_acknowledge_seen),
    .rd_gray_seen       (rd_gray_seen),
    .rd_clk             (rd_clk),
    .rd_rst_n           (rd_rst_n),
    .rd_valid           (rd_valid),
    .rd_flushing        (rd_flushing),
    .rd_cut             (rd_cut),
    .rd_fire            (rd_fire),
    .rd_clear           (rd_clear),
    .rd_hold            (rd_hold),
    .rd_request         (rd_request),
    .rd_acknowledge     (rd_acknowledge),
    .rd_gray            (rd_gray_q),
    .wr_hold_seen       (wr_hold_seen),
    .wr_request_seen    (wr_request_seen),
    .wr_acknowledge_seen(wr_acknowledge_seen),
    .wr_gray_seen       (wr_gray_seen)
);
