// Union-find forest over the vertex table, with the serialized union drain and the active count.
// Seeds and attaches write their words directly, and finds walk the table through a pool of
// eight slots that share one read pipeline, answer in request order and split paths with writes
// in spare port cycles. The drain walks the two ends of each fusion in the first two slots and
// decides the union once both roots are known. Its two root writes wait in registers while the
// next fusion's reads use the port, and those reads see them by forwarding.
module ufd_forest
  import ufd_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          ufd_ctrl_if.forest   ctrl,
          ufd_seed_if.forest   seed_in,
          ufd_attach_if.forest attach_in,
          ufd_find_if.server   find,
          ufd_fusion_if.sink   fusion_in,
          ufd_union_if.source  union_out
);

  localparam int unsigned FIND_SLOTS = 8;
  localparam int unsigned FIND_INDEX_W = $clog2(FIND_SLOTS);
  localparam int unsigned SPLIT_DEPTH = 2;
  localparam int unsigned KNOWN_ROOTS = 2;
  localparam int unsigned SPLIT_INDEX_W = $clog2(SPLIT_DEPTH);
  localparam logic [FIND_INDEX_W:0] SLOT_LIMIT = (FIND_INDEX_W + 1)'(FIND_SLOTS);
  localparam logic [FIND_INDEX_W-1:0] NEAR_SLOT = FIND_INDEX_W'(0);
  localparam logic [FIND_INDEX_W-1:0] FAR_SLOT = FIND_INDEX_W'(1);
  localparam logic [SPLIT_INDEX_W:0] SPLIT_LIMIT = (SPLIT_INDEX_W + 1)'(SPLIT_DEPTH);

  typedef logic [VERTEX_WORD_W-1:0] word_t;
  typedef logic [FIND_INDEX_W-1:0] slot_index_t;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_READ,
    SLOT_WAIT,
    SLOT_DONE
  } slot_state_e;

  typedef struct packed {
    logic [RANK_W-1:0] rank;
    logic              parity;
    logic              boundary;
  } root_info_t;

  // A slot walks toward the root from vertex, which is the root once the slot is done
  typedef struct packed {
    slot_state_e state;
    vertex_t     vertex;
    root_info_t  info;
  } find_slot_t;

  typedef struct packed {
    vertex_t target;
    vertex_t parent;
  } split_t;

  typedef struct packed {
    logic       valid;
    vertex_t    vertex;
    root_info_t info;
  } known_root_t;

  typedef enum logic [1:0] {
    FUSION_EMPTY,
    FUSION_FIND_FAR,
    FUSION_UNITE
  } fusion_phase_e;

  localparam word_t BOUNDARY_WORD = root_word('0, 1'b0, 1'b1);
  localparam word_t FULL_MASK = '1;

  logic flush;

  // Vertex table port
  logic mem_en;
  logic mem_we;
  vertex_t mem_addr;
  word_t mem_wdata;
  word_t mem_rdata;

  logic write_now;
  vertex_t write_addr;
  word_t write_data;
  logic read_now;
  vertex_t read_addr;

  // Find slots
  find_slot_t slots[FIND_SLOTS];
  slot_index_t head_q;
  slot_index_t tail_q;
  logic [FIND_INDEX_W:0] occupancy_q;
  logic alloc;
  slot_index_t alloc_slot;
  vertex_t alloc_vertex;
  logic find_accept;
  logic find_respond;
  logic drain_release;
  logic [1:0] release_count;

  logic [FIND_SLOTS-1:0] read_mask;
  logic [FIND_SLOTS-1:0] read_upper;
  logic slot_read_any;
  slot_index_t slot_read_pick;
  logic slot_grant;
  logic bypass_grant;
  logic direct_grant;

  // Read pipeline: address cycle, data cycle, then the step on the registered word. A read that
  // follows straight on from a step carries the vertex it came from, for path splitting.
  logic issue_valid_q;
  slot_index_t issue_slot_q;
  vertex_t issue_vertex_q;
  logic issue_has_child_q;
  vertex_t issue_child_q;
  logic word_valid_q;
  slot_index_t word_slot_q;
  vertex_t word_vertex_q;
  logic word_has_child_q;
  vertex_t word_child_q;
  word_t word_raw_q;
  logic last_write_hit_q;
  word_t last_write_data_q;

  word_t step_word;
  logic step_valid;
  logic step_root;
  vertex_t step_parent;
  root_info_t step_info;
  logic step_continue;
  logic step_known;
  logic known_found;
  root_info_t known_info;
  known_root_t known_q[KNOWN_ROOTS];

  // Path splitting writes
  split_t split_queue[SPLIT_DEPTH];
  logic [SPLIT_INDEX_W-1:0] split_head_q;
  logic [SPLIT_INDEX_W:0] split_count_q;
  logic split_request;
  logic split_full;
  logic split_grant;
  logic split_urgent;
  logic split_idle;
  logic split_push;
  split_t split_front;

  // Drain
  logic drain_running_q;
  fusion_phase_e phase_q;
  edge_ref_t current_fusion_q;
  logic fusion_pop;
  vertex_t current_far;
  logic start_ready;
  logic start_near;
  logic submit_far;
  logic drain_idle;

  // Union of the two roots in the drain slots
  vertex_t near_root;
  root_info_t near_info;
  vertex_t far_root;
  root_info_t far_info;
  logic both_done;
  logic unite_ready;
  logic same_root;
  logic drop_go;
  logic union_go;
  logic far_wins;
  vertex_t winner_vertex;
  vertex_t loser_vertex;
  root_info_t merged_info;
  logic loser_pending_q;
  vertex_t loser_vertex_q;
  logic loser_hit_q;
  logic winner_hit_q;
  logic winner_pending_q;
  vertex_t winner_vertex_q;
  root_info_t winner_info_q;
  word_t loser_word;
  word_t winner_word;
  logic loser_grant;
  logic winner_grant;
  logic late_write;
  vertex_t late_addr;
  logic write_hit;
  logic late_hit;
  word_t late_data;

  // Union output and active count
  logic union_valid_q;
  edge_ref_t union_fusion_q;
  logic union_near_parity_q;
  logic union_near_boundary_q;
  logic union_far_parity_q;
  logic union_far_boundary_q;
  logic [CLUSTER_COUNT_W-1:0] active_q;
  logic near_active;
  logic far_active;
  logic merged_active;
  logic revived_q;

  assign flush = ctrl.basis_abort;

  ufd_sram_sp #(
      .DEPTH(VERTEX_TABLE_DEPTH),
      .WIDTH(VERTEX_WORD_W)
  ) u_vertex_table (
      .clk  (clk),
      .en   (mem_en),
      .we   (mem_we),
      .addr (mem_addr),
      .wdata(mem_wdata),
      .wmask(FULL_MASK),
      .rdata(mem_rdata)
  );

  // Seed and attach acceptance
  assign seed_in.forest_ready = !flush && !ctrl.basis_start;
  assign attach_in.forest_ready = !flush && !ctrl.basis_start && !seed_in.valid;

  // Step on the registered word. Writes of this and the previous cycle are forwarded, and so
  // are the union writes still waiting for the port.
  assign loser_word = child_word(winner_vertex_q);
  assign winner_word = root_word(winner_info_q.rank, winner_info_q.parity, winner_info_q.boundary);

  always_comb begin
    step_word = word_raw_q;
    if (last_write_hit_q) begin
      step_word = last_write_data_q;
    end
    if (write_now && (write_addr == word_vertex_q)) begin
      step_word = write_data;
    end
    if (loser_pending_q && loser_hit_q) begin
      step_word = loser_word;
    end
    if (winner_pending_q && winner_hit_q) begin
      step_word = winner_word;
    end
  end

  assign step_valid = word_valid_q && !flush;
  assign step_root = word_is_root(step_word);
  assign step_parent = word_parent(step_word);
  assign step_info = '{
          rank: word_rank(step_word),
          parity: word_parity(step_word),
          boundary: word_boundary(step_word)
      };
  assign step_continue = step_valid && !step_root && !step_known;
  assign split_request = step_continue && word_has_child_q;

  // Roots found since the last union. Most cluster vertices hang straight from their root, so a
  // parent that is a known root ends the walk without reading it.
  always_comb begin
    known_found = 1'b0;
    known_info  = '0;
    for (int i = 0; i < int'(KNOWN_ROOTS); i++) begin
      if (known_q[i].valid && (known_q[i].vertex == step_parent)) begin
        known_found = 1'b1;
        known_info  = known_q[i].info;
      end
    end
  end

  assign step_known = step_valid && !step_root && known_found;

  // A union changes roots, so every entry goes, including one found in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n || flush || ctrl.basis_start || union_go) begin
      for (int i = 0; i < int'(KNOWN_ROOTS); i++) begin
        known_q[i].valid <= 1'b0;
      end
    end else if (step_valid && step_root && !(known_q[0].valid
                 && (known_q[0].vertex == word_vertex_q))) begin
      for (int i = 1; i < int'(KNOWN_ROOTS); i++) begin
        known_q[i] <= known_q[i-1];
      end
      known_q[0] <= '{valid: 1'b1, vertex: word_vertex_q, info: step_info};
    end
  end

  // Oldest slot waiting for a read: the first one at or after the head, else the first one
  always_comb begin
    for (int i = 0; i < int'(FIND_SLOTS); i++) begin
      read_mask[i]  = slots[i].state == SLOT_READ;
      read_upper[i] = read_mask[i] && (slot_index_t'(i) >= head_q);
    end
    slot_read_any  = |read_mask;
    slot_read_pick = '0;
    for (int i = int'(FIND_SLOTS) - 1; i >= 0; i--) begin
      if (read_mask[i]) begin
        slot_read_pick = slot_index_t'(i);
      end
    end
    for (int i = int'(FIND_SLOTS) - 1; i >= 0; i--) begin
      if (read_upper[i]) begin
        slot_read_pick = slot_index_t'(i);
      end
    end
  end

  // Port writes, highest priority first
  assign split_full  = split_count_q == SPLIT_LIMIT;
  assign split_front = split_queue[split_head_q];

  always_comb begin
    write_now = 1'b0;
    write_addr = BOUNDARY_VERTEX;
    write_data = BOUNDARY_WORD;
    write_hit = (issue_vertex_q == BOUNDARY_VERTEX);
    split_urgent = 1'b0;
    if (flush) begin
      write_now = 1'b0;
    end else if (ctrl.basis_start) begin
      write_now = 1'b1;
    end else if (seed_in.fire) begin
      write_now  = 1'b1;
      write_addr = seed_in.vertex;
      write_data = root_word('0, 1'b1, 1'b0);
      write_hit  = (issue_vertex_q == seed_in.vertex);
    end else if (attach_in.fire) begin
      write_now  = 1'b1;
      write_addr = attach_in.vertex;
      write_data = child_word(attach_in.root);
      write_hit  = (issue_vertex_q == attach_in.vertex);
    end else if (split_full) begin
      write_now = 1'b1;
      write_addr = split_front.target;
      write_data = child_word(split_front.parent);
      write_hit = (issue_vertex_q == split_front.target);
      split_urgent = 1'b1;
    end
  end

  // Reads take the cycles left over, then the union writes. A slot being allocated reads in the
  // same cycle when no older slot waits. A splitting write that is not urgent waits for a cycle
  // without a step, so that the step never needs it forwarded.
  always_comb begin
    bypass_grant = 1'b0;
    slot_grant = 1'b0;
    direct_grant = 1'b0;
    loser_grant = 1'b0;
    winner_grant = 1'b0;
    split_idle = 1'b0;
    read_now = 1'b0;
    read_addr = step_parent;
    if (flush || write_now) begin
      read_now = 1'b0;
    end else if (step_continue) begin
      bypass_grant = 1'b1;
      read_now = 1'b1;
    end else if (slot_read_any) begin
      slot_grant = 1'b1;
      read_now   = 1'b1;
      read_addr  = slots[slot_read_pick].vertex;
    end else if (alloc) begin
      direct_grant = 1'b1;
      read_now = 1'b1;
      read_addr = alloc_vertex;
    end else if (loser_pending_q) begin
      loser_grant = 1'b1;
    end else if (winner_pending_q) begin
      winner_grant = 1'b1;
    end else if (!step_valid && (split_count_q != 0)) begin
      split_idle = 1'b1;
    end
  end

  assign split_grant = split_urgent || split_idle;

  assign late_write = loser_grant || winner_grant || split_idle;
  assign late_addr = loser_grant ? loser_vertex_q : winner_grant ? winner_vertex_q :
      split_front.target;

  // Each address is compared with the issued read before the grants settle, so the write-hit
  // register only waits for the grant select and not for a compare behind it
  assign late_hit = loser_grant ? (issue_vertex_q == loser_vertex_q) :
      winner_grant ? (issue_vertex_q == winner_vertex_q) : (issue_vertex_q == split_front.target);
  assign late_data = loser_grant ? loser_word : winner_grant ? winner_word : child_word(
      split_front.parent
  );

  always_comb begin
    mem_en = write_now || read_now || late_write;
    mem_we = write_now || late_write;
    mem_addr = read_addr;
    mem_wdata = write_data;
    if (write_now) begin
      mem_addr = write_addr;
    end else if (late_write) begin
      mem_addr  = late_addr;
      mem_wdata = late_data;
    end
  end

  // Read pipeline registers. Their payload loads in every cycle and counts only under its valid
  // bit. A write is matched against the word that steps in the next cycle here already, to keep
  // the compare off the step's path.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      issue_valid_q <= 1'b0;
      word_valid_q <= 1'b0;
      last_write_hit_q <= 1'b0;
    end else begin
      issue_valid_q <= read_now;
      word_valid_q <= issue_valid_q;
      last_write_hit_q <= write_now ? write_hit : (late_write && late_hit);
    end
  end

  always_ff @(posedge clk) begin
    issue_slot_q <= bypass_grant ? word_slot_q : direct_grant ? alloc_slot : slot_read_pick;
    issue_vertex_q <= read_addr;
    issue_has_child_q <= bypass_grant;
    issue_child_q <= word_vertex_q;
    word_slot_q <= issue_slot_q;
    word_vertex_q <= issue_vertex_q;
    word_has_child_q <= issue_has_child_q;
    word_child_q <= issue_child_q;
    word_raw_q <= mem_rdata;
    last_write_data_q <= mem_wdata;
  end

  // Slot allocation: finds from growth during a scan, the two ends of a fusion in a drain. The
  // drain never overlaps finds, so its ends always take the first two slots and the find
  // pointers stand still meanwhile.
  assign find.req_ready = !flush && !drain_running_q && (occupancy_q < SLOT_LIMIT);
  assign find_accept = find.req_valid && find.req_ready;
  assign alloc = find_accept || start_near || submit_far;
  assign alloc_slot = find_accept ? tail_q : submit_far ? FAR_SLOT : NEAR_SLOT;
  assign alloc_vertex = find_accept ? find.req_vertex : submit_far ? current_far :
      fusion_in.entry.vertex;

  // Responses leave from the head slot in request order, and only while no fusion is under way
  assign find.rsp_valid = !flush && (slots[head_q].state == SLOT_DONE) && (phase_q == FUSION_EMPTY);
  assign find.rsp_root = slots[head_q].vertex;
  assign find.rsp_parity = slots[head_q].info.parity;
  assign find.rsp_boundary = slots[head_q].info.boundary;
  assign find_respond = find.rsp_valid;
  assign drain_release = drop_go || union_go;
  assign release_count = find_respond ? 2'd1 : drain_release ? 2'd2 : 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int i = 0; i < int'(FIND_SLOTS); i++) begin
        slots[i].state <= SLOT_FREE;
      end
      head_q <= '0;
      tail_q <= '0;
      occupancy_q <= '0;
    end else begin
      if (slot_grant) begin
        slots[slot_read_pick].state <= SLOT_WAIT;
      end

      if (step_valid) begin
        if (step_root) begin
          slots[word_slot_q].state <= SLOT_DONE;
          slots[word_slot_q].info  <= step_info;
        end else if (step_known) begin
          slots[word_slot_q].state  <= SLOT_DONE;
          slots[word_slot_q].vertex <= step_parent;
          slots[word_slot_q].info   <= known_info;
        end else begin
          slots[word_slot_q].state  <= bypass_grant ? SLOT_WAIT : SLOT_READ;
          slots[word_slot_q].vertex <= step_parent;
        end
      end

      if (find_respond) begin
        slots[head_q].state <= SLOT_FREE;
        head_q <= head_q + 1'b1;
      end
      if (drain_release) begin
        slots[NEAR_SLOT].state <= SLOT_FREE;
        slots[FAR_SLOT].state  <= SLOT_FREE;
      end

      if (alloc) begin
        slots[alloc_slot].state  <= direct_grant ? SLOT_WAIT : SLOT_READ;
        slots[alloc_slot].vertex <= alloc_vertex;
      end
      if (find_accept) begin
        tail_q <= tail_q + 1'b1;
      end

      occupancy_q <= occupancy_q + (FIND_INDEX_W + 1)'(alloc) - (FIND_INDEX_W + 1)'(release_count);
    end
  end

  // Splitting queue. A request that finds it full is dropped, which only leaves a longer path.
  assign split_push = split_request && (!split_full || split_grant);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || ctrl.basis_start) begin
      split_head_q  <= '0;
      split_count_q <= '0;
    end else begin
      if (split_grant) begin
        split_head_q <= split_head_q + 1'b1;
      end
      split_count_q <= split_count_q + (SPLIT_INDEX_W + 1)'(split_push)
          - (SPLIT_INDEX_W + 1)'(split_grant);
    end
  end

  always_ff @(posedge clk) begin
    if (split_push) begin
      split_queue[split_head_q+SPLIT_INDEX_W'(split_count_q)] <= '{
          target: word_child_q,
          parent: step_parent
      };
    end
  end

  // Drain: each fusion starts straight from the head of the queue
  assign fusion_in.ready = start_ready;
  assign fusion_pop = fusion_in.valid && fusion_in.ready;

  // Far end of the fusion under way, needed in the cycle after its near end starts
  ufd_forest_edge_end u_edge_end (
      .basis  (ctrl.ctx.basis),
      .layers (ctrl.ctx.layers),
      .vertex (current_fusion_q.vertex),
      .dir    (current_fusion_q.dir),
      .far_end(current_far)
  );

  // The drain slots hold the near and far ends once both walks are done
  assign near_root = slots[NEAR_SLOT].vertex;
  assign near_info = slots[NEAR_SLOT].info;
  assign far_root = slots[FAR_SLOT].vertex;
  assign far_info = slots[FAR_SLOT].info;
  assign both_done = (slots[NEAR_SLOT].state == SLOT_DONE) && (slots[FAR_SLOT].state == SLOT_DONE);
  assign unite_ready = !flush && !ctrl.basis_start && (phase_q == FUSION_UNITE) && both_done;
  assign same_root = near_root == far_root;
  assign drop_go = unite_ready && same_root;
  assign union_go = unite_ready && !same_root && !union_valid_q && !loser_pending_q
      && !winner_pending_q;

  // Higher rank wins, and on a tie the far end's root becomes the parent
  assign far_wins = far_info.rank >= near_info.rank;
  assign winner_vertex = far_wins ? far_root : near_root;
  assign loser_vertex = far_wins ? near_root : far_root;
  assign merged_info = '{
          rank:
          (
          far_info.rank == near_info.rank
          ) ?
          far_info.rank + 1'b1
          :
          far_wins
          ?
          far_info.rank
          :
          near_info.rank,
          parity: near_info.parity ^ far_info.parity,
          boundary: near_info.boundary || far_info.boundary
      };

  // The next fusion's near find may start in the cycle of a union
  assign start_ready = !flush && drain_running_q
      && (((phase_q == FUSION_EMPTY) && (occupancy_q == 0)) || drop_go || union_go);
  assign start_near = fusion_pop;
  assign submit_far = !flush && (phase_q == FUSION_FIND_FAR);
  assign drain_idle = drain_running_q && (phase_q == FUSION_EMPTY)
      && !fusion_in.valid && !union_valid_q && !loser_pending_q && !winner_pending_q
      && (occupancy_q == 0);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      drain_running_q <= 1'b0;
      phase_q <= FUSION_EMPTY;
      loser_pending_q <= 1'b0;
      winner_pending_q <= 1'b0;
    end else begin
      if (ctrl.drain_start) begin
        drain_running_q <= 1'b1;
      end else if (drain_idle) begin
        drain_running_q <= 1'b0;
      end

      if (start_near) begin
        phase_q <= FUSION_FIND_FAR;
      end else if (submit_far) begin
        phase_q <= FUSION_UNITE;
      end else if (drop_go || union_go) begin
        phase_q <= FUSION_EMPTY;
      end

      if (union_go) begin
        loser_pending_q  <= 1'b1;
        winner_pending_q <= 1'b1;
      end else begin
        if (loser_grant) begin
          loser_pending_q <= 1'b0;
        end
        if (winner_grant) begin
          winner_pending_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_near) begin
      current_fusion_q <= fusion_in.entry;
    end
    if (union_go) begin
      loser_vertex_q  <= loser_vertex;
      winner_vertex_q <= winner_vertex;
      winner_info_q   <= merged_info;
    end
    loser_hit_q  <= (union_go ? loser_vertex : loser_vertex_q) == issue_vertex_q;
    winner_hit_q <= (union_go ? winner_vertex : winner_vertex_q) == issue_vertex_q;
  end

  assign ctrl.drain_done = drain_idle;

  // Applied fusions to the peel unit
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      union_valid_q <= 1'b0;
    end else if (union_go) begin
      union_valid_q <= 1'b1;
    end else if (union_out.ready) begin
      union_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (union_go) begin
      union_fusion_q <= current_fusion_q;
      union_near_parity_q <= near_info.parity;
      union_near_boundary_q <= near_info.boundary;
      union_far_parity_q <= far_info.parity;
      union_far_boundary_q <= far_info.boundary;
    end
  end

  assign union_out.valid = union_valid_q && !flush;
  assign union_out.fusion = union_fusion_q;
  assign union_out.near_parity = union_near_parity_q;
  assign union_out.near_boundary = union_near_boundary_q;
  assign union_out.far_parity = union_far_parity_q;
  assign union_out.far_boundary = union_far_boundary_q;

  // Active clusters: odd parity without the boundary
  assign near_active = near_info.parity && !near_info.boundary;
  assign far_active = far_info.parity && !far_info.boundary;
  assign merged_active = merged_info.parity && !merged_info.boundary;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.basis_start) begin
      active_q <= '0;
    end else if (!flush) begin
      active_q <= active_q + CLUSTER_COUNT_W'(seed_in.fire)
          + CLUSTER_COUNT_W'(union_go && merged_active)
          - CLUSTER_COUNT_W'(union_go && near_active) - CLUSTER_COUNT_W'(union_go && far_active);
    end
  end

  assign ctrl.active_clusters = active_q;

  // Revival: an even cluster without B joins an odd one without B, so growth drops its skip marks
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      revived_q <= 1'b0;
    end else begin
      revived_q <= union_go && (near_info.parity != far_info.parity) && !near_info.boundary
          && !far_info.boundary;
    end
  end

  assign ctrl.cluster_revived = revived_q;

endmodule
