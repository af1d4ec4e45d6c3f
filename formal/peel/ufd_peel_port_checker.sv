// Tree table port of the peel unit against a reference queue of seed and attach writes
module ufd_peel_port_checker
  import ufd_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      basis_abort,
    input logic                      seed_fire,
    input vertex_t                   seed_vertex,
    input logic                      attach_fire,
    input vertex_t                   attach_vertex,
    input dir_e                      attach_dir,
    input logic                      table_en,
    input logic                      table_we,
    input vertex_t                   table_vertex,
    input logic    [TREE_WORD_W-1:0] table_wdata,
    input logic    [TREE_WORD_W-1:0] table_wmask
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned TREE_ADDR_W = $clog2(TREE_TABLE_DEPTH);

  typedef struct packed {
    vertex_t vertex;
    dir_e    dir;
  } tree_write_t;

  tree_write_t                   queued           [$];
  tree_write_t                   oldest;
  logic                          port_write;
  logic                          port_read;
  logic        [TREE_ADDR_W-1:0] table_word;
  logic        [TREE_WORD_W-1:0] oldest_mask;
  logic        [TREE_WORD_W-1:0] oldest_data;
  logic                          read_hits_queued;
  int unsigned                   queue_count;

  assign port_write = table_en && table_we;
  assign port_read  = table_en && !table_we;
  assign table_word = TREE_ADDR_W'(table_vertex >> 1);
  always_comb begin
    queue_count = unsigned'(queued.size());
    oldest = (queued.size() != 0) ? queued[0] : '0;
  end

  assign oldest_mask = oldest.vertex.det[0] ? 8'h70 : 8'h07;
  assign oldest_data = {2{4'(oldest.dir)}};

  always_comb begin
    read_hits_queued = 1'b0;
    foreach (queued[index]) begin
      if (TREE_ADDR_W'(queued[index].vertex >> 1) == table_word) begin
        read_hits_queued = 1'b1;
      end
    end
  end

  // Reference write queue, emptied by an abort like the unit's own
  always @(posedge clk) begin
    if (!rst_n || basis_abort) begin
      queued.delete();
    end else begin
      if (port_write && (queued.size() != 0)) begin
        void'(queued.pop_front());
      end
      if (seed_fire) begin
        queued.push_back('{vertex: seed_vertex, dir: DIR_NONE});
      end else if (attach_fire) begin
        queued.push_back('{vertex: attach_vertex, dir: attach_dir});
      end
    end
  end

  property p_fifo_bound;
    @(posedge clk) disable iff (!rst_n) queue_count <= FIFO_DEPTH;
  endproperty

  property p_read_after_queued_writes;
    @(posedge clk) disable iff (!rst_n) port_read |-> !read_hits_queued;
  endproperty

  property p_queued_write_next;
    @(posedge clk) disable iff (!rst_n)
      queue_count != 0 |-> port_write && table_word == TREE_ADDR_W'(oldest.vertex >> 1)
          && table_wmask == oldest_mask
          && (table_wdata & oldest_mask) == (oldest_data & oldest_mask);
  endproperty

  a_fifo_bound :
  assert property (p_fifo_bound)
  else $error("TEST FAILED: peel write FIFO overflow");

  a_read_after_queued_writes :
  assert property (p_read_after_queued_writes)
  else $error("TEST FAILED: tree table read ahead of a queued write");

  a_queued_write_next :
  assert property (p_queued_write_next)
  else $error("TEST FAILED: tree table write out of order");

endmodule

bind ufd_peel ufd_peel_port_checker u_peel_port_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .basis_abort  (ctrl.basis_abort),
    .seed_fire    (seed_in.fire),
    .seed_vertex  (seed_in.vertex),
    .attach_fire  (attach_in.fire),
    .attach_vertex(attach_in.vertex),
    .attach_dir   (attach_in.tree_dir),
    .table_en     (table_en),
    .table_we     (table_we),
    .table_vertex (table_vertex),
    .table_wdata  (table_wdata),
    .table_wmask  (table_wmask)
);
