// Ukiah-UFD: streaming Union-Find decoder for one distance-11 rotated surface-code qubit.
// Ingest forms detection events into a ring of rounds, and the scheduler runs each window's
// X and Z decode in turn on one datapath (extract, grow, drain, peel, commit). Finished
// windows go to the output unit as per-round flip records and, at experiment end, the frames.
module ufd_top
  import ufd_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,

  input  logic [31:0] s_axis_tdata,
  input  logic        s_axis_tvalid,
  output logic        s_axis_tready,
  input  logic        s_axis_tlast,
  input  logic [1:0]  s_axis_tuser,

  output logic [31:0] m_axis_tdata,
  output logic        m_axis_tvalid,
  input  logic        m_axis_tready,
  output logic        m_axis_tlast,
  output logic        m_axis_tuser,

  input  logic        psel,
  input  logic        penable,
  input  logic        pwrite,
  input  logic [7:0]  paddr,
  input  logic [31:0] pwdata,
  input  logic [3:0]  pstrb,
  input  logic [2:0]  pprot,
  output logic [31:0] prdata,
  output logic        pready,
  output logic        pslverr,

  output logic        irq
);

  // Unit links
  ufd_round_if     round_bus ();
  ufd_layer_if     layer_bus ();
  ufd_store_ctl_if store_ctl ();
  ufd_ctrl_if      ctrl ();
  ufd_row_if       row_bus ();
  ufd_seed_if      seed_bus ();
  ufd_fusion_if    match_push ();
  ufd_fusion_if    scan_push ();
  ufd_fusion_if    fusion_pop ();
  ufd_find_if      find_bus ();
  ufd_attach_if    attach_bus ();
  ufd_union_if     union_bus ();
  ufd_toggle_if    toggle_bus ();
  ufd_handoff_if   handoff ();

  // Reset, registered once
  logic                reset_n_q;

  // Status and events for the register block
  cfg_t                cfg;
  logic                store_hold;
  logic                experiment_open;
  logic                framing_event;
  logic                sequence_event;
  logic                overflow_event;
  logic                round_event;
  logic                busy;
  logic [3:0]          windows_waiting;
  logic                window_event;
  logic [15:0]         window_latency;
  logic                capacity_event;

  // rst_n comes from a flop of the same clock domain. We register it once more so that every
  // output that must be low in reset is gated by a flop of ours and no input reaches an output
  // through logic alone. Reset therefore acts one cycle after rst_n.
  always_ff @(posedge clk) begin
    reset_n_q <= rst_n;
  end

  ufd_ingest u_ingest (
    .clk            (clk),
    .rst_n          (reset_n_q),
    .s_axis_tdata   (s_axis_tdata),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tlast   (s_axis_tlast),
    .s_axis_tuser   (s_axis_tuser),
    .round_out      (round_bus.source),
    .experiment_open(experiment_open),
    .framing_event  (framing_event),
    .sequence_event (sequence_event),
    .overflow_event (overflow_event),
    .round_event    (round_event)
  );

  ufd_window_store u_window_store (
    .clk     (clk),
    .rst_n   (reset_n_q),
    .hold    (store_hold),
    .round_in(round_bus.sink),
    .layer_rd(layer_bus.server),
    .ctl     (store_ctl.store)
  );

  ufd_scheduler u_scheduler (
    .clk            (clk),
    .rst_n          (reset_n_q),
    .cfg            (cfg),
    .round_mon      (round_bus.monitor),
    .store_ctl      (store_ctl.controller),
    .ctrl           (ctrl.scheduler),
    .handoff        (handoff.scheduler),
    .store_hold     (store_hold),
    .busy           (busy),
    .windows_waiting(windows_waiting),
    .window_event   (window_event),
    .window_latency (window_latency),
    .capacity_event (capacity_event)
  );

  ufd_defect_extractor u_defect_extractor (
    .clk       (clk),
    .rst_n     (reset_n_q),
    .ctrl      (ctrl.extractor),
    .layer_rd  (layer_bus.requester),
    .row_out   (row_bus.source),
    .seed_out  (seed_bus.source),
    .match_out (match_push.source)
  );

  ufd_growth u_growth (
    .clk       (clk),
    .rst_n     (reset_n_q),
    .ctrl      (ctrl.growth),
    .row_in    (row_bus.sink),
    .find      (find_bus.requester),
    .attach    (attach_bus.source),
    .fusion_out(scan_push.source)
  );

  ufd_fusion_queue u_fusion_queue (
    .clk      (clk),
    .rst_n    (reset_n_q),
    .ctrl     (ctrl.queue),
    .match_in (match_push.sink),
    .scan_in  (scan_push.sink),
    .pop      (fusion_pop.source)
  );

  ufd_forest u_forest (
    .clk      (clk),
    .rst_n    (reset_n_q),
    .ctrl     (ctrl.forest),
    .seed_in  (seed_bus.forest),
    .attach_in(attach_bus.forest),
    .find     (find_bus.server),
    .fusion_in(fusion_pop.sink),
    .union_out(union_bus.source)
  );

  ufd_peel u_peel (
    .clk       (clk),
    .rst_n     (reset_n_q),
    .ctrl      (ctrl.peel),
    .seed_in   (seed_bus.peel),
    .attach_in (attach_bus.peel),
    .union_in  (union_bus.sink),
    .toggle_out(toggle_bus.source)
  );

  ufd_commit u_commit (
    .clk      (clk),
    .rst_n    (reset_n_q),
    .ctrl     (ctrl.commit),
    .toggle_in(toggle_bus.sink),
    .handoff  (handoff.commit)
  );

  ufd_frame_out u_frame_out (
    .clk          (clk),
    .rst_n        (reset_n_q),
    .handoff      (handoff.output_unit),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser)
  );

  ufd_regs u_regs (
    .clk            (clk),
    .rst_n          (reset_n_q),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .pprot          (pprot),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .irq            (irq),
    .cfg            (cfg),
    .busy           (busy),
    .experiment_open(experiment_open),
    .backlog        (store_ctl.backlog),
    .windows_waiting(windows_waiting),
    .round_event    (round_event),
    .window_event   (window_event),
    .window_latency (window_latency),
    .overflow_event (overflow_event),
    .framing_event  (framing_event),
    .sequence_event (sequence_event),
    .capacity_event (capacity_event)
  );

endmodule
