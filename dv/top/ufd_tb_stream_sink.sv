// Output stream sink with backpressure, compared beat for beat with the model
module ufd_tb_stream_sink
  import ufd_pkg::*;
  import ufd_tb_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,
  input  logic [31:0] tdata,
  input  logic        tvalid,
  output logic        tready,
  input  logic        tlast,
  input  logic        tuser
);

  int unsigned stall_percent;
  int unsigned stall_window;
  int unsigned stall_left;
  bit          stall;
  int unsigned random_state;
  bit          rst_n_before;

  longint      beats;
  longint      records;
  longint      error_records;
  longint      trailer_count;
  longint      last_beat_cycle;

  // Experiment being received
  int          experiment_records;
  bit          experiment_flip_x;
  bit          experiment_flip_z;
  bit          experiment_error;
  logic [31:0] trailer_beats[TRAILER_BEATS];
  int          trailer_index;

  function automatic void configure(int unsigned stream_seed, int unsigned percent,
                                    int unsigned window);
    random_state = mix_seed(stream_seed, 2);
    stall_percent = percent;
    stall_window = window;
  endfunction

  // TREADY for the next cycle: per-cycle backpressure, plus now and then a long stall window
  function automatic bit next_ready();
    if (stall) return 1'b0;
    if (stall_left > 0) begin
      stall_left--;
      return 1'b0;
    end
    if (stall_window > 0 && next_random(random_state) % 1000 == 0) begin
      stall_left = 1 + next_random(random_state) % stall_window;
      return 1'b0;
    end
    return !(stall_percent > 0 && chance(random_state, stall_percent));
  endfunction

  function automatic void clear_experiment();
    experiment_records = 0;
    experiment_flip_x = 1'b0;
    experiment_flip_z = 1'b0;
    experiment_error = 1'b0;
    trailer_index = 0;
  endfunction

  function automatic void close_experiment();
    trailer_t trailer;
    trailer.frame_x = trailer_frame(trailer_beats[0], trailer_beats[1], trailer_beats[2],
                                    trailer_beats[3]);
    trailer.frame_z = trailer_frame(trailer_beats[4], trailer_beats[5], trailer_beats[6],
                                    trailer_beats[7]);
    trailer.status = trailer_beats[8];
    trailer.records = experiment_records;
    trailer.flip_x = experiment_flip_x;
    trailer.flip_z = experiment_flip_z;
    trailer.record_error = experiment_error;
    trailer.cycle = cycle_count;

    // The records' flips and the frame's logical parity must agree
    if (logical_parity(BASIS_X, trailer.frame_x) != trailer.flip_x ||
        logical_parity(BASIS_Z, trailer.frame_z) != trailer.flip_z) begin
      fail($sformatf("trailer %0d: frame parity on the logical support (X %0d, Z %0d) differs from the records' flips (X %0d, Z %0d)",
                     trailer_count, logical_parity(BASIS_X, trailer.frame_x),
                     logical_parity(BASIS_Z, trailer.frame_z), trailer.flip_x, trailer.flip_z));
    end

    // Without an abort the frame must explain the final round's outcomes
    if (check_final_syndrome) begin
      if (final_syndrome_x.size() == 0) begin
        fail($sformatf("trailer %0d arrived with no final round on record", trailer_count));
      end else begin
        det_row_t final_x;
        det_row_t final_z;
        final_x = final_syndrome_x.pop_front();
        final_z = final_syndrome_z.pop_front();
        if (!trailer.status[TRAILER_CAPACITY]) begin
          if (syndrome_of(BASIS_X, trailer.frame_x) != final_x) begin
            fail($sformatf("trailer %0d: X frame syndrome %h differs from the final round %h",
                           trailer_count, syndrome_of(BASIS_X, trailer.frame_x), final_x));
          end
          if (syndrome_of(BASIS_Z, trailer.frame_z) != final_z) begin
            fail($sformatf("trailer %0d: Z frame syndrome %h differs from the final round %h",
                           trailer_count, syndrome_of(BASIS_Z, trailer.frame_z), final_z));
          end
        end
      end
    end

    trailers.push_back(trailer);
    trailer_count++;
    clear_experiment();
  endfunction

  function automatic void take_beat();
    int expected_data;
    int expected_user;
    int expected_last;
    if (ufd_model_out_pop(expected_data, expected_user, expected_last) == 0) begin
      fail($sformatf("output beat %0d not expected by the model: data %h user %0d last %0d", beats,
                     tdata, tuser, tlast));
    end
    if (tdata != expected_data || tuser != expected_user[0] || tlast != expected_last[0]) begin
      string position;
      position = tuser ? $sformatf("trailer beat %0d", trailer_index) :
          $sformatf("record %0d", experiment_records);
      fail($sformatf("output beat %0d (%s of experiment %0d): data %h user %0d last %0d, model expects data %h user %0d last %0d",
                     beats, position, trailer_count, tdata, tuser, tlast, expected_data,
                     expected_user, expected_last));
    end
    beats++;
    last_beat_cycle = cycle_count;
    if (!tuser) begin
      if (tdata[15:0] != 16'(experiment_records)) begin
        fail($sformatf("record %0d of experiment %0d carries round number %0d", experiment_records,
                       trailer_count, tdata[15:0]));
      end
      records++;
      experiment_records++;
      experiment_flip_x ^= tdata[16];
      experiment_flip_z ^= tdata[17];
      if (tdata[18]) begin
        experiment_error = 1'b1;
        error_records++;
      end
    end else begin
      trailer_beats[trailer_index] = tdata;
      trailer_index++;
      if (trailer_index == TRAILER_BEATS) close_experiment();
    end
  endfunction

  initial begin
    tready = 1'b0;
    stall_percent = 0;
    stall_window = 0;
    stall_left = 0;
    stall = 1'b0;
    random_state = 32'h2;
    beats = 0;
    records = 0;
    error_records = 0;
    trailer_count = 0;
    last_beat_cycle = 0;
    clear_experiment();

    rst_n_before = 1'b0;
    forever begin
      bit units_reset;
      @(posedge clk);
      units_reset = !rst_n_before;
      rst_n_before = rst_n;
      if (units_reset) begin
        clear_experiment();
      end else if (tvalid && tready) begin
        take_beat();
      end
      tready <= next_ready();
    end
  end

endmodule
