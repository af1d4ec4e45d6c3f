// Tree table port of the peel unit: queued seed and attach writes against walk reads
module ufd_peel_harness
  import ufd_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       basis_start,
    input logic       basis_abort,
    input basis_ctx_t ctx,
    input logic       seed_valid,
    input vertex_t    seed_vertex,
    input logic       seed_forest_ready,
    input logic       attach_valid,
    input vertex_t    attach_vertex,
    input vertex_t    attach_root,
    input dir_e       attach_dir,
    input logic       attach_forest_ready,
    input logic       union_valid,
    input edge_ref_t  union_fusion,
    input logic       near_parity,
    input logic       near_boundary,
    input logic       far_parity,
    input logic       far_boundary
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned REFERENCE_DEPTH = 8;
  localparam int unsigned REFERENCE_PTR_W = 3;
  localparam int unsigned REFERENCE_COUNT_W = 4;
  localparam int unsigned TREE_ADDR_W = $clog2(TREE_TABLE_DEPTH);

  typedef struct packed {
    vertex_t vertex;
    dir_e    dir;
  } tree_write_t;

  ufd_ctrl_if ctrl ();
  ufd_seed_if seed_in ();
  ufd_attach_if attach_in ();
  ufd_union_if union_in ();
  ufd_toggle_if toggle_out ();

  assign ctrl.ctx = ctx;
  assign ctrl.basis_start = basis_start;
  assign ctrl.basis_abort = basis_abort;
  assign seed_in.valid = seed_valid;
  assign seed_in.vertex = seed_vertex;
  assign seed_in.forest_ready = seed_forest_ready;
  assign attach_in.valid = attach_valid;
  assign attach_in.vertex = attach_vertex;
  assign attach_in.root = attach_root;
  assign attach_in.tree_dir = attach_dir;
  assign attach_in.forest_ready = attach_forest_ready;
  assign union_in.valid = union_valid;
  assign union_in.fusion = union_fusion;
  assign union_in.near_parity = near_parity;
  assign union_in.near_boundary = near_boundary;
  assign union_in.far_parity = far_parity;
  assign union_in.far_boundary = far_boundary;

  ufd_peel u_peel (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl      (ctrl),
      .seed_in   (seed_in),
      .attach_in (attach_in),
      .union_in  (union_in),
      .toggle_out(toggle_out)
  );

  // Start in reset
  logic started;
  logic checking;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  assign checking = started && rst_n;

  // The context holds for the whole basis
  basis_ctx_t ctx_q;

  always_ff @(posedge clk) begin
    ctx_q <= ctx;
  end

  always_comb begin
    if (checking && !basis_start) begin
      assume (ctx == ctx_q);
    end
  end

  // Reference write queue, deeper than the unit's own so that an overflow shows
  tree_write_t                         queued      [REFERENCE_DEPTH];
  logic        [  REFERENCE_PTR_W-1:0] queue_head;
  logic        [  REFERENCE_PTR_W-1:0] queue_tail;
  logic        [REFERENCE_COUNT_W-1:0] queue_count;
  logic                                accept;
  tree_write_t                         accepted;
  logic                                port_write;
  logic                                port_read;
  logic                                retire;
  tree_write_t                         oldest;

  assign accept = seed_in.fire || attach_in.fire;
  assign accepted = seed_in.fire ?
      '{vertex: seed_vertex, dir: DIR_NONE}
      : '{vertex: attach_vertex, dir: attach_dir};
  assign port_write = u_peel.u_tree_table.en && u_peel.u_tree_table.we;
  assign port_read = u_peel.u_tree_table.en && !u_peel.u_tree_table.we;
  assign retire = port_write && (queue_count != '0);
  assign oldest = queued[queue_head];

  always_ff @(posedge clk) begin
    if (accept) begin
      queued[queue_tail] <= accepted;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || basis_abort) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      queue_head  <= queue_head + REFERENCE_PTR_W'(retire);
      queue_tail  <= queue_tail + REFERENCE_PTR_W'(accept);
      queue_count <= queue_count + REFERENCE_COUNT_W'(accept) - REFERENCE_COUNT_W'(retire);
    end
  end

  // Word and field of the oldest queued write
  logic [TREE_ADDR_W-1:0] oldest_word;
  logic [TREE_WORD_W-1:0] oldest_mask;
  logic [TREE_WORD_W-1:0] oldest_data;

  assign oldest_word = TREE_ADDR_W'(oldest.vertex >> 1);
  assign oldest_mask = oldest.vertex.det[0] ? 8'h70 : 8'h07;
  assign oldest_data = {2{4'(oldest.dir)}};

  // A read may not hit a word with any write still queued
  logic read_hits_queued;

  always_comb begin
    read_hits_queued = 1'b0;
    for (int index = 0; index < REFERENCE_DEPTH; index++) begin
      if ((REFERENCE_COUNT_W'(index) < queue_count) &&
          (TREE_ADDR_W'(queued[REFERENCE_PTR_W'(queue_head + REFERENCE_PTR_W'(index))].vertex >> 1)
           == u_peel.u_tree_table.addr)) begin
        read_hits_queued = 1'b1;
      end
    end
  end

  // Properties
  always_comb begin
    if (checking) begin
      assert (queue_count <= REFERENCE_COUNT_W'(FIFO_DEPTH));
      if (port_read) begin
        assert (!read_hits_queued);
      end
      if (queue_count != '0) begin
        assert (port_write);
        assert (u_peel.u_tree_table.addr == oldest_word);
        assert (u_peel.u_tree_table.wmask == oldest_mask);
        assert ((u_peel.u_tree_table.wdata & oldest_mask) == (oldest_data & oldest_mask));
      end
    end
  end

endmodule
