// Protocol and ordering rules of the growth unit
module ufd_growth_checker
  import ufd_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            basis_start,
    input logic                            basis_abort,
    input logic                            scan_start,
    input logic                            scan_done,
    input logic        [LAYER_COUNT_W-1:0] layers,
    input logic                            row_valid,
    input logic                            row_ready,
    input layer_t                          row_layer,
    input status_row_t                     row_status,
    input logic                            find_req_valid,
    input logic                            find_req_ready,
    input vertex_t                         find_req_vertex,
    input logic                            find_rsp_valid,
    input logic                            attach_valid,
    input logic                            attach_ready,
    input vertex_t                         attach_vertex,
    input vertex_t                         attach_root,
    input dir_e                            attach_tree_dir,
    input logic                            push_valid,
    input logic                            push_ready,
    input edge_ref_t                       push_entry,
    input logic                            visit,
    input layer_t                          visit_layer,
    input logic                            prev_full,
    input layer_t                          prev_layer,
    input logic                            next_full,
    input layer_t                          next_layer,
    input det_t                            visit_det,
    input status_row_t                     visit_row,
    input logic        [              3:0] finds_open,
    input logic        [              3:0] roots_reserved,
    input logic                            neighbor_response,
    input logic                            check_root_empty,
    input logic                            window_shift,
    input logic                            cur_full,
    input logic                            cur_finds_left,
    input logic        [              2:0] rows_left,
    input logic        [              2:0] rows_pending,
    input logic                            issue_mask_any,
    input logic                            head_valid,
    input logic        [              3:0] head_ptr,
    input logic        [              3:0] fill_ptr,
    input logic        [              3:0] rsp_ptr
);

  localparam int unsigned FIND_LIMIT = 8;
  localparam int unsigned VERTEX_SPACE = 1 << VERTEX_W;

  logic                         in_scan_q;
  logic      [             3:0] outstanding_q;
  logic                         pushed_q;
  edge_ref_t                    last_push_q;
  logic      [VERTEX_SPACE-1:0] member_q;
  logic                         visited_q;
  vertex_t                      last_visit_q;
  logic                         find_fire;
  logic                         attach_fire;
  logic                         push_fire;

  assign find_fire   = find_req_valid && find_req_ready;
  assign attach_fire = attach_valid && attach_ready;
  assign push_fire   = push_valid && push_ready;

  // Handshakes
  ufd_handshake_checker #(
      .WIDTH($bits(vertex_t) * 2 + $bits(dir_e))
  ) u_attach_handshake (
      .clk    (clk),
      .rst_n  (rst_n && !basis_abort),
      .valid  (attach_valid),
      .ready  (attach_ready),
      .payload({attach_vertex, attach_root, attach_tree_dir})
  );

  ufd_handshake_checker #(
      .WIDTH($bits(edge_ref_t))
  ) u_push_handshake (
      .clk    (clk),
      .rst_n  (rst_n && !basis_abort),
      .valid  (push_valid),
      .ready  (push_ready),
      .payload(push_entry)
  );

  ufd_handshake_checker #(
      .WIDTH($bits(vertex_t))
  ) u_find_handshake (
      .clk    (clk),
      .rst_n  (rst_n && !basis_abort),
      .valid  (find_req_valid),
      .ready  (find_req_ready),
      .payload(find_req_vertex)
  );

  // Scan window
  always_ff @(posedge clk) begin
    if (!rst_n || basis_abort || basis_start) begin
      in_scan_q <= 1'b0;
    end else if (scan_start) begin
      in_scan_q <= 1'b1;
    end else if (scan_done) begin
      in_scan_q <= 1'b0;
    end
  end

  // Finds accepted and not yet answered; the forest drops them on an abort
  always_ff @(posedge clk) begin
    if (!rst_n || basis_abort) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 4'(find_fire) - 4'(find_rsp_valid);
    end
  end

  // Last push of the scan
  always_ff @(posedge clk) begin
    if (!rst_n || scan_start) begin
      pushed_q <= 1'b0;
    end else if (push_fire) begin
      pushed_q <= 1'b1;
      last_push_q <= push_entry;
    end
  end

  // Cluster membership seen from the rows and attaches of this basis
  always_ff @(posedge clk) begin
    if (!rst_n || basis_start) begin
      member_q <= '0;
    end else begin
      if (row_valid && row_ready && (row_layer < layer_t'(WINDOW_LAYERS))) begin
        for (int unsigned det = 0; det < DETECTORS; det++) begin
          if (row_status[det].in_cluster) begin
            member_q[{row_layer, det_t'(det)}] <= 1'b1;
          end
        end
      end
      if (attach_fire) begin
        member_q[attach_vertex] <= 1'b1;
      end
    end
  end

  // Last visit of the scan
  always_ff @(posedge clk) begin
    if (!rst_n || basis_abort || scan_start) begin
      visited_q <= 1'b0;
    end else if (visit) begin
      visited_q    <= 1'b1;
      last_visit_q <= '{layer: visit_layer, det: visit_det};
    end
  end

  // The lattice rule for spatial neighbors equals the generated tables, every entry of both
  initial begin
    for (int unsigned det = 0; det < DETECTORS; det++) begin
      for (int unsigned corner = 0; corner < 4; corner++) begin
        a_neighbor_x :
        assert (ufd_growth_pkg::corner_neighbor(
            BASIS_X, det_t'(det), 2'(corner)
        ) == ufd_graph_pkg::NEIGHBOR_X[det][corner])
        else $error("basis X detector %0d corner %0d", det, corner);
        a_neighbor_z :
        assert (ufd_growth_pkg::corner_neighbor(
            BASIS_Z, det_t'(det), 2'(corner)
        ) == ufd_graph_pkg::NEIGHBOR_Z[det][corner])
        else $error("basis Z detector %0d corner %0d", det, corner);
      end
    end
  end

  a_scan_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) scan_start |-> !in_scan_q);

  a_scan_done_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n) scan_done |-> in_scan_q);

  a_scan_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) scan_done |=> !scan_done);

  a_attach_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n) attach_valid |-> in_scan_q);

  a_push_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> in_scan_q);

  a_find_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n) find_req_valid |-> in_scan_q);

  a_scan_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scan_done |-> !attach_valid && !push_valid && !find_req_valid &&
                                 (outstanding_q == '0));

  a_rows_outside_scan :
  assert property (@(posedge clk) disable iff (!rst_n) in_scan_q && !scan_done |-> !row_ready);

  a_row_layer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_valid && row_ready |-> row_layer < layer_t'(WINDOW_LAYERS));

  a_find_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= 4'(FIND_LIMIT));

  a_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n || basis_abort)
                   find_rsp_valid |-> outstanding_q != '0);

  a_push_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   push_fire && pushed_q |-> push_entry > last_push_q);

  a_attach_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) attach_fire |-> !member_q[attach_vertex]);

  a_attach_vertex :
  assert property (@(posedge clk) disable iff (!rst_n)
                   attach_valid |-> (attach_vertex.det < det_t'(DETECTORS)) &&
                                    (LAYER_COUNT_W'(attach_vertex.layer) < layers));

  a_attach_dir :
  assert property (@(posedge clk) disable iff (!rst_n)
                   attach_valid |-> attach_tree_dir inside {[DIR_NW : DIR_UP]});

  // Visits follow scan order, and each one finds a candidate in the current row
  a_visit_ascending :
  assert property (@(posedge clk) disable iff (!rst_n) visit && visited_q |-> vertex_t
'{layer: visit_layer, det: visit_det}
  > last_visit_q);

  a_visit_detector :
  assert property (@(posedge clk) disable iff (!rst_n) visit |-> visit_det < det_t'(DETECTORS));

  // The row holds the stored code, in which a mark counts as radius + 1 and may be stale
  a_visit_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
                   visit |-> (visit_row[visit_det].in_cluster &&
                              (visit_row[visit_det].radius != RADIUS_MAX)) ||
                             (!visit_row[visit_det].in_cluster &&
                              (visit_row[visit_det].radius != '0)));

  // Root FIFOs are sized by these counts, since responses cannot be stalled
  a_finds_open :
  assert property (@(posedge clk) disable iff (!rst_n) finds_open <= 4'(FIND_LIMIT));

  a_roots_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) roots_reserved <= 4'(FIND_LIMIT));

  // The issue register follows its row through a shift, so the current row must be fully found
  a_mask_used_at_shift :
  assert property (@(posedge clk) disable iff (!rst_n) window_shift && cur_full |-> !cur_finds_left);

  // The issue register holds what is left of the first row with candidates to find, and a row
  // with candidates to find also has candidates to visit
  a_issue_register_filled :
  assert property (@(posedge clk) disable iff (!rst_n) (rows_left != '0) |-> issue_mask_any);

  a_left_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (rows_left & ~rows_pending) == '0);

  // The head register holds the table entry at the read pointer, and it is full exactly when
  // that entry's root is back
  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (rsp_ptr != head_ptr));

  a_head_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill_ptr == head_ptr + 4'(head_valid));

  // A neighbor's root always finds the root of its visit waiting
  a_check_root :
  assert property (@(posedge clk) disable iff (!rst_n) neighbor_response |-> !check_root_empty);

  // The rows beside a visited vertex must be in the window
  a_window_prev :
  assert property (@(posedge clk) disable iff (!rst_n)
                   visit && (visit_layer != '0) |->
                   prev_full && (prev_layer == visit_layer - 1'b1));

  a_window_next :
  assert property (@(posedge clk) disable iff (!rst_n)
                   visit && (LAYER_COUNT_W'(visit_layer) + 1'b1 < layers) |->
                   next_full && (next_layer == visit_layer + 1'b1));

endmodule

bind ufd_growth ufd_growth_checker u_growth_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .basis_start      (ctrl.basis_start),
    .basis_abort      (ctrl.basis_abort),
    .scan_start       (ctrl.scan_start),
    .scan_done        (ctrl.scan_done),
    .layers           (ctrl.ctx.layers),
    .row_valid        (row_in.valid),
    .row_ready        (row_in.ready),
    .row_layer        (row_in.layer),
    .row_status       (row_in.status),
    .find_req_valid   (find.req_valid),
    .find_req_ready   (find.req_ready),
    .find_req_vertex  (find.req_vertex),
    .find_rsp_valid   (find.rsp_valid),
    .attach_valid     (attach.valid),
    .attach_ready     (attach.forest_ready && attach.peel_ready),
    .attach_vertex    (attach.vertex),
    .attach_root      (attach.root),
    .attach_tree_dir  (attach.tree_dir),
    .push_valid       (fusion_out.valid),
    .push_ready       (fusion_out.ready),
    .push_entry       (fusion_out.entry),
    .visit            (visit),
    .visit_layer      (visit_vertex.layer),
    .prev_full        (full_q[SLOT_PREV]),
    .prev_layer       (tag_q[SLOT_PREV]),
    .next_full        (full_q[SLOT_NEXT]),
    .next_layer       (tag_q[SLOT_NEXT]),
    .visit_det        (visit_det),
    .visit_row        (row_q[SLOT_CUR]),
    .finds_open       (u_issue.find_open_q),
    .roots_reserved   (u_issue.cand_open),
    .neighbor_response(u_issue.rsp_neighbor),
    .check_root_empty (u_issue.u_check_roots.empty),
    .window_shift     (shift),
    .cur_full         (full_q[SLOT_CUR]),
    .cur_finds_left   (left_q[ROW_CUR]),
    .rows_left        (left_q),
    .rows_pending     (pending_q),
    .issue_mask_any   (issue_mask_q != '0),
    .head_valid       (u_issue.head_valid_q),
    .head_ptr         (u_issue.cand_read_ptr_q),
    .fill_ptr         (u_issue.cand_fill_ptr_q),
    .rsp_ptr          (u_issue.cand_rsp_ptr_q)
);
