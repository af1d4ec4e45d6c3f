// Results stream handshake, entry queue and entry framing rules of the receiver
module ufd_rdo_rx_checker
  import ufd_rdo_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_axis_tready,
    input logic                     flushing,
    input logic                     entry_valid,
    input logic                     entry_ready,
    input entry_t                   entry,
    input logic                     push_close,
    input logic                     push_beat,
    input logic   [QUEUE_DEPTH-1:0] kept_valid
);

  logic   link_live;
  logic   entry_fire;
  logic   open;
  kind_e  open_kind;
  logic   open_first;
  group_t next_group;
  entry_t stray_entry;
  logic   lanes_clear;

  // A flush drops the entry on offer, so the handshake rules pause while it is pending
  assign link_live  = rst_n && !flushing;
  assign entry_fire = entry_valid && entry_ready;

  ufd_handshake_checker #(
      .WIDTH(ENTRY_W)
  ) u_entry_handshake (
      .clk    (clk),
      .rst_n  (link_live),
      .valid  (entry_valid),
      .ready  (entry_ready),
      .payload(entry)
  );

  // Shadow of the readout being written
  always_ff @(posedge clk) begin
    if (!link_live) begin
      open <= 1'b0;
    end else if (entry_fire && !entry.stray) begin
      open       <= !entry.finish;
      open_kind  <= entry.kind;
      open_first <= entry.first;
      next_group <= entry.group + 1'b1;
    end
  end

  always_comb begin
    stray_entry       = '0;
    stray_entry.stray = 1'b1;
  end

  always_comb begin
    lanes_clear = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (COUNT_W'(lane) >= entry.count && entry.results[lane] != '0) begin
        lanes_clear = 1'b0;
      end
    end
  end

  // Input handshake
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axis_tready);
  a_ready_low_flushing :
  assert property (@(posedge clk) flushing |-> !s_axis_tready);
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tready));

  // Entry queue: one write a cycle, and a beat never finds the queue without room
  a_no_write_flushing :
  assert property (@(posedge clk) flushing |-> !entry_valid);
  a_room_for_one :
  assert property (@(posedge clk) disable iff (!rst_n) push_close || push_beat |-> !kept_valid[QUEUE_DEPTH-1]);
  a_room_for_two :
  assert property (@(posedge clk) disable iff (!rst_n) push_close && push_beat |-> !kept_valid[QUEUE_DEPTH-2]);

  // Entry contents
  a_count_limit :
  assert property (@(posedge clk) disable iff (!link_live) entry_valid |-> entry.count <= COUNT_W'(LANES));
  a_full_inside :
  assert property (@(posedge clk) disable iff (!link_live)
                   entry_valid && !entry.finish && !entry.stray |-> entry.count == COUNT_W'(LANES));
  a_missing_lanes_zero :
  assert property (@(posedge clk) disable iff (!link_live) entry_valid |-> lanes_clear);
  a_group_limit :
  assert property (@(posedge clk) disable iff (!link_live)
                   entry_valid && !entry.stray |-> entry.group < (entry.kind == KIND_DATA ?
                   GROUP_W'(DATA_GROUPS) : GROUP_W'(MEASURE_GROUPS)));
  a_start_on_group_zero :
  assert property (@(posedge clk) disable iff (!link_live)
                   entry_valid && !entry.stray |-> entry.start == (entry.group == '0));
  a_damaged_on_finish :
  assert property (@(posedge clk) disable iff (!link_live)
                   entry_valid && entry.damaged |-> entry.finish);
  a_stray_alone :
  assert property (@(posedge clk) disable iff (!link_live)
                   entry_valid && entry.stray |-> entry == stray_entry);

  // Readout framing of the written entries
  a_start_outside :
  assert property (@(posedge clk) disable iff (!link_live) entry_fire && entry.start |-> !open);
  a_stray_outside :
  assert property (@(posedge clk) disable iff (!link_live) entry_fire && entry.stray |-> !open);
  a_next_group :
  assert property (@(posedge clk) disable iff (!link_live)
                   entry_fire && !entry.start && !entry.stray |->
                   open && entry.group == next_group && entry.kind == open_kind &&
                   entry.first == open_first);

endmodule

bind ufd_rdo_rx ufd_rdo_rx_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_rx_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tready(s_axis_tready),
    .flushing     (flushing),
    .entry_valid  (entries.valid),
    .entry_ready  (entries.ready),
    .entry        (entries.entry),
    .push_close   (push_close),
    .push_beat    (push_beat),
    .kept_valid   (kept_valid)
);
