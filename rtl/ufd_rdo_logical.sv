// Logical unit: pairs each experiment's trailer from the decoder with its pairing entry. Records
// fold their flip and error bits into the open experiment, and the closing trailer beat is
// registered first and pops the oldest entry one cycle later. That way a pairing push in the
// trailer's own cycle lands before the pop, so a trailer that arrives with its own entry pairs
// with it. The result goes out on registered ports two cycles after the trailer's last beat.
// Without a decoder the stream is taken and ignored, and every entry is popped as soon as it is
// in the FIFO and sent as a raw result.
module ufd_rdo_logical
  import ufd_rdo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic decoder_enable,

    ufd_rdo_pair_if.sink          pairs,
    ufd_rdo_event_if.logical_unit events,

    input  logic [AXIS_W-1:0] s_axis_tdata,
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    input  logic              s_axis_tlast,
    input  logic              s_axis_tuser,

    output logic                      logical_valid,
    output logic                      logical_outcome,
    output logic                      logical_raw,
    output basis_e                    logical_basis,
    output logic                      logical_ok,
    output logic   [EXPERIMENT_W-1:0] logical_experiment
);

  localparam int unsigned PAIR_PTR_W = $clog2(PAIR_DEPTH);

  pair_entry_t                     fifo                  [PAIR_DEPTH];
  logic         [  PAIR_PTR_W-1:0] write_ptr;
  logic         [  PAIR_PTR_W-1:0] read_ptr;
  logic         [PAIR_LEVEL_W-1:0] level;
  logic         [PAIR_LEVEL_W-1:0] free;
  logic                            empty;
  logic                            full;
  logic                            push;
  logic                            pop;
  logic                            raw_pop;

  logic                            ready_q;
  logic                            beat;
  logic                            record;
  logic                            closing;
  logic                            flip_x;
  logic                            flip_z;
  logic                            record_error;

  logic                            close_q;
  logic                            close_flip_x_q;
  logic                            close_flip_z_q;
  logic                            close_record_error_q;
  logic                            close_trailer_error_q;
  round_count_t                    close_rounds_q;

  pair_entry_t                     head;
  logic                            matched;
  logic                            flip;
  logical_t                        result;
  logic                            pairing_error;
  logic                            decoder_error;
  logic         [EXPERIMENT_W-1:0] experiment;

  logical_t                        result_q;
  logic                            valid_q;
  logic                            pairing_q;
  logic                            decoder_error_q;

  logic                            unused_tdata;

  assign unused_tdata = ^{s_axis_tdata[AXIS_W-1:TRAILER_ERROR_HI+1]};

  // Decoder stream, taken and dropped while the decoder is disabled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign s_axis_tready = ready_q;
  assign beat = decoder_enable && s_axis_tvalid && ready_q;
  assign record = beat && !s_axis_tuser;
  assign closing = beat && s_axis_tuser && s_axis_tlast;

  // Flip parities of the open experiment
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_x       <= 1'b0;
      flip_z       <= 1'b0;
      record_error <= 1'b0;
    end else if (closing || !decoder_enable) begin
      flip_x       <= 1'b0;
      flip_z       <= 1'b0;
      record_error <= 1'b0;
    end else if (record) begin
      flip_x       <= flip_x ^ s_axis_tdata[RECORD_FLIP_X];
      flip_z       <= flip_z ^ s_axis_tdata[RECORD_FLIP_Z];
      record_error <= record_error | s_axis_tdata[RECORD_ERROR];
    end
  end

  // Closing trailer, held for the pop in the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_q <= 1'b0;
    end else begin
      close_q <= closing;
    end
  end

  always_ff @(posedge clk) begin
    if (closing) begin
      close_flip_x_q <= flip_x;
      close_flip_z_q <= flip_z;
      close_record_error_q <= record_error;
      close_trailer_error_q <= (s_axis_tdata[TRAILER_ERROR_HI:TRAILER_ERROR_LO] != '0);
      close_rounds_q <= s_axis_tdata[ROUND_W-1:0];
    end
  end

  // Pairing FIFO
  // A trailer taken before the decoder was disabled still pops its entry. A raw pop waits for
  // that pop and for the cycle of any result on the port, so results never come back to back.
  assign empty   = (level == '0);
  assign full    = (level == PAIR_LEVEL_W'(PAIR_DEPTH));
  assign raw_pop = !decoder_enable && !close_q && !valid_q && !empty;
  assign pop     = (close_q && !empty) || raw_pop;
  assign push    = pairs.push && (!full || pop);

  always_ff @(posedge clk) begin
    if (push) begin
      fifo[write_ptr] <= pairs.entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      level     <= '0;
      free      <= PAIR_LEVEL_W'(PAIR_DEPTH);
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (push && !pop) begin
        level <= level + 1'b1;
        free  <= free - 1'b1;
      end else if (pop && !push) begin
        level <= level - 1'b1;
        free  <= free + 1'b1;
      end
    end
  end

  assign pairs.free = free;
  assign events.pairs_owed = level;

  // Result of the closing trailer
  assign head = fifo[read_ptr];
  assign matched = !empty && (head.rounds == close_rounds_q);
  assign pairing_error = !matched;

  // A record's error bit raises the decoder event at once and the trailer's with the result
  assign decoder_error = (record && s_axis_tdata[RECORD_ERROR])
      || (close_q && close_trailer_error_q);

  // A raw result takes no flips and has no pairing or decoder check
  always_comb begin
    result.experiment = experiment;
    result.basis = empty ? BASIS_X : head.basis;
    result.raw = !empty && head.has_parity && head.parity;
    flip = (result.basis == BASIS_Z) ? close_flip_z_q : close_flip_x_q;
    if (raw_pop) begin
      result.outcome = result.raw;
      result.ok      = head.has_parity;
    end else begin
      result.outcome = result.raw ^ flip;
      result.ok = matched && head.has_parity && !close_record_error_q && !close_trailer_error_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      experiment      <= '0;
      valid_q         <= 1'b0;
      pairing_q       <= 1'b0;
      decoder_error_q <= 1'b0;
      result_q        <= '0;
    end else begin
      valid_q         <= close_q || raw_pop;
      pairing_q       <= close_q && pairing_error;
      decoder_error_q <= decoder_error;
      if (close_q || raw_pop) begin
        experiment <= experiment + 1'b1;
        result_q   <= result;
      end
    end
  end

  // Result ports
  assign logical_valid = valid_q;
  assign logical_outcome = result_q.outcome;
  assign logical_raw = result_q.raw;
  assign logical_basis = result_q.basis;
  assign logical_ok = result_q.ok;
  assign logical_experiment = result_q.experiment;

  assign events.logical_valid = valid_q;
  assign events.logical = result_q;
  assign events.pairing = pairing_q;
  assign events.decoder_error = decoder_error_q;

endmodule
