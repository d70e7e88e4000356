// Top-level tests, selected by name.
package avh_tests_pkg;
  timeunit 1ns;
  timeprecision 1ps;
  import avh_tb_pkg::*;

  `include "avh_test_base.svh"
  `include "avh_test_smoke.svh"
  `include "avh_test_inner_random.svh"
  `include "avh_test_join_types.svh"
  `include "avh_test_hot_key.svh"
  `include "avh_test_one_channel.svh"
  `include "avh_test_short_batches.svh"
  `include "avh_test_build_markers.svh"
  `include "avh_test_interleave64.svh"
  `include "avh_test_chain_end.svh"
  `include "avh_test_reset_mid.svh"
  `include "avh_test_perf.svh"
  `include "avh_test_chain_loop.svh"
  `include "avh_test_abort_stall.svh"
  `include "avh_test_build_errors.svh"
  `include "avh_test_probe_hop_error.svh"
  `include "avh_test_overflow_exhausted.svh"
  `include "avh_test_registers.svh"
  `include "avh_test_stream_errors.svh"
  `include "avh_test_bloom_no_fn.svh"
  `include "avh_test_bloom_bank.svh"
  `include "avh_test_bloom_stale.svh"
  `include "avh_test_predicate_bounds.svh"
  `include "avh_test_abort_leftover.svh"
  `include "avh_test_abort_sweep.svh"
  `include "avh_test_abort_ready_low.svh"
  `include "avh_test_error_random.svh"
  `include "avh_test_hop_slverr.svh"
  `include "avh_test_reset_phases.svh"
  `include "avh_test_stress_random.svh"
  `include "avh_test_bloom_anti_flood.svh"
  `include "avh_test_review_absent_starve.svh"
  `include "avh_test_review_stale_close.svh"
  `include "avh_test_review_double_abort.svh"
  `include "avh_test_probe_err_count.svh"
  `include "avh_test_stop_offsets.svh"
  `include "avh_test_build_stop_offsets.svh"
  `include "avh_test_input_pressure.svh"
  `include "avh_test_chain_region.svh"

  function automatic avh_test_base avh_create_test(string name, avh_tb_env env);
    avh_test_smoke         smoke;
    avh_test_inner_random  inner_random;
    avh_test_join_types    join_types;
    avh_test_hot_key       hot_key;
    avh_test_one_channel   one_channel;
    avh_test_short_batches short_batches;
    avh_test_build_markers build_markers;
    avh_test_interleave64  interleave64;
    avh_test_chain_end     chain_end;
    avh_test_reset_mid     reset_mid;
    avh_test_perf          perf;
    avh_test_registers registers;
    avh_test_stream_errors stream_errors;
    avh_test_chain_loop chain_loop;
    avh_test_abort_stall abort_stall;
    avh_test_build_errors build_errors;
    avh_test_probe_hop_error probe_hop_error;
    avh_test_overflow_exhausted overflow_exhausted;
    avh_test_bloom_no_fn bloom_no_fn;
    avh_test_bloom_bank bloom_bank;
    avh_test_bloom_stale bloom_stale;
    avh_test_predicate_bounds predicate_bounds;
    avh_test_abort_leftover abort_leftover;
    avh_test_abort_sweep abort_sweep;
    avh_test_abort_ready_low abort_ready_low;
    avh_test_error_random error_random;
    avh_test_hop_slverr hop_slverr;
    avh_test_reset_phases reset_phases;
    avh_test_stress_random stress_random;
    avh_test_bloom_anti_flood bloom_anti_flood;
    avh_test_review_absent_starve review_absent_starve;
    avh_test_review_stale_close review_stale_close;
    avh_test_review_double_abort review_double_abort;
    avh_test_probe_err_count probe_err_count;
    avh_test_stop_offsets stop_offsets;
    avh_test_build_stop_offsets build_stop_offsets;
    avh_test_input_pressure input_pressure;
    avh_test_chain_region chain_region;
    case (name)
      "smoke": begin
        smoke = new(env);
        return smoke;
      end
      "inner_random": begin
        inner_random = new(env);
        return inner_random;
      end
      "join_types": begin
        join_types = new(env);
        return join_types;
      end
      "hot_key": begin
        hot_key = new(env);
        return hot_key;
      end
      "one_channel": begin
        one_channel = new(env);
        return one_channel;
      end
      "short_batches": begin
        short_batches = new(env);
        return short_batches;
      end
      "build_markers": begin
        build_markers = new(env);
        return build_markers;
      end
      "interleave64": begin
        interleave64 = new(env);
        return interleave64;
      end
      "chain_end": begin
        chain_end = new(env);
        return chain_end;
      end
      "reset_mid": begin
        reset_mid = new(env);
        return reset_mid;
      end
      "chain_loop": begin
        chain_loop = new(env);
        return chain_loop;
      end
      "abort_stall": begin
        abort_stall = new(env);
        return abort_stall;
      end
      "build_errors": begin
        build_errors = new(env);
        return build_errors;
      end
      "probe_hop_error": begin
        probe_hop_error = new(env);
        return probe_hop_error;
      end
      "overflow_exhausted": begin
        overflow_exhausted = new(env);
        return overflow_exhausted;
      end
      "registers": begin
        registers = new(env);
        return registers;
      end
      "stream_errors": begin
        stream_errors = new(env);
        return stream_errors;
      end
      "bloom_no_fn": begin
        bloom_no_fn = new(env);
        return bloom_no_fn;
      end
      "bloom_bank": begin
        bloom_bank = new(env);
        return bloom_bank;
      end
      "bloom_stale": begin
        bloom_stale = new(env);
        return bloom_stale;
      end
      "predicate_bounds": begin
        predicate_bounds = new(env);
        return predicate_bounds;
      end
      "abort_leftover": begin
        abort_leftover = new(env);
        return abort_leftover;
      end
      "abort_sweep": begin
        abort_sweep = new(env);
        return abort_sweep;
      end
      "abort_ready_low": begin
        abort_ready_low = new(env);
        return abort_ready_low;
      end
      "error_random": begin
        error_random = new(env);
        return error_random;
      end
      "hop_slverr": begin
        hop_slverr = new(env);
        return hop_slverr;
      end
      "reset_phases": begin
        reset_phases = new(env);
        return reset_phases;
      end
      "bloom_anti_flood": begin
        bloom_anti_flood = new(env);
        return bloom_anti_flood;
      end
      "review_absent_starve": begin
        review_absent_starve = new(env);
        return review_absent_starve;
      end
      "review_stale_close": begin
        review_stale_close = new(env);
        return review_stale_close;
      end
      "review_double_abort": begin
        review_double_abort = new(env);
        return review_double_abort;
      end
      "probe_err_count": begin
        probe_err_count = new(env);
        return probe_err_count;
      end
      "stop_offsets": begin
        stop_offsets = new(env);
        return stop_offsets;
      end
      "build_stop_offsets": begin
        build_stop_offsets = new(env);
        return build_stop_offsets;
      end
      "input_pressure": begin
        input_pressure = new(env);
        return input_pressure;
      end
      "chain_region": begin
        chain_region = new(env);
        return chain_region;
      end
      "stress_random": begin
        stress_random = new(env);
        return stress_random;
      end
      "perf_build", "perf_probe", "perf_zipf", "perf_probe_b256", "perf_bloom", "perf_probe_bloom": begin
        perf = new(env, name);
        return perf;
      end
      default: return null;
    endcase
  endfunction
endpackage
