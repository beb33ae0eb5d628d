// -----------------------------------------------------------------------------
// tb_model_dpi.sv : DPI-C imports of the reference model
// -----------------------------------------------------------------------------

module tb_model_dpi;

  // ---------------------------------------------------------------------------
  // Imports
  // ---------------------------------------------------------------------------

  import "DPI-C" function int htd_chan_block(
    input int  k,
    input int  f1,
    input int  f2,
    input int  poly,
    input int  seed,
    input real ebn0_db,
    input int  mode
  );
  import "DPI-C" function int htd_blk_beats(input int id);
  import "DPI-C" function void htd_blk_get_beat(
    input  int        id,
    input  int        idx,
    output bit [95:0] data
  );
  import "DPI-C" function void htd_blk_set_beat(
    input int        id,
    input int        idx,
    input bit [95:0] data
  );
  import "DPI-C" function int htd_blk_info_bit(
    input int id,
    input int pos
  );
  import "DPI-C" function void htd_model_run(
    input int id,
    input int iter_limit,
    input int scale,
    input int es_en,
    input int poly,
    input int abort_after_half,
    input int compress_en,
    input int early_stop_en,
    input int p_max,
    input int l_max
  );
  import "DPI-C" function int htd_model_halves(input int id);
  import "DPI-C" function int htd_model_cause(input int id);
  import "DPI-C" function int htd_model_crc_checked(input int id);
  import "DPI-C" function int htd_model_crc_pass(input int id);
  import "DPI-C" function int htd_model_word(
    input int id,
    input int w
  );
  import "DPI-C" function int htd_qpp_random(
    input  int k,
    input  int seed,
    output int f1,
    output int f2
  );
  import "DPI-C" function int htd_qpp_is_perm(
    input int k,
    input int f1,
    input int f2
  );
  import "DPI-C" function void htd_blk_free(input int id);

  // ---------------------------------------------------------------------------
  // Fixed values
  // ---------------------------------------------------------------------------

  localparam int LANE_W = 6;
  localparam int CRC24A = 32'h0086_4cfb;
  localparam int SEED_BLOCK = 32'h0000_51de;
  localparam int SEED_QPP = 32'h0000_0a9b;
  localparam int MODE_NOISE = 2;
  localparam int MODE_ERASURE = 1;
  localparam int MODE_RANDOM = 3;
  localparam int CAUSE_LIMIT = 0;
  localparam int CAUSE_EARLY = 1;
  localparam int CAUSE_ABORT = 2;
  localparam int K_SMALL = 40;
  localparam int K_LARGE = 6144;
  localparam int K_PAIR = 128;
  localparam int K_OVER = 136;
  localparam int K_LONG = 1000;
  localparam int P_MAX_FULL = 16;
  localparam int L_MAX_FULL = 384;
  localparam int P_MAX_LAYOUT = 2;
  localparam int L_MAX_LAYOUT = 64;

  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  function automatic int lane(input bit [95:0] data, input int n);
    return int'($signed(data[n*LANE_W+:LANE_W]));
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  initial begin
    int        id;
    int        f1;
    int        f2;
    int        wrong;
    int        word;
    bit [95:0] beat;
    bit [95:0] back;
    int        layout_words[4];

    // interleaver
    check(htd_qpp_is_perm(K_SMALL, 3, 10) == 1, "K=40 f1=3 f2=10 is a permutation");
    check(htd_qpp_is_perm(K_SMALL, 2, 10) == 0, "K=40 f1=2 f2=10 is not a permutation");
    check(htd_qpp_random(K_LARGE, SEED_QPP, f1, f2) == 1, "random QPP at K=6144");
    check(f1 % 2 == 1 && f2 % 2 == 0 && f1 < K_LARGE && f2 < K_LARGE, "random QPP field rules");
    check(htd_qpp_is_perm(K_LARGE, f1, f2) == 1, "random QPP is a permutation");

    // noiseless block: beats carry +-31 of the info bits
    id = htd_chan_block(K_SMALL, 3, 10, CRC24A, SEED_BLOCK, 0.0, MODE_NOISE);
    check(id > 0, "block handle");
    check(htd_blk_beats(id) == 10, "K=40 takes ten beats");
    wrong = 0;
    for (int pos = 0; pos < K_SMALL; pos++) begin
      htd_blk_get_beat(id, pos / 16, beat);
      if (lane(beat, pos % 16) != (htd_blk_info_bit(id, pos) != 0 ? -31 : 31)) wrong++;
    end
    check(wrong == 0, "systematic lanes follow the info bits");

    // decode with early stop
    htd_model_run(id, 4, 12, 1, CRC24A, 0, 1, 1, P_MAX_FULL, L_MAX_FULL);
    check(htd_model_halves(id) == 1, "noiseless block stops after half 1");
    check(htd_model_cause(id) == CAUSE_EARLY, "cause early stop");
    check(htd_model_crc_checked(id) == 1 && htd_model_crc_pass(id) == 1, "CRC checked and passed");
    wrong = 0;
    for (int w = 0; w < 2; w++) begin
      word = htd_model_word(id, w);
      for (int b = 0; b < 32; b++) begin
        if (32 * w + b < K_SMALL && word[b] != (htd_blk_info_bit(id, 32 * w + b) != 0)) wrong++;
        if (32 * w + b >= K_SMALL && word[b]) wrong++;
      end
    end
    check(wrong == 0, "output words hold the info bits");
    word = htd_model_word(id, 2);
    check(int'(word[12:8]) == 1 && int'(word[14:13]) == CAUSE_EARLY && int'(word[30:18]) == K_SMALL,
          "status word fields");

    // erase every beat, then abort after half 1
    for (int i = 0; i < htd_blk_beats(id); i++) htd_blk_set_beat(id, i, '0);
    htd_blk_get_beat(id, 0, back);
    check(back == '0, "beat override read back");
    htd_model_run(id, 4, 12, 0, 0, 1, 0, 0, P_MAX_FULL, L_MAX_FULL);
    check(htd_model_halves(id) == 1 && htd_model_cause(id) == CAUSE_ABORT, "abort after half 1");
    check(htd_model_word(id, 0) == 0 && htd_model_word(id, 1) == 0,
          "erased block decodes to zeros");
    htd_blk_free(id);

    // erasure block from the channel
    id = htd_chan_block(K_LARGE, 263, 480, CRC24A, SEED_BLOCK, 0.0, MODE_ERASURE);
    htd_blk_get_beat(id, 1152, beat);
    check(htd_blk_beats(id) == 1153 && beat == '0, "K=6144 erasure block");
    htd_blk_free(id);

    // segmentation follows the array size
    check(htd_qpp_random(K_PAIR, SEED_QPP, f1, f2) == 1, "random QPP at K=128");
    id = htd_chan_block(K_PAIR, f1, f2, 0, SEED_BLOCK, 0.0, MODE_RANDOM);
    htd_model_run(id, 1, 16, 0, 0, 0, 1, 1, P_MAX_LAYOUT, L_MAX_LAYOUT);
    check(htd_model_halves(id) == 2 && htd_model_cause(id) == CAUSE_LIMIT, "K=128 on two SISOs");
    foreach (layout_words[w]) layout_words[w] = htd_model_word(id, w);
    htd_model_run(id, 1, 16, 0, 0, 0, 1, 1, P_MAX_FULL, L_MAX_FULL);
    wrong = 0;
    foreach (layout_words[w]) if (htd_model_word(id, w) != layout_words[w]) wrong++;
    check(wrong > 0, "two segments of 64 decode like four of 32");
    htd_blk_free(id);

    // validity against K_MAX and L_MAX
    id = htd_chan_block(K_OVER, 1, 34, 0, SEED_BLOCK, 0.0, MODE_RANDOM);
    htd_model_run(id, 1, 16, 0, 0, 0, 1, 1, P_MAX_LAYOUT, L_MAX_LAYOUT);
    check(htd_model_cause(id) == -1, "K=136 above K_MAX of 128 decoded");
    htd_model_run(id, 1, 16, 0, 0, 0, 1, 1, P_MAX_FULL, L_MAX_FULL);
    check(htd_model_cause(id) == CAUSE_LIMIT, "K=136 refused on the full array");
    htd_blk_free(id);
    id = htd_chan_block(K_LONG, 3, 10, 0, SEED_BLOCK, 0.0, MODE_RANDOM);
    htd_model_run(id, 1, 16, 0, 0, 0, 1, 1, P_MAX_FULL, L_MAX_LAYOUT);
    check(htd_model_cause(id) == -1, "K=1000 with segments of 250 above L_MAX 64 decoded");
    htd_model_run(id, 1, 16, 0, 0, 0, 1, 1, P_MAX_FULL, L_MAX_FULL);
    check(htd_model_cause(id) == CAUSE_LIMIT, "K=1000 refused on the full array");
    htd_model_run(id, 1, 16, 0, 0, 0, 1, 1, 3, L_MAX_FULL);
    check(htd_model_cause(id) == -1, "P_MAX 3 taken as an array size");
    htd_blk_free(id);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
