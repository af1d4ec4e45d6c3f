// Crossing FIFO order through flushes, with two tagged entries, under free clocks
module ufd_rdo_cdc_fifo_harness (
    input logic wr_clk,
    input logic rd_clk,
    input logic wr_rst_n,
    input logic rd_rst_n,
    input logic wr_valid,
    input logic rd_ready,
    input logic pick_a,
    input logic pick_b
);

  // Every data bit and every entry takes the same path through the FIFO, so two entries of two
  // tag bits are enough
  localparam int unsigned DEPTH = 2;
  localparam int unsigned WIDTH = 2;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned INDEX_W = PTR_W + 1;
  localparam int unsigned TAG_A = 0;
  localparam int unsigned TAG_B = 1;

  logic             wr_ready;
  logic [WIDTH-1:0] wr_data;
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

  ufd_rdo_cdc_fifo_formal_checker #(
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_checker (
      .wr_clk             (wr_clk),
      .wr_rst_n           (wr_rst_n),
      .wr_ready           (wr_ready),
      .wr_flushing        (wr_flushing),
      .wr_fire            (u_fifo.wr_fire),
      .wr_clear           (u_fifo.wr_clear),
      .wr_settled         (u_fifo.u_wr_flush.settled),
      .wr_hold            (u_fifo.wr_hold),
      .wr_request         (u_fifo.wr_request),
      .wr_acknowledge     (u_fifo.wr_acknowledge),
      .wr_gray            (u_fifo.wr_gray_q),
      .rd_hold_seen       (u_fifo.rd_hold_seen),
      .rd_request_seen    (u_fifo.rd_request_seen),
      .rd_acknowledge_seen(u_fifo.rd_acknowledge_seen),
      .rd_gray_seen       (u_fifo.rd_gray_seen),
      .rd_clk             (rd_clk),
      .rd_rst_n           (rd_rst_n),
      .rd_valid           (rd_valid),
      .rd_flushing        (rd_flushing),
      .rd_cut             (rd_cut),
      .rd_fire            (u_fifo.rd_fire),
      .rd_clear           (u_fifo.rd_clear),
      .rd_settled         (u_fifo.u_rd_flush.settled),
      .rd_hold            (u_fifo.rd_hold),
      .rd_request         (u_fifo.rd_request),
      .rd_acknowledge     (u_fifo.rd_acknowledge),
      .rd_gray            (u_fifo.rd_gray_q),
      .wr_hold_seen       (u_fifo.wr_hold_seen),
      .wr_request_seen    (u_fifo.wr_request_seen),
      .wr_acknowledge_seen(u_fifo.wr_acknowledge_seen),
      .wr_gray_seen       (u_fifo.wr_gray_seen)
  );

  // A clock input that is high in a step is an edge of that clock (see the proof script). A step
  // without an edge changes nothing, so it is left out.
  always_comb begin
    assume (wr_clk || rd_clk);
  end

  // Start idle and empty with both sides settled, before the first edge of either clock. The
  // storage keeps arbitrary contents, tags included, so a read of a slot never written shows up
  // as a stray tag.
  logic wr_first;
  logic rd_first;

  initial wr_first = 1'b1;
  initial rd_first = 1'b1;

  always_ff @(posedge wr_clk) begin
    wr_first <= 1'b0;
  end

  always_ff @(posedge rd_clk) begin
    rd_first <= 1'b0;
  end

  always_comb begin
    if (wr_first && rd_first) begin
      assume (u_fifo.u_wr_flush.settled && u_fifo.u_rd_flush.settled);
      assume (!u_fifo.u_wr_flush.owed_q && !u_fifo.wr_hold);
      assume (!u_fifo.u_rd_flush.owed_q && !u_fifo.rd_hold);
      assume (!u_fifo.wr_request && !u_fifo.wr_acknowledge);
      assume (!u_fifo.rd_request && !u_fifo.rd_acknowledge);
      assume (u_fifo.u_wr_flush.quiet_q && u_fifo.u_rd_flush.quiet_q);
      assume (!wr_flushing && !rd_flushing);
      assume (u_fifo.wr_gray_q == '0 && u_fifo.rd_gray_q == '0);
      assume (u_fifo.u_wr_gray_sync.meta_q == '0 && u_fifo.wr_gray_seen == '0);
      assume (u_fifo.u_rd_gray_sync.meta_q == '0 && u_fifo.rd_gray_seen == '0);
      assume (!u_fifo.u_wr_hold_sync.meta_q && !u_fifo.wr_hold_seen);
      assume (!u_fifo.u_wr_request_sync.meta_q && !u_fifo.wr_request_seen);
      assume (!u_fifo.u_wr_acknowledge_sync.meta_q && !u_fifo.wr_acknowledge_seen);
      assume (!u_fifo.u_rd_hold_sync.meta_q && !u_fifo.rd_hold_seen);
      assume (!u_fifo.u_rd_request_sync.meta_q && !u_fifo.rd_request_seen);
      assume (!u_fifo.u_rd_acknowledge_sync.meta_q && !u_fifo.rd_acknowledge_seen);
      assume (wr_ready && !rd_valid && !rd_cut);
    end
  end

  // Resets of one side that begin while the flush of its own previous reset is still under way
  // on that side. The interface specification leaves the outcome open once both sides have done
  // this (Reset section), so one side at most may.
  logic wr_own_pending;
  logic rd_own_pending;
  logic wr_rst_before;
  logic rd_rst_before;
  logic wr_again;
  logic rd_again;
  logic wr_again_seen;
  logic rd_again_seen;

  initial wr_own_pending = 1'b0;
  initial rd_own_pending = 1'b0;
  initial wr_rst_before = 1'b1;
  initial rd_rst_before = 1'b1;
  initial wr_again_seen = 1'b0;
  initial rd_again_seen = 1'b0;

  assign wr_again = wr_rst_before && !wr_rst_n && wr_own_pending;
  assign rd_again = rd_rst_before && !rd_rst_n && rd_own_pending;

  always_ff @(posedge wr_clk) begin
    wr_rst_before <= wr_rst_n;
    wr_again_seen <= wr_again_seen || wr_again;
    if (!wr_rst_n) begin
      wr_own_pending <= 1'b1;
    end else if (!wr_flushing) begin
      wr_own_pending <= 1'b0;
    end
  end

  always_ff @(posedge rd_clk) begin
    rd_rst_before <= rd_rst_n;
    rd_again_seen <= rd_again_seen || rd_again;
    if (!rd_rst_n) begin
      rd_own_pending <= 1'b1;
    end else if (!rd_flushing) begin
      rd_own_pending <= 1'b0;
    end
  end

