// Order keeping for one growth scan: finds, attaches and pushes.
// Candidate finds run ahead of the scan. Each candidate's detector waits in a small table from its
// request on, its root joins it when the find returns, and the oldest entry moves into a head
// register, from which the scan visits it. Each
// visit leaves a set of edge actions, which we hand out as an attach stream and a push stream, each
// in direction order and one per cycle. A push that depends on a neighbor's root waits in the push
// FIFO for that find, so pushes still leave in specification order although the roots come later.
module ufd_growth_issue
  import ufd_pkg::*;
  import ufd_growth_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   clear,
    input basis_e basis,

    input  logic    cand_req_valid,
    input  vertex_t cand_req_vertex,
    input  logic    cand_req_last,
    output logic    cand_req_ready,
    output det_t    cand_det,
    output logic    cand_last,
    output logic    cand_valid,
    output vertex_t cand_root,
    output logic    cand_active,
    input  logic    cand_pop,

    output logic          act_ready,
    input  logic          act_load,
    input  vertex_t       act_vertex,
    input  vertex_t       act_root,
    input  logic    [5:0] act_attach,
    input  logic    [5:0] act_push,
    input  logic    [5:0] act_check,

    output logic idle,

    ufd_find_if.requester find,
    ufd_attach_if.source  attach,
    ufd_fusion_if.source  fusion_out
);

  localparam int unsigned DIRECTIONS = 6;
  localparam int unsigned FIND_LIMIT = 8;
  localparam int unsigned FIND_OPEN_W = $clog2(FIND_LIMIT + 1);
  localparam int unsigned CAND_DEPTH = 8;
  localparam int unsigned CAND_INDEX_W = $clog2(CAND_DEPTH);
  localparam int unsigned NEIGHBOR_DEPTH = 4;
  localparam int unsigned PUSH_DEPTH = 4;
  localparam int unsigned ACTION_DEPTH = 4;

  // One code per edge: attach, push, or push after the neighbor's find
  typedef enum logic [1:0] {
    ACTION_NONE,
    ACTION_ATTACH,
    ACTION_PUSH,
    ACTION_CHECK
  } action_e;

  typedef struct packed {
    vertex_t vertex;
    vertex_t root;
    action_e [DIRECTIONS-1:0] edges;
  } action_t;

  typedef struct packed {
    edge_ref_t fusion;
    logic      check;
  } push_t;

  typedef struct packed {
    det_t det;
    logic last;
  } cand_place_t;

  typedef struct packed {
    vertex_t root;
    logic    active;
  } cand_t;

  // Pointers carry a wrap bit
  typedef logic [CAND_INDEX_W:0] cand_ptr_t;

  // Action queue
  action_t                       action_in;
  action_t                       action_head;
  logic                          action_empty;
  logic                          action_full;
  logic                          action_pop;
  logic        [ DIRECTIONS-1:0] attach_done_q;
  logic        [ DIRECTIONS-1:0] attach_pending;
  logic        [ DIRECTIONS-1:0] attach_bit;
  dir_e                          attach_dir;
  vertex_t                       attach_far;
  logic                          attach_step;
  logic        [ DIRECTIONS-1:0] push_done_q;
  logic        [ DIRECTIONS-1:0] push_pending;
  logic        [ DIRECTIONS-1:0] push_bit;
  dir_e                          push_dir;
  vertex_t                       push_far;
  logic                          push_step;
  logic                          want_attach;
  logic                          want_push;
  logic                          want_check;
  logic        [ DIRECTIONS-1:0] head_attach;
  logic        [ DIRECTIONS-1:0] head_push;
  logic        [ DIRECTIONS-1:0] head_check;

  // Find port
  logic                          find_req_valid_q;
  vertex_t                       find_req_vertex_q;
  logic                          find_slot_free;
  logic                          find_room;
  logic        [FIND_OPEN_W-1:0] find_open_q;
  logic        [FIND_OPEN_W-1:0] cand_open;
  logic                          neighbor_load;
  logic                          cand_load;
  logic                          find_load;
  logic        [ FIND_LIMIT-1:0] find_kinds_q;
  logic        [ FIND_LIMIT-1:0] find_kinds_down;
  logic                          rsp_neighbor;
  logic                          rsp_cand;

  // Candidate table and neighbor root checks
  cand_place_t                   cand_place_q      [CAND_DEPTH];
  cand_place_t                   cand_place;
  cand_t                         cand_entry_q      [CAND_DEPTH];
  cand_ptr_t                     cand_req_ptr_q;
  cand_ptr_t                     cand_rsp_ptr_q;
  cand_ptr_t                     cand_read_ptr_q;
  cand_ptr_t                     cand_fill_ptr_q;
  cand_t                         cand_fill;
  logic                          fill_ready;
  logic                          fill_bypass;
  logic                          head_take;
  logic                          head_load;
  logic                          head_valid_q;
  cand_place_t                   head_place_q;
  cand_t                         head_entry_q;
  vertex_t                       check_root;
  logic                          differs;
  logic                          differs_empty;

  // Push path
  push_t                         push_in;
  push_t                         push_head;
  logic                          push_empty;
  logic                          push_full;
  logic                          push_load;
  logic                          push_ready;
  logic                          push_emit;
  logic                          push_advance;

  // Attach output
  logic                          attach_valid_q;
  vertex_t                       attach_vertex_q;
  vertex_t                       attach_root_q;
  dir_e                          attach_dir_q;
  logic                          attach_free;

  function automatic logic [DIRECTIONS-1:0] lowest_bit(logic [DIRECTIONS-1:0] mask);
    return mask & (~mask + 1'b1);
  endfunction

  function automatic dir_e bit_dir(logic [DIRECTIONS-1:0] onehot);
    dir_e dir;
    dir = DIR_NONE;
    for (int unsigned index = 0; index < DIRECTIONS; index++) begin
      if (onehot[index]) begin
        dir = dir_e'(index + 1);
      end
    end
    return dir;
  endfunction

  // Visit results. An edge is at most one of attach, push and check, so the code is two ORs.
  always_comb begin
    action_in.vertex = act_vertex;
    action_in.root   = act_root;
    for (int unsigned index = 0; index < DIRECTIONS; index++) begin
      action_in.edges[index] = action_e'({
        act_push[index] || act_check[index], act_attach[index] || act_check[index]
      });
    end
  end

  assign act_ready = !action_full;

  ufd_growth_fifo #(
      .WIDTH($bits(action_t)),
      .DEPTH(ACTION_DEPTH)
  ) u_actions (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (act_load),
      .push_data(action_in),
      .pop      (action_pop),
      .head     (action_head),
      .empty    (action_empty),
      .full     (action_full)
  );

  // Next attach and next push of the head visit
  always_comb begin
    for (int unsigned index = 0; index < DIRECTIONS; index++) begin
      head_attach[index] = (action_head.edges[index] == ACTION_ATTACH);
      head_push[index]   = (action_head.edges[index] == ACTION_PUSH);
      head_check[index]  = (action_head.edges[index] == ACTION_CHECK);
    end
  end

  assign attach_pending = action_empty ? '0 : head_attach & ~attach_done_q;
  assign attach_bit = lowest_bit(attach_pending);
  assign attach_dir = bit_dir(attach_bit);
  assign attach_far = far_vertex(basis, action_head.vertex, attach_dir);
  assign want_attach = (attach_pending != '0);

  assign push_pending = action_empty ? '0 : (head_push | head_check) & ~push_done_q;
  assign push_bit = lowest_bit(push_pending);
  assign push_dir = bit_dir(push_bit);
  assign push_far = far_vertex(basis, action_head.vertex, push_dir);
  assign want_push = |(push_bit & head_push);
  assign want_check = |(push_bit & head_check);

  // A neighbor may have been attached earlier in this scan, and its find must reach the forest
  // after that attach. Neighbor finds therefore wait until the attach register is empty. Attaches
  // of the same visit still pending do not matter, as they go to other vertices.
  assign attach_free = !attach_valid_q || attach.fire;
  assign find_slot_free = !find_req_valid_q || find.req_ready;
  assign find_room = find_slot_free && (find_open_q < FIND_OPEN_W'(FIND_LIMIT));
  assign neighbor_load = want_check && !push_full && find_room && !attach_valid_q;
  assign attach_step = want_attach && attach_free;
  assign push_step = (want_push && !push_full) || neighbor_load;
  assign action_pop = ((attach_pending & ~(attach_step ? attach_bit : '0)) == '0) &&
      ((push_pending & ~(push_step ? push_bit : '0)) == '0) && !action_empty;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || action_pop) begin
      attach_done_q <= '0;
      push_done_q   <= '0;
    end else begin
      if (attach_step) begin
        attach_done_q <= attach_done_q | attach_bit;
      end
      if (push_step) begin
        push_done_q <= push_done_q | push_bit;
      end
    end
  end

  // Find requests, neighbors first
  assign cand_req_ready = find_room && !neighbor_load && (cand_open < FIND_OPEN_W'(CAND_DEPTH));
  assign cand_load = cand_req_valid && cand_req_ready;
  assign find_load = neighbor_load || cand_load;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      find_req_valid_q <= 1'b0;
    end else if (find_load) begin
      find_req_valid_q <= 1'b1;
    end else if (find.req_ready) begin
      find_req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (neighbor_load) begin
      find_req_vertex_q <= push_far;
    end else if (cand_load) begin
      find_req_vertex_q <= cand_req_vertex;
    end
  end

  assign find.req_valid  = find_req_valid_q;
  assign find.req_vertex = find_req_vertex_q;

  // Open finds, counted from request to response, and candidates from request to visit
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      find_open_q <= '0;
    end else begin
      find_open_q <= find_open_q + FIND_OPEN_W'(find_load) - FIND_OPEN_W'(find.rsp_valid);
    end
  end

  assign cand_open = FIND_OPEN_W'(cand_req_ptr_q - cand_read_ptr_q);

  // Kind of each open find, oldest first: set for a neighbor, clear for a candidate. A kind
  // enters with its request, so the queue holds exactly find_open_q entries and needs no count
  // of its own. Each response shifts it down by one.
  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < FIND_LIMIT; index++) begin
      if (find_load && (find_open_q - FIND_OPEN_W'(find.rsp_valid) == FIND_OPEN_W'(index))) begin
        find_kinds_q[index] <= neighbor_load;
      end else if (find.rsp_valid) begin
        find_kinds_q[index] <= find_kinds_down[index];
      end
    end
  end

  assign find_kinds_down = find_kinds_q >> 1;
  assign rsp_neighbor = find.rsp_valid && find_kinds_q[0];
  assign rsp_cand = find.rsp_valid && !find_kinds_q[0];

  // Candidate table, a FIFO whose entries are written in two halves. The read pointer counts
  // visits and the fill pointer the entries moved into the head register, so the head keeps its
  // table entry until it is visited.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cand_req_ptr_q  <= '0;
      cand_rsp_ptr_q  <= '0;
      cand_read_ptr_q <= '0;
      cand_fill_ptr_q <= '0;
    end else begin
      if (cand_load) begin
        cand_req_ptr_q <= cand_req_ptr_q + 1'b1;
      end
      if (rsp_cand) begin
        cand_rsp_ptr_q <= cand_rsp_ptr_q + 1'b1;
      end
      if (cand_pop && cand_valid) begin
        cand_read_ptr_q <= cand_read_ptr_q + 1'b1;
      end
      if (head_load) begin
        cand_fill_ptr_q <= cand_fill_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < CAND_DEPTH; index++) begin
      if (cand_load && (cand_req_ptr_q[CAND_INDEX_W-1:0] == CAND_INDEX_W'(index))) begin
        cand_place_q[index] <= '{det: cand_req_vertex.det, last: cand_req_last};
      end
      if (rsp_cand && (cand_rsp_ptr_q[CAND_INDEX_W-1:0] == CAND_INDEX_W'(index))) begin
        cand_entry_q[index] <= '{
            root: find.rsp_root,
            active: find.rsp_parity && !find.rsp_boundary
        };
      end
    end
  end

  // Fill select as a loop, which synthesizes smaller than an array index
  always_comb begin
    cand_fill  = '0;
    cand_place = '0;
    for (int unsigned index = 0; index < CAND_DEPTH; index++) begin
      if (cand_fill_ptr_q[CAND_INDEX_W-1:0] == CAND_INDEX_W'(index)) begin
        cand_fill  = cand_entry_q[index];
        cand_place = cand_place_q[index];
      end
    end
  end

  // Head register. It takes the next entry in the cycle its root returns, straight from the
  // response when nothing older waits, so the visit starts from flops a cycle after the
  // response, as it would from the table.
  assign fill_ready = (cand_rsp_ptr_q != cand_fill_ptr_q);
  assign fill_bypass = rsp_cand && !fill_ready;
  assign head_take = !head_valid_q || cand_pop;
  assign head_load = head_take && (fill_ready || fill_bypass);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_valid_q <= 1'b0;
    end else if (head_take) begin
      head_valid_q <= fill_ready || fill_bypass;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_place_q <= cand_place;
      if (fill_ready) begin
        head_entry_q <= cand_fill;
      end else begin
        head_entry_q <= '{root: find.rsp_root, active: find.rsp_parity && !find.rsp_boundary};
      end
    end
  end

  assign cand_det    = head_place_q.det;
  assign cand_last   = head_place_q.last;
  assign cand_valid  = head_valid_q;
  assign cand_root   = head_entry_q.root;
  assign cand_active = head_entry_q.active;

  /* verilator lint_off PINCONNECTEMPTY */
  // A neighbor's root is compared with the visit's root as it returns. Both FIFOs hold at most
  // one entry per check push still in the push FIFO.
  ufd_growth_fifo #(
      .WIDTH($bits(vertex_t)),
      .DEPTH(NEIGHBOR_DEPTH)
  ) u_check_roots (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (neighbor_load),
      .push_data(action_head.root),
      .pop      (rsp_neighbor),
      .head     (check_root),
      .empty    (),
      .full     ()
  );

  ufd_growth_fifo #(
      .WIDTH(1),
      .DEPTH(NEIGHBOR_DEPTH)
  ) u_differs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (rsp_neighbor),
      .push_data(find.rsp_root != check_root),
      .pop      (push_advance && push_head.check),
      .head     (differs),
      .empty    (differs_empty),
      .full     ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // Pushes in visit order
  assign push_load = push_step;
  assign push_in   = '{fusion: '{vertex: action_head.vertex, dir: push_dir}, check: want_check};

  ufd_growth_fifo #(
      .WIDTH($bits(push_t)),
      .DEPTH(PUSH_DEPTH)
  ) u_pushes (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push_load),
      .push_data(push_in),
      .pop      (push_advance),
      .head     (push_head),
      .empty    (push_empty),
      .full     (push_full)
  );

  assign push_ready = !push_empty && (!push_head.check || !differs_empty);
  assign push_emit = !push_head.check || differs;
  assign push_advance = push_ready && (!push_emit || fusion_out.ready);

  // The FIFO head drives the queue port directly, since it holds still until it is taken
  assign fusion_out.valid = push_ready && push_emit;
  assign fusion_out.entry = push_head.fusion;

  // Attach output
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      attach_valid_q <= 1'b0;
    end else if (attach_step) begin
      attach_valid_q <= 1'b1;
    end else if (attach.fire) begin
      attach_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (attach_step) begin
      attach_vertex_q <= attach_far;
      attach_root_q <= action_head.root;
      attach_dir_q <= opposite_dir(attach_dir);
    end
  end

  assign attach.valid = attach_valid_q;
  assign attach.vertex = attach_vertex_q;
  assign attach.root = attach_root_q;
  assign attach.tree_dir = attach_dir_q;

  assign idle = action_empty && push_empty && !attach_valid_q &&
      (find_open_q == '0) && (cand_req_ptr_q == cand_read_ptr_q);

endmodule
