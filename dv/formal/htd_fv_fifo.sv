// -----------------------------------------------------------------------------
// htd_fv_fifo.sv : order and occupancy proof harness of htd_fifo
// -----------------------------------------------------------------------------

`include "htd_fv_check.svh"

module htd_fv_fifo #(
  parameter  int DEPTH = 4,
  parameter  int WIDTH = 8,
  localparam int LW    = $clog2(DEPTH + 1)
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_push,
  input logic [WIDTH-1:0] i_data,
  input logic             i_pop,

  // picks the entry whose way through the queue is followed
  input logic i_track
);

  // ===========================================================================
  // Queue under test
  // ===========================================================================

  logic             full;
  logic             empty;
  logic [WIDTH-1:0] head;
  logic [   LW-1:0] level;

  htd_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_push),
    .i_data (i_data),
    .o_full (full),
    .i_pop  (i_pop),
    .o_data (head),
    .o_empty(empty),
    .o_level(level)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // callers check the flags first
  u_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  u_no_overflow :
  assume property (@(posedge i_clk) !i_rst_n || !i_push || !full);
  u_no_underflow :
  assume property (@(posedge i_clk) !i_rst_n || !i_pop || !empty);

  // ===========================================================================
  // Occupancy and one followed entry
  // ===========================================================================

  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_HELD,
    TRACK_DONE
  } track_e;

  logic   [   LW-1:0] held_r;
  track_e             track_r;
  logic   [WIDTH-1:0] track_data_r;
  logic   [   LW-1:0] ahead_r;
  logic               track_leaves;

  assign track_leaves = (track_r == TRACK_HELD) && i_pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= '0;
      track_r <= TRACK_IDLE;
      ahead_r <= '0;
    end else begin
      held_r <= held_r + LW'(i_push) - LW'(i_pop);
      if ((track_r == TRACK_IDLE) && i_push && i_track) begin
        track_r <= TRACK_HELD;
        ahead_r <= held_r - LW'(i_pop);
      end else if (track_leaves) begin
        track_r <= TRACK_DONE;
      end else if ((track_r == TRACK_HELD) && i_pop) begin
        ahead_r <= ahead_r - LW'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if ((track_r == TRACK_IDLE) && i_push && i_track) begin
      track_data_r <= i_data;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifndef FORMAL
  string scope;

  initial begin
    scope = $sformatf("%m");
    htd_sva_tally::expect_property({scope, ".a_level_count"});
    htd_sva_tally::expect_property({scope, ".a_flags"});
    htd_sva_tally::expect_property({scope, ".a_entry_kept"});
    htd_sva_tally::expect_property({scope, ".a_entry_in_order"});
    if (DEPTH < (1 << LW) - 1) begin
      htd_sva_tally::expect_property({scope, ".a_level_bound"});
      htd_sva_tally::expect_property({scope, ".s_level_bound"});
    end
    htd_sva_tally::expect_property({scope, ".s_level_up"});
    htd_sva_tally::expect_property({scope, ".s_level_down"});
    htd_sva_tally::expect_property({scope, ".s_head_stable"});
    htd_sva_tally::expect_property({scope, ".s_in_order"});
  end
`endif

  // the level can only pass DEPTH when its width leaves room for it
  if (DEPTH < (1 << LW) - 1) begin : g_level_bound
    a_level_bound :
    assert property (@(posedge i_clk) init_r || (level <= LW'(DEPTH)))
      `HTD_FV_COUNT(".a_level_bound");
  end

  a_level_count :
  assert property (@(posedge i_clk) init_r || (level == held_r)) `HTD_FV_COUNT(".a_level_count");
  a_flags :
  assert property (@(posedge i_clk)
    init_r || ((full == (level == LW'(DEPTH))) && (empty == (level == '0))))
    `HTD_FV_COUNT(".a_flags");
  a_entry_kept :
  assert property (@(posedge i_clk) init_r || (track_r != TRACK_HELD) || (ahead_r < held_r))
    `HTD_FV_COUNT(".a_entry_kept");
  a_entry_in_order :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !track_leaves || (head == track_data_r))
    `HTD_FV_COUNT(".a_entry_in_order");

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Concurrent form
  // ---------------------------------------------------------------------------

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic [WIDTH-1:0] model_q    [$];
  logic [WIDTH-1:0] model_head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_q.delete();
    end else begin
      if (i_pop && (model_q.size() != 0)) begin
        void'(model_q.pop_front());
      end
      if (i_push) begin
        model_q.push_back(i_data);
      end
    end
  end

  assign model_head = (model_q.size() != 0) ? model_q[0] : '0;

  if (DEPTH < (1 << LW) - 1) begin : g_level_bound_sva
    s_level_bound :
    assert property (level <= LW'(DEPTH)) htd_sva_tally::hit({scope, ".s_level_bound"});
    else htd_sva_tally::fail({scope, ".s_level_bound"});
  end

  s_level_up :
  assert property (i_push && !i_pop |=> level == $past(level) + LW'(1))
  else htd_sva_tally::fail({scope, ".s_level_up"});
  c_level_up :
  cover property (i_push && !i_pop) htd_sva_tally::hit({scope, ".s_level_up"});

  s_level_down :
  assert property (i_pop && !i_push |=> level == $past(level) - LW'(1))
  else htd_sva_tally::fail({scope, ".s_level_down"});
  c_level_down :
  cover property (i_pop && !i_push) htd_sva_tally::hit({scope, ".s_level_down"});

  s_head_stable :
  assert property (!empty && !i_pop |=> !empty && $stable(head))
  else htd_sva_tally::fail({scope, ".s_head_stable"});
  c_head_stable :
  cover property (!empty && !i_pop) htd_sva_tally::hit({scope, ".s_head_stable"});

  s_in_order :
  assert property (i_pop |-> head == model_head)
  else htd_sva_tally::fail({scope, ".s_in_order"});
  c_in_order :
  cover property (i_pop) htd_sva_tally::hit({scope, ".s_in_order"});
`endif

endmodule
