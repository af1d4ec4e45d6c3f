// Output rules of the defect extractor over one extraction
module ufd_defect_extractor_checker
  import ufd_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH   = 2,
    parameter int unsigned BUFFER_COUNT_W = 2,
    parameter int unsigned GROUP          = 8,
    parameter int unsigned GROUPS         = (DETECTORS + GROUP - 1) / GROUP
) (
    input logic                             clk,
    input logic                             rst_n,
    input basis_e                           basis,
    input slot_t                            base_slot,
    input logic        [ LAYER_COUNT_W-1:0] layers,
    input logic                             open_top,
    input cfg_t                             cfg,
    input logic                             basis_start,
    input logic                             extract_start,
    input logic                             extract_done,
    input logic                             basis_abort,
    input logic                             req_valid,
    input logic                             req_ready,
    input basis_e                           req_basis,
    input slot_t                            req_slot,
    input logic                             rsp_valid,
    input logic                             row_valid,
    input logic                             row_ready,
    input layer_t                           row_layer,
    input status_row_t                      row_status,
    input logic                             seed_valid,
    input logic                             seed_ready,
    input vertex_t                          seed_vertex,
    input logic                             match_valid,
    input logic                             match_ready,
    input edge_ref_t                        match_entry,
    input logic        [BUFFER_COUNT_W-1:0] outstanding_rows,
    input logic        [BUFFER_COUNT_W-1:0] buffered_rows,
    input logic                             response_keep,
    input logic                             row_taken,
    input det_row_t                         result_defects,
    input logic                             swept_any,
    input det_t                             swept_det,
    input logic        [        GROUPS-1:0] first_group,
    input logic        [         GROUP-1:0] first_lowest,
    input det_t                             lowest_det,
    input logic                             remaining_any,
    input logic                             more
);

  localparam int unsigned COUNT_W = 16;

  // Links drop valid on an abort, so their hold rules pause in that cycle
  logic link_live;

  assign link_live = rst_n && !basis_abort;

  ufd_handshake_checker #(
      .WIDTH($bits(layer_t) + $bits(status_row_t))
  ) u_row_handshake (
      .clk    (clk),
      .rst_n  (link_live),
      .valid  (row_valid),
      .ready  (row_ready),
      .payload({row_layer, row_status})
  );

  ufd_handshake_checker #(
      .WIDTH(VERTEX_W)
  ) u_seed_handshake (
      .clk    (clk),
      .rst_n  (link_live),
      .valid  (seed_valid),
      .ready  (seed_ready),
      .payload(seed_vertex)
  );

  ufd_handshake_checker #(
      .WIDTH($bits(edge_ref_t))
  ) u_match_handshake (
      .clk    (clk),
      .rst_n  (link_live),
      .valid  (match_valid),
      .ready  (match_ready),
      .payload(match_entry)
  );

  ufd_handshake_checker #(
      .WIDTH(1 + SLOT_W)
  ) u_request_handshake (
      .clk    (clk),
      .rst_n  (link_live),
      .valid  (req_valid),
      .ready  (req_ready),
      .payload({req_basis, req_slot})
  );

  // Extraction bookkeeping
  logic                         active;
  logic                         reading;
  logic                         opening;
  logic                         row_fire;
  logic                         seed_fire;
  logic                         match_fire;
  logic     [LAYER_COUNT_W-1:0] rows_sent;
  logic     [LAYER_COUNT_W-1:0] reads_issued;
  logic     [      COUNT_W-1:0] outstanding;
  logic     [      COUNT_W-1:0] seeds_sent;
  logic     [      COUNT_W-1:0] defects_sent;
  logic                         seed_seen;
  vertex_t                      last_seed;
  logic                         match_seen;
  vertex_t                      last_match;
  det_row_t                     row_defects     [WINDOW_LAYERS];
  det_row_t                     row_matched     [WINDOW_LAYERS];
  det_row_t                     offered_defects;
  det_row_t                     offered_matched;

  assign row_fire   = row_valid && row_ready;
  assign seed_fire  = seed_valid && seed_ready;
  assign match_fire = match_valid && match_ready;

  // A pair starts at radius 0 when some class weight is 1, and then only its defect bit shows
  logic pairs_at_zero;

  assign pairs_at_zero = (class_weight(cfg, CLASS_SPACE) == 2'd1) ||
      (class_weight(cfg, CLASS_TIME) == 2'd1) || (class_weight(cfg, CLASS_BOUND) == 2'd1);

  always_comb begin
    for (int unsigned det = 0; det < DETECTORS; det++) begin
      offered_defects[det] = row_status[det].in_cluster;
      offered_matched[det] = (row_status[det].radius != '0) ||
          (pairs_at_zero && row_status[det].in_cluster);
    end
  end

  // Reads may start at basis_start
  assign opening = !reading && basis_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active      <= 1'b0;
      reading     <= 1'b0;
      outstanding <= '0;
    end else begin
      if (basis_abort || extract_done) begin
        active  <= 1'b0;
        reading <= 1'b0;
      end else begin
        if (extract_start) begin
          active <= 1'b1;
        end
        if (opening) begin
          reading <= 1'b1;
        end
      end
      outstanding <= outstanding + COUNT_W'(req_valid && req_ready) - COUNT_W'(rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || extract_start) begin
      rows_sent    <= '0;
      seeds_sent   <= '0;
      defects_sent <= '0;
      seed_seen    <= 1'b0;
      match_seen   <= 1'b0;
    end else begin
      if (row_fire) begin
        rows_sent              <= rows_sent + 1'b1;
        defects_sent           <= defects_sent + COUNT_W'(unsigned'($countones(offered_defects)));
        row_defects[row_layer] <= offered_defects;
        row_matched[row_layer] <= offered_matched;
      end
      if (seed_fire) begin
        seeds_sent <= seeds_sent + 1'b1;
        seed_seen  <= 1'b1;
        last_seed  <= seed_vertex;
      end
      if (match_fire) begin
        match_seen <= 1'b1;
        last_match <= match_entry.vertex;
      end
    end
  end

  // A seed or match vertex is looked up in a row already sent or in the row on offer
  function automatic logic row_has(vertex_t vertex, logic use_matched);
    det_row_t sent_row;
    det_row_t offered_row;
    logic     known_det;
    sent_row    = use_matched ? row_matched[vertex.layer] : row_defects[vertex.layer];
    offered_row = use_matched ? offered_matched : offered_defects;
    known_det   = vertex.det < det_t'(DETECTORS);
    return known_det && (((LAYER_COUNT_W'(vertex.layer) < rows_sent) && sent_row[vertex.det]) ||
                         (row_valid && (row_layer == vertex.layer) && offered_row[vertex.det]));
  endfunction

  // Nothing leaves outside an extraction, and reads go out from the cycle the basis opens
  a_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !active |-> !row_valid && !seed_valid && !match_valid && (!req_valid || reading || opening));

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) extract_start |-> !active);

  a_start_after_basis_start :
  assert property (@(posedge clk) disable iff (!rst_n) extract_start |-> reading || opening);

  a_done_when_active :
  assert property (@(posedge clk) disable iff (!rst_n) extract_done |-> active);

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    extract_done |-> rows_sent == layers && seeds_sent == defects_sent &&
                     !row_valid && !seed_valid && !match_valid);

  // Layer reads
  logic [LAYER_COUNT_W-1:0] reads_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_issued <= '0;
    end else if (req_valid && req_ready) begin
      reads_issued <= reads_before + 1'b1;
    end else if (opening) begin
      reads_issued <= '0;
    end
  end

  assign reads_before = opening ? '0 : reads_issued;

  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> req_slot == base_slot + slot_t'(reads_before) && req_basis == basis &&
                  reads_before < layers);

  a_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding != '0);

  // Rows in layer order
  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid |-> row_layer == layer_t'(rows_sent) && rows_sent < layers);

  a_row_radius_on_defect :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid |-> (offered_matched & ~offered_defects) == '0);

  // Row buffer: a response always finds room, and every row taken is held
  a_rows_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(outstanding_rows) + 32'(buffered_rows) <= BUFFER_DEPTH);

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    response_keep |-> 32'(buffered_rows) < BUFFER_DEPTH);

  a_row_held :
  assert property (@(posedge clk) disable iff (!rst_n) row_taken |-> buffered_rows != '0);

  // Sweep: the vertex on offer is the lowest remaining defect, every one up to swept_det having
  // left
  det_row_t remaining;
  det_row_t lowest;

  always_comb begin
    for (int unsigned det = 0; det < DETECTORS; det++) begin
      remaining[det] = result_defects[det] && !(swept_any && det_t'(det) <= swept_det);
      lowest[det]    = first_group[det/GROUP] && first_lowest[det%GROUP];
    end
  end

  a_lowest_parts :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      first_group
  ) && $onehot0(
      first_lowest
  ) && ((first_group == '0) == (first_lowest == '0)));

  a_lowest_remaining :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      lowest
  ) && (lowest & ~remaining) == '0 && ((remaining != '0) == (lowest != '0)) &&
      (remaining & (lowest - 1'b1)) == '0);

  a_lowest_number :
  assert property (@(posedge clk) disable iff (!rst_n)
    remaining_any |-> lowest == det_row_t'(1) << lowest_det);

  a_remaining_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    remaining_any == (remaining != '0) && more == ($countones(
      remaining
  ) > 1));

  // Seeds
  a_seed_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
    seed_fire && seed_seen |-> seed_vertex > last_seed);

  a_seed_in_row :
  assert property (@(posedge clk) disable iff (!rst_n) seed_fire |-> row_has(seed_vertex, 1'b0));

  // Matches
  a_match_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
    match_fire && match_seen |-> match_entry.vertex > last_match);

  a_match_matched_in_row :
  assert property (@(posedge clk) disable iff (!rst_n) match_fire |-> row_has(
      match_entry.vertex, 1'b1
  ));

  a_match_edge_exists :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid |-> edge_exists(
      basis, match_entry.vertex, match_entry.dir, layers, open_top
  ));

