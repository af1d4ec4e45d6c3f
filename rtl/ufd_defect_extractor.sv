// Defect extractor: reads the layers of one basis from the window store, applies the carry to
// layer 0 and streams the rows through the predecoder. Each predecoded layer is held in one
// output register, from which its status row, its seeds and its match fusions leave on their own
// handshakes, so that the next layer is loaded in the cycle its last transfer completes.
module ufd_defect_extractor
  import ufd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          ufd_ctrl_if.extractor  ctrl,
          ufd_layer_if.requester layer_rd,
          ufd_row_if.source      row_out,
          ufd_seed_if.source     seed_out,
          ufd_fusion_if.source   match_out
);

  // Enough rows for a store that answers two cycles after the request at full rate
  localparam int unsigned BUFFER_DEPTH = 4;
  localparam int unsigned BUFFER_PTR_W = 2;
  localparam int unsigned BUFFER_COUNT_W = 3;

  typedef enum logic {
    EXTRACT_IDLE,
    EXTRACT_RUN
  } extract_state_e;

  function automatic det_row_t clear_lowest(det_row_t bits);
    return bits & (bits - 1'b1);
  endfunction

  function automatic det_t lowest_index(det_row_t bits);
    det_row_t lowest;
    det_t     index;
    lowest = bits & (~bits + 1'b1);
    index  = '0;
    for (int unsigned det = 0; det < DETECTORS; det++) begin
      index = index | (lowest[det] ? det_t'(det) : '0);
    end
    return index;
  endfunction

  // Control state
  extract_state_e state;
  logic           running;
  logic           starting;
  logic           finishing;

  assign running  = state == EXTRACT_RUN;
  assign starting = (state == EXTRACT_IDLE) && ctrl.extract_start && !ctrl.basis_abort;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.basis_abort) begin
      state <= EXTRACT_IDLE;
    end else if (starting) begin
      state <= EXTRACT_RUN;
    end else if (finishing) begin
      state <= EXTRACT_IDLE;
    end
  end

  // Layer requests
  logic [ LAYER_COUNT_W-1:0] requested;
  logic [BUFFER_COUNT_W-1:0] outstanding;
  logic [BUFFER_COUNT_W-1:0] outstanding_next;
  logic [BUFFER_COUNT_W-1:0] stale;
  logic [BUFFER_COUNT_W-1:0] buffered;
  logic                      request_fire;
  logic                      response_keep;

  assign layer_rd.req_valid = running && (requested < ctrl.ctx.layers) &&
      (outstanding + buffered < BUFFER_COUNT_W'(BUFFER_DEPTH));
  assign layer_rd.req_basis = ctrl.ctx.basis;
  assign layer_rd.req_slot = ctrl.ctx.base_slot + slot_t'(requested);
  assign request_fire = layer_rd.req_valid && layer_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || starting) begin
      requested <= '0;
    end else if (request_fire) begin
      requested <= requested + 1'b1;
    end
  end

  // Responses to requests made before an abort still arrive, in order, and are dropped by count
  assign outstanding_next = outstanding + BUFFER_COUNT_W'(request_fire)
      - BUFFER_COUNT_W'(layer_rd.rsp_valid);
  assign response_keep = layer_rd.rsp_valid && (stale == '0) && running && !ctrl.basis_abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      stale       <= '0;
    end else begin
      outstanding <= outstanding_next;
      if (ctrl.basis_abort) begin
        stale <= outstanding_next;
      end else if (layer_rd.rsp_valid && (stale != '0)) begin
        stale <= stale - 1'b1;
      end
    end
  end

  // Row buffer
  det_row_t                    buffer_rows[BUFFER_DEPTH];
  logic     [BUFFER_PTR_W-1:0] write_ptr;
  logic     [BUFFER_PTR_W-1:0] read_ptr;
  logic                        buffer_pop;

  always_ff @(posedge clk) begin
    if (response_keep) begin
      buffer_rows[write_ptr] <= layer_rd.rsp_row;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.basis_abort || starting) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      buffered  <= '0;
    end else begin
      if (response_keep) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (buffer_pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      buffered <= buffered + BUFFER_COUNT_W'(response_keep) - BUFFER_COUNT_W'(buffer_pop);
    end
  end

  // Carry into layer 0
  logic     carry_pending;
  det_row_t row_fed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_pending <= 1'b0;
    end else if (starting) begin
      carry_pending <= ctrl.ctx.apply_carry;
    end else if (buffer_pop) begin
      carry_pending <= 1'b0;
    end
  end

  assign row_fed = buffer_rows[read_ptr] ^ (carry_pending ? ctrl.carry_row : '0);

  // Predecoder
  logic                        advance;
  logic                        wants_row;
  logic                        finished;
  logic                        result_valid;
  layer_t                      result_layer;
  det_row_t                    result_defects;
  status_row_t                 result_status;
  dir_e        [DETECTORS-1:0] result_names;
  logic                        out_free;

  assign advance = running && !finished && (!wants_row || (buffered != '0)) &&
      (!result_valid || out_free);
  assign buffer_pop = advance && wants_row;

  ufd_predecoder u_predecoder (
      .clk           (clk),
      .rst_n         (rst_n),
      .basis         (ctrl.ctx.basis),
      .layers        (ctrl.ctx.layers),
      .open_top      (ctrl.ctx.open_top),
      .cfg           (ctrl.ctx.cfg),
      .clear         (starting || ctrl.basis_abort),
      .advance       (advance),
      .row_in        (row_fed),
      .wants_row     (wants_row),
      .finished      (finished),
      .result_valid  (result_valid),
      .result_layer  (result_layer),
      .result_defects(result_defects),
      .result_status (result_status),
      .result_names  (result_names)
  );

  // Output register of one layer
  layer_t                      out_layer;
  status_row_t                 out_status;
  dir_e        [DETECTORS-1:0] out_names;
  logic                        row_pending;
  det_row_t                    seeds_left;
  det_row_t                    matches_left;
  det_t                        seed_det;
  det_t                        match_det;
  det_row_t                    named;
  logic                        row_fire;
  logic                        match_fire;
  logic                        row_after;
  det_row_t                    seeds_after;
  det_row_t                    matches_after;
  logic                        holding;

  assign seed_det  = lowest_index(seeds_left);
  assign match_det = lowest_index(matches_left);

  always_comb begin
    for (int unsigned det = 0; det < DETECTORS; det++) begin
      named[det] = result_names[det] != DIR_NONE;
    end
  end

  assign row_out.valid = row_pending;
  assign row_out.layer = out_layer;
  assign row_out.status = out_status;
  assign seed_out.valid = seeds_left != '0;
  assign seed_out.vertex = '{layer: out_layer, det: seed_det};
  assign match_out.valid = matches_left != '0;
  assign match_out.entry = '{
          vertex: '{layer: out_layer, det: match_det},
          dir: out_names[match_det]
      };

  assign row_fire = row_pending && row_out.ready;
  assign match_fire = match_out.valid && match_out.ready;
  assign row_after = row_pending && !row_fire;
  assign seeds_after = seed_out.fire ? clear_lowest(seeds_left) : seeds_left;
  assign matches_after = match_fire ? clear_lowest(matches_left) : matches_left;
  assign out_free = !row_after && (seeds_after == '0) && (matches_after == '0);
  assign holding = row_pending || (seeds_left != '0) || (matches_left != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.basis_abort || starting) begin
      row_pending  <= 1'b0;
      seeds_left   <= '0;
      matches_left <= '0;
    end else if (advance && result_valid) begin
      row_pending  <= 1'b1;
      seeds_left   <= result_defects;
      matches_left <= named;
    end else begin
      row_pending  <= row_after;
      seeds_left   <= seeds_after;
      matches_left <= matches_after;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && result_valid) begin
      out_layer  <= result_layer;
      out_status <= result_status;
      out_names  <= result_names;
    end
  end

  // Done once the last layer has left in full
  assign finishing         = running && finished && !holding;
  assign ctrl.extract_done = finishing;

endmodule
