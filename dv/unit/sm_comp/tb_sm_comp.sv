// -----------------------------------------------------------------------------
// tb_sm_comp.sv : compressor and restorer unit testbench
// -----------------------------------------------------------------------------

module tb_sm_comp;
  import htd_pkg::*;

  // ===========================================================================
  // Seeds and sizes
  // ===========================================================================

  localparam int unsigned SEED_WIDTH_CLASSES = 32'h5157_0001;
  localparam int unsigned SEED_SPREAD = 32'h5157_0002;
  localparam int unsigned SEED_UNIFORM = 32'h5157_0003;
  localparam int unsigned SEED_RESET = 32'h5157_0004;
  localparam int unsigned SEED_VALID_GAPS = 32'h5157_0005;

  localparam int PER_WIDTH_CLASS = 2000;
  localparam int SPREAD_VECTORS = 20000;
  localparam int UNIFORM_VECTORS = 10000;
  localparam int RESET_ROUNDS = 20;
  localparam int MAX_SPREAD = 511;
  localparam int MODULUS = 1 << SM_W;
  localparam int DIFFS = NSTATE - 1;

  // ===========================================================================
  // Clock, reset and devices under test
  // ===========================================================================

  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  sm_vec_t                 in_vec;

  logic                    cmp_valid;
  logic    [SMW_CMP_W-1:0] cmp_word;
  logic                    cmp_res_valid;
  sm_vec_t                 cmp_res_vec;

  logic                    raw_valid;
  logic    [SMW_RAW_W-1:0] raw_word;
  logic                    raw_res_valid;
  sm_vec_t                 raw_res_vec;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  htd_sm_compress #(
    .COMPRESS_EN(1'b1)
  ) u_cmp_compress (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_valid(in_valid),
    .i_vec  (in_vec),
    .o_valid(cmp_valid),
    .o_word (cmp_word)
  );

  htd_sm_restore #(
    .COMPRESS_EN(1'b1)
  ) u_cmp_restore (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_valid(cmp_valid),
    .i_word (cmp_word),
    .o_valid(cmp_res_valid),
    .o_vec  (cmp_res_vec)
  );

  htd_sm_compress #(
    .COMPRESS_EN(1'b0)
  ) u_raw_compress (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_valid(in_valid),
    .i_vec  (in_vec),
    .o_valid(raw_valid),
    .o_word (raw_word)
  );

  htd_sm_restore #(
    .COMPRESS_EN(1'b0)
  ) u_raw_restore (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_valid(raw_valid),
    .i_word (raw_word),
    .o_valid(raw_res_valid),
    .o_vec  (raw_res_vec)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef int diff_t[DIFFS];

  function automatic int signed10(input int value);
    int wrapped;
    wrapped = ((value % MODULUS) + MODULUS) % MODULUS;
    return (wrapped >= MODULUS / 2) ? wrapped - MODULUS : wrapped;
  endfunction

  function automatic diff_t rotate(input sm_vec_t vec);
    diff_t diff;
    for (int i = 1; i < NSTATE; i++) begin
      diff[i-1] = signed10(int'(vec[i]) - int'(vec[0]));
    end
    return diff;
  endfunction

  // smallest signed width holding every difference, found by trying each
  function automatic int ref_width(input diff_t diff);
    for (int width = 1; width <= SM_W; width++) begin
      bit fits;
      fits = 1'b1;
      foreach (diff[i]) begin
        if (diff[i] < -(1 << (width - 1)) || diff[i] > (1 << (width - 1)) - 1) begin
          fits = 1'b0;
        end
      end
      if (fits) begin
        return width;
      end
    end
    return SM_W;
  endfunction

  function automatic int ref_shift(input diff_t diff);
    int width;
    width = ref_width(diff);
    return (width > SM_TBW) ? width - SM_TBW : 0;
  endfunction

  // division rounding toward minus infinity
  function automatic int floor_div(input int value, input int divisor);
    if (value >= 0) begin
      return value / divisor;
    end
    return -((-value + divisor - 1) / divisor);
  endfunction

  function automatic logic [SMW_CMP_W-1:0] ref_compress(input sm_vec_t vec);
    diff_t                 diff;
    int                    shift;
    int                    quant;
    logic  [SMW_CMP_W-1:0] word;
    diff  = rotate(vec);
    shift = ref_shift(diff);
    word  = '0;
    for (int i = 0; i < DIFFS; i++) begin
      quant = floor_div(diff[i], 1 << shift);
      if (quant < -(1 << (SM_TBW - 1)) || quant >= (1 << (SM_TBW - 1))) begin
        $fatal(1, "reference: quantised difference %0d does not fit", quant);
      end
      word[i*SM_TBW+:SM_TBW] = SM_TBW'(quant);
    end
    word[SMW_CMP_W-1-:SHIFT_W] = SHIFT_W'(shift);
    return word;
  endfunction

  function automatic sm_vec_t ref_restore(input logic [SMW_CMP_W-1:0] word);
    sm_vec_t vec;
    int      shift;
    int      quant;
    shift  = int'(word[SMW_CMP_W-1-:SHIFT_W]);
    vec[0] = '0;
    for (int i = 1; i < NSTATE; i++) begin
      quant  = int'($signed(word[(i-1)*SM_TBW+:SM_TBW]));
      vec[i] = SM_W'(signed10(quant * (1 << shift)));
    end
    return vec;
  endfunction

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  typedef struct {
    int      id;
    longint  cycle;
    sm_vec_t vec;
  } entry_t;

  longint cycle;
  int     vectors;
  int     protocol_errors;
  bit     failed_ids      [int];
  entry_t cmp_queue       [$];
  entry_t cmp_res_queue   [$];
  entry_t raw_queue       [$];
  entry_t raw_res_queue   [$];
  string  phase;

  function automatic void fail(input int id, input string what);
    if (failed_ids.size() < 20) begin
      $display("FAIL [%s] vector %0d: %s", phase, id, what);
    end
    failed_ids[id] = 1'b1;
  endfunction

  function automatic void protocol_error(input string what);
    if (protocol_errors < 20) begin
      $display("FAIL [%s] cycle %0d: %s", phase, cycle, what);
    end
    protocol_errors++;
  endfunction

  // pops the expected entry of an output stage and checks its latency
  function automatic bit take(ref entry_t queue[$], input bit valid, input longint latency,
                              input string stage, output entry_t entry);
    if (!valid) begin
      if (queue.size() != 0 && queue[0].cycle + latency <= cycle) begin
        protocol_error($sformatf("%s output missing", stage));
        void'(queue.pop_front());
      end
      return 1'b0;
    end
    if (queue.size() == 0) begin
      protocol_error($sformatf("%s output without input", stage));
      return 1'b0;
    end
    entry = queue.pop_front();
    if (entry.cycle + latency != cycle) begin
      fail(entry.id, $sformatf("%s latency %0d", stage, cycle - entry.cycle));
    end
    return 1'b1;
  endfunction

  function automatic void check_compressed_word();
    entry_t                 entry;
    logic   [SMW_CMP_W-1:0] expected;
    if (take(cmp_queue, cmp_valid, 1, "compressor", entry)) begin
      expected = ref_compress(entry.vec);
      if (cmp_word !== expected) begin
        fail(entry.id, $sformatf("word %h, expected %h", cmp_word, expected));
      end
    end
  endfunction

  function automatic void check_restored_vector();
    entry_t  entry;
    sm_vec_t expected;
    diff_t   original;
    diff_t   restored;
    int      shift;
    int      loss;
    if (take(cmp_res_queue, cmp_res_valid, 2, "restorer", entry)) begin
      expected = ref_restore(ref_compress(entry.vec));
      if (cmp_res_vec !== expected) begin
        fail(entry.id, $sformatf("restored %h, expected %h", cmp_res_vec, expected));
      end

      // differences to state 0 are kept, exactly or within one shift step
      original = rotate(entry.vec);
      restored = rotate(cmp_res_vec);
      shift    = ref_shift(original);
      if (cmp_res_vec[0] !== '0) begin
        fail(entry.id, "restored state 0 is not zero");
      end
      for (int i = 0; i < DIFFS; i++) begin
        loss = original[i] - restored[i];
        if (shift == 0 ? loss != 0 : (loss < 0 || loss >= (1 << shift))) begin
          fail(entry.id, $sformatf(
               "difference %0d: %0d restored as %0d", i + 1, original[i], restored[i]));
        end
      end
    end
  endfunction

  function automatic void check_raw_build();
    entry_t entry;
    if (take(raw_queue, raw_valid, 1, "raw compressor", entry)) begin
      if (raw_word !== SMW_RAW_W'(entry.vec)) begin
        fail(entry.id, $sformatf("raw word %h, expected %h", raw_word, entry.vec));
      end
    end
    if (take(raw_res_queue, raw_res_valid, 2, "raw restorer", entry)) begin
      if (raw_res_vec !== entry.vec) begin
        fail(entry.id, $sformatf("raw restored %h, expected %h", raw_res_vec, entry.vec));
      end
    end
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned random_state;
  int unsigned gap_state;

  function automatic int unsigned xorshift(input int unsigned state);
    int unsigned next;
    next = state ^ (state << 13);
    next = next ^ (next >> 17);
    return next ^ (next << 5);
  endfunction

  function automatic int unsigned next_random();
    random_state = xorshift(random_state);
    return random_state;
  endfunction

  function automatic sm_vec_t random_vector();
    return sm_vec_t'({next_random(), next_random(), next_random()});
  endfunction

  function automatic int random_range(input int low, input int high);
    return low + int'(next_random() % unsigned'(high - low + 1));
  endfunction

  function automatic sm_vec_t from_diffs(input int base, input diff_t diff);
    sm_vec_t vec;
    vec[0] = SM_W'(base);
    for (int i = 1; i < NSTATE; i++) begin
      vec[i] = SM_W'(base + diff[i-1]);
    end
    return vec;
  endfunction

  // Outputs are sampled and inputs driven on the falling edge. Vectors
  // driven while reset is asserted are not expected at the outputs.
  task automatic step(input bit valid, input sm_vec_t vec, input bit reset = 1'b0);
    entry_t entry;
    @(negedge clk);
    cycle++;
    if (!rst_n) begin
      if (cmp_valid || cmp_res_valid || raw_valid || raw_res_valid) begin
        protocol_error("output valid after a reset cycle");
      end
    end else begin
      check_compressed_word();
      check_restored_vector();
      check_raw_build();
    end

    rst_n = !reset;
    if (reset) begin
      cmp_queue.delete();
      cmp_res_queue.delete();
      raw_queue.delete();
      raw_res_queue.delete();
    end
    in_valid = valid;
    in_vec   = valid ? vec : random_vector();
    if (valid && !reset) begin
      entry = '{id: vectors, cycle: cycle, vec: vec};
      vectors++;
      cmp_queue.push_back(entry);
      cmp_res_queue.push_back(entry);
      raw_queue.push_back(entry);
      raw_res_queue.push_back(entry);
    end
  endtask

  task automatic send(input sm_vec_t vec);
    step(1'b1, vec);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) step(1'b0, '0);
  endtask

  // sends after a random idle cycle now and then
  task automatic send_gapped(input sm_vec_t vec);
    gap_state = xorshift(gap_state);
    if (gap_state % 4 == 0) begin
      idle(1);
    end
    send(vec);
  endtask

  task automatic run_single_difference();
    diff_t diff;
    phase = "single difference";
    for (int i = 0; i < DIFFS; i++) begin
      for (int value = -MODULUS / 2; value < MODULUS / 2; value++) begin
        diff    = '{default: 0};
        diff[i] = value;
        send(from_diffs((value * 37 + i * 101) & (MODULUS - 1), diff));
      end
    end
  endtask

  // every position of state 0 on the circle under a few fixed patterns
  task automatic run_circle();
    diff_t patterns[4];
    phase       = "state 0 on the circle";
    patterns[0] = '{511, -1, 0, 255, -256, 17, -511};
    patterns[1] = '{127, -128, 64, -1, 0, 100, -100};
    patterns[2] = '{128, -129, 3, -3, 0, 1, -1};
    patterns[3] = '{-5, -60, -300, -1, -2, -400, -7};
    foreach (patterns[p]) begin
      for (int base = 0; base < MODULUS; base++) begin
        send(from_diffs(base, patterns[p]));
      end
    end
  endtask

  // every width from 1 to 10, with the widest difference of either sign
  task automatic run_width_classes();
    diff_t diff;
    int    low;
    int    high;
    int    widest;
    phase        = "width classes";
    random_state = SEED_WIDTH_CLASSES;
    for (int width = 1; width <= SM_W; width++) begin
      low  = -(1 << (width - 1));
      high = (1 << (width - 1)) - 1;
      repeat (PER_WIDTH_CLASS) begin
        foreach (diff[i]) begin
          diff[i] = random_range(low, high);
        end
        widest = random_range(0, DIFFS - 1);
        if (width == 1) begin
          diff[widest] = random_range(-1, 0);
        end else if (next_random() % 2 == 0) begin
          diff[widest] = random_range(low, low / 2 - 1);
        end else begin
          diff[widest] = random_range(high / 2 + 1, high);
        end
        send_gapped(from_diffs(random_range(0, MODULUS - 1), diff));
      end
    end
  endtask

  // metrics on an arc of the circle, spread up to half the modulus
  task automatic run_spread();
    sm_vec_t vec;
    int      spread;
    int      base;
    int      low_state;
    int      high_state;
    phase        = "spread";
    random_state = SEED_SPREAD;
    repeat (SPREAD_VECTORS) begin
      spread     = random_range(0, MAX_SPREAD);
      base       = random_range(0, MODULUS - 1);
      low_state  = random_range(0, NSTATE - 1);
      high_state = random_range(0, NSTATE - 1);
      for (int s = 0; s < NSTATE; s++) begin
        vec[s] = SM_W'(base + random_range(0, spread));
      end
      vec[low_state]  = SM_W'(base);
      vec[high_state] = SM_W'(base + spread);
      send_gapped(vec);
    end
  endtask

  task automatic run_uniform();
    phase        = "uniform";
    random_state = SEED_UNIFORM;
    repeat (UNIFORM_VECTORS) begin
      send_gapped(random_vector());
    end
  endtask

  // reset in mid-traffic, then a vector in the first cycle after it
  task automatic run_reset();
    int traffic;
    int held;
    phase        = "reset";
    random_state = SEED_RESET;
    repeat (RESET_ROUNDS) begin
      traffic = random_range(1, 6);
      held    = random_range(1, 3);
      repeat (traffic) send(random_vector());
      repeat (held) step(next_random() % 2 == 0, random_vector(), 1'b1);
      send(random_vector());
    end
    idle(3);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int failed;
    int in_flight;
    cycle           = 0;
    vectors         = 0;
    protocol_errors = 0;
    gap_state       = SEED_VALID_GAPS;
    phase           = "first reset";
    rst_n           = 1'b0;
    in_valid        = 1'b0;
    in_vec          = '0;
    repeat (2) step(1'b1, '1, 1'b1);

    run_single_difference();
    run_circle();
    run_width_classes();
    run_spread();
    run_uniform();
    idle(3);
    run_reset();

    in_flight = cmp_queue.size() + cmp_res_queue.size() + raw_queue.size() + raw_res_queue.size();
    if (in_flight != 0) begin
      protocol_error($sformatf("%0d outputs missing at the end", in_flight));
    end
    failed = failed_ids.size() + protocol_errors;
    $display("%0d passed, %0d failed", vectors - failed_ids.size(), failed);
    if (failed != 0) begin
      $fatal(1, "tb_sm_comp: %0d failures", failed);
    end
    $finish;
  end

endmodule
