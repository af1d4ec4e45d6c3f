// Cluster growth: the status rows of one basis decode and the growth scan over them.
// A scan streams the rows that hold or border a growing vertex through a three-row window
// (previous, current, next), writing each row back as it leaves, while the row after the window
// waits in the RAM read data. Roots of the candidates in the current row and the two after it are
// looked up ahead of time, and the current row's candidates are then visited one per cycle, testing
// all six edges at once. A candidate whose root comes back inactive gets a skip mark, and marked
// vertices need neither a find nor a visit until a revival union clears every mark of the basis.
module ufd_growth
  import ufd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          ufd_ctrl_if.growth    ctrl,
          ufd_row_if.sink       row_in,
          ufd_find_if.requester find,
          ufd_attach_if.source  attach,
          ufd_fusion_if.source  fusion_out
);

  localparam int unsigned STATUS_DEPTH = 64;
  localparam int unsigned STATUS_ADDR_W = $clog2(STATUS_DEPTH);
  localparam int unsigned ROW_W = $bits(status_row_t);
  localparam int unsigned DIRECTIONS = 6;
  localparam int unsigned SPATIAL_DIRECTIONS = 4;
  localparam int unsigned DOWN_INDEX = 4;
  localparam int unsigned UP_INDEX = 5;

  // Window slots
  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_PREV = 0;
  localparam int unsigned SLOT_CUR = 1;
  localparam int unsigned SLOT_NEXT = 2;

  localparam status_t JOINED = '{in_cluster: 1'b1, radius: '0};

  typedef enum logic {
    SCAN_IDLE,
    SCAN_RUN
  } scan_state_e;

  typedef enum logic [1:0] {
    ISSUE_NONE,
    ISSUE_CUR,
    ISSUE_NEXT,
    ISSUE_AHEAD
  } issue_source_e;

  typedef logic [DETECTORS-1:0] det_mask_t;

  // Row tags
  logic          [     WINDOW_LAYERS-1:0] row_valid_q;
  logic          [     WINDOW_LAYERS-1:0] row_growing_q;
  logic          [     WINDOW_LAYERS-1:0] row_marked_q;
  logic          [     WINDOW_LAYERS-1:0] mark_valid_q;

  // Scan control
  scan_state_e                            state_q;
  logic                                   scan_done_q;
  logic          [     WINDOW_LAYERS-1:0] load_pending_q;
  logic          [     WINDOW_LAYERS-1:0] window_layers;
  logic          [     WINDOW_LAYERS-1:0] needed_rows;
  logic                                   load_any;
  layer_t                                 load_layer;
  logic                                   load_from_ram;
  logic                                   load_go;
  logic                                   scan_complete;
  logic                                   issue_idle;

  // Row after the window, held in the RAM read data until it enters
  logic                                   incoming_full_q;
  logic                                   incoming_zero_q;
  logic                                   incoming_new_q;
  logic                                   incoming_marks_q;
  layer_t                                 incoming_layer_q;
  status_row_t                            incoming_row;
  det_mask_t                              incoming_mark;

  // Window
  status_row_t                            row_q            [             SLOTS];
  status_row_t                            row_d            [             SLOTS];
  layer_t                                 tag_q            [             SLOTS];
  logic          [             SLOTS-1:0] full_q;
  logic          [             SLOTS-1:0] dirty_q;
  logic          [             SLOTS-1:0] dirty_d;
  det_mask_t                              mark_q           [             SLOTS];
  det_mask_t                              mark_d           [             SLOTS];
  logic                                   shift;
  logic                                   window_busy;
  logic                                   cur_done;

  // Candidates: snapshots taken as a row enters the window, finds still to issue, visits to make
  det_mask_t                              cand_next_q;
  det_mask_t                              issue_cur_q;
  det_mask_t                              issue_next_q;
  det_mask_t                              issue_ahead_q;
  det_mask_t                              issue_cur_left;
  det_mask_t                              issue_next_left;
  det_mask_t                              issue_ahead_left;
  det_mask_t                              visit_q;
  det_mask_t                              incoming_cand;
  logic                                   cand_req_valid;
  vertex_t                                cand_req_vertex;
  logic                                   cand_req_ready;
  logic                                   cand_issued;
  det_mask_t                              issue_pick;
  det_mask_t                              issue_pick_bit;
  layer_t                                 issue_layer;
  issue_source_e                          issue_source;

  // Visit
  logic                                   cand_valid;
  vertex_t                                cand_root;
  logic                                   cand_active;
  logic                                   act_ready;
  logic                                   visit;
  logic                                   visit_grow;
  logic                                   visit_skip;
  logic                                   act_load;
  det_t                                   visit_det;
  vertex_t                                visit_vertex;
  logic          [          RADIUS_W-1:0] radius_old;
  logic          [          RADIUS_W-1:0] radius_new;
  logic          [        DIRECTIONS-1:0] edge_attach;
  logic          [        DIRECTIONS-1:0] edge_push;
  logic          [        DIRECTIONS-1:0] edge_check;
  det_mask_t                              visit_bit_q;
  det_mask_t                              neighbor_bit     [SPATIAL_DIRECTIONS];
  logic          [SPATIAL_DIRECTIONS-1:0] spatial_detector;
  logic          [SPATIAL_DIRECTIONS-1:0] spatial_boundary;

  // Status RAM port
  logic                                   ram_en;
  logic                                   ram_we;
  logic          [     STATUS_ADDR_W-1:0] ram_addr;
  logic          [             ROW_W-1:0] ram_wdata;
  logic          [             ROW_W-1:0] ram_rdata;
  logic                                   row_write;
  det_mask_t                              matched_in;
  logic                                   back_write;

  function automatic status_t status_of(status_row_t row, det_mask_t onehot);
    status_t status;
    status = '0;
    for (int unsigned index = 0; index < DETECTORS; index++) begin
      if (onehot[index]) begin
        status = status | row[index];
      end
    end
    return status;
  endfunction

  function automatic det_mask_t candidates(status_row_t row, det_mask_t marks);
    det_mask_t mask;
    for (int unsigned index = 0; index < DETECTORS; index++) begin
      mask[index] = row[index].in_cluster && (row[index].radius != RADIUS_MAX) && !marks[index];
    end
    return mask;
  endfunction

  // Marked vertices are stored with the membership bit low and radius + 1 in the radius field.
  // Only vertices below radius 3 are ever marked, so the three bits still suffice.
  function automatic logic [ROW_W-1:0] encode_row(status_row_t row, det_mask_t marks);
    status_row_t coded;
    for (int unsigned index = 0; index < DETECTORS; index++) begin
      if (!row[index].in_cluster) begin
        coded[index] = '0;
      end else if (marks[index]) begin
        coded[index] = '{in_cluster: 1'b0, radius: row[index].radius + 1'b1};
      end else begin
        coded[index] = row[index];
      end
    end
    return ROW_W'(coded);
  endfunction

  function automatic status_row_t decode_row(logic [ROW_W-1:0] coded);
    status_row_t stored;
    status_row_t row;
    stored = status_row_t'(coded);
    for (int unsigned index = 0; index < DETECTORS; index++) begin
      row[index].in_cluster = stored[index].in_cluster || (stored[index].radius != '0);
      row[index].radius = (stored[index].in_cluster || (stored[index].radius == '0)) ?
          stored[index].radius : stored[index].radius - 1'b1;
    end
    return row;
  endfunction

  function automatic det_mask_t decode_marks(logic [ROW_W-1:0] coded);
    status_row_t stored;
    det_mask_t   marks;
    stored = status_row_t'(coded);
    for (int unsigned index = 0; index < DETECTORS; index++) begin
      marks[index] = !stored[index].in_cluster && (stored[index].radius != '0);
    end
    return marks;
  endfunction

  // Prefix OR of the lower bits, six levels deep instead of a 60-bit carry chain
  function automatic det_mask_t lowest_bit(det_mask_t mask);
    det_mask_t below;
    below = mask << 1;
    for (int unsigned distance = 1; distance < DETECTORS; distance = distance * 2) begin
      below = below | (below << distance);
    end
    return mask & ~below;
  endfunction

  function automatic det_t bit_det(det_mask_t onehot);
    det_t det;
    det = '0;
    for (int unsigned index = 0; index < DETECTORS; index++) begin
      if (onehot[index]) begin
        det = det_t'(index);
      end
    end
    return det;
  endfunction

  function automatic layer_t lowest_layer(logic [WINDOW_LAYERS-1:0] mask);
    layer_t layer;
    layer = '0;
    for (int unsigned index = WINDOW_LAYERS; index > 0; index--) begin
      if (mask[index-1]) begin
        layer = layer_t'(index - 1);
      end
    end
    return layer;
  endfunction

  // Rows of the scan: every growing row and the rows beside it
  always_comb begin
    for (int unsigned index = 0; index < WINDOW_LAYERS; index++) begin
      window_layers[index] = LAYER_COUNT_W'(index) < ctrl.ctx.layers;
    end
  end

  assign needed_rows = (row_growing_q | (row_growing_q << 1) | (row_growing_q >> 1)) &
      window_layers;

  // Initial rows from the extractor. A defect that starts above radius 0 is a predecoder match,
  // and the drain before the first step leaves its cluster even or holding B, so it is marked now.
  always_comb begin
    for (int unsigned index = 0; index < DETECTORS; index++) begin
      matched_in[index] = row_in.status[index].in_cluster && (row_in.status[index].radius != '0)
          && (row_in.status[index].radius != RADIUS_MAX);
    end
  end

  assign row_in.ready = (state_q == SCAN_IDLE);
  assign row_write = row_in.valid && row_in.ready && (row_in.status != '0) &&
      (row_in.layer < layer_t'(WINDOW_LAYERS));

  // A revival can make any marked vertex grow again, so its rows count as growing and their
  // marks are dropped as they load
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.basis_start || ctrl.basis_abort) begin
      row_valid_q   <= '0;
      row_growing_q <= '0;
      row_marked_q  <= '0;
      mark_valid_q  <= '0;
    end else begin
      if (ctrl.cluster_revived) begin
        row_growing_q <= row_growing_q | row_marked_q;
        mark_valid_q  <= '0;
      end
      if (row_in.valid && row_in.ready && (row_in.layer < layer_t'(WINDOW_LAYERS))) begin
        row_valid_q[row_in.layer]   <= (row_in.status != '0);
        row_growing_q[row_in.layer] <= |candidates(row_in.status, matched_in);
        row_marked_q[row_in.layer]  <= |matched_in;
        mark_valid_q[row_in.layer]  <= 1'b1;
      end
      if (back_write) begin
        row_valid_q[tag_q[SLOT_PREV]]   <= 1'b1;
        row_growing_q[tag_q[SLOT_PREV]] <= |candidates(row_q[SLOT_PREV], mark_q[SLOT_PREV]);
        row_marked_q[tag_q[SLOT_PREV]]  <= |mark_q[SLOT_PREV];
        mark_valid_q[tag_q[SLOT_PREV]]  <= 1'b1;
      end
    end
  end

  // Row loader
  assign load_any = |load_pending_q;
  assign load_layer = lowest_layer(load_pending_q);
  assign load_from_ram = row_valid_q[load_layer];
  assign load_go = (state_q == SCAN_RUN) && load_any && (!incoming_full_q || shift) &&
      (!load_from_ram || !back_write);

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.basis_abort) begin
      load_pending_q  <= '0;
      incoming_full_q <= 1'b0;
    end else if (state_q == SCAN_IDLE) begin
      if (ctrl.scan_start) begin
        load_pending_q <= needed_rows;
      end
    end else begin
      if (load_go) begin
        load_pending_q[load_layer] <= 1'b0;
        incoming_full_q <= 1'b1;
      end else if (shift) begin
        incoming_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      incoming_new_q <= 1'b0;
    end else begin
      incoming_new_q <= load_go && load_from_ram;
    end
  end

  always_ff @(posedge clk) begin
    if (load_go) begin
      incoming_layer_q <= load_layer;
      incoming_zero_q  <= !load_from_ram;
      incoming_marks_q <= mark_valid_q[load_layer];
    end
  end

  always_comb begin
    incoming_row  = '0;
    incoming_mark = '0;
    if (incoming_full_q && !incoming_zero_q) begin
      incoming_row = decode_row(ram_rdata);
      if (incoming_marks_q) begin
        incoming_mark = decode_marks(ram_rdata);
      end
    end
  end
  assign incoming_cand = candidates(incoming_row, incoming_mark);

  // Window shift
  assign window_busy = |full_q;
  assign cur_done = !full_q[SLOT_CUR] || (visit_bit_q == '0);
  assign shift = (state_q == SCAN_RUN) && cur_done &&
      (incoming_full_q || (!load_any && window_busy));
  assign back_write = shift && full_q[SLOT_PREV] && dirty_q[SLOT_PREV];

  // Candidate finds in scan order: current row, then next, then ahead
  always_comb begin
    issue_source = ISSUE_NONE;
    issue_pick   = '0;
    issue_layer  = '0;
    if (issue_cur_q != '0) begin
      issue_source = ISSUE_CUR;
      issue_pick   = issue_cur_q;
      issue_layer  = tag_q[SLOT_CUR];
    end else if (issue_next_q != '0) begin
      issue_source = ISSUE_NEXT;
      issue_pick   = issue_next_q;
      issue_layer  = tag_q[SLOT_NEXT];
    end else if (issue_ahead_q != '0) begin
      issue_source = ISSUE_AHEAD;
      issue_pick   = issue_ahead_q;
      issue_layer  = incoming_layer_q;
    end
  end

  assign issue_pick_bit = lowest_bit(issue_pick);
  assign cand_req_valid = (state_q == SCAN_RUN) && (issue_source != ISSUE_NONE);
  assign cand_req_vertex = '{layer: issue_layer, det: bit_det(issue_pick_bit)};
  assign cand_issued = cand_req_valid && cand_req_ready;
  assign issue_cur_left = issue_cur_q & ~((cand_issued && issue_source == ISSUE_CUR) ? issue_pick_bit : '0);
  assign issue_next_left = issue_next_q &
      ~((cand_issued && issue_source == ISSUE_NEXT) ? issue_pick_bit : '0);
  assign issue_ahead_left = issue_ahead_q &
      ~((cand_issued && issue_source == ISSUE_AHEAD) ? issue_pick_bit : '0);

  // Visit of the lowest candidate of the current row once its root is back
  assign visit_det = bit_det(visit_bit_q);
  assign visit_vertex = '{layer: tag_q[SLOT_CUR], det: visit_det};
  assign radius_old = status_of(row_q[SLOT_CUR], visit_bit_q).radius;
  assign radius_new = radius_old + 1'b1;
  assign visit = (state_q == SCAN_RUN) && full_q[SLOT_CUR] && (visit_bit_q != '0) && cand_valid &&
      (act_ready || !cand_active);
  assign visit_grow = visit && cand_active;
  assign visit_skip = visit && !cand_active;
  assign act_load = visit_grow && ((edge_attach | edge_push | edge_check) != '0);

  // Spatial neighbors as one-hot masks. The tables are constants, so each mask is wiring and a
  // basis select rather than a decoder.
  always_comb begin
    for (int unsigned dir = 0; dir < SPATIAL_DIRECTIONS; dir++) begin
      det_mask_t neighbor_x;
      det_mask_t neighbor_z;
      logic      detector_x;
      logic      detector_z;
      logic      boundary_x;
      logic      boundary_z;

      neighbor_x = '0;
      neighbor_z = '0;
      detector_x = 1'b0;
      detector_z = 1'b0;
      boundary_x = 1'b0;
      boundary_z = 1'b0;
      for (int unsigned index = 0; index < DETECTORS; index++) begin
        det_t far_x;
        det_t far_z;
        far_x = ufd_graph_pkg::NEIGHBOR_X[index][dir];
        far_z = ufd_graph_pkg::NEIGHBOR_Z[index][dir];
        if (far_x == ufd_graph_pkg::GRAPH_BOUNDARY) begin
          boundary_x = boundary_x || visit_bit_q[index];
        end else if (far_x != ufd_graph_pkg::GRAPH_NONE) begin
          detector_x = detector_x || visit_bit_q[index];
          neighbor_x[far_x] = neighbor_x[far_x] || visit_bit_q[index];
        end
        if (far_z == ufd_graph_pkg::GRAPH_BOUNDARY) begin
          boundary_z = boundary_z || visit_bit_q[index];
        end else if (far_z != ufd_graph_pkg::GRAPH_NONE) begin
          detector_z = detector_z || visit_bit_q[index];
          neighbor_z[far_z] = neighbor_z[far_z] || visit_bit_q[index];
        end
      end
      if (ctrl.ctx.basis == BASIS_X) begin
        neighbor_bit[dir] = neighbor_x;
        spatial_detector[dir] = detector_x;
        spatial_boundary[dir] = boundary_x;
      end else begin
        neighbor_bit[dir] = neighbor_z;
        spatial_detector[dir] = detector_z;
        spatial_boundary[dir] = boundary_z;
      end
    end
  end

  // Edge tests
  always_comb begin
    for (int unsigned index = 0; index < DIRECTIONS; index++) begin
      dir_e              dir;
      status_t           neighbor;
      edge_class_e       class_id;
      logic        [1:0] weight;
      logic        [1:0] far_radius;
      logic        [2:0] reach_new;
      logic        [2:0] reach_old;
      logic              exists;
      logic              to_boundary;
      logic              examined;

      dir = dir_e'(index + 1);
      if (index < SPATIAL_DIRECTIONS) begin
        exists = spatial_detector[index] || spatial_boundary[index];
        to_boundary = spatial_boundary[index];
        neighbor = status_of(row_q[SLOT_CUR], neighbor_bit[index]);
        class_id = to_boundary ? CLASS_BOUND : CLASS_SPACE;
      end else begin
        exists = edge_exists(ctrl.ctx.basis, visit_vertex, dir, ctrl.ctx.layers, ctrl.ctx.open_top);
        to_boundary = (edge_far_end(ctrl.ctx.basis, visit_vertex, dir, ctrl.ctx.layers) ==
                       BOUNDARY_VERTEX);
        if (dir == DIR_DOWN) begin
          neighbor = status_of(row_q[SLOT_PREV], visit_bit_q);
        end else begin
          neighbor = status_of(row_q[SLOT_NEXT], visit_bit_q);
        end
        class_id = CLASS_TIME;
      end
      weight = class_weight(ctrl.ctx.cfg, class_id);
      far_radius = (!to_boundary && neighbor.in_cluster) ? neighbor.radius : '0;
      reach_new = 3'(radius_new) + 3'(far_radius);
      reach_old = 3'(radius_old) + 3'(far_radius);
      examined = exists && (reach_new >= 3'(weight)) &&
          ((radius_old == '0) || (reach_old < 3'(weight)));
      edge_push[index] = examined && to_boundary;
      edge_attach[index] = examined && !to_boundary && !neighbor.in_cluster;
      edge_check[index] = examined && !to_boundary && neighbor.in_cluster;
    end
  end

  // Window contents: visit updates, then shift
  always_comb begin
    row_d   = row_q;
    mark_d  = mark_q;
    dirty_d = dirty_q;
    if (visit_skip) begin
      mark_d[SLOT_CUR]  = mark_q[SLOT_CUR] | visit_bit_q;
      dirty_d[SLOT_CUR] = 1'b1;
    end
    if (visit_grow) begin
      for (int unsigned index = 0; index < DETECTORS; index++) begin
        if (visit_bit_q[index]) begin
          row_d[SLOT_CUR][index].radius = radius_new;
          if (edge_attach[DOWN_INDEX]) begin
            row_d[SLOT_PREV][index] = JOINED;
          end
          if (edge_attach[UP_INDEX]) begin
            row_d[SLOT_NEXT][index] = JOINED;
          end
        end
        for (int unsigned dir = 0; dir < SPATIAL_DIRECTIONS; dir++) begin
          if (edge_attach[dir] && neighbor_bit[dir][index]) begin
            row_d[SLOT_CUR][index] = JOINED;
          end
        end
      end
      dirty_d[SLOT_CUR]  = 1'b1;
      dirty_d[SLOT_PREV] = dirty_q[SLOT_PREV] || edge_attach[DOWN_INDEX];
      dirty_d[SLOT_NEXT] = dirty_q[SLOT_NEXT] || edge_attach[UP_INDEX];
    end
    if (shift) begin
      for (int unsigned slot = 0; slot < SLOTS - 1; slot++) begin
        row_d[slot]   = row_q[slot+1];
        mark_d[slot]  = mark_q[slot+1];
        dirty_d[slot] = dirty_q[slot+1];
      end
      row_d[SLOT_NEXT]   = incoming_row;
      mark_d[SLOT_NEXT]  = incoming_mark;
      dirty_d[SLOT_NEXT] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    row_q  <= row_d;
    mark_q <= mark_d;
    if (shift) begin
      for (int unsigned slot = 0; slot < SLOTS - 1; slot++) begin
        tag_q[slot] <= tag_q[slot+1];
      end
      tag_q[SLOT_NEXT] <= incoming_layer_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.basis_abort) begin
      full_q <= '0;
      dirty_q <= '0;
      cand_next_q <= '0;
      issue_cur_q <= '0;
      issue_next_q <= '0;
      issue_ahead_q <= '0;
      visit_q <= '0;
      visit_bit_q <= '0;
    end else begin
      dirty_q <= dirty_d;
      if (shift) begin
        full_q <= {incoming_full_q, full_q[SLOTS-1:1]};
        cand_next_q <= incoming_cand;
        issue_cur_q <= issue_next_left;
        issue_next_q <= incoming_new_q ? incoming_cand : issue_ahead_left;
        issue_ahead_q <= '0;
        visit_q <= cand_next_q;
        visit_bit_q <= lowest_bit(cand_next_q);
      end else begin
        issue_cur_q   <= issue_cur_left;
        issue_next_q  <= issue_next_left;
        issue_ahead_q <= (incoming_full_q && incoming_new_q) ? incoming_cand : issue_ahead_left;
        if (visit) begin
          visit_q <= visit_q & ~visit_bit_q;
          visit_bit_q <= lowest_bit(visit_q & ~visit_bit_q);
        end
      end
    end
  end

  // Scan sequence
  assign scan_complete = (state_q == SCAN_RUN) && !load_any && !incoming_full_q &&
      !window_busy && issue_idle;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.basis_abort) begin
      state_q <= SCAN_IDLE;
      scan_done_q <= 1'b0;
    end else begin
      scan_done_q <= scan_complete;
      case (state_q)
        SCAN_IDLE: begin
          if (ctrl.scan_start) begin
            state_q <= SCAN_RUN;
          end
        end
        SCAN_RUN: begin
          if (scan_complete) begin
            state_q <= SCAN_IDLE;
          end
        end
        default: state_q <= SCAN_IDLE;
      endcase
    end
  end

  assign ctrl.scan_done = scan_done_q;

  // Status RAM, one access per cycle: extractor rows, write-back, then loads
  assign ram_en = row_write || back_write || (load_go && load_from_ram);
  assign ram_we = row_write || back_write;
  always_comb begin
    if (row_write) begin
      ram_addr = STATUS_ADDR_W'(row_in.layer);
    end else if (back_write) begin
      ram_addr = STATUS_ADDR_W'(tag_q[SLOT_PREV]);
    end else begin
      ram_addr = STATUS_ADDR_W'(load_layer);
    end
  end
  assign ram_wdata = row_write ? encode_row(
      row_in.status, matched_in
  ) : encode_row(
      row_q[SLOT_PREV], mark_q[SLOT_PREV]
  );

  ufd_sram_sp #(
      .DEPTH(STATUS_DEPTH),
      .WIDTH(ROW_W)
  ) u_status (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .wmask({ROW_W{1'b1}}),
      .rdata(ram_rdata)
  );

  ufd_growth_issue u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ctrl.basis_abort),
      .basis          (ctrl.ctx.basis),
      .layers         (ctrl.ctx.layers),
      .cand_req_valid (cand_req_valid),
      .cand_req_vertex(cand_req_vertex),
      .cand_req_ready (cand_req_ready),
      .cand_valid     (cand_valid),
      .cand_root      (cand_root),
      .cand_active    (cand_active),
      .cand_pop       (visit),
      .act_ready      (act_ready),
      .act_load       (act_load),
      .act_vertex     (visit_vertex),
      .act_root       (cand_root),
      .act_attach     (edge_attach),
      .act_push       (edge_push),
      .act_check      (edge_check),
      .idle           (issue_idle),
      .find           (find),
      .attach         (attach),
      .fusion_out     (fusion_out)
  );

endmodule
