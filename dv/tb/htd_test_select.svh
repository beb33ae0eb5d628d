// -----------------------------------------------------------------------------
// htd_test_select.svh : test names, seed names and cycle budgets
// -----------------------------------------------------------------------------

`include "htd_tests_table.svh"
`include "htd_tests_gate.svh"
`include "htd_tests_spec.svh"

function automatic string test_seed(string name);
  case (name)
    "top_k40":       return "one_siso_forty";
    "top_siso":      return "segment_counts";
    "top_b2b":       return "back_to_back_mix";
    "top_erasure":   return "all_zero_erasure";
    "top_awgn":      return "awgn_several_iterations";
    "top_wrap":      return "random_llr_wrap";
    "top_crc":       return "crc_polynomials";
    "top_nonperm":   return "non_permutation";
    "top_framing":   return "framing_faults";
    "top_regs":      return "register_map";
    "top_abort":     return "abort_by_tag";
    "top_reset":     return "reset_mid_traffic";
    "top_perf":      return "throughput_6144";
    "top_random":    return "random_mix";
    "top_stress":    return "short_block_stress";
    "top_smoke":     return "smoke_build";
    "top_ber":       return "ber_frames";
    "top_long":      return "long_sweep";
    "top_table":     return "lte_interleaver_table";
    "top_gate":      return "gate_level_pair";
    "top_queuerace": return "queue_pop_race";
    "top_abortnext": return "abort_beside_next_job";
    "top_samecycle": return "same_cycle_updates";
    "top_resetregs": return "reset_register_map";
    "top_shadow":    return "shadow_scribbles";
    "top_firstlast": return "first_beat_with_last";
    "top_idlecount": return "idle_cycle_counters";
    "top_qppedge":   return "qpp_coefficient_edges";
    default:         return "";
  endcase
endfunction

// the cycle watchdog ends a run that goes past its budget
function automatic longint test_budget(string name);
  case (name)
    "top_perf":  return 400_000;
    "top_abort": return 400_000;
    "top_long":  return 4_000_000;
    default:     return 250_000;
  endcase
endfunction

function automatic htd_test make_test(string name, htd_env env);
  htd_test_k40     k40;
  htd_test_ber     ber;
  htd_test_siso    siso;
  htd_test_b2b     b2b;
  htd_test_erasure erasure;
  htd_test_awgn    awgn;
  htd_test_wrap    wrap;
  htd_test_crc     crc;
  htd_test_nonperm nonperm;
  htd_test_framing framing;
  htd_test_regs    regs;
  htd_test_abort   abort;
  htd_test_reset   reset;
  htd_test_perf    perf;
  htd_test_random  random_mix;
  htd_test_stress  stress;
  htd_test_smoke   smoke;
  htd_test_long    long_sweep;
  case (name)
    "top_k40": begin
      k40 = new(env);
      return k40;
    end
    "top_siso": begin
      siso = new(env);
      return siso;
    end
    "top_b2b": begin
      b2b = new(env);
      return b2b;
    end
    "top_erasure": begin
      erasure = new(env);
      return erasure;
    end
    "top_awgn": begin
      awgn = new(env);
      return awgn;
    end
    "top_wrap": begin
      wrap = new(env);
      return wrap;
    end
    "top_crc": begin
      crc = new(env);
      return crc;
    end
    "top_nonperm": begin
      nonperm = new(env);
      return nonperm;
    end
    "top_framing": begin
      framing = new(env);
      return framing;
    end
    "top_regs": begin
      regs = new(env);
      return regs;
    end
    "top_abort": begin
      abort = new(env);
      return abort;
    end
    "top_reset": begin
      reset = new(env);
      return reset;
    end
    "top_perf": begin
      perf = new(env);
      return perf;
    end
    "top_stress": begin
      stress = new(env);
      return stress;
    end
    "top_random": begin
      random_mix = new(env);
      return random_mix;
    end
    "top_smoke": begin
      smoke = new(env);
      return smoke;
    end
    "top_long": begin
      long_sweep = new(env);
      return long_sweep;
    end
    "top_ber": begin
      ber = new(env);
      return ber;
    end
    "top_table": return htd_test_table::create(env);
    "top_gate": return htd_test_gate::create(env);
    "top_queuerace": return htd_test_queuerace::create(env);
    "top_abortnext": return htd_test_abortnext::create(env);
    "top_samecycle": return htd_test_samecycle::create(env);
    "top_resetregs": return htd_test_resetregs::create(env);
    "top_shadow": return htd_test_shadow::create(env);
    "top_firstlast": return htd_test_firstlast::create(env);
    "top_idlecount": return htd_test_idlecount::create(env);
    "top_qppedge": return htd_test_qppedge::create(env);
    default: return null;
  endcase
endfunction
