// -----------------------------------------------------------------------------
// htd_tests_table.svh : every LTE interleaver block size
// -----------------------------------------------------------------------------

class htd_test_table extends htd_test;

  // ---------------------------------------------------------------------------
  // Interleaver table
  // ---------------------------------------------------------------------------

  // K, f1 and f2 of 3GPP TS 36.212, table 5.1.3-3, in table order
  localparam int TABLE_SIZE = 188;

  // verilog_format: off
  localparam int LTE_QPP[TABLE_SIZE][3] = '{
      '{  40,   3,  10}, '{  48,   7,  12}, '{  56,  19,  42}, '{  64,   7,  16},
      '{  72,   7,  18}, '{  80,  11,  20}, '{  88,   5,  22}, '{  96,  11,  24},
      '{ 104,   7,  26}, '{ 112,  41,  84}, '{ 120, 103,  90}, '{ 128,  15,  32},
      '{ 136,   9,  34}, '{ 144,  17, 108}, '{ 152,   9,  38}, '{ 160,  21, 120},
      '{ 168, 101,  84}, '{ 176,  21,  44}, '{ 184,  57,  46}, '{ 192,  23,  48},
      '{ 200,  13,  50}, '{ 208,  27,  52}, '{ 216,  11,  36}, '{ 224,  27,  56},
      '{ 232,  85,  58}, '{ 240,  29,  60}, '{ 248,  33,  62}, '{ 256,  15,  32},
      '{ 264,  17, 198}, '{ 272,  33,  68}, '{ 280, 103, 210}, '{ 288,  19,  36},
      '{ 296,  19,  74}, '{ 304,  37,  76}, '{ 312,  19,  78}, '{ 320,  21, 120},
      '{ 328,  21,  82}, '{ 336, 115,  84}, '{ 344, 193,  86}, '{ 352,  21,  44},
      '{ 360, 133,  90}, '{ 368,  81,  46}, '{ 376,  45,  94}, '{ 384,  23,  48},
      '{ 392, 243,  98}, '{ 400, 151,  40}, '{ 408, 155, 102}, '{ 416,  25,  52},
      '{ 424,  51, 106}, '{ 432,  47,  72}, '{ 440,  91, 110}, '{ 448,  29, 168},
      '{ 456,  29, 114}, '{ 464, 247,  58}, '{ 472,  29, 118}, '{ 480,  89, 180},
      '{ 488,  91, 122}, '{ 496, 157,  62}, '{ 504,  55,  84}, '{ 512,  31,  64},
      '{ 528,  17,  66}, '{ 544,  35,  68}, '{ 560, 227, 420}, '{ 576,  65,  96},
      '{ 592,  19,  74}, '{ 608,  37,  76}, '{ 624,  41, 234}, '{ 640,  39,  80},
      '{ 656, 185,  82}, '{ 672,  43, 252}, '{ 688,  21,  86}, '{ 704, 155,  44},
      '{ 720,  79, 120}, '{ 736, 139,  92}, '{ 752,  23,  94}, '{ 768, 217,  48},
      '{ 784,  25,  98}, '{ 800,  17,  80}, '{ 816, 127, 102}, '{ 832,  25,  52},
      '{ 848, 239, 106}, '{ 864,  17,  48}, '{ 880, 137, 110}, '{ 896, 215, 112},
      '{ 912,  29, 114}, '{ 928,  15,  58}, '{ 944, 147, 118}, '{ 960,  29,  60},
      '{ 976,  59, 122}, '{ 992,  65, 124}, '{1008,  55,  84}, '{1024,  31,  64},
      '{1056,  17,  66}, '{1088, 171, 204}, '{1120,  67, 140}, '{1152,  35,  72},
      '{1184,  19,  74}, '{1216,  39,  76}, '{1248,  19,  78}, '{1280, 199, 240},
      '{1312,  21,  82}, '{1344, 211, 252}, '{1376,  21,  86}, '{1408,  43,  88},
      '{1440, 149,  60}, '{1472,  45,  92}, '{1504,  49, 846}, '{1536,  71,  48},
      '{1568,  13,  28}, '{1600,  17,  80}, '{1632,  25, 102}, '{1664, 183, 104},
      '{1696,  55, 954}, '{1728, 127,  96}, '{1760,  27, 110}, '{1792,  29, 112},
      '{1824,  29, 114}, '{1856,  57, 116}, '{1888,  45, 354}, '{1920,  31, 120},
      '{1952,  59, 610}, '{1984, 185, 124}, '{2016, 113, 420}, '{2048,  31,  64},
      '{2112,  17,  66}, '{2176, 171, 136}, '{2240, 209, 420}, '{2304, 253, 216},
      '{2368, 367, 444}, '{2432, 265, 456}, '{2496, 181, 468}, '{2560,  39,  80},
      '{2624,  27, 164}, '{2688, 127, 504}, '{2752, 143, 172}, '{2816,  43,  88},
      '{2880,  29, 300}, '{2944,  45,  92}, '{3008, 157, 188}, '{3072,  47,  96},
      '{3136,  13,  28}, '{3200, 111, 240}, '{3264, 443, 204}, '{3328,  51, 104},
      '{3392,  51, 212}, '{3456, 451, 192}, '{3520, 257, 220}, '{3584,  57, 336},
      '{3648, 313, 228}, '{3712, 271, 232}, '{3776, 179, 236}, '{3840, 331, 120},
      '{3904, 363, 244}, '{3968, 375, 248}, '{4032, 127, 168}, '{4096,  31,  64},
      '{4160,  33, 130}, '{4224,  43, 264}, '{4288,  33, 134}, '{4352, 477, 408},
      '{4416,  35, 138}, '{4480, 233, 280}, '{4544, 357, 142}, '{4608, 337, 480},
      '{4672,  37, 146}, '{4736,  71, 444}, '{4800,  71, 120}, '{4864,  37, 152},
      '{4928,  39, 462}, '{4992, 127, 234}, '{5056,  39, 158}, '{5120,  39,  80},
      '{5184,  31,  96}, '{5248, 113, 902}, '{5312,  41, 166}, '{5376, 251, 336},
      '{5440,  43, 170}, '{5504,  21,  86}, '{5568,  43, 174}, '{5632,  45, 176},
      '{5696,  45, 178}, '{5760, 161, 120}, '{5824,  89, 182}, '{5888, 323, 184},
      '{5952,  47, 186}, '{6016,  23,  94}, '{6080,  47, 190}, '{6144, 263, 480}
  };
  // verilog_format: on

  // table K step by range, as upper end and step
  localparam int STEP_RANGES = 4;
  localparam int STEP_TOP[STEP_RANGES] = '{512, 1024, 2048, 6144};
  localparam int STEP_SIZE[STEP_RANGES] = '{8, 16, 32, 64};

  // sweep descriptor, valid apart from K
  localparam int SWEEP_F1 = 3;
  localparam int SWEEP_F2 = 10;

  // build as read from BUILD
  int p_max;
  int l_max;

  function new(htd_env environment);
    super.new(environment);
  endfunction

  static function htd_test create(htd_env environment);
    htd_test_table test;
    test = new(environment);
    return test;
  endfunction

  task body();
    read_build();
    check_table();
    post_sweep();
    decode_table();
  endtask

  // ---------------------------------------------------------------------------
  // Post rules on K
  // ---------------------------------------------------------------------------

  // K alone against the post rules and the SISO count rule
  function bit k_accepted(int k);
    int length;
    if (k < 40 || k > p_max * l_max || k % 8 != 0) return 1'b0;
    for (int p = 16; p >= 1; p /= 2) begin
      if (p > p_max || k % p != 0) continue;
      length = k / p;
      if (length % 2 == 0 && length >= 32) return length <= l_max;
    end
    return 1'b0;
  endfunction

  function string verdict(bit accepted);
    if (accepted) return "accepted";
    return "refused";
  endfunction

  task read_build();
    bit [31:0] value;
    bit        err;
    env.read_reg(REG_BUILD, value, err);
    p_max = int'(value[7:0]);
    l_max = int'(value[19:8]);
    check(!err && p_max == build_p_max && l_max == build_l_max, $sformatf(
          "BUILD reads %08h (PMAX %0d LMAX %0d), testbench has PMAX %0d LMAX %0d",
          value,
          p_max,
          l_max,
          build_p_max,
          build_l_max
          ));
    info($sformatf("build PMAX %0d LMAX %0d, K_MAX %0d", p_max, l_max, p_max * l_max));
  endtask

  // ---------------------------------------------------------------------------
  // Table entries
  // ---------------------------------------------------------------------------

  // Each K follows the step of its range, and each (K, f1, f2) is checked as
  // a permutation both here and in the model, so a mistyped entry fails.
  task check_table();
    int k;
    int f1;
    int f2;
    int expected_k;
    int range_index;
    bit ok;
    int bad;

    bad         = 0;
    expected_k  = 40;
    range_index = 0;
    for (int i = 0; i < TABLE_SIZE; i++) begin
      k = LTE_QPP[i][0];
      f1 = LTE_QPP[i][1];
      f2 = LTE_QPP[i][2];
      ok = k == expected_k && f1 % 2 == 1 && f2 % 2 == 0 && f1 < k && f2 < k &&
          qpp_is_perm_sv(k, f1, f2) && htd_qpp_is_perm(k, f1, f2) != 0;
      check(ok, $sformatf(
            "table entry %0d (K=%0d f1=%0d f2=%0d): expected K=%0d, odd f1, even f2, a permutation",
            i + 1,
            k,
            f1,
            f2,
            expected_k
            ));
      if (!ok) bad++;
      if (k >= STEP_TOP[range_index] && range_index < STEP_RANGES - 1) range_index++;
      expected_k = k + STEP_SIZE[range_index];
    end
    check(LTE_QPP[TABLE_SIZE-1][0] == 6144, "table does not end at K = 6144");
    info($sformatf("%0d table entries checked, %0d bad", TABLE_SIZE, bad));
  endtask

  // ---------------------------------------------------------------------------
  // Post-only sweep of every multiple of 8
  // ---------------------------------------------------------------------------

  task write_sweep_desc();
    bit err;
    env.write_reg(REG_DESC_F1, SWEEP_F1, err);
    check(!err, "sweep: DESC_F1 write got PSLVERR");
    env.write_reg(REG_DESC_F2, SWEEP_F2, err);
    check(!err, "sweep: DESC_F2 write got PSLVERR");
    env.write_reg(REG_DESC_CTRL, env.ctrl_value(1, 16, 1'b0), err);
    check(!err, "sweep: DESC_CTRL write got PSLVERR");
    env.write_reg(REG_DESC_POLY, 32'(POLY_CRC24A), err);
    check(!err, "sweep: DESC_POLY write got PSLVERR");
  endtask

  // An accepted post waits for input that never comes. The scoreboard holds
  // it until the next reset, so o_llr_tready high is expected meanwhile.
  function void hold_job(int k, int tag);
    htd_job job;
    job = new();
    job.set_desc(k, 1, 16, 1'b0, POLY_CRC24A, CHAN_ZERO, 0);
    job.qpp_kind = QPP_FIXED;
    job.f1       = SWEEP_F1;
    job.f2       = SWEEP_F2;
    job.tag      = tag;
    job.accepted = 1'b1;
    env.scoreboard.add_job(job);
  endfunction

  // No input is sent, so accepted jobs stay in the queue and in ingest. A
  // reset after every fourth acceptance empties them, so no post meets a
  // full queue and every refusal is a verdict on K alone.
  task post_sweep();
    bit    [31:0] error_value;
    bit    [31:0] expected_error;
    bit    [31:0] tag_value;
    bit           err;
    bit           expected;
    bit           accepted;
    int           tag;
    int           held;
    int           accepted_count;
    int           refused_count;
    int           wrong;
    string        refused_line;
    int           line_count;

    tag            = 0;
    held           = 0;
    accepted_count = 0;
    refused_count  = 0;
    wrong          = 0;
    refused_line   = "";
    line_count     = 0;
    write_sweep_desc();

    for (int k = 40; k <= 6144; k += 8) begin
      expected = k_accepted(k);
      check(expected == k_valid(k), $sformatf(
            "sweep K=%0d: rule of this test gives %0d, testbench k_valid gives %0d",
            k,
            expected,
            k_valid(
                k
            )
            ));

      env.write_reg(REG_DESC_K, k, err);
      check(!err, $sformatf("sweep K=%0d: DESC_K write got PSLVERR", k));
      env.write_reg(REG_POST, 32'h1, err);
      accepted = !err;
      check(accepted == expected, $sformatf(
            "sweep K=%0d: post %s, specification says %s", k, verdict(accepted), verdict(expected)
            ));
      if (accepted != expected) wrong++;

      // INVALID on a refusal, nothing else
      expected_error = accepted ? 32'h0 : 32'(1 << ERR_INVALID);
      env.read_reg(REG_ERROR, error_value, err);
      check(!err && error_value == expected_error, $sformatf(
            "sweep K=%0d: ERROR reads %08h, expected %08h", k, error_value, expected_error));
      if (error_value != 0) env.write_reg(REG_ERROR, 32'h3F, err);

      env.read_reg(REG_NEXT_TAG, tag_value, err);
      check(!err && tag_value == 32'((tag + int'(accepted)) % 256), $sformatf(
            "sweep K=%0d: NEXT_TAG reads %0d, expected %0d",
            k,
            tag_value,
            (tag + int'(accepted)) % 256
            ));

      if (accepted) begin
        hold_job(k, tag);
        tag = (tag + 1) % 256;
        accepted_count++;
        held++;
      end else begin
        refused_count++;
        refused_line = {refused_line, $sformatf(" %0d", k)};
        line_count++;
        if (line_count == 16) begin
          info({"sweep refused K:", refused_line});
          refused_line = "";
          line_count   = 0;
        end
      end

      // reset drops the jobs that were accepted
      if (held == QUEUE_DEPTH) begin
        env.reset_dut(4);
        write_sweep_desc();
        tag  = 0;
        held = 0;
      end
    end
    if (line_count > 0) info({"sweep refused K:", refused_line});

    env.reset_dut(4);
    info($sformatf(
         "sweep of %0d multiples of 8 from 40 to 6144: %0d accepted, %0d refused, %0d against the specification",
         accepted_count + refused_count,
         accepted_count,
         refused_count,
         wrong
         ));
  endtask

  // ---------------------------------------------------------------------------
  // Decode of every table entry
  // ---------------------------------------------------------------------------

  // ITER alternates between 1 and 2, every fourth block carries random LLRs
  // and the others AWGN, and every third block has early stop enabled. The
  // Eb/N0 range of 2 to 5 dB gives both CRC passes and failures after so
  // few iterations.
  function htd_job table_job(int index);
    htd_job job;
    int     mode;
    bit     esen;
    job  = new();
    mode = (index % 4 == 3) ? CHAN_RANDOM : CHAN_AWGN;
    esen = index % 3 == 0;
    job.set_desc(LTE_QPP[index][0], 1 + index % 2, env.rng.range(6, 16), esen,
                 (index % 2 == 0) ? POLY_CRC24A : POLY_CRC24B, mode, env.rng.range(200, 500));
    job.qpp_kind  = QPP_FIXED;
    job.f1        = LTE_QPP[index][1];
    job.f2        = LTE_QPP[index][2];
    job.chan_seed = env.rng.next32();
    env.prepare(job);
    return job;
  endfunction

  // Only this test posts, so the level can only fall between the QUEUE read
  // and the post, and a valid descriptor must then be accepted.
  task post_with_room(htd_job job, output bit accepted);
    bit [31:0] level;
    bit        err;
    forever begin
      env.read_reg(REG_QUEUE, level, err);
      if (err || level > QUEUE_DEPTH)
        note_fail($sformatf("QUEUE reads %0d (PSLVERR %0d) before %s", level, err, job.name()));
      if (level < QUEUE_DEPTH || stop_requested) break;
      env.sys.wait_cycles(16);
    end
    env.post(job, accepted);
    if (accepted) env.llr.push(job);
  endtask

  task decode_table();
    htd_job jobs          [$];
    htd_job job;
    int     refused       [$];
    bit     accepted;
    bit     model_accepts;
    int     decoded;
    int     mismatched;
    int     failed_before;
    int     full_before;
    string  refused_text;

    set_traffic(50, 900);
    failed_before = n_failed;
    full_before   = env.full_refusals;
    for (int i = 0; i < TABLE_SIZE; i++) begin
      job = table_job(i);

      // the model's verdict on the descriptor
      htd_model_run(job.model_id, job.iter, job.scale, int'(job.esen), int'(job.poly), 0,
                    int'(build_compress), int'(build_early_stop));
      model_accepts = htd_model_cause(job.model_id) >= 0;
      check(model_accepts == k_accepted(job.k), $sformatf(
            "table K=%0d: model %s, rule of this test %s",
            job.k,
            verdict(
                model_accepts
            ),
            verdict(
                k_accepted(job.k)
            )
            ));

      post_with_room(job, accepted);
      check(accepted == model_accepts, $sformatf(
            "table %s: post %s, model %s", job.name(), verdict(accepted), verdict(model_accepts)));
      if (accepted) begin
        jobs.push_back(job);
      end else begin
        refused.push_back(job.k);
        job.release_block();
      end
    end
    env.wait_idle();

    decoded = 0;
    foreach (jobs[i]) if (jobs[i].checked) decoded++;
    check(decoded == jobs.size(), $sformatf(
          "%0d of %0d accepted table blocks returned a status", decoded, jobs.size()));
    check(env.full_refusals == full_before, $sformatf(
          "%0d table posts refused as full with room in the queue", env.full_refusals - full_before
          ));
    mismatched   = n_failed - failed_before;

    refused_text = "";
    foreach (refused[i]) refused_text = {refused_text, $sformatf(" %0d", refused[i])};
    info($sformatf(
         "%0d table entries posted: %0d accepted, %0d refused, %0d decoded, %0d failed checks",
         TABLE_SIZE,
         jobs.size(),
         refused.size(),
         decoded,
         mismatched
         ));
    info({"table refused K:", refused.size() == 0 ? " none" : refused_text});
    env.report_stats();
    info($sformatf("table decoded by cycle %0d", env.sys.now()));
  endtask

endclass