endmodule

bind ufd_defect_extractor ufd_defect_extractor_checker #(
    .BUFFER_DEPTH  (BUFFER_DEPTH),
    .BUFFER_COUNT_W(BUFFER_COUNT_W),
    .GROUP         (GROUP),
    .GROUPS        (GROUPS)
) u_defect_extractor_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .basis           (ctrl.ctx.basis),
    .base_slot       (ctrl.ctx.base_slot),
    .layers          (ctrl.ctx.layers),
    .open_top        (ctrl.ctx.open_top),
    .cfg             (ctrl.ctx.cfg),
    .basis_start     (ctrl.basis_start),
    .extract_start   (ctrl.extract_start),
    .extract_done    (ctrl.extract_done),
    .basis_abort     (ctrl.basis_abort),
    .req_valid       (layer_rd.req_valid),
    .req_ready       (layer_rd.req_ready),
    .req_basis       (layer_rd.req_basis),
    .req_slot        (layer_rd.req_slot),
    .rsp_valid       (layer_rd.rsp_valid),
    .row_valid       (row_out.valid),
    .row_ready       (row_out.ready),
    .row_layer       (row_out.layer),
    .row_status      (row_out.status),
    .seed_valid      (seed_out.valid),
    .seed_ready      (seed_out.forest_ready && seed_out.peel_ready),
    .seed_vertex     (seed_out.vertex),
    .match_valid     (match_out.valid),
    .match_ready     (match_out.ready),
    .match_entry     (match_out.entry),
    .outstanding_rows(outstanding),
    .buffered_rows   (buffered),
    .response_keep   (response_keep),
    .row_taken       (row_taken),
    .result_defects  (result_defects),
    .swept_any       (swept_any),
    .swept_det       (swept_det),
    .first_group     (first_group),
    .first_lowest    (first_lowest),
    .lowest_det      (lowest_det),
    .remaining_any   (remaining_any),
    .more            (more)
);
