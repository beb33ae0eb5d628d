// -----------------------------------------------------------------------------
// htd_fv_net_chk.sv : exclusive sub-bank ownership checks
// -----------------------------------------------------------------------------

`include "htd_fv_check.svh"

module htd_fv_net_chk
  import htd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic [P_LOG2_W-1:0] i_p_log2,

  // registered bank selects of the read and write crossbars
  input logic              i_rd_live,
  input logic [BANK_W-1:0] i_rd_sel [2][P_MAX],
  input logic              i_wr_live,
  input logic [BANK_W-1:0] i_wr_sel [2][P_MAX],

  // enables at the a-priori memory
  input logic [P_MAX-1:0] i_mem_rd_en[2],
  input logic [P_MAX-1:0] i_mem_wr_en[2]
);

  // ===========================================================================
  // Active SISOs and their banks
  // ===========================================================================

  logic             init_r = 1'b1;
  logic [P_MAX-1:0] active;
  logic             rd_distinct;
  logic             wr_distinct;
  logic             wr_live_d_r;
  logic [P_MAX-1:0] active_d_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // the write enables leave one cycle after the write selects
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_live_d_r <= 1'b0;
    end else begin
      wr_live_d_r <= i_wr_live;
    end
    active_d_r <= active;
  end

  // P = 2^p_log2 SISOs from SISO 0 up
  assign active = P_MAX'((1 << (1 << i_p_log2)) - 1);

  function automatic logic distinct(input logic [BANK_W-1:0] sel[P_MAX],
                                    input logic [P_MAX-1:0] mask);
    logic ok;
    ok = 1'b1;
    for (int a = 0; a < P_MAX; a++) begin
      for (int b = a + 1; b < P_MAX; b++) begin
        if (mask[a] && mask[b] && (sel[a] == sel[b])) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  assign rd_distinct = distinct(i_rd_sel[0], active) && distinct(i_rd_sel[1], active);
  assign wr_distinct = distinct(i_wr_sel[0], active) && distinct(i_wr_sel[1], active);

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifndef FORMAL
  string scope;

  initial begin
    scope = $sformatf("%m");
    htd_sva_tally::expect_property({scope, ".a_rd_exclusive"});
    htd_sva_tally::expect_property({scope, ".a_wr_exclusive"});
    htd_sva_tally::expect_property({scope, ".a_rd_port"});
    htd_sva_tally::expect_property({scope, ".a_wr_port"});
    htd_sva_tally::expect_property({scope, ".s_rd_exclusive"});
    htd_sva_tally::expect_property({scope, ".s_wr_exclusive"});
    htd_sva_tally::expect_property({scope, ".s_rd_port"});
    htd_sva_tally::expect_property({scope, ".s_wr_port"});
  end
`endif

  // no two active SISOs select one sub-bank of a parity in a cycle
  a_rd_exclusive :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !i_rd_live || rd_distinct)
    `HTD_FV_COUNT(".a_rd_exclusive");
  a_wr_exclusive :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !i_wr_live || wr_distinct)
    `HTD_FV_COUNT(".a_wr_exclusive");

  // so every access cycle enables exactly the P sub-banks of each parity
  a_rd_port :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n
    || ((i_mem_rd_en[0] == (i_rd_live ? active : '0))
        && (i_mem_rd_en[1] == (i_rd_live ? active : '0))))
    `HTD_FV_COUNT(".a_rd_port");
  a_wr_port :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n
    || ((i_mem_wr_en[0] == (wr_live_d_r ? active_d_r : '0))
        && (i_mem_wr_en[1] == (wr_live_d_r ? active_d_r : '0))))
    `HTD_FV_COUNT(".a_wr_port");

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Concurrent form
  // ---------------------------------------------------------------------------

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); s_rd_exclusive :
  assert property (i_rd_live |-> rd_distinct)
  else htd_sva_tally::fail({scope, ".s_rd_exclusive"});
  c_rd_exclusive :
  cover property (i_rd_live) htd_sva_tally::hit({scope, ".s_rd_exclusive"});

  s_wr_exclusive :
  assert property (i_wr_live |-> wr_distinct)
  else htd_sva_tally::fail({scope, ".s_wr_exclusive"});
  c_wr_exclusive :
  cover property (i_wr_live) htd_sva_tally::hit({scope, ".s_wr_exclusive"});

  s_rd_port :
  assert property (i_rd_live |-> (i_mem_rd_en[0] == active) && (i_mem_rd_en[1] == active))
  else htd_sva_tally::fail({scope, ".s_rd_port"});
  c_rd_port :
  cover property (i_rd_live) htd_sva_tally::hit({scope, ".s_rd_port"});

  s_wr_port :
  assert property (i_wr_live |=> (i_mem_wr_en[0] == active_d_r) && (i_mem_wr_en[1] == active_d_r))
  else htd_sva_tally::fail({scope, ".s_wr_port"});
  c_wr_port :
  cover property (i_wr_live) htd_sva_tally::hit({scope, ".s_wr_port"});
`endif

endmodule

bind htd_bank_net htd_fv_net_chk u_fv_net_chk (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_p_log2   (i_p_log2),
  .i_rd_live  (rd_live_r),
  .i_rd_sel   (rd_sel_r),
  .i_wr_live  (wr_valid_r),
  .i_wr_sel   (wr_sel_r),
  .i_mem_rd_en(o_mem_rd_en),
  .i_mem_wr_en(o_mem_wr_en)
);
