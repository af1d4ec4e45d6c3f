// The discriminator pops one crossing FIFO entry a cycle, reads the calibration row of each
// result from its lane's bank and gives the states to the state port four cycles after the pop.
// A start entry waits at the head until the round assembler grants admission. Table accesses
// from the register block use a cycle in which their bank has no lookup, and after
// TABLE_WAIT_LIMIT cycles of waiting we hold one pop to make room.
module ufd_rdo_disc
  import ufd_rdo_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
          ufd_rdo_entry_if.sink      entries,
    input logic                      cut,
          ufd_rdo_admit_if.requester admit,
          ufd_rdo_table_if.server    table_bus,
          ufd_rdo_state_if.source    states,
          ufd_rdo_event_if.disc      events
);

  localparam int unsigned WORD_BITS = CAL_W / CAL_WORDS;

  typedef logic [CAL_ADDR_W-1:0] row_t;

  // Head of the FIFO
  entry_t                               head;
  logic                                 head_start;
  logic                                 pop;
  row_t                                 head_row;
  logic   [       LANES-1:0]            lookup;

  // Table access
  logic                                 access_waiting;
  logic                                 access_issue;
  logic                                 access_force;
  logic   [      LANE_W-1:0]            access_bank;
  row_t                                 access_row;
  logic   [       CAL_W-1:0]            access_wdata;
  logic   [       CAL_W-1:0]            access_wmask;
  logic   [TABLE_WAIT_W-1:0]            wait_count;
  logic                                 access_issued_q;
  logic                                 access_read_q;
  logic   [      LANE_W-1:0]            access_bank_q;
  logic   [  CAL_WORD_W-1:0]            access_word_q;
  logic                                 access_done_q;
  logic   [       CAL_W-1:0]            access_row_read;
  logic   [  APB_DATA_W-1:0]            access_word_read;
  logic   [  APB_DATA_W-1:0]            access_rdata_q;

  // Banks
  logic   [       LANES-1:0]            bank_access;
  logic   [       LANES-1:0]            bank_enable;
  logic   [       LANES-1:0]            bank_write;
  row_t   [       LANES-1:0]            bank_row;
  logic   [       LANES-1:0][CAL_W-1:0] bank_rdata;

  // Pipeline, one slot per stage
  logic                                 stage1_valid;
  logic                                 stage1_cut;
  entry_t                               stage1_entry;
  logic   [       LANES-1:0]            stage1_lookup;
  logic                                 stage2_valid;
  logic                                 stage2_cut;
  entry_t                               stage2_entry;
  logic                                 stage3_valid;
  logic                                 stage3_cut;
  entry_t                               stage3_entry;

  // Pop and admission
  // A cut takes the pipeline slot of its cycle and leaves as a beat of its own. The FIFO
  // delivers nothing then anyway, and holding ready low keeps the order even if it did.
  assign head           = entries.entry;
  assign head_start     = entries.valid && head.start;
  assign head_row       = {head.kind, head.group};

  assign entries.ready  = rst_n && !cut && !access_force && (!head.start || admit.grant);
  assign pop            = entries.valid && entries.ready;

  assign admit.request  = rst_n && head_start;
  assign admit.kind     = head.kind;
  assign admit.first    = head.first;
  assign admit.take     = pop && head.start;

  assign events.readout = admit.take;
  assign events.stall   = rst_n && head_start && !admit.grant;

  // Lanes at or above the count have no result and no lookup
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lookup[lane] = pop && (COUNT_W'(lane) < head.count);
    end
  end

  // Table access slot
  assign access_bank    = table_bus.qubit[LANE_W-1:0];
  assign access_row     = {table_bus.kind, table_bus.qubit[QUBIT_W-1:LANE_W]};
  assign access_waiting = rst_n && table_bus.request && !access_issued_q && !access_done_q;
  assign access_force   = access_waiting && (wait_count == TABLE_WAIT_W'(TABLE_WAIT_LIMIT));
  assign access_issue   = access_waiting && !lookup[access_bank];

  // A write touches only its own word's writable bits, so the row needs no read first
  always_comb begin
    for (int unsigned word = 0; word < CAL_WORDS; word++) begin
      access_wdata[WORD_BITS*word+:WORD_BITS] = table_bus.wdata;
      access_wmask[WORD_BITS*word+:WORD_BITS] = '0;
      if (table_bus.word == CAL_WORD_W'(word)) begin
        access_wmask[WORD_BITS*word+:WORD_BITS] = table_bus.wmask & CAL_WORD_MASK[word];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !access_waiting || access_issue) begin
      wait_count <= '0;
    end else begin
      wait_count <= wait_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_issued_q <= 1'b0;
      access_done_q   <= 1'b0;
    end else begin
      access_issued_q <= access_issue;
      access_done_q   <= access_issued_q;
    end
  end

  always_ff @(posedge clk) begin
    if (access_issue) begin
      access_read_q <= !table_bus.write;
      access_bank_q <= access_bank;
      access_word_q <= table_bus.word;
    end
  end

  always_comb begin
    access_row_read  = bank_rdata[access_bank_q];
    access_word_read = '0;
    for (int unsigned word = 0; word < CAL_WORDS; word++) begin
      if (access_word_q == CAL_WORD_W'(word)) begin
        access_word_read = access_row_read[WORD_BITS*word+:WORD_BITS] & CAL_WORD_MASK[word];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (access_issued_q && access_read_q) begin
      access_rdata_q <= access_word_read;
    end
  end

  assign table_bus.done  = access_done_q;
  assign table_bus.rdata = access_rdata_q;

  // Banks, one per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_bank
    assign bank_access[lane] = access_issue && (access_bank == LANE_W'(unsigned'(lane)));
    assign bank_enable[lane] = lookup[lane] || bank_access[lane];
    assign bank_write[lane]  = bank_access[lane] && table_bus.write;
    assign bank_row[lane]    = lookup[lane] ? head_row : access_row;

    ufd_sram_sp #(
        .DEPTH(CAL_DEPTH),
        .WIDTH(CAL_W)
    ) u_bank (
        .clk  (clk),
        .en   (bank_enable[lane]),
        .we   (bank_write[lane]),
        .addr (bank_row[lane]),
        .wdata(access_wdata),
        .wmask(access_wmask),
        .rdata(bank_rdata[lane])
    );
  end

  // Meta and results beside the lanes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
      stage3_valid <= 1'b0;
      states.valid <= 1'b0;
    end else begin
      stage1_valid <= pop || cut;
      stage2_valid <= stage1_valid;
      stage3_valid <= stage2_valid;
      states.valid <= stage3_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1_cut    <= cut;
    stage1_entry  <= pop ? head : '0;
    stage1_lookup <= lookup;
    stage2_cut    <= stage1_cut;
    stage2_entry  <= stage1_entry;
    stage3_cut    <= stage2_cut;
    stage3_entry  <= stage2_entry;
  end

  always_ff @(posedge clk) begin
    states.cut     <= stage3_cut;
    states.kind    <= stage3_entry.kind;
    states.group   <= stage3_entry.group;
    states.count   <= stage3_entry.count;
    states.first   <= stage3_entry.first;
    states.start   <= stage3_entry.start;
    states.finish  <= stage3_entry.finish;
    states.damaged <= stage3_entry.damaged;
    states.stray   <= stage3_entry.stray;
    states.results <= stage3_entry.results;
  end

  // Lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ufd_rdo_disc_lane u_lane (
        .clk        (clk),
        .load       (stage1_lookup[lane]),
        .cal_row    (bank_rdata[lane]),
        .result     (stage1_entry.results[lane]),
        .state      (states.states[lane]),
        .feedback_en(states.feedback_en[lane])
    );
  end

  // Results per state in the beat on the port
  always_comb begin
    events.results = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned state = 0; state < STATES; state++) begin
        if (states.valid && COUNT_W'(lane) < states.count && states.states[lane] == state_e'(state))
        begin
          events.results[state] = events.results[state] + 1'b1;
        end
      end
    end
  end

endmodule
