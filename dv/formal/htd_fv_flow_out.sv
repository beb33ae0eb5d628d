// -----------------------------------------------------------------------------
// htd_fv_flow_out.sv : drain record to status word progress harness
// -----------------------------------------------------------------------------

`include "htd_fv_check.svh"

module htd_fv_flow_out
  import htd_pkg::*;
#(
  parameter bit EARLY_STOP_EN = 1'b1,
  parameter int READY_GAP     = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  // drain records pushed at the stop decision
  input logic       i_push,
  input htd_drain_t i_record,

  // hard-decision buffer lines, any value
  input logic [WORD_W-1:0] i_hd_rd_data,

  // output stream
  input logic i_hd_tready,

  // picks the pushed record whose way out is followed
  input logic i_track
);

  localparam int DRAIN_W = $bits(htd_drain_t);
  localparam int LEVEL_W = $clog2(DRAIN_DEPTH + 1);
  localparam int AHEAD_W = $clog2(DRAIN_DEPTH);
  localparam int DRAIN_AW = $clog2(DRAIN_DEPTH);
  localparam int SLOTS_MAX = P_MAX * NWIN_MAX + 2;

  // A block takes its CRC table set-up, two cycles for each slot (one per
  // line, flush and status) and READY_GAP cycles for each word a slot can
  // send. The followed record waits for at most DRAIN_DEPTH - 1 blocks.
  localparam int BLOCK_BOUND = 3 + (2 + READY_GAP) * SLOTS_MAX;
  localparam int STATUS_BOUND = DRAIN_DEPTH * BLOCK_BOUND + 1;
  localparam int WAIT_W = $clog2(STATUS_BOUND + 2);
  localparam int LOW_W = $clog2(READY_GAP + 1);

  // ===========================================================================
  // Drain queue and packer
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // data and status fields checked by the tests
  logic        [   WORD_W-1:0] hd_tdata;
  logic                        hd_tlast;
  logic                        hd_rd_en;
  logic        [   BANK_W-1:0] hd_rd_bank;
  logic        [HD_LINE_W-1:0] hd_rd_line;
  logic                        hd_free;
  logic        [  HD_LINE_W:0] hd_free_lines;
  logic                        status_valid;
  htd_status_t                 status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        drain_full;
  logic                        drain_empty;
  logic        [  DRAIN_W-1:0] drain_data;
  logic        [  LEVEL_W-1:0] drain_level;
  logic                        drain_ready;
  logic                        hd_tvalid;
  logic                        hd_tuser;

  htd_fifo #(
    .WIDTH(DRAIN_W),
    .DEPTH(DRAIN_DEPTH)
  ) u_drain (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_push),
    .i_data (i_record),
    .o_full (drain_full),
    .i_pop  (drain_ready),
    .o_data (drain_data),
    .o_empty(drain_empty),
    .o_level(drain_level)
  );

  htd_out_pack #(
    .EARLY_STOP_EN(EARLY_STOP_EN)
  ) u_pack (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_drain_valid  (!drain_empty),
    .i_drain        (htd_drain_t'(drain_data)),
    .o_drain_ready  (drain_ready),
    .o_hd_rd_en     (hd_rd_en),
    .o_hd_rd_bank   (hd_rd_bank),
    .o_hd_rd_line   (hd_rd_line),
    .i_hd_rd_data   (i_hd_rd_data),
    .o_hd_free      (hd_free),
    .o_hd_free_lines(hd_free_lines),
    .o_hd_tvalid    (hd_tvalid),
    .i_hd_tready    (i_hd_tready),
    .o_hd_tdata     (hd_tdata),
    .o_hd_tlast     (hd_tlast),
    .o_hd_tuser     (hd_tuser),
    .o_status_valid (status_valid),
    .o_status       (status)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic             init_r = 1'b1;
  logic             desc_ok;
  logic             shape_ok;
  logic             record_ok;
  logic [LOW_W-1:0] low_r;

  assign desc_ok   = htd_fv_rules::desc_valid(i_record.job.desc, EARLY_STOP_EN);
  assign shape_ok  = htd_fv_rules::job_shape_ok(i_record.job);
  assign record_ok = desc_ok && shape_ok && (32'(i_record.hd_base) < HD_LINES);

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_hd_tready) begin
      low_r <= '0;
    end else if (low_r != '1) begin
      low_r <= low_r + LOW_W'(1);
    end
  end

  // Decode pushes a record only into a free slot, for a job that passed the
  // post checks. Fairness: TREADY is high at least once in every READY_GAP
  // cycles.
  u_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  u_push_room :
  assume property (@(posedge i_clk) !i_rst_n || !i_push || !drain_full);
  u_valid_record :
  assume property (@(posedge i_clk) !i_push || record_ok);
  u_ready_fair :
  assume property (@(posedge i_clk) !i_rst_n || i_hd_tready || (32'(low_r) < READY_GAP - 1));

  // ===========================================================================
  // One followed record
  // ===========================================================================

  // Cycles since the push, records ahead in the drain queue, and whether
  // any were ahead at the push
  logic               track_held_r;
  logic               behind_r;
  logic [AHEAD_W-1:0] ahead_r;
  logic [ WAIT_W-1:0] wait_r;
  logic               track_start;
  logic               status_sent;
  logic               own_block;
  logic               data_done;
  logic               done;

  assign track_start = !track_held_r && i_push && i_track && i_rst_n;
  assign status_sent = hd_tvalid && i_hd_tready && hd_tuser;
  assign own_block   = track_held_r && (ahead_r == '0);
  assign data_done   = own_block && hd_tvalid && hd_tuser;
  assign done        = own_block && status_sent;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_held_r <= 1'b0;
      behind_r     <= 1'b0;
      ahead_r      <= '0;
      wait_r       <= '0;
    end else if (track_start) begin
      track_held_r <= 1'b1;
      behind_r     <= (drain_level != LEVEL_W'(drain_ready));
      ahead_r      <= AHEAD_W'(drain_level - LEVEL_W'(drain_ready));
      wait_r       <= WAIT_W'(1);
    end else if (track_held_r) begin
      track_held_r <= !done;
      if (status_sent) begin
        ahead_r <= ahead_r - AHEAD_W'(1);
      end
      if (wait_r != '1) begin
        wait_r <= wait_r + WAIT_W'(1);
      end
    end
  end

  // ===========================================================================
  // Packer progress measure
  // ===========================================================================

  // Sequencer states and slot kinds in declaration order
  localparam logic [2:0] SEQ_IDLE = 3'd0;
  localparam logic [2:0] SEQ_LINES = 3'd1;
  localparam logic [2:0] SEQ_FLUSH = 3'd2;
  localparam logic [2:0] SEQ_STATUS = 3'd3;
  localparam logic [2:0] SEQ_WAIT = 3'd4;
  localparam logic [1:0] SLOT_STATUS = 2'd2;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_AW = 2;
  localparam int CRC_GROUPS = 2;

  // The status word is pushed last, so while it waits in the output queue
  // it is the newest entry.
  logic status_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_pending_r <= 1'b0;
    end else begin
      status_pending_r <= (status_pending_r && !status_sent) || u_pack.status_push;
    end
  end

  logic [2:0] seq;
  int         queued;
  int         slot;
  int         lines_left;
  int         slots_total;
  int         slots_left;
  int         startup;
  int         measure;
  logic [1:0] table_state;

  assign seq         = u_pack.state_r;
  assign queued      = int'(u_pack.out_level);
  assign slot        = int'(u_pack.slot_valid_r);
  assign table_state = {1'b0, u_pack.g_crc.u_crc.table_state_r};

  // Slots still to issue, the CRC table set-up still to wait for, and one
  // measure that every cycle lowers. An issue costs two cycles, a slot in
  // flight one, and every word in flight or still to issue READY_GAP, less
  // the cycles the output head has already waited for TREADY.
  always_comb begin
    lines_left = (int'(u_pack.last_bank_r) - int'(u_pack.bank_r)) * (int'(u_pack.last_win_r) + 1)
               + int'(u_pack.last_win_r) - int'(u_pack.win_r) + 1;
    slots_total = (int'(u_pack.last_bank_r) + 1) * (int'(u_pack.last_win_r) + 1)
                + int'(u_pack.need_flush_r) + 1;
    unique case (seq)
      SEQ_IDLE: begin
        slots_left = drain_empty ? 0
                   : (int'(u_pack.head_last_bank) + 1) * (int'(u_pack.head_last_win) + 1)
                     + int'(u_pack.head_need_flush) + 1;
      end
      SEQ_LINES:  slots_left = lines_left + int'(u_pack.need_flush_r) + 1;
      SEQ_FLUSH:  slots_left = 2;
      SEQ_STATUS: slots_left = 1;
      default:    slots_left = 0;
    endcase
    if ((seq != SEQ_IDLE) || drain_empty || u_pack.crc_ready) begin
      startup = 0;
    end else if (table_state != '0) begin
      startup = CRC_GROUPS - int'(u_pack.g_crc.u_crc.group_r);
    end else begin
      startup = CRC_GROUPS + 1;
    end
    measure = startup + 2 * slots_left + slot + READY_GAP * (queued + slot + slots_left)
            - ((queued != 0) ? int'(low_r) : 0);
  end

  // entry j of the output queue, counted from the head
  function automatic logic [1:0] out_flags(input int j);
    logic [OUT_AW-1:0] index;
    index = u_pack.u_out_queue.rd_ptr_r + OUT_AW'(j);
    return u_pack.u_out_queue.u_store.mem_r[index][WORD_W+1:WORD_W];
  endfunction

  // record j of the drain queue, counted from the head
  function automatic htd_drain_t drain_entry(input int j);
    logic [DRAIN_AW-1:0] index;
    index = u_drain.rd_ptr_r + DRAIN_AW'(j);
    return htd_drain_t'(u_drain.u_store.mem_r[index]);
  endfunction

  logic flags_ok;
  logic records_ok;

  always_comb begin
    flags_ok   = 1'b1;
    records_ok = 1'b1;
    for (int j = 0; j < OUT_DEPTH; j++) begin
      if (j < queued) begin
        flags_ok &= (out_flags(j) == ((status_pending_r && (j == queued - 1)) ? 2'b11 : 2'b00));
      end
    end
    for (int j = 0; j < DRAIN_DEPTH; j++) begin
      if (j < int'(drain_level)) begin
        records_ok &= (drain_entry(j).job.nwin != '0) && (32'(drain_entry(j).job.nwin) <= NWIN_MAX)
            && ((1 << drain_entry(j).job.p_log2) <= P_MAX);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifndef FORMAL
  string scope;

  initial begin
    scope = $sformatf("%m");
    htd_sva_tally::expect_property({scope, ".a_help_idle"});
    htd_sva_tally::expect_property({scope, ".a_help_status"});
    htd_sva_tally::expect_property({scope, ".a_help_lines"});
    htd_sva_tally::expect_property({scope, ".a_help_flags"});
    htd_sva_tally::expect_property({scope, ".a_help_table"});
    htd_sva_tally::expect_property({scope, ".a_help_records"});
    htd_sva_tally::expect_property({scope, ".a_help_track"});
    htd_sva_tally::expect_property({scope, ".a_help_measure"});
    htd_sva_tally::expect_property({scope, ".a_out_data_bound"});
    htd_sva_tally::expect_property({scope, ".a_out_status_bound"});
    htd_sva_tally::expect_property({scope, ".s_out_data_bound"});
    htd_sva_tally::expect_property({scope, ".s_out_status_bound"});
    $display("%s: status bound %0d cycles after the decision", scope, STATUS_BOUND);
  end
`endif

  // Helper invariants: a block starts on an empty output queue, its status
  // word is issued last and waits as the newest entry, and the sequencer
  // stays inside the block.
  a_help_idle :
  assert property (@(posedge i_clk)
    init_r || (seq != SEQ_IDLE) || ((queued == 0) && (slot == 0) && !status_pending_r))
    `HTD_FV_COUNT(".a_help_idle");
  a_help_status :
  assert property (@(posedge i_clk)
    init_r || ((queued + slot <= OUT_DEPTH) && (int'(drain_level) <= DRAIN_DEPTH)
               && ((seq == SEQ_IDLE) || !drain_empty)
               && (!status_pending_r || ((seq == SEQ_WAIT) && (slot == 0) && (queued != 0)))
               && ((seq != SEQ_WAIT) || status_pending_r
                   || ((slot == 1) && (u_pack.slot_kind_r == SLOT_STATUS)))))
    `HTD_FV_COUNT(".a_help_status");
  a_help_lines :
  assert property (@(posedge i_clk)
    init_r || (seq == SEQ_IDLE)
    || ((32'(u_pack.last_win_r) < NWIN_MAX) && (queued + slot + slots_left <= slots_total)
        && ((seq != SEQ_LINES)
            || ((u_pack.bank_r <= u_pack.last_bank_r) && (u_pack.win_r <= u_pack.last_win_r)))))
    `HTD_FV_COUNT(".a_help_lines");
  a_help_flags :
  assert property (@(posedge i_clk) init_r || flags_ok) `HTD_FV_COUNT(".a_help_flags");
  a_help_table :
  assert property (@(posedge i_clk)
    init_r || (table_state == '0)
    || ((seq == SEQ_IDLE) && !drain_empty && u_pack.head_checked
        && !u_pack.g_crc.u_crc.table_valid_r
        && (u_pack.g_crc.u_crc.poly_r == u_pack.i_drain.job.desc.crc_poly)))
    `HTD_FV_COUNT(".a_help_table");
  a_help_records :
  assert property (@(posedge i_clk)
    init_r || (records_ok && (u_drain.wr_ptr_r == u_drain.rd_ptr_r + DRAIN_AW'(drain_level))
               && (u_pack.u_out_queue.wr_ptr_r
                   == u_pack.u_out_queue.rd_ptr_r + OUT_AW'(u_pack.out_level))))
    `HTD_FV_COUNT(".a_help_records");
  a_help_track :
  assert property (@(posedge i_clk) init_r || !track_held_r || (LEVEL_W'(ahead_r) < drain_level))
    `HTD_FV_COUNT(".a_help_track");
  a_help_measure :
  assert property (@(posedge i_clk)
    init_r || !track_held_r
    || ((measure >= 1) && (int'(wait_r) + measure + int'(ahead_r) * BLOCK_BOUND <= STATUS_BOUND)))
    `HTD_FV_COUNT(".a_help_measure");

  // every data word has left once the status word heads the output, and
  // the status word leaves within STATUS_BOUND cycles of the decision
  a_out_data_bound :
  assert property (@(posedge i_clk) init_r || !data_done || (32'(wait_r) < STATUS_BOUND))
    `HTD_FV_COUNT(".a_out_data_bound");
  a_out_status_bound :
  assert property (@(posedge i_clk) init_r || !track_held_r || (32'(wait_r) <= STATUS_BOUND))
    `HTD_FV_COUNT(".a_out_status_bound");

  // The assumptions leave a status word behind another block possible.
  c_status_behind :
  cover property (@(posedge i_clk) !init_r && i_rst_n && done && behind_r);

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Concurrent form
  // ---------------------------------------------------------------------------

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); s_out_data_bound :
  assert property (track_start |=> ##[0:STATUS_BOUND-2] data_done)
  else htd_sva_tally::fail({scope, ".s_out_data_bound"});
  c_out_data_bound :
  cover property (track_start) htd_sva_tally::hit({scope, ".s_out_data_bound"});

  s_out_status_bound :
  assert property (track_start |=> ##[0:STATUS_BOUND-1] done)
  else htd_sva_tally::fail({scope, ".s_out_status_bound"});
  c_out_status_bound :
  cover property (track_start) htd_sva_tally::hit({scope, ".s_out_status_bound"});
`endif

endmodule
