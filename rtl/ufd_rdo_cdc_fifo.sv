// Crossing FIFO from the front-end clock to the core clock. Entries sit in flops, and each side
// keeps a Gray pointer with one wrap bit that crosses to the other side through ufd_sync, so full
// and empty come from the synchronized pointers. A reset of either side flushes the FIFO through
// a four-phase handshake (run, request, clear, done) that both sides step through in turn, with
// each side's phase crossing as a two-bit Gray code and its reset state as one more bit. A side
// clears its pointer only after the other side has stopped, and finishes and resumes only once
// the other side is out of reset and its pointer reads back as zero.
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

  // Reset edges after which a reset that the other side shares drops an owed flush
  localparam int unsigned LONG_RESET = 3;

  // Handshake phases, in Gray order so that a phase crosses like a pointer
  typedef enum logic [1:0] {
    PHASE_RUN     = 2'b00,
    PHASE_REQUEST = 2'b01,
    PHASE_CLEAR   = 2'b11,
    PHASE_DONE    = 2'b10
  } phase_e;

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
  logic   [     WIDTH-1:0] storage_q        [DEPTH];

  // Write side
  phase_e                  wr_phase_q;
  phase_e                  wr_phase_d;
  logic                    wr_pending_q;
  logic                    wr_pending_d;
  logic   [     PTR_W-1:0] wr_gray_q;
  logic   [     PTR_W-1:0] wr_gray_d;
  logic   [     PTR_W-1:0] wr_binary;
  logic                    wr_ready_q;
  logic                    wr_flushing_q;
  logic                    wr_flushing_d;
  logic                    wr_fire;
  logic                    wr_clear;
  logic                    wr_full_d;
  logic   [           1:0] rd_phase_seen;
  logic   [     PTR_W-1:0] rd_gray_seen;
  logic                    wr_peer_flushing;
  logic                    wr_peer_cleared;
  logic                    wr_up_q;
  logic                    wr_up_early_q;
  logic   [LONG_RESET-1:0] wr_age_q;
  logic                    wr_reset_start;
  logic                    wr_reset_shared;
  logic                    rd_up_seen;

  // Read side
  phase_e                  rd_phase_q;
  phase_e                  rd_phase_d;
  logic                    rd_pending_q;
  logic                    rd_pending_d;
  logic   [     PTR_W-1:0] rd_gray_q;
  logic   [     PTR_W-1:0] rd_gray_d;
  logic   [     PTR_W-1:0] rd_binary_next;
  logic                    rd_valid_q;
  logic                    rd_valid_d;
  logic   [     WIDTH-1:0] rd_data_q;
  logic                    rd_flushing_q;
  logic                    rd_flushing_d;
  logic                    rd_cut_q;
  logic                    rd_cut_d;
  logic                    rd_fire;
  logic                    rd_clear;
  logic   [           1:0] wr_phase_seen;
  logic   [     PTR_W-1:0] wr_gray_seen;
  logic                    rd_peer_flushing;
  logic                    rd_peer_cleared;
  logic                    rd_up_q;
  logic                    rd_up_early_q;
  logic   [LONG_RESET-1:0] rd_age_q;
  logic                    rd_reset_start;
  logic                    rd_reset_shared;
  logic                    wr_up_seen;

  // Crossings
  ufd_sync #(
      .WIDTH(PTR_W)
  ) u_wr_gray_sync (
      .clk(rd_clk),
      .d  (wr_gray_q),
      .q  (wr_gray_seen)
  );

  ufd_sync #(
      .WIDTH(2)
  ) u_wr_phase_sync (
      .clk(rd_clk),
      .d  (wr_phase_q),
      .q  (wr_phase_seen)
  );

  ufd_sync #(
      .WIDTH(PTR_W)
  ) u_rd_gray_sync (
      .clk(wr_clk),
      .d  (rd_gray_q),
      .q  (rd_gray_seen)
  );

  ufd_sync #(
      .WIDTH(2)
  ) u_rd_phase_sync (
      .clk(wr_clk),
      .d  (rd_phase_q),
      .q  (rd_phase_seen)
  );

  ufd_sync #(
      .WIDTH(1)
  ) u_wr_up_sync (
      .clk(rd_clk),
      .d  (wr_up_q),
      .q  (wr_up_seen)
  );

  ufd_sync #(
      .WIDTH(1)
  ) u_rd_up_sync (
      .clk(wr_clk),
      .d  (rd_up_q),
      .q  (rd_up_seen)
  );

  // Reset state of the write side. The up flag drops at the first edge that samples the reset
  // and rises one edge after the first edge that samples it high, so the read side sees it rise
  // only after the phase it will act on. The age counts reset edges as a thermometer.
  always_ff @(posedge wr_clk) begin
    wr_up_early_q <= wr_rst_n;
    wr_up_q       <= wr_rst_n && wr_up_early_q;
    wr_age_q      <= wr_rst_n ? '0 : {wr_age_q[LONG_RESET-2:0], 1'b1};
  end

  assign wr_reset_start   = !wr_rst_n && !wr_age_q[0];
  assign wr_reset_shared  = !wr_rst_n && wr_age_q[LONG_RESET-1] && !rd_up_seen;

  // Write side handshake
  assign wr_peer_flushing = (rd_phase_seen == PHASE_REQUEST) || (rd_phase_seen == PHASE_CLEAR);
  assign wr_peer_cleared  = (rd_phase_seen == PHASE_CLEAR) || (rd_phase_seen == PHASE_DONE);

  // An if chain rather than a case, so that an unknown phase in a four-state simulation takes the
  // done branch and settles there while the read side is in reset.
  always_comb begin
    if (wr_phase_q == PHASE_RUN) begin
      if (!wr_rst_n || wr_pending_q || wr_peer_flushing) begin
        wr_phase_d = PHASE_REQUEST;
      end else begin
        wr_phase_d = PHASE_RUN;
      end
    end else if (wr_phase_q == PHASE_REQUEST) begin
      if (wr_peer_flushing) begin
        wr_phase_d = PHASE_CLEAR;
      end else begin
        wr_phase_d = PHASE_REQUEST;
      end
    end else if (wr_phase_q == PHASE_CLEAR) begin
      if (wr_rst_n && wr_peer_cleared && (rd_gray_seen == '0) && rd_up_seen) begin
        wr_phase_d = PHASE_DONE;
      end else begin
        wr_phase_d = PHASE_CLEAR;
      end
    end else if ((rd_phase_seen != PHASE_CLEAR) && rd_up_seen) begin
      wr_phase_d = PHASE_RUN;
    end else begin
      wr_phase_d = PHASE_DONE;
    end
  end

  // A reset that starts in done owes another flush, because the read side may run again. While
  // both sides stay in reset the flush under way takes it over, and the debt is dropped.
  assign wr_pending_d = (wr_phase_q == PHASE_DONE) && (wr_pending_q || wr_reset_start) &&
      !wr_reset_shared;
  assign wr_flushing_d = (wr_phase_d != PHASE_RUN) || wr_pending_d || wr_peer_flushing || !wr_rst_n;
  assign wr_clear = (wr_phase_d == PHASE_CLEAR) || (wr_phase_d == PHASE_DONE);

  // Write pointer and storage
  assign wr_fire = wr_valid && wr_ready_q && wr_rst_n;
  assign wr_binary = binary_of(wr_gray_q);
  assign wr_gray_d = wr_clear ? '0 : gray_of(wr_binary + PTR_W'(wr_fire));
  assign wr_full_d = (wr_gray_d == (rd_gray_seen ^ FULL_FLIP));

  always_ff @(posedge wr_clk) begin
    wr_phase_q    <= wr_phase_d;
    wr_pending_q  <= wr_pending_d;
    wr_gray_q     <= wr_gray_d;
    wr_ready_q    <= !wr_full_d && !wr_flushing_d;
    wr_flushing_q <= wr_flushing_d;
  end

  always_ff @(posedge wr_clk) begin
    if (wr_fire) begin
      storage_q[wr_binary[ADDR_W-1:0]] <= wr_data;
    end
  end

  assign wr_ready    = wr_ready_q;
  assign wr_flushing = wr_flushing_q;

  // Read side handshake, the mirror of the write side
  always_ff @(posedge rd_clk) begin
    rd_up_early_q <= rd_rst_n;
    rd_up_q       <= rd_rst_n && rd_up_early_q;
    rd_age_q      <= rd_rst_n ? '0 : {rd_age_q[LONG_RESET-2:0], 1'b1};
  end

  assign rd_reset_start   = !rd_rst_n && !rd_age_q[0];
  assign rd_reset_shared  = !rd_rst_n && rd_age_q[LONG_RESET-1] && !wr_up_seen;

  assign rd_peer_flushing = (wr_phase_seen == PHASE_REQUEST) || (wr_phase_seen == PHASE_CLEAR);
  assign rd_peer_cleared  = (wr_phase_seen == PHASE_CLEAR) || (wr_phase_seen == PHASE_DONE);

  always_comb begin
    if (rd_phase_q == PHASE_RUN) begin
      if (!rd_rst_n || rd_pending_q || rd_peer_flushing) begin
        rd_phase_d = PHASE_REQUEST;
      end else begin
        rd_phase_d = PHASE_RUN;
      end
    end else if (rd_phase_q == PHASE_REQUEST) begin
      if (rd_peer_flushing) begin
        rd_phase_d = PHASE_CLEAR;
      end else begin
        rd_phase_d = PHASE_REQUEST;
      end
    end else if (rd_phase_q == PHASE_CLEAR) begin
      if (rd_rst_n && rd_peer_cleared && (wr_gray_seen == '0) && wr_up_seen) begin
        rd_phase_d = PHASE_DONE;
      end else begin
        rd_phase_d = PHASE_CLEAR;
      end
    end else if ((wr_phase_seen != PHASE_CLEAR) && wr_up_seen) begin
      rd_phase_d = PHASE_RUN;
    end else begin
      rd_phase_d = PHASE_DONE;
    end
  end

  assign rd_pending_d = (rd_phase_q == PHASE_DONE) && (rd_pending_q || rd_reset_start) &&
      !rd_reset_shared;
  assign rd_flushing_d = (rd_phase_d != PHASE_RUN) || rd_pending_d || rd_peer_flushing || !rd_rst_n;
  assign rd_clear = (rd_phase_d == PHASE_CLEAR) || (rd_phase_d == PHASE_DONE);

  // The core is told of a flush from the write side in the cycle after its last read. Only a read
  // side that was running with nothing owed counts one, so a flush that the read side resumed
  // into from a stale view of the write side counts none.
  assign rd_cut_d = (rd_phase_q == PHASE_RUN) && (rd_phase_d == PHASE_REQUEST) && rd_rst_n &&
      !rd_pending_q && !rd_flushing_q;

  // Read pointer and head entry
  assign rd_fire = rd_valid_q && rd_ready && rd_rst_n;
  assign rd_binary_next = binary_of(rd_gray_q) + PTR_W'(rd_fire);
  assign rd_gray_d = rd_clear ? '0 : gray_of(rd_binary_next);
  assign rd_valid_d = (rd_gray_d != wr_gray_seen) && !rd_flushing_d;

  always_ff @(posedge rd_clk) begin
    rd_phase_q    <= rd_phase_d;
    rd_pending_q  <= rd_pending_d;
    rd_gray_q     <= rd_gray_d;
    rd_valid_q    <= rd_valid_d;
    rd_flushing_q <= rd_flushing_d;
    rd_cut_q      <= rd_cut_d;
  end

  // The head is loaded only from an entry whose write pointer has crossed, so it is stable
  always_ff @(posedge rd_clk) begin
    if (rd_valid_d) begin
      rd_data_q <= storage_q[rd_binary_next[ADDR_W-1:0]];
    end
  end

  assign rd_valid    = rd_valid_q;
  assign rd_data     = rd_data_q;
  assign rd_flushing = rd_flushing_q;
  assign rd_cut      = rd_cut_q;

endmodule
