// Per-window checks and measurements on the links inside the block
module ufd_tb_window_monitor
  import ufd_pkg::*;
  import ufd_tb_pkg::*;
(
  input logic            clk,
  input logic            rst_n,
  // The monitor modport of ufd_round_if leaves out the rows, so the whole interface is taken
  ufd_round_if           round_bus,
  ufd_ctrl_if.monitor    ctrl,
  ufd_row_if.monitor     row_bus,
  ufd_seed_if.monitor    seed_bus,
  ufd_fusion_if.monitor  match_push,
  ufd_fusion_if.monitor  scan_push,
  ufd_attach_if.monitor  attach_bus,
  ufd_union_if.monitor   union_bus,
  ufd_toggle_if.monitor  toggle_bus,
  ufd_handoff_if.monitor handoff
);

  // Rounds as stored, by slot
  det_row_t       stored_rows[2][STORE_ROUNDS];
  longint         trigger_cycles[$];
  longint         experiment_round;

  // Results for the test program
  window_record_t windows[$];
  string          window_defects[$];
  carry_record_t  carries[$];
  longint         experiments_started;
  longint         bases_compared;
  longint         bases_aborted;
  longint         model_aborts;
  longint         queue_aborts;
  longint         step_aborts;
  longint         handoffs;
  longint         extract_cycles;
  longint         scan_cycles;
  longint         drain_cycles;
  longint         peel_cycles;
  longint         handoff_wait_cycles;
  longint         window_cycles;

  bit             trace_compare;
  bit             rst_n_before;
  bit             units_reset;
  frame_t         expected_frame[2];
  flip_row_t      expected_flips[2];

  // Window and basis in flight
  window_record_t current;
  string          current_defects;
  int             window_in_experiment;
  basis_ctx_t     ctx;
  bit             basis_running;
  det_row_t       carry_at_extract;
  det_row_t       defect_rows[WINDOW_LAYERS];
  status_row_t    status_rows[WINDOW_LAYERS];
  bit             row_seen[WINDOW_LAYERS];
  trace_event_t   rtl_seeds[$];
  trace_event_t   rtl_matches[$];
  trace_event_t   rtl_attaches[$];
  trace_event_t   rtl_queued[$];
  trace_event_t   rtl_unions[$];
  bit             rtl_corrections[int];
  int             rtl_steps;
  bit             rtl_queue_overflow;
  bit             rtl_walk_overflow;
  longint         extract_start_cycle;
  longint         scan_start_cycle;
  longint         drain_start_cycle;
  longint         last_drain_done_cycle;
  longint         basis_done_cycle;

  function automatic string context_name();
    string top;
    top = ctx.open_top ? "open" : "closed";
    return $sformatf("experiment %0d window %0d (first round %0d, %0d layers, %s top) basis %s, %s",
                     current.experiment, window_in_experiment, current.first_round, ctx.layers,
                     top, basis_name(ctx.basis), cfg_name(ctx.cfg));
  endfunction

  function automatic int edge_key(vertex_t vertex, dir_e dir);
    vertex_t far_end;
    far_end = edge_far_end(ctx.basis, vertex, dir, ctx.layers);
    if (far_end == BOUNDARY_VERTEX || vertex < far_end) return int'(vertex) * 8 + int'(dir);
    return int'(far_end) * 8 + int'(opposite_dir(dir));
  endfunction

  function automatic string event_name(trace_event_t item, bit with_arg);
    string text;
    text = $sformatf("%s %s", vertex_name(item.vertex), dir_name(item.dir));
    if (with_arg) text = {text, $sformatf(" [%0h]", item.arg)};
    return text;
  endfunction

  // Lists must be equal, or for an aborted basis agree as far as both go
  function automatic void compare_list(string name, ref trace_event_t rtl[$],
                                       ref trace_event_t model[$], input bit prefix,
                                       input bit with_arg);
    int count;
    count = (rtl.size() < model.size()) ? rtl.size() : model.size();
    for (int k = 0; k < count; k++) begin
      if (rtl[k].vertex != model[k].vertex || rtl[k].dir != model[k].dir ||
          (with_arg && rtl[k].arg != model[k].arg)) begin
        fail($sformatf("%s: %s %0d differs, RTL %s, model %s", context_name(), name, k,
                       event_name(rtl[k], with_arg), event_name(model[k], with_arg)));
      end
    end
    if (!prefix && rtl.size() != model.size()) begin
      fail($sformatf("%s: RTL gave %0d %s events, model %0d (first extra: %s)", context_name(),
                     rtl.size(), name, model.size(), event_name(
                     (rtl.size() > model.size()) ? rtl[count] : model[count], with_arg)));
    end
  endfunction

  function automatic logic [1:0] field_weight(logic [1:0] field);
    return (field == 2'd0) ? 2'd1 : field;
  endfunction

  // Both ends of a pair start one below the lowest class weight, and a boundary or future match
  // at the weight of its edge
  function automatic logic [1:0] match_radius(int vertex, int dir);
    logic [1:0] lowest;
    vertex_t far_end;
    far_end = edge_far_end(ctx.basis, vertex_t'(vertex), dir_e'(dir), ctx.layers);
    if (far_end == BOUNDARY_VERTEX) begin
      return class_weight(ctx.cfg, edge_class(ctx.basis, vertex_t'(vertex), dir_e'(dir)));
    end
    lowest = field_weight(ctx.cfg.weight_space);
    if (field_weight(ctx.cfg.weight_time) < lowest) lowest = field_weight(ctx.cfg.weight_time);
    if (field_weight(ctx.cfg.weight_bound) < lowest) lowest = field_weight(ctx.cfg.weight_bound);
    return lowest - 2'd1;
  endfunction

  function automatic void compare_with_model(bit rtl_aborted);
    trace_event_t model_seeds[$];
    trace_event_t model_matches[$];
    trace_event_t model_attaches[$];
    trace_event_t model_queued[$];
    trace_event_t model_unions[$];
    bit model_corrections[int];
    logic [1:0] expected_radius[int];
    int model_steps;
    int model_done_steps;
    int abort_cause;
    int model_aborted;
    int kind;
    int vertex;
    int dir;
    int arg;
    bit prefix;
    bit extraction_cut;
    bit matches_listed;

    // An abort during extraction leaves the upper layers unsent, so the model takes those from
    // the stored rounds
    extraction_cut = 1'b0;
    for (int t = 0; t < int'(ctx.layers); t++) begin
      det_row_t defects;
      defects = defect_rows[t];
      if (!row_seen[t]) begin
        if (!rtl_aborted) fail($sformatf("%s: no status row for layer %0d", context_name(), t));
        defects = stored_rows[ctx.basis][slot_t'(ctx.base_slot + slot_t'(t))];
        if (t == 0) defects ^= carry_at_extract;
        extraction_cut = 1'b1;
      end
      ufd_model_load_layer(t, {4'd0, defects});
    end
    ufd_model_set_cfg(int'(ctx.cfg.weight_space), int'(ctx.cfg.weight_time),
                      int'(ctx.cfg.weight_bound), int'(ctx.cfg.predecoder_en));
    model_aborted = ufd_model_decode_basis(int'(ctx.basis), int'(ctx.layers), int'(ctx.open_top));
    apply_model_cfg(model_cfg);
    if (model_aborted < 0) fail($sformatf("%s: the model refused the window", context_name()));

    model_steps = 0;
    model_done_steps = -1;
    abort_cause = 0;
    while (ufd_model_trace_next(kind, vertex, dir, arg) != 0) begin
      trace_event_t item;
      item = '{vertex: vertex, dir: dir, arg: arg};
      case (kind)
        TRACE_SEED: model_seeds.push_back(item);
        TRACE_MATCH: begin
          model_matches.push_back(item);
          expected_radius[vertex] = match_radius(vertex, dir);
          if (edge_far_end(ctx.basis, vertex_t'(vertex), dir_e'(dir), ctx.layers) !=
              BOUNDARY_VERTEX) begin
            expected_radius[int'(edge_far_end(ctx.basis, vertex_t'(vertex), dir_e'(dir),
                                              ctx.layers))] = match_radius(vertex, dir);
          end
        end
        TRACE_STEP: model_steps++;
        TRACE_ATTACH: model_attaches.push_back(item);
        TRACE_QUEUE: model_queued.push_back(item);
        TRACE_UNION: model_unions.push_back(item);
        TRACE_DROP: ;
        TRACE_ABORT: abort_cause = arg;
        TRACE_DONE: model_done_steps = arg;
        TRACE_CORRECTION: model_corrections[vertex*8+dir] = 1'b1;
        default: fail($sformatf("%s: model trace kind %0d unknown", context_name(), kind));
      endcase
    end
    if ((model_aborted != 0) != (abort_cause != 0)) begin
      fail($sformatf("%s: model returned %0d but its trace has abort cause %0d", context_name(),
                     model_aborted, abort_cause));
    end

    // Defects start in a cluster, and matched ones at their match radius. A model that overflows
    // the queue with its matches stops listing them, so a defect whose match was never queued may
    // then carry any radius.
    matches_listed = !(model_aborted != 0 && model_steps == 0);
    for (int t = 0; t < int'(ctx.layers); t++) begin
      for (int s = 0; s < int'(DETECTORS); s++) begin
        logic [1:0] radius;
        radius = expected_radius.exists(t * 64 + s) ? expected_radius[t*64+s] : 2'd0;
        if (status_rows[t][s].in_cluster && status_rows[t][s].radius != radius &&
            (matches_listed || expected_radius.exists(t * 64 + s))) begin
          fail($sformatf("%s: status row gives defect %s radius %0d, model matches give %0d",
                         context_name(), vertex_name(t * 64 + s), status_rows[t][s].radius,
                         radius));
        end
        if (!status_rows[t][s].in_cluster && status_rows[t][s].radius != 2'd0) begin
          fail($sformatf("%s: status row gives fresh vertex %s radius %0d", context_name(),
                         vertex_name(t * 64 + s), status_rows[t][s].radius));
        end
      end
    end

    // Interfaces in the order the data passes through the units
    prefix = rtl_aborted && model_aborted != 0;
    compare_list("seed", rtl_seeds, model_seeds, prefix && extraction_cut, 1'b0);
    compare_list("match", rtl_matches, model_matches, prefix, 1'b0);
    compare_list("attach", rtl_attaches, model_attaches, prefix, 1'b1);
    compare_list("queued fusion", rtl_queued, model_queued, prefix, 1'b0);
    compare_list("union", rtl_unions, model_unions, prefix, 1'b1);
    if (rtl_aborted && model_aborted == 0) begin
      fail($sformatf("%s: RTL aborted (queue overflow %0d, walk overflow %0d, %0d steps), model did not",
                     context_name(), rtl_queue_overflow, rtl_walk_overflow, rtl_steps));
    end
    if (!rtl_aborted && model_aborted != 0) begin
      fail($sformatf("%s: model aborted (cause %0d after %0d steps), RTL finished after %0d steps",
                     context_name(), abort_cause, model_steps, rtl_steps));
    end
    if (rtl_steps != model_steps) begin
      fail($sformatf("%s: RTL ran %0d growth steps, model %0d", context_name(), rtl_steps,
                     model_steps));
    end
    if (model_aborted != 0) begin
      if (abort_cause == 1 && !rtl_queue_overflow) begin
        fail($sformatf("%s: model overflowed the fusion queue, RTL aborted otherwise",
                       context_name()));
      end
      if (rtl_walk_overflow) fail($sformatf("%s: tree walk overflow", context_name()));
      if (abort_cause == 1) queue_aborts++;
      else step_aborts++;
      model_aborts++;
      return;
    end
    if (model_done_steps >= 0 && model_done_steps != rtl_steps) begin
      fail($sformatf("%s: model trace reports %0d steps, RTL ran %0d", context_name(),
                     model_done_steps, rtl_steps));
    end

    // Correction set
    foreach (rtl_corrections[key]) begin
      if (rtl_corrections[key] && !model_corrections.exists(key)) begin
        fail($sformatf("%s: RTL corrects %s %s, model does not", context_name(),
                       vertex_name(key / 8), dir_name(key % 8)));
      end
    end
    foreach (model_corrections[key]) begin
      if (!rtl_corrections.exists(key) || !rtl_corrections[key]) begin
        fail($sformatf("%s: model corrects %s %s, RTL does not", context_name(),
                       vertex_name(key / 8), dir_name(key % 8)));
      end
    end
  endfunction

  // What the commit unit must hand over for the basis just finished
  function automatic void expect_commit(bit aborted);
    int index;
    index = int'(ctx.basis);
    expected_frame[index] = '0;
    expected_flips[index] = '0;
    if (aborted) return;
    foreach (rtl_corrections[key]) begin
      int vertex;
      int dir;
      int layer;
      int qubit;
      if (!rtl_corrections[key]) continue;
      vertex = key / 8;
      dir = key % 8;
      layer = vertex / 64;
      qubit = edge_qubit(ctx.basis, vertex % 64, dir);
      if (qubit < 0 || (ctx.open_top && layer >= int'(COMMIT_LAYERS))) continue;
      expected_frame[index][qubit] ^= 1'b1;
      if (on_support(ctx.basis, qubit)) expected_flips[index][layer] ^= 1'b1;
    end
  endfunction

  function automatic void clear_basis();
    rtl_seeds.delete();
    rtl_matches.delete();
    rtl_attaches.delete();
    rtl_queued.delete();
    rtl_unions.delete();
    rtl_corrections.delete();
    rtl_steps = 0;
    rtl_queue_overflow = 1'b0;
    rtl_walk_overflow = 1'b0;
    for (int t = 0; t < int'(WINDOW_LAYERS); t++) begin
      defect_rows[t] = '0;
      status_rows[t] = '0;
      row_seen[t] = 1'b0;
    end
  endfunction

  // Defects of the basis as (layer,detector), a matched one marked with *
  function automatic string defect_text();
    bit matched[int];
    string text;
    foreach (rtl_matches[k]) begin
      vertex_t far_end;
      matched[rtl_matches[k].vertex] = 1'b1;
      far_end = edge_far_end(ctx.basis, vertex_t'(rtl_matches[k].vertex),
                             dir_e'(rtl_matches[k].dir), ctx.layers);
      if (far_end != BOUNDARY_VERTEX) matched[int'(far_end)] = 1'b1;
    end
    text = $sformatf("  basis %s:", basis_name(ctx.basis));
    foreach (rtl_seeds[k]) begin
      text = {text, " ", vertex_name(rtl_seeds[k].vertex), matched.exists(rtl_seeds[k].vertex) ? "*" : ""};
    end
    return {text, "\n"};
  endfunction

  function automatic void finish_basis(bit aborted);
    int index;
    index = int'(ctx.basis);
    if (trace_compare) compare_with_model(aborted);
    expect_commit(aborted);
    current.defects[index] = rtl_seeds.size();
    current.steps[index] = rtl_steps;
    current.unions[index] = rtl_unions.size();
    current.queued[index] = rtl_queued.size() + rtl_matches.size();
    current.aborted[index] = aborted;
    current.matched[index] = rtl_matches.size();
    current_defects = {current_defects, defect_text()};
    bases_compared++;
    if (aborted) bases_aborted++;
    basis_running = 1'b0;
    basis_done_cycle = cycle_count;
  endfunction

  function automatic void clear_all();
    trigger_cycles.delete();
    experiment_round = 0;
    basis_running = 1'b0;
    window_in_experiment = 0;
    clear_basis();
  endfunction

  initial begin
    experiments_started = 0;
    bases_compared = 0;
    bases_aborted = 0;
    model_aborts = 0;
    queue_aborts = 0;
    step_aborts = 0;
    handoffs = 0;
    extract_cycles = 0;
    scan_cycles = 0;
    drain_cycles = 0;
    peel_cycles = 0;
    handoff_wait_cycles = 0;
    window_cycles = 0;
    current = '{default: 0};
    carry_at_extract = '0;
    ctx = '0;
    expected_frame = '{default: '0};
    expected_flips = '{default: '0};
    if (!$value$plusargs("trace_compare=%d", trace_compare)) trace_compare = 1'b1;
    clear_all();

    // The units are reset at the edges after those that sample rst_n low, and hold random
    // contents up to the first edge after power-up
    rst_n_before = 1'b0;
    forever begin
      @(posedge clk);
      units_reset = !rst_n_before;
      rst_n_before = rst_n;
      if (units_reset) begin
        clear_all();
        continue;
      end

      // Stored rounds and window triggers
      if (round_bus.valid && round_bus.ready) begin
        stored_rows[BASIS_X][round_bus.slot] = round_bus.row_x;
        stored_rows[BASIS_Z][round_bus.slot] = round_bus.row_z;

        // The round field wraps at 65536, which is not a multiple of 11, so rounds are counted here
        experiment_round = round_bus.first ? 0 : experiment_round + 1;
        if (round_bus.last || (experiment_round >= 21 && (experiment_round - 21) % 11 == 0)) begin
          trigger_cycles.push_back(cycle_count);
        end
      end

      if (ctrl.experiment_start) begin
        experiments_started++;
        window_in_experiment = 0;
      end

      if (ctrl.basis_start) begin
        ctx = ctrl.ctx;
        basis_running = 1'b1;
        clear_basis();
        if (ctrl.ctx.basis == BASIS_X) begin
          current = '{default: 0};
          current_defects = "";
          current.experiment = int'(experiments_started) - 1;
          current.window = window_in_experiment;
          current.cfg = ctrl.ctx.cfg;
          current.start_cycle = cycle_count;
          current.last = !ctrl.ctx.open_top;
          current.rounds = ctrl.ctx.open_top ? int'(COMMIT_LAYERS) : int'(ctrl.ctx.layers);
          current.first_round = window_in_experiment * int'(COMMIT_LAYERS);
        end
      end

      // Phase cycles
      if (ctrl.extract_start) begin
        extract_start_cycle = cycle_count;
        carry_at_extract = ctrl.ctx.apply_carry ? ctrl.carry_row : '0;
        if (ctrl.ctx.apply_carry) begin
          carries.push_back('{experiment: current.experiment, window: window_in_experiment,
                              basis: ctrl.ctx.basis, carry: ctrl.carry_row});
        end
      end
      if (ctrl.extract_done) begin
        extract_cycles += cycle_count - extract_start_cycle;
        current.extract_cycles += int'(cycle_count - extract_start_cycle);
      end
      if (ctrl.scan_start) begin
        scan_start_cycle = cycle_count;
        rtl_steps++;
      end
      if (ctrl.scan_done) begin
        scan_cycles += cycle_count - scan_start_cycle;
        current.scan_cycles += int'(cycle_count - scan_start_cycle);
      end
      if (ctrl.drain_start) drain_start_cycle = cycle_count;
      if (ctrl.drain_done) begin
        drain_cycles += cycle_count - drain_start_cycle;
        current.drain_cycles += int'(cycle_count - drain_start_cycle);
        last_drain_done_cycle = cycle_count;
      end
      if (ctrl.queue_overflow) rtl_queue_overflow = 1'b1;
      if (ctrl.walk_overflow) rtl_walk_overflow = 1'b1;

      // Defect rows against the stored rounds and the carry
      if (row_bus.valid && row_bus.ready) begin
        det_row_t defects;
        det_row_t expected;
        slot_t slot;
        for (int s = 0; s < int'(DETECTORS); s++) defects[s] = row_bus.status[s].in_cluster;
        slot = slot_t'(ctx.base_slot + slot_t'(row_bus.layer));
        expected = stored_rows[ctx.basis][slot];
        if (row_bus.layer == '0) expected ^= carry_at_extract;
        if (int'(row_bus.layer) >= int'(ctx.layers)) begin
          fail($sformatf("%s: status row for layer %0d", context_name(), row_bus.layer));
        end else begin
          if (defects != expected) begin
            string source;
            source = (row_bus.layer == '0 && ctx.apply_carry) ? " with the carry" : "";
            fail($sformatf("%s: layer %0d defects %h, stored round in slot %0d%s gives %h",
                           context_name(), row_bus.layer, defects, slot, source, expected));
          end
          defect_rows[row_bus.layer] = defects;
          status_rows[row_bus.layer] = row_bus.status;
          row_seen[row_bus.layer] = 1'b1;
        end
      end

      // Decode events
      if (seed_bus.fire) rtl_seeds.push_back('{vertex: int'(seed_bus.vertex), dir: 0, arg: 0});
      if (match_push.valid && match_push.ready) begin
        rtl_matches.push_back('{vertex: int'(match_push.entry.vertex),
                                dir: int'(match_push.entry.dir), arg: 0});
      end
      if (attach_bus.fire) begin
        rtl_attaches.push_back('{vertex: int'(attach_bus.vertex), dir: int'(attach_bus.tree_dir),
                                 arg: int'(edge_far_end(ctx.basis, attach_bus.vertex,
                                                        attach_bus.tree_dir, ctx.layers))});
      end
      if (scan_push.valid && scan_push.ready) begin
        rtl_queued.push_back('{vertex: int'(scan_push.entry.vertex),
                               dir: int'(scan_push.entry.dir), arg: 0});
      end
      if (union_bus.valid && union_bus.ready) begin
        rtl_unions.push_back('{vertex: int'(union_bus.fusion.vertex),
                               dir: int'(union_bus.fusion.dir),
                               arg: int'({union_bus.near_parity, union_bus.near_boundary,
                                          union_bus.far_parity, union_bus.far_boundary})});
      end
      if (toggle_bus.valid) begin
        int key;
        key = edge_key(toggle_bus.edge_ref.vertex, toggle_bus.edge_ref.dir);
        rtl_corrections[key] = rtl_corrections.exists(key) ? !rtl_corrections[key] : 1'b1;
      end

      // End of a basis
      if (ctrl.basis_finish || ctrl.basis_abort) begin
        if (!basis_running) fail("basis finished or aborted with no basis running");
        if (ctrl.basis_finish) begin
          peel_cycles += cycle_count - last_drain_done_cycle;
          current.peel_cycles += int'(cycle_count - last_drain_done_cycle);
        end
        finish_basis(ctrl.basis_abort);
      end

      // Commit results against the corrections seen on the toggle link
      if (handoff.frame_valid && !handoff.frame_clear &&
          handoff.frame_delta != expected_frame[handoff.frame_basis]) begin
        fail($sformatf("%s: commit hands over frame delta %h for basis %s, corrections give %h",
                       context_name(), handoff.frame_delta, basis_name(handoff.frame_basis),
                       expected_frame[handoff.frame_basis]));
      end

      // Hand-off and latency
      if (handoff.valid && handoff.ready) begin
        if (handoff.flips_x != expected_flips[BASIS_X] ||
            handoff.flips_z != expected_flips[BASIS_Z]) begin
          fail($sformatf("%s: hand-off flips X %h Z %h, corrections give X %h Z %h",
                         context_name(), handoff.flips_x, handoff.flips_z,
                         expected_flips[BASIS_X], expected_flips[BASIS_Z]));
        end
        handoffs++;
        handoff_wait_cycles += cycle_count - basis_done_cycle;
        window_cycles += cycle_count - current.start_cycle;
        if (trigger_cycles.size() == 0) begin
          fail("window handed off with no trigger round on record");
        end else begin
          current.trigger_cycle = trigger_cycles.pop_front();
          current.handoff_cycle = cycle_count;
          current.latency = int'(cycle_count - current.trigger_cycle);
        end
        windows.push_back(current);
        window_defects.push_back(current_defects);
        window_in_experiment++;
      end
    end
  end

endmodule
