// -----------------------------------------------------------------------------
// htd_bank_net.sv : registered read and write crossbars of the SISO array
// -----------------------------------------------------------------------------

module htd_bank_net
  import htd_pkg::*;
#(
  localparam int TERM_W   = 4,
  localparam int HD_BIT_W = $clog2(HD_LINE_ROWS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // job parameters
  input logic [ P_LOG2_W-1:0] i_p_log2,
  input logic [   TERM_W-1:0] i_term_base[P_MAX],
  input logic [          2:0] i_term_f2,
  input logic [HD_LINE_W-1:0] i_hd_base,

  // read request, address stage
  input logic               i_rd_valid,
  input logic               i_rd_natural,
  input logic               i_rd_skip,
  input logic [APRI_AW-1:0] i_rd_pair,
  input logic [ BANK_W-1:0] i_rd_bank   [2],
  input logic [    L_W-1:0] i_rd_offset [2],

  // a-priori memory read port
  output logic [  P_MAX-1:0] o_mem_rd_en  [2],
  output logic [APRI_AW-1:0] o_mem_rd_addr[2],
  input  logic [    V_W-1:0] i_mem_rd_data[2][P_MAX],

  // a-priori words at the SISO inputs
  output logic [1:0][V_W-1:0] o_apri[P_MAX],

  // write request, address stage
  input logic               i_wr_valid,
  input logic               i_wr_natural,
  input logic [APRI_AW-1:0] i_wr_pair,
  input logic [ BANK_W-1:0] i_wr_bank   [2],
  input logic [    L_W-1:0] i_wr_offset [2],

  // SISO results
  input htd_siso_out_t i_siso_out[P_MAX],

  // a-priori memory write port
  output logic [  P_MAX-1:0] o_mem_wr_en  [2],
  output logic [APRI_AW-1:0] o_mem_wr_addr[2],
  output logic [    V_W-1:0] o_mem_wr_data[2][P_MAX],

  // hard-decision buffer write port
  output logic [    P_MAX-1:0] o_hd_wr_en   [2],
  output logic [HD_LINE_W-1:0] o_hd_wr_line [2],
  output logic [ HD_BIT_W-1:0] o_hd_wr_bit  [2],
  output logic [    P_MAX-1:0] o_hd_wr_value[2],

  output logic o_wr_busy
);

  localparam int LINE_SUM_W = HD_LINE_W + 1;

  // ===========================================================================
  // Bank of each SISO
  // ===========================================================================

  logic [TERM_W-1:0] bank_mask;
  logic [ P_MAX-1:0] siso_active;

  assign bank_mask = TERM_W'((1 << i_p_log2) - 1);

  for (genvar t = 0; t < P_MAX; t++) begin : g_active
    assign siso_active[t] = (t >> i_p_log2) == 0;
  end

  // Interleaved bank of SISO t from the bank of Pi(x) in segment 0:
  // (b0 + t * (f1 + 2 f2 x + f2 t L)) mod P, with x only needed modulo 8.
  function automatic logic [BANK_W-1:0] siso_bank(
      input logic [TERM_W-1:0] t, input logic [BANK_W-1:0] base_bank,
      input logic [TERM_W-1:0] term_base, input logic [2:0] f2, input logic [2:0] x,
      input logic [TERM_W-1:0] mask);
    logic [       2:0] f2_x;
    logic [TERM_W-1:0] factor;
    logic [TERM_W-1:0] product;
    f2_x    = 3'(f2 * x);
    factor  = term_base + {f2_x, 1'b0};
    product = TERM_W'(factor * t);
    return BANK_W'((TERM_W'(base_bank) + product) & mask);
  endfunction

  /* verilator coverage_off */  // assertion helper, its arm runs only on a bank collision
  function automatic logic banks_distinct(input logic [BANK_W-1:0] bank[P_MAX],
                                          input logic [P_MAX-1:0] active);
    logic ok;
    ok = 1'b1;
    for (int a = 0; a < P_MAX; a++) begin
      for (int b = a + 1; b < P_MAX; b++) begin
        if (active[a] && active[b] && (bank[a] == bank[b])) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction
  /* verilator coverage_on */

  // ===========================================================================
  // Read path
  // ===========================================================================

  // address stage
  logic [APRI_AW-1:0] rd_row    [2];
  logic [ BANK_W-1:0] rd_sel    [2] [P_MAX];
  logic               rd_live_r;
  logic [APRI_AW-1:0] rd_row_r  [2];
  logic [ BANK_W-1:0] rd_sel_r  [2] [P_MAX];

  for (genvar q = 0; q < 2; q++) begin : g_rd_addr
    assign rd_row[q] = i_rd_natural ? i_rd_pair : APRI_AW'(i_rd_offset[q] >> 1);
    for (genvar t = 0; t < P_MAX; t++) begin : g_siso
      assign rd_sel[q][t] = i_rd_natural ? BANK_W'(t) : siso_bank(
          TERM_W'(t), i_rd_bank[q], i_term_base[t], i_term_f2, {i_rd_pair[1:0], 1'(q)}, bank_mask
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_live_r <= 1'b0;
    end else begin
      rd_live_r <= i_rd_valid && !i_rd_skip;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_row_r <= rd_row;
    rd_sel_r <= rd_sel;
  end

  // memory stage
  logic [ P_MAX-1:0] rd_hit         [2];
  logic              rd_data_live_r;
  logic [BANK_W-1:0] rd_sel_d_r     [2] [P_MAX];

  for (genvar q = 0; q < 2; q++) begin : g_rd_mem
    for (genvar b = 0; b < P_MAX; b++) begin : g_bank
      logic [P_MAX-1:0] claim;
      for (genvar t = 0; t < P_MAX; t++) begin : g_siso
        assign claim[t] = siso_active[t] && (rd_sel_r[q][t] == BANK_W'(b));
      end
      assign rd_hit[q][b] = |claim;
    end
    assign o_mem_rd_en[q]   = rd_live_r ? rd_hit[q] : '0;
    assign o_mem_rd_addr[q] = rd_row_r[q];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_data_live_r <= 1'b0;
    end else begin
      rd_data_live_r <= rd_live_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_sel_d_r <= rd_sel_r;
  end

  // crossbar stage
  logic [1:0][V_W-1:0] apri_r[P_MAX];

  for (genvar t = 0; t < P_MAX; t++) begin : g_rd_xbar
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        apri_r[t] <= '0;
      end else begin
        for (int q = 0; q < 2; q++) begin
          apri_r[t][q] <= rd_data_live_r ? i_mem_rd_data[q][rd_sel_d_r[q][t]] : '0;
        end
      end
    end
    assign o_apri[t] = apri_r[t];
  end

  // ===========================================================================
  // Write path
  // ===========================================================================

  // address stage
  logic [   APRI_AW-1:0] wr_row     [2];
  logic [    BANK_W-1:0] wr_sel     [2] [P_MAX];
  logic [LINE_SUM_W-1:0] line_sum   [2];
  logic [ HD_LINE_W-1:0] line       [2];
  logic                  wr_valid_r;
  logic [   APRI_AW-1:0] wr_row_r   [2];
  logic [    BANK_W-1:0] wr_sel_r   [2] [P_MAX];
  logic [ HD_LINE_W-1:0] wr_line_r  [2];

  for (genvar q = 0; q < 2; q++) begin : g_wr_addr
    assign wr_row[q] = i_wr_natural ? i_wr_pair : APRI_AW'(i_wr_offset[q] >> 1);
    for (genvar t = 0; t < P_MAX; t++) begin : g_siso
      assign wr_sel[q][t] = i_wr_natural ? BANK_W'(t) : siso_bank(
          TERM_W'(t), i_wr_bank[q], i_term_base[t], i_term_f2, {i_wr_pair[1:0], 1'(q)}, bank_mask
      );
    end

    // hard-decision line of the row, modulo the ring length
    assign line_sum[q] = LINE_SUM_W'(i_hd_base) + LINE_SUM_W'(wr_row[q] >> HD_BIT_W);
    assign line[q]     = (line_sum[q] >= LINE_SUM_W'(HD_LINES))
                       ? HD_LINE_W'(line_sum[q] - LINE_SUM_W'(HD_LINES))
                       : HD_LINE_W'(line_sum[q]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= i_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_row_r  <= wr_row;
    wr_sel_r  <= wr_sel;
    wr_line_r <= line;
  end

  // crossbar stage
  logic [    P_MAX-1:0] mem_wr_en_r  [2];
  logic [  APRI_AW-1:0] mem_wr_addr_r[2];
  logic [      V_W-1:0] mem_wr_data_r[2] [P_MAX];
  logic [HD_LINE_W-1:0] hd_line_r    [2];
  logic [ HD_BIT_W-1:0] hd_bit_r     [2];
  logic [    P_MAX-1:0] hd_value_r   [2];

  for (genvar q = 0; q < 2; q++) begin : g_wr_xbar
    for (genvar b = 0; b < P_MAX; b++) begin : g_bank
      logic [P_MAX-1:0] claim;
      logic [  V_W-1:0] ext;
      logic             hd;

      for (genvar t = 0; t < P_MAX; t++) begin : g_siso
        assign claim[t] = siso_active[t] && (wr_sel_r[q][t] == BANK_W'(b));
      end

      always_comb begin
        ext = '0;
        hd  = 1'b0;
        for (int t = 0; t < P_MAX; t++) begin
          ext = ext | (claim[t] ? i_siso_out[t].ext[q] : '0);
          hd  = hd | (claim[t] && i_siso_out[t].hd[q]);
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          mem_wr_en_r[q][b] <= 1'b0;
        end else begin
          mem_wr_en_r[q][b] <= wr_valid_r && (|claim);
        end
      end

      always_ff @(posedge i_clk) begin
        mem_wr_data_r[q][b] <= ext;
        hd_value_r[q][b]    <= hd;
      end
    end

    always_ff @(posedge i_clk) begin
      mem_wr_addr_r[q] <= wr_row_r[q];
      hd_line_r[q]     <= wr_line_r[q];
      hd_bit_r[q]      <= HD_BIT_W'(wr_row_r[q]);
    end

    assign o_mem_wr_en[q]   = mem_wr_en_r[q];
    assign o_mem_wr_addr[q] = mem_wr_addr_r[q];
    assign o_mem_wr_data[q] = mem_wr_data_r[q];
    assign o_hd_wr_en[q]    = mem_wr_en_r[q];
    assign o_hd_wr_line[q]  = hd_line_r[q];
    assign o_hd_wr_bit[q]   = hd_bit_r[q];
    assign o_hd_wr_value[q] = hd_value_r[q];
  end

  assign o_wr_busy = wr_valid_r || (|mem_wr_en_r[0]) || (|mem_wr_en_r[1]);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar q = 0; q < 2; q++) begin : g_check
    a_rd_no_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_live_r |-> banks_distinct(
        rd_sel_r[q], siso_active
    ))
    else $error("htd_bank_net: two SISOs read one sub-bank (parity %0d)", q);

    a_wr_no_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_r |-> banks_distinct(
        wr_sel_r[q], siso_active
    ))
    else $error("htd_bank_net: two SISOs write one sub-bank (parity %0d)", q);

    a_rd_rows_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_live_r |-> (32'(rd_row_r[q]) < APRI_DEPTH))
    else $error("htd_bank_net: read row %0d beyond the memory", rd_row_r[q]);

    a_every_active_bank_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_r |-> ((claimed_banks(
        wr_sel_r[q], siso_active
    )) == siso_active))
    else $error("htd_bank_net: write permutation misses a bank (parity %0d)", q);
  end

  for (genvar t = 0; t < P_MAX; t++) begin : g_out_check
    a_siso_output_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      siso_active[t] |-> (i_siso_out[t].valid == wr_valid_r))
    else $error("htd_bank_net: SISO %0d output off its forward slot", t);
  end

  function automatic logic [P_MAX-1:0] claimed_banks(input logic [BANK_W-1:0] bank[P_MAX],
                                                     input logic [P_MAX-1:0] active);
    logic [P_MAX-1:0] mask;
    mask = '0;
    for (int t = 0; t < P_MAX; t++) begin
      if (active[t]) begin
        mask[bank[t]] = 1'b1;
      end
    end
    return mask;
  endfunction
`endif

endmodule
