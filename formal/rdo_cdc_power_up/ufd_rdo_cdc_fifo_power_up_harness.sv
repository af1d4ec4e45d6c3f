// Crossing FIFO power-up from any state, with both reset pins low until each clock has sampled
// its own, then released in any order
module ufd_rdo_cdc_fifo_power_up_harness #(
    parameter int unsigned FLUSH_BOUND = 28
) (
    input logic       wr_clk,
    input logic       rd_clk,
    input logic       wr_release,
    input logic       rd_release,
    input logic       wr_valid,
    input logic [1:0] wr_data,
    input logic       rd_ready
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned WIDTH = 2;
  localparam int unsigned RATIO = 2;
  localparam int unsigned COUNT_W = $clog2(FLUSH_BOUND + 1);

  logic             wr_rst_n;
  logic             rd_rst_n;
  logic             wr_ready;
  logic             wr_flushing;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             rd_flushing;
  logic             rd_cut;

  ufd_rdo_cdc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .wr_clk     (wr_clk),
      .wr_rst_n   (wr_rst_n),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_data    (wr_data),
      .wr_flushing(wr_flushing),
      .rd_clk     (rd_clk),
      .rd_rst_n   (rd_rst_n),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_data    (rd_data),
      .rd_flushing(rd_flushing),
      .rd_cut     (rd_cut)
  );

  // A clock input that is high in a step is an edge of that clock (see the proof script). A step
  // without an edge changes nothing, so it is left out.
  always_comb begin
    assume (wr_clk || rd_clk);
  end

  // Clock ratio. Each clock counts its edges modulo four, and the other clock sees whether that
  // count moved since its own last edge. A toggle would miss the two edges of a clock running
  // at twice the rate.
  logic [1:0] wr_count;
  logic [1:0] rd_count;
  logic [1:0] rd_count_at_wr;
  logic [1:0] wr_count_at_rd;
  logic [1:0] wr_run;
  logic [1:0] rd_run;

  initial wr_count = '0;
  initial rd_count = '0;
  initial rd_count_at_wr = '0;
  initial wr_count_at_rd = '0;
  initial wr_run = '0;
  initial rd_run = '0;

  always_ff @(posedge wr_clk) begin
    wr_count       <= wr_count + 1'b1;
    rd_count_at_wr <= rd_count;
    wr_run         <= (rd_count != rd_count_at_wr) ? 2'd1 : wr_run + 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    rd_count       <= rd_count + 1'b1;
    wr_count_at_rd <= wr_count;
    rd_run         <= (wr_count != wr_count_at_rd) ? 2'd1 : rd_run + 1'b1;
  end

  always_comb begin
    assume (wr_run <= 2'(RATIO));
    assume (rd_run <= 2'(RATIO));
  end

  // Reset pins and the reset registers of the top level, whose power-up values are free. A pin
  // rises only once both clocks have sampled their pins, and then stays high.
  logic wr_pin;
  logic rd_pin;
  logic wr_pin_high;
  logic rd_pin_high;
  logic wr_sampled;
  logic rd_sampled;

  initial wr_pin_high = 1'b0;
  initial rd_pin_high = 1'b0;
  initial wr_sampled = 1'b0;
  initial rd_sampled = 1'b0;

  assign wr_pin = wr_pin_high || (wr_sampled && rd_sampled && wr_release);
  assign rd_pin = rd_pin_high || (wr_sampled && rd_sampled && rd_release);

  always_ff @(posedge wr_clk) begin
    wr_sampled  <= 1'b1;
    wr_pin_high <= wr_pin;
    wr_rst_n    <= wr_pin;
  end

  always_ff @(posedge rd_clk) begin
    rd_sampled  <= 1'b1;
    rd_pin_high <= rd_pin;
    rd_rst_n    <= rd_pin;
  end

  // Progress of each side: reset seen by the FIFO, first edge out of reset, flush ended
  logic               wr_reset_seen;
  logic               rd_reset_seen;
  logic               wr_out;
  logic               rd_out;
  logic               wr_flushing_before;
  logic               rd_flushing_before;
  logic               wr_flush_ended;
  logic               rd_flush_ended;
  logic               both_out;
  logic [COUNT_W-1:0] wr_edges_out;
  logic [COUNT_W-1:0] rd_edges_out;

  initial wr_reset_seen = 1'b0;
  initial rd_reset_seen = 1'b0;
  initial wr_out = 1'b0;
  initial rd_out = 1'b0;
  initial wr_flush_ended = 1'b0;
  initial rd_flush_ended = 1'b0;
  initial wr_edges_out = '0;
  initial rd_edges_out = '0;

  assign both_out = wr_out && rd_out;

  always_ff @(posedge wr_clk) begin
    wr_reset_seen      <= wr_reset_seen || !wr_rst_n;
    wr_out             <= wr_out || (wr_reset_seen && wr_rst_n);
    wr_flushing_before <= wr_flushing;
    if (wr_reset_seen && wr_flushing_before && !wr_flushing) begin
      wr_flush_ended <= 1'b1;
    end
    if (both_out && (wr_edges_out != COUNT_W'(FLUSH_BOUND))) begin
      wr_edges_out <= wr_edges_out + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    rd_reset_seen      <= rd_reset_seen || !rd_rst_n;
    rd_out             <= rd_out || (rd_reset_seen && rd_rst_n);
    rd_flushing_before <= rd_flushing;
    if (rd_reset_seen && rd_flushing_before && !rd_flushing) begin
      rd_flush_ended <= 1'b1;
    end
    if (both_out && (rd_edges_out != COUNT_W'(FLUSH_BOUND))) begin
      rd_edges_out <= rd_edges_out + 1'b1;
    end
  end

  // One flush on each side with no cut, ended within the bound. The bound counts edges of each
  // clock after the later side's first edge out of reset, so it is reached once the slower
  // clock has run FLUSH_BOUND cycles.
  always_comb begin
    if (rd_reset_seen) begin
      assert (!rd_cut);
    end
    if (wr_reset_seen && rd_reset_seen && (!wr_rst_n || !rd_rst_n)) begin
      assert (wr_flushing && rd_flushing);
    end
    if (wr_flush_ended) begin
      assert (!wr_flushing);
    end
    if (rd_flush_ended) begin
      assert (!rd_flushing);
    end
    if ((wr_edges_out == COUNT_W'(FLUSH_BOUND)) && (rd_edges_out == COUNT_W'(FLUSH_BOUND))) begin
      assert (!wr_flushing && !rd_flushing);
    end
  end

  // A whole power-up flush on both sides
  always_comb begin
    cover (wr_flush_ended && rd_flush_ended);
  end

endmodule
