// -----------------------------------------------------------------------------
// htd_ingest_rows.sv : beat to segment-row assembly and writes
// -----------------------------------------------------------------------------

module htd_ingest_rows
  import htd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // framed beats
  input  logic              i_beat_valid,
  input  logic [BEAT_W-1:0] i_beat_data,
  input  logic              i_beat_first,
  input  logic              i_beat_cut,
  input  logic              i_beat_end,
  input  logic              i_beat_ferr,
  output logic              o_beat_pop,

  // opened blocks
  input  logic                      i_job_valid,
  input  htd_job_t                  i_job,
  input  logic     [LLR_ROW_AW-1:0] i_job_base,
  input  logic     [  LLR_ROW_AW:0] i_job_rows,
  input  logic     [LLR_ROW_AW-1:0] i_job_section_rows,
  output logic                      o_job_pop,

  // block in assembly
  input  logic                      i_end_ok,
  output logic                      o_block_start,
  output logic                      o_block_end,
  output htd_job_t                  o_block_job,
  output logic     [LLR_ROW_AW-1:0] o_block_base,
  output logic     [  LLR_ROW_AW:0] o_block_rows,
  output logic                      o_block_ferr,

  // tail beat, once every row write of its block is done
  output logic              o_tail_valid,
  output logic [BEAT_W-1:0] o_tail_beat,

  // LLR buffer write port
  input  logic                  i_rd_busy,
  output logic [     P_MAX-1:0] o_wr_en,
  output logic [LLR_ROW_AW-1:0] o_wr_row [P_MAX],
  output logic [     ROW_W-1:0] o_wr_data[P_MAX]
);

  localparam int LANE_W = $clog2(LANES);
  localparam int SECTION_W = 2;
  localparam int REM_W = L_W;

  localparam logic [SECTION_W-1:0] SECTION_TAIL = 2'd3;
  localparam logic [LLR_W-1:0] LLR_LOW = LLR_W'(-(2 ** (LLR_W - 1)));
  localparam logic [LLR_W-1:0] LLR_LOW_CLIP = LLR_W'(-(2 ** (LLR_W - 1) - 1));

  // lane n of the result is lane (n - amount) mod 16 of the beat
  function automatic logic [BEAT_W-1:0] rotate_up(input logic [BEAT_W-1:0] lanes,
                                                  input logic [LANE_W-1:0] amount);
    logic [BEAT_W-1:0] rotated;
    logic [LANE_W-1:0] source;
    for (int lane = 0; lane < LANES; lane++) begin
      source                     = LANE_W'(lane) - amount;
      rotated[lane*LLR_W+:LLR_W] = lanes[source*LLR_W+:LLR_W];
    end
    return rotated;
  endfunction

  function automatic logic [BEAT_W-1:0] clip_beat(input logic [BEAT_W-1:0] lanes);
    logic [BEAT_W-1:0] clipped;
    for (int lane = 0; lane < LANES; lane++) begin
      clipped[lane*LLR_W+:LLR_W] = (lanes[lane*LLR_W+:LLR_W] == LLR_LOW) ? LLR_LOW_CLIP
                                                                        : lanes[lane*LLR_W+:LLR_W];
    end
    return clipped;
  endfunction

  // ===========================================================================
  // Block registers
  // ===========================================================================

  logic                      active_r;
  logic                      begun_r;
  logic                      zero_fill_r;
  logic                      ferr_r;
  htd_job_t                  job_r;
  logic     [LLR_ROW_AW-1:0] base_r;
  logic     [  LLR_ROW_AW:0] rows_r;
  logic     [LLR_ROW_AW-1:0] section_rows_r;
  logic     [    BANK_W-1:0] last_segment_r;

  // position of lane 0 of the next beat
  logic     [ SECTION_W-1:0] section_r;
  logic     [LLR_ROW_AW-1:0] section_base_r;
  logic     [    BANK_W-1:0] segment_r;
  logic     [     REM_W-1:0] remain_r;
  logic     [    LANE_W-1:0] fill_r;
  logic     [LLR_ROW_AW-1:0] open_row_r;

  // ===========================================================================
  // Beat selection
  // ===========================================================================

  logic                      s1_free;
  logic                      tail_slot;
  logic                      cut;
  logic                      zero;
  logic                      beat_avail;
  logic                      emit;
  logic                      take_job;
  logic                      beat_end;
  logic                      beat_ferr;

  assign tail_slot     = (section_r == SECTION_TAIL);
  assign cut           = i_beat_valid && i_beat_cut && begun_r;
  assign zero          = zero_fill_r || cut;
  assign beat_avail    = active_r && (zero || i_beat_valid);
  assign emit          = beat_avail && s1_free && (!tail_slot || i_end_ok);
  assign take_job      = i_job_valid && (!active_r || (emit && tail_slot));
  assign beat_end      = !zero && i_beat_end;
  assign beat_ferr     = cut || (beat_end && i_beat_ferr);

  assign o_beat_pop    = emit && !zero;
  assign o_job_pop     = take_job;
  assign o_block_start = take_job;
  assign o_block_end   = emit && tail_slot;
  assign o_block_job   = job_r;
  assign o_block_base  = base_r;
  assign o_block_rows  = rows_r;
  assign o_block_ferr  = ferr_r || beat_ferr;

  // ===========================================================================
  // Segment and row counters
  // ===========================================================================

  // The segment of lane 0 ends inside this beat when at most 16 of its
  // positions remain. Where the carried lanes and the rest of the segment
  // exceed one row, the segment's last row comes out as a second write.
  logic                  boundary;
  logic [      LANE_W:0] edge_lanes;
  logic                  last_segment;
  logic                  second_row;
  logic [    LANE_W-1:0] next_fill;
  logic [LLR_ROW_AW-1:0] row;

  assign boundary     = (remain_r <= REM_W'(LANES));
  assign edge_lanes   = remain_r[LANE_W:0];
  assign last_segment = (segment_r == last_segment_r);
  assign second_row   = boundary && ((LANE_W + 1)'(fill_r) + edge_lanes > (LANE_W + 1)'(LANES));
  assign next_fill    = LANE_W'(-edge_lanes);
  assign row          = section_base_r + open_row_r;

  logic [ SECTION_W-1:0] section_nxt;
  logic [LLR_ROW_AW-1:0] section_base_nxt;
  logic [    BANK_W-1:0] segment_nxt;
  logic [     REM_W-1:0] remain_nxt;
  logic [    LANE_W-1:0] fill_nxt;
  logic [LLR_ROW_AW-1:0] open_row_nxt;

  always_comb begin
    section_nxt      = section_r;
    section_base_nxt = section_base_r;
    segment_nxt      = segment_r;
    remain_nxt       = remain_r;
    fill_nxt         = fill_r;
    open_row_nxt     = open_row_r;

    if (take_job) begin
      section_nxt      = '0;
      section_base_nxt = i_job_base;
      segment_nxt      = '0;
      remain_nxt       = i_job.l;
      fill_nxt         = '0;
      open_row_nxt     = '0;
    end else if (emit && !tail_slot) begin
      if (!boundary) begin
        remain_nxt   = remain_r - REM_W'(LANES);
        open_row_nxt = open_row_r + LLR_ROW_AW'(1);
      end else if (!last_segment) begin
        segment_nxt  = segment_r + BANK_W'(1);
        remain_nxt   = job_r.l - REM_W'(next_fill);
        fill_nxt     = next_fill;
        open_row_nxt = '0;
      end else begin
        section_nxt      = section_r + SECTION_W'(1);
        section_base_nxt = section_base_r + section_rows_r;
        segment_nxt      = '0;
        remain_nxt       = job_r.l;
        fill_nxt         = '0;
        open_row_nxt     = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      begun_r     <= 1'b0;
      zero_fill_r <= 1'b0;
      ferr_r      <= 1'b0;
    end else if (take_job) begin
      active_r    <= 1'b1;
      begun_r     <= 1'b0;
      zero_fill_r <= 1'b0;
      ferr_r      <= 1'b0;
    end else if (emit) begin
      active_r    <= !tail_slot;
      begun_r     <= 1'b1;
      zero_fill_r <= zero_fill_r || cut || (beat_end && !tail_slot);
      ferr_r      <= ferr_r || beat_ferr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      section_r      <= '0;
      section_base_r <= '0;
      segment_r      <= '0;
      remain_r       <= '0;
      fill_r         <= '0;
      open_row_r     <= '0;
    end else begin
      section_r      <= section_nxt;
      section_base_r <= section_base_nxt;
      segment_r      <= segment_nxt;
      remain_r       <= remain_nxt;
      fill_r         <= fill_nxt;
      open_row_r     <= open_row_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_job) begin
      job_r          <= i_job;
      base_r         <= i_job_base;
      rows_r         <= i_job_rows;
      section_rows_r <= i_job_section_rows;
      last_segment_r <= BANK_W'((1 << i_job.p_log2) - 1);
    end
  end

  // ===========================================================================
  // Rotation stage
  // ===========================================================================

  logic [BEAT_W-1:0] beat;

  assign beat = zero ? '0 : clip_beat(i_beat_data);

  logic                  s1_valid_r;
  logic                  s1_tail_r;
  logic [    BEAT_W-1:0] s1_own_r;
  logic [    BEAT_W-1:0] s1_next_r;
  logic [    LANE_W-1:0] s1_fill_r;
  logic                  s1_switch_r;
  logic                  s1_second_r;
  logic [    BANK_W-1:0] s1_bank_r;
  logic [LLR_ROW_AW-1:0] s1_row_r;
  logic                  w_accept;

  assign s1_free = !s1_valid_r || w_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (s1_free) begin
      s1_valid_r <= emit;
    end
  end

  // s1_own holds the beat in the row alignment of the segment of lane 0,
  // s1_next in that of the segment starting inside the beat.
  always_ff @(posedge i_clk) begin
    if (emit && s1_free) begin
      s1_tail_r   <= tail_slot;
      s1_own_r    <= rotate_up(beat, fill_r);
      s1_next_r   <= rotate_up(beat, next_fill);
      s1_fill_r   <= fill_r;
      s1_switch_r <= boundary && !last_segment;
      s1_second_r <= second_row && !tail_slot;
      s1_bank_r   <= segment_r;
      s1_row_r    <= row;
    end
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================

  // Slot m holds the row completed by a beat, slot d the last row of a
  // segment that ended inside the same beat. The d row goes to the bank of m,
  // so it waits one write cycle. The next beat writes the next segment's bank
  // (or bank 0 after the last segment, which takes no d row when P = 1), so
  // the d row never meets another conflict.
  logic                  m_valid_r;
  logic [    BANK_W-1:0] m_bank_r;
  logic [LLR_ROW_AW-1:0] m_row_r;
  logic [     ROW_W-1:0] m_data_r;
  logic                  d_valid_r;
  logic [    BANK_W-1:0] d_bank_r;
  logic [LLR_ROW_AW-1:0] d_row_r;
  logic [     ROW_W-1:0] d_data_r;
  logic [     ROW_W-1:0] carry_r;

  logic                  same_bank;
  logic                  m_write;
  logic                  d_write;
  logic                  m_free;
  logic                  d_free;
  logic [     ROW_W-1:0] merged;

  assign same_bank = m_valid_r && d_valid_r && (m_bank_r == d_bank_r);
  assign m_write   = !i_rd_busy && m_valid_r;
  assign d_write   = !i_rd_busy && d_valid_r && !same_bank;
  assign m_free    = !m_valid_r || m_write;
  assign d_free    = !d_valid_r || d_write;
  assign w_accept  = s1_valid_r && m_free && ((!s1_second_r && !s1_tail_r) || d_free);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      merged[lane*LLR_W+:LLR_W] = (LANE_W'(lane) < s1_fill_r) ? carry_r[lane*LLR_W+:LLR_W]
                                                              : s1_own_r[lane*LLR_W+:LLR_W];
    end
  end

  logic load_m;
  logic load_d;

  assign load_m = w_accept && !s1_tail_r;
  assign load_d = w_accept && s1_second_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r <= 1'b0;
      d_valid_r <= 1'b0;
    end else begin
      m_valid_r <= load_m || (m_valid_r && !m_write);
      d_valid_r <= load_d || (d_valid_r && !d_write);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_m) begin
      m_bank_r <= s1_bank_r;
      m_row_r  <= s1_row_r;
      m_data_r <= merged;
      carry_r  <= s1_switch_r ? s1_next_r : s1_own_r;
    end
    if (load_d) begin
      d_bank_r <= s1_bank_r;
      d_row_r  <= s1_row_r + LLR_ROW_AW'(1);
      d_data_r <= s1_own_r;
    end
  end

  for (genvar bank = 0; bank < P_MAX; bank++) begin : g_bank
    logic m_here;
    logic d_here;

    assign m_here          = m_write && (m_bank_r == BANK_W'(bank));
    assign d_here          = d_write && (d_bank_r == BANK_W'(bank));
    assign o_wr_en[bank]   = m_here || d_here;
    assign o_wr_row[bank]  = d_here ? d_row_r : m_row_r;
    assign o_wr_data[bank] = d_here ? d_data_r : m_data_r;
  end

  assign o_tail_valid = w_accept && s1_tail_r;
  assign o_tail_beat  = s1_own_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_first_beat_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_beat_pop && !begun_r) |-> i_beat_first)
  else $error("htd_ingest_rows: block does not start with a first beat");

  a_first_beat_cuts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (active_r && begun_r && !zero_fill_r && i_beat_valid && i_beat_first) |-> i_beat_cut)
  else $error("htd_ingest_rows: first beat inside a block without a cut");

  a_tail_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_beat_pop && tail_slot) |-> i_beat_end)
  else $error("htd_ingest_rows: tail beat does not end the block");

  a_segment_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (emit && !tail_slot && boundary) |->
      ((open_row_r + LLR_ROW_AW'(second_row)) == (section_rows_r - LLR_ROW_AW'(1))))
  else $error("htd_ingest_rows: segment ends off its last row");

  a_d_row_waits_for_its_m_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    same_bank |-> ((m_row_r + LLR_ROW_AW'(1)) == d_row_r))
  else $error("htd_ingest_rows: second row blocked by a row of another segment");

  // A second row is written by the time the next one can reach the write
  // stage, because segments span at least two beats.
  a_second_row_never_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s1_valid_r && s1_second_r && m_free) |-> d_free)
  else $error("htd_ingest_rows: second row held behind a pending one");
`endif

endmodule
