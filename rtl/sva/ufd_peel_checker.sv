// Assertions on the peel unit's inputs, FIFOs and tree table reads
module ufd_peel_checker
  import ufd_pkg::*;
#(
    parameter int unsigned WRITE_FIFO_DEPTH = 4,
    parameter int unsigned UNION_FIFO_DEPTH = 4,
    parameter int unsigned FIFO_PTR_W = 2,
    parameter int unsigned FIFO_COUNT_W = 3,
    parameter int unsigned UNION_PAYLOAD_W = 18
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          basis_start,
    input logic                          basis_abort,
    input logic                          peel_idle,
    input logic                          walk_overflow,
    input logic                          seed_valid,
    input logic                          seed_fire,
    input vertex_t                       seed_vertex,
    input logic                          attach_valid,
    input logic                          attach_fire,
    input vertex_t                       attach_vertex,
    input dir_e                          attach_dir,
    input logic                          union_valid,
    input logic                          union_ready,
    input logic    [UNION_PAYLOAD_W-1:0] union_payload,
    input logic                          write_push,
    input logic    [   FIFO_COUNT_W-1:0] write_count,
    input logic    [       VERTEX_W+2:0] write_entries   [WRITE_FIFO_DEPTH],
    input logic    [     FIFO_PTR_W-1:0] write_head,
    input logic    [   FIFO_COUNT_W-1:0] union_count,
    input logic                          union_fifo_empty,
    input logic                          walk_read_grant,
    input vertex_t                       walk_read_vertex,
    input logic                          pending_valid,
    input logic                          toggle_valid,
    input logic                          walking
);

  default clocking @(posedge clk);
  endclocking

  // Input handshakes, which a basis abort may cut short
  logic union_waits;
  logic seed_waits;
  logic attach_waits;
  logic [VERTEX_W+2:0] attach_payload;

  assign union_waits = union_valid && !union_ready && !basis_abort;
  assign seed_waits = seed_valid && !seed_fire && !basis_abort;
  assign attach_waits = attach_valid && !attach_fire && !basis_abort;
  assign attach_payload = {attach_vertex, attach_dir};

  a_union_holds :
  assert property (disable iff (!rst_n) union_waits |=> basis_abort || union_valid);

  a_union_stable :
  assert property (disable iff (!rst_n) union_waits |=> basis_abort || $stable(union_payload));

  a_seed_holds :
  assert property (disable iff (!rst_n) seed_waits |=> basis_abort || seed_valid);

  a_seed_stable :
  assert property (disable iff (!rst_n) seed_waits |=> basis_abort || $stable(seed_vertex));

  a_attach_holds :
  assert property (disable iff (!rst_n) attach_waits |=> basis_abort || attach_valid);

  a_attach_stable :
  assert property (disable iff (!rst_n) attach_waits |=> basis_abort || $stable(attach_payload));

  a_one_write_push :
  assert property (disable iff (!rst_n) !(seed_fire && attach_fire));

  // FIFO bounds
  a_write_fifo_bound :
  assert property (disable iff (!rst_n) write_count <= FIFO_COUNT_W'(WRITE_FIFO_DEPTH));

  a_write_fifo_no_overflow :
  assert property (disable iff (!rst_n)
      write_push |-> write_count < FIFO_COUNT_W'(WRITE_FIFO_DEPTH));

  a_union_fifo_bound :
  assert property (disable iff (!rst_n) union_count <= FIFO_COUNT_W'(UNION_FIFO_DEPTH));

  a_union_fifo_no_overflow :
  assert property (disable iff (!rst_n)
      union_valid && union_ready |-> union_count < FIFO_COUNT_W'(UNION_FIFO_DEPTH));

  // A walk read never overtakes a queued or pending write
  logic read_hits_queue;
  logic [FIFO_PTR_W-1:0] slot_index;

  always_comb begin
    read_hits_queue = 1'b0;
    slot_index = write_head;
    for (int unsigned slot = 0; slot < WRITE_FIFO_DEPTH; slot++) begin
      if (FIFO_COUNT_W'(slot) < write_count &&
          vertex_t'(write_entries[slot_index][VERTEX_W+2:3]) == walk_read_vertex) begin
        read_hits_queue = 1'b1;
      end
      slot_index = slot_index + 1'b1;
    end
  end

  a_read_after_queue :
  assert property (disable iff (!rst_n) walk_read_grant |-> write_count == '0 && !read_hits_queue);

  a_read_after_walk_write :
  assert property (disable iff (!rst_n) walk_read_grant |-> !pending_valid);

  a_read_not_boundary :
  assert property (disable iff (!rst_n) walk_read_grant |-> walk_read_vertex != BOUNDARY_VERTEX);

  // Idle, overflow and abort
  logic nothing_pending;

  assign nothing_pending = union_fifo_empty && write_count == '0 && !walking && !pending_valid &&
      !toggle_valid && !union_valid;

  a_idle_means_empty :
  assert property (disable iff (!rst_n) peel_idle |-> nothing_pending);

  a_idle_at_start :
  assert property (disable iff (!rst_n) basis_start |-> peel_idle);

  a_overflow_holds :
  assert property (disable iff (!rst_n) walk_overflow && !basis_abort |=> walk_overflow);

  a_abort_clears :
  assert property (disable iff (!rst_n)
      basis_abort |=> !walking && !walk_overflow && union_fifo_empty && write_count == '0 &&
      !toggle_valid);

  a_known :
  assert property (disable iff (!rst_n) !$isunknown({peel_idle, walk_overflow, union_ready}));

  // No walk write can be pending before the first union after a reset or an abort
  logic quiet_since_abort;

  always_ff @(posedge clk) begin
    if (!rst_n || basis_abort) begin
      quiet_since_abort <= 1'b1;
    end else if (union_valid && union_ready) begin
      quiet_since_abort <= 1'b0;
    end
  end

  a_no_stale_walk_write :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_since_abort |-> !pending_valid);

endmodule

bind ufd_peel ufd_peel_checker #(
    .WRITE_FIFO_DEPTH(WRITE_FIFO_DEPTH),
    .UNION_FIFO_DEPTH(UNION_FIFO_DEPTH),
    .FIFO_PTR_W(FIFO_PTR_W),
    .FIFO_COUNT_W(FIFO_COUNT_W),
    .UNION_PAYLOAD_W($bits(edge_ref_t) + 4)
) u_peel_checker (
    .clk(clk),
    .rst_n(rst_n),
    .basis_start(ctrl.basis_start),
    .basis_abort(ctrl.basis_abort),
    .peel_idle(ctrl.peel_idle),
    .walk_overflow(ctrl.walk_overflow),
    .seed_valid(seed_in.valid),
    .seed_fire(seed_in.fire),
    .seed_vertex(seed_in.vertex),
    .attach_valid(attach_in.valid),
    .attach_fire(attach_in.fire),
    .attach_vertex(attach_in.vertex),
    .attach_dir(attach_in.tree_dir),
    .union_valid(union_in.valid),
    .union_ready(union_in.ready),
    .union_payload({
      union_in.fusion,
      union_in.near_parity,
      union_in.near_boundary,
      union_in.far_parity,
      union_in.far_boundary
    }),
    .write_push(write_push),
    .write_count(write_count),
    .write_entries(write_fifo),
    .write_head(write_head),
    .union_count(union_count),
    .union_fifo_empty(union_fifo_empty),
    .walk_read_grant(walk_read_grant),
    .walk_read_vertex(walk_read_vertex),
    .pending_valid(pending_valid),
    .toggle_valid(toggle_valid),
    .walking(walking)
);
