// Pointer, occupancy and handshake rules of the crossing FIFO, as immediate assertions
module ufd_rdo_cdc_fifo_formal_checker #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PTR_W = 3
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_ready,
    input logic             wr_flushing,
    input logic             wr_fire,
    input logic             wr_clear,
    input logic [      1:0] wr_phase,
    input logic             wr_pending,
    input logic             wr_up,
    input logic [PTR_W-1:0] wr_gray,
    input logic [      1:0] rd_phase_seen,
    input logic [PTR_W-1:0] rd_gray_seen,
    input logic [      1:0] rd_phase_meta,
    input logic [PTR_W-1:0] rd_gray_meta,
    input logic             rd_up_seen,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_valid,
    input logic             rd_flushing,
    input logic             rd_cut,
    input logic             rd_fire,
    input logic             rd_clear,
    input logic [      1:0] rd_phase,
    input logic             rd_pending,
    input logic             rd_up,
    input logic [PTR_W-1:0] rd_gray,
    input logic [      1:0] wr_phase_seen,
    input logic [PTR_W-1:0] wr_gray_seen,
    input logic [      1:0] wr_phase_meta,
    input logic [PTR_W-1:0] wr_gray_meta,
    input logic             wr_up_seen
);

  localparam logic [1:0] RUN = 2'b00;
  localparam logic [1:0] REQUEST = 2'b01;
  localparam logic [1:0] CLEAR = 2'b11;
  localparam logic [1:0] DONE = 2'b10;
  localparam logic [PTR_W-1:0] FULL_FLIP = PTR_W'(3) << (PTR_W - 2);
  localparam logic [PTR_W-1:0] CAPACITY = PTR_W'(DEPTH);

  function automatic logic [1:0] phase_after(logic [1:0] phase);
    case (phase)
      RUN:     return REQUEST;
      REQUEST: return CLEAR;
      CLEAR:   return DONE;
      default: return RUN;
    endcase
  endfunction

  function automatic logic [PTR_W-1:0] binary_of(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    for (int unsigned bit_index = 0; bit_index < PTR_W; bit_index++) begin
      binary[bit_index] = ^(gray >> bit_index);
    end
    return binary;
  endfunction

  // Values before the last edge of each side
  logic             wr_edge;
  logic             rd_edge;
  logic [      1:0] wr_phase_before;
  logic [      1:0] rd_phase_before;
  logic [PTR_W-1:0] wr_gray_before;
  logic [PTR_W-1:0] rd_gray_before;
  logic             wr_cleared_at_edge;
  logic             rd_cleared_at_edge;
  logic             wr_in_reset_before;
  logic             rd_in_reset_before;
  logic             rd_run_before;
  logic             rd_peer_start_before;
  logic             wr_pending_before;
  logic             rd_pending_before;
  logic             wr_left_allowed;
  logic             rd_left_allowed;
  logic             rd_clean_before;

  initial wr_edge = 1'b0;
  initial rd_edge = 1'b0;

  always_ff @(posedge wr_clk) begin
    wr_edge <= 1'b1;
    wr_phase_before <= wr_phase;
    wr_gray_before <= wr_gray;
    wr_cleared_at_edge <= wr_clear;
    wr_in_reset_before <= !wr_rst_n;
    wr_pending_before <= wr_pending;
    wr_left_allowed    <= (wr_phase == CLEAR) ? (wr_rst_n && rd_up_seen && (rd_gray_seen == '0) &&
        ((rd_phase_seen == CLEAR) || (rd_phase_seen == DONE))) :
        (rd_up_seen && (rd_phase_seen != CLEAR));
  end

  always_ff @(posedge rd_clk) begin
    rd_edge <= 1'b1;
    rd_phase_before <= rd_phase;
    rd_gray_before <= rd_gray;
    rd_cleared_at_edge <= rd_clear;
    rd_in_reset_before <= !rd_rst_n;
    rd_run_before <= (rd_phase == RUN) && rd_rst_n;
    rd_peer_start_before <= (rd_phase == RUN) && rd_rst_n && !rd_flushing &&
        ((wr_phase_seen == REQUEST) || (wr_phase_seen == CLEAR));
    rd_pending_before <= rd_pending;
    rd_left_allowed <= (rd_phase == CLEAR) ? (rd_rst_n && wr_up_seen && (wr_gray_seen == '0) &&
        ((wr_phase_seen == CLEAR) || (wr_phase_seen == DONE))) :
        (wr_up_seen && (wr_phase_seen != CLEAR));
    rd_clean_before <= !rd_flushing && !rd_pending;
  end

  logic [PTR_W-1:0] occupancy;
  logic             clearing_apart;

  assign occupancy = binary_of(wr_gray) - binary_of(rd_gray);
  assign clearing_apart = ((wr_phase == CLEAR) && (rd_phase == REQUEST)) ||
      ((wr_phase == REQUEST) && (rd_phase == CLEAR));

  always_comb begin
    // Steps of each side
    if (wr_edge) begin
      if (!wr_cleared_at_edge) begin
        assert (((wr_gray ^ wr_gray_before) & ((wr_gray ^ wr_gray_before) - 1'b1)) == '0);
      end
      if (wr_phase != wr_phase_before) begin
        assert (wr_phase == phase_after(wr_phase_before));
      end
      if (wr_in_reset_before && !wr_cleared_at_edge) begin
        assert (wr_gray == wr_gray_before);
      end
      if (wr_in_reset_before) begin
        assert (wr_flushing && !wr_ready && !wr_up);
      end
      // Leaving clear or done needs the read side out of reset
      if ((wr_phase_before == CLEAR && wr_phase == DONE) ||
          (wr_phase_before == DONE && wr_phase == RUN)) begin
        assert (wr_left_allowed);
      end
      if (!wr_pending_before && wr_pending) begin
        assert (wr_in_reset_before && (wr_phase_before == DONE));
      end
    end
    if (rd_edge) begin
      if (!rd_cleared_at_edge) begin
        assert (((rd_gray ^ rd_gray_before) & ((rd_gray ^ rd_gray_before) - 1'b1)) == '0);
      end
      if (rd_phase != rd_phase_before) begin
        assert (rd_phase == phase_after(rd_phase_before));
      end
      if (rd_in_reset_before && !rd_cleared_at_edge) begin
        assert (rd_gray == rd_gray_before);
      end
      if (rd_in_reset_before) begin
        assert (rd_flushing && !rd_valid && !rd_up);
      end
      if ((rd_phase_before == CLEAR && rd_phase == DONE) ||
          (rd_phase_before == DONE && rd_phase == RUN)) begin
        assert (rd_left_allowed);
      end
      if (!rd_pending_before && rd_pending) begin
        assert (rd_in_reset_before && (rd_phase_before == DONE));
      end
      if (rd_cut) begin
        assert (rd_run_before && (rd_phase == REQUEST) && rd_clean_before);
      end
      if (rd_peer_start_before) begin
        assert (rd_cut);
      end
    end

    // Each side's own view
    if (wr_fire) begin
      assert (wr_gray != (rd_gray_seen ^ FULL_FLIP));
    end
    if (rd_fire) begin
      assert (rd_gray != wr_gray_seen);
    end
    if (wr_clear) begin
      assert (wr_phase != RUN);
      if (wr_phase == REQUEST) begin
        assert ((rd_phase_seen == REQUEST) || (rd_phase_seen == CLEAR));
      end
    end
    if (rd_clear) begin
      assert (rd_phase != RUN);
      if (rd_phase == REQUEST) begin
        assert ((wr_phase_seen == REQUEST) || (wr_phase_seen == CLEAR));
      end
    end
    if (wr_flushing) begin
      assert (!wr_ready);
    end
    if (rd_flushing) begin
      assert (!rd_valid);
    end
    if (wr_phase != RUN) begin
      assert (wr_flushing);
    end
    if (rd_phase != RUN) begin
      assert (rd_flushing);
    end
    if (rd_cut) begin
      assert (rd_flushing);
    end

    // Both sides
    assert (!((wr_phase == CLEAR) && (rd_phase == RUN)));
    assert (!((wr_phase == RUN) && (rd_phase == CLEAR)));
    if ((wr_phase == CLEAR) || (wr_phase == DONE)) begin
      assert (wr_gray == '0);
    end
    if ((rd_phase == CLEAR) || (rd_phase == DONE)) begin
      assert (rd_gray == '0);
    end
    if (wr_phase == DONE) begin
      assert (rd_gray == '0);
    end
    if (!clearing_apart) begin
      assert (occupancy <= CAPACITY);
    end
    if (rd_fire) begin
      assert ((occupancy != '0) && !clearing_apart);
    end
  end

endmodule
