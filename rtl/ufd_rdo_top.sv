// Ukiah-UFD readout block: discriminator and feedback sequencer for one distance-11 qubit.
// The receiver packs readout results from the front end into entries of four, which cross to
// the core clock through the FIFO. There the discriminator gives each result its state, the
// feedback unit sends codewords, the round assembler builds the decoder's input rounds, and the
// logical unit pairs the decoder's records with each experiment's data readout.
module ufd_rdo_top
  import ufd_rdo_pkg::*;
(
    input logic fe_clk,
    input logic fe_rst_n,

    input  logic [RX_DATA_W-1:0] result_axis_tdata,
    input  logic                 result_axis_tvalid,
    output logic                 result_axis_tready,
    input  logic                 result_axis_tlast,
    input  logic [RX_USER_W-1:0] result_axis_tuser,

    input logic clk,
    input logic rst_n,

    output logic [      AXIS_W-1:0] round_axis_tdata,
    output logic                    round_axis_tvalid,
    input  logic                    round_axis_tready,
    output logic                    round_axis_tlast,
    output logic [ROUND_USER_W-1:0] round_axis_tuser,

    input  logic [AXIS_W-1:0] decoder_axis_tdata,
    input  logic              decoder_axis_tvalid,
    output logic              decoder_axis_tready,
    input  logic              decoder_axis_tlast,
    input  logic              decoder_axis_tuser,

    output logic                          feedback_valid,
    output kind_e                         feedback_kind,
    output group_t                        feedback_group,
    output logic   [LANES*CODEWORD_W-1:0] feedback_codewords,
    output logic   [           LANES-1:0] feedback_mask,

    output logic                      logical_valid,
    output logic                      logical_outcome,
    output logic                      logical_raw,
    output basis_e                    logical_basis,
    output logic                      logical_ok,
    output logic   [EXPERIMENT_W-1:0] logical_experiment,

    output logic dec_rst_n,

    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    output logic irq
);

  // Unit links
  ufd_rdo_entry_if rx_entries ();
  ufd_rdo_entry_if core_entries ();
  ufd_rdo_state_if state_bus ();
  ufd_rdo_admit_if admit ();
  ufd_rdo_pair_if pairs ();
  ufd_rdo_table_if table_bus ();
  ufd_rdo_shot_if shot_bus ();
  ufd_rdo_event_if events ();

  // Resets, registered once in their own domain
  logic                  fe_reset_n_q;
  logic                  reset_n_q;

  // Unit outputs that the reset registers gate
  logic                  rx_tready;
  logic                  round_tvalid;
  logic                  decoder_tready;
  logic                  unit_feedback_valid;
  logic                  unit_logical_valid;
  logic [APB_DATA_W-1:0] unit_prdata;
  logic                  unit_pready;
  logic                  unit_pslverr;
  logic                  unit_irq;

  logic                  fe_flushing;
  logic                  core_flushing;
  logic                  core_cut;
  cfg_t                  cfg;

  // Each reset comes from a flop of its own clock domain. We register it once more so that no
  // input reaches an output through logic alone, and dec_rst_n is this register itself.
  always_ff @(posedge fe_clk) begin
    fe_reset_n_q <= fe_rst_n;
  end

  always_ff @(posedge clk) begin
    reset_n_q <= rst_n;
  end

  assign dec_rst_n = reset_n_q;

  // The units reset one edge after their reset register falls. Gating their handshakes with the
  // register itself quiets every port from the edge that first samples the reset low, so no
  // transfer completes into logic that is about to be reset. Both terms are flops.
  assign result_axis_tready = rx_tready && fe_reset_n_q;
  assign round_axis_tvalid = round_tvalid && reset_n_q;
  assign decoder_axis_tready = decoder_tready && reset_n_q;
  assign feedback_valid = unit_feedback_valid && reset_n_q;
  assign logical_valid = unit_logical_valid && reset_n_q;
  assign prdata = reset_n_q ? unit_prdata : '0;
  assign pready = unit_pready && reset_n_q;
  assign pslverr = unit_pslverr && reset_n_q;
  assign irq = unit_irq && reset_n_q;

  // Front end
  ufd_rdo_rx u_rx (
      .clk          (fe_clk),
      .rst_n        (fe_reset_n_q),
      .s_axis_tdata (result_axis_tdata),
      .s_axis_tvalid(result_axis_tvalid),
      .s_axis_tready(rx_tready),
      .s_axis_tlast (result_axis_tlast),
      .s_axis_tuser (result_axis_tuser),
      .flushing     (fe_flushing),
      .entries      (rx_entries.source)
  );

  // Crossing
  ufd_rdo_cdc_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(CDC_DEPTH)
  ) u_cdc_fifo (
      .wr_clk     (fe_clk),
      .wr_rst_n   (fe_reset_n_q),
      .wr_valid   (rx_entries.valid),
      .wr_ready   (rx_entries.ready),
      .wr_data    (rx_entries.entry),
      .wr_flushing(fe_flushing),
      .rd_clk     (clk),
      .rd_rst_n   (reset_n_q),
      .rd_valid   (core_entries.valid),
      .rd_ready   (core_entries.ready),
      .rd_data    (core_entries.entry),
      .rd_flushing(core_flushing),
      .rd_cut     (core_cut)
  );

  // Core
  ufd_rdo_disc u_disc (
      .clk      (clk),
      .rst_n    (reset_n_q),
      .entries  (core_entries.sink),
      .cut      (core_cut),
      .admit    (admit.requester),
      .table_bus(table_bus.server),
      .states   (state_bus.source),
      .events   (events.disc)
  );

  ufd_rdo_feedback u_feedback (
      .clk               (clk),
      .rst_n             (reset_n_q),
      .cfg               (cfg),
      .states            (state_bus.sink),
      .events            (events.feedback),
      .feedback_valid    (unit_feedback_valid),
      .feedback_kind     (feedback_kind),
      .feedback_group    (feedback_group),
      .feedback_codewords(feedback_codewords),
      .feedback_mask     (feedback_mask)
  );

  ufd_rdo_round u_round (
      .clk          (clk),
      .rst_n        (reset_n_q),
      .cfg          (cfg),
      .states       (state_bus.sink),
      .admit        (admit.granter),
      .pairs        (pairs.source),
      .events       (events.round),
      .m_axis_tdata (round_axis_tdata),
      .m_axis_tvalid(round_tvalid),
      .m_axis_tready(round_axis_tready),
      .m_axis_tlast (round_axis_tlast),
      .m_axis_tuser (round_axis_tuser)
  );

  ufd_rdo_logical u_logical (
      .clk               (clk),
      .rst_n             (reset_n_q),
      .decoder_enable    (cfg.decoder_enable),
      .pairs             (pairs.sink),
      .events            (events.logical_unit),
      .s_axis_tdata      (decoder_axis_tdata),
      .s_axis_tvalid     (decoder_axis_tvalid),
      .s_axis_tready     (decoder_tready),
      .s_axis_tlast      (decoder_axis_tlast),
      .s_axis_tuser      (decoder_axis_tuser),
      .logical_valid     (unit_logical_valid),
      .logical_outcome   (logical_outcome),
      .logical_raw       (logical_raw),
      .logical_basis     (logical_basis),
      .logical_ok        (logical_ok),
      .logical_experiment(logical_experiment)
  );

  ufd_rdo_shot_log u_shot_log (
      .clk   (clk),
      .rst_n (reset_n_q),
      .states(state_bus.sink),
      .shot  (shot_bus.server)
  );

  ufd_rdo_regs u_regs (
      .clk      (clk),
      .rst_n    (reset_n_q),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (unit_prdata),
      .pready   (unit_pready),
      .pslverr  (unit_pslverr),
      .irq      (unit_irq),
      .cfg      (cfg),
      .flushing (core_flushing),
      .table_bus(table_bus.requester),
      .shot     (shot_bus.requester),
      .events   (events.regs)
  );

endmodule
