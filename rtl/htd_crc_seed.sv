// -----------------------------------------------------------------------------
// htd_crc_seed.sv : per-segment CRC seeds by unrolled LFSR
// -----------------------------------------------------------------------------

module htd_crc_seed
  import htd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic                i_start,
  input logic                i_enable,
  input logic [   CRC_W-1:0] i_poly,
  input logic [     L_W-1:0] i_l,
  input logic [P_LOG2_W-1:0] i_p_log2,

  output logic                        o_done,
  output logic [P_MAX-1:0][CRC_W-1:0] o_seed
);

  localparam int STEPS = 8;

  // ===========================================================================
  // LFSR steps
  // ===========================================================================

  logic                         busy_r;
  logic                         done_r;
  logic [ CRC_W-1:0]            poly_r;
  logic [   L_W-1:0]            l_r;
  logic [ CRC_W-1:0]            power_r;
  logic [   L_W-1:0]            remain_r;
  logic [BANK_W-1:0]            segment_r;
  logic [ P_MAX-1:0][CRC_W-1:0] seed_r;

  // power[n] = power_r * x^n mod g
  logic [ CRC_W-1:0]            power     [STEPS+1];

  always_comb begin
    power[0] = power_r;
    for (int step = 0; step < STEPS; step++) begin
      power[step+1] = {power[step][CRC_W-2:0], 1'b0} ^ (power[step][CRC_W-1] ? poly_r : '0);
    end
  end

  // Seed P-1 is x^(L-1) and each lower segment is L steps further, so the
  // LFSR stops exactly on every seed and never overshoots.
  logic             capture;
  logic [CRC_W-1:0] landing;

  assign capture = busy_r && (remain_r <= L_W'(STEPS));

  always_comb begin
    landing = power[STEPS];
    for (int step = 1; step <= STEPS; step++) begin
      if (capture && (remain_r == L_W'(step))) begin
        landing = power[step];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= 1'b0;
      done_r    <= 1'b0;
      remain_r  <= '0;
      segment_r <= '0;
    end else if (i_start) begin
      busy_r    <= i_enable;
      done_r    <= !i_enable;
      remain_r  <= i_l - L_W'(1);
      segment_r <= BANK_W'((1 << i_p_log2) - 1);
    end else if (busy_r) begin
      if (!capture) begin
        remain_r <= remain_r - L_W'(STEPS);
      end else if (segment_r == '0) begin
        busy_r <= 1'b0;
        done_r <= 1'b1;
      end else begin
        remain_r  <= l_r;
        segment_r <= segment_r - BANK_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      poly_r  <= i_poly;
      l_r     <= i_l;
      power_r <= CRC_W'(1);
      seed_r  <= '0;
    end else if (busy_r) begin
      power_r <= landing;
      if (capture) begin
        seed_r[segment_r] <= landing;
      end
    end
  end

  assign o_done = done_r;
  assign o_seed = seed_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("htd_crc_seed: start while busy");

  a_segment_long_enough :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_l > L_W'(STEPS)))
  else $error("htd_crc_seed: segment of %0d positions too short", i_l);
`endif

endmodule
