// Defect extractor and predecoder against the reference model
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

  localparam int TRACE_SEED = 1;
  localparam int TRACE_MATCH = 2;
  localparam int TRACE_STEP = 3;
  localparam int TRACE_ABORT = 8;
  localparam int ABORT_QUEUE = 1;

  // Cycles between extract_start and extract_done beyond one per layer or seed
  localparam int unsigned PIPELINE_SLACK = 8;

  // Extra latency of an occasional slow store response, long enough to outlast an abort
  localparam longint unsigned SLOW_RESPONSE = 8;

  typedef enum int {
    PATTERN_MIXED,
    PATTERN_DENSITY,
    PATTERN_MOTIF,
    PATTERN_DENSE,
    PATTERN_EMPTY
  } pattern_e;

  typedef enum int {
    MATCH_SPACE_PAIR,
    MATCH_TIME_PAIR,
    MATCH_BOUNDARY,
    MATCH_FUTURE,
    MATCH_KINDS
  } match_kind_e;

  // Clock, reset and cycle count
  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= (rst_n === 1'b1) ? cycle + 1 : 0;
  end

  // Links and design under test
  ufd_ctrl_if ctrl ();
  ufd_layer_if layer_bus ();
  ufd_row_if row_bus ();
  ufd_seed_if seed_bus ();
  ufd_fusion_if match_bus ();

  ufd_defect_extractor dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctrl     (ctrl.extractor),
      .layer_rd (layer_bus.requester),
      .row_out  (row_bus.source),
      .seed_out (seed_bus.source),
      .match_out(match_bus.source)
  );

  // Settings
  int unsigned     seed;
  int unsigned     cases;
  pattern_e        pattern;
  int              predecoder_setting;
  int              layers_setting;
  int              max_layers;
  int              open_setting;
  int              basis_setting;
  int              stall_setting;
  int unsigned     max_latency;
  int unsigned     abort_percent;
  int unsigned     early_abort_percent;
  int unsigned     together_percent;
  int unsigned     slow_percent;
  bit              fast;
  bit              require_kinds;
  bit              verbose;
  longint          max_cycles;

  // Two random streams, so that the cases do not depend on the handshake timing
  longint unsigned case_state;
  longint unsigned timing_state;

  function automatic longint unsigned mix(longint unsigned value);
    longint unsigned z;
    z = value;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function automatic longint unsigned case_random();
    case_state = case_state + 64'h9e37_79b9_7f4a_7c15;
    return mix(case_state);
  endfunction

  function automatic longint unsigned timing_random();
    timing_state = timing_state + 64'h9e37_79b9_7f4a_7c15;
    return mix(timing_state);
  endfunction

  function automatic int unsigned case_below(int unsigned limit);
    return int'(case_random() % longint'(limit));
  endfunction

  function automatic bit timing_chance(int unsigned percent);
    return (timing_random() % 100) < longint'(percent);
  endfunction

  function automatic det_row_t random_row();
    return det_row_t'({case_random(), case_random()});
  endfunction

  // Current case
  basis_e      case_basis;
  int unsigned case_layers;
  bit          case_open_top;
  bit          case_apply_carry;
  det_row_t    case_carry;
  slot_t       case_base_slot;
  cfg_t        case_cfg;
  det_row_t    case_defects        [WINDOW_LAYERS];
  int unsigned store_ready_percent;
  int unsigned sink_stall_percent;
  int unsigned case_latency;

  // Expected and seen outputs
  vertex_t     expected_seeds      [            $];
  edge_ref_t   expected_matches    [            $];
  status_row_t expected_rows       [WINDOW_LAYERS];
  bit          matches_truncated;
  vertex_t     seen_seeds          [            $];
  edge_ref_t   seen_matches        [            $];
  layer_t      seen_layers         [            $];
  status_row_t seen_rows           [            $];

  // Totals
  int unsigned errors;
  int unsigned extractions;
  int unsigned aborted_cases;
  int unsigned seeds_total;
  int unsigned kind_count          [  MATCH_KINDS];
  int unsigned truncated_cases;
  int          worst_slack;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR case seed %0d extraction %0d: %s", seed, extractions, message);
    end
  endfunction

  // Window store with random acceptance and latency, answering in order
  typedef struct {
    det_row_t        row;
    longint unsigned due;
  } response_t;

  det_row_t        store_rows[2] [STORE_ROUNDS];
  response_t       responses [$];
  longint unsigned last_due;

  function automatic response_t accept_request(basis_e basis, slot_t slot);
    response_t response;
    response.row = store_rows[basis][slot];
    response.due = cycle + 1 + (timing_random() % longint'(case_latency));
    if (timing_chance(slow_percent)) begin
      response.due += SLOW_RESPONSE;
    end
    if (response.due <= last_due) begin
      response.due = last_due + 1;
    end
    last_due = response.due;
    return response;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      layer_bus.req_ready <= 1'b0;
      layer_bus.rsp_valid <= 1'b0;
      layer_bus.rsp_row   <= '0;
      responses.delete();
      last_due <= 0;
    end else begin
      if (layer_bus.req_valid && layer_bus.req_ready) begin
        responses.push_back(accept_request(layer_bus.req_basis, layer_bus.req_slot));
      end
      layer_bus.req_ready <= timing_chance(store_ready_percent);
      if (responses.size() != 0 && responses[0].due == cycle + 1) begin
        layer_bus.rsp_valid <= 1'b1;
        layer_bus.rsp_row   <= responses[0].row;
        responses.pop_front();
      end else begin
        layer_bus.rsp_valid <= 1'b0;
        layer_bus.rsp_row   <= det_row_t'({timing_random(), timing_random()});
      end
    end
  end

  // Sinks
  always @(posedge clk) begin
    row_bus.ready         <= !timing_chance(sink_stall_percent);
    seed_bus.forest_ready <= !timing_chance(sink_stall_percent);
    seed_bus.peel_ready   <= !timing_chance(sink_stall_percent);
    match_bus.ready       <= !timing_chance(sink_stall_percent);
  end

  bit extracting;
  bit reading;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      extracting <= 1'b0;
      reading    <= 1'b0;
    end else begin
      if (!extracting && (row_bus.valid || seed_bus.valid || match_bus.valid ||
                          ctrl.extract_done)) begin
        fail("output outside an extraction");
      end
      // Layer reads may start with the basis decode
      if (!reading && !ctrl.basis_start && !ctrl.extract_start && layer_bus.req_valid) begin
        fail("layer read outside a basis decode");
      end
      if (ctrl.extract_done || ctrl.basis_abort) begin
        extracting <= 1'b0;
        reading    <= 1'b0;
      end else begin
        if (ctrl.extract_start) begin
          extracting <= 1'b1;
        end
        if (ctrl.basis_start || ctrl.extract_start) begin
          reading <= 1'b1;
        end
      end
      if (verbose && (ctrl.extract_start || ctrl.extract_done || ctrl.basis_abort ||
                      ctrl.basis_start)) begin
        $display("%0d: start %0d done %0d abort %0d basis_start %0d", cycle, ctrl.extract_start,
                 ctrl.extract_done, ctrl.basis_abort, ctrl.basis_start);
      end
      if (verbose && row_bus.valid && row_bus.ready) begin
        $display("%0d: row %0d", cycle, row_bus.layer);
      end
      if (verbose && seed_bus.fire) begin
        $display("%0d: seed (%0d,%0d)", cycle, seed_bus.vertex.layer, seed_bus.vertex.det);
      end
      if (row_bus.valid && row_bus.ready) begin
        seen_layers.push_back(row_bus.layer);
        seen_rows.push_back(row_bus.status);
      end
      if (seed_bus.fire) begin
        seen_seeds.push_back(seed_bus.vertex);
      end
      if (match_bus.valid && match_bus.ready) begin
        seen_matches.push_back(match_bus.entry);
      end
    end
  end

  // Case generation
  function automatic bit step_to(vertex_t from, dir_e dir, output vertex_t to);
    logic [LAYER_COUNT_W-1:0] layer_count;
    layer_count = LAYER_COUNT_W'(case_layers);
    to = BOUNDARY_VERTEX;
    if (!edge_exists(case_basis, from, dir, layer_count, 1'b0)) begin
      return 1'b0;
    end
    to = edge_far_end(case_basis, from, dir, layer_count);
    return to != BOUNDARY_VERTEX;
  endfunction

  function automatic vertex_t random_vertex();
    vertex_t vertex;
    vertex.layer = layer_t'(case_below(case_layers));
    vertex.det   = det_t'(case_below(DETECTORS));
    return vertex;
  endfunction

  function automatic void set_defect(vertex_t vertex);
    case_defects[vertex.layer][vertex.det] = 1'b1;
  endfunction

  // A random walk of the given length over detector edges, or the start when it gets stuck
  function automatic vertex_t walk(vertex_t from, int unsigned length);
    vertex_t here;
    vertex_t next;
    here = from;
    for (int unsigned step = 0; step < length; step++) begin
      for (int unsigned attempt = 0; attempt < 12; attempt++) begin
        if (step_to(here, dir_e'(1 + case_below(6)), next)) begin
          here = next;
          break;
        end
      end
    end
    return here;
  endfunction

  function automatic bit beside_boundary(det_t det);
    for (int code = int'(DIR_NW); code <= int'(DIR_SE); code++) begin
      if (spatial_neighbor(case_basis, det, dir_e'(code)) == ufd_graph_pkg::GRAPH_BOUNDARY) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic vertex_t boundary_vertex_of_layer(layer_t layer);
    vertex_t vertex;
    vertex.layer = layer;
    vertex.det   = det_t'(case_below(DETECTORS));
    while (!beside_boundary(
        vertex.det
    )) begin
      vertex.det = det_t'(case_below(DETECTORS));
    end
    return vertex;
  endfunction

  function automatic void place_motifs();
    int unsigned count;
    vertex_t     first;
    vertex_t     second;
    int unsigned motif_kind;
    count = 1 + case_below(10);
    for (int unsigned motif = 0; motif < count; motif++) begin
      first = random_vertex();
      motif_kind = case_below(8);
      case (motif_kind)
        0, 1: begin
          // pair, alone or with a defect one or two edges from one end
          second = walk(first, 1);
          set_defect(first);
          set_defect(second);
          if (case_below(2) == 1) begin
            set_defect(walk(case_below(2) == 1 ? first : second, 1 + case_below(2)));
          end
        end
        2: begin
          if (step_to(first, DIR_UP, second)) begin
            set_defect(first);
            set_defect(second);
          end
        end
        3, 4: begin
          first = boundary_vertex_of_layer(first.layer);
          set_defect(first);
          if (case_below(3) == 0) begin
            set_defect(walk(first, 2));
          end
        end
        5: begin
          first.layer = layer_t'(case_layers - 1);
          set_defect(first);
        end
        6: begin
          first = boundary_vertex_of_layer(layer_t'(case_layers - 1));
          set_defect(first);
        end
        default: begin
          set_defect(first);
        end
      endcase
    end
  endfunction

  function automatic void fill_density(int unsigned permille);
    for (int unsigned layer = 0; layer < case_layers; layer++) begin
      for (int unsigned det = 0; det < DETECTORS; det++) begin
        case_defects[layer][det] = case_below(1000) < permille;
      end
    end
  endfunction

  function automatic void make_case(int unsigned index);
    pattern_e    shape;
    int unsigned shape_pick;
    int unsigned permille[5] = '{5, 20, 60, 150, 400};

    if (basis_setting == 2) begin
      case_basis = (index % 2 == 1) ? BASIS_Z : BASIS_X;
    end else begin
      case_basis = basis_e'(basis_setting);
    end
    case_layers = (layers_setting != 0) ? layers_setting : 1 + case_below(max_layers);
    case_open_top = (open_setting == 2) ? case_below(2) == 1 : open_setting == 1;
    case_apply_carry = case_below(2) == 1;
    case_carry = random_row();
    case_base_slot = slot_t'(case_below(STORE_ROUNDS));
    case_cfg.weight_space = 2'(case_below(4));
    case_cfg.weight_time = 2'(case_below(4));
    case_cfg.weight_bound = 2'(case_below(4));
    case_cfg.predecoder_en = (predecoder_setting == 2) ? case_below(4) != 0 :
        predecoder_setting == 1;

    for (int unsigned layer = 0; layer < WINDOW_LAYERS; layer++) begin
      case_defects[layer] = '0;
    end
    shape = pattern;
    if (shape == PATTERN_MIXED) begin
      shape_pick = case_below(20);
      unique case (shape_pick)
        0: shape = PATTERN_EMPTY;
        1: shape = PATTERN_DENSE;
        2, 3, 4, 5, 6, 7, 8, 9: shape = PATTERN_DENSITY;
        default: shape = PATTERN_MOTIF;
      endcase
    end
    unique case (shape)
      PATTERN_DENSITY: fill_density(permille[case_below(5)]);
      PATTERN_MOTIF:   place_motifs();
      PATTERN_DENSE:   fill_density(case_below(2) == 1 ? 1000 : 500 + case_below(400));
      default:         ;
    endcase

    // Store: junk everywhere, the window in its slots, layer 0 before the carry
    for (int unsigned basis = 0; basis < 2; basis++) begin
      for (int unsigned slot = 0; slot < STORE_ROUNDS; slot++) begin
        store_rows[basis][slot] = random_row();
      end
    end
    for (int unsigned layer = 0; layer < case_layers; layer++) begin
      store_rows[case_basis][slot_t'(case_base_slot + slot_t'(layer))] =
          case_defects[layer] ^ ((layer == 0 && case_apply_carry) ? case_carry : '0);
    end

    // Handshake timing
    if (fast) begin
      store_ready_percent = 100;
      sink_stall_percent  = 0;
      case_latency        = 1;
    end else begin
      int unsigned stalls[4] = '{0, 10, 30, 60};
      store_ready_percent = 40 + case_below(61);
      sink_stall_percent  = (stall_setting >= 0) ? stall_setting : stalls[case_below(4)];
      case_latency        = 1 + case_below(max_latency);
    end
  endfunction

  function automatic int unsigned field_weight(logic [1:0] field);
    return (field == 2'd0) ? 1 : int'(field);
  endfunction

  // Both ends of a pair start one below the lowest class weight
  function automatic logic [RADIUS_W-1:0] pair_radius(cfg_t cfg);
    int unsigned lowest;
    lowest = field_weight(cfg.weight_space);
    if (field_weight(cfg.weight_time) < lowest) lowest = field_weight(cfg.weight_time);
    if (field_weight(cfg.weight_bound) < lowest) lowest = field_weight(cfg.weight_bound);
    return RADIUS_W'(lowest - 1);
  endfunction

  // Expected values from the reference model
  function automatic void model_expect();
    int                     kind;
    int                     vertex;
    int                     dir;
    int                     arg;
    bit                     growing;
    logic    [RADIUS_W-1:0] weight;
    vertex_t                near;
    vertex_t                far;

    ufd_model_set_cfg(int'(case_cfg.weight_space), int'(case_cfg.weight_time),
                      int'(case_cfg.weight_bound), int'(case_cfg.predecoder_en));
    for (int unsigned layer = 0; layer < case_layers; layer++) begin
      ufd_model_load_layer(int'(layer), {4'd0, case_defects[layer]});
    end
    void'(ufd_model_decode_basis(int'(case_basis), int'(case_layers), int'(case_open_top)));

    expected_seeds.delete();
    expected_matches.delete();
    matches_truncated = 1'b0;
    growing = 1'b0;
    forever begin
      if (ufd_model_trace_next(kind, vertex, dir, arg) == 0) begin
        break;
      end
      if ((kind == TRACE_SEED || kind == TRACE_MATCH) &&
          (vertex < 0 || vertex >= int'(BOUNDARY_VERTEX) || dir < 0 || dir > int'(DIR_UP))) begin
        fail($sformatf("model trace event %0d names vertex %0d dir %0d", kind, vertex, dir));
      end
      if (kind == TRACE_SEED) begin
        expected_seeds.push_back(vertex_t'(vertex));
      end else if (kind == TRACE_MATCH) begin
        expected_matches.push_back('{vertex: vertex_t'(vertex), dir: dir_e'(dir)});
      end else if (kind == TRACE_STEP) begin
        growing = 1'b1;
      end else if (kind == TRACE_ABORT && arg == ABORT_QUEUE && !growing) begin
        matches_truncated = 1'b1;
      end
    end

    for (int unsigned layer = 0; layer < WINDOW_LAYERS; layer++) begin
      for (int unsigned det = 0; det < DETECTORS; det++) begin
        expected_rows[layer][det].in_cluster = case_defects[layer][det];
        expected_rows[layer][det].radius = '0;
      end
    end
    foreach (expected_matches[index]) begin
      near = expected_matches[index].vertex;
      dir = int'(expected_matches[index].dir);
      far = edge_far_end(case_basis, near, dir_e'(dir), LAYER_COUNT_W'(case_layers));
      if (far == BOUNDARY_VERTEX) begin
        weight = class_weight(case_cfg, edge_class(case_basis, near, dir_e'(dir)));
        expected_rows[near.layer][near.det].radius = weight;
      end else begin
        expected_rows[near.layer][near.det].radius = pair_radius(case_cfg);
        expected_rows[far.layer][far.det].radius = pair_radius(case_cfg);
      end
    end
  endfunction

  function automatic void count_kinds();
    vertex_t near;
    vertex_t far;
    dir_e    dir;
    foreach (expected_matches[index]) begin
      near = expected_matches[index].vertex;
      dir  = expected_matches[index].dir;
      far  = edge_far_end(case_basis, near, dir, LAYER_COUNT_W'(case_layers));
      if (dir == DIR_UP && far == BOUNDARY_VERTEX) begin
        kind_count[MATCH_FUTURE]++;
      end else if (dir == DIR_UP) begin
        kind_count[MATCH_TIME_PAIR]++;
      end else if (far == BOUNDARY_VERTEX) begin
        kind_count[MATCH_BOUNDARY]++;
      end else begin
        kind_count[MATCH_SPACE_PAIR]++;
      end
    end
  endfunction

  function automatic string describe_case();
    string text;
    int unsigned shown;
    text = $sformatf(
        "basis %0d layers %0d open %0d carry %0d slot %0d weights %0d/%0d/%0d pred %0d",
        case_basis,
        case_layers,
        case_open_top,
        case_apply_carry,
        case_base_slot,
        case_cfg.weight_space,
        case_cfg.weight_time,
        case_cfg.weight_bound,
        case_cfg.predecoder_en
    );
    text = {text, "; defects"};
    shown = 0;
    for (int unsigned layer = 0; layer < case_layers; layer++) begin
      for (int unsigned det = 0; det < DETECTORS; det++) begin
        if (case_defects[layer][det] && shown < 40) begin
          text = {text, $sformatf(" (%0d,%0d)", layer, det)};
          shown++;
        end
      end
    end
    return text;
  endfunction

  function automatic string edge_text(edge_ref_t entry);
    return $sformatf("(%0d,%0d) dir %0d", entry.vertex.layer, entry.vertex.det, entry.dir);
  endfunction

  // Compare what left the design; an aborted extraction must have sent a prefix
  function automatic void compare(bit complete);
    bit    case_ok;
    string seen_text;
    string expected_text;
    case_ok = 1'b1;

    if (complete ? seen_rows.size() != case_layers : seen_rows.size() > case_layers) begin
      fail($sformatf("%0d rows for %0d layers", seen_rows.size(), case_layers));
      case_ok = 1'b0;
    end
    foreach (seen_rows[index]) begin
      if (index < int'(case_layers) &&
          (seen_layers[index] != layer_t'(index) || seen_rows[index] != expected_rows[index])) begin
        fail($sformatf("row %0d (layer %0d) differs", index, seen_layers[index]));
        for (int unsigned det = 0; det < DETECTORS; det++) begin
          if (seen_rows[index][det] != expected_rows[index][det]) begin
            $display("  detector %0d expected %b seen %b", det, expected_rows[index][det],
                     seen_rows[index][det]);
          end
        end
        case_ok = 1'b0;
        break;
      end
    end

    if (complete ? seen_seeds.size() != expected_seeds.size() :
                   seen_seeds.size() > expected_seeds.size()) begin
      fail($sformatf("%0d seeds, expected %0d", seen_seeds.size(), expected_seeds.size()));
      case_ok = 1'b0;
    end
    foreach (seen_seeds[index]) begin
      if (index < expected_seeds.size() && seen_seeds[index] != expected_seeds[index]) begin
        seen_text = $sformatf("(%0d,%0d)", seen_seeds[index].layer, seen_seeds[index].det);
        expected_text =
            $sformatf("(%0d,%0d)", expected_seeds[index].layer, expected_seeds[index].det);
        fail($sformatf("seed %0d is %s, expected %s", index, seen_text, expected_text));
        case_ok = 1'b0;
        break;
      end
    end

    // A model that overflowed its queue lists only the matches it could queue
    if (!matches_truncated && (complete ? seen_matches.size() != expected_matches.size() :
                                          seen_matches.size() > expected_matches.size())) begin
      fail($sformatf("%0d matches, expected %0d", seen_matches.size(), expected_matches.size()));
      case_ok = 1'b0;
    end
    foreach (seen_matches[index]) begin
      if (index < expected_matches.size() && seen_matches[index] != expected_matches[index]) begin
        seen_text = edge_text(seen_matches[index]);
        expected_text = edge_text(expected_matches[index]);
        fail($sformatf("match %0d is %s, expected %s", index, seen_text, expected_text));
        case_ok = 1'b0;
        break;
      end
    end

    if (!case_ok) begin
      $display("  case: %s", describe_case());
      foreach (expected_matches[index]) begin
        $display("  expected match %s", edge_text(expected_matches[index]));
      end
      foreach (seen_matches[index]) begin
        $display("  seen match %s", edge_text(seen_matches[index]));
      end
    end
  endfunction

  // Stimulus changes just after the clock edge, once every process of the edge has run
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // One basis decode as the scheduler runs it, up to extract_done or an abort
  task automatic run_case(int unsigned case_index);
    int unsigned     abort_after;
    bit              abort_planned;
    bit              abort_early;
    bit              together;
    int unsigned     wait_cycles;
    bit              done;
    longint unsigned started;
    longint unsigned limit;
    int unsigned     busy_cycles;
    int              slack;
    int unsigned     layer_seeds   [WINDOW_LAYERS];

    make_case(case_index);
    if (verbose) begin
      $display("%0d: case %0d: %s", cycle, case_index, describe_case());
    end
    model_expect();
    if (matches_truncated) begin
      truncated_cases++;
    end
    count_kinds();
    seeds_total += expected_seeds.size();

    abort_planned = case_below(100) < abort_percent;
    abort_after   = case_below(case_layers + expected_seeds.size() + 12);
    abort_early   = (early_abort_percent != 0) && (case_below(100) < early_abort_percent);

    seen_seeds.delete();
    seen_matches.delete();
    seen_layers.delete();
    seen_rows.delete();

    ctrl.ctx = '{
        basis: case_basis,
        base_slot: case_base_slot,
        layers: LAYER_COUNT_W'(case_layers),
        open_top: case_open_top,
        apply_carry: case_apply_carry,
        cfg: case_cfg
    };
    ctrl.carry_row = case_carry;
    wait_cycles = case_below(3);
    together = (together_percent != 0) && timing_chance(together_percent);

    // The scheduler starts both in one cycle; a gap between them is kept as well
    ctrl.basis_start = 1'b1;
    if (together) begin
      ctrl.extract_start = 1'b1;
      tick();
      ctrl.basis_start   = 1'b0;
      ctrl.extract_start = 1'b0;
    end else begin
      tick();
      ctrl.basis_start = 1'b0;
      repeat (wait_cycles) tick();

      // An abort while the first layers are being read, before the extraction starts
      if (abort_early) begin
        ctrl.basis_abort = 1'b1;
        tick();
        ctrl.basis_abort = 1'b0;
        extractions++;
        aborted_cases++;
        tick();
        compare(1'b0);
        return;
      end

      ctrl.extract_start = 1'b1;
      tick();
      ctrl.extract_start = 1'b0;
    end
    started = cycle;
    limit = 2000 + 60 * (longint'(case_layers) + longint'(expected_seeds.size()));
    done = 1'b0;
    busy_cycles = 1;

    forever begin
      if (ctrl.extract_done) begin
        done = 1'b1;
        break;
      end
      if (abort_planned && busy_cycles > abort_after) begin
        ctrl.basis_abort = 1'b1;
        tick();
        ctrl.basis_abort = 1'b0;
        break;
      end
      if (cycle - started > limit) begin
        fail($sformatf("watchdog: no extract_done after %0d cycles", limit));
        $display("  case: %s", describe_case());
        $display("TEST FAILED");
        $fatal(1, "watchdog");
      end
      tick();
      busy_cycles++;
    end
    extractions++;

    // The monitor has taken every transfer up to here after one more edge
    tick();

    if (done) begin
      compare(1'b1);
    end else if (abort_planned) begin
      aborted_cases++;
      compare(1'b0);
    end

    // Without stalls the extraction takes one cycle per layer or per seed, whichever is more
    if (done && fast) begin
      foreach (layer_seeds[layer]) begin
        layer_seeds[layer] = 0;
      end
      foreach (expected_seeds[index]) begin
        layer_seeds[expected_seeds[index].layer]++;
      end
      slack = int'(busy_cycles);
      for (int unsigned layer = 0; layer < case_layers; layer++) begin
        slack -= (layer_seeds[layer] > 1) ? int'(layer_seeds[layer]) : 1;
      end
      if (slack > worst_slack) begin
        worst_slack = slack;
      end
      if (slack > int'(PIPELINE_SLACK)) begin
        fail($sformatf(
             "extraction took %0d cycles, %0d over one per layer or seed", busy_cycles, slack));
      end
    end
  endtask

  // Global watchdog
  always @(posedge clk) begin
    if (max_cycles > 0 && cycle > longint'(max_cycles)) begin
      $display("ERROR watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  initial begin
    string pattern_name;

    if (!$value$plusargs("seed=%d", seed)) begin
      $display("ERROR no +seed given");
      $display("TEST FAILED");
      $fatal(1, "no seed");
    end
    if (!$value$plusargs("cases=%d", cases)) cases = 200;
    if (!$value$plusargs("pattern=%s", pattern_name)) pattern_name = "mixed";
    if (!$value$plusargs("pred=%d", predecoder_setting)) predecoder_setting = 2;
    if (!$value$plusargs("layers=%d", layers_setting)) layers_setting = 0;
    if (!$value$plusargs("max_layers=%d", max_layers)) max_layers = WINDOW_LAYERS;
    if (!$value$plusargs("open=%d", open_setting)) open_setting = 2;
    if (!$value$plusargs("basis=%d", basis_setting)) basis_setting = 2;
    if (!$value$plusargs("stall=%d", stall_setting)) stall_setting = -1;
    if (!$value$plusargs("latency=%d", max_latency)) max_latency = 4;
    if (!$value$plusargs("abort=%d", abort_percent)) abort_percent = 0;
    if (!$value$plusargs("early_abort=%d", early_abort_percent)) early_abort_percent = 0;
    if (!$value$plusargs("together=%d", together_percent)) together_percent = 0;
    if (!$value$plusargs("slow=%d", slow_percent)) slow_percent = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 40_000_000;
    fast = $test$plusargs("fast");
    require_kinds = $test$plusargs("require_kinds");
    verbose = $test$plusargs("verbose");

    case (pattern_name)
      "mixed":   pattern = PATTERN_MIXED;
      "density": pattern = PATTERN_DENSITY;
      "motif":   pattern = PATTERN_MOTIF;
      "dense":   pattern = PATTERN_DENSE;
      "empty":   pattern = PATTERN_EMPTY;
      default: begin
        $display("ERROR unknown +pattern=%s", pattern_name);
        $display("TEST FAILED");
        $fatal(1, "bad pattern");
      end
    endcase

    case_state = 64'(seed) * 64'd2 + 64'd1;
    timing_state = 64'(seed) * 64'd2 + 64'd2;
    store_ready_percent = 100;
    sink_stall_percent = 0;
    case_latency = 1;

    ctrl.ctx = '0;
    ctrl.carry_row = '0;
    ctrl.basis_start = 1'b0;
    ctrl.extract_start = 1'b0;
    ctrl.basis_abort = 1'b0;
    ctrl.experiment_start = 1'b0;
    ctrl.scan_start = 1'b0;
    ctrl.drain_start = 1'b0;
    ctrl.basis_finish = 1'b0;
    rst_n = 1'b0;
    repeat (4) tick();
    rst_n = 1'b1;
    repeat (2) tick();

    for (int unsigned index = 0; index < cases; index++) begin
      run_case(index);
    end
    repeat (20) tick();

    $display("extractions %0d (aborted %0d), seeds %0d", extractions, aborted_cases, seeds_total);
    $display("matches: space pairs %0d, time pairs %0d, boundary %0d, future %0d",
             kind_count[MATCH_SPACE_PAIR], kind_count[MATCH_TIME_PAIR], kind_count[MATCH_BOUNDARY],
             kind_count[MATCH_FUTURE]);
    if (truncated_cases != 0) begin
      $display("model queue overflowed before growth in %0d cases", truncated_cases);
    end
    if (fast) begin
      $display("largest slack over one cycle per layer or seed: %0d cycles", worst_slack);
    end
    if (require_kinds) begin
      for (int kind = 0; kind < MATCH_KINDS; kind++) begin
        if (kind_count[kind] == 0) begin
          fail($sformatf("no match of kind %s was exercised", match_kind_e'(kind)));
        end
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1, "mismatches");
    end
  end

endmodule
