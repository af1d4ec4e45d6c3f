// Crossing FIFO power-up from any state: both resets low together for POWER_UP_EDGES edges of
// each clock, then released in any order and held high
module ufd_rdo_cdc_fifo_power_up_harness (
    input logic       wr_clk,
    input logic       rd_clk,
    input logic       wr_release,
    input logic       rd_release,
    input logic       wr_valid,
    input logic [3:0] wr_data,
    input logic       rd_ready
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned WIDTH = 4;
  localparam int unsigned POWER_UP_EDGES = 5;
  localparam int unsigned RATIO = 2;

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

  // The clocks keep the stated ratio: at most RATIO edges of one between two edges of the other
  logic       wr_toggle;
  logic       rd_toggle;
  logic       rd_toggle_at_wr;
  logic       wr_toggle_at_rd;
  logic [1:0] wr_run;
  logic [1:0] rd_run;

  initial wr_toggle = 1'b0;
  initial rd_toggle = 1'b0;
  initial rd_toggle_at_wr = 1'b0;
  initial wr_toggle_at_rd = 1'b0;
  initial wr_run = '0;
  initial rd_run = '0;

  always_ff @(posedge wr_clk) begin
    wr_toggle       <= !wr_toggle;
    rd_toggle_at_wr <= rd_toggle;
    wr_run          <= (rd_toggle != rd_toggle_at_wr) ? 2'd1 : wr_run + 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    rd_toggle       <= !rd_toggle;
    wr_toggle_at_rd <= wr_toggle;
    rd_run          <= (wr_toggle != wr_toggle_at_rd) ? 2'd1 : rd_run + 1'b1;
  end

  always_comb begin
    assume (wr_run <= 2'(RATIO));
    assume (rd_run <= 2'(RATIO));
  end

  // Both resets low from the start for POWER_UP_EDGES edges of each clock, then each rises once
  logic [2:0] wr_edges;
  logic [2:0] rd_edges;
  logic       held;

  initial wr_edges = '0;
  initial rd_edges = '0;
  initial wr_rst_n = 1'b0;
  initial rd_rst_n = 1'b0;

  assign held = (wr_edges == 3'(POWER_UP_EDGES)) && (rd_edges == 3'(POWER_UP_EDGES));

  always_ff @(posedge wr_clk) begin
    if (wr_edges != 3'(POWER_UP_EDGES)) begin
      wr_edges <= wr_edges + 1'b1;
    end
    wr_rst_n <= wr_rst_n || (held && wr_release);
  end

  always_ff @(posedge rd_clk) begin
    if (rd_edges != 3'(POWER_UP_EDGES)) begin
      rd_edges <= rd_edges + 1'b1;
    end
    rd_rst_n <= rd_rst_n || (held && rd_release);
  end

  // One flush on each side, ending after the later reset, and no cut once the read side has
  // registered its first output
  logic wr_flushing_before;
  logic rd_flushing_before;
  logic wr_flush_ended;
  logic rd_flush_ended;

  initial wr_flush_ended = 1'b0;
  initial rd_flush_ended = 1'b0;

  always_ff @(posedge wr_clk) begin
    wr_flushing_before <= wr_flushing;
    if (wr_edges != 0 && wr_flushing_before && !wr_flushing) begin
      wr_flush_ended <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    rd_flushing_before <= rd_flushing;
    if (rd_edges != 0 && rd_flushing_before && !rd_flushing) begin
      rd_flush_ended <= 1'b1;
    end
  end

  always_comb begin
    if (rd_edges != 0) begin
      assert (!rd_cut);
    end
    if (wr_edges != 0 && rd_edges != 0 && (!wr_rst_n || !rd_rst_n)) begin
      assert (wr_flushing && rd_flushing);
    end
    if (wr_flush_ended) begin
      assert (!wr_flushing);
    end
    if (rd_flush_ended) begin
      assert (!rd_flushing);
    end
  end

  // A whole power-up flush is reachable within the bound
  always_comb begin
    cover (wr_flush_ended && rd_flush_ended);
  end

endmodule
