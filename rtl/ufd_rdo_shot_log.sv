// Shot log: records I, Q and state of one selected qubit from every matching state beat into
// three 256-word RAMs, up to 256 entries after each arm. The register block reads an entry
// over the shot interface. A log write has the RAMs first, and a read takes the next cycle
// without one, its data following one cycle later with done.
module ufd_rdo_shot_log
  import ufd_rdo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ufd_rdo_state_if.sink  states,
    ufd_rdo_shot_if.server shot
);

  localparam logic [SHOT_LEVEL_W-1:0] LOG_FULL = SHOT_LEVEL_W'(SHOT_DEPTH);

  logic                      enabled;
  qubit_t                    qubit;
  kind_e                     kind;
  logic   [SHOT_LEVEL_W-1:0] level;

  logic   [      LANE_W-1:0] lane;
  logic                      selected;
  logic                      log_write;
  logic                      read_issue;
  logic                      reading_q;
  logic                      read_state_q;

  logic                      ram_enable;
  logic   [ SHOT_ADDR_W-1:0] ram_addr;
  logic   [    SAMPLE_W-1:0] i_rdata;
  logic   [    SAMPLE_W-1:0] q_rdata;
  logic   [     STATE_W-1:0] state_rdata;

  // Selection
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled <= 1'b0;
      qubit   <= '0;
      kind    <= KIND_MEASURE;
    end else if (shot.arm) begin
      enabled <= 1'b1;
      qubit   <= shot.qubit;
      kind    <= shot.kind;
    end else if (shot.disarm) begin
      enabled <= 1'b0;
    end
  end

  assign lane = qubit[LANE_W-1:0];
  assign selected = states.valid
      && (states.kind == kind)
      && (states.group == qubit[QUBIT_W-1:LANE_W])
      && (COUNT_W'(lane) < states.count);
  // Gated by the reset register, so a result still in flight when the core reset begins is not
  // written at the entry after the last one counted
  assign log_write = rst_n && enabled && (level != LOG_FULL) && selected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level <= '0;
    end else if (shot.arm) begin
      level <= '0;
    end else if (log_write) begin
      level <= level + 1'b1;
    end
  end

  assign shot.enabled = enabled;
  assign shot.level   = level;

  // Reads wait for a cycle without a log write
  assign read_issue   = shot.request && !log_write && !reading_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
    end else begin
      reading_q <= read_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_state_q <= shot.read_state;
    end
  end

  assign shot.done  = reading_q;
  assign shot.rdata = read_state_q ? APB_DATA_W'(state_rdata) : {q_rdata, i_rdata};

  // Log RAMs
  assign ram_enable = log_write || read_issue;
  assign ram_addr   = log_write ? level[SHOT_ADDR_W-1:0] : shot.addr;

  ufd_sram_sp #(
      .DEPTH(SHOT_DEPTH),
      .WIDTH(SAMPLE_W)
  ) u_i_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (log_write),
      .addr (ram_addr),
      .wdata($unsigned(states.results[lane].i)),
      .wmask('1),
      .rdata(i_rdata)
  );

  ufd_sram_sp #(
      .DEPTH(SHOT_DEPTH),
      .WIDTH(SAMPLE_W)
  ) u_q_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (log_write),
      .addr (ram_addr),
      .wdata($unsigned(states.results[lane].q)),
      .wmask('1),
      .rdata(q_rdata)
  );

  ufd_sram_sp #(
      .DEPTH(SHOT_DEPTH),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (log_write),
      .addr (ram_addr),
      .wdata(states.states[lane]),
      .wmask('1),
      .rdata(state_rdata)
  );

endmodule
