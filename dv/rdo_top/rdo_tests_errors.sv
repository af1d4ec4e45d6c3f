// Directed error tests: framing, sequence, pairing and decoder errors
package rdo_tests_errors_pkg;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;
  import rdo_tb_source_pkg::*;
  import rdo_tb_env_pkg::*;

  // Beat numbers from a plusarg such as +beats=0_1_20_58
  function automatic void beat_list(string text, ref int beats[$]);
    int value;
    int start;
    beats.delete();
    start = 0;
    for (int index = 0; index <= text.len(); index++) begin
      if (index == text.len() || text[index] == "_") begin
        value = text.substr(start, index - 1).atoi();
        beats.push_back(value);
        start = index + 1;
      end
    end
  endfunction

  class rdo_error_test extends rdo_test;
    int beats[$];

    function new(rdo_env env);
      string text;
      super.new(env);
      if (!$value$plusargs("beats=%s", text)) text = "0_1_20_58";
      beat_list(text, beats);
    endfunction

    task begin_test();
      env.all_codewords = 1;
      env.source.gap_percent = arg("gap", 10);
      setup(1, 1'(arg("leak_value", 0)));
      env.apb.write(REG_NEXT_EXP, {
                    30'd0, 1'(arg("mode", urange(0, 1))), 1'(arg("basis", urange(0, 1)))});
    endtask

    task expect_counter(bit [7:0] offset, int planted, string what);
      env.wait_quiet();
      rdo_log::check(
          env.model_counter(offset) == planted, $sformatf(
          "%s: %0d planted, the model counts %0d", what, planted, env.model_counter(offset)));
    endtask
  endclass

  // Framing: TLAST early or missing, a start beat inside a readout, stray beats
  class test_framing extends rdo_error_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int planted;
      int experiments;
      begin_test();
      planted = 0;
      experiments = 0;
      case (variant)
        "early": begin
          foreach (beats[index]) begin
            env.push(KIND_MEASURE, 1);
            env.push_shaped(KIND_MEASURE, 0, env.early(beats[index]));
            env.push(KIND_MEASURE, 0);
            env.push(KIND_DATA, 0);
            planted++;
            experiments++;
          end
          env.push(KIND_MEASURE, 1);
          env.push_shaped(KIND_DATA, 0, env.early(arg("data_beat", 30)));
          planted++;
          experiments++;
        end
        "missing": begin
          env.push(KIND_MEASURE, 1);
          env.push_shaped(KIND_MEASURE, 0, env.no_last());
          env.source.push_stray(3);
          env.push(KIND_MEASURE, 0);
          env.push_shaped(KIND_DATA, 0, env.no_last());
          env.source.push_stray(2);
          planted += 2;
          experiments++;
        end
        "start_inside": begin
          foreach (beats[index]) begin
            env.push(KIND_MEASURE, 1);
            env.push_shaped(KIND_MEASURE, 0, env.stopped(beats[index]));
            env.push(KIND_MEASURE, 0);
            env.push(KIND_DATA, 0);
            planted++;
            experiments++;
          end
        end
        "stray": begin
          env.push(KIND_MEASURE, 1);
          env.push(KIND_MEASURE, 0);
          env.source.push_stray(4);
          env.push(KIND_MEASURE, 0);
          env.source.push_stray(1);
          env.push_shaped(KIND_MEASURE, 0, env.early(10));
          env.source.push_stray(3);
          env.push(KIND_DATA, 0);
          env.source.push_stray(2);
          planted += 4;
          experiments++;
        end
        default: rdo_log::fail($sformatf("no framing variant %s", variant));
      endcase
      expect_counter(REG_FRAMING_ERRS, planted, "framing errors");
      rdo_log::check((env.model_counter(REG_FLAGS) & (1 << FLAG_FRAMING)) != 0,
                     "framing flag clear");
      rdo_log::check(
          env.scoreboard.logical_checked == experiments, $sformatf(
          "%0d logical results, %0d experiments", env.scoreboard.logical_checked, experiments));
      rdo_log::check(env.scoreboard.damaged_fed >= planted - (variant == "stray" ? 3 : 0),
                     "fewer damaged readouts than planted");
      env.finish($sformatf("framing %s: %0d errors planted and counted", variant, planted));
    endtask
  endclass

  // Sequence: readouts outside an experiment and first marks inside one
  class test_sequence extends rdo_error_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int planted;
      int experiments;
      int made_up;
      begin_test();
      planted = 0;
      experiments = 0;
      made_up = 0;
      if (variant == "outside" || variant == "all") begin
        env.push(KIND_MEASURE, 1);
        env.push(KIND_DATA, 0);
        env.push(KIND_MEASURE, 0);
        env.push(KIND_MEASURE, 0);
        env.push(KIND_DATA, 0);
        planted++;
        experiments += 2;
      end
      if (variant == "first_inside" || variant == "all") begin
        env.push(KIND_MEASURE, 1);
        env.push(KIND_MEASURE, 0);
        env.push(KIND_MEASURE, 1);
        env.push(KIND_MEASURE, 0);
        env.push(KIND_DATA, 0);
        planted++;
        made_up++;
        experiments += 2;
      end
      if (variant == "data_outside" || variant == "all") begin
        env.push(KIND_DATA, 0);
        env.push(KIND_DATA, 1);
        planted++;
        experiments += 2;
      end
      if (variant == "data_first_inside" || variant == "all") begin
        env.push(KIND_MEASURE, 1);
        env.push(KIND_MEASURE, 0);
        env.push(KIND_DATA, 1);
        planted++;
        made_up++;
        experiments += 2;
      end
      if (planted == 0) rdo_log::fail($sformatf("no sequence variant %s", variant));
      expect_counter(REG_SEQUENCE_ERRS, planted, "sequence errors");
      rdo_log::check((env.model_counter(REG_FLAGS) & (1 << FLAG_SEQUENCE)) != 0,
                     "sequence flag clear");
      rdo_log::check(
          env.decoder.made_up == made_up, $sformatf(
          "decoder stand-in made up %0d final rounds, expected %0d", env.decoder.made_up, made_up));
      rdo_log::check(
          env.scoreboard.logical_checked == experiments, $sformatf(
          "%0d logical results, %0d experiments", env.scoreboard.logical_checked, experiments));
      env.finish($sformatf("sequence %s: %0d errors planted and counted", variant, planted));
    endtask
  endclass

  // Pairing: a trailer whose round count differs from its entry, or a trailer without an entry
  class test_pairing extends rdo_error_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int experiments;
      begin_test();
      experiments = 0;
      case (variant)
        "count": begin
          env.decoder.count_offset_next = arg("offset", 1);
          env.push(KIND_MEASURE, 1);
          env.push(KIND_MEASURE, 0);
          env.push(KIND_DATA, 0);
          env.push(KIND_MEASURE, 1);
          env.push(KIND_DATA, 0);
          experiments = 2;
        end
        "orphan": begin
          env.push(KIND_MEASURE, 1);
          env.push(KIND_DATA, 0);
          env.wait_quiet();
          env.decoder.orphan_trailer();
          env.wait_quiet();
          env.push(KIND_MEASURE, 1);
          env.push(KIND_DATA, 0);
          experiments = 3;
        end
        default: rdo_log::fail($sformatf("no pairing variant %s", variant));
      endcase
      expect_counter(REG_PAIRING_ERRS, 1, "pairing errors");
      rdo_log::check((env.model_counter(REG_FLAGS) & (1 << FLAG_PAIRING)) != 0,
                     "pairing flag clear");
      rdo_log::check(env.decoder.wrong_counts + env.decoder.orphan_trailers == 1,
                     "the stand-in did not plant the fault");
      rdo_log::check(
          env.scoreboard.logical_checked == experiments, $sformatf(
          "%0d logical results, %0d expected", env.scoreboard.logical_checked, experiments));
      env.finish($sformatf("pairing %s: one error planted and counted", variant));
    endtask
  endclass

  // Decoder errors: a record with its error bit, or trailer error bits
  class test_decoder_error extends rdo_error_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      begin_test();
      case (variant)
        "record":  env.decoder.record_error_next = 1;
        "trailer": env.decoder.error_bits_next = arg("bits", 2);
        default:   rdo_log::fail($sformatf("no decoder error variant %s", variant));
      endcase
      env.push(KIND_MEASURE, 1);
      env.push(KIND_MEASURE, 0);
      env.push(KIND_MEASURE, 0);
      env.push(KIND_DATA, 0);
      env.push(KIND_MEASURE, 1);
      env.push(KIND_DATA, 0);
      env.wait_quiet();
      rdo_log::check((env.model_counter(REG_FLAGS) & (1 << FLAG_DECODER)) != 0,
                     "decoder flag clear");
      rdo_log::check(env.decoder.error_records + env.decoder.error_trailers == 1,
                     "the stand-in did not plant the error");
      rdo_log::check(env.scoreboard.logical_checked == 2, "logical results missing");
      env.finish($sformatf("decoder error %s planted and flagged", variant));
    endtask
  endclass

  function automatic rdo_test error_test(string name, rdo_env env);
    case (name)
      "framing": begin
        test_framing test;
        test = new(env);
        return test;
      end
      "sequence": begin
        test_sequence test;
        test = new(env);
        return test;
      end
      "pairing": begin
        test_pairing test;
        test = new(env);
        return test;
      end
      "decoder_error": begin
        test_decoder_error test;
        test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
