// We watch the rounds going into the window store and queue a window descriptor whenever a
// round completes a normal window or ends an experiment. The head of the queue is decoded on
// the shared datapath, basis X and then basis Z, by pulsing the phase controls and waiting for
// each unit to report back. A finished window is handed to the output unit, its committed
// rounds are released in the store and it leaves the queue.
module ufd_scheduler
  import ufd_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  cfg_t                              cfg,
           ufd_round_if.monitor               round_mon,
           ufd_store_ctl_if.controller        store_ctl,
           ufd_ctrl_if.scheduler              ctrl,
           ufd_handoff_if.scheduler           handoff,
    output logic                              store_hold,
    output logic                              busy,
    output logic                       [ 3:0] windows_waiting,
    output logic                              window_event,
    output logic                       [15:0] window_latency,
    output logic                              capacity_event
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_PTR_W = 3;
  localparam int unsigned QUEUE_COUNT_W = 4;
  localparam int unsigned STAMP_W = 20;
  localparam int unsigned LATENCY_W = 16;
  localparam logic [LAYER_COUNT_W-1:0] FULL_WINDOW = LAYER_COUNT_W'(WINDOW_LAYERS);
  localparam logic [LAYER_COUNT_W-1:0] COMMIT_ROUNDS = LAYER_COUNT_W'(COMMIT_LAYERS);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(STEP_LIMIT);

  typedef struct packed {
    slot_t                    base_slot;
    logic [LAYER_COUNT_W-1:0] layers;
    logic                     last;
    logic                     first;
    round_t                   first_round;
    exp_flags_t               flags;
    logic [STAMP_W-1:0]       stamp;
  } window_t;

  typedef enum logic [4:0] {
    S_IDLE,
    S_WAIT_TRAILER,
    S_EXPERIMENT_START,
    S_LOAD,
    S_BASIS_START,
    S_BASIS_GAP,
    S_EXTRACT_START,
    S_EXTRACT_WAIT,
    S_DRAIN_START,
    S_DRAIN_WAIT,
    S_DRAIN_GAP,
    S_CHECK,
    S_SCAN_START,
    S_SCAN_WAIT,
    S_PEEL_WAIT,
    S_FINISH,
    S_ABORT,
    S_NEXT_BASIS,
    S_SETTLE,
    S_HANDOFF
  } state_e;

  state_e                         state;
  state_e                         state_next;

  // Window tracking
  logic                           round_stored;
  logic                           window_opens;
  logic       [LAYER_COUNT_W-1:0] track_fill;
  slot_t                          track_base_slot;
  round_t                         track_first_round;
  logic                           track_first;
  logic       [LAYER_COUNT_W-1:0] fill_now;
  slot_t                          base_now;
  round_t                         first_round_now;
  logic                           first_now;
  logic                           push_last;
  logic                           push_normal;
  logic                           push;
  window_t                        new_window;

  // Window queue
  window_t                        queue_entry       [QUEUE_DEPTH];
  logic       [  QUEUE_PTR_W-1:0] head_ptr;
  logic       [  QUEUE_PTR_W-1:0] tail_ptr;
  logic       [QUEUE_COUNT_W-1:0] queue_count;
  window_t                        head;
  logic                           pop;

  // Decode bookkeeping
  basis_ctx_t                     ctx;
  logic       [       STEP_W-1:0] steps;
  logic                           aborted_x;
  logic                           aborted_z;
  logic                           overflow;
  logic       [      STAMP_W-1:0] cycle_count;
  logic       [      STAMP_W-1:0] age;
  logic       [    LATENCY_W-1:0] latency_now;
  logic       [LAYER_COUNT_W-1:0] commit_rounds;

  // The store's tail is only compared with the head window, in the bound checker
  logic                           unused_tail_slot;
  assign unused_tail_slot = ^store_ctl.tail_slot;

  assign round_stored = round_mon.valid && round_mon.ready;

  // A stray round outside an experiment opens a window of its own, so its slot is still freed
  assign window_opens = round_mon.first || (track_fill == '0);

  always_comb begin
    if (window_opens) begin
      fill_now        = LAYER_COUNT_W'(1);
      base_now        = round_mon.slot;
      first_round_now = round_mon.round;
      first_now       = 1'b1;
    end else begin
      fill_now        = track_fill + 1'b1;
      base_now        = track_base_slot;
      first_round_now = track_first_round;
      first_now       = track_first;
    end
  end

  assign push_last = round_stored && round_mon.last;
  assign push_normal = round_stored && !round_mon.last && (fill_now == FULL_WINDOW);
  assign push = push_last || push_normal;

  always_comb begin
    new_window.base_slot   = base_now;
    new_window.layers      = push_last ? fill_now : FULL_WINDOW;
    new_window.last        = round_mon.last;
    new_window.first       = first_now;
    new_window.first_round = first_round_now;
    new_window.flags       = round_mon.flags;
    new_window.stamp       = cycle_count;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_fill        <= '0;
      track_base_slot   <= '0;
      track_first_round <= '0;
      track_first       <= 1'b0;
    end else if (round_stored) begin
      if (round_mon.last) begin
        track_fill <= '0;
      end else if (push_normal) begin
        track_fill        <= COMMIT_ROUNDS;
        track_base_slot   <= base_now + slot_t'(COMMIT_LAYERS);
        track_first_round <= first_round_now + round_t'(COMMIT_LAYERS);
        track_first       <= 1'b0;
      end else begin
        track_fill        <= fill_now;
        track_base_slot   <= base_now;
        track_first_round <= first_round_now;
        track_first       <= first_now;
      end
    end
  end

  // Window queue
  assign head = queue_entry[head_ptr];
  assign pop  = handoff.valid && handoff.ready;

  always_ff @(posedge clk) begin
    if (push) begin
      queue_entry[tail_ptr] <= new_window;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ptr    <= '0;
      tail_ptr    <= '0;
      queue_count <= '0;
    end else begin
      if (push) begin
        tail_ptr <= tail_ptr + 1'b1;
      end
      if (pop) begin
        head_ptr <= head_ptr + 1'b1;
      end
      queue_count <= queue_count + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop);
    end
  end

  assign store_hold = (queue_count == QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign windows_waiting = queue_count;
  assign busy = (queue_count != '0);

  // Decode sequence
  assign overflow = ctrl.queue_overflow || ctrl.walk_overflow;

  always_comb begin
    state_next = state;
    case (state)
      S_IDLE: begin
        if (queue_count != '0) begin
          state_next = head.first ? S_WAIT_TRAILER : S_LOAD;
        end
      end
      S_WAIT_TRAILER: begin
        if (!handoff.trailer_busy) begin
          state_next = S_EXPERIMENT_START;
        end
      end
      S_EXPERIMENT_START: state_next = S_LOAD;
      S_LOAD: state_next = S_BASIS_START;
      S_BASIS_START: state_next = S_BASIS_GAP;
      S_BASIS_GAP: state_next = overflow ? S_ABORT : S_EXTRACT_START;
      S_EXTRACT_START: state_next = overflow ? S_ABORT : S_EXTRACT_WAIT;
      S_EXTRACT_WAIT: begin
        if (overflow) begin
          state_next = S_ABORT;
        end else if (ctrl.extract_done) begin
          state_next = S_DRAIN_START;
        end
      end
      S_DRAIN_START: state_next = overflow ? S_ABORT : S_DRAIN_WAIT;
      S_DRAIN_WAIT: begin
        if (overflow) begin
          state_next = S_ABORT;
        end else if (ctrl.drain_done) begin
          state_next = S_DRAIN_GAP;
        end
      end
      S_DRAIN_GAP: state_next = overflow ? S_ABORT : S_CHECK;
      S_CHECK: begin
        if (overflow) begin
          state_next = S_ABORT;
        end else if (ctrl.active_clusters == '0) begin
          state_next = S_PEEL_WAIT;
        end else if (steps == LAST_STEP) begin
          state_next = S_ABORT;
        end else begin
          state_next = S_SCAN_START;
        end
      end
      S_SCAN_START: state_next = overflow ? S_ABORT : S_SCAN_WAIT;
      S_SCAN_WAIT: begin
        if (overflow) begin
          state_next = S_ABORT;
        end else if (ctrl.scan_done) begin
          state_next = S_DRAIN_START;
        end
      end
      S_PEEL_WAIT: begin
        if (overflow) begin
          state_next = S_ABORT;
        end else if (ctrl.peel_idle) begin
          state_next = S_FINISH;
        end
      end
      S_FINISH, S_ABORT: state_next = S_NEXT_BASIS;
      S_NEXT_BASIS: state_next = (ctx.basis == BASIS_X) ? S_BASIS_START : S_SETTLE;
      S_SETTLE: state_next = S_HANDOFF;
      S_HANDOFF: begin
        if (handoff.ready) begin
          state_next = S_IDLE;
        end
      end
      default: state_next = S_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
    end else begin
      state <= state_next;
    end
  end

  // Context, step count and abort marks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx       <= '0;
      steps     <= '0;
      aborted_x <= 1'b0;
      aborted_z <= 1'b0;
    end else begin
      if (state == S_LOAD) begin
        ctx.basis       <= BASIS_X;
        ctx.base_slot   <= head.base_slot;
        ctx.layers      <= head.layers;
        ctx.open_top    <= !head.last;
        ctx.apply_carry <= !head.first;
        ctx.cfg         <= cfg;
        aborted_x       <= 1'b0;
        aborted_z       <= 1'b0;
      end

      if (state == S_BASIS_START) begin
        steps <= '0;
      end else if (state == S_SCAN_START) begin
        steps <= steps + 1'b1;
      end

      if (state == S_ABORT && ctx.basis == BASIS_X) begin
        aborted_x <= 1'b1;
      end
      if (state == S_ABORT && ctx.basis == BASIS_Z) begin
        aborted_z <= 1'b1;
      end

      if (state == S_NEXT_BASIS) begin
        ctx.basis <= BASIS_Z;
      end
    end
  end

  // Phase pulses
  assign ctrl.ctx = ctx;
  assign ctrl.experiment_start = (state == S_EXPERIMENT_START);
  assign ctrl.basis_start = (state == S_BASIS_START);
  assign ctrl.extract_start = (state == S_EXTRACT_START);
  assign ctrl.drain_start = (state == S_DRAIN_START);
  assign ctrl.scan_start = (state == S_SCAN_START);
  assign ctrl.basis_finish = (state == S_FINISH);
  assign ctrl.basis_abort = (state == S_ABORT);
  assign capacity_event = (state == S_ABORT);

  // Hand-off
  assign commit_rounds = head.last ? head.layers : COMMIT_ROUNDS;

  assign handoff.valid = (state == S_HANDOFF);
  assign handoff.first_round = head.first_round;
  assign handoff.rounds = commit_rounds;
  assign handoff.last = head.last;
  assign handoff.abort_x = aborted_x;
  assign handoff.abort_z = aborted_z;
  assign handoff.flags = head.flags;

  // Latency stamps wrap at 2^20 cycles, so a window held longer than that reports a wrapped age
  assign age = cycle_count - head.stamp;
  assign latency_now = (age[STAMP_W-1:LATENCY_W] != '0) ? '1 : age[LATENCY_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count          <= '0;
      window_event         <= 1'b0;
      window_latency       <= '0;
      store_ctl.free_valid <= 1'b0;
      store_ctl.free_count <= '0;
    end else begin
      cycle_count          <= cycle_count + 1'b1;
      window_event         <= pop;
      store_ctl.free_valid <= pop;
      if (pop) begin
        window_latency       <= latency_now;
        store_ctl.free_count <= commit_rounds;
      end
    end
  end

endmodule
