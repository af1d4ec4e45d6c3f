// Crossing FIFO from the front-end clock to the core clock. Entries sit in flops, and each side
// keeps a Gray pointer with one wrap bit that crosses to the other side through ufd_sync, so full
// and empty come from the synchronized pointers. A reset of either side flushes the FIFO through
// a hold, request and acknowledge handshake per side (ufd_rdo_cdc_flush), whose flags cross as
// single bits. A side clears its pointer only once the other side has stopped.
module ufd_rdo_cdc_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_flushing,

    input  logic             rd_clk,
    input  logic             rd_rst_n,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_flushing,
    output logic             rd_cut
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;

  // The Gray pointers of a full FIFO differ in their two top bits
  localparam logic [PTR_W-1:0] FULL_FLIP = PTR_W'(3) << (PTR_W - 2);

  function automatic logic [PTR_W-1:0] gray_of(logic [PTR_W-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] binary_of(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    for (int unsigned bit_index = 0; bit_index < PTR_W; bit_index++) begin
      binary[bit_index] = ^(gray >> bit_index);
    end
    return binary;
  endfunction

  // Storage, written on wr_clk and read on rd_clk only at entries whose pointer has crossed
  logic [WIDTH-1:0] storage_q           [DEPTH];

  // Write side
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] wr_gray_d;
  logic [PTR_W-1:0] wr_binary;
  logic             wr_ready_q;
  logic             wr_fire;
  logic             wr_clear;
  logic             wr_full_d;
  logic             wr_flushing_d;
  logic             wr_hold;
  logic             wr_request;
  logic             wr_acknowledge;
  logic             rd_hold_seen;
  logic             rd_request_seen;
  logic             rd_acknowledge_seen;
  logic [PTR_W-1:0] rd_gray_seen;

  // Read side
  logic [PTR_W-1:0] rd_gray_q;
  logic [PTR_W-1:0] rd_gray_d;
  logic [PTR_W-1:0] rd_binary_next;
  logic             rd_valid_q;
  logic             rd_valid_d;
  logic [WIDTH-1:0] rd_data_q;
  logic             rd_cut_q;
  logic             rd_cut_d;
  logic             rd_fire;
  logic             rd_clear;
  logic             rd_flushing_d;
  logic             rd_hold;
  logic             rd_request;
  logic             rd_acknowledge;
  logic             wr_hold_seen;
  logic             wr_request_seen;
  logic             wr_acknowledge_seen;
  logic [PTR_W-1:0] wr_gray_seen;

  // Crossings
  ufd_sync #(
      .WIDTH(PTR_W)
  ) u_wr_gray_sync (
      .clk(rd_clk),
      .d  (wr_gray_q),
      .q  (wr_gray_seen)
  );

  ufd_sync #(
      .WIDTH(1)
  ) u_wr_hold_sync (
      .clk(rd_clk),
      .d  (wr_hold),
      .q  (wr_hold_seen)
  );

  ufd_sync #(
      .WIDTH(1)
  ) u_wr_request_sync (
      .clk(rd_clk),
      .d  (wr_request),
      .q  (wr_request_seen)
  );

  ufd_sync #(
      .WIDTH(1)
  ) u_wr_acknowledge_sync (
      .clk(rd_clk),
      .d  (wr_acknowledge),
      .q  (wr_acknowledge_seen)
  );

  ufd_sync #(
      .WIDTH(PTR_W)
  ) u_rd_gray_sync (
      .clk(wr_clk),
      .d  (rd_gray_q),
      .q  (rd_gray_seen)
  );

  ufd_sync #(
      .WIDTH(1)
  ) u_rd_hold_sync (
      .clk(wr_clk),
      .d  (rd_hold),
      .q  (rd_hold_seen)
  );

  ufd_sync #(
      .WIDTH(1)
  ) u_rd_request_sync (
      .clk(wr_clk),
      .d  (rd_request),
      .q  (rd_request_seen)
  );

  ufd_sync #(
      .WIDTH(1)
  ) u_rd_acknowledge_sync (
      .clk(wr_clk),
      .d  (rd_acknowledge),
      .q  (rd_acknowledge_seen)
  );

  // Write side flush
  ufd_rdo_cdc_flush u_wr_flush (
      .clk              (wr_clk),
      .rst_n            (wr_rst_n),
      .peer_hold        (rd_hold_seen),
      .peer_request     (rd_request_seen),
      .peer_acknowledge (rd_acknowledge_seen),
      .peer_pointer_zero(rd_gray_seen == '0),
      .hold             (wr_hold),
      .request          (wr_request),
      .acknowledge      (wr_acknowledge),
      .clear            (wr_clear),
      .flushing_next    (wr_flushing_d),
      .flushing         (wr_flushing)
  );

  // Write pointer and storage
  assign wr_fire = wr_valid && wr_ready_q && wr_rst_n;
  assign wr_binary = binary_of(wr_gray_q);
  assign wr_gray_d = wr_clear ? '0 : gray_of(wr_binary + PTR_W'(wr_fire));
  assign wr_full_d = (wr_gray_d == (rd_gray_seen ^ FULL_FLIP));

  always_ff @(posedge wr_clk) begin
    wr_gray_q  <= wr_gray_d;
    wr_ready_q <= !wr_full_d && !wr_flushing_d;
  end

  always_ff @(posedge wr_clk) begin
    if (wr_fire) begin
      storage_q[wr_binary[ADDR_W-1:0]] <= wr_data;
    end
  end

  assign wr_ready = wr_ready_q;

  // Read side flush
  ufd_rdo_cdc_flush u_rd_flush (
      .clk              (rd_clk),
      .rst_n            (rd_rst_n),
      .peer_hold        (wr_hold_seen),
      .peer_request     (wr_request_seen),
      .peer_acknowledge (wr_acknowledge_seen),
      .peer_pointer_zero(wr_gray_seen == '0),
      .hold             (rd_hold),
      .request          (rd_request),
      .acknowledge      (rd_acknowledge),
      .clear            (rd_clear),
      .flushing_next    (rd_flushing_d),
      .flushing         (rd_flushing)
  );

  // The core is told of a flush that the write side starts while the read side runs, in the
  // cycle after its last read
  assign rd_cut_d = !rd_flushing && rd_rst_n && (wr_hold_seen || wr_request_seen);

  // Read pointer and head entry
  assign rd_fire = rd_valid_q && rd_ready && rd_rst_n;
  assign rd_binary_next = binary_of(rd_gray_q) + PTR_W'(rd_fire);
  assign rd_gray_d = rd_clear ? '0 : gray_of(rd_binary_next);
  assign rd_valid_d = (rd_gray_d != wr_gray_seen) && !rd_flushing_d;

  always_ff @(posedge rd_clk) begin
    rd_gray_q  <= rd_gray_d;
    rd_valid_q <= rd_valid_d;
    rd_cut_q   <= rd_cut_d;
  end

  // The head is loaded only from an entry whose write pointer has crossed, so it is stable
  always_ff @(posedge rd_clk) begin
    if (rd_valid_d) begin
      rd_data_q <= storage_q[rd_binary_next[ADDR_W-1:0]];
    end
  end

  assign rd_valid = rd_valid_q;
  assign rd_data  = rd_data_q;
  assign rd_cut   = rd_cut_q;

endmodule