`ifndef UFD_BOTH_SIDES_AGAIN
  always_comb begin
    assume (!((wr_again_seen || wr_again) && (rd_again_seen || rd_again)));
  end
`endif

  // Transfers as the ports define them, none while a side is in reset
  logic written;
  logic read;

  assign written = wr_valid && wr_ready && wr_rst_n;
  assign read = rd_valid && rd_ready && rd_rst_n;

  // Positions within an epoch, counted from the end of each side's flush. Both sides share an
  // epoch whenever neither is flushing, so tracked entries are picked only then.
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] read_index;
  logic               clean;

  assign clean = !wr_flushing && !rd_flushing;

  initial write_index = '0;
  initial read_index = '0;

  always_ff @(posedge wr_clk) begin
    if (wr_flushing) begin
      write_index <= '0;
    end else if (written) begin
      write_index <= write_index + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_flushing) begin
      read_index <= '0;
    end else if (read) begin
      read_index <= read_index + 1'b1;
    end
  end

  // Two tagged entries, b written after a; a tag bit is set on its own entry only
  logic               take_a;
  logic               take_b;
  logic               taken_a;
  logic               taken_b;
  logic [INDEX_W-1:0] index_a;
  logic [INDEX_W-1:0] index_b;
  logic [  WIDTH-1:0] data_a;
  logic [  WIDTH-1:0] data_b;
  logic               out_a;
  logic               out_b;
  logic               dropped_a;
  logic               dropped_b;
  logic               live_a;
  logic               live_b;

  initial taken_a = 1'b0;
  initial taken_b = 1'b0;
  initial out_a = 1'b0;
  initial out_b = 1'b0;
  initial dropped_a = 1'b0;
  initial dropped_b = 1'b0;

  assign take_a  = written && clean && pick_a && !taken_a;
  assign take_b  = written && clean && pick_b && taken_a && !taken_b;
  assign wr_data = {take_b, take_a};

  always_ff @(posedge wr_clk) begin
    if (take_a) begin
      taken_a <= 1'b1;
      index_a <= write_index;
      data_a  <= wr_data;
    end
    if (take_b) begin
      taken_b <= 1'b1;
      index_b <= write_index;
      data_b  <= wr_data;
    end
  end

  // A flush seen by the read side after the write drops the entry
  assign live_a = taken_a && !out_a && !dropped_a;
  assign live_b = taken_b && !out_b && !dropped_b;

  always_ff @(posedge rd_clk) begin
    if (read && live_a && (read_index == index_a)) begin
      out_a <= 1'b1;
    end
    if (read && live_b && (read_index == index_b)) begin
      out_b <= 1'b1;
    end
    if (live_a && rd_flushing) begin
      dropped_a <= 1'b1;
    end
    if (live_b && rd_flushing) begin
      dropped_b <= 1'b1;
    end
  end

  // Order, loss, duplication and stray reads
  always_comb begin
    if (read && live_a && (read_index == index_a)) begin
      assert (rd_data == data_a);
    end
    if (read && live_b && (read_index == index_b)) begin
      assert (rd_data == data_b);
    end
    if (read && rd_data[TAG_A]) begin
      assert (live_a && (read_index == index_a));
    end
    if (read && rd_data[TAG_B]) begin
      assert (live_b && (read_index == index_b));
      assert (!live_a);
    end
  end

  // Reachability of the interesting cases, a complete flush among them
  logic wr_has_flushed;
  logic rd_has_flushed;

  initial wr_has_flushed = 1'b0;
  initial rd_has_flushed = 1'b0;

  always_ff @(posedge wr_clk) begin
    wr_has_flushed <= wr_has_flushed || wr_flushing;
  end

  always_ff @(posedge rd_clk) begin
    rd_has_flushed <= rd_has_flushed || rd_flushing;
  end

  always_comb begin
    cover (out_a && out_b);
    cover (dropped_a && out_b);
    cover (wr_has_flushed && rd_has_flushed && clean);
  end

endmodule
