// Fusion queue rules: capacity, ordering of phases and the prefetched head
module ufd_fusion_queue_checker
  import ufd_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       basis_start,
    input logic                       basis_abort,
    input logic                       queue_overflow,
    input logic                       match_valid,
    input logic                       match_ready,
    input edge_ref_t                  match_entry,
    input logic                       scan_valid,
    input logic                       scan_ready,
    input edge_ref_t                  scan_entry,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input edge_ref_t                  pop_entry,
    input logic      [FUSION_PTR_W:0] count,
    input logic      [FUSION_PTR_W:0] stored,
    input logic      [           1:0] buffer_count,
    input logic                       landing_valid,
    input logic                       fetch_pending
);

  logic flush;
  logic push_fire;
  logic pop_fire;

  assign flush = basis_start || basis_abort;
  assign push_fire = (match_valid && match_ready) || (scan_valid && scan_ready);
  assign pop_fire = pop_valid && pop_ready;

  property p_one_push_port;
    @(posedge clk) disable iff (!rst_n) !(match_valid && scan_valid);
  endproperty

  property p_push_pop_apart;
    @(posedge clk) disable iff (!rst_n || flush) !(push_fire && pop_fire);
  endproperty

  property p_capacity;
    @(posedge clk) disable iff (!rst_n) 32'(count) <= FUSION_QUEUE_DEPTH;
  endproperty

  property p_full_refuses;
    @(posedge clk) disable iff (!rst_n)
      32'(count) == FUSION_QUEUE_DEPTH |-> !match_ready && !scan_ready;
  endproperty

  property p_overflow_flag;
    @(posedge clk) disable iff (!rst_n)
      queue_overflow == ((match_valid || scan_valid) && (32'(count) == FUSION_QUEUE_DEPTH));
  endproperty

  property p_no_pop_when_empty;
    @(posedge clk) disable iff (!rst_n || flush) pop_fire |-> count != 0;
  endproperty

  // The head is always presented while the queue holds anything
  property p_head_presented;
    @(posedge clk) disable iff (!rst_n) count != 0 |-> pop_valid;
  endproperty

  property p_empty_after_flush;
    @(posedge clk) disable iff (!rst_n) flush |=> (count == 0) && !pop_valid;
  endproperty

  // Every entry is in exactly one place: the RAM, the read in flight, the landing register or
  // the prefetch buffer, and the last three never hold more than the buffer can take
  property p_entries_accounted;
    @(posedge clk) disable iff (!rst_n)
      count == stored + (FUSION_PTR_W + 1)'(buffer_count) + (FUSION_PTR_W + 1)'(landing_valid)
          + (FUSION_PTR_W + 1)'(fetch_pending);
  endproperty

  property p_prefetch_bound;
    @(posedge clk) disable iff (!rst_n)
      32'(buffer_count) + 32'(landing_valid) + 32'(fetch_pending) <= 2;
  endproperty

  a_one_push_port :
  assert property (p_one_push_port);
  a_push_pop_apart :
  assert property (p_push_pop_apart);
  a_capacity :
  assert property (p_capacity);
  a_full_refuses :
  assert property (p_full_refuses);
  a_overflow_flag :
  assert property (p_overflow_flag);
  a_no_pop_when_empty :
  assert property (p_no_pop_when_empty);
  a_head_presented :
  assert property (p_head_presented);
  a_empty_after_flush :
  assert property (p_empty_after_flush);
  a_entries_accounted :
  assert property (p_entries_accounted);
  a_prefetch_bound :
  assert property (p_prefetch_bound);

  // Link handshakes pause on a flush, which empties the queue and resets both sources
  ufd_handshake_checker #(
      .WIDTH($bits(edge_ref_t))
  ) u_match_handshake (
      .clk    (clk),
      .rst_n  (rst_n && !flush),
      .valid  (match_valid),
      .ready  (match_ready),
      .payload(match_entry)
  );

  ufd_handshake_checker #(
      .WIDTH($bits(edge_ref_t))
  ) u_scan_handshake (
      .clk    (clk),
      .rst_n  (rst_n && !flush),
      .valid  (scan_valid),
      .ready  (scan_ready),
      .payload(scan_entry)
  );

  ufd_handshake_checker #(
      .WIDTH($bits(edge_ref_t))
  ) u_pop_handshake (
      .clk    (clk),
      .rst_n  (rst_n && !flush),
      .valid  (pop_valid),
      .ready  (pop_ready),
      .payload(pop_entry)
  );

endmodule

bind ufd_fusion_queue ufd_fusion_queue_checker u_fusion_queue_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .basis_start   (ctrl.basis_start),
    .basis_abort   (ctrl.basis_abort),
    .queue_overflow(ctrl.queue_overflow),
    .match_valid   (match_in.valid),
    .match_ready   (match_in.ready),
    .match_entry   (match_in.entry),
    .scan_valid    (scan_in.valid),
    .scan_ready    (scan_in.ready),
    .scan_entry    (scan_in.entry),
    .pop_valid     (pop.valid),
    .pop_ready     (pop.ready),
    .pop_entry     (pop.entry),
    .count         (count_q),
    .stored        (stored_q),
    .buffer_count  (buffer_count_q),
    .landing_valid (landing_valid_q),
    .fetch_pending (fetch_pending_q)
);
