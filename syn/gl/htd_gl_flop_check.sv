// -----------------------------------------------------------------------------
// htd_gl_flop_check.sv : Liberty flip-flop models against the cell models
// -----------------------------------------------------------------------------

`timescale 1ns / 10ps

module htd_gl_flop_check;

  localparam integer CYCLES = 20000;
  localparam integer FLOPS = 4;
  localparam integer FLOP_STIMULUS_SEED = 1201;

  reg                 clk;
  reg                 d;
  reg                 reset_n;
  wire    [FLOPS-1:0] cell_q;
  wire    [FLOPS-1:0] cell_qn;
  wire    [FLOPS-1:0] liberty_q;
  wire    [FLOPS-1:0] liberty_qn;
  integer             compared;
  integer             unknown;
  integer             mismatches;
  integer             resets;
  integer             cycle;
  integer             seed;

  // ===========================================================================
  // Cell models and Liberty models side by side
  // ===========================================================================

  sg13g2_dfrbp_1 u_cell_dfrbp_1 (
    .CLK    (clk),
    .D      (d),
    .RESET_B(reset_n),
    .Q      (cell_q[0]),
    .Q_N    (cell_qn[0])
  );
  gl_sg13g2_dfrbp_1 u_liberty_dfrbp_1 (
    .CLK    (clk),
    .D      (d),
    .RESET_B(reset_n),
    .Q      (liberty_q[0]),
    .Q_N    (liberty_qn[0])
  );

  sg13g2_dfrbp_2 u_cell_dfrbp_2 (
    .CLK    (clk),
    .D      (d),
    .RESET_B(reset_n),
    .Q      (cell_q[1]),
    .Q_N    (cell_qn[1])
  );
  gl_sg13g2_dfrbp_2 u_liberty_dfrbp_2 (
    .CLK    (clk),
    .D      (d),
    .RESET_B(reset_n),
    .Q      (liberty_q[1]),
    .Q_N    (liberty_qn[1])
  );

  sg13g2_dfrbpq_1 u_cell_dfrbpq_1 (
    .CLK    (clk),
    .D      (d),
    .RESET_B(reset_n),
    .Q      (cell_q[2])
  );
  gl_sg13g2_dfrbpq_1 u_liberty_dfrbpq_1 (
    .CLK    (clk),
    .D      (d),
    .RESET_B(reset_n),
    .Q      (liberty_q[2])
  );

  sg13g2_dfrbpq_2 u_cell_dfrbpq_2 (
    .CLK    (clk),
    .D      (d),
    .RESET_B(reset_n),
    .Q      (cell_q[3])
  );
  gl_sg13g2_dfrbpq_2 u_liberty_dfrbpq_2 (
    .CLK    (clk),
    .D      (d),
    .RESET_B(reset_n),
    .Q      (liberty_q[3])
  );

  // the Q-only cells have no Q_N to compare
  assign cell_qn[3:2]    = 2'b00;
  assign liberty_qn[3:2] = 2'b00;

  // ===========================================================================
  // Comparison
  // ===========================================================================

  task compare(input [8*16-1:0] where);
    begin
      compared = compared + 1;
      if (cycle > 0 && ^{cell_q, cell_qn} === 1'bx) unknown = unknown + 1;
      if (cell_q !== liberty_q || cell_qn !== liberty_qn) begin
        mismatches = mismatches + 1;
        if (mismatches <= 10) begin
          $display("mismatch %0s cycle %0d D=%b RESET_B=%b: cell Q=%b Q_N=%b, Liberty Q=%b Q_N=%b",
                   where, cycle, d, reset_n, cell_q, cell_qn, liberty_q, liberty_qn);
        end
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Every input changes away from the rising clock edge, because the order
  // of events in one time step is not defined and has no meaning in silicon.
  // Reset is asserted in either clock phase, so it also acts without a clock.
  initial begin
    seed       = FLOP_STIMULUS_SEED;
    compared   = 0;
    unknown    = 0;
    cycle      = 0;
    mismatches = 0;
    resets     = 0;
    clk        = 1'b0;
    d          = 1'b0;
    reset_n    = 1'b1;

    // both start from X and must agree before the first edge
    #5 compare("power-up");
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      #2 d = $random(seed);
      if (($random(seed) & 15) == 0) begin
        reset_n = ~reset_n;
        if (!reset_n) resets = resets + 1;
      end
      #1 compare("low phase");
      #2 clk = 1'b1;
      #1 compare("after edge");
      #2 d = $random(seed);
      if (($random(seed) & 31) == 0) begin
        reset_n = ~reset_n;
        if (!reset_n) resets = resets + 1;
      end
      #1 compare("high phase");
      #1 clk = 1'b0;
    end

    // a comparison of outputs that stay unknown would prove nothing
    $display("%0d comparisons, %0d unknown after the first edge, %0d resets, %0d mismatches",
             compared, unknown, resets, mismatches);
    if (mismatches == 0 && resets > 100 && unknown == 0) $display("flip-flop models agree");
    else $display("flip-flop models differ");
    $finish;
  end

endmodule
