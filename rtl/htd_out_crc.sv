// -----------------------------------------------------------------------------
// htd_out_crc.sv : word-parallel CRC check of delivered bits
// -----------------------------------------------------------------------------

module htd_out_crc
  import htd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // power table for a polynomial
  input  logic [CRC_W-1:0] i_poly,
  input  logic             i_prepare,
  output logic             o_ready,

  // words of one block, bit 0 first
  input  logic              i_start,
  input  logic              i_valid,
  input  logic [WORD_W-1:0] i_word,
  output logic              o_pass
);

  // Each word is folded into the remainder in two halves of STEP_W bits, so
  // the table holds x^24 to x^(24 + STEP_W - 1) modulo g.
  localparam int STEP_W = 16;
  localparam int STEPS = WORD_W / STEP_W;
  localparam int POWERS = STEP_W;
  localparam int LOW_POWER = CRC_W;
  localparam int SPAN = CRC_W + STEP_W;
  localparam int BUILD_STEPS = 8;
  localparam int BUILD_GROUPS = POWERS / BUILD_STEPS;
  localparam int GROUP_W = (BUILD_GROUPS > 1) ? $clog2(BUILD_GROUPS) : 1;

  typedef enum logic {
    TABLE_IDLE  = 1'b0,
    TABLE_BUILD = 1'b1
  } table_state_e;

  // multiply by x modulo g
  function automatic logic [CRC_W-1:0] times_x(input logic [CRC_W-1:0] value,
                                               input logic [CRC_W-1:0] poly);
    return {value[CRC_W-2:0], 1'b0} ^ (value[CRC_W-1] ? poly : '0);
  endfunction

  // ===========================================================================
  // Power table
  // ===========================================================================

  // power_r[i] holds x^(24 + i) mod g. It is built eight entries a cycle and
  // kept while later blocks use the same polynomial.
  table_state_e               table_state_r;
  table_state_e               table_state_nxt;
  logic         [GROUP_W-1:0] group_r;
  logic         [GROUP_W-1:0] group_nxt;
  logic                       table_valid_r;
  logic                       table_valid_nxt;
  logic         [  CRC_W-1:0] poly_r;
  logic         [  CRC_W-1:0] poly_nxt;
  logic         [  CRC_W-1:0] chain_r;
  logic         [  CRC_W-1:0] power_r         [     POWERS];
  logic         [  CRC_W-1:0] group_power     [BUILD_STEPS];
  logic                       poly_match;

  assign poly_match = table_valid_r && (poly_r == i_poly);
  assign o_ready    = poly_match;

  always_comb begin
    group_power[0] = (group_r == '0) ? poly_r : times_x(chain_r, poly_r);
    for (int step = 1; step < BUILD_STEPS; step++) begin
      group_power[step] = times_x(group_power[step-1], poly_r);
    end
  end

  always_comb begin
    table_state_nxt = table_state_r;
    group_nxt       = group_r;
    table_valid_nxt = table_valid_r;
    poly_nxt        = poly_r;
    case (table_state_r)
      TABLE_IDLE: begin
        if (i_prepare && !poly_match) begin
          table_state_nxt = TABLE_BUILD;
          group_nxt       = '0;
          table_valid_nxt = 1'b0;
          poly_nxt        = i_poly;
        end
      end
      TABLE_BUILD: begin
        group_nxt = group_r + GROUP_W'(1);
        if (group_r == GROUP_W'(BUILD_GROUPS - 1)) begin
          table_state_nxt = TABLE_IDLE;
          table_valid_nxt = 1'b1;
        end
      end
      /* verilator coverage_off */  // unreachable, both table states have their own arm
      default: table_state_nxt = TABLE_IDLE;
      /* verilator coverage_on */
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_state_r <= TABLE_IDLE;
      group_r       <= '0;
      table_valid_r <= 1'b0;
      poly_r        <= '0;
    end else begin
      table_state_r <= table_state_nxt;
      group_r       <= group_nxt;
      table_valid_r <= table_valid_nxt;
      poly_r        <= poly_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (table_state_r == TABLE_BUILD) begin
      for (int step = 0; step < BUILD_STEPS; step++) begin
        power_r[BUILD_STEPS*group_r+step] <= group_power[step];
      end
      chain_r <= group_power[BUILD_STEPS-1];
    end
  end

  // ===========================================================================
  // Remainder
  // ===========================================================================

  // R' = (R x^16 + H) mod g for each half H, where word bit i is the
  // coefficient of x^(STEP_W - 1 - i) within its half.
  logic [CRC_W-1:0] remainder_r;
  logic [CRC_W-1:0] remainder_nxt;
  logic [CRC_W-1:0] partial       [STEPS+1];

  function automatic logic [CRC_W-1:0] fold(input logic [CRC_W-1:0] remainder,
                                            input logic [STEP_W-1:0] half,
                                            input logic [CRC_W-1:0] powers[POWERS]);
    logic [ SPAN-1:0] dividend;
    logic [CRC_W-1:0] result;
    dividend[SPAN-1:STEP_W] = remainder;
    for (int bit_index = 0; bit_index < STEP_W; bit_index++) begin
      dividend[STEP_W-1-bit_index] = half[bit_index];
    end
    result = dividend[CRC_W-1:0];
    for (int power = 0; power < POWERS; power++) begin
      result ^= dividend[LOW_POWER+power] ? powers[power] : '0;
    end
    return result;
  endfunction

  always_comb begin
    partial[0] = remainder_r;
    for (int step = 0; step < STEPS; step++) begin
      partial[step+1] = fold(partial[step], i_word[STEP_W*step+:STEP_W], power_r);
    end
    remainder_nxt = partial[STEPS];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remainder_r <= '0;
    end else if (i_start) begin
      remainder_r <= '0;
    end else if (i_valid) begin
      remainder_r <= remainder_nxt;
    end
  end

  assign o_pass = (remainder_r == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !i_valid);

  a_poly_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    table_state_r == TABLE_BUILD && i_prepare |-> i_poly == poly_r)
  else $error("htd_out_crc: polynomial changed while its table was built");

  a_no_word_while_building :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    table_state_r == TABLE_BUILD |-> !i_valid);
`endif

endmodule
