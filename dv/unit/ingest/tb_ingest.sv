// -----------------------------------------------------------------------------
// tb_ingest.sv : ingest and LLR buffer unit testbench
// -----------------------------------------------------------------------------

module tb_ingest #(
  parameter bit EARLY_STOP_EN = 1'b1
);
  import htd_pkg::*;

  // ===========================================================================
  // Seeds and limits
  // ===========================================================================

  localparam int unsigned SEED_RATE_FREE = 32'h1A6E_0001;
  localparam int unsigned SEED_RATE_DECODE = 32'h1A6E_0002;
  localparam int unsigned SEED_SMALL_BLOCKS = 32'h1A6E_0003;
  localparam int unsigned SEED_FRAMING = 32'h1A6E_0004;
  localparam int unsigned SEED_RANDOM_MIX = 32'h1A6E_0005;
  localparam int unsigned SEED_RESET_TRAFFIC = 32'h1A6E_0006;
  localparam int unsigned SEED_SEGMENT_PHASES = 32'h1A6E_0007;
  localparam int unsigned SEED_RING_ROOM = 32'h1A6E_0008;

  // load of one K = 6144 block, first beat to loaded context
  localparam int LOAD_LIMIT_FREE = 1160;
  localparam int LOAD_LIMIT_DECODE = 1600;

  localparam int RANDOM_JOBS = 120;
  localparam int SMALL_JOBS = 80;
  localparam int PHASE_JOBS = 60;
  localparam int RING_JOBS = 12;
  localparam int MAX_REPORTS = 20;
  localparam int SEGMENT_ROWS = (L_MAX + LANES - 1) / LANES;

  // tail beat lanes of x and z per decoder and termination step
  localparam int X_LANE[2][3] = '{'{0, 8, 5}, '{2, 10, 7}};
  localparam int Z_LANE[2][3] = '{'{4, 1, 9}, '{6, 3, 11}};

  typedef enum int {
    FAULT_NONE,
    FAULT_EARLY_TLAST,
    FAULT_EARLY_TUSER,
    FAULT_MISSING_TLAST,
    FAULT_JUNK_BEFORE
  } fault_e;

  typedef enum int {
    BUSY_VERIFY_ONLY,
    BUSY_DECODE,
    BUSY_RANDOM
  } busy_e;

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int pick(ref int unsigned state, input int low, input int high);
    return low + int'(next_random(state) % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(ref int unsigned state, input int percent);
    return (next_random(state) % 100) < unsigned'(percent);
  endfunction

  // ===========================================================================
  // Block sizes and reference arithmetic
  // ===========================================================================

  // SISO count of the segmentation rule, or 0 when K has none
  function automatic int siso_count(input int k);
    for (int p = P_MAX; p >= 1; p = p / 2) begin
      if ((k % p == 0) && ((k / p) % 2 == 0) && (k / p >= L_MIN) && (k / p <= L_MAX)) begin
        return p;
      end
    end
    return 0;
  endfunction

  function automatic logic [LLR_W-1:0] clip(input logic [LLR_W-1:0] value);
    return (value == LLR_W'(-32)) ? LLR_W'(-31) : value;
  endfunction

  // x^exponent mod g by long division of the bit string 1 0...0
  function automatic logic [CRC_W-1:0] power_mod(input int exponent, input logic [CRC_W-1:0] poly);
    logic [CRC_W:0] remainder;
    remainder = '0;
    for (int bit_index = 0; bit_index <= exponent; bit_index++) begin
      remainder = {remainder[CRC_W-1:0], (bit_index == 0)};
      if (remainder[CRC_W]) begin
        remainder = remainder ^ {1'b1, poly};
      end
    end
    return remainder[CRC_W-1:0];
  endfunction

  // backward metric at position K from the three termination steps
  function automatic logic [SM_W-1:0] tail_metric(input int start, input int x_llr[3],
                                                  input int z_llr[3]);
    int state;
    int sum;
    state = start;
    sum   = 0;
    for (int step = 0; step < 3; step++) begin
      int s1;
      int s2;
      int s3;
      int u;
      int a;
      int z;
      s1 = (state >> 2) & 1;
      s2 = (state >> 1) & 1;
      s3 = state & 1;
      u  = s2 ^ s3;
      a  = u ^ s2 ^ s3;
      z  = a ^ s1 ^ s3;
      if (u == 0) sum += x_llr[step];
      if (z == 0) sum += z_llr[step];
      state = 4 * a + 2 * s1 + s2;
    end
    return SM_W'(sum);
  endfunction

  // ===========================================================================
  // Jobs and beats
  // ===========================================================================

  class job_record;
    htd_job_t              job;
    int                    k;
    int                    p;
    int                    l;
    int                    section_beats;
    int                    total;
    int                    section_rows;
    int                    rows;
    // reference outcome
    bit                    framing;
    bit                    received      [];
    logic     [BEAT_W-1:0] beat          [];
    // measurement
    longint                first_cycle;
    longint                push_cycle;
  endclass

  typedef struct {
    logic [BEAT_W-1:0] data;
    bit                user;
    bit                last;
    int                owner;
    bit                discard;
    bit                cuts;
  } beat_t;

  job_record jobs  [$];
  beat_t     stream[$];

  function automatic job_record make_job(input int k, input int tag, ref int unsigned state);
    job_record record;
    int        nwin;
    record                     = new();
    record.k                   = k;
    record.p                   = siso_count(k);
    record.l                   = k / record.p;
    nwin                       = (record.l + WIN - 1) / WIN;
    record.section_beats       = (k + LANES - 1) / LANES;
    record.total               = 3 * record.section_beats + 1;
    record.section_rows        = (record.l + LANES - 1) / LANES;
    record.rows                = 3 * record.section_rows;
    record.job                 = '0;
    record.job.tag             = TAG_W'(tag);
    record.job.desc.k          = K_W'(k);
    record.job.desc.f1         = K_W'(2 * pick(state, 0, k / 2 - 1) + 1);
    record.job.desc.f2         = K_W'(2 * pick(state, 0, k / 2 - 1));
    record.job.desc.iter_limit = ITER_W'(pick(state, 1, ITER_MAX));
    record.job.desc.scale      = SCALE_W'(pick(state, 1, SCALE_MAX));
    record.job.desc.es_en      = EARLY_STOP_EN && chance(state, 70);
    record.job.desc.crc_poly   = CRC_W'(next_random(state)) | CRC_W'(1);
    record.job.p_log2          = P_LOG2_W'($clog2(record.p));
    record.job.l               = L_W'(record.l);
    record.job.nwin            = NWIN_W'(nwin);
    record.job.last_pairs      = PAIRS_W'((record.l - WIN * (nwin - 1)) / 2);
    record.first_cycle         = -1;
    record.push_cycle          = -1;
    return record;
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat(ref int unsigned state);
    logic [BEAT_W-1:0] data;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      data[word*32+:32] = next_random(state);
    end
    return data;
  endfunction

  function automatic void push_beat(input logic [BEAT_W-1:0] data, input bit user, input bit last);
    beat_t beat;
    beat.data    = data;
    beat.user    = user;
    beat.last    = last;
    beat.owner   = -1;
    beat.discard = 0;
    beat.cuts    = 0;
    stream.push_back(beat);
  endfunction

  // Appends the beats the source sends for one job. Position is the beat where
  // a fault strikes (early TLAST on it, or a cut before it).
  function automatic void send_job(input job_record record, input fault_e fault, input int position,
                                   input int junk, ref int unsigned state);
    int sent;
    if (fault == FAULT_JUNK_BEFORE) begin
      for (int beat = 0; beat < junk; beat++) begin
        push_beat(random_beat(state), 1'b0, chance(state, 30));
      end
    end
    sent = record.total;
    if (fault == FAULT_EARLY_TLAST) sent = position + 1;
    if (fault == FAULT_EARLY_TUSER) sent = position;
    for (int beat = 0; beat < sent; beat++) begin
      bit last;
      last = (beat == sent - 1) && (fault != FAULT_EARLY_TUSER) && (fault != FAULT_MISSING_TLAST);
      push_beat(random_beat(state), beat == 0, last);
    end
    if (fault == FAULT_MISSING_TLAST) begin
      for (int beat = 0; beat < junk; beat++) begin
        push_beat(random_beat(state), 1'b0, beat == junk - 1);
      end
    end
  endfunction

  // ===========================================================================
  // Framing reference
  // ===========================================================================

  int expected_discards;
  int expected_framing;

  // Walks the stream as the framing rules read it and returns the number of
  // beats the jobs consume.
  function automatic int frame_reference();
    int position;
    position = 0;
    for (int index = 0; index < jobs.size(); index++) begin
      job_record record;
      int        beat_index;
      record          = jobs[index];
      record.received = new[record.total];
      record.beat     = new[record.total];
      record.framing  = 0;
      foreach (record.received[beat]) record.received[beat] = 0;

      while ((position < stream.size()) && !stream[position].user) begin
        stream[position].owner   = index;
        stream[position].discard = 1;
        expected_discards++;
        position++;
      end
      if (position >= stream.size()) begin
        $fatal(1, "tb_ingest: stream ends before job %0d", index);
      end

      beat_index = 0;
      forever begin
        beat_t beat;
        beat = stream[position];
        if ((beat_index != 0) && beat.user) begin
          stream[position].cuts = 1;
          record.framing        = 1;
          break;
        end
        stream[position].owner      = index;
        record.received[beat_index] = 1;
        record.beat[beat_index]     = beat.data;
        position++;
        if (beat_index == record.total - 1) begin
          record.framing = !beat.last;
          break;
        end
        if (beat.last) begin
          record.framing = 1;
          break;
        end
        beat_index++;
        if (position >= stream.size()) begin
          $fatal(1, "tb_ingest: stream ends inside job %0d", index);
        end
      end
      if (record.framing) expected_framing++;
    end
    return position;
  endfunction

  function automatic logic [LLR_W-1:0] expected_llr(input job_record record, input int section,
                                                    input int position);
    int beat;
    beat = section * record.section_beats + position / LANES;
    if (!record.received[beat]) return '0;
    return clip(record.beat[beat][(position%LANES)*LLR_W+:LLR_W]);
  endfunction

  // ===========================================================================
  // Clock, reset and devices under test
  // ===========================================================================

  logic                      clk;
  logic                      rst_n;

  logic                      llr_tvalid;
  logic                      llr_tready;
  logic     [    BEAT_W-1:0] llr_tdata;
  logic                      llr_tlast;
  logic                      llr_tuser;
  logic                      load_valid;
  htd_job_t                  load_job;
  logic                      load_ready;
  logic     [     P_MAX-1:0] wr_en;
  logic     [LLR_ROW_AW-1:0] wr_row        [P_MAX];
  logic     [     ROW_W-1:0] wr_data       [P_MAX];
  logic                      rd_en;
  logic     [LLR_ROW_AW-1:0] rd_row;
  logic     [     ROW_W-1:0] rd_data       [P_MAX];
  logic                      ready_valid;
  htd_ctx_t                  ready_ctx;
  logic                      ready_pop;
  logic                      llr_free;
  logic     [  LLR_ROW_AW:0] llr_free_rows;
  logic                      err_framing;
  logic                      err_discard;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  htd_ingest #(
    .EARLY_STOP_EN(EARLY_STOP_EN)
  ) u_ingest (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_llr_tvalid   (llr_tvalid),
    .o_llr_tready   (llr_tready),
    .i_llr_tdata    (llr_tdata),
    .i_llr_tlast    (llr_tlast),
    .i_llr_tuser    (llr_tuser),
    .i_load_valid   (load_valid),
    .i_load_job     (load_job),
    .o_load_ready   (load_ready),
    .o_wr_en        (wr_en),
    .o_wr_row       (wr_row),
    .o_wr_data      (wr_data),
    .i_rd_busy      (rd_en),
    .o_ready_valid  (ready_valid),
    .o_ready_ctx    (ready_ctx),
    .i_ready_pop    (ready_pop),
    .i_llr_free     (llr_free),
    .i_llr_free_rows(llr_free_rows),
    .o_err_framing  (err_framing),
    .o_err_discard  (err_discard)
  );

  htd_llr_buf u_llr_buf (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_wr_en  (wr_en),
    .i_wr_row (wr_row),
    .i_wr_data(wr_data),
    .i_rd_en  (rd_en),
    .i_rd_row (rd_row),
    .o_rd_data(rd_data)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int    passed;
  int    failed;
  int    reports;
  string scenario;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MAX_REPORTS) begin
        $display("FAIL [%s] %s", scenario, what);
      end
      reports++;
    end
  endfunction

  // ===========================================================================
  // Agents
  // ===========================================================================

  // scenario settings
  int          valid_percent;
  busy_e       busy_mode;
  int          busy_percent;
  int          pop_delay_max;
  int          free_delay_max;
  int          free_delay_min;
  int          post_delay_max;
  int          hold_reader;

  int unsigned gap_state;
  int unsigned busy_state;
  int unsigned reader_state;

  longint      cycle;
  int          stream_position;
  int          stream_end;
  int          popped_jobs;
  int          taken_contexts;
  int          freed_jobs;
  int          ring_base;
  int          post_wait;
  int          pushes;
  int          framing_pulses;
  int          discard_pulses;
  int          reset_left;
  bit          force_first;

  // reader (decode stand-in)
  typedef enum int {
    READER_IDLE,
    READER_READ,
    READER_FREE
  } reader_e;

  reader_e               reader;
  int                    reader_wait;
  htd_ctx_t              reader_ctx;
  job_record             reader_job;
  int                    read_next;
  int                    read_pending;
  logic      [ROW_W-1:0] read_rows    [3*SEGMENT_ROWS][P_MAX];

  // handshakes sampled before the coming edge
  bit                    accept_seen;
  bit                    load_seen;
  bit                    read_seen;

  function automatic bit busy_slot();
    case (busy_mode)
      BUSY_DECODE: return (cycle % 8) < 2;
      BUSY_RANDOM: return chance(busy_state, busy_percent);
      default:     return reader == READER_READ;
    endcase
  endfunction

  task automatic verify_rows(input job_record record, input htd_ctx_t ctx);
    int mismatches;
    mismatches = 0;
    for (int section = 0; section < 3; section++) begin
      for (int segment = 0; segment < record.p; segment++) begin
        for (int row = 0; row < record.section_rows; row++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            int               offset;
            logic [LLR_W-1:0] actual;
            logic [LLR_W-1:0] expected;
            offset = row * LANES + lane;
            if (offset < record.l) begin
              actual   = read_rows[section*record.section_rows+row][segment][lane*LLR_W+:LLR_W];
              expected = expected_llr(record, section, segment * record.l + offset);
              if (actual !== expected) begin
                if (mismatches < 4) begin
                  $display("  job %0d section %0d bank %0d row %0d lane %0d: %0d, expected %0d",
                           record.job.tag, section, segment, row, lane, $signed(actual),
                           $signed(expected));
                end
                mismatches++;
              end
            end
          end
        end
      end
    end
    check(mismatches == 0, $sformatf(
          "job %0d (K %0d): %0d LLRs differ", record.job.tag, record.k, mismatches));
  endtask

  task automatic verify_context(input job_record record, input htd_ctx_t ctx);
    int x_llr      [2][3];
    int z_llr      [2][3];
    int mismatches;
    int tail_beat;

    check(ctx.job == record.job, $sformatf("job %0d: descriptor changed", record.job.tag));
    check(ctx.llr_base == LLR_ROW_AW'(ring_base), $sformatf(
          "job %0d: base %0d, expected %0d", record.job.tag, ctx.llr_base, ring_base % LLR_ROWS));
    check(ctx.llr_rows == (LLR_ROW_AW + 1)'(record.rows), $sformatf(
          "job %0d: %0d rows, expected %0d", record.job.tag, ctx.llr_rows, record.rows));
    check(ctx.framing_err == record.framing, $sformatf(
          "job %0d: framing %0d, expected %0d", record.job.tag, ctx.framing_err, record.framing));

    tail_beat = record.total - 1;
    for (int decoder = 0; decoder < 2; decoder++) begin
      for (int step = 0; step < 3; step++) begin
        logic [LLR_W-1:0] x_value;
        logic [LLR_W-1:0] z_value;
        x_value = record.received[tail_beat] ?
            clip(record.beat[tail_beat][X_LANE[decoder][step]*LLR_W+:LLR_W]) : '0;
        z_value = record.received[tail_beat] ?
            clip(record.beat[tail_beat][Z_LANE[decoder][step]*LLR_W+:LLR_W]) : '0;
        x_llr[decoder][step] = int'($signed(x_value));
        z_llr[decoder][step] = int'($signed(z_value));
      end
    end
    mismatches = 0;
    for (int decoder = 0; decoder < 2; decoder++) begin
      for (int state = 0; state < NSTATE; state++) begin
        if (ctx.tail[decoder][state] !== tail_metric(state, x_llr[decoder], z_llr[decoder])) begin
          mismatches++;
        end
      end
    end
    check(mismatches == 0, $sformatf("job %0d: %0d tail metrics differ", record.job.tag, mismatches
          ));

    mismatches = 0;
    for (int segment = 0; segment < P_MAX; segment++) begin
      logic [CRC_W-1:0] expected;
      expected = '0;
      if (record.job.desc.es_en && (segment < record.p)) begin
        expected = power_mod(record.k - 1 - segment * record.l, record.job.desc.crc_poly);
      end
      if (ctx.crc_seed[segment] !== expected) begin
        if (mismatches == 0) begin
          $display("  job %0d seed %0d: %06x, expected %06x", record.job.tag, segment,
                   ctx.crc_seed[segment], expected);
        end
        mismatches++;
      end
    end
    check(mismatches == 0, $sformatf(
          "job %0d (K %0d, P %0d): %0d CRC seeds differ",
          record.job.tag,
          record.k,
          record.p,
          mismatches
          ));
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  // Every tick runs at the falling edge. It first takes in the handshakes of
  // the rising edge just passed, then drives the next cycle and samples the
  // handshakes the coming rising edge will complete.
  task automatic tick();
    bit present;
    cycle++;
    rst_n = (reset_left == 0);
    if (reset_left > 0) reset_left--;

    // handshakes of the last edge
    if (accept_seen) begin
      beat_t beat;
      beat = stream[stream_position];
      if (!beat.discard && beat.user && (jobs[beat.owner].first_cycle < 0)) begin
        jobs[beat.owner].first_cycle = cycle;
      end
      stream_position++;
      llr_tvalid = 1'b0;
    end
    if (load_seen) begin
      popped_jobs++;
    end
    if (read_seen) begin
      for (int bank = 0; bank < P_MAX; bank++) begin
        read_rows[read_pending][bank] = rd_data[bank];
      end
      read_pending = -1;
    end
    if (err_framing) framing_pulses++;
    if (err_discard) discard_pulses++;

    // input stream
    present = force_first || chance(gap_state, valid_percent);
    if (!llr_tvalid && (stream_position < stream_end) && present) begin
      llr_tvalid = 1'b1;
      llr_tdata  = stream[stream_position].data;
      llr_tuser  = stream[stream_position].user;
      llr_tlast  = stream[stream_position].last;
    end

    // job queue head
    if (load_seen) begin
      post_wait = pick(reader_state, 0, post_delay_max);
    end
    if (post_wait > 0) post_wait--;
    if (force_first) post_wait = 0;
    force_first = 0;
    load_valid  = (popped_jobs < jobs.size()) && (post_wait == 0);
    if (popped_jobs < jobs.size()) begin
      load_job = jobs[popped_jobs].job;
    end

    // decode stand-in
    ready_pop = 1'b0;
    llr_free  = 1'b0;
    rd_en     = 1'b0;
    if (reader_wait > 0) reader_wait--;
    case (reader)
      READER_IDLE: begin
        if (rst_n && ready_valid && (reader_wait == 0) && (pushes >= hold_reader)) begin
          ready_pop = 1'b1;
          if (taken_contexts >= jobs.size()) begin
            check(0, $sformatf(
                  "context of job %0d with %0d jobs sent", ready_ctx.job.tag, jobs.size()));
          end else begin
            reader_ctx = ready_ctx;
            reader_job = jobs[taken_contexts];
            verify_context(reader_job, reader_ctx);
            taken_contexts++;
            read_next = 0;
            reader    = READER_READ;
          end
        end
      end
      READER_READ: begin
        if ((read_pending < 0) && (read_next == int'(reader_ctx.llr_rows))) begin
          verify_rows(reader_job, reader_ctx);
          reader      = READER_FREE;
          reader_wait = pick(reader_state, free_delay_min, free_delay_max);
        end
      end
      default: begin
        if (reader_wait == 0) begin
          llr_free      = 1'b1;
          llr_free_rows = reader_ctx.llr_rows;
          ring_base     = (ring_base + int'(reader_ctx.llr_rows)) % LLR_ROWS;
          freed_jobs++;
          reader      = READER_IDLE;
          reader_wait = pick(reader_state, 0, pop_delay_max);
        end
      end
    endcase

    if (busy_slot()) begin
      rd_en = 1'b1;
      if ((reader == READER_READ) && (read_next < int'(reader_ctx.llr_rows))) begin
        rd_row       = reader_ctx.llr_base + LLR_ROW_AW'(read_next);
        read_pending = read_next;
        read_next++;
      end else begin
        rd_row = LLR_ROW_AW'(next_random(busy_state));
      end
    end

    // handshakes of the coming edge
    #1;
    if (!rst_n) begin
      check(!llr_tready && !load_ready, "ready raised in reset");
    end
    accept_seen = llr_tvalid && llr_tready;
    load_seen   = load_valid && load_ready;
    read_seen   = rd_en && (read_pending >= 0);
    if (u_ingest.push) begin
      if (pushes < jobs.size()) jobs[pushes].push_cycle = cycle;
      pushes++;
    end
    if (accept_seen) begin
      check_room(stream[stream_position]);
    end
  endtask

  // ===========================================================================
  // Cover points
  // ===========================================================================

  typedef enum int {
    COVER_SECOND_ROW,
    COVER_SECOND_ROW_WAIT,
    COVER_BUSY_STALL,
    COVER_ZERO_FILL,
    COVER_CUT,
    COVER_CARRIED_LAST,
    COVER_DISCARD,
    COVER_RING_FULL,
    COVER_LOADED_FULL,
    COVER_SEED_WAIT,
    COVER_POINTS
  } cover_e;

  const
  string
  COVER_NAME[COVER_POINTS] = '{
      "second row of a segment",
      "second row behind its first",
      "write held by a decode read",
      "zero-filled beat",
      "block cut by a first beat",
      "carried first beat with TLAST",
      "discarded beat",
      "block held for ring room",
      "block held for a loaded slot",
      "seeds waiting for the previous block"
  };

  int covered[COVER_POINTS];

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_ingest.u_rows.load_d) covered[COVER_SECOND_ROW]++;
      if (u_ingest.u_rows.same_bank) covered[COVER_SECOND_ROW_WAIT]++;
      if (rd_en && u_ingest.u_rows.m_valid_r) covered[COVER_BUSY_STALL]++;
      if (u_ingest.u_rows.emit && u_ingest.u_rows.zero) covered[COVER_ZERO_FILL]++;
      if (u_ingest.u_rows.emit && u_ingest.u_rows.cut && !u_ingest.u_rows.zero_fill_r)
        covered[COVER_CUT]++;
      if (u_ingest.open_now && u_ingest.carry_closed) covered[COVER_CARRIED_LAST]++;
      if (u_ingest.discard) covered[COVER_DISCARD]++;
      if (u_ingest.next_ready_r && !u_ingest.ring_room) covered[COVER_RING_FULL]++;
      if (u_ingest.next_ready_r && !u_ingest.loaded_room) covered[COVER_LOADED_FULL]++;
      if (u_ingest.seed_req_r && u_ingest.seed_owned_r) covered[COVER_SEED_WAIT]++;
    end
  end

  event ticked;

  initial begin
    forever begin
      @(negedge clk);
      tick();
      ->ticked;
    end
  end

  // A beat may enter only for a popped job whose rows and context slot are
  // free, counted before this edge. A first beat that cuts a block is taken
  // while that block is still loading, so it is held to the cut block's room.
  function automatic void check_room(input beat_t beat);
    int rows;
    int holder;
    if (beat.owner < 0) begin
      check(0, "beat accepted that no job consumes");
      return;
    end
    holder = beat.cuts ? beat.owner - 1 : beat.owner;
    if (holder >= popped_jobs) begin
      check(0, $sformatf("beat of job %0d accepted before the job was taken", holder));
    end
    rows = 0;
    for (int index = freed_jobs; index <= holder; index++) begin
      rows += jobs[index].rows;
    end
    if (rows > LLR_ROWS) begin
      check(0, $sformatf("beat of job %0d accepted with %0d rows in use", holder, rows));
    end
    if (holder - taken_contexts + 1 > LOADED_DEPTH) begin
      check(0, $sformatf("beat of job %0d accepted with the loaded queue full", holder));
    end
  endfunction

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  task automatic clear_agents();
    jobs.delete();
    stream.delete();
    llr_tvalid        = 1'b0;
    llr_tdata         = '0;
    llr_tuser         = 1'b0;
    llr_tlast         = 1'b0;
    load_valid        = 1'b0;
    load_job          = '0;
    rd_en             = 1'b0;
    rd_row            = '0;
    ready_pop         = 1'b0;
    llr_free          = 1'b0;
    llr_free_rows     = '0;
    stream_position   = 0;
    stream_end        = 0;
    popped_jobs       = 0;
    taken_contexts    = 0;
    freed_jobs        = 0;
    post_wait         = 0;
    pushes            = 0;
    reader            = READER_IDLE;
    reader_wait       = 0;
    read_pending      = -1;
    accept_seen       = 0;
    load_seen         = 0;
    read_seen         = 0;
    expected_discards = 0;
    expected_framing  = 0;
    framing_pulses    = 0;
    discard_pulses    = 0;
  endtask

  // Returns before the first cycle after reset. The ring restarts at row 0
  // only through reset.
  task automatic reset_dut(input int cycles);
    ring_base  = 0;
    reset_left = cycles;
    repeat (cycles) @(ticked);
  endtask

  task automatic configure(input string name, input int unsigned seed, input int valid,
                           input busy_e busy, input int pop_delay, input int free_delay,
                           input int post_delay);
    scenario       = name;
    gap_state      = seed ^ 32'h0000_6A95;
    busy_state     = seed ^ 32'h0000_B5A1;
    reader_state   = seed ^ 32'h0000_3C7D;
    valid_percent  = valid;
    busy_mode      = busy;
    busy_percent   = 30;
    pop_delay_max  = pop_delay;
    free_delay_max = free_delay;
    free_delay_min = 0;
    post_delay_max = post_delay;
    hold_reader    = 0;
  endtask

  // Runs the prepared jobs to completion and checks the totals.
  task automatic run_jobs(input longint limit);
    longint start;
    stream_end = frame_reference();
    start      = cycle;
    while ((freed_jobs < jobs.size()) && (cycle - start < limit)) @(ticked);
    check(freed_jobs == jobs.size(), $sformatf(
          "%0d of %0d jobs done in %0d cycles", freed_jobs, jobs.size(), limit));
    check(stream_position == stream_end, $sformatf(
          "%0d of %0d beats taken", stream_position, stream_end));
    repeat (4) @(ticked);
    check(!ready_valid, "context left over");
    check(discard_pulses == expected_discards, $sformatf(
          "%0d discard pulses, expected %0d", discard_pulses, expected_discards));
    check(framing_pulses == expected_framing, $sformatf(
          "%0d framing pulses, expected %0d", framing_pulses, expected_framing));
  endtask

  function automatic int random_k(ref int unsigned state);
    int k;
    do begin
      case (pick(
          state, 0, 9
      ))
        0, 1, 2: k = 8 * pick(state, 5, 64);
        3:       k = 6144;
        4, 5:    k = 8 * pick(state, 512, 768);
        default: k = 8 * pick(state, 5, 768);
      endcase
    end while (siso_count(
        k
    ) == 0);
    return k;
  endfunction

  // K = 6144 back to back, first with a free buffer, then with decode reads
  task automatic run_rate(input string name, input int unsigned seed, input busy_e busy,
                          input int blocks, input int limit, input bit hold);
    int unsigned state;
    int          worst;
    configure(name, seed, 100, busy, 0, 0, 0);
    state = seed;
    clear_agents();
    reset_dut(3);
    for (int index = 0; index < blocks; index++) begin
      jobs.push_back(make_job(6144, index, state));
      send_job(jobs[index], FAULT_NONE, 0, 0, state);
    end
    if (hold) hold_reader = blocks;
    run_jobs(longint'(blocks) * 4000);
    worst = 0;
    foreach (jobs[index]) begin
      int cycles;
      cycles = int'(jobs[index].push_cycle - jobs[index].first_cycle) + 1;
      $display("[%s] K 6144 block %0d loaded in %0d cycles", name, index, cycles);
      if (cycles > worst) worst = cycles;
    end
    check(worst <= limit, $sformatf("load takes %0d cycles, limit %0d", worst, limit));
    $display("[%s] worst load %0d cycles (limit %0d)", name, worst, limit);
  endtask

  // Decode holds its block long, so the ring fills before the loaded queue.
  // The fourth block needs 42 rows with 40 left, two short of a fit.
  task automatic run_ring_room();
    int unsigned state;
    configure("ring_room", SEED_RING_ROOM, 100, BUSY_RANDOM, 0, 3000, 0);
    free_delay_min = 2000;
    state          = SEED_RING_ROOM;
    clear_agents();
    reset_dut(3);
    for (int index = 0; index < RING_JOBS; index++) begin
      int k;
      if (index < 3) k = 6144;
      else if (index == 3) k = P_MAX * 210;
      else if (index % 3 == 2) begin
        do k = 8 * pick(state, 5, 768); while (siso_count(k) == 0);
      end else k = 6144;
      jobs.push_back(make_job(k, index, state));
      send_job(jobs[index], FAULT_NONE, 0, 0, state);
    end
    run_jobs(400000);
  endtask

  task automatic run_small_blocks();
    int unsigned state;
    configure("small_blocks", SEED_SMALL_BLOCKS, 100, BUSY_RANDOM, 3, 3, 0);
    state = SEED_SMALL_BLOCKS;
    clear_agents();
    reset_dut(3);
    for (int index = 0; index < SMALL_JOBS; index++) begin
      int k;
      do k = 8 * pick(state, 5, 40); while (siso_count(k) == 0);
      jobs.push_back(make_job(k, index, state));
      send_job(jobs[index], FAULT_NONE, 0, 0, state);
    end
    run_jobs(200000);
  endtask

  // every even segment phase, so every rotation and split of a beat
  task automatic run_segment_phases();
    int unsigned state;
    configure("segment_phases", SEED_SEGMENT_PHASES, 90, BUSY_DECODE, 5, 5, 2);
    state = SEED_SEGMENT_PHASES;
    clear_agents();
    reset_dut(3);
    for (int index = 0; index < PHASE_JOBS; index++) begin
      int l;
      l = LANES * pick(state, 2, (L_MAX - 2 * (LANES / 2 - 1)) / LANES) + 2 * (index % (LANES / 2));
      jobs.push_back(make_job(P_MAX * l, index, state));
      send_job(jobs[index], FAULT_NONE, 0, 0, state);
    end
    run_jobs(400000);
  endtask

  task automatic run_framing();
    int unsigned state;
    int          index;
    configure("framing", SEED_FRAMING, 80, BUSY_RANDOM, 4, 4, 3);
    state = SEED_FRAMING;
    clear_agents();
    reset_dut(3);

    // K, fault, position, junk beats
    begin
      int sizes[17] = '{
          40,
          1056,
          40,
          2048,
          512,
          96,
          40,
          200,
          40,
          6144,
          40,
          1024,
          40,
          6144,
          48,
          40,
          96
      };
      int faults[17] = '{
          FAULT_NONE,
          FAULT_EARLY_TLAST,
          FAULT_JUNK_BEFORE,
          FAULT_EARLY_TUSER,
          FAULT_NONE,
          FAULT_MISSING_TLAST,
          FAULT_EARLY_TLAST,
          FAULT_EARLY_TUSER,
          FAULT_EARLY_TLAST,
          FAULT_EARLY_TLAST,
          FAULT_MISSING_TLAST,
          FAULT_EARLY_TUSER,
          FAULT_NONE,
          FAULT_EARLY_TLAST,
          FAULT_JUNK_BEFORE,
          FAULT_MISSING_TLAST,
          FAULT_NONE
      };
      int places[17] = '{0, 5, 0, 100, 0, 0, 0, 1, 0, 1151, 0, 192, 0, 0, 0, 0, 0};
      int junk[17] = '{0, 0, 3, 0, 0, 2, 0, 0, 0, 0, 0, 0, 0, 0, 1, 4, 0};
      for (index = 0; index < 17; index++) begin
        jobs.push_back(make_job(sizes[index], index, state));
        send_job(jobs[index], fault_e'(faults[index]), places[index], junk[index], state);
      end
    end
    run_jobs(400000);
  endtask

  task automatic add_random_jobs(input int count, input int fault_percent, ref int unsigned state);
    int first;
    first = jobs.size();
    for (int index = first; index < first + count; index++) begin
      fault_e fault;
      int     position;
      jobs.push_back(make_job(random_k(state), index, state));
      fault    = FAULT_NONE;
      position = 0;
      if ((index + 1 < first + count) && chance(state, fault_percent)) begin
        fault = fault_e'(pick(state, 1, 4));
        case (fault)
          FAULT_EARLY_TLAST: position = pick(state, 0, jobs[index].total - 2);
          FAULT_EARLY_TUSER: position = pick(state, 1, jobs[index].total - 1);
          default:           position = 0;
        endcase
      end
      send_job(jobs[index], fault, position, pick(state, 1, 5), state);
    end
  endtask

  task automatic run_random_mix();
    int unsigned state;
    configure("random_mix", SEED_RANDOM_MIX, 70, BUSY_RANDOM, 40, 40, 20);
    state = SEED_RANDOM_MIX;
    clear_agents();
    reset_dut(3);
    add_random_jobs(RANDOM_JOBS, 25, state);
    run_jobs(4000000);
  endtask

  // Reset lands in mid-traffic. The source then sends what it had left of
  // the cut block ahead of the next jobs, and the first job must discard it.
  task automatic run_reset_traffic();
    int unsigned state;
    configure("reset_traffic", SEED_RESET_TRAFFIC, 85, BUSY_DECODE, 10, 10, 0);
    state = SEED_RESET_TRAFFIC;
    for (int round = 0; round < 4; round++) begin
      beat_t  leftover[$];
      longint stop;
      clear_agents();
      if (round == 0) reset_dut(3);
      add_random_jobs(8, 20, state);
      stream_end = frame_reference();
      stop       = cycle + longint'(pick(state, 100, 3000));
      while (cycle < stop) @(ticked);
      for (int position = stream_position; position < stream_end; position++) begin
        if (stream[position].user) break;
        leftover.push_back(stream[position]);
      end
      $display("[reset_traffic] round %0d: reset at cycle %0d, %0d contexts out, %0d beats left",
               round, cycle, taken_contexts, leftover.size());

      clear_agents();
      reset_dut(pick(state, 1, 4));
      foreach (leftover[index]) begin
        push_beat(leftover[index].data, 1'b0, leftover[index].last);
      end
      add_random_jobs(6, 20, state);

      // first cycle after reset: a job and a beat are already waiting
      force_first = 1;
      run_jobs(2000000);
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    passed      = 0;
    failed      = 0;
    reports     = 0;
    cycle       = 0;
    rst_n       = 1'b0;
    ring_base   = 0;
    reset_left  = 1;
    force_first = 0;
    clear_agents();

    run_rate("rate_free", SEED_RATE_FREE, BUSY_VERIFY_ONLY, 3, LOAD_LIMIT_FREE, 1'b1);
    run_rate("rate_decode", SEED_RATE_DECODE, BUSY_DECODE, 5, LOAD_LIMIT_DECODE, 1'b0);
    run_ring_room();
    run_small_blocks();
    run_segment_phases();
    run_framing();
    run_random_mix();
    run_reset_traffic();

    scenario = "cover";
    for (int point = 0; point < COVER_POINTS; point++) begin
      $display("[cover] %-40s %0d", COVER_NAME[point], covered[point]);
      check(covered[point] != 0, $sformatf("%s never happened", COVER_NAME[point]));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_ingest: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
