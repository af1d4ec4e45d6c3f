// Folds correction edges into frame, flip and carry deltas for the basis in flight. A toggle
// is looked up in one registered stage and XORed into the deltas in the next. At basis_finish
// we take flips and carry from the next-state value, which already counts a toggle still in the
// second stage, and the frame delta goes out a cycle later from the delta register.
module ufd_commit
  import ufd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          ufd_ctrl_if.commit    ctrl,
          ufd_toggle_if.sink    toggle_in,
          ufd_handoff_if.commit handoff
);

  localparam layer_t CARRY_LOW_LAYER = layer_t'(COMMIT_LAYERS - 1);
  localparam layer_t CARRY_HIGH_LAYER = layer_t'(COMMIT_LAYERS);

  // Edge lookup
  vertex_t edge_vertex;
  dir_e edge_dir;
  logic commit_layer;
  logic frame_hit;
  logic carry_hit;

  assign edge_vertex = toggle_in.edge_ref.vertex;
  assign edge_dir = toggle_in.edge_ref.dir;
  assign commit_layer = !ctrl.ctx.open_top || (edge_vertex.layer < layer_t'(COMMIT_LAYERS));
  assign frame_hit = toggle_in.valid && is_spatial(edge_dir) && commit_layer;
  // Only a normal window makes carry toggles, so a last window hands over a zero carry
  assign carry_hit = toggle_in.valid && ctrl.ctx.open_top &&
      (((edge_dir == DIR_UP) && (edge_vertex.layer == CARRY_LOW_LAYER)) ||
       ((edge_dir == DIR_DOWN) && (edge_vertex.layer == CARRY_HIGH_LAYER)));

  logic   frame_hit_q;
  qubit_t qubit_q;
  layer_t layer_q;
  logic   carry_hit_q;
  det_t   carry_det_q;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.basis_start || ctrl.basis_abort) begin
      frame_hit_q <= 1'b0;
      carry_hit_q <= 1'b0;
    end else begin
      frame_hit_q <= frame_hit;
      carry_hit_q <= carry_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (toggle_in.valid) begin
      qubit_q <= spatial_qubit(ctrl.ctx.basis, edge_vertex.det, edge_dir);
      layer_q <= edge_vertex.layer;
      carry_det_q <= edge_vertex.det;
    end
  end

  // Delta update
  frame_t frame_delta;
  flip_row_t flip_delta;
  det_row_t carry_delta;
  frame_t frame_next;
  flip_row_t flip_next;
  det_row_t carry_next;
  logic flip_hit;

  assign flip_hit = frame_hit_q && on_logical(ctrl.ctx.basis, qubit_q);

  always_comb begin
    frame_next = frame_delta;
    flip_next  = flip_delta;
    carry_next = carry_delta;
    if (frame_hit_q) begin
      frame_next[qubit_q] = !frame_delta[qubit_q];
    end
    if (flip_hit) begin
      flip_next[layer_q] = !flip_delta[layer_q];
    end
    if (carry_hit_q) begin
      carry_next[carry_det_q] = !carry_delta[carry_det_q];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.basis_start || ctrl.basis_abort) begin
      frame_delta <= '0;
      flip_delta  <= '0;
      carry_delta <= '0;
    end else begin
      frame_delta <= frame_next;
      flip_delta  <= flip_next;
      carry_delta <= carry_next;
    end
  end

  // Flips and carries of both bases
  flip_row_t flips_x;
  flip_row_t flips_z;
  det_row_t  carry_x;
  det_row_t  carry_z;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flips_x <= '0;
      flips_z <= '0;
      carry_x <= '0;
      carry_z <= '0;
    end else begin
      if (ctrl.basis_finish) begin
        if (ctrl.ctx.basis == BASIS_X) begin
          flips_x <= flip_next;
          carry_x <= carry_next;
        end else begin
          flips_z <= flip_next;
          carry_z <= carry_next;
        end
      end

      if (ctrl.basis_abort) begin
        if (ctrl.ctx.basis == BASIS_X) begin
          flips_x <= '0;
          carry_x <= '0;
        end else begin
          flips_z <= '0;
          carry_z <= '0;
        end
      end

      if (ctrl.experiment_start) begin
        carry_x <= '0;
        carry_z <= '0;
      end
    end
  end

  // Frame hand-off one cycle after finish, when the delta register holds the final value
  logic   frame_valid;
  basis_e frame_basis;
  logic   frame_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_valid <= 1'b0;
      frame_clear <= 1'b0;
    end else begin
      frame_valid <= ctrl.basis_finish;
      frame_clear <= ctrl.experiment_start;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl.basis_finish) begin
      frame_basis <= ctrl.ctx.basis;
    end
  end

  assign handoff.frame_valid = frame_valid;
  assign handoff.frame_basis = frame_basis;
  assign handoff.frame_delta = frame_delta;
  assign handoff.frame_clear = frame_clear;
  assign handoff.flips_x = flips_x;
  assign handoff.flips_z = flips_z;

  assign ctrl.carry_row = (ctrl.ctx.basis == BASIS_Z) ? carry_z : carry_x;

endmodule
