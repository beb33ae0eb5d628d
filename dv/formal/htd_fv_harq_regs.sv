// -----------------------------------------------------------------------------
// htd_fv_harq_regs.sv : HARQ shadow descriptor and post proof harness
// -----------------------------------------------------------------------------

`include "htd_fv_check.svh"

module htd_fv_harq_regs
  import htd_harq_pkg::*;
#(
  parameter int WBUF_N = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  // APB4 requests
  input logic              i_psel,
  input logic              i_penable,
  input logic              i_pwrite,
  input logic [APB_AW-1:0] i_paddr,
  input logic [APB_DW-1:0] i_pwdata,
  input logic [       3:0] i_pstrb,

  // stage units
  input logic             i_pre_done,
  input logic             i_acc_done,
  input harq_acc_result_t i_acc_result,
  input logic             i_out_first,
  input logic             i_out_done,
  input logic             i_wb_done,

  // picks the accepted post that is followed
  input logic i_track
);

  // ===========================================================================
  // Register file and job controller, wired as in htd_harq_top
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // read path, interrupt and later stages are checked elsewhere
  logic         [APB_DW-1:0] prdata;
  logic                      pslverr;
  logic                      irq;
  harq_ctx_t                 pre_ctx;
  harq_ctx_t                 out_ctx;
  logic                      out_abort;
  harq_ctx_t                 wb_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      pready;
  harq_desc_t                desc;
  logic                      post_req;
  logic                      post_accept;
  logic                      post_invalid;
  logic                      post_full;
  logic                      abort_req;
  logic         [ TAG_W-1:0] abort_tag;
  logic                      abort_missed;
  logic         [ TAG_W-1:0] next_tag;
  logic         [       2:0] queue_level;
  logic                      status_push;
  harq_status_t              status;
  logic                      status_full;
  logic                      pre_start;
  logic                      acc_start;
  harq_ctx_t                 acc_ctx;
  logic                      out_start;
  logic                      wb_start;

  htd_harq_regs #(
    .WBUF_N(WBUF_N)
  ) u_regs (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .i_pstrb        (i_pstrb),
    .o_prdata       (prdata),
    .o_pready       (pready),
    .o_pslverr      (pslverr),
    .o_desc         (desc),
    .o_post_req     (post_req),
    .i_post_accept  (post_accept),
    .i_post_invalid (post_invalid),
    .i_post_full    (post_full),
    .o_abort_req    (abort_req),
    .o_abort_tag    (abort_tag),
    .i_abort_missed (abort_missed),
    .i_next_tag     (next_tag),
    .i_queue_level  (queue_level),
    .i_status_push  (status_push),
    .i_status       (status),
    .o_status_full  (status_full),
    .i_framing_event(1'b0),
    .i_discard_event(1'b0),
    .o_irq          (irq)
  );

  htd_harq_job #(
    .WBUF_N(WBUF_N)
  ) u_job (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_post_desc   (desc),
    .i_post_req    (post_req),
    .o_post_accept (post_accept),
    .o_post_invalid(post_invalid),
    .o_post_full   (post_full),
    .i_abort_req   (abort_req),
    .i_abort_tag   (abort_tag),
    .o_abort_missed(abort_missed),
    .o_next_tag    (next_tag),
    .o_queue_level (queue_level),
    .o_pre_start   (pre_start),
    .o_pre_ctx     (pre_ctx),
    .i_pre_done    (i_pre_done),
    .o_acc_start   (acc_start),
    .o_acc_ctx     (acc_ctx),
    .i_acc_done    (i_acc_done),
    .i_acc_result  (i_acc_result),
    .o_out_start   (out_start),
    .o_out_ctx     (out_ctx),
    .o_out_abort   (out_abort),
    .i_out_first   (i_out_first),
    .i_out_done    (i_out_done),
    .o_wb_start    (wb_start),
    .o_wb_ctx      (wb_ctx),
    .i_wb_done     (i_wb_done),
    .o_status_push (status_push),
    .o_status      (status),
    .i_status_full (status_full)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // APB4: every access phase follows a setup phase, or an access phase that
  // PREADY held, with the same request.
  logic              setup_r;
  logic              held_r;
  logic              write_r;
  logic [APB_AW-1:0] addr_r;
  logic [APB_DW-1:0] wdata_r;
  logic [       3:0] strobe_r;

  always_ff @(posedge i_clk) begin
    setup_r  <= i_psel && !i_penable;
    held_r   <= i_psel && i_penable && !pready;
    write_r  <= i_pwrite;
    addr_r   <= i_paddr;
    wdata_r  <= i_pwdata;
    strobe_r <= i_pstrb;
  end

  // stage units answer only while they hold a job
  logic pre_busy_r;
  logic acc_busy_r;
  logic out_busy_r;
  logic wb_busy_r;
  logic out_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_busy_r  <= 1'b0;
      acc_busy_r  <= 1'b0;
      out_busy_r  <= 1'b0;
      wb_busy_r   <= 1'b0;
      out_first_r <= 1'b0;
    end else begin
      pre_busy_r  <= (pre_busy_r && !i_pre_done) || pre_start;
      acc_busy_r  <= (acc_busy_r && !i_acc_done) || acc_start;
      out_busy_r  <= (out_busy_r && !i_out_done) || out_start;
      wb_busy_r   <= (wb_busy_r && !i_wb_done) || wb_start;
      out_first_r <= (out_first_r && !i_out_done && !out_start) || i_out_first;
    end
  end

  u_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  u_apb_access :
  assume property (@(posedge i_clk)
    init_r || !(i_psel && i_penable)
    || ((setup_r || held_r) && (i_pwrite == write_r) && (i_paddr == addr_r)
        && (i_pwdata == wdata_r) && (i_pstrb == strobe_r)));
  u_pre_done :
  assume property (@(posedge i_clk) !i_rst_n || !i_pre_done || pre_busy_r);
  u_acc_done :
  assume property (@(posedge i_clk) !i_rst_n || !i_acc_done || acc_busy_r);
  u_out_first :
  assume property (@(posedge i_clk) !i_rst_n || !i_out_first || (out_busy_r && !out_first_r));
  u_out_done :
  assume property (@(posedge i_clk) !i_rst_n || !i_out_done || (out_busy_r && out_first_r));
  u_wb_done :
  assume property (@(posedge i_clk) !i_rst_n || !i_wb_done || wb_busy_r);

  // ===========================================================================
  // Register writes as the specification reads them
  // ===========================================================================

  logic wr_access;
  logic wr_desc;
  logic post_cmd;
  logic abort_cmd;

  assign wr_access = i_rst_n && i_psel && i_penable && i_pwrite && (i_paddr[1:0] == 2'b00);
  assign wr_desc = wr_access && ((i_paddr == REG_DESC_K) || (i_paddr == REG_DESC_E)
                                 || (i_paddr == REG_DESC_NCB) || (i_paddr == REG_DESC_CTRL)
                                 || (i_paddr == REG_DESC_BASE));
  assign post_cmd = wr_access && (i_paddr == REG_POST) && i_pstrb[0] && i_pwdata[0];
  assign abort_cmd = wr_access && (i_paddr == REG_ABORT) && i_pstrb[0] && i_pwdata[8];

  function automatic logic [APB_DW-1:0] lanes(
      input logic [APB_DW-1:0] old_value, input logic [APB_DW-1:0] wdata, input logic [3:0] strobe);
    logic [APB_DW-1:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? wdata[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

  // shadow descriptor after a write to one of its registers
  function automatic harq_desc_t apply_write(
      input harq_desc_t old_desc, input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] wdata,
      input logic [3:0] strobe);
    harq_desc_t              d;
    logic       [APB_DW-1:0] word;
    d = old_desc;
    unique case (addr)
      REG_DESC_K: begin
        word = lanes({10'd0, old_desc.f, 3'd0, old_desc.k}, wdata, strobe);
        d.k  = word[12:0];
        d.f  = word[21:16];
      end
      REG_DESC_E:    d.e = E_W'(lanes(APB_DW'(old_desc.e), wdata, strobe));
      REG_DESC_NCB:  d.ncb = NCB_W'(lanes(APB_DW'(old_desc.ncb), wdata, strobe));
      REG_DESC_CTRL: begin
        word = lanes(
            {
              14'd0,
              old_desc.out_shift,
              3'd0,
              old_desc.store,
              2'd0,
              old_desc.mode,
              1'b0,
              old_desc.k0_col
            },
            wdata,
            strobe
        );
        d.k0_col = word[6:0];
        d.mode = word[9:8];
        d.store = word[12];
        d.out_shift = word[17:16];
      end
      REG_DESC_BASE: d.base = BASE_W'(lanes(APB_DW'(old_desc.base), wdata, strobe));
      default:       ;
    endcase
    return d;
  endfunction

  harq_desc_t shadow_r;
  harq_desc_t desc_prev_r;
  logic       wr_desc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r  <= '0;
      wr_desc_r <= 1'b1;
    end else begin
      if (wr_desc) begin
        shadow_r <= apply_write(shadow_r, i_paddr, i_pwdata, i_pstrb);
      end
      wr_desc_r <= wr_desc;
    end
    desc_prev_r <= desc;
  end

  // ===========================================================================
  // Followed post
  // ===========================================================================

  logic                   x_held_r;
  logic       [TAG_W-1:0] x_tag_r;
  harq_desc_t             x_desc_r;
  logic                   x_start;
  logic                   x_arrives;

  assign x_start   = i_rst_n && post_accept && i_track && !x_held_r;
  assign x_arrives = x_held_r && acc_start && (acc_ctx.job.tag == x_tag_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_held_r <= 1'b0;
    end else if (x_start) begin
      x_held_r <= 1'b1;
    end else if (x_arrives) begin
      x_held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (x_start) begin
      x_tag_r  <= next_tag;
      x_desc_r <= desc;
    end
  end

  logic post_answer_ok;
  logic arrival_ok;
  logic tag_held;

  // A valid post is also refused as full while a stage still holds the job
  // with the tag it would take.
  assign tag_held = (u_job.pre_valid_r && (u_job.pre_ctx_r.job.tag == next_tag))
      || (u_job.acc_valid_r && (u_job.acc_ctx_r.job.tag == next_tag))
      || (u_job.out_valid_r && (u_job.out_ctx_r.job.tag == next_tag))
      || (u_job.wb_valid_r && (u_job.wb_ctx_r.job.tag == next_tag));

  assign post_answer_ok = !post_req || (htd_fv_harq_rules::desc_valid(
      shadow_r
  ) ? ((queue_level == 3'(QUEUE_DEPTH)) || tag_held ? (post_full && !post_accept) : (
       post_accept && !post_full)) && !post_invalid : (post_invalid && !post_accept && !post_full));
  assign arrival_ok = !x_arrives
      || ((acc_ctx.job.desc == x_desc_r) && htd_fv_harq_rules::job_derived(
      acc_ctx.job
  ));

  // ===========================================================================
  // Job controller state against the followed post
  // ===========================================================================

  // The followed job sits in the descriptor queue at its tag's distance from
  // the head, in prefill, or in accumulate in its start cycle, and holds the
  // job derived from its post. Queued tags run on from the head and the
  // stages hold the tags just below it, so no other job carries the followed
  // tag to accumulate. These invariants make the arrival check inductive.
  localparam int SLOT_W = $clog2(QUEUE_DEPTH);

  harq_job_t             expected_job;
  harq_job_t             shadow_job;
  logic      [TAG_W-1:0] x_offset;
  harq_job_t             x_queued;
  logic                  x_in_queue;
  logic                  queue_tags_ok;
  logic                  stage_tags_ok;
  logic                  check_ok;
  logic                  followed_ok;

  assign expected_job = htd_fv_harq_rules::job_of(x_desc_r, x_tag_r);
  assign shadow_job = htd_fv_harq_rules::job_of(desc, '0);
  assign x_offset = x_tag_r - u_job.head_tag_r;
  assign x_queued     = harq_job_t'(u_job.u_queue.u_store.mem_r[u_job.u_queue.rd_ptr_r
                                                                + SLOT_W'(x_offset)]);
  assign x_in_queue = x_offset < TAG_W'(u_job.u_queue.level_r);

  // queued tags from the head's on
  always_comb begin
    queue_tags_ok = (32'(u_job.u_queue.level_r) <= QUEUE_DEPTH)
                    && (u_job.u_queue.wr_ptr_r
                        == u_job.u_queue.rd_ptr_r + SLOT_W'(u_job.u_queue.level_r))
                    && (u_job.next_tag_r == u_job.head_tag_r + TAG_W'(u_job.u_queue.level_r));
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      harq_job_t queued;
      queued = harq_job_t'(u_job.u_queue.u_store.mem_r[u_job.u_queue.rd_ptr_r+SLOT_W'(entry)]);
      if (entry < int'(u_job.u_queue.level_r)) begin
        queue_tags_ok = queue_tags_ok && (queued.tag == u_job.head_tag_r + TAG_W'(entry));
      end
    end
  end

  // prefill and a starting accumulate hold the tags just below the head
  assign stage_tags_ok = (!u_job.pre_valid_r
                          || (u_job.pre_ctx_r.job.tag == u_job.head_tag_r - TAG_W'(1)))
                         && (!u_job.acc_start_r
                             || (u_job.acc_ctx_r.job.tag
                                 == u_job.head_tag_r - TAG_W'(1) - TAG_W'(u_job.pre_valid_r)));

  // The verdict register answers for the shadow of the cycle before, which
  // no write changed when that cycle was a setup phase.
  assign check_ok = (!held_r || u_job.u_check.o_invalid)
                    && (!setup_r || u_job.u_check.o_invalid
                        || ((u_job.u_check.o_r == shadow_job.r)
                            && (u_job.u_check.o_nd == shadow_job.nd)
                            && (u_job.u_check.o_k0 == shadow_job.k0)
                            && (u_job.u_check.o_groups == shadow_job.groups)));

  assign followed_ok = !x_held_r || x_arrives
                       || (x_in_queue ? (x_queued == expected_job)
                           : (u_job.pre_valid_r && (u_job.pre_ctx_r.job == expected_job)));

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifndef FORMAL
  string scope;

  initial begin
    scope = $sformatf("%m");
    htd_sva_tally::expect_property({scope, ".a_shadow"});
    htd_sva_tally::expect_property({scope, ".a_shadow_stable"});
    htd_sva_tally::expect_property({scope, ".a_post_command"});
    htd_sva_tally::expect_property({scope, ".a_post_answer"});
    htd_sva_tally::expect_property({scope, ".a_abort_command"});
    htd_sva_tally::expect_property({scope, ".a_post_whole"});
    htd_sva_tally::expect_property({scope, ".a_inv_queue_tags"});
    htd_sva_tally::expect_property({scope, ".a_inv_stage_tags"});
    htd_sva_tally::expect_property({scope, ".a_inv_check"});
    htd_sva_tally::expect_property({scope, ".a_inv_followed"});
    htd_sva_tally::expect_property({scope, ".s_shadow_stable"});
    htd_sva_tally::expect_property({scope, ".s_shadow_written"});
    htd_sva_tally::expect_property({scope, ".s_post_command"});
    htd_sva_tally::expect_property({scope, ".s_post_answer"});
    htd_sva_tally::expect_property({scope, ".s_post_whole"});
  end
`endif

  // the shadow changes only by its own registers' writes, in the next cycle
  a_shadow :
  assert property (@(posedge i_clk) init_r || !i_rst_n || (desc == shadow_r))
    `HTD_FV_COUNT(".a_shadow");
  a_shadow_stable :
  assert property (@(posedge i_clk) init_r || !i_rst_n || wr_desc_r || (desc == desc_prev_r))
    `HTD_FV_COUNT(".a_shadow_stable");

  // a post is answered once, from the shadow of its access cycle
  a_post_command :
  assert property (@(posedge i_clk) init_r || !i_rst_n || (post_req == post_cmd))
    `HTD_FV_COUNT(".a_post_command");
  a_post_answer :
  assert property (@(posedge i_clk) init_r || !i_rst_n || post_answer_ok)
    `HTD_FV_COUNT(".a_post_answer");
  a_abort_command :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n || ((abort_req == abort_cmd) && (!abort_req || (abort_tag == i_pwdata[7:0]))))
    `HTD_FV_COUNT(".a_abort_command");

  // the job carries the shadow of its post, whatever was written since
  a_post_whole :
  assert property (@(posedge i_clk) init_r || !i_rst_n || arrival_ok)
    `HTD_FV_COUNT(".a_post_whole");

  // invariants that make the arrival check inductive
  a_inv_queue_tags :
  assert property (@(posedge i_clk) init_r || !i_rst_n || queue_tags_ok)
    `HTD_FV_COUNT(".a_inv_queue_tags");
  a_inv_stage_tags :
  assert property (@(posedge i_clk) init_r || !i_rst_n || stage_tags_ok)
    `HTD_FV_COUNT(".a_inv_stage_tags");
  a_inv_check :
  assert property (@(posedge i_clk) init_r || !i_rst_n || check_ok) `HTD_FV_COUNT(".a_inv_check");
  a_inv_followed :
  assert property (@(posedge i_clk) init_r || !i_rst_n || followed_ok)
    `HTD_FV_COUNT(".a_inv_followed");

  // The assumptions leave rewritten shadows behind a queued post possible.
  c_arrival_rewritten :
  cover property (@(posedge i_clk) !init_r && i_rst_n && x_arrives && (desc != x_desc_r));
  c_post_full :
  cover property (@(posedge i_clk) !init_r && i_rst_n && post_full);

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Concurrent form
  // ---------------------------------------------------------------------------

  harq_desc_t written;

  assign written = apply_write(desc, i_paddr, i_pwdata, i_pstrb);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); s_shadow_stable :
  assert property (!wr_desc |=> $stable(desc))
  else htd_sva_tally::fail({scope, ".s_shadow_stable"});
  c_shadow_stable :
  cover property (!wr_desc) htd_sva_tally::hit({scope, ".s_shadow_stable"});

  s_shadow_written :
  assert property (wr_desc |=> desc == $past(written))
  else htd_sva_tally::fail({scope, ".s_shadow_written"});
  c_shadow_written :
  cover property (wr_desc) htd_sva_tally::hit({scope, ".s_shadow_written"});

  s_post_command :
  assert property (post_cmd |-> post_req)
  else htd_sva_tally::fail({scope, ".s_post_command"});
  c_post_command :
  cover property (post_cmd) htd_sva_tally::hit({scope, ".s_post_command"});

  s_post_answer :
  assert property (post_req |-> post_answer_ok)
  else htd_sva_tally::fail({scope, ".s_post_answer"});
  c_post_answer :
  cover property (post_req) htd_sva_tally::hit({scope, ".s_post_answer"});

  s_post_whole :
  assert property (x_arrives |-> (acc_ctx.job.desc == x_desc_r) && htd_fv_harq_rules::job_derived(
      acc_ctx.job
  ))
  else htd_sva_tally::fail({scope, ".s_post_whole"});
  c_post_whole :
  cover property (x_arrives) htd_sva_tally::hit({scope, ".s_post_whole"});
`endif

endmodule
