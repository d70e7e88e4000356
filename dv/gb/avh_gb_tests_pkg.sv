// Top-level tests of the group-by engine, selected by name.
package avh_gb_tests_pkg;
  timeunit 1ns;
  timeprecision 1ps;
  import avh_tb_pkg::*;
  import avh_gb_tb_pkg::*;

  `include "avh_gb_test_base.svh"
  `include "avh_gb_test_smoke.svh"
  `include "avh_gb_test_aggregates.svh"
  `include "avh_gb_test_random.svh"
  `include "avh_gb_test_hot_key.svh"
  `include "avh_gb_test_one_channel.svh"
  `include "avh_gb_test_long_chain.svh"
  `include "avh_gb_test_rescan.svh"
  `include "avh_gb_test_perf.svh"
  `include "avh_gb_test_directed.svh"
  `include "avh_gb_test_registers.svh"
  `include "avh_gb_test_stream_irq.svh"
  `include "avh_gb_test_refused_start.svh"
  `include "avh_gb_test_overflow_exhausted.svh"
  `include "avh_gb_test_read_error.svh"
  `include "avh_gb_test_write_error.svh"
  `include "avh_gb_test_abort_aggregate.svh"
  `include "avh_gb_test_abort_scan_stall.svh"
  `include "avh_gb_test_reset_mid.svh"
  `include "avh_gb_test_finish_boundary.svh"
  `include "avh_gb_test_review_g1.svh"
  `include "avh_gb_test_review_g2.svh"
  `include "avh_gb_test_review_g3.svh"
  `include "avh_gb_test_review_g4.svh"
  `include "avh_gb_test_stress.svh"
  `include "avh_gb_test_marker_error.svh"
  `include "avh_gb_test_chain_region.svh"

  function automatic avh_gb_test_base avh_gb_create_test(string name, avh_gb_tb_env env);
    avh_gb_test_smoke       smoke;
    avh_gb_test_aggregates  aggregates;
    avh_gb_test_random      random;
    avh_gb_test_hot_key     hot_key;
    avh_gb_test_one_channel one_channel;
    avh_gb_test_long_chain  long_chain;
    avh_gb_test_rescan      rescan;
    avh_gb_test_perf        perf;
    avh_gb_test_registers   registers;
    avh_gb_test_stream_irq  stream_irq;
    avh_gb_test_refused_start refused_start;
    avh_gb_test_overflow_exhausted overflow_exhausted;
    avh_gb_test_read_error read_error;
    avh_gb_test_write_error write_error;
    avh_gb_test_abort_aggregate abort_aggregate;
    avh_gb_test_abort_scan_stall abort_scan_stall;
    avh_gb_test_finish_boundary finish_boundary;
    avh_gb_test_review_g1 review_g1;
    avh_gb_test_review_g2 review_g2;
    avh_gb_test_review_g3 review_g3;
    avh_gb_test_review_g4 review_g4;
    avh_gb_test_reset_mid reset_mid;
    avh_gb_test_stress stress;
    avh_gb_test_marker_error marker_error;
    avh_gb_test_chain_region chain_region;
    case (name)
      "smoke": begin
        smoke = new(env);
        return smoke;
      end
      "aggregates": begin
        aggregates = new(env);
        return aggregates;
      end
      "random": begin
        random = new(env);
        return random;
      end
      "hot_key": begin
        hot_key = new(env);
        return hot_key;
      end
      "one_channel": begin
        one_channel = new(env);
        return one_channel;
      end
      "long_chain": begin
        long_chain = new(env);
        return long_chain;
      end
      "rescan": begin
        rescan = new(env);
        return rescan;
      end
      "perf_gb_uniform", "perf_gb_zipf", "perf_gb_one_key": begin
        perf = new(env, name);
        return perf;
      end
      "registers": begin
        registers = new(env);
        return registers;
      end
      "stream_irq": begin
        stream_irq = new(env);
        return stream_irq;
      end
      "refused_start": begin
        refused_start = new(env);
        return refused_start;
      end
      "overflow_exhausted": begin
        overflow_exhausted = new(env);
        return overflow_exhausted;
      end
      "read_error": begin
        read_error = new(env);
        return read_error;
      end
      "write_error": begin
        write_error = new(env);
        return write_error;
      end
      "abort_aggregate": begin
        abort_aggregate = new(env);
        return abort_aggregate;
      end
      "abort_scan_stall": begin
        abort_scan_stall = new(env);
        return abort_scan_stall;
      end
      "reset_aggregate", "reset_scan", "reset_drain", "reset_stop": begin
        reset_mid = new(env, name);
        return reset_mid;
      end
      "finish_boundary": begin
        finish_boundary = new(env);
        return finish_boundary;
      end
      "review_g1": begin
        review_g1 = new(env);
        return review_g1;
      end
      "review_g2": begin
        review_g2 = new(env);
        return review_g2;
      end
      "review_g3": begin
        review_g3 = new(env);
        return review_g3;
      end
      "review_g4": begin
        review_g4 = new(env);
        return review_g4;
      end
      "stress": begin
        stress = new(env);
        return stress;
      end
      "marker_error": begin
        marker_error = new(env);
        return marker_error;
      end
      "chain_region": begin
        chain_region = new(env);
        return chain_region;
      end
      default: return null;
    endcase
  endfunction
endpackage
