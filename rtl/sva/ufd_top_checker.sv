// Decode invariants checked on the links inside ufd_top
module ufd_top_checker
  import ufd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
          ufd_ctrl_if.monitor                 ctrl,
          ufd_row_if.monitor                  row_bus,
          ufd_seed_if.monitor                 seed_bus,
          ufd_attach_if.monitor               attach_bus,
          ufd_union_if.monitor                union_bus,
          ufd_toggle_if.monitor               toggle_bus,
          ufd_handoff_if.monitor              handoff,
    input logic                  [AXIS_W-1:0] m_axis_tdata,
    input logic                               m_axis_tvalid,
    input logic                               m_axis_tready,
    input logic                               m_axis_tlast,
    input logic                               m_axis_tuser
);

  typedef logic [WINDOW_LAYERS-1:0][DETECTORS-1:0] vertex_set_t;

  localparam int unsigned SHADOW_SIZE = 2 ** VERTEX_W;
  localparam layer_t CARRY_LOW_LAYER = layer_t'(COMMIT_LAYERS - 1);
  localparam layer_t CARRY_HIGH_LAYER = layer_t'(COMMIT_LAYERS);
  localparam logic [3:0] LAST_TRAILER_BEAT = 4'(TRAILER_BEATS - 1);
  localparam layer_t LAYER_END = layer_t'(WINDOW_LAYERS);
  localparam det_t DET_END = det_t'(DETECTORS);
  localparam logic [LAYER_COUNT_W-1:0] FULL_WINDOW = LAYER_COUNT_W'(WINDOW_LAYERS);
  localparam logic [LAYER_COUNT_W-1:0] COMMIT_COUNT = LAYER_COUNT_W'(COMMIT_LAYERS);

  function automatic vertex_set_t vertex_bit(vertex_t vertex);
    vertex_set_t bits;
    bits = '0;
    if (vertex.layer < LAYER_END && vertex.det < DET_END) begin
      bits[vertex.layer][vertex.det] = 1'b1;
    end
    return bits;
  endfunction

  function automatic vertex_set_t layer_mask(logic [LAYER_COUNT_W-1:0] count);
    vertex_set_t mask;
    mask = '0;
    for (int unsigned t = 0; t < WINDOW_LAYERS; t++) begin
      if (t < 32'(count)) mask[t] = '1;
    end
    return mask;
  endfunction

  function automatic det_row_t in_cluster_bits(status_row_t status);
    det_row_t bits;
    for (int unsigned s = 0; s < DETECTORS; s++) bits[s] = status[s].in_cluster;
    return bits;
  endfunction

  function automatic string first_vertex(vertex_set_t set);
    for (int unsigned t = 0; t < WINDOW_LAYERS; t++) begin
      for (int unsigned s = 0; s < DETECTORS; s++) begin
        if (set[t][s]) return $sformatf("vertex (%0d,%0d)", t, s);
      end
    end
    return "no vertex";
  endfunction

  // Detection events explained

  vertex_set_t defects;
  vertex_set_t incidence;
  vertex_set_t toggle_ends;
  vertex_t     toggle_far;
  logic        toggle_is_carry;
  det_row_t    carry_delta;
  det_row_t    carry_step;
  det_row_t    carry_expected    [2];
  logic        check_pending;
  basis_e      check_basis;
  vertex_set_t commit_mask;
  vertex_set_t window_mask;
  vertex_set_t commit_residual;
  vertex_set_t window_residual;
  logic        toggle_edge_valid;

  always_comb begin
    toggle_far = edge_far_end(ctrl.ctx.basis, toggle_bus.edge_ref.vertex, toggle_bus.edge_ref.dir,
                              ctrl.ctx.layers);
    toggle_is_carry = ctrl.ctx.open_top &&
        ((toggle_bus.edge_ref.vertex.layer == CARRY_LOW_LAYER &&
          toggle_bus.edge_ref.dir == DIR_UP) ||
         (toggle_bus.edge_ref.vertex.layer == CARRY_HIGH_LAYER &&
          toggle_bus.edge_ref.dir == DIR_DOWN));
    toggle_ends = '0;
    carry_step = '0;
    if (toggle_bus.valid) begin
      toggle_ends = vertex_bit(toggle_bus.edge_ref.vertex) ^ vertex_bit(toggle_far);
      if (toggle_is_carry && toggle_bus.edge_ref.vertex.det < DET_END) begin
        carry_step[toggle_bus.edge_ref.vertex.det] = 1'b1;
      end
    end
    toggle_edge_valid = edge_exists(
      ctrl.ctx.basis,
      toggle_bus.edge_ref.vertex,
      toggle_bus.edge_ref.dir,
      ctrl.ctx.layers,
      ctrl.ctx.open_top
    );
    if (LAYER_COUNT_W'(toggle_bus.edge_ref.vertex.layer) >= ctrl.ctx.layers ||
        toggle_bus.edge_ref.vertex.det >= DET_END) begin
      toggle_edge_valid = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      defects <= '0;
      incidence <= '0;
      carry_delta <= '0;
      carry_expected <= '{default: '0};
      check_pending <= 1'b0;
      check_basis <= BASIS_X;
      commit_mask <= '0;
      window_mask <= '0;
    end else begin
      if (ctrl.basis_start) begin
        defects <= '0;
        incidence <= '0;
        carry_delta <= '0;
      end else begin
        if (row_bus.valid && row_bus.ready && row_bus.layer < LAYER_END) begin
          defects[row_bus.layer] <= in_cluster_bits(row_bus.status);
        end
        incidence   <= incidence ^ toggle_ends;
        carry_delta <= carry_delta ^ carry_step;
      end
      check_pending <= ctrl.basis_finish && !ctrl.basis_abort;
      if (ctrl.basis_finish) begin
        check_basis <= ctrl.ctx.basis;
        commit_mask <= layer_mask(ctrl.ctx.open_top ? COMMIT_COUNT : ctrl.ctx.layers);
        window_mask <= layer_mask(ctrl.ctx.layers);
        carry_expected[ctrl.ctx.basis] <= ctrl.ctx.open_top ? (carry_delta ^ carry_step) : '0;
      end
      if (ctrl.basis_abort) carry_expected[ctrl.ctx.basis] <= '0;
      if (ctrl.experiment_start) carry_expected <= '{default: '0};
    end
  end

  assign commit_residual = (incidence ^ defects) & commit_mask;
  assign window_residual = (incidence ^ defects) & window_mask;

  // A timelike edge from layer 10 to 11 explains the commit-side event and becomes the carry
  a_commit_explained :
  assert property (@(posedge clk) disable iff (!rst_n) check_pending |-> commit_residual == '0)
  else
    $error(
        "basis %s: correction does not reproduce the detection event at %s of the commit layers",
        check_basis.name(),
        first_vertex(
            commit_residual
        )
    );

  a_window_explained :
  assert property (@(posedge clk) disable iff (!rst_n) check_pending |-> window_residual == '0)
  else
    $error(
        "basis %s: correction does not reproduce the detection event at %s of the window",
        check_basis.name(),
        first_vertex(
            window_residual
        )
    );

  a_toggle_edge_exists :
  assert property (@(posedge clk) disable iff (!rst_n) toggle_bus.valid |-> toggle_edge_valid)
  else
    $error(
        "correction on %0d/%0d dir %0d, which is no edge of a %0d-layer window",
        toggle_bus.edge_ref.vertex.layer,
        toggle_bus.edge_ref.vertex.det,
        toggle_bus.edge_ref.dir,
        ctrl.ctx.layers
    );

  a_carry_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl.extract_start && ctrl.ctx.apply_carry |->
      ctrl.carry_row == carry_expected[ctrl.ctx.basis])
  else
    $error(
        "basis %s: carry %h, previous window's timelike corrections give %h",
        ctrl.ctx.basis.name(),
        ctrl.carry_row,
        carry_expected[ctrl.ctx.basis]
    );

  // Shadow clusters

  typedef enum logic [3:0] {
    SHADOW_OK,
    SHADOW_SEED_TAKEN,
    SHADOW_SEED_ORDER,
    SHADOW_ATTACH_TAKEN,
    SHADOW_ATTACH_ROOT,
    SHADOW_ATTACH_INACTIVE,
    SHADOW_ATTACH_EDGE,
    SHADOW_UNION_OUTSIDE,
    SHADOW_UNION_SAME,
    SHADOW_UNION_STATE,
    SHADOW_IDLE_EVENT
  } shadow_fault_e;

  typedef struct packed {
    shadow_fault_e fault;
    vertex_t       vertex;
  } shadow_report_t;

  vertex_t               shadow_parent   [SHADOW_SIZE];
  logic           [31:0] shadow_tag      [SHADOW_SIZE];
  logic                  shadow_parity   [SHADOW_SIZE];
  logic                  shadow_boundary [SHADOW_SIZE];
  logic           [31:0] shadow_epoch;
  int unsigned           shadow_active;
  logic                  seed_seen;
  vertex_t               last_seed;
  logic                  basis_running;

  int unsigned           shadow_active_q;
  shadow_report_t        shadow_report;

  function automatic logic shadow_member(vertex_t vertex);
    return shadow_tag[vertex] == shadow_epoch;
  endfunction

  function automatic logic shadow_is_active(vertex_t root);
    return shadow_parity[root] && !shadow_boundary[root];
  endfunction

  function automatic vertex_t shadow_find(vertex_t vertex);
    vertex_t node;
    node = vertex;
    while (shadow_parent[node] != node) begin
      shadow_parent[node] = shadow_parent[shadow_parent[node]];
      node = shadow_parent[node];
    end
    return node;
  endfunction

  function automatic void shadow_make(vertex_t vertex, logic parity, logic boundary);
    shadow_tag[vertex] = shadow_epoch;
    shadow_parent[vertex] = vertex;
    shadow_parity[vertex] = parity;
    shadow_boundary[vertex] = boundary;
  endfunction

  // Tags are cleared at reset and on epoch wrap because the arrays start random
  function automatic void shadow_clear();
    for (int unsigned k = 0; k < SHADOW_SIZE; k++) shadow_tag[k] = '0;
    shadow_epoch = '0;
    shadow_active = 0;
    seed_seen = 1'b0;
    basis_running = 1'b0;
  endfunction

  function automatic void shadow_open();
    if (shadow_epoch == '1) shadow_clear();
    shadow_epoch = shadow_epoch + 1'b1;
    shadow_make(BOUNDARY_VERTEX, 1'b0, 1'b1);
    shadow_active = 0;
    seed_seen = 1'b0;
    basis_running = 1'b1;
  endfunction

  function automatic void shadow_close();
    basis_running = 1'b0;
  endfunction

  function automatic shadow_fault_e shadow_seed(vertex_t vertex);
    if (!basis_running) return SHADOW_IDLE_EVENT;
    if (shadow_member(vertex)) return SHADOW_SEED_TAKEN;
    if (seed_seen && vertex <= last_seed) return SHADOW_SEED_ORDER;
    seed_seen = 1'b1;
    last_seed = vertex;
    shadow_make(vertex, 1'b1, 1'b0);
    shadow_active++;
    return SHADOW_OK;
  endfunction

  function automatic shadow_fault_e shadow_attach(vertex_t vertex, vertex_t root, dir_e tree_dir);
    vertex_t attacher;
    if (!basis_running) return SHADOW_IDLE_EVENT;
    if (shadow_member(vertex)) return SHADOW_ATTACH_TAKEN;
    if (!shadow_member(root)) return SHADOW_ATTACH_ROOT;
    if (!shadow_is_active(shadow_find(root))) return SHADOW_ATTACH_INACTIVE;
    attacher = edge_far_end(ctrl.ctx.basis, vertex, tree_dir, ctrl.ctx.layers);
    if (!shadow_member(attacher) || shadow_find(attacher) != shadow_find(root)) begin
      return SHADOW_ATTACH_EDGE;
    end
    shadow_make(vertex, 1'b0, 1'b0);
    shadow_parent[vertex] = shadow_find(root);
    return SHADOW_OK;
  endfunction

  function automatic shadow_fault_e shadow_union(edge_ref_t fusion, logic near_parity,
                                                 logic near_boundary, logic far_parity,
                                                 logic far_boundary);
    vertex_t far_end;
    vertex_t near_root;
    vertex_t far_root;
    if (!basis_running) return SHADOW_IDLE_EVENT;
    far_end = edge_far_end(ctrl.ctx.basis, fusion.vertex, fusion.dir, ctrl.ctx.layers);
    if (!shadow_member(fusion.vertex) || !shadow_member(far_end)) return SHADOW_UNION_OUTSIDE;
    near_root = shadow_find(fusion.vertex);
    far_root  = shadow_find(far_end);
    if (near_root == far_root) return SHADOW_UNION_SAME;
    if (shadow_parity[near_root] != near_parity || shadow_boundary[near_root] != near_boundary ||
        shadow_parity[far_root] != far_parity || shadow_boundary[far_root] != far_boundary) begin
      return SHADOW_UNION_STATE;
    end
    if (shadow_is_active(near_root)) shadow_active--;
    if (shadow_is_active(far_root)) shadow_active--;
    shadow_parent[near_root]  = far_root;
    shadow_parity[far_root]   = shadow_parity[far_root] ^ shadow_parity[near_root];
    shadow_boundary[far_root] = shadow_boundary[far_root] | shadow_boundary[near_root];
    if (shadow_is_active(far_root)) shadow_active++;
    return SHADOW_OK;
  endfunction

  // Seeds go first, then attaches, then unions, and the first fault of the cycle is kept
  function automatic shadow_report_t shadow_step();
    shadow_report_t report;
    report.fault  = SHADOW_OK;
    report.vertex = '0;
    if (ctrl.basis_start) shadow_open();
    if (seed_bus.fire) begin
      report.fault  = shadow_seed(seed_bus.vertex);
      report.vertex = seed_bus.vertex;
    end
    if (attach_bus.fire && report.fault == SHADOW_OK) begin
      report.fault  = shadow_attach(attach_bus.vertex, attach_bus.root, attach_bus.tree_dir);
      report.vertex = attach_bus.vertex;
    end
    if (union_bus.valid && union_bus.ready && report.fault == SHADOW_OK) begin
      report.fault = shadow_union(
          union_bus.fusion,
          union_bus.near_parity,
          union_bus.near_boundary,
          union_bus.far_parity,
          union_bus.far_boundary
      );
      report.vertex = union_bus.fusion.vertex;
    end
    if (ctrl.basis_finish || ctrl.basis_abort) shadow_close();
    return report;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_clear();
      shadow_report <= '{fault: SHADOW_OK, vertex: '0};
    end else begin
      shadow_report <= shadow_step();
    end
    shadow_active_q <= shadow_active;
  end

  a_clusters_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_report.fault == SHADOW_OK)
  else
    $error(
        "cluster shadow: %s at vertex (%0d,%0d)",
        shadow_report.fault.name(),
        shadow_report.vertex.layer,
        shadow_report.vertex.det
    );

  a_clusters_even_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl.basis_finish |-> shadow_active_q == 0 && ctrl.active_clusters == '0)
  else
    $error(
        "growth ended with %0d odd clusters without B (forest counts %0d)",
        shadow_active_q,
        ctrl.active_clusters
    );

  a_active_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl.scan_start |-> shadow_active_q != 0 && shadow_active_q == 32'(ctrl.active_clusters))
  else
    $error(
        "scan started with %0d active clusters counted by the forest, %0d in the shadow",
        ctrl.active_clusters,
        shadow_active_q
    );

  // Commit order

  typedef enum logic [2:0] {
    ORDER_IDLE,
    ORDER_X_RUN,
    ORDER_X_DONE,
    ORDER_Z_RUN,
    ORDER_Z_DONE
  } order_state_e;

  order_state_e                     order_state;
  basis_ctx_t                       window_ctx;
  logic                             window_is_first;
  round_t                           window_first_round;
  logic                             aborted_x;
  logic                             aborted_z;
  logic                             start_legal;
  logic                             end_legal;
  logic                             ctx_matches_window;
  basis_ctx_t                       ctx_as_x;
  logic                             handoff_fire;
  logic         [LAYER_COUNT_W-1:0] window_rounds;

  assign handoff_fire = handoff.valid && handoff.ready;
  assign start_legal = (order_state == ORDER_IDLE && ctrl.ctx.basis == BASIS_X) ||
      (order_state == ORDER_X_DONE && ctrl.ctx.basis == BASIS_Z);
  assign end_legal = (order_state == ORDER_X_RUN || order_state == ORDER_Z_RUN) &&
      !(ctrl.basis_finish && ctrl.basis_abort);
  // Both bases of a window share everything but the basis
  always_comb begin
    ctx_as_x = ctrl.ctx;
    ctx_as_x.basis = BASIS_X;
  end

  assign ctx_matches_window = ctx_as_x == window_ctx;
  assign window_rounds = window_ctx.open_top ? COMMIT_COUNT : window_ctx.layers;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_state <= ORDER_IDLE;
      window_ctx <= '0;
      window_is_first <= 1'b0;
      window_first_round <= '0;
      aborted_x <= 1'b0;
      aborted_z <= 1'b0;
    end else begin
      if (ctrl.experiment_start) begin
        window_is_first <= 1'b1;
        window_first_round <= '0;
      end
      if (ctrl.basis_start) begin
        if (ctrl.ctx.basis == BASIS_X) begin
          order_state <= ORDER_X_RUN;
          window_ctx  <= ctrl.ctx;
          aborted_x   <= 1'b0;
          aborted_z   <= 1'b0;
        end else begin
          order_state <= ORDER_Z_RUN;
        end
      end
      if (ctrl.basis_finish || ctrl.basis_abort) begin
        order_state <= (order_state == ORDER_X_RUN) ? ORDER_X_DONE : ORDER_Z_DONE;
        if (order_state == ORDER_X_RUN) aborted_x <= ctrl.basis_abort;
        else aborted_z <= ctrl.basis_abort;
      end
      if (handoff_fire) begin
        order_state <= ORDER_IDLE;
        window_is_first <= 1'b0;
        window_first_round <= window_first_round + round_t'(COMMIT_LAYERS);
      end
    end
  end

  a_experiment_start_between_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl.experiment_start |-> order_state == ORDER_IDLE && !ctrl.basis_start)
  else $error("experiment_start inside a window decode");

  a_basis_order :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.basis_start |-> start_legal)
  else $error("basis %s started in order state %s", ctrl.ctx.basis.name(), order_state.name());

  a_basis_ends_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl.basis_finish || ctrl.basis_abort |-> end_legal)
  else
    $error(
        "basis end (finish %0d, abort %0d) in order state %s",
        ctrl.basis_finish,
        ctrl.basis_abort,
        order_state.name()
    );

  a_window_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl.basis_start && ctrl.ctx.basis == BASIS_X |->
      ctrl.ctx.layers != '0 && ctrl.ctx.layers <= FULL_WINDOW &&
      (!ctrl.ctx.open_top || ctrl.ctx.layers == FULL_WINDOW))
  else $error("window of %0d layers with open top %0d", ctrl.ctx.layers, ctrl.ctx.open_top);

  a_apply_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl.basis_start && ctrl.ctx.basis == BASIS_X |->
      ctrl.ctx.apply_carry == !(window_is_first || ctrl.experiment_start))
  else
    $error(
        "apply_carry %0d on a window that is%s the first of its experiment",
        ctrl.ctx.apply_carry,
        window_is_first ? "" : " not"
    );

  a_window_context_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl.basis_start && ctrl.ctx.basis == BASIS_Z |-> ctx_matches_window)
  else $error("basis Z context differs from basis X of the same window");

  a_basis_context_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (order_state == ORDER_X_RUN || order_state == ORDER_Z_RUN) && !ctrl.basis_start |->
      ctx_matches_window && ctrl.ctx.basis == ((order_state == ORDER_X_RUN) ? BASIS_X : BASIS_Z))
  else $error("ctx changed during a basis decode");

  a_handoff_after_both_bases :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff.valid |-> order_state == ORDER_Z_DONE)
  else $error("hand-off offered in order state %s", order_state.name());

  a_handoff_contents :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_fire |-> handoff.first_round == window_first_round &&
      handoff.rounds == window_rounds && handoff.last == !window_ctx.open_top &&
      handoff.abort_x == aborted_x && handoff.abort_z == aborted_z)
  else
    $error(
        "hand-off round %0d count %0d last %0d aborts %0d/%0d, window gives %0d %0d %0d %0d/%0d",
        handoff.first_round,
        handoff.rounds,
        handoff.last,
        handoff.abort_x,
        handoff.abort_z,
        window_first_round,
        window_rounds,
        !window_ctx.open_top,
        aborted_x,
        aborted_z
    );

  // Output records numbered from 0, then one trailer

  logic out_fire;
  round_t next_record;
  logic record_seen;
  logic [3:0] trailer_beat;

  assign out_fire = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_record  <= '0;
      record_seen  <= 1'b0;
      trailer_beat <= '0;
    end else if (out_fire) begin
      if (!m_axis_tuser) begin
        next_record <= next_record + 1'b1;
        record_seen <= 1'b1;
      end else if (trailer_beat == LAST_TRAILER_BEAT) begin
        next_record  <= '0;
        record_seen  <= 1'b0;
        trailer_beat <= '0;
      end else begin
        trailer_beat <= trailer_beat + 1'b1;
      end
    end
  end

  a_record_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && !m_axis_tuser |-> trailer_beat == '0 && !m_axis_tlast &&
      m_axis_tdata[ROUND_W-1:0] == next_record && m_axis_tdata[AXIS_W-1:19] == '0)
  else
    $error(
        "record %h out of sequence, expected round %0d (trailer beat %0d)",
        m_axis_tdata,
        next_record,
        trailer_beat
    );

  a_trailer_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && m_axis_tuser |-> record_seen &&
      m_axis_tlast == (trailer_beat == LAST_TRAILER_BEAT))
  else
    $error(
        "trailer beat %0d with TLAST %0d after %0d records", trailer_beat, m_axis_tlast, next_record
    );

  a_trailer_round_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && m_axis_tuser && trailer_beat == LAST_TRAILER_BEAT |->
      m_axis_tdata[ROUND_W-1:0] == next_record && m_axis_tdata[AXIS_W-1:20] == '0)
  else $error("trailer status %h for %0d records", m_axis_tdata, next_record);

  a_frame_padding :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && m_axis_tuser && (trailer_beat == 4'd3 || trailer_beat == 4'd7) |->
      m_axis_tdata[AXIS_W-1:25] == '0)
  else $error("frame beat %0d has bits above qubit 120 set", trailer_beat);

endmodule

bind ufd_top ufd_top_checker u_top_checker (
    .clk          (clk),
    .rst_n        (reset_n_q),
    .ctrl         (ctrl),
    .row_bus      (row_bus),
    .seed_bus     (seed_bus),
    .attach_bus   (attach_bus),
    .union_bus    (union_bus),
    .toggle_bus   (toggle_bus),
    .handoff      (handoff),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser)
);
