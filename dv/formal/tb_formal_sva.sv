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
