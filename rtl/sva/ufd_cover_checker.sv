// Cover points of the whole block, watched on the links inside ufd_top
module ufd_cover_checker
  import ufd_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
          ufd_round_if.monitor                       round_bus,
    input logic                                      layer_req_valid,
    input logic                                      layer_req_ready,
    input logic                  [    BACKLOG_W-1:0] backlog,
    input logic                                      store_hold,
    input logic                                      free_valid,
    input logic                  [LAYER_COUNT_W-1:0] free_count,
          ufd_ctrl_if.monitor                        ctrl,
          ufd_row_if.monitor                         row_bus,
          ufd_seed_if.monitor                        seed_bus,
          ufd_fusion_if.monitor                      match_push,
          ufd_fusion_if.monitor                      scan_push,
          ufd_fusion_if.monitor                      fusion_pop,
          ufd_find_if.monitor                        find_bus,
          ufd_attach_if.monitor                      attach_bus,
          ufd_union_if.monitor                       union_bus,
          ufd_toggle_if.monitor                      toggle_bus,
          ufd_handoff_if.monitor                     handoff,
    input logic                                      overflow_event,
    input logic                                      experiment_open,
    input logic                  [       AXIS_W-1:0] m_axis_tdata,
    input logic                                      m_axis_tvalid,
    input logic                                      m_axis_tready,
    input logic                                      m_axis_tlast,
    input logic                                      m_axis_tuser
);

  localparam logic [BACKLOG_W-1:0] STORE_FULL = BACKLOG_W'(STORE_ROUNDS);
  localparam slot_t LAST_SLOT = slot_t'(STORE_ROUNDS - 1);
  localparam logic [LAYER_COUNT_W-1:0] ONE_LAYER = LAYER_COUNT_W'(1'b1);
  localparam logic [LAYER_COUNT_W-1:0] FULL_WINDOW = LAYER_COUNT_W'(WINDOW_LAYERS);
  localparam layer_t CARRY_LOW_LAYER = layer_t'(COMMIT_LAYERS - 1);
  localparam layer_t CARRY_HIGH_LAYER = layer_t'(COMMIT_LAYERS);
  localparam int unsigned FIND_LIMIT = 8;
  localparam int unsigned FIND_COUNT_W = $clog2(FIND_LIMIT + 1);
  localparam int unsigned DEEP_QUEUE = 64;
  localparam int unsigned QUEUE_COUNT_W = FUSION_PTR_W + 2;

  // Trailer status beat fields
  localparam int unsigned STATUS_CAPACITY = ROUND_W;
  localparam int unsigned STATUS_FRAMING = ROUND_W + 1;
  localparam int unsigned STATUS_SEQUENCE = ROUND_W + 2;
  localparam int unsigned STATUS_LOST_FINAL = ROUND_W + 3;

  // Round record fields
  localparam int unsigned RECORD_FLIP_X = ROUND_W;
  localparam int unsigned RECORD_FLIP_Z = ROUND_W + 1;
  localparam int unsigned RECORD_ERROR = ROUND_W + 2;

  function automatic logic any_radius(status_row_t status);
    logic found;
    found = 1'b0;
    for (int unsigned s = 0; s < DETECTORS; s++) found = found || status[s].radius != '0;
    return found;
  endfunction

  // The predecoder enable is not a weight
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic any_weight(cfg_t cfg, logic [1:0] value);
    return cfg.weight_space == value || cfg.weight_time == value || cfg.weight_bound == value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Link transfers
  logic round_fire;
  logic match_fire;
  logic scan_fire;
  logic pop_fire;
  logic find_fire;
  logic union_fire;
  logic handoff_fire;
  logic out_fire;
  logic top_edge;

  assign round_fire = round_bus.valid && round_bus.ready;
  assign match_fire = match_push.valid && match_push.ready;
  assign scan_fire = scan_push.valid && scan_push.ready;
  assign pop_fire = fusion_pop.valid && fusion_pop.ready;
  assign find_fire = find_bus.req_valid && find_bus.req_ready;
  assign union_fire = union_bus.valid && union_bus.ready;
  assign handoff_fire = handoff.valid && handoff.ready;
  assign out_fire = m_axis_tvalid && m_axis_tready;

  // Layer of an UP edge that ends on B through the open top
  assign top_edge = LAYER_COUNT_W'(match_push.entry.vertex.layer) + 1'b1 == ctrl.ctx.layers;

  // Edge classes and field tests
  edge_class_e match_class;
  edge_class_e scan_class;
  logic        row_matched;
  logic        weight_zero;
  logic        weight_three;
  logic        trailer_busy_q;
  logic        trailer_sent;

  assign match_class  = edge_class(ctrl.ctx.basis, match_push.entry.vertex, match_push.entry.dir);
  assign scan_class   = edge_class(ctrl.ctx.basis, scan_push.entry.vertex, scan_push.entry.dir);
  assign row_matched  = any_radius(row_bus.status);
  assign weight_zero  = any_weight(ctrl.ctx.cfg, 2'd0);
  assign weight_three = any_weight(ctrl.ctx.cfg, 2'd3);
  assign trailer_sent = trailer_busy_q && !handoff.trailer_busy;

  // Decode bookkeeping
  logic                        decoding;
  logic                        scanning;
  logic                        aborted_x;
  logic    [QUEUE_COUNT_W-1:0] queued;
  logic    [ FIND_COUNT_W-1:0] finds_open;
  logic    [QUEUE_COUNT_W-1:0] drain_pops;
  logic    [QUEUE_COUNT_W-1:0] drain_unions;
  logic                        union_seen;
  vertex_t                     union_near;
  vertex_t                     union_far;
  vertex_t                     union_far_now;
  logic                        union_linked;

  assign union_far_now = edge_far_end(
      ctrl.ctx.basis, union_bus.fusion.vertex, union_bus.fusion.dir, ctrl.ctx.layers
  );

  // The new union shares a vertex other than B with the one before it in the same drain
  assign union_linked = union_seen && (union_bus.fusion.vertex == union_near ||
      union_bus.fusion.vertex == union_far ||
      (union_far_now != BOUNDARY_VERTEX && (union_far_now == union_near ||
                                            union_far_now == union_far)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoding     <= 1'b0;
      scanning     <= 1'b0;
      aborted_x    <= 1'b0;
      queued       <= '0;
      finds_open   <= '0;
      drain_pops   <= '0;
      drain_unions <= '0;
      union_seen   <= 1'b0;
    end else begin
      if (ctrl.basis_start) begin
        decoding <= 1'b1;
      end else if (ctrl.basis_finish || ctrl.basis_abort) begin
        decoding <= 1'b0;
      end

      if (ctrl.scan_start) begin
        scanning <= 1'b1;
      end else if (ctrl.scan_done || ctrl.basis_abort) begin
        scanning <= 1'b0;
      end

      if (ctrl.basis_start && ctrl.ctx.basis == BASIS_X) begin
        aborted_x <= 1'b0;
      end else if (ctrl.basis_abort && ctrl.ctx.basis == BASIS_X) begin
        aborted_x <= 1'b1;
      end

      if (ctrl.basis_start || ctrl.basis_abort) begin
        queued <= '0;
      end else begin
        queued <= queued + QUEUE_COUNT_W'(match_fire) + QUEUE_COUNT_W'(scan_fire)
            - QUEUE_COUNT_W'(pop_fire);
      end

      if (ctrl.basis_abort) begin
        finds_open <= '0;
      end else begin
        finds_open <= finds_open + FIND_COUNT_W'(find_fire) - FIND_COUNT_W'(find_bus.rsp_valid);
      end

      if (ctrl.drain_start || ctrl.basis_abort) begin
        drain_pops   <= '0;
        drain_unions <= '0;
        union_seen   <= 1'b0;
      end else begin
        drain_pops   <= drain_pops + QUEUE_COUNT_W'(pop_fire);
        drain_unions <= drain_unions + QUEUE_COUNT_W'(union_fire);
        union_seen   <= union_seen || union_fire;
      end
    end
  end

  always_ff @(posedge clk) begin
    trailer_busy_q <= rst_n && handoff.trailer_busy;
    if (union_fire) begin
      union_near <= union_bus.fusion.vertex;
      union_far  <= union_far_now;
    end
  end

  // Input and ingest

  c_one_round_experiment :
  cover property (@(posedge clk) disable iff (!rst_n) round_fire && round_bus.first && round_bus.last);

  c_made_up_final :
  cover property (@(posedge clk) disable iff (!rst_n)
      round_fire && round_bus.last && round_bus.flags.lost_final);

  c_made_up_final_framing :
  cover property (@(posedge clk) disable iff (!rst_n)
      round_fire && round_bus.last && round_bus.flags.lost_final && round_bus.flags.framing);

  c_framing_round :
  cover property (@(posedge clk) disable iff (!rst_n) round_fire && round_bus.flags.framing);

  c_sequence_round :
  cover property (@(posedge clk) disable iff (!rst_n)
      round_fire && round_bus.flags.out_of_sequence);

  c_round_stall :
  cover property (@(posedge clk) disable iff (!rst_n) round_bus.valid && !round_bus.ready);

  c_input_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) overflow_event);

  c_store_full :
  cover property (@(posedge clk) disable iff (!rst_n) backlog == STORE_FULL);

  c_window_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) store_hold);

  c_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) round_fire && round_bus.slot == LAST_SLOT);

  c_release_last_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      free_valid && free_count > LAYER_COUNT_W'(COMMIT_LAYERS));

  c_layer_read_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) layer_req_valid && !layer_req_ready);

  // Windows and scheduling

  c_experiment_waits_trailer :
  cover property (@(posedge clk) disable iff (!rst_n) trailer_sent && ctrl.experiment_start);

  c_one_layer_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl.basis_start && ctrl.ctx.layers == ONE_LAYER);

  c_full_last_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl.basis_start && !ctrl.ctx.open_top && ctrl.ctx.layers == FULL_WINDOW);

  c_last_window_with_carry :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl.basis_start && !ctrl.ctx.open_top && ctrl.ctx.apply_carry);

  c_final_at_trigger :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl.basis_start && !ctrl.ctx.open_top && ctrl.ctx.apply_carry &&
      ctrl.ctx.layers == FULL_WINDOW);

  c_carry_nonzero :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl.extract_start && ctrl.ctx.apply_carry && ctrl.carry_row != '0);

  c_carry_toggle :
  cover property (@(posedge clk) disable iff (!rst_n)
      toggle_bus.valid && ctrl.ctx.open_top &&
      ((toggle_bus.edge_ref.vertex.layer == CARRY_LOW_LAYER && toggle_bus.edge_ref.dir == DIR_UP) ||
       (toggle_bus.edge_ref.vertex.layer == CARRY_HIGH_LAYER &&
        toggle_bus.edge_ref.dir == DIR_DOWN)));

  c_predecoder_off :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl.basis_start && !ctrl.ctx.cfg.predecoder_en);

  c_weight_zero :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl.basis_start && weight_zero);

  c_weight_three :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl.basis_start && weight_three);

  // Extraction and predecoder

  c_pair_spatial :
  cover property (@(posedge clk) disable iff (!rst_n)
      match_fire && match_push.entry.dir inside {DIR_SW, DIR_SE} && match_class == CLASS_SPACE);

  c_pair_timelike :
  cover property (@(posedge clk) disable iff (!rst_n)
      match_fire && match_push.entry.dir == DIR_UP && !top_edge);

  c_boundary_match :
  cover property (@(posedge clk) disable iff (!rst_n) match_fire && match_class == CLASS_BOUND);

  c_future_match :
  cover property (@(posedge clk) disable iff (!rst_n)
      match_fire && match_push.entry.dir == DIR_UP && top_edge && ctrl.ctx.open_top);

  c_matched_row :
  cover property (@(posedge clk) disable iff (!rst_n) row_bus.valid && row_bus.ready && row_matched);

  // Growth

  c_seed_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) seed_bus.fire ##1 seed_bus.fire);

  c_find_stall :
  cover property (@(posedge clk) disable iff (!rst_n) find_bus.req_valid && !find_bus.req_ready);

  c_finds_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) finds_open == FIND_COUNT_W'(FIND_LIMIT));

  c_attach_timelike :
  cover property (@(posedge clk) disable iff (!rst_n)
      attach_bus.fire && attach_bus.tree_dir inside {DIR_DOWN, DIR_UP});

  c_scan_push_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) scan_fire && scan_class == CLASS_BOUND);

  c_scan_push_future :
  cover property (@(posedge clk) disable iff (!rst_n)
      scan_fire && scan_push.entry.dir == DIR_UP && ctrl.ctx.open_top &&
      LAYER_COUNT_W'(scan_push.entry.vertex.layer) + 1'b1 == ctrl.ctx.layers);

  c_scan_push_stall :
  cover property (@(posedge clk) disable iff (!rst_n) scan_push.valid && !scan_push.ready);

  c_walk_during_scan :
  cover property (@(posedge clk) disable iff (!rst_n) scanning && toggle_bus.valid);

  // Fusion queue and forest

  c_queue_deep :
  cover property (@(posedge clk) disable iff (!rst_n) queued >= QUEUE_COUNT_W'(DEEP_QUEUE));

  c_queue_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl.queue_overflow);

  c_fusion_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl.drain_done && drain_pops > drain_unions);

  c_union_odd_odd :
  cover property (@(posedge clk) disable iff (!rst_n)
      union_fire && union_bus.near_parity && union_bus.far_parity &&
      !union_bus.near_boundary && !union_bus.far_boundary);

  c_union_odd_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      union_fire && ((union_bus.near_parity && !union_bus.near_boundary && union_bus.far_boundary) ||
                     (union_bus.far_parity && !union_bus.far_boundary && union_bus.near_boundary)));

  c_union_no_toggle :
  cover property (@(posedge clk) disable iff (!rst_n)
      union_fire && !((union_bus.near_parity || union_bus.near_boundary) &&
                      (union_bus.far_parity || union_bus.far_boundary)));

  c_union_chain :
  cover property (@(posedge clk) disable iff (!rst_n) union_fire && union_linked);

  c_union_stall :
  cover property (@(posedge clk) disable iff (!rst_n) union_bus.valid && !union_bus.ready);

  // Aborts

  c_abort_x_then_z_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl.basis_finish && ctrl.ctx.basis == BASIS_Z && aborted_x);

  c_abort_z :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl.basis_abort && ctrl.ctx.basis == BASIS_Z);

  c_both_bases_aborted :
  cover property (@(posedge clk) disable iff (!rst_n)
      handoff_fire && handoff.abort_x && handoff.abort_z);

  // Output

  c_handoff_wait :
  cover property (@(posedge clk) disable iff (!rst_n) handoff.valid && !handoff.ready);

  c_output_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

  c_record_flip :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_fire && !m_axis_tuser && (m_axis_tdata[RECORD_FLIP_X] || m_axis_tdata[RECORD_FLIP_Z]));

  c_record_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_fire && !m_axis_tuser && m_axis_tdata[RECORD_ERROR]);

  c_trailer_capacity :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_fire && m_axis_tlast && m_axis_tdata[STATUS_CAPACITY]);

  c_trailer_framing :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_fire && m_axis_tlast && m_axis_tdata[STATUS_FRAMING]);

  c_trailer_sequence :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_fire && m_axis_tlast && m_axis_tdata[STATUS_SEQUENCE]);

  c_trailer_lost_final :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_fire && m_axis_tlast && m_axis_tdata[STATUS_LOST_FINAL]);

  // Reset in the middle of work. These sample rst_n itself, so they carry no disable.

  c_reset_while_decoding :
  cover property (@(posedge clk) rst_n && decoding ##1 !rst_n);

  c_reset_peel_busy :
  cover property (@(posedge clk) rst_n && !ctrl.peel_idle ##1 !rst_n);

  c_reset_output_stalled :
  cover property (@(posedge clk) rst_n && m_axis_tvalid && !m_axis_tready ##1 !rst_n);

  c_reset_experiment_open :
  cover property (@(posedge clk) rst_n && experiment_open ##1 !rst_n);

endmodule

bind ufd_top ufd_cover_checker u_cover_checker (
    .clk            (clk),
    .rst_n          (reset_n_q),
    .round_bus      (round_bus),
    .layer_req_valid(layer_bus.req_valid),
    .layer_req_ready(layer_bus.req_ready),
    .backlog        (store_ctl.backlog),
    .store_hold     (store_hold),
    .free_valid     (store_ctl.free_valid),
    .free_count     (store_ctl.free_count),
    .ctrl           (ctrl),
    .row_bus        (row_bus),
    .seed_bus       (seed_bus),
    .match_push     (match_push),
    .scan_push      (scan_push),
    .fusion_pop     (fusion_pop),
    .find_bus       (find_bus),
    .attach_bus     (attach_bus),
    .union_bus      (union_bus),
    .toggle_bus     (toggle_bus),
    .handoff        (handoff),
    .overflow_event (overflow_event),
    .experiment_open(experiment_open),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tuser   (m_axis_tuser)
);
