// Fusion queue of 256 entries in one single-port RAM, with a small prefetch buffer on the pop
// side so that the head is always presented while the queue holds anything. Pushes fill the
// buffer directly while the RAM part is empty, and spill into the RAM after that. Pops refill
// the buffer from the RAM ahead of need, which keeps up with one pop per cycle.
module ufd_fusion_queue
  import ufd_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          ufd_ctrl_if.queue    ctrl,
          ufd_fusion_if.sink   match_in,
          ufd_fusion_if.sink   scan_in,
          ufd_fusion_if.source pop
);

  localparam int unsigned ENTRY_W = $bits(edge_ref_t);
  localparam int unsigned PREFETCH_DEPTH = 2;
  localparam int unsigned PREFETCH_INDEX_W = $clog2(PREFETCH_DEPTH);
  localparam int unsigned COUNT_W = FUSION_PTR_W + 1;
  localparam logic [COUNT_W-1:0] CAPACITY = COUNT_W'(FUSION_QUEUE_DEPTH);
  localparam logic [ENTRY_W-1:0] FULL_MASK = '1;
  localparam logic [PREFETCH_INDEX_W:0] PREFETCH_LIMIT = (PREFETCH_INDEX_W + 1)'(PREFETCH_DEPTH);

  typedef logic [PREFETCH_INDEX_W:0] prefetch_count_t;

  logic                                   flush;

  // Push side
  logic                                   push_valid;
  edge_ref_t                              push_entry;
  logic                                   push_fire;
  logic                                   push_bypass;
  logic                                   push_store;
  logic                                   full;
  logic            [         COUNT_W-1:0] count_q;

  // RAM part
  logic                                   mem_en;
  logic                                   mem_we;
  logic            [    FUSION_PTR_W-1:0] mem_addr;
  logic            [         ENTRY_W-1:0] mem_rdata;
  logic            [    FUSION_PTR_W-1:0] write_ptr_q;
  logic            [    FUSION_PTR_W-1:0] read_ptr_q;
  logic            [         COUNT_W-1:0] stored_q;
  logic                                   fetch;

  // Prefetch path: read in flight, landing register, buffer
  logic                                   fetch_pending_q;
  logic                                   landing_valid_q;
  edge_ref_t                              landing_entry_q;
  edge_ref_t                              buffer            [PREFETCH_DEPTH];
  logic            [PREFETCH_INDEX_W-1:0] buffer_head_q;
  prefetch_count_t                        buffer_count_q;
  prefetch_count_t                        buffer_after_pop;
  prefetch_count_t                        prefetched;
  logic                                   pop_fire;
  logic                                   pop_from_buffer;
  logic                                   pop_from_landing;
  logic                                   landing_to_buffer;
  logic                                   buffer_append;
  edge_ref_t                              append_entry;

  assign flush = ctrl.basis_start || ctrl.basis_abort;

  // One push port at a time, and match_in wins if both ever show up together
  assign full = count_q == CAPACITY;
  assign match_in.ready = !flush && !full;
  assign scan_in.ready = !flush && !full && !match_in.valid;
  assign push_valid = match_in.valid || scan_in.valid;
  assign push_entry = match_in.valid ? match_in.entry : scan_in.entry;
  assign push_fire = push_valid && !flush && !full;
  assign ctrl.queue_overflow = push_valid && full;

  // Head of the queue
  assign pop.valid = (buffer_count_q != 0) || landing_valid_q;
  assign pop.entry = (buffer_count_q != 0) ? buffer[buffer_head_q] : landing_entry_q;
  assign pop_fire = pop.valid && pop.ready && !flush;
  assign pop_from_buffer = pop_fire && (buffer_count_q != 0);
  assign pop_from_landing = pop_fire && (buffer_count_q == 0);
  assign buffer_after_pop = buffer_count_q - prefetch_count_t'(pop_from_buffer);

  // A push skips the RAM only while nothing older is still in it or on the way out of it
  assign push_bypass = push_fire && (stored_q == 0) && !fetch_pending_q && !landing_valid_q
      && (buffer_after_pop < PREFETCH_LIMIT);
  assign push_store = push_fire && !push_bypass;

  // Refill whenever the prefetch path has room and the port is not taking a push
  assign prefetched = buffer_after_pop + prefetch_count_t'(landing_valid_q && !pop_from_landing)
      + prefetch_count_t'(fetch_pending_q);
  assign fetch = !flush && !push_store && (stored_q != 0) && (prefetched < PREFETCH_LIMIT);

  assign mem_en = push_store || fetch;
  assign mem_we = push_store;
  assign mem_addr = push_store ? write_ptr_q : read_ptr_q;

  ufd_sram_sp #(
      .DEPTH(FUSION_QUEUE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_queue_ram (
      .clk  (clk),
      .en   (mem_en),
      .we   (mem_we),
      .addr (mem_addr),
      .wdata(push_entry),
      .wmask(FULL_MASK),
      .rdata(mem_rdata)
  );

  // Counts and pointers
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      count_q <= '0;
      stored_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
    end else begin
      count_q  <= count_q + COUNT_W'(push_fire) - COUNT_W'(pop_fire);
      stored_q <= stored_q + COUNT_W'(push_store) - COUNT_W'(fetch);
      if (push_store) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (fetch) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  // Read data is registered as it arrives, before it goes anywhere else
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fetch_pending_q <= 1'b0;
      landing_valid_q <= 1'b0;
    end else begin
      fetch_pending_q <= fetch;
      landing_valid_q <= fetch_pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_pending_q) begin
      landing_entry_q <= mem_rdata;
    end
  end

  // Prefetch buffer. The landing entry and a bypassing push never arrive in the same cycle.
  assign landing_to_buffer = landing_valid_q && !pop_from_landing;
  assign buffer_append = landing_to_buffer || push_bypass;
  assign append_entry = landing_to_buffer ? landing_entry_q : push_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      buffer_head_q  <= '0;
      buffer_count_q <= '0;
    end else begin
      if (pop_from_buffer) begin
        buffer_head_q <= buffer_head_q + 1'b1;
      end
      buffer_count_q <= buffer_after_pop + prefetch_count_t'(buffer_append);
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_append) begin
      buffer[buffer_head_q+PREFETCH_INDEX_W'(buffer_count_q)] <= append_entry;
    end
  end

endmodule
