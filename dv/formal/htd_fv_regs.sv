// -----------------------------------------------------------------------------
// htd_fv_regs.sv : shadow descriptor and command proof harness
// -----------------------------------------------------------------------------

`include "htd_fv_check.svh"

module htd_fv_regs
  import htd_pkg::*;
#(
  parameter bit EARLY_STOP_EN = 1'b1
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
  input logic [       2:0] i_pprot,

  // decode and ingest side
  input logic             i_dec_active,
  input logic [TAG_W-1:0] i_dec_tag,
  input logic             i_load_ready,

  // events that only reach the status registers
  input logic               i_err_framing,
  input logic               i_err_discard,
  input logic               i_status_valid,
  input htd_status_t        i_status,
  input logic        [31:0] i_switch_idle,
  input logic        [31:0] i_starved_idle,
  input logic        [31:0] i_decode_cycles
);

  localparam int LEVEL_W = 3;

  // ===========================================================================
  // Register file and job controller, wired as in htd_top
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // read path, interrupt and queue head are checked elsewhere
  logic      [ APB_DW-1:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;
  logic                    load_valid;
  htd_job_t                load_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    post_req;
  htd_desc_t               post_desc;
  logic                    post_accept;
  logic                    post_invalid;
  logic                    post_full;
  logic                    abort_req;
  logic      [  TAG_W-1:0] abort_tag;
  logic                    abort_missed;
  logic                    abort_accept;
  logic      [  TAG_W-1:0] next_tag;
  logic      [LEVEL_W-1:0] queue_level;

  htd_apb_regs #(
    .COMPRESS_EN  (1'b1),
    .EARLY_STOP_EN(EARLY_STOP_EN)
  ) u_regs (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .i_pstrb        (i_pstrb),
    .i_pprot        (i_pprot),
    .o_prdata       (prdata),
    .o_pready       (pready),
    .o_pslverr      (pslverr),
    .o_post_req     (post_req),
    .o_post_desc    (post_desc),
    .i_post_accept  (post_accept),
    .i_post_invalid (post_invalid),
    .i_post_full    (post_full),
    .o_abort_req    (abort_req),
    .o_abort_tag    (abort_tag),
    .i_abort_missed (abort_missed),
    .i_next_tag     (next_tag),
    .i_queue_level  (queue_level),
    .i_err_framing  (i_err_framing),
    .i_err_discard  (i_err_discard),
    .i_status_valid (i_status_valid),
    .i_status       (i_status),
    .i_switch_idle  (i_switch_idle),
    .i_starved_idle (i_starved_idle),
    .i_decode_cycles(i_decode_cycles),
    .o_irq          (irq)
  );

  htd_job_ctrl u_job (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_post_req    (post_req),
    .i_post_desc   (post_desc),
    .o_post_accept (post_accept),
    .o_post_invalid(post_invalid),
    .o_post_full   (post_full),
    .i_abort_req   (abort_req),
    .i_abort_tag   (abort_tag),
    .o_abort_missed(abort_missed),
    .o_abort       (abort_accept),
    .i_dec_active  (i_dec_active),
    .i_dec_tag     (i_dec_tag),
    .o_next_tag    (next_tag),
    .o_queue_level (queue_level),
    .o_load_valid  (load_valid),
    .o_load_job    (load_job),
    .i_load_ready  (i_load_ready)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  u_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // ===========================================================================
  // Register accesses as the specification reads them
  // ===========================================================================

  logic wr_access;
  logic wr_desc;
  logic post_cmd;
  logic abort_cmd;
  logic abort_hits;

  assign wr_access = i_rst_n && i_psel && i_penable && i_pwrite;
  assign wr_desc    = wr_access && ((i_paddr == REG_DESC_K) || (i_paddr == REG_DESC_F1)
                                    || (i_paddr == REG_DESC_F2) || (i_paddr == REG_DESC_CTRL)
                                    || (i_paddr == REG_DESC_POLY));
  assign post_cmd = wr_access && (i_paddr == REG_POST) && i_pstrb[0] && i_pwdata[0];
  assign abort_cmd = wr_access && (i_paddr == REG_ABORT) && i_pstrb[0] && i_pwdata[8];
  assign abort_hits = i_dec_active && (i_dec_tag == i_pwdata[TAG_W-1:0]);

  function automatic logic [APB_DW-1:0] lanes(
      input logic [APB_DW-1:0] old_value, input logic [APB_DW-1:0] wdata, input logic [3:0] strobe);
    logic [APB_DW-1:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? wdata[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

  // shadow descriptor after a write to one of its registers
  function automatic htd_desc_t apply_write(
      input htd_desc_t old_desc, input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] wdata,
      input logic [3:0] strobe);
    htd_desc_t              desc;
    logic      [APB_DW-1:0] ctrl;
    desc = old_desc;
    ctrl = APB_DW'({old_desc.es_en, 3'b000, old_desc.scale, 4'b0000, old_desc.iter_limit});
    ctrl = lanes(ctrl, wdata, strobe);
    unique case (addr)
      REG_DESC_K:    desc.k = K_W'(lanes(APB_DW'(old_desc.k), wdata, strobe));
      REG_DESC_F1:   desc.f1 = K_W'(lanes(APB_DW'(old_desc.f1), wdata, strobe));
      REG_DESC_F2:   desc.f2 = K_W'(lanes(APB_DW'(old_desc.f2), wdata, strobe));
      REG_DESC_CTRL: begin
        desc.iter_limit = ctrl[3:0];
        desc.scale      = ctrl[12:8];
        desc.es_en      = ctrl[16] && EARLY_STOP_EN;
      end
      REG_DESC_POLY: desc.crc_poly = CRC_W'(lanes(APB_DW'(old_desc.crc_poly), wdata, strobe));
      default:       ;
    endcase
    return desc;
  endfunction

  // shadow descriptor built from the APB writes alone
  htd_desc_t shadow_r;
  htd_desc_t written;

  assign written = apply_write(post_desc, i_paddr, i_pwdata, i_pstrb);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
    end else if (wr_desc) begin
      shadow_r <= apply_write(shadow_r, i_paddr, i_pwdata, i_pstrb);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifndef FORMAL
  string scope;

  initial begin
    scope = $sformatf("%m");
    htd_sva_tally::expect_property({scope, ".a_shadow_k"});
    htd_sva_tally::expect_property({scope, ".a_shadow_f1"});
    htd_sva_tally::expect_property({scope, ".a_shadow_f2"});
    htd_sva_tally::expect_property({scope, ".a_shadow_ctrl"});
    htd_sva_tally::expect_property({scope, ".a_shadow_poly"});
    htd_sva_tally::expect_property({scope, ".a_post_command"});
    htd_sva_tally::expect_property({scope, ".a_post_takes_shadow"});
    htd_sva_tally::expect_property({scope, ".a_abort_accept"});
    htd_sva_tally::expect_property({scope, ".a_abort_missed"});
    htd_sva_tally::expect_property({scope, ".s_shadow_stable"});
    htd_sva_tally::expect_property({scope, ".s_shadow_written"});
    htd_sva_tally::expect_property({scope, ".s_post_command"});
    htd_sva_tally::expect_property({scope, ".s_post_takes_shadow"});
    htd_sva_tally::expect_property({scope, ".s_abort_in_decode"});
    htd_sva_tally::expect_property({scope, ".s_abort_taken"});
  end
`endif

  // only a write to its own address changes a shadow field
  a_shadow_k :
  assert property (@(posedge i_clk) init_r || (post_desc.k == shadow_r.k))
    `HTD_FV_COUNT(".a_shadow_k");
  a_shadow_f1 :
  assert property (@(posedge i_clk) init_r || (post_desc.f1 == shadow_r.f1))
    `HTD_FV_COUNT(".a_shadow_f1");
  a_shadow_f2 :
  assert property (@(posedge i_clk) init_r || (post_desc.f2 == shadow_r.f2))
    `HTD_FV_COUNT(".a_shadow_f2");
  a_shadow_ctrl :
  assert property (@(posedge i_clk)
    init_r || ((post_desc.iter_limit == shadow_r.iter_limit)
               && (post_desc.scale == shadow_r.scale) && (post_desc.es_en == shadow_r.es_en)))
    `HTD_FV_COUNT(".a_shadow_ctrl");
  a_shadow_poly :
  assert property (@(posedge i_clk) init_r || (post_desc.crc_poly == shadow_r.crc_poly))
    `HTD_FV_COUNT(".a_shadow_poly");

  // a post writes the shadow of its own access cycle into the queue
  a_post_command :
  assert property (@(posedge i_clk) init_r || (post_req == post_cmd))
    `HTD_FV_COUNT(".a_post_command");
  a_post_takes_shadow :
  assert property (@(posedge i_clk)
    init_r || ((u_job.push == post_accept)
               && (!post_accept || ((u_job.job_in.desc == shadow_r)
                                    && (u_job.job_in.tag == next_tag)))))
    `HTD_FV_COUNT(".a_post_takes_shadow");

  // aborts are accepted exactly when the named tag is in decode
  a_abort_accept :
  assert property (@(posedge i_clk) init_r || (abort_accept == (abort_cmd && abort_hits)))
    `HTD_FV_COUNT(".a_abort_accept");
  a_abort_missed :
  assert property (@(posedge i_clk) init_r || (abort_missed == (abort_cmd && !abort_hits)))
    `HTD_FV_COUNT(".a_abort_missed");

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Concurrent form
  // ---------------------------------------------------------------------------

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); s_shadow_stable :
  assert property (!wr_desc |=> $stable(post_desc))
  else htd_sva_tally::fail({scope, ".s_shadow_stable"});
  c_shadow_stable :
  cover property (!wr_desc) htd_sva_tally::hit({scope, ".s_shadow_stable"});

  s_shadow_written :
  assert property (wr_desc |=> post_desc == $past(written))
  else htd_sva_tally::fail({scope, ".s_shadow_written"});
  c_shadow_written :
  cover property (wr_desc) htd_sva_tally::hit({scope, ".s_shadow_written"});

  s_post_command :
  assert property (post_cmd |-> post_req)
  else htd_sva_tally::fail({scope, ".s_post_command"});
  c_post_command :
  cover property (post_cmd) htd_sva_tally::hit({scope, ".s_post_command"});

  s_post_takes_shadow :
  assert property (post_accept |-> u_job.push && (u_job.job_in.desc == shadow_r) && (u_job.job_in.tag == next_tag))
  else htd_sva_tally::fail({scope, ".s_post_takes_shadow"});
  c_post_takes_shadow :
  cover property (post_accept) htd_sva_tally::hit({scope, ".s_post_takes_shadow"});

  s_abort_in_decode :
  assert property (abort_accept |-> i_dec_active && (i_dec_tag == abort_tag))
  else htd_sva_tally::fail({scope, ".s_abort_in_decode"});
  c_abort_in_decode :
  cover property (abort_accept) htd_sva_tally::hit({scope, ".s_abort_in_decode"});

  s_abort_taken :
  assert property (abort_cmd && abort_hits |-> abort_accept && !abort_missed)
  else htd_sva_tally::fail({scope, ".s_abort_taken"});
  c_abort_taken :
  cover property (abort_cmd && abort_hits) htd_sva_tally::hit({scope, ".s_abort_taken"});
`endif

endmodule
