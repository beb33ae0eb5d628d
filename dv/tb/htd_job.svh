// -----------------------------------------------------------------------------
// htd_job.svh : job item, its input block and its results
// -----------------------------------------------------------------------------

class htd_job;

  // ---------------------------------------------------------------------------
  // Descriptor and channel
  // ---------------------------------------------------------------------------

  rand int                 k;
  rand int                 k_class;
  rand int                 iter_class;
  rand int                 iter;
  rand int                 scale;
  rand bit                 esen;
  rand int                 poly_kind;
  rand bit          [23:0] poly_random;
  rand int                 chan_mode;
  rand int                 ebn0_centi;
  rand int                 fault_kind;
  rand int unsigned        chan_seed;

  bit               [23:0] poly;
  int                      f1;
  int                      f2;
  qpp_kind_e               qpp_kind                = QPP_RANDOM;
  fault_e                  fault                   = FAULT_NONE;

  // ---------------------------------------------------------------------------
  // Generation knobs
  // ---------------------------------------------------------------------------

  int                      k_min                   = 40;
  int                      k_max                   = 6144;
  int                      weight_small            = 6;
  int                      weight_mid              = 3;
  int                      weight_large            = 1;
  int                      iter_max                = 8;
  int                      weight_iter_short       = 3;
  int                      weight_iter_mid         = 2;
  int                      weight_iter_long        = 1;
  int                      weight_fault            = 0;
  int                      weight_awgn             = 6;
  int                      weight_zero             = 1;
  int                      weight_noiseless        = 1;
  int                      weight_random           = 2;
  int                      ebn0_min_centi          = -50;
  int                      ebn0_max_centi          = 250;

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------

  int                      index                   = -1;
  int                      model_id                = -1;
  int                      tag                     = -1;
  bit                      accepted                = 1'b0;
  bit                      checked                 = 1'b0;

  // stream as sent, and the beats the decoder is meant to see
  bit               [95:0] tx_data            [$];
  bit                      tx_user            [$];
  bit                      tx_last            [$];
  bit                      framing                 = 1'b0;
  bit                      view_done               = 1'b0;
  longint                  first_beat_cycle        = -1;
  longint                  present_cycle           = -1;
  longint                  last_beat_cycle         = -1;

  // aborts written with this job's tag, by APB access cycle, and what the
  // test knows of the half-iteration in progress at that time (0 unknown)
  longint                  abort_cycles       [$];
  bit                      abort_expect_missed     = 1'b0;
  bit                      abort_expect_taken      = 1'b0;
  int                      abort_h_lo              = 0;
  int                      abort_h_hi              = 0;

  // output as received
  status_t                 status;
  bit               [31:0] words              [$];
  longint                  post_cycle              = -1;
  longint                  first_word_cycle        = -1;
  longint                  status_cycle            = -1;

  // ---------------------------------------------------------------------------
  // Constraints
  // ---------------------------------------------------------------------------

  constraint c_k_range {
    k >= k_min;
    k <= k_max;
    k % 8 == 0;
    k <= 1536 || (k % 16 == 0 && k <= 3072) || k % 32 == 0;
  }

  constraint c_k_class {
    k_class dist {
      0 := weight_small,
      1 := weight_mid,
      2 := weight_large
    };
    (k_class == 0) -> (k <= 512);
    (k_class == 1) -> (k > 512 && k <= 2048);
    (k_class == 2) -> (k > 2048);
  }

  // The solver picks a dist bucket before the other constraints, so every
  // bucket with a weight must stay feasible
  constraint c_iter {
    iter_class dist {
      0 := weight_iter_short,
      1 := weight_iter_mid,
      2 := weight_iter_long
    };
    (iter_class == 0) -> (iter >= 1 && iter <= 2);
    (iter_class == 1) -> (iter >= 3 && iter <= 6);
    (iter_class == 2) -> (iter >= 7 && iter <= 8);
    iter <= iter_max;
  }

  constraint c_scale {
    scale dist {
      [ 1 :  8] :/ 1,
      [ 9 : 13] :/ 4,
      [14 : 16] :/ 1
    };
  }

  constraint c_poly {
    poly_kind dist {
      0 := 2,
      1 := 2,
      2 := 1
    };
    poly_random[0] == 1'b1;
  }

  constraint c_chan {
    chan_mode dist {
      CHAN_AWGN      := weight_awgn,
      CHAN_ZERO      := weight_zero,
      CHAN_NOISELESS := weight_noiseless,
      CHAN_RANDOM    := weight_random
    };
    ebn0_centi >= ebn0_min_centi;
    ebn0_centi <= ebn0_max_centi;
  }

  constraint c_fault {
    fault_kind dist {
      0 := 100,
      [1 : 5] :/ weight_fault
    };
  }

  function void post_randomize();
    case (poly_kind)
      0:       poly = POLY_CRC24A;
      1:       poly = POLY_CRC24B;
      default: poly = poly_random;
    endcase
    fault = fault_e'(fault_kind);
  endfunction

  // ---------------------------------------------------------------------------
  // Set-up helpers
  // ---------------------------------------------------------------------------

  // fixed descriptor without a solver call
  function void set_desc(int k_value, int iter_value, int scale_value, bit esen_value,
                         bit [23:0] poly_value, int mode_value, int ebn0_value);
    k          = k_value;
    iter       = iter_value;
    scale      = scale_value;
    esen       = esen_value;
    poly       = poly_value;
    chan_mode  = mode_value;
    ebn0_centi = ebn0_value;
    fault      = FAULT_NONE;
  endfunction

  // random valid QPP coefficients from the model, or a pair that passes the
  // post rules but is no permutation
  function void pick_qpp(int seed);
    int ok;
    case (qpp_kind)
      QPP_RANDOM: begin
        ok = htd_qpp_random(k, seed, f1, f2);
        if (ok == 0 || !qpp_is_perm_sv(k, f1, f2))
          $fatal(1, "htd_qpp_random gave no permutation for K=%0d (f1=%0d f2=%0d)", k, f1, f2);
      end
      QPP_NON_PERM: begin
        bit found = 1'b0;
        for (int a = 1; a < k && !found; a += 2) begin
          for (int b = 2; b < k && !found; b += 2) begin
            if (!qpp_is_perm_sv(k, a, b)) begin
              f1    = a;
              f2    = b;
              found = 1'b1;
            end
          end
        end
        if (!found) $fatal(1, "no non-permutation QPP for K=%0d", k);
      end
      default: ;
    endcase
  endfunction

  function bit data_defined();
    return qpp_is_perm_sv(k, f1, f2);
  endfunction

  function int halves();
    return int'(status.halves);
  endfunction

  function real ebn0_db();
    return real'(ebn0_centi) / 100.0;
  endfunction

  function string desc_str();
    return $sformatf(
        "K=%0d f1=%0d f2=%0d ITER=%0d SCALE=%0d ESEN=%0d poly=0x%06h mode=%0d Eb/N0=%.2fdB fault=%s",
        k,
        f1,
        f2,
        iter,
        scale,
        esen,
        poly,
        chan_mode,
        ebn0_db(),
        fault.name()
    );
  endfunction

  function string name();
    return $sformatf("job %0d (tag %0d, %s)", index, tag, desc_str());
  endfunction

  function bit is_valid();
    return desc_valid(k, f1, f2, iter, scale, esen, poly);
  endfunction

  // a new job item with the same descriptor, channel and fault
  function htd_job clone_desc();
    htd_job c;
    c            = new();
    c.k          = k;
    c.iter       = iter;
    c.scale      = scale;
    c.esen       = esen;
    c.poly       = poly;
    c.f1         = f1;
    c.f2         = f2;
    c.qpp_kind   = QPP_FIXED;
    c.chan_mode  = chan_mode;
    c.ebn0_centi = ebn0_centi;
    c.chan_seed  = chan_seed;
    c.fault      = fault;
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Input block
  // ---------------------------------------------------------------------------

  function void make_block();
    if (model_id > 0) htd_blk_free(model_id);
    model_id = htd_chan_block(k, f1, f2, int'(poly), int'(chan_seed), ebn0_db(), chan_mode);
    if (model_id <= 0) $fatal(1, "htd_chan_block refused %s", desc_str());
    if (htd_blk_beats(model_id) != block_beats(k))
      $fatal(
          1,
          "model block has %0d beats, K=%0d needs %0d",
          htd_blk_beats(
              model_id
          ),
          k,
          block_beats(
              k
          )
      );
  endfunction

  // Ignored lanes of the sent stream carry noise, and the fault reshapes the
  // framing.
  function void build_stream(htd_rng rng);
    int        beats;
    int        section;
    int        cut;
    int        extra;
    bit [95:0] data;
    bit [95:0] noise;

    beats   = block_beats(k);
    section = ceil_div(k, 16);
    tx_data.delete();
    tx_user.delete();
    tx_last.delete();

    for (int i = 0; i < beats; i++) begin
      htd_blk_get_beat(model_id, i, data);
      noise = rng.next96();
      if (i == beats - 1) begin
        data[95:72] = noise[23:0];
      end else if (i % section == section - 1 && k % 16 != 0) begin
        for (int lane = k % 16; lane < 16; lane++) data[6*lane+:6] = noise[6*lane+:6];
      end
      tx_data.push_back(data);
      tx_user.push_back(i == 0);
      tx_last.push_back(i == beats - 1);
    end

    case (fault)
      FAULT_EARLY_TLAST: begin
        cut = rng.range(0, beats - 2);
        while (tx_data.size() > cut + 1) begin
          void'(tx_data.pop_back());
          void'(tx_user.pop_back());
          void'(tx_last.pop_back());
        end
        tx_last[cut] = 1'b1;
      end
      FAULT_EARLY_TUSER: begin
        cut = rng.range(0, beats - 2);
        while (tx_data.size() > cut + 1) begin
          void'(tx_data.pop_back());
          void'(tx_user.pop_back());
          void'(tx_last.pop_back());
        end
      end
      FAULT_NO_TLAST: tx_last[beats-1] = 1'b0;
      FAULT_LONG: begin
        extra            = rng.range(1, 6);
        tx_last[beats-1] = 1'b0;
        for (int i = 0; i < extra; i++) begin
          tx_data.push_back(rng.next96());
          tx_user.push_back(1'b0);
          tx_last.push_back(i == extra - 1);
        end
      end
      FAULT_JUNK_BEFORE: begin
        extra = rng.range(1, 5);
        for (int i = 0; i < extra; i++) begin
          tx_data.push_front(rng.next96());
          tx_user.push_front(1'b0);
          tx_last.push_front(rng.chance(300));
        end
      end
      default:        ;
    endcase
  endfunction

  // a fault that leaves the block open until the next block's first beat
  function bit needs_follower();
    return fault == FAULT_EARLY_TUSER || fault == FAULT_LONG;
  endfunction

  function void release_block();
    if (model_id > 0) htd_blk_free(model_id);
    model_id = -1;
  endfunction

endclass
