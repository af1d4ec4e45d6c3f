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
    input logic [      1:0] wr_phase,
    input logic             wr_pending,
    input logic             wr_up,
    input logic [PTR_W-1:0] wr_gray,
    input logic [      1:0] rd_phase_seen,
    input logic [PTR_W-1:0] rd_gray_seen,
    input logic             rd_up_seen,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_valid,
    input logic             rd_flushing,
    input logic             rd_cut,
    input logic             rd_fire,
    input logic             rd_clear,
    input logic [      1:0] rd_phase,
    input logic             rd_pending,
    input logic             rd_up,
    input logic [PTR_W-1:0] rd_gray,
    input logic [      1:0] wr_phase_seen,
    input logic [PTR_W-1:0] wr_gray_seen,
    input logic             wr_up_seen
);

  localparam logic [1:0] RUN = 2'b00;
  localparam logic [1:0] REQUEST = 2'b01;
  localparam logic [1:0] CLEAR = 2'b11;
  localparam logic [1:0] DONE = 2'b10;
  localparam logic [PTR_W-1:0] FULL_FLIP = PTR_W'(3) << (PTR_W - 2);
  localparam logic [PTR_W-1:0] CAPACITY = PTR_W'(DEPTH);

  // Edges of each clock that both resets must be low together for a power-up
  localparam int unsigned POWER_UP_EDGES = 5;

  function automatic logic [1:0] phase_after(logic [1:0] phase);
    case (phase)
      RUN:     return REQUEST;
      REQUEST: return CLEAR;
      CLEAR:   return DONE;
      default: return RUN;
    endcase
  endfunction

  function automatic logic [PTR_W-1:0] binary_of(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    for (int unsigned bit_index = 0; bit_index < PTR_W; bit_index++) begin
      binary[bit_index] = ^(gray >> bit_index);
    end
    return binary;
  endfunction

  // Armed once the first flush after a reset of both sides has run to its end, because the
  // pointers and phases start from arbitrary values
  logic power_up;
  logic saw_done_q;
  logic armed_q;

  assign power_up = !wr_rst_n && !rd_rst_n;

  always_ff @(posedge rd_clk) begin
    if (power_up) begin
      saw_done_q <= 1'b0;
      armed_q    <= 1'b0;
    end else begin
      saw_done_q <= saw_done_q || (rd_phase == DONE);
      armed_q    <= armed_q || (saw_done_q && (rd_phase == RUN) && (wr_phase == RUN));
    end
  end

  // Occupancy from the true pointers. While one side has cleared its pointer and the other still
  // holds its own, the difference means nothing.
  logic [PTR_W-1:0] occupancy;
  logic             clearing_apart;

  assign occupancy = binary_of(wr_gray) - binary_of(rd_gray);
  assign clearing_apart = ((wr_phase == CLEAR) && (rd_phase == REQUEST)) ||
      ((wr_phase == REQUEST) && (rd_phase == CLEAR));

  // Write side
  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (power_up) !wr_clear |=> $onehot0(
      wr_gray ^ $past(wr_gray)
  ));
  a_wr_phase_step :
  assert property (@(posedge wr_clk) disable iff (power_up) (wr_phase != $past(
      wr_phase
  )) |-> (wr_phase == phase_after(
      $past(wr_phase)
  )));
  a_wr_no_write_when_full :
  assert property (@(posedge wr_clk) disable iff (power_up)
    wr_fire |-> (wr_gray != (rd_gray_seen ^ FULL_FLIP)));
  a_wr_hold_in_reset :
  assert property (@(posedge wr_clk) disable iff (power_up) !wr_rst_n && !wr_clear |=> $stable(
      wr_gray
  ));
  a_wr_hold_in_request :
  assert property (@(posedge wr_clk) disable iff (power_up)
    (wr_phase == REQUEST) && !wr_clear |=> $stable(
      wr_gray
  ));
  a_wr_clear_after_ack :
  assert property (@(posedge wr_clk) disable iff (power_up)
    wr_clear && (wr_phase == REQUEST) |-> (rd_phase_seen == REQUEST) || (rd_phase_seen == CLEAR));
  a_wr_clear_not_running :
  assert property (@(posedge wr_clk) disable iff (power_up) wr_clear |-> (wr_phase != RUN));
  a_wr_leave_clear :
  assert property (@(posedge wr_clk) disable iff (power_up)
    (wr_phase == CLEAR) ##1 (wr_phase == DONE) |-> $past(
      wr_rst_n && rd_up_seen && (rd_gray_seen == '0) &&
      ((rd_phase_seen == CLEAR) || (rd_phase_seen == DONE))
  ));
  a_wr_leave_done :
  assert property (@(posedge wr_clk) disable iff (power_up)
    (wr_phase == DONE) ##1 (wr_phase == RUN) |-> $past(
      rd_up_seen && (rd_phase_seen != CLEAR)
  ));
  a_wr_pending_from_reset :
  assert property (@(posedge wr_clk) disable iff (power_up) !wr_pending ##1 wr_pending |-> $past(
      !wr_rst_n && (wr_phase == DONE)
  ));
  a_wr_up_after_reset :
  assert property (@(posedge wr_clk) disable iff (power_up) !wr_rst_n |=> !wr_up);
  a_wr_flushing_after_reset :
  assert property (@(posedge wr_clk) disable iff (power_up) !wr_rst_n |=> wr_flushing && !wr_ready);
  a_wr_flushing_not_ready :
  assert property (@(posedge wr_clk) disable iff (power_up) wr_flushing |-> !wr_ready);
  a_wr_flushing_until_run :
  assert property (@(posedge wr_clk) disable iff (power_up) (wr_phase != RUN) |-> wr_flushing);

  // Read side
  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (power_up) !rd_clear |=> $onehot0(
      rd_gray ^ $past(rd_gray)
  ));
  a_rd_phase_step :
  assert property (@(posedge rd_clk) disable iff (power_up) (rd_phase != $past(
      rd_phase
  )) |-> (rd_phase == phase_after(
      $past(rd_phase)
  )));
  a_rd_no_read_when_empty :
  assert property (@(posedge rd_clk) disable iff (power_up) rd_fire |-> (rd_gray != wr_gray_seen));
  a_rd_hold_in_reset :
  assert property (@(posedge rd_clk) disable iff (power_up) !rd_rst_n && !rd_clear |=> $stable(
      rd_gray
  ));
  a_rd_hold_in_request :
  assert property (@(posedge rd_clk) disable iff (power_up)
    (rd_phase == REQUEST) && !rd_clear |=> $stable(
      rd_gray
  ));
  a_rd_clear_after_ack :
  assert property (@(posedge rd_clk) disable iff (power_up)
    rd_clear && (rd_phase == REQUEST) |-> (wr_phase_seen == REQUEST) || (wr_phase_seen == CLEAR));
  a_rd_clear_not_running :
  assert property (@(posedge rd_clk) disable iff (power_up) rd_clear |-> (rd_phase != RUN));
  a_rd_leave_clear :
  assert property (@(posedge rd_clk) disable iff (power_up)
    (rd_phase == CLEAR) ##1 (rd_phase == DONE) |-> $past(
      rd_rst_n && wr_up_seen && (wr_gray_seen == '0) &&
      ((wr_phase_seen == CLEAR) || (wr_phase_seen == DONE))
  ));
  a_rd_leave_done :
  assert property (@(posedge rd_clk) disable iff (power_up)
    (rd_phase == DONE) ##1 (rd_phase == RUN) |-> $past(
      wr_up_seen && (wr_phase_seen != CLEAR)
  ));
  a_rd_pending_from_reset :
  assert property (@(posedge rd_clk) disable iff (power_up) !rd_pending ##1 rd_pending |-> $past(
      !rd_rst_n && (rd_phase == DONE)
  ));
  a_rd_up_after_reset :
  assert property (@(posedge rd_clk) disable iff (power_up) !rd_rst_n |=> !rd_up);
  a_rd_flushing_after_reset :
  assert property (@(posedge rd_clk) disable iff (power_up) !rd_rst_n |=> rd_flushing && !rd_valid);
  a_rd_flushing_not_valid :
  assert property (@(posedge rd_clk) disable iff (power_up) rd_flushing |-> !rd_valid);
  a_rd_flushing_until_run :
  assert property (@(posedge rd_clk) disable iff (power_up) (rd_phase != RUN) |-> rd_flushing);

  // The cut marks the start of a flush that the write side asked for, after the last read
  a_rd_cut_at_start :
  assert property (@(posedge rd_clk) disable iff (power_up)
    rd_cut |-> (rd_phase == REQUEST) && ($past(
      rd_phase
  ) == RUN) && $past(
      rd_rst_n
  ));
  a_rd_cut_from_clean_run :
  assert property (@(posedge rd_clk) disable iff (power_up) rd_cut |-> $past(
      !rd_flushing && !rd_pending
  ));
  a_rd_cut_stops_reads :
  assert property (@(posedge rd_clk) disable iff (power_up) rd_cut |-> rd_flushing && !rd_valid);
  a_rd_cut_single :
  assert property (@(posedge rd_clk) disable iff (power_up) rd_cut |=> !rd_cut);
  a_rd_peer_start_cuts :
  assert property (@(posedge rd_clk) disable iff (power_up)
    (rd_phase == RUN) && rd_rst_n && ((wr_phase_seen == REQUEST) || (wr_phase_seen == CLEAR))
        && !rd_flushing |=> rd_cut);

  // After both resets have been low together for a power-up, exactly one flush runs on each side
  // and the read side reports no cut, until either reset falls again after both have risen. Each
  // side samples the other side's reset directly, which is fine in a checker, and also closes the
  // window when its view of the other side drops, because a one-cycle reset of the other side can
  // fall between its edges.
  logic [2:0] both_low_wr_q;
  logic [2:0] both_low_rd_q;
  logic       power_up_done;
  logic       after_power_up_wr_q;
  logic       after_power_up_rd_q;
  logic       released_wr_q;
  logic       released_rd_q;
  logic       wr_flushing_q;
  logic       rd_flushing_q;
  logic       wr_flush_ended_q;
  logic       rd_flush_ended_q;

  // The window is closed at the start, before any power-up has been seen. These monitors use
  // plain always blocks because of this initial value.
  initial begin
    after_power_up_wr_q = 1'b0;
    after_power_up_rd_q = 1'b0;
  end

  assign power_up_done = (both_low_wr_q == 3'(POWER_UP_EDGES)) &&
      (both_low_rd_q == 3'(POWER_UP_EDGES));

  always @(posedge wr_clk) begin
    if (!wr_rst_n && !rd_rst_n) begin
      both_low_wr_q <= (both_low_wr_q == 3'(POWER_UP_EDGES)) ? both_low_wr_q : both_low_wr_q + 1'b1;
    end else begin
      both_low_wr_q <= '0;
    end
    wr_flushing_q <= wr_flushing;
    if (power_up_done) begin
      after_power_up_wr_q <= 1'b1;
      released_wr_q       <= 1'b0;
      wr_flush_ended_q    <= 1'b0;
    end else if (released_wr_q && (!wr_rst_n || !rd_rst_n || !rd_up_seen)) begin
      after_power_up_wr_q <= 1'b0;
    end else if (after_power_up_wr_q && wr_rst_n && rd_rst_n && rd_up_seen) begin
      released_wr_q <= 1'b1;
      if (wr_flushing_q && !wr_flushing) begin
        wr_flush_ended_q <= 1'b1;
      end
    end
  end

  always @(posedge rd_clk) begin
    if (!wr_rst_n && !rd_rst_n) begin
      both_low_rd_q <= (both_low_rd_q == 3'(POWER_UP_EDGES)) ? both_low_rd_q : both_low_rd_q + 1'b1;
    end else begin
      both_low_rd_q <= '0;
    end
    rd_flushing_q <= rd_flushing;
    if (power_up_done) begin
      after_power_up_rd_q <= 1'b1;
      released_rd_q       <= 1'b0;
      rd_flush_ended_q    <= 1'b0;
    end else if (released_rd_q && (!wr_rst_n || !rd_rst_n || !wr_up_seen)) begin
      after_power_up_rd_q <= 1'b0;
    end else if (after_power_up_rd_q && wr_rst_n && rd_rst_n && wr_up_seen) begin
      released_rd_q <= 1'b1;
      if (rd_flushing_q && !rd_flushing) begin
        rd_flush_ended_q <= 1'b1;
      end
    end
  end

  a_power_up_no_cut :
  assert property (@(posedge rd_clk) after_power_up_rd_q |-> !rd_cut);
  a_power_up_one_flush_wr :
  assert property (@(posedge wr_clk) after_power_up_wr_q && wr_flush_ended_q |-> !wr_flushing);
  a_power_up_one_flush_rd :
  assert property (@(posedge rd_clk) after_power_up_rd_q && rd_flush_ended_q |-> !rd_flushing);
  a_power_up_flushing_wr :
  assert property (@(posedge wr_clk) after_power_up_wr_q && !released_wr_q && !rd_rst_n |->
      wr_flushing);
  a_power_up_flushing_rd :
  assert property (@(posedge rd_clk) after_power_up_rd_q && !released_rd_q && !wr_rst_n |->
      rd_flushing);

  // Both sides, once armed
  a_phases_in_step_wr :
  assert property (@(posedge wr_clk) disable iff (power_up || !armed_q)
    !((wr_phase == CLEAR) && (rd_phase == RUN)) && !((wr_phase == RUN) && (rd_phase == CLEAR)));
  a_phases_in_step_rd :
  assert property (@(posedge rd_clk) disable iff (power_up || !armed_q)
    !((wr_phase == CLEAR) && (rd_phase == RUN)) && !((wr_phase == RUN) && (rd_phase == CLEAR)));
  a_wr_cleared :
  assert property (@(posedge wr_clk) disable iff (power_up || !armed_q)
    (wr_phase == CLEAR) || (wr_phase == DONE) |-> (wr_gray == '0));
  a_rd_cleared :
  assert property (@(posedge rd_clk) disable iff (power_up || !armed_q)
    (rd_phase == CLEAR) || (rd_phase == DONE) |-> (rd_gray == '0));
  a_wr_done_reader_empty :
  assert property (@(posedge wr_clk) disable iff (power_up || !armed_q)
    (wr_phase == DONE) |-> (rd_gray == '0));
  a_occupancy_wr :
  assert property (@(posedge wr_clk) disable iff (power_up || !armed_q)
    !clearing_apart |-> (occupancy <= CAPACITY));
  a_occupancy_rd :
  assert property (@(posedge rd_clk) disable iff (power_up || !armed_q)
    !clearing_apart |-> (occupancy <= CAPACITY));
  a_read_written :
  assert property (@(posedge rd_clk) disable iff (power_up || !armed_q)
    rd_fire |-> (occupancy != '0) && !clearing_apart);

endmodule

bind ufd_rdo_cdc_fifo ufd_rdo_cdc_fifo_checker #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_cdc_fifo_checker (
    .wr_clk       (wr_clk),
    .wr_rst_n     (wr_rst_n),
    .wr_ready     (wr_ready),
    .wr_flushing  (wr_flushing),
    .wr_fire      (wr_fire),
    .wr_clear     (wr_clear),
    .wr_phase     (wr_phase_q),
    .wr_pending   (wr_pending_q),
    .wr_up        (wr_up_q),
    .wr_gray      (wr_gray_q),
    .rd_phase_seen(rd_phase_seen),
    .rd_gray_seen (rd_gray_seen),
    .rd_up_seen   (rd_up_seen),
    .rd_clk       (rd_clk),
    .rd_rst_n     (rd_rst_n),
    .rd_valid     (rd_valid),
    .rd_flushing  (rd_flushing),
    .rd_cut       (rd_cut),
    .rd_fire      (rd_fire),
    .rd_clear     (rd_clear),
    .rd_phase     (rd_phase_q),
    .rd_pending   (rd_pending_q),
    .rd_up        (rd_up_q),
    .rd_gray      (rd_gray_q),
    .wr_phase_seen(wr_phase_seen),
    .wr_gray_seen (wr_gray_seen),
    .wr_up_seen   (wr_up_seen)
);
