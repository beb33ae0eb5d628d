// -----------------------------------------------------------------------------
// htd_tail_metric.sv : trellis-termination backward metrics
// -----------------------------------------------------------------------------

module htd_tail_metric
  import htd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic              i_valid,
  input logic [BEAT_W-1:0] i_beat,

  output logic                             o_valid,
  output logic [1:0][NSTATE-1:0][SM_W-1:0] o_tail
);

  localparam int DECODERS = 2;
  localparam int TAIL_STEPS = 3;

  // tail beat lanes of x and z for termination steps 0 to 2
  localparam int X_LANE[DECODERS][TAIL_STEPS] = '{'{0, 8, 5}, '{2, 10, 7}};
  localparam int Z_LANE[DECODERS][TAIL_STEPS] = '{'{4, 1, 9}, '{6, 3, 11}};

  function automatic logic [SM_W-1:0] lane_value(input logic [BEAT_W-1:0] beat, input int lane);
    return SM_W'(signed'(beat[lane*LLR_W+:LLR_W]));
  endfunction

  // ===========================================================================
  // Path sums
  // ===========================================================================

  // The termination input u = s2 ^ s3 forces a = 0, so the parity bit is
  // s1 ^ s3 and the next state is s >> 1.
  logic [1:0][NSTATE-1:0][SM_W-1:0] tail;

  always_comb begin
    for (int decoder = 0; decoder < DECODERS; decoder++) begin
      for (int start = 0; start < NSTATE; start++) begin
        logic [     2:0] state;
        logic [SM_W-1:0] sum;

        state = 3'(start);
        sum   = '0;
        for (int step = 0; step < TAIL_STEPS; step++) begin
          if (!(state[1] ^ state[0])) begin
            sum = sum + lane_value(i_beat, X_LANE[decoder][step]);
          end
          if (!(state[2] ^ state[0])) begin
            sum = sum + lane_value(i_beat, Z_LANE[decoder][step]);
          end
          state = state >> 1;
        end
        tail[decoder][start] = sum;
      end
    end
  end

  logic valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  logic [1:0][NSTATE-1:0][SM_W-1:0] tail_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      tail_r <= tail;
    end
  end

  assign o_valid = valid_r;
  assign o_tail  = tail_r;

endmodule
