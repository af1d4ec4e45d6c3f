// Flat-port shell around the discriminator, for linting the unit on its own
module lint_top
  import ufd_rdo_pkg::*;
#(
    // The event interface also carries the other units' events, which pass through the shell
    // so that every member is driven and read
    localparam int unsigned OTHER_EVENTS_W = COUNT_W + 11 + unsigned'($bits(
        logical_t
    )) + PAIR_LEVEL_W
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      entry_valid,
    output logic                                      entry_ready,
    input  entry_t                                    entry,
    input  logic                                      cut,
    output logic                                      admit_request,
    output kind_e                                     admit_kind,
    output logic                                      admit_first,
    input  logic                                      admit_grant,
    output logic                                      admit_take,
    input  logic                                      table_request,
    input  logic                                      table_write,
    input  kind_e                                     table_kind,
    input  qubit_t                                    table_qubit,
    input  logic    [    CAL_WORD_W-1:0]              table_word,
    input  logic    [    APB_DATA_W-1:0]              table_wdata,
    input  logic    [    APB_DATA_W-1:0]              table_wmask,
    output logic                                      table_done,
    output logic    [    APB_DATA_W-1:0]              table_rdata,
    output logic                                      state_valid,
    output kind_e                                     state_kind,
    output group_t                                    state_group,
    output logic    [       COUNT_W-1:0]              state_count,
    output logic                                      state_first,
    output logic                                      state_start,
    output logic                                      state_finish,
    output logic                                      state_damaged,
    output logic                                      state_stray,
    output logic                                      state_cut,
    output state_e  [         LANES-1:0]              state_states,
    output logic    [         LANES-1:0]              state_feedback_en,
    output result_t [         LANES-1:0]              state_results,
    output logic                                      readout_event,
    output logic                                      stall_event,
    output logic    [        STATES-1:0][COUNT_W-1:0] results_event,
    input  logic    [OTHER_EVENTS_W-1:0]              other_events_in,
    output logic    [OTHER_EVENTS_W-1:0]              other_events_out
);

  ufd_rdo_entry_if entries ();
  ufd_rdo_admit_if admit ();
  ufd_rdo_table_if table_bus ();
  ufd_rdo_state_if state_bus ();
  ufd_rdo_event_if events ();

  assign entries.valid = entry_valid;
  assign entries.entry = entry;
  assign entry_ready = entries.ready;

  assign admit_request = admit.request;
  assign admit_kind = admit.kind;
  assign admit_first = admit.first;
  assign admit.grant = admit_grant;
  assign admit_take = admit.take;

  assign table_bus.request = table_request;
  assign table_bus.write = table_write;
  assign table_bus.kind = table_kind;
  assign table_bus.qubit = table_qubit;
  assign table_bus.word = table_word;
  assign table_bus.wdata = table_wdata;
  assign table_bus.wmask = table_wmask;
  assign table_done = table_bus.done;
  assign table_rdata = table_bus.rdata;

  assign state_valid = state_bus.valid;
  assign state_kind = state_bus.kind;
  assign state_group = state_bus.group;
  assign state_count = state_bus.count;
  assign state_first = state_bus.first;
  assign state_start = state_bus.start;
  assign state_finish = state_bus.finish;
  assign state_damaged = state_bus.damaged;
  assign state_stray = state_bus.stray;
  assign state_cut = state_bus.cut;
  assign state_states = state_bus.states;
  assign state_feedback_en = state_bus.feedback_en;
  assign state_results = state_bus.results;

  assign readout_event = events.readout;
  assign stall_event = events.stall;
  assign results_event = events.results;

  assign {
    events.codewords,
    events.framing,
    events.sequence_error,
    events.experiment_open,
    events.experiment_basis,
    events.experiment_mode,
    events.receiving,
    events.rounds_buffered,
    events.pairing,
    events.decoder_error,
    events.logical_valid,
    events.logical,
    events.pairs_owed
  } = other_events_in;

  assign other_events_out = {
    events.codewords,
    events.framing,
    events.sequence_error,
    events.experiment_open,
    events.experiment_basis,
    events.experiment_mode,
    events.receiving,
    events.rounds_buffered,
    events.pairing,
    events.decoder_error,
    events.logical_valid,
    events.logical,
    events.pairs_owed
  };

  ufd_rdo_disc u_disc (
      .clk      (clk),
      .rst_n    (rst_n),
      .entries  (entries.sink),
      .cut      (cut),
      .admit    (admit.requester),
      .table_bus(table_bus.server),
      .states   (state_bus.source),
      .events   (events.disc)
  );

endmodule
