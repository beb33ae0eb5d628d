// -----------------------------------------------------------------------------
// tb_formal_sva.sv : random stimulus for the proof harnesses
// -----------------------------------------------------------------------------

module tb_formal_sva;

  import htd_pkg::*;

  // ===========================================================================
  // Run length and rates
  // ===========================================================================

  localparam int CYCLES = 60000;
  localparam int RESET_CYCLES = 4;
  localparam int MID_RESET_AT = 31000;
  localparam int LOADED_SLOTS = LOADED_DEPTH;
  localparam int APB_IDLE_PCT = 30;
  localparam int ABORT_PER_MIL = 4;
  localparam int DRAIN_TAKE_PCT = 40;
  localparam int SHORT_K_MAX = 512;
  localparam int TAKE_HOLD_MAX = 400;
  localparam int LOAD_BEAT_GAP = 2;
  localparam int BEAT_IDLE_PCT = 25;
  localparam int READ_PAIR_PCT = 30;
  localparam int CTX_POP_PCT = 30;
  localparam int ROWS_FREE_PCT = 20;
  localparam int OUT_PUSH_PCT = 30;
  localparam int OUT_READY_GAP = 2;
  localparam int OUT_LOW_PCT = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  // one reset at the start and one in mid-traffic
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= !((cycle < RESET_CYCLES)
               || ((cycle >= MID_RESET_AT) && (cycle < MID_RESET_AT + RESET_CYCLES)));
  end

  function automatic int percent();
    return int'($urandom_range(0, 99));
  endfunction

  // ===========================================================================
  // Descriptors
  // ===========================================================================

  // Mostly short blocks and few iterations, so many jobs pass through.
  function automatic htd_desc_t valid_desc();
    htd_desc_t           d;
    logic      [K_W-1:0] k;
    int                  k_top;
    logic                found;
    k_top = (percent() < 80) ? 512 : K_MAX;
    found = 1'b0;
    while (!found) begin
      k     = K_W'(8 * $urandom_range(K_MIN / 8, k_top / 8));
      found = htd_fv_rules::k_valid(k);
    end
    d.k          = k;
    d.f1         = K_W'(2 * $urandom_range(0, int'(k) / 2 - 1) + 1);
    d.f2         = K_W'(2 * $urandom_range(0, int'(k) / 2 - 1));
    d.iter_limit = ITER_W'((percent() < 85) ? $urandom_range(1, 2) : $urandom_range(1, ITER_MAX));
    d.scale      = SCALE_W'($urandom_range(1, SCALE_MAX));
    d.es_en      = 1'($urandom_range(0, 1));
    d.crc_poly   = CRC_W'($urandom) | CRC_W'(1);
    return d;
  endfunction

  // a valid descriptor with one field broken now and then
  function automatic htd_desc_t some_desc();
    htd_desc_t d;
    int        field;
    d     = valid_desc();
    field = int'($urandom_range(0, 5));
    if (percent() < 25) begin
      unique case (field)
        0: d.k = K_W'($urandom);
        1: d.f1 = d.f1 + K_W'(1);
        2: d.f2 = d.f2 + K_W'(1);
        3: d.iter_limit = ITER_W'($urandom_range(0, 15));
        4: d.scale = SCALE_W'($urandom_range(0, 31));
        default: begin
          d.es_en    = 1'b1;
          d.crc_poly = CRC_W'($urandom) & ~CRC_W'(1);
        end
      endcase
    end
    return d;
  endfunction

  function automatic htd_job_t job_of(input htd_desc_t d, input logic [TAG_W-1:0] tag);
    htd_job_t job;
    int       l;
    job.tag        = tag;
    job.desc       = d;
    job.p_log2     = htd_fv_rules::siso_log2(d.k);
    l              = int'(d.k) >> job.p_log2;
    job.l          = L_W'(l);
    job.nwin       = NWIN_W'((l + WIN - 1) / WIN);
    job.last_pairs = PAIRS_W'((l - WIN * (int'(job.nwin) - 1)) / 2);
    return job;
  endfunction

  // ===========================================================================
  // FIFO harnesses
  // ===========================================================================

  for (genvar depth = 3; depth <= 4; depth++) begin : g_fifo
    logic       push_want;
    logic       pop_want;
    logic       push;
    logic       pop;
    logic [7:0] data;
    logic       track;

    htd_fv_fifo #(
      .DEPTH(depth),
      .WIDTH(8)
    ) u_harness (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (data),
      .i_pop  (pop),
      .i_track(track)
    );

    always @(posedge clk) begin
      push_want <= (percent() < 55);
      pop_want  <= (percent() < 50);
      data      <= 8'($urandom);
      track     <= (percent() < 5);
    end

    // callers look at the flags of the same cycle
    assign push = rst_n && push_want && !u_harness.full;
    assign pop  = rst_n && pop_want && !u_harness.empty;
  end

  // ===========================================================================
  // Register file and job controller
  // ===========================================================================

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  apb_state_e               apb_state;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic        [APB_AW-1:0] paddr;
  logic        [APB_DW-1:0] pwdata;
  logic        [       3:0] pstrb;
  htd_desc_t                target;
  logic                     regs_dec_active;
  logic        [ TAG_W-1:0] regs_dec_tag;
  logic                     regs_load_ready;
  htd_status_t              status;

  htd_fv_regs #(
    .EARLY_STOP_EN(1'b1)
  ) u_regs_harness (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_psel         (psel),
    .i_penable      (penable),
    .i_pwrite       (pwrite),
    .i_paddr        (paddr),
    .i_pwdata       (pwdata),
    .i_pstrb        (pstrb),
    .i_pprot        (3'b000),
    .i_dec_active   (regs_dec_active),
    .i_dec_tag      (regs_dec_tag),
    .i_load_ready   (regs_load_ready),
    .i_err_framing  (1'b0),
    .i_err_discard  (1'b0),
    .i_status_valid (1'b0),
    .i_status       (status),
    .i_switch_idle  ('0),
    .i_starved_idle ('0),
    .i_decode_cycles('0)
  );

  assign status = '0;

  // Firmware-like traffic: descriptor registers filled from a target
  // descriptor, posts, aborts near the decoding tag, and stray accesses.
  task automatic next_transfer(output logic write, output logic [APB_AW-1:0] addr,
                               output logic [APB_DW-1:0] wdata, output logic [3:0] strobe);
    int pick;
    pick   = percent();
    write  = 1'b1;
    strobe = (percent() < 85) ? 4'hF : 4'($urandom);
    wdata  = $urandom;
    if (pick < 12) begin
      addr  = REG_DESC_K;
      wdata = APB_DW'(target.k);
    end else if (pick < 24) begin
      addr  = REG_DESC_F1;
      wdata = APB_DW'(target.f1);
    end else if (pick < 36) begin
      addr  = REG_DESC_F2;
      wdata = APB_DW'(target.f2);
    end else if (pick < 48) begin
      addr  = REG_DESC_CTRL;
      wdata = APB_DW'({target.es_en, 3'b000, target.scale, 4'b0000, target.iter_limit});
    end else if (pick < 58) begin
      addr  = REG_DESC_POLY;
      wdata = APB_DW'(target.crc_poly);
    end else if (pick < 78) begin
      addr  = REG_POST;
      wdata = (percent() < 90) ? 32'd1 : $urandom;
    end else if (pick < 88) begin
      addr  = REG_ABORT;
      wdata = {23'd0, 1'b1, (percent() < 60) ? regs_dec_tag : TAG_W'($urandom)};
    end else begin
      addr  = APB_AW'($urandom) & ~APB_AW'(3);
      write = 1'($urandom_range(0, 1));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_state <= APB_IDLE;
      psel      <= 1'b0;
      penable   <= 1'b0;
      target    <= valid_desc();
    end else begin
      unique case (apb_state)
        APB_IDLE: begin
          if (percent() >= APB_IDLE_PCT) begin
            logic              write;
            logic [APB_AW-1:0] addr;
            logic [APB_DW-1:0] wdata;
            logic [       3:0] strobe;
            next_transfer(write, addr, wdata, strobe);
            pwrite    <= write;
            paddr     <= addr;
            pwdata    <= wdata;
            pstrb     <= strobe;
            psel      <= 1'b1;
            apb_state <= APB_SETUP;
            if (write && (addr == REG_POST)) begin
              target <= some_desc();
            end
          end
        end
        APB_SETUP: begin
          penable   <= 1'b1;
          apb_state <= APB_ACCESS;
        end
        default: begin
          psel      <= 1'b0;
          penable   <= 1'b0;
          apb_state <= APB_IDLE;
        end
      endcase
    end
    regs_dec_active <= (percent() < 70);
    if (percent() < 2) begin
      regs_dec_tag <= TAG_W'($urandom_range(0, 3)) + u_regs_harness.next_tag;
    end
  end

  assign regs_load_ready = u_regs_harness.load_valid && (cycle[2:0] == 3'd5);

  // ===========================================================================
  // Job queue alone
  // ===========================================================================

  logic                  post_want;
  logic                  post_req;
  htd_desc_t             post_desc;
  logic                  abort_want;
  logic                  abort_req;
  logic      [TAG_W-1:0] abort_tag;
  logic                  queue_dec_active;
  logic      [TAG_W-1:0] queue_dec_tag;
  logic                  queue_load_ready;
  logic                  queue_track;
  logic                  queue_take;

  htd_fv_queue u_queue_harness (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_post_req  (post_req),
    .i_post_desc (post_desc),
    .i_abort_req (abort_req),
    .i_abort_tag (abort_tag),
    .i_dec_active(queue_dec_active),
    .i_dec_tag   (queue_dec_tag),
    .i_load_ready(queue_load_ready),
    .i_track     (queue_track)
  );

  always @(posedge clk) begin
    post_want        <= (percent() < 20);
    post_desc        <= some_desc();
    abort_want       <= (percent() < 5);
    abort_tag        <= TAG_W'($urandom_range(0, 3)) + u_queue_harness.popped_r;
    queue_dec_active <= (percent() < 60);
    queue_dec_tag    <= TAG_W'($urandom_range(0, 3)) + u_queue_harness.popped_r;
    queue_track      <= (percent() < 5);
    queue_take       <= (percent() < 15);
  end

  // the register file never posts out of reset
  assign post_req         = rst_n && post_want;
  assign abort_req        = rst_n && abort_want;
  assign queue_load_ready = u_queue_harness.load_valid && queue_take;

  // ===========================================================================
  // Decode core
  // ===========================================================================

  logic                                      ready_valid;
  htd_ctx_t                                  ready_ctx;
  htd_ctx_t                                  loaded_q      [    $];
  logic          [       TAG_W-1:0]          loaded_tag;
  logic          [       ROW_W-1:0]          llr_rd_data   [P_MAX];
  htd_siso_out_t                             siso_out      [P_MAX];
  logic          [             1:0][V_W-1:0] siso_ext      [P_MAX];
  logic          [             1:0]          siso_hd       [P_MAX];
  logic                                      drain_take;
  logic                                      hd_rd_en;
  logic          [      BANK_W-1:0]          hd_rd_bank;
  logic          [   HD_LINE_W-1:0]          hd_rd_line;
  logic                                      dec_abort_req;
  logic          [SISO_FWD_LAT-1:0]          fwd_history;

  htd_fv_dec #(
    .EARLY_STOP_EN(1'b1)
  ) u_dec_harness (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_ready_valid(ready_valid),
    .i_ready_ctx  (ready_ctx),
    .i_llr_rd_data(llr_rd_data),
    .i_siso_out   (siso_out),
    .i_drain_take (drain_take),
    .i_hd_rd_en   (hd_rd_en),
    .i_hd_rd_bank (hd_rd_bank),
    .i_hd_rd_line (hd_rd_line),
    .i_abort_req  (dec_abort_req)
  );

  function automatic htd_ctx_t random_ctx(input logic [TAG_W-1:0] tag);
    htd_ctx_t ctx;
    int       rows;
    ctx.job         = job_of(valid_desc(), tag);
    rows            = (int'(ctx.job.l) + LANES - 1) / LANES;
    ctx.llr_base    = LLR_ROW_AW'($urandom);
    ctx.llr_rows    = (LLR_ROW_AW + 1)'(3 * rows);
    ctx.framing_err = (percent() < 5);
    for (int d = 0; d < 2; d++) begin
      for (int s = 0; s < NSTATE; s++) begin
        ctx.tail[d][s] = SM_W'($urandom);
      end
    end
    for (int t = 0; t < P_MAX; t++) begin
      ctx.crc_seed[t] = CRC_W'($urandom);
    end
    return ctx;
  endfunction

  // loaded queue as ingest presents it, head held until popped
  always @(posedge clk) begin
    if (!rst_n) begin
      loaded_q.delete();
      loaded_tag <= '0;
    end else begin
      if (u_dec_harness.ready_pop) begin
        void'(loaded_q.pop_front());
      end
      if ((loaded_q.size() < LOADED_SLOTS) && (percent() < 10)) begin
        loaded_q.push_back(random_ctx(loaded_tag));
        loaded_tag <= loaded_tag + TAG_W'(1);
      end
    end
  end

  always_comb begin
    ready_valid = (loaded_q.size() != 0);
    ready_ctx   = ready_valid ? loaded_q[0] : '0;
  end

  // SISO results leave SISO_FWD_LAT cycles after their forward slot
  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_history <= '0;
    end else begin
      fwd_history <= {fwd_history[SISO_FWD_LAT-2:0], u_dec_harness.sched.fwd_valid};
    end
    for (int t = 0; t < P_MAX; t++) begin
      llr_rd_data[t] <= ROW_W'({$urandom, $urandom, $urandom});
      siso_ext[t]    <= {V_W'($urandom), V_W'($urandom)};
      siso_hd[t]     <= 2'($urandom);
    end
    drain_take    <= (percent() < DRAIN_TAKE_PCT);
    hd_rd_en      <= (percent() < 30);
    hd_rd_bank    <= BANK_W'($urandom_range(0, P_MAX - 1));
    hd_rd_line    <= HD_LINE_W'($urandom_range(0, HD_LINES - 1));
    dec_abort_req <= (int'($urandom_range(0, 999)) < ABORT_PER_MIL);
  end

  always_comb begin
    for (int t = 0; t < P_MAX; t++) begin
      siso_out[t].valid = fwd_history[SISO_FWD_LAT-1];
      siso_out[t].ext   = siso_ext[t];
      siso_out[t].hd    = siso_hd[t];
    end
  end

  // ===========================================================================
  // Job flow: descriptors, beats and the decode side of ingest
  // ===========================================================================

  // blocks short enough that ingest holds a taken job only briefly
  function automatic htd_desc_t short_desc();
    htd_desc_t d;
    d = valid_desc();
    while (int'(d.k) > SHORT_K_MAX) begin
      d = valid_desc();
    end
    return d;
  endfunction

  function automatic int block_beats(input htd_job_t job);
    return 3 * ((int'(job.desc.k) + LANES - 1) / LANES) + 1;
  endfunction

  // ===========================================================================
  // Queue head to ingest
  // ===========================================================================

  // The source sends the blocks of the jobs ingest has taken, in order and
  // framed as their descriptors say, and TVALID is never low twice in a
  // row. Decode pops loaded contexts and frees their rows in that order,
  // and reads the LLR buffer in pairs of cycles at least six cycles apart.
  logic                     take_post_want;
  logic                     take_post_req;
  htd_desc_t                take_post_desc;
  logic                     take_track;
  htd_job_t                 take_jobs      [$];
  int                       take_beat;
  logic                     take_tvalid;
  logic      [  BEAT_W-1:0] take_tdata;
  logic                     take_tlast;
  logic                     take_tuser;
  int                       take_spacing;
  int                       take_reads;
  logic                     take_rd_busy;
  logic                     take_pop_want;
  logic                     take_pop;
  logic      [LLR_ROW_AW:0] take_rows      [$];
  logic                     take_free_want;
  logic                     take_free;
  logic      [LLR_ROW_AW:0] take_free_rows;

  htd_fv_flow_take #(
    .HOLD_MAX(TAKE_HOLD_MAX)
  ) u_take_harness (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_post_req     (take_post_req),
    .i_post_desc    (take_post_desc),
    .i_llr_tvalid   (take_tvalid),
    .i_llr_tdata    (take_tdata),
    .i_llr_tlast    (take_tlast),
    .i_llr_tuser    (take_tuser),
    .i_rd_busy      (take_rd_busy),
    .i_ready_pop    (take_pop),
    .i_llr_free     (take_free),
    .i_llr_free_rows(take_free_rows),
    .i_track        (take_track)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      take_jobs.delete();
      take_rows.delete();
      take_beat    <= 0;
      take_tvalid  <= 1'b0;
      take_spacing <= 0;
      take_reads   <= 0;
    end else begin
      if (take_tvalid && u_take_harness.llr_tready) begin
        if (take_beat + 1 == block_beats(take_jobs[0])) begin
          void'(take_jobs.pop_front());
          take_beat <= 0;
        end else begin
          take_beat <= take_beat + 1;
        end
      end
      if (u_take_harness.load_ready) begin
        take_jobs.push_back(u_take_harness.load_job);
      end
      if (!take_tvalid || u_take_harness.llr_tready) begin
        take_tvalid <= !take_tvalid || (percent() >= BEAT_IDLE_PCT);
        take_tdata  <= BEAT_W'({$urandom, $urandom, $urandom});
      end
      if (take_free) begin
        void'(take_rows.pop_front());
      end
      if (take_pop) begin
        take_rows.push_back(u_take_harness.ready_ctx.llr_rows);
      end
      if (take_reads != 0) begin
        take_reads <= take_reads - 1;
      end else if ((take_spacing >= 6) && (percent() < READ_PAIR_PCT)) begin
        take_reads <= int'($urandom_range(1, 2));
      end
      take_spacing <= take_rd_busy ? 0 : take_spacing + 1;
    end
    take_post_want <= (percent() < 10);
    take_post_desc <= short_desc();
    take_track     <= (percent() < 30);
    take_pop_want  <= (percent() < CTX_POP_PCT);
    take_free_want <= (percent() < ROWS_FREE_PCT);
  end

  always_comb begin
    take_tuser     = (take_jobs.size() != 0) && (take_beat == 0);
    take_tlast     = (take_jobs.size() != 0) && (take_beat + 1 == block_beats(take_jobs[0]));
    take_rd_busy   = (take_reads != 0);
    take_pop       = rst_n && take_pop_want && u_take_harness.ready_valid;
    take_free      = rst_n && take_free_want && (take_rows.size() != 0);
    take_free_rows = take_free ? take_rows[0] : '0;
  end

  assign take_post_req = rst_n && take_post_want;

  // ===========================================================================
  // Ingest to loaded
  // ===========================================================================

  // same source and decode side as above, with a queue head held until
  // ingest takes it
  logic                    load_offer;
  htd_job_t                load_job;
  logic     [   TAG_W-1:0] load_tag;
  logic                    load_track;
  htd_job_t                load_jobs      [$];
  int                      load_beat;
  logic                    load_tvalid;
  logic     [  BEAT_W-1:0] load_tdata;
  logic                    load_tlast;
  logic                    load_tuser;
  int                      load_spacing;
  int                      load_reads;
  logic                    load_rd_busy;
  logic                    load_pop_want;
  logic                    load_pop;
  logic     [LLR_ROW_AW:0] load_rows      [$];
  logic                    load_free_want;
  logic                    load_free;
  logic     [LLR_ROW_AW:0] load_free_rows;

  htd_fv_flow_load #(
    .EARLY_STOP_EN(1'b1),
    .BEAT_GAP     (LOAD_BEAT_GAP)
  ) u_load_harness (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_load_valid   (load_offer),
    .i_load_job     (load_job),
    .i_llr_tvalid   (load_tvalid),
    .i_llr_tdata    (load_tdata),
    .i_llr_tlast    (load_tlast),
    .i_llr_tuser    (load_tuser),
    .i_rd_busy      (load_rd_busy),
    .i_ready_pop    (load_pop),
    .i_llr_free     (load_free),
    .i_llr_free_rows(load_free_rows),
    .i_track        (load_track)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      load_jobs.delete();
      load_rows.delete();
      load_offer   <= 1'b0;
      load_tag     <= '0;
      load_beat    <= 0;
      load_tvalid  <= 1'b0;
      load_spacing <= 0;
      load_reads   <= 0;
    end else begin
      if (load_tvalid && u_load_harness.llr_tready) begin
        if (load_beat + 1 == block_beats(load_jobs[0])) begin
          void'(load_jobs.pop_front());
          load_beat <= 0;
        end else begin
          load_beat <= load_beat + 1;
        end
      end
      if (u_load_harness.load_ready) begin
        load_jobs.push_back(load_job);
      end
      if (u_load_harness.load_ready || !load_offer) begin
        load_offer <= (percent() < 20);
        load_job   <= job_of(short_desc(), load_tag);
        load_tag   <= load_tag + TAG_W'(1);
      end
      if (!load_tvalid || u_load_harness.llr_tready) begin
        load_tvalid <= !load_tvalid || (percent() >= BEAT_IDLE_PCT);
        load_tdata  <= BEAT_W'({$urandom, $urandom, $urandom});
      end
      if (load_free) begin
        void'(load_rows.pop_front());
      end
      if (load_pop) begin
        load_rows.push_back(u_load_harness.ready_ctx.llr_rows);
      end
      if (load_reads != 0) begin
        load_reads <= load_reads - 1;
      end else if ((load_spacing >= 6) && (percent() < READ_PAIR_PCT)) begin
        load_reads <= int'($urandom_range(1, 2));
      end
      load_spacing <= load_rd_busy ? 0 : load_spacing + 1;
    end
    load_track     <= (percent() < 30);
    load_pop_want  <= (percent() < CTX_POP_PCT);
    load_free_want <= (percent() < ROWS_FREE_PCT);
  end

  always_comb begin
    load_tuser     = (load_jobs.size() != 0) && (load_beat == 0);
    load_tlast     = (load_jobs.size() != 0) && (load_beat + 1 == block_beats(load_jobs[0]));
    load_rd_busy   = (load_reads != 0);
    load_pop       = rst_n && load_pop_want && u_load_harness.ready_valid;
    load_free      = rst_n && load_free_want && (load_rows.size() != 0);
    load_free_rows = load_free ? load_rows[0] : '0;
  end

  // ===========================================================================
  // Loaded job to decode start
  // ===========================================================================

  logic                                      start_valid;
  htd_ctx_t                                  start_ctx;
  htd_ctx_t                                  start_q          [    $];
  logic          [       TAG_W-1:0]          start_tag;
  logic          [       ROW_W-1:0]          start_rd_data    [P_MAX];
  htd_siso_out_t                             start_siso       [P_MAX];
  logic          [             1:0][V_W-1:0] start_ext        [P_MAX];
  logic          [             1:0]          start_hd         [P_MAX];
  logic                                      start_take;
  logic                                      start_hd_rd_en;
  logic          [      BANK_W-1:0]          start_hd_rd_bank;
  logic          [   HD_LINE_W-1:0]          start_hd_rd_line;
  logic                                      start_abort;
  logic          [SISO_FWD_LAT-1:0]          start_fwd;

  htd_fv_flow_start #(
    .EARLY_STOP_EN(1'b1)
  ) u_start_harness (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_ready_valid(start_valid),
    .i_ready_ctx  (start_ctx),
    .i_llr_rd_data(start_rd_data),
    .i_siso_out   (start_siso),
    .i_drain_take (start_take),
    .i_hd_rd_en   (start_hd_rd_en),
    .i_hd_rd_bank (start_hd_rd_bank),
    .i_hd_rd_line (start_hd_rd_line),
    .i_abort_req  (start_abort)
  );

  // loaded queue as ingest presents it, head held until popped
  always @(posedge clk) begin
    if (!rst_n) begin
      start_q.delete();
      start_tag <= '0;
    end else begin
      if (u_start_harness.ready_pop) begin
        void'(start_q.pop_front());
      end
      if ((start_q.size() < LOADED_SLOTS) && (percent() < 10)) begin
        start_q.push_back(random_ctx(start_tag));
        start_tag <= start_tag + TAG_W'(1);
      end
    end
  end

  always_comb begin
    start_valid = (start_q.size() != 0);
    start_ctx   = start_valid ? start_q[0] : '0;
  end

  // SISO results leave SISO_FWD_LAT cycles after their forward slot
  always @(posedge clk) begin
    if (!rst_n) begin
      start_fwd <= '0;
    end else begin
      start_fwd <= {start_fwd[SISO_FWD_LAT-2:0], u_start_harness.sched.fwd_valid};
    end
    for (int t = 0; t < P_MAX; t++) begin
      start_rd_data[t] <= ROW_W'({$urandom, $urandom, $urandom});
      start_ext[t]     <= {V_W'($urandom), V_W'($urandom)};
      start_hd[t]      <= 2'($urandom);
    end
    start_take       <= (percent() < DRAIN_TAKE_PCT);
    start_hd_rd_en   <= (percent() < 30);
    start_hd_rd_bank <= BANK_W'($urandom_range(0, P_MAX - 1));
    start_hd_rd_line <= HD_LINE_W'($urandom_range(0, HD_LINES - 1));
    start_abort      <= (int'($urandom_range(0, 999)) < ABORT_PER_MIL);
  end

  always_comb begin
    for (int t = 0; t < P_MAX; t++) begin
      start_siso[t].valid = start_fwd[SISO_FWD_LAT-1];
      start_siso[t].ext   = start_ext[t];
      start_siso[t].hd    = start_hd[t];
    end
  end

  // ===========================================================================
  // Drain record to status word
  // ===========================================================================

  logic                    out_want;
  logic                    out_push;
  htd_drain_t              out_record;
  logic       [ TAG_W-1:0] out_tag;
  logic       [WORD_W-1:0] out_rd_data;
  logic                    out_ready;
  logic                    out_track;

  htd_fv_flow_out #(
    .EARLY_STOP_EN(1'b1),
    .READY_GAP    (OUT_READY_GAP)
  ) u_out_harness (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_push      (out_push),
    .i_record    (out_record),
    .i_hd_rd_data(out_rd_data),
    .i_hd_tready (out_ready),
    .i_track     (out_track)
  );

  function automatic htd_drain_t random_record(input logic [TAG_W-1:0] tag);
    htd_drain_t record;
    record.job         = job_of(valid_desc(), tag);
    record.hd_base     = HD_LINE_W'($urandom_range(0, HD_LINES - 1));
    record.halves      = HALF_W'($urandom_range(1, 2 * ITER_MAX));
    record.cause       = htd_cause_e'($urandom_range(0, 2));
    record.framing_err = (percent() < 5);
    return record;
  endfunction

  // decode pushes a record only into a free slot
  assign out_push = rst_n && out_want && !u_out_harness.drain_full;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_tag    <= '0;
      out_record <= random_record('0);
      out_ready  <= 1'b1;
    end else begin
      if (out_push) begin
        out_tag    <= out_tag + TAG_W'(1);
        out_record <= random_record(out_tag + TAG_W'(1));
      end
      out_ready <= !out_ready || (percent() >= OUT_LOW_PCT);
    end
    out_want    <= (percent() < OUT_PUSH_PCT);
    out_rd_data <= $urandom;
    out_track   <= (percent() < 30);
  end

  // ===========================================================================
  // Run and report
  // ===========================================================================

  initial begin
    int passed;
    int failed;
    wait (cycle == CYCLES);
    htd_sva_tally::report(passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_formal_sva: %0d properties failed or never fired", failed);
    end
    $finish;
  end

endmodule
