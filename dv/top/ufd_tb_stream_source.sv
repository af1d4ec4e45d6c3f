// Stabilizer round source on the input stream, feeding every accepted beat to the model
module ufd_tb_stream_source
  import ufd_pkg::*;
  import ufd_tb_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,
  output logic [31:0] tdata,
  output logic        tvalid,
  input  logic        tready,
  output logic        tlast,
  output logic [1:0]  tuser
);

  beat_t           pending[$];
  int unsigned     gap_percent;
  bit              paced;
  bit              offer_in_reset;
  longint          offer_from;      // first cycle in which a beat may be offered, -1 for any
  int unsigned     random_state;

  longint          accepted_beats;
  longint          accepted_rounds;
  longint          last_accept_cycle;
  longint          waiting_cycles;
  longint          ready_low_cycles;
  longint          first_accept_cycle;

  longint          next_round_cycle;
  bit              in_reset;
  bit              rst_n_before;

  function automatic void configure(int unsigned stream_seed, int unsigned gap, bit paced_rounds);
    random_state = mix_seed(stream_seed, 1);
    gap_percent = gap;
    paced = paced_rounds;
  endfunction

  function automatic void push(beat_t beat);
    pending.push_back(beat);
  endfunction

  // Four beats of one round, with the marks on every beat or on one random beat
  function automatic void push_round(det_row_t row_x, det_row_t row_z, bit first, bit final_round,
                                     bit spread_marks, bit closes_experiment);
    logic [31:0] words[4];
    int mark_beat;
    words[0] = row_x[31:0];
    words[1] = {4'd0, row_x[59:32]};
    words[2] = row_z[31:0];
    words[3] = {4'd0, row_z[59:32]};
    mark_beat = int'(next_random(random_state) % 4);
    for (int k = 0; k < 4; k++) begin
      beat_t beat;
      beat.data = words[k];
      beat.last = (k == 3);
      beat.user = (spread_marks || k == mark_beat) ? {final_round, first} : 2'b00;
      beat.round_start = (k == 0);
      beat.closes_experiment = closes_experiment && (k == 3);
      beat.final_x = row_x;
      beat.final_z = row_z;
      pending.push_back(beat);
    end
  endfunction

  function automatic void push_noise_round(int round, int rounds);
    bit [127:0] words;
    det_row_t row_x;
    det_row_t row_z;
    ufd_noise_round(round, words);
    row_x = {words[59:32], words[31:0]};
    row_z = {words[123:96], words[95:64]};
    if (words[63:60] != 4'd0 || words[127:124] != 4'd0) begin
      fail($sformatf("noise round %0d has bits set above detector 59", round));
    end
    push_round(row_x, row_z, round == 0, round == rounds - 1, next_random(random_state) % 2 == 0,
               round == rounds - 1);
  endfunction

  function automatic void flush();
    pending.delete();
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && !tvalid;
  endfunction

  initial begin
    tvalid = 1'b0;
    tdata = '0;
    tlast = 1'b0;
    tuser = '0;
    gap_percent = 0;
    paced = 1'b0;
    offer_in_reset = 1'b0;
    offer_from = -1;
    random_state = 32'h1;
    accepted_beats = 0;
    accepted_rounds = 0;
    last_accept_cycle = 0;
    waiting_cycles = 0;
    ready_low_cycles = 0;
    first_accept_cycle = -1;
    next_round_cycle = 0;
    in_reset = 1'b0;

    rst_n_before = 1'b0;
    forever begin
      bit units_reset;
      @(posedge clk);
      units_reset = !rst_n_before;
      rst_n_before = rst_n;

      // The block registers rst_n, so a beat taken at the first edge that samples it low still
      // counts, and the model is reset with the units one edge later
      if (units_reset) begin
        if (!in_reset) begin
          ufd_model_reset();
          apply_model_cfg(default_cfg());
          final_syndrome_x.delete();
          final_syndrome_z.delete();
        end
        in_reset = 1'b1;
        first_accept_cycle = -1;
        if ((offer_in_reset || (offer_from >= 0 && cycle_count + 1 >= offer_from)) &&
            pending.size() > 0) begin
          tdata <= pending[0].data;
          tlast <= pending[0].last;
          tuser <= pending[0].user;
          tvalid <= 1'b1;
        end else begin
          tvalid <= 1'b0;
        end
        continue;
      end
      in_reset = 1'b0;

      // Accepted beat
      if (tvalid && !tready) begin
        waiting_cycles++;
      end
      if (!tready) ready_low_cycles++;
      if (tvalid && tready) begin
        beat_t beat;
        if (pending.size() == 0) fail("input beat accepted with nothing pending");
        beat = pending.pop_front();
        ufd_model_beat(int'(beat.data), int'(beat.last), int'(beat.user));
        accepted_beats++;
        if (beat.last) accepted_rounds++;
        last_accept_cycle = cycle_count;
        if (first_accept_cycle < 0) first_accept_cycle = cycle_count;
        if (beat.closes_experiment && check_final_syndrome) begin
          final_syndrome_x.push_back(beat.final_x);
          final_syndrome_z.push_back(beat.final_z);
        end
      end

      // A beat once offered stays until it is taken
      if (tvalid && !tready) begin
        continue;
      end
      if (pending.size() > 0) begin
        bit offer;
        offer = 1'b1;
        if (pending[0].round_start && paced && cycle_count < next_round_cycle) offer = 1'b0;
        if (offer_from > cycle_count + 1) offer = 1'b0;
        if (offer && !paced && gap_percent > 0 && chance(random_state, gap_percent)) offer = 1'b0;
        if (offer) begin
          if (pending[0].round_start && paced) next_round_cycle = cycle_count + longint'(CYCLES_PER_ROUND);
          tdata <= pending[0].data;
          tlast <= pending[0].last;
          tuser <= pending[0].user;
          tvalid <= 1'b1;
        end else begin
          tvalid <= 1'b0;
        end
      end else begin
        tvalid <= 1'b0;
      end
    end
  end

endmodule
