// Unit testbench of ufd_growth, checked step by step against the reference model's trace
/* verilator lint_off BLKSEQ */
// The behavioral forest and queue update their own state at once inside clocked blocks
module tb;
  import ufd_pkg::*;

  import "DPI-C" function void ufd_model_set_cfg(
    input int weight_space,
    input int weight_time,
    input int weight_bound,
    input int predecoder_en
  );
  import "DPI-C" function void ufd_model_load_layer(
    input int layer,
    input bit [63:0] row
  );
  import "DPI-C" function int ufd_model_decode_basis(
    input int basis,
    input int layers,
    input int open_top
  );
  import "DPI-C" function int ufd_model_trace_next(
    output int kind,
    output int vertex,
    output int dir,
    output int arg
  );
  import "DPI-C" function void ufd_noise_experiment(
    input int  seed,
    input int  rounds,
    input real p,
    input real q
  );
  import "DPI-C" function void ufd_noise_round(
    input int round,
    output bit [127:0] beats
  );

  // Trace kinds of the model
  localparam int TRACE_SEED = 1;
  localparam int TRACE_MATCH = 2;
  localparam int TRACE_STEP = 3;
  localparam int TRACE_ATTACH = 4;
  localparam int TRACE_QUEUE = 5;
  localparam int TRACE_UNION = 6;
  localparam int TRACE_DROP = 7;
  localparam int TRACE_ABORT = 8;
  localparam int TRACE_DONE = 9;
  localparam int ABORT_OVERFLOW = 1;
  localparam int ABORT_STEPS = 2;

  localparam int VERTICES = 2048;
  localparam int BOUNDARY = 1408;
  localparam int QUEUE_DEPTH = 256;
  localparam longint STEP_CYCLE_LIMIT = 200000;

  typedef struct {
    int kind;
    int vertex;
    int dir;
    int arg;
  } event_t;

  // Clock, reset and links
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
  end

  ufd_ctrl_if ctrl ();
  ufd_row_if row_bus ();
  ufd_find_if find_bus ();
  ufd_attach_if attach_bus ();
  ufd_fusion_if push_bus ();

  ufd_growth u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl      (ctrl.growth),
      .row_in    (row_bus.sink),
      .find      (find_bus.requester),
      .attach    (attach_bus.source),
      .fusion_out(push_bus.source)
  );

  // Options
  int opt_seed = 1;
  int opt_bases = 100;
  string opt_mode = "noise";
  int opt_density_lo = 10;
  int opt_density_hi = 10;
  int opt_weight = -1;
  int opt_pred = -1;
  int opt_layers = -1;
  int opt_open = -1;
  int opt_ready = 80;
  int opt_latency = 6;
  int opt_abort = 0;
  int opt_case = 0;
  int opt_gap = 20;

  // Two random streams from one seed: the cases do not depend on the unit's timing
  longint unsigned case_state;
  longint unsigned bus_state;

  function automatic int unsigned step_random(ref longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  function automatic int unsigned rand32();
    return step_random(case_state);
  endfunction

  function automatic int rand_below(int limit);
    return int'(rand32() % 32'(limit));
  endfunction

  function automatic bit chance(int percent);
    return rand_below(100) < percent;
  endfunction

  function automatic int unsigned bus_rand32();
    return step_random(bus_state);
  endfunction

  function automatic int bus_below(int limit);
    return int'(bus_rand32() % 32'(limit));
  endfunction

  function automatic bit bus_chance(int percent);
    return bus_below(100) < percent;
  endfunction

  // Current basis decode
  int case_index;
  basis_e case_basis;
  int case_layers;
  bit case_open;
  int case_weight[3];
  bit case_pred;
  int case_step;
  bit [59:0] defects[WINDOW_LAYERS];
  status_row_t rows[WINDOW_LAYERS];
  bit matched[VERTICES];
  int attach_step[VERTICES];

  // Behavioral forest
  int parent[VERTICES];
  bit member[VERTICES];
  bit parity[VERTICES];
  bit holds_boundary[VERTICES];

  // Expected events of the step in progress
  event_t trace[$];
  int cursor;
  event_t expect_attach[$];
  event_t expect_queue[$];
  event_t expect_drain[$];
  bit expect_overflow;
  int attach_index;
  int queue_index;
  event_t pushed[$];
  bit in_scan;
  int queue_count;
  int scan_done_count;
  int overflow_cycles;
  int outstanding;

  // Statistics and coverage
  int stat_bases;
  int stat_steps;
  int stat_attaches;
  int stat_pushes;
  int stat_boundary_pushes;
  int stat_unions;
  int stat_revivals;
  int stat_drops;
  int stat_abort_overflow;
  int stat_abort_steps;
  int stat_abort_random;
  int stat_open;
  int stat_pred;
  int stat_max_outstanding;
  int stat_attach_stalls;
  int stat_push_stalls;
  int stat_weight_seen[3][4];
  int stat_layers_short;
  longint stat_scan_cycles;
  longint stat_scan_max;
  int cover_late_attach;
  int cover_shared_vertex;
  int cover_odd_meets_boundary;
  int cover_first_visit;

  function automatic string vertex_name(int vertex);
    if (vertex == BOUNDARY) begin
      return "B";
    end
    return $sformatf("(%0d,%0d)", vertex / 64, vertex % 64);
  endfunction

  function automatic string event_name(event_t item);
    string kinds[11] = '{
        "END",
        "SEED",
        "MATCH",
        "STEP",
        "ATTACH",
        "QUEUE",
        "UNION",
        "DROP",
        "ABORT",
        "DONE",
        "CORRECTION"
    };
    return $sformatf(
        "%s %s dir %0d arg %0d", kinds[item.kind], vertex_name(item.vertex), item.dir, item.arg
    );
  endfunction

  function automatic void fail(string what);
    string list;
    list = "";
    for (int t = 0; t < case_layers; t++) begin
      for (int s = 0; s < DETECTORS; s++) begin
        if (defects[t][s]) begin
          list = {list, " ", vertex_name(t * 64 + s)};
        end
      end
    end
    $display("ERROR at cycle %0d: %s", cycle, what);
    $display("  seed %0d, basis decode %0d, basis %s, %0d layers, %s top", opt_seed, case_index,
             case_basis.name(), case_layers, case_open ? "open" : "closed");
    $display("  weight fields space %0d time %0d boundary %0d, predecoder %0d, step %0d",
             case_weight[0], case_weight[1], case_weight[2], case_pred, case_step);
    $display("  defects:%s", list);
    $display("TEST FAILED");
    $fatal(1, "growth mismatch");
  endfunction

  // Forest helpers
  function automatic int find_root(int vertex);
    int node;
    node = vertex;
    while (parent[node] != node) begin
      node = parent[node];
    end
    return node;
  endfunction

  function automatic int far_end(int vertex, int dir);
    vertex_t near;
    near = vertex_t'(vertex);
    return int'(edge_far_end(case_basis, near, dir_e'(dir), LAYER_COUNT_W'(case_layers)));
  endfunction

  // Match radii: a pair starts one below the lowest class weight, a match to B at the weight of
  // its edge (boundary, or timelike for a future edge). A field of 0 weighs 1.
  function automatic int field_weight(int field);
    return (field == 0) ? 1 : field;
  endfunction

  function automatic int pair_radius();
    int lowest;
    lowest = field_weight(case_weight[0]);
    for (int field = 1; field < 3; field++) begin
      if (field_weight(case_weight[field]) < lowest) lowest = field_weight(case_weight[field]);
    end
    return lowest - 1;
  endfunction

  function automatic int boundary_match_radius(int dir);
    return field_weight(case_weight[(dir == int'(DIR_UP) || dir == int'(DIR_DOWN)) ? 1 : 2]);
  endfunction

  function automatic int count_active();
    int active;
    active = 0;
    for (int vertex = 0; vertex < VERTICES; vertex++) begin
      if (member[vertex] && parent[vertex] == vertex && parity[vertex] &&
          !holds_boundary[vertex]) begin
        active++;
      end
    end
    return active;
  endfunction

  function automatic void reset_forest();
    for (int vertex = 0; vertex < VERTICES; vertex++) begin
      parent[vertex] = vertex;
      member[vertex] = 1'b0;
      parity[vertex] = 1'b0;
      holds_boundary[vertex] = 1'b0;
      matched[vertex] = 1'b0;
      attach_step[vertex] = -1;
    end
    member[BOUNDARY] = 1'b1;
    holds_boundary[BOUNDARY] = 1'b1;
  endfunction

  // A drain that revives an even cluster pulses cluster_revived, as the forest does
  bit revival_seen;

  task automatic pulse_revival();
    if (revival_seen) begin
      ctrl.cluster_revived <= 1'b1;
      @(posedge clk);
      ctrl.cluster_revived <= 1'b0;
      revival_seen = 1'b0;
      stat_revivals++;
    end
  endtask

  // Applies fusions in queue order and checks each against the model's drain events
  function automatic void drain(event_t fusions[$], event_t events[$], string phase);
    if (fusions.size() != events.size()) begin
      fail(
          $sformatf(
          "%s drain: %0d fusions queued, the model drains %0d", phase, fusions.size(), events.size()
          ));
    end
    foreach (fusions[index]) begin
      int near_root;
      int far_root;
      int flags;
      event_t item;
      item = events[index];
      if (item.vertex != fusions[index].vertex || item.dir != fusions[index].dir) begin
        fail($sformatf(
             "%s drain entry %0d: queued %s dir %0d, model drains %s",
             phase,
             index,
             vertex_name(
                 fusions[index].vertex
             ),
             fusions[index].dir,
             event_name(
                 item
             )
             ));
      end
      near_root = find_root(item.vertex);
      far_root  = find_root(far_end(item.vertex, item.dir));
      if (near_root == far_root) begin
        if (item.kind != TRACE_DROP) begin
          fail($sformatf(
               "%s drain: testbench drops %s, model has %s",
               phase,
               vertex_name(
                   item.vertex
               ),
               event_name(
                   item
               )
               ));
        end
        stat_drops++;
      end else begin
        flags = int'({
          parity[near_root], holds_boundary[near_root], parity[far_root], holds_boundary[far_root]
        });
        if (item.kind != TRACE_UNION || item.arg != flags) begin
          fail($sformatf(
               "%s drain: testbench unites %s with flags %b, model has %s",
               phase,
               vertex_name(
                   item.vertex
               ),
               4'(flags),
               event_name(
                   item
               )
               ));
        end
        if (parity[near_root] && !holds_boundary[near_root] && holds_boundary[far_root] ||
            parity[far_root] && !holds_boundary[far_root] && holds_boundary[near_root]) begin
          cover_odd_meets_boundary++;
        end
        if (parity[near_root] != parity[far_root] && !holds_boundary[near_root] &&
            !holds_boundary[far_root]) begin
          revival_seen = 1'b1;
        end
        parent[near_root] = far_root;
        parity[far_root] ^= parity[near_root];
        holds_boundary[far_root] |= holds_boundary[near_root];
        stat_unions++;
      end
    end
  endfunction

  // Forest: attaches first, so that a find in the same edge sees them, then finds
  typedef struct {
    int root;
    bit parity;
    bit boundary;
    longint due;
  } response_t;

  response_t responses[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      find_bus.req_ready <= 1'b0;
      find_bus.rsp_valid <= 1'b0;
      attach_bus.forest_ready <= 1'b0;
      attach_bus.peel_ready <= 1'b0;
      responses.delete();
      outstanding = 0;
    end else begin
      if (attach_bus.fire) begin
        check_attach(int'(attach_bus.vertex), int'(attach_bus.root), int'(attach_bus.tree_dir));
      end
      if (attach_bus.valid && !attach_bus.fire) begin
        stat_attach_stalls++;
      end

      if (find_bus.rsp_valid) begin
        outstanding--;
      end
      if (find_bus.req_valid && find_bus.req_ready) begin
        int vertex;
        int root;
        vertex = int'(find_bus.req_vertex);
        if (!in_scan) begin
          fail($sformatf("find of %s outside a scan", vertex_name(vertex)));
        end
        if (!member[vertex]) begin
          fail($sformatf("find of %s, which is in no cluster", vertex_name(vertex)));
        end
        root = find_root(vertex);
        responses.push_back('{root: root, parity: parity[root], boundary: holds_boundary[root],
                            due: cycle + 1 + longint'(bus_below(opt_latency))});
        outstanding++;
        if (outstanding > stat_max_outstanding) begin
          stat_max_outstanding = outstanding;
        end
      end

      if (ctrl.basis_abort) begin
        responses.delete();
        find_bus.rsp_valid <= 1'b0;
        outstanding = 0;
      end else if (responses.size() > 0 && responses[0].due <= cycle + 1) begin
        find_bus.rsp_valid <= 1'b1;
        find_bus.rsp_root <= vertex_t'(responses[0].root);
        find_bus.rsp_parity <= responses[0].parity;
        find_bus.rsp_boundary <= responses[0].boundary;
        void'(responses.pop_front());
      end else begin
        find_bus.rsp_valid <= 1'b0;
        find_bus.rsp_root <= vertex_t'(bus_rand32());
        find_bus.rsp_parity <= 1'(bus_rand32());
        find_bus.rsp_boundary <= 1'(bus_rand32());
      end
      find_bus.req_ready <= bus_chance(opt_ready);
      attach_bus.forest_ready <= bus_chance(opt_ready);
      attach_bus.peel_ready <= bus_chance(opt_ready);
    end
  end

  function automatic void check_attach(int vertex, int root, int dir);
    event_t item;
    int expected_root;
    if (!in_scan) begin
      fail($sformatf("attach of %s outside a scan", vertex_name(vertex)));
    end
    if (member[vertex]) begin
      fail($sformatf("attach of %s, which is already in a cluster", vertex_name(vertex)));
    end
    if (attach_index >= expect_attach.size()) begin
      // Past an overflow the model stops, while the unit may still attach until it stalls
      if (!expect_overflow) begin
        fail($sformatf(
             "unexpected attach of %s dir %0d root %s", vertex_name(vertex), dir, vertex_name(root)
             ));
      end
      member[vertex] = 1'b1;
      parent[vertex] = root;
      return;
    end
    item = expect_attach[attach_index];
    expected_root = find_root(item.arg);
    if (vertex != item.vertex || dir != item.dir || root != expected_root) begin
      fail($sformatf(
           "attach %0d of the step: seen %s dir %0d root %s, expected %s root %s",
           attach_index,
           vertex_name(
               vertex
           ),
           dir,
           vertex_name(
               root
           ),
           event_name(
               item
           ),
           vertex_name(
               expected_root
           )
           ));
    end
    attach_index++;
    member[vertex] = 1'b1;
    parent[vertex] = expected_root;
    attach_step[vertex] = case_step;
    stat_attaches++;
  endfunction

  // Fusion queue: takes pushes while it has room
  always @(posedge clk) begin
    if (!rst_n) begin
      push_bus.ready <= 1'b0;
    end else begin
      if (push_bus.valid && push_bus.ready) begin
        check_push(int'(push_bus.entry.vertex), int'(push_bus.entry.dir));
        queue_count++;
      end
      if (push_bus.valid && !push_bus.ready) begin
        stat_push_stalls++;
        if (queue_count >= QUEUE_DEPTH) begin
          overflow_cycles++;
        end
      end
      push_bus.ready <= (queue_count < QUEUE_DEPTH) && bus_chance(opt_ready);
    end
  end

  function automatic void check_push(int vertex, int dir);
    event_t item;
    int far;
    if (!in_scan) begin
      fail($sformatf("push of %s dir %0d outside a scan", vertex_name(vertex), dir));
    end
    if (queue_index >= expect_queue.size()) begin
      fail($sformatf("unexpected push of %s dir %0d", vertex_name(vertex), dir));
    end
    item = expect_queue[queue_index];
    if (vertex != item.vertex || dir != item.dir) begin
      fail($sformatf(
           "push %0d of the step: seen %s dir %0d, expected %s",
           queue_index,
           vertex_name(
               vertex
           ),
           dir,
           event_name(
               item
           )
           ));
    end
    queue_index++;
    pushed.push_back(item);
    stat_pushes++;
    far = far_end(vertex, dir);
    if (far == BOUNDARY) begin
      stat_boundary_pushes++;
    end else begin
      if (attach_step[far] == case_step && find_root(far) != find_root(vertex)) begin
        cover_shared_vertex++;
      end
      if (attach_step[vertex] == case_step - 1 && matched[far]) begin
        cover_first_visit++;
      end
    end
  endfunction

  // Extractor: one row per layer in order, with random gaps
  status_row_t row_queue[$];
  int row_layers[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      row_bus.valid <= 1'b0;
    end else begin
      if (row_bus.valid && row_bus.ready) begin
        void'(row_queue.pop_front());
        void'(row_layers.pop_front());
      end
      if (!row_bus.valid || row_bus.ready) begin
        if (row_queue.size() > 0 && !bus_chance(opt_gap)) begin
          row_bus.valid  <= 1'b1;
          row_bus.layer  <= layer_t'(row_layers[0]);
          row_bus.status <= row_queue[0];
        end else begin
          row_bus.valid <= 1'b0;
          row_bus.layer <= layer_t'(bus_rand32());
          row_bus.status <= status_row_t'({
            bus_rand32(), bus_rand32(), bus_rand32(), bus_rand32(), bus_rand32(), bus_rand32()
          });
        end
      end
    end
  end

  // Scheduler side: scan completion
  always @(posedge clk) begin
    if (rst_n && ctrl.scan_done) begin
      if (!in_scan) begin
        fail("scan_done outside a scan");
      end
      scan_done_count++;
    end
  end

  // Window contents
  function automatic void make_noise_window();
    int rounds;
    int normal;
    int start;
    int layers;
    bit open;
    bit [127:0] beats;
    bit [59:0] previous;
    bit [59:0] current;
    real p;
    p = real'(opt_density_lo) / 1000.0;
    rounds = 1 + rand_below(60);
    normal = 0;
    while (11 * normal + 21 <= rounds - 2) begin
      normal++;
    end
    if (normal > 0 && chance(60)) begin
      start  = 11 * rand_below(normal);
      layers = WINDOW_LAYERS;
      open   = 1'b1;
    end else begin
      start  = 11 * normal;
      layers = rounds - start;
      open   = 1'b0;
    end
    ufd_noise_experiment(int'(rand32() & 32'h7fffffff), rounds, p, p);
    previous = '0;
    for (int round = 0; round < start + layers; round++) begin
      ufd_noise_round(round, beats);
      current = (case_basis == BASIS_X) ? {beats[59:32], beats[31:0]} :
          {beats[123:96], beats[95:64]};
      if (round >= start) begin
        defects[round-start] = current ^ previous;
      end
      previous = current;
    end
    case_layers = layers;
    case_open   = open;
  endfunction

  function automatic void make_random_window();
    int density;
    density = opt_density_lo + rand_below(opt_density_hi - opt_density_lo + 1);
    for (int t = 0; t < case_layers; t++) begin
      for (int s = 0; s < DETECTORS; s++) begin
        defects[t][s] = rand_below(1000) < density;
      end
    end
  endfunction

  // Breadth-first distances over detector edges of the window, for the directed cases
  int distance[VERTICES];

  function automatic void distances_from(int origin);
    int frontier[$];
    for (int vertex = 0; vertex < VERTICES; vertex++) begin
      distance[vertex] = -1;
    end
    distance[origin] = 0;
    frontier.push_back(origin);
    while (frontier.size() > 0) begin
      int vertex;
      vertex = frontier.pop_front();
      for (int dir = 1; dir <= 6; dir++) begin
        int far;
        if (!edge_exists(
                case_basis, vertex_t'(vertex), dir_e'(dir), LAYER_COUNT_W'(case_layers), case_open
            )) begin
          continue;
        end
        far = far_end(vertex, dir);
        if (far != BOUNDARY && distance[far] < 0) begin
          distance[far] = distance[vertex] + 1;
          frontier.push_back(far);
        end
      end
    end
  endfunction

  function automatic bit has_boundary_edge(int vertex);
    for (int dir = 1; dir <= 6; dir++) begin
      if (edge_exists(
              case_basis, vertex_t'(vertex), dir_e'(dir), LAYER_COUNT_W'(case_layers), case_open
          ) && far_end(
              vertex, dir
          ) == BOUNDARY) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int random_vertex(int layer_lo, int layer_hi);
    return (layer_lo + rand_below(layer_hi - layer_lo + 1)) * 64 + rand_below(DETECTORS);
  endfunction

  function automatic int pick_at_distance(int origin, int lo, int hi, bit interior);
    int choices[$];
    distances_from(origin);
    for (int vertex = 0; vertex < VERTICES; vertex++) begin
      if (distance[vertex] >= lo && distance[vertex] <= hi && (!interior || !has_boundary_edge(
              vertex
          ))) begin
        choices.push_back(vertex);
      end
    end
    if (choices.size() == 0) begin
      return -1;
    end
    return choices[rand_below(choices.size())];
  endfunction

  function automatic void set_defect(int vertex);
    defects[vertex/64][vertex%64] = 1'b1;
  endfunction

  // Directed windows; returns 0 when the random placement did not fit
  function automatic bit make_directed_window();
    int first;
    int second;
    int center;
    int dir_a;
    int dir_b;
    case_layers = WINDOW_LAYERS;
    case_open   = 1'b0;
    unique case (opt_case)
      1: begin
        // Seeds in layers 10 and 11: layer 11 vertices attached from layer 10 stay put
        case_weight = '{1, 1, 1};
        case_pred   = 1'b0;
        set_defect(10 * 64 + rand_below(DETECTORS));
        set_defect(11 * 64 + rand_below(DETECTORS));
      end
      2: begin
        // Two seeds around one fresh vertex, which both reach in the same step
        center = random_vertex(1, WINDOW_LAYERS - 2);
        dir_a  = 1 + rand_below(6);
        dir_b  = 1 + rand_below(6);
        if (dir_a == dir_b || !edge_exists(
                case_basis, vertex_t'(center), dir_e'(dir_a), LAYER_COUNT_W'(case_layers), case_open
            ) || !edge_exists(
                case_basis, vertex_t'(center), dir_e'(dir_b), LAYER_COUNT_W'(case_layers), case_open
            )) begin
          return 1'b0;
        end
        first  = far_end(center, dir_a);
        second = far_end(center, dir_b);
        if (first == BOUNDARY || second == BOUNDARY) begin
          return 1'b0;
        end
        distances_from(first);
        if (distance[second] != 2) begin
          return 1'b0;
        end
        case_weight[0] = case_weight[0] == 0 ? 2 : case_weight[0];
        case_weight[1] = case_weight[0];
        set_defect(first);
        set_defect(second);
      end
      3: begin
        // A defect beside the boundary, matched to B, and an interior defect further in
        first = random_vertex(0, WINDOW_LAYERS - 1);
        if (!has_boundary_edge(first)) begin
          return 1'b0;
        end
        second = pick_at_distance(first, 3, 4, 1'b1);
        if (second < 0) begin
          return 1'b0;
        end
        case_pred = 1'b1;
        set_defect(first);
        set_defect(second);
      end
      4: begin
        // A matched pair and a growing defect two edges from one end of it
        first = random_vertex(1, WINDOW_LAYERS - 2);
        dir_a = 1 + rand_below(6);
        if (!edge_exists(
                case_basis, vertex_t'(first), dir_e'(dir_a), LAYER_COUNT_W'(case_layers), case_open
            ) || far_end(
                first, dir_a
            ) == BOUNDARY) begin
          return 1'b0;
        end
        second = far_end(first, dir_a);
        center = pick_at_distance(first, 2, 2, 1'b0);
        if (center < 0) begin
          return 1'b0;
        end
        distances_from(second);
        if (distance[center] < 2) begin
          return 1'b0;
        end
        case_pred = 1'b1;
        set_defect(first);
        set_defect(second);
        set_defect(center);
      end
      default: begin
        $display("unknown directed case %0d", opt_case);
        $display("TEST FAILED");
        $fatal(1, "bad case");
      end
    endcase
    return 1'b1;
  endfunction

  // Model run and trace
  function automatic void run_model();
    int kind;
    int vertex;
    int dir;
    int arg;
    int result;
    ufd_model_set_cfg(case_weight[0], case_weight[1], case_weight[2], int'(case_pred));
    for (int t = 0; t < WINDOW_LAYERS; t++) begin
      ufd_model_load_layer(t, (t < case_layers) ? {4'd0, defects[t]} : 64'd0);
    end
    result = ufd_model_decode_basis(int'(case_basis), case_layers, int'(case_open));
    if (result < 0) begin
      fail("the model refused the window");
    end
    trace.delete();
    while (ufd_model_trace_next(
        kind, vertex, dir, arg
    ) != 0) begin
      trace.push_back('{kind: kind, vertex: vertex, dir: dir, arg: arg});
    end
    cursor = 0;
  endfunction

  task automatic pulse_abort();
    ctrl.basis_abort <= 1'b1;
    @(posedge clk);
    ctrl.basis_abort <= 1'b0;
    @(posedge clk);
    in_scan = 1'b0;
  endtask

  // One growth step: scan against the trace, then the drain in the testbench forest
  task automatic run_step(output bit stopped);
    int abort_after;
    int done_before;
    longint start;
    event_t drain_events[$];
    stopped = 1'b0;
    expect_attach.delete();
    expect_queue.delete();
    expect_overflow = 1'b0;
    while (cursor < trace.size() && trace[cursor].kind inside {TRACE_ATTACH, TRACE_QUEUE}) begin
      if (trace[cursor].kind == TRACE_ATTACH) begin
        expect_attach.push_back(trace[cursor]);
      end else begin
        expect_queue.push_back(trace[cursor]);
      end
      cursor++;
    end
    while (cursor < trace.size() && trace[cursor].kind inside {TRACE_UNION, TRACE_DROP}) begin
      drain_events.push_back(trace[cursor]);
      cursor++;
    end
    if (cursor < trace.size() && trace[cursor].kind == TRACE_ABORT &&
        trace[cursor].arg == ABORT_OVERFLOW) begin
      expect_overflow = 1'b1;
      cursor++;
    end
    foreach (expect_attach[index]) begin
      if (expect_attach[index].vertex / 64 > expect_attach[index].arg / 64) begin
        cover_late_attach++;
      end
    end

    attach_index = 0;
    queue_index  = 0;
    pushed.delete();
    queue_count = 0;
    overflow_cycles = 0;
    abort_after = (opt_abort > 0 && chance(opt_abort)) ? 1 + rand_below(120) : -1;
    done_before = scan_done_count;
    in_scan = 1'b1;
    ctrl.scan_start <= 1'b1;
    @(posedge clk);
    ctrl.scan_start <= 1'b0;
    start = cycle;
    stat_steps++;

    forever begin
      @(posedge clk);
      if (scan_done_count != done_before) begin
        break;
      end
      if (abort_after >= 0 && cycle - start >= longint'(abort_after)) begin
        pulse_abort();
        stat_abort_random++;
        stopped = 1'b1;
        return;
      end
      if (overflow_cycles > 40) begin
        break;
      end
      if (cycle - start > STEP_CYCLE_LIMIT) begin
        fail($sformatf("watchdog: step %0d runs for %0d cycles", case_step, cycle - start));
      end
    end
    stat_scan_cycles += cycle - start;
    if (cycle - start > stat_scan_max) begin
      stat_scan_max = cycle - start;
    end

    if (expect_overflow) begin
      if (scan_done_count != done_before) begin
        fail("the model overflows the fusion queue, the scan finished without");
      end
      if (attach_index != expect_attach.size() || queue_index != expect_queue.size()) begin
        fail($sformatf(
             "at the overflow: %0d of %0d attaches and %0d of %0d pushes seen",
             attach_index,
             expect_attach.size(),
             queue_index,
             expect_queue.size()
             ));
      end
      pulse_abort();
      stat_abort_overflow++;
      stopped = 1'b1;
      return;
    end
    if (scan_done_count == done_before) begin
      fail($sformatf(
           "fusion queue full after %0d pushes, the model expects %0d",
           queue_index,
           expect_queue.size()
           ));
    end
    in_scan = 1'b0;
    if (attach_index != expect_attach.size() || queue_index != expect_queue.size()) begin
      fail($sformatf(
           "scan done after %0d of %0d attaches and %0d of %0d pushes",
           attach_index,
           expect_attach.size(),
           queue_index,
           expect_queue.size()
           ));
    end
    drain(pushed, drain_events, $sformatf("step %0d", case_step));
    pulse_revival();
  endtask

  task automatic run_basis();
    longint start;
    event_t match_list[$];
    event_t drain_events[$];
    int seeds;
    bit stopped;

    // Model
    run_model();
    seeds = 0;
    reset_forest();
    for (int t = 0; t < WINDOW_LAYERS; t++) begin
      rows[t] = '0;
    end
    while (cursor < trace.size() && trace[cursor].kind == TRACE_SEED) begin
      int vertex;
      vertex = trace[cursor].vertex;
      if (vertex / 64 >= case_layers || !defects[vertex/64][vertex%64]) begin
        fail($sformatf("model seed %s is not a defect", vertex_name(vertex)));
      end
      rows[vertex/64][vertex%64].in_cluster = 1'b1;
      member[vertex] = 1'b1;
      parity[vertex] = 1'b1;
      seeds++;
      cursor++;
    end
    for (int t = 0; t < case_layers; t++) begin
      seeds -= $countones(defects[t]);
    end
    if (seeds != 0) begin
      fail("the model's seeds differ from the defects");
    end
    while (cursor < trace.size() && trace[cursor].kind == TRACE_MATCH) begin
      event_t item;
      int far;
      item = trace[cursor];
      far = far_end(item.vertex, item.dir);
      matched[item.vertex] = 1'b1;
      if (far == BOUNDARY) begin
        rows[item.vertex/64][item.vertex%64].radius = 2'(boundary_match_radius(item.dir));
      end else begin
        rows[item.vertex/64][item.vertex%64].radius = 2'(pair_radius());
        rows[far/64][far%64].radius = 2'(pair_radius());
        matched[far] = 1'b1;
      end
      match_list.push_back(item);
      cursor++;
    end
    while (cursor < trace.size() && trace[cursor].kind inside {TRACE_UNION, TRACE_DROP}) begin
      drain_events.push_back(trace[cursor]);
      cursor++;
    end

    // A match list longer than the queue aborts before growth
    if (cursor < trace.size() && trace[cursor].kind == TRACE_ABORT) begin
      stat_abort_overflow++;
      cursor = trace.size();
      return;
    end

    // Basis start and rows
    ctrl.ctx <= '{
        basis: case_basis,
        base_slot: slot_t'(rand32()),
        layers: LAYER_COUNT_W'(case_layers),
        open_top: case_open,
        apply_carry: 1'(rand32()),
        cfg: '{
            weight_space: 2'(case_weight[0]),
            weight_time: 2'(case_weight[1]),
            weight_bound: 2'(case_weight[2]),
            predecoder_en: case_pred
        }
    };
    ctrl.basis_start <= 1'b1;
    @(posedge clk);
    ctrl.basis_start <= 1'b0;
    for (int t = 0; t < case_layers; t++) begin
      row_queue.push_back(rows[t]);
      row_layers.push_back(t);
    end
    start = cycle;
    while (row_queue.size() > 0 || row_bus.valid) begin
      @(posedge clk);
      if (cycle - start > STEP_CYCLE_LIMIT) begin
        fail($sformatf("watchdog: rows still waiting after %0d cycles", cycle - start));
      end
    end
    repeat (rand_below(3)) @(posedge clk);

    // Predecoder matches
    case_step = 0;
    drain(match_list, drain_events, "match");
    pulse_revival();

    // Growth steps
    forever begin
      event_t item;
      if (cursor >= trace.size()) begin
        fail("the trace ends without DONE or ABORT");
      end
      item = trace[cursor];
      cursor++;
      if (item.kind == TRACE_STEP) begin
        case_step = item.arg;
        if (count_active() == 0) begin
          fail("the model starts a step with no active cluster in the testbench forest");
        end
        run_step(stopped);
        if (stopped) begin
          break;
        end
      end else if (item.kind == TRACE_DONE) begin
        if (count_active() != 0) begin
          fail($sformatf("the model ends growth with %0d active clusters left", count_active()));
        end
        break;
      end else if (item.kind == TRACE_ABORT) begin
        if (item.arg == ABORT_STEPS) begin
          stat_abort_steps++;
        end else begin
          stat_abort_overflow++;
        end
        pulse_abort();
        break;
      end else begin
        fail($sformatf("unexpected trace event %s", event_name(item)));
      end
    end
    repeat (rand_below(4)) @(posedge clk);
  endtask

  task automatic choose_case();
    for (int t = 0; t < WINDOW_LAYERS; t++) begin
      defects[t] = '0;
    end
    case_basis = basis_e'(rand_below(2));
    for (int field = 0; field < 3; field++) begin
      case_weight[field] = (opt_weight >= 0) ? opt_weight : rand_below(4);
    end
    case_pred = (opt_pred >= 0) ? 1'(opt_pred) : 1'(rand_below(2));
    if (opt_mode == "noise") begin
      make_noise_window();
    end else if (opt_mode == "random") begin
      case_layers = (opt_layers > 0) ?
          opt_layers : (chance(50) ? WINDOW_LAYERS : 1 + rand_below(WINDOW_LAYERS));
      case_open = (opt_open >= 0) ? 1'(opt_open) : 1'(rand_below(2));
      make_random_window();
    end else if (opt_mode == "directed") begin
      while (!make_directed_window()) begin
        for (int t = 0; t < WINDOW_LAYERS; t++) begin
          defects[t] = '0;
        end
      end
    end else begin
      $display("unknown mode %s", opt_mode);
      $display("TEST FAILED");
      $fatal(1, "bad mode");
    end
    for (int field = 0; field < 3; field++) begin
      stat_weight_seen[field][case_weight[field]]++;
    end
    if (case_open) begin
      stat_open++;
    end
    if (case_pred) begin
      stat_pred++;
    end
    if (case_layers < WINDOW_LAYERS) begin
      stat_layers_short++;
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", opt_seed));
    void'($value$plusargs("bases=%d", opt_bases));
    void'($value$plusargs("mode=%s", opt_mode));
    void'($value$plusargs("density=%d", opt_density_lo));
    opt_density_hi = opt_density_lo;
    void'($value$plusargs("density_hi=%d", opt_density_hi));
    void'($value$plusargs("weight=%d", opt_weight));
    void'($value$plusargs("pred=%d", opt_pred));
    void'($value$plusargs("layers=%d", opt_layers));
    void'($value$plusargs("open=%d", opt_open));
    void'($value$plusargs("ready=%d", opt_ready));
    void'($value$plusargs("latency=%d", opt_latency));
    void'($value$plusargs("abort=%d", opt_abort));
    void'($value$plusargs("case=%d", opt_case));
    void'($value$plusargs("gap=%d", opt_gap));
    case_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(opt_seed);
    bus_state  = 64'hd1b5_4a32_d192_ed03 ^ 64'(opt_seed);
    repeat (4) void'(rand32());
    repeat (4) void'(bus_rand32());

    ctrl.ctx <= '0;
    ctrl.basis_start <= 1'b0;
    ctrl.scan_start <= 1'b0;
    ctrl.basis_abort <= 1'b0;
    ctrl.extract_start <= 1'b0;
    ctrl.drain_start <= 1'b0;
    ctrl.cluster_revived <= 1'b0;
    ctrl.basis_finish <= 1'b0;
    ctrl.experiment_start <= 1'b0;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (case_index = 0; case_index < opt_bases; case_index++) begin
      choose_case();
      run_basis();
      stat_bases++;
    end

    $display("bases %0d (open top %0d, predecoder %0d, short windows %0d), steps %0d", stat_bases,
             stat_open, stat_pred, stat_layers_short, stat_steps);
    $display("attaches %0d, pushes %0d (to B %0d), unions %0d (revivals %0d), drops %0d",
             stat_attaches, stat_pushes, stat_boundary_pushes, stat_unions, stat_revivals,
             stat_drops);
    $display("aborts: overflow %0d, step limit %0d, random %0d", stat_abort_overflow,
             stat_abort_steps, stat_abort_random);
    for (int field = 0; field < 3; field++) begin
      $display("weight field %0d: value 0 in %0d bases, 1 in %0d, 2 in %0d, 3 in %0d", field,
               stat_weight_seen[field][0], stat_weight_seen[field][1], stat_weight_seen[field][2],
               stat_weight_seen[field][3]);
    end
    $display("finds outstanding at most %0d, attach stall cycles %0d, push stall cycles %0d",
             stat_max_outstanding, stat_attach_stalls, stat_push_stalls);
    $display("scan cycles %0d over %0d scans, longest %0d", stat_scan_cycles, stat_steps,
             stat_scan_max);
    $display("cover: late attach %0d, shared fresh vertex %0d, odd meets B %0d, first visit %0d",
             cover_late_attach, cover_shared_vertex, cover_odd_meets_boundary, cover_first_visit);

    // A run that compared nothing, or missed the situation it was written for, fails
    if (stat_attaches + stat_pushes == 0) begin
      $display("no attach or push was compared");
      $display("TEST FAILED");
      $fatal(1, "empty run");
    end
    if (opt_mode == "directed" &&
        (opt_case == 1 && cover_late_attach == 0 || opt_case == 2 && cover_shared_vertex == 0 ||
         opt_case == 3 && cover_odd_meets_boundary == 0 ||
         opt_case == 4 && cover_first_visit == 0)) begin
      $display("directed case %0d never reached its situation", opt_case);
      $display("TEST FAILED");
      $fatal(1, "case not covered");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog over the whole run
  initial begin
    longint limit;
    limit = 50_000_000;
    void'($value$plusargs("max_cycles=%d", limit));
    wait (rst_n === 1'b1 && cycle > limit);
    $display("watchdog: %0d cycles", cycle);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
