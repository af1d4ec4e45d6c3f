// Pop, admission, table slot and beat order rules of the discriminator
module ufd_rdo_disc_checker
  import ufd_rdo_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       entry_valid,
    input logic                                       entry_ready,
    input entry_t                                     entry,
    input logic                                       cut,
    input logic                                       request,
    input kind_e                                      request_kind,
    input logic                                       request_first,
    input logic                                       grant,
    input logic                                       take,
    input logic                                       readout_event,
    input logic                                       stall_event,
    input logic    [       LANES-1:0]                 bank_access,
    input logic    [       LANES-1:0]                 bank_enable,
    input logic    [       LANES-1:0][CAL_ADDR_W-1:0] bank_row,
    input logic                                       table_request,
    input logic                                       table_done,
    input logic    [TABLE_WAIT_W-1:0]                 wait_count,
    input logic                                       state_valid,
    input logic                                       state_cut,
    input kind_e                                      state_kind,
    input group_t                                     state_group,
    input logic    [     COUNT_W-1:0]                 state_count,
    input logic                                       state_first,
    input logic                                       state_start,
    input logic                                       state_finish,
    input logic                                       state_damaged,
    input logic                                       state_stray,
    input state_e  [       LANES-1:0]                 state_states,
    input logic    [       LANES-1:0]                 state_feedback_en,
    input result_t [       LANES-1:0]                 state_results
);

  // Pop to state beat, in cycles
  localparam int unsigned LATENCY = 4;

  // The table access is issued at most TABLE_WAIT_LIMIT cycles after its request and answered
  // two cycles later
  localparam int unsigned ACCESS_LIMIT = TABLE_WAIT_LIMIT + 2;

  typedef struct packed {
    logic   valid;
    logic   cut;
    entry_t entry;
  } beat_t;

  logic                pop;
  logic  [  LANES-1:0] lookup;
  logic  [  LANES-1:0] empty_lanes_clear;
  logic  [  LANES-1:0] rows_looked_up;
  beat_t               beat_in;
  beat_t               beat_out;
  beat_t               beat_due;
  beat_t [LATENCY-1:0] beat_line;
  logic  [        7:0] access_age;

  assign pop = entry_valid && entry_ready;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lookup[lane] = pop && (COUNT_W'(lane) < entry.count);
      rows_looked_up[lane] = !lookup[lane] || bank_row[lane] == {entry.kind, entry.group};
      empty_lanes_clear[lane] = COUNT_W'(lane) < state_count ||
          (state_states[lane] == STATE_0 && !state_feedback_en[lane]);
    end
  end

  // Expected beats, delayed by the pipeline depth
  always_comb begin
    beat_in       = '0;
    beat_in.valid = pop || cut;
    beat_in.cut   = cut && !pop;
    if (pop) begin
      beat_in.entry = entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_line <= '0;
    end else begin
      beat_line[0] <= beat_in;
      for (int unsigned slot = 1; slot < LATENCY; slot++) begin
        beat_line[slot] <= beat_line[slot-1];
      end
    end
  end

  assign beat_due = beat_line[LATENCY-1];

  always_comb begin
    beat_out               = '0;
    beat_out.valid         = state_valid;
    beat_out.cut           = state_cut;
    beat_out.entry.results = state_results;
    beat_out.entry.group   = state_group;
    beat_out.entry.count   = state_count;
    beat_out.entry.kind    = state_kind;
    beat_out.entry.first   = state_first;
    beat_out.entry.start   = state_start;
    beat_out.entry.finish  = state_finish;
    beat_out.entry.damaged = state_damaged;
    beat_out.entry.stray   = state_stray;
  end

  // Cycles the current table request has waited
  always_ff @(posedge clk) begin
    if (!rst_n || !table_request || table_done) begin
      access_age <= '0;
    end else if (access_age != '1) begin
      access_age <= access_age + 1'b1;
    end
  end

  // Pop and admission
  a_no_pop_in_reset :
  assert property (@(posedge clk) !rst_n |-> !entry_ready && !request && !take);
  a_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && cut));
  a_start_needs_grant :
  assert property (@(posedge clk) disable iff (!rst_n) pop && entry.start |-> grant);
  a_take_with_start_pop :
  assert property (@(posedge clk) disable iff (!rst_n) take == (pop && entry.start));
  a_request_at_start_head :
  assert property (@(posedge clk) disable iff (!rst_n) request == (entry_valid && entry.start));
  a_request_fields :
  assert property (@(posedge clk) disable iff (!rst_n) request |->
                   request_kind == entry.kind && request_first == entry.first);
  a_readout_event :
  assert property (@(posedge clk) disable iff (!rst_n) readout_event == take);
  a_stall_event :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stall_event == (entry_valid && entry.start && !grant));

  // Banks
  a_access_off_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_access & lookup) == '0);
  a_access_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_access));
  a_access_requested :
  assert property (@(posedge clk) disable iff (!rst_n) bank_access != '0 |-> table_request);
  a_bank_users :
  assert property (@(posedge clk) disable iff (!rst_n) bank_enable == (lookup | bank_access));
  a_lookup_rows :
  assert property (@(posedge clk) disable iff (!rst_n) &rows_looked_up);

  // Table wait bound
  a_wait_counter :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_count) <= TABLE_WAIT_LIMIT);
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(access_age) <= ACCESS_LIMIT);
  a_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) table_done |-> table_request);

  // State beats in pop order at a fixed depth
  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) state_valid == beat_due.valid);
  a_beat_fields :
  assert property (@(posedge clk) disable iff (!rst_n) state_valid |-> beat_out == beat_due);
  a_cut_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_valid && state_cut |-> state_count == '0 && !state_start && !state_stray);
  a_empty_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) state_valid |-> &empty_lanes_clear);

endmodule

bind ufd_rdo_disc ufd_rdo_disc_checker u_disc_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .entry_valid      (entries.valid),
    .entry_ready      (entries.ready),
    .entry            (entries.entry),
    .cut              (cut),
    .request          (admit.request),
    .request_kind     (admit.kind),
    .request_first    (admit.first),
    .grant            (admit.grant),
    .take             (admit.take),
    .readout_event    (events.readout),
    .stall_event      (events.stall),
    .bank_access      (bank_access),
    .bank_enable      (bank_enable),
    .bank_row         (bank_row),
    .table_request    (table_bus.request),
    .table_done       (table_bus.done),
    .wait_count       (wait_count),
    .state_valid      (states.valid),
    .state_cut        (states.cut),
    .state_kind       (states.kind),
    .state_group      (states.group),
    .state_count      (states.count),
    .state_first      (states.first),
    .state_start      (states.start),
    .state_finish     (states.finish),
    .state_damaged    (states.damaged),
    .state_stray      (states.stray),
    .state_states     (states.states),
    .state_feedback_en(states.feedback_en),
    .state_results    (states.results)
);
