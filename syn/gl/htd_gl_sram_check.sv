// -----------------------------------------------------------------------------
// htd_gl_sram_check.sv : SRAM models against the PDK behavioural models
// -----------------------------------------------------------------------------

`timescale 1ns / 10ps

module htd_gl_sram_check;

  localparam integer CYCLES = 50000;
  localparam integer SRAM_STIMULUS_SEED = 2711;

  reg            clk;
  integer        seed;
  integer        cycle;
  integer        compared;
  integer        known;
  integer        mismatches;

  // single port, driven like htd_ram_1p plus write-through and bit masks
  reg            men;
  reg            wen;
  reg            ren;
  reg     [ 7:0] addr;
  reg     [47:0] din;
  reg     [47:0] bm;
  wire    [47:0] model_dout;
  wire    [47:0] pdk_dout;

  // two ports, driven like htd_ram_2p: A writes, B reads another word
  reg            write_en;
  reg     [ 7:0] write_addr;
  reg     [ 7:0] write_data;
  reg     [ 7:0] write_mask;
  reg            read_en;
  reg     [ 7:0] read_addr;
  wire    [ 7:0] model_read;
  wire    [ 7:0] pdk_read;

  // ===========================================================================
  // Single-port macro
  // ===========================================================================

  RM_IHPSG13_1P_256x48_c2_bm_bist u_model_1p (
    .A_CLK      (clk),
    .A_MEN      (men),
    .A_WEN      (wen),
    .A_REN      (ren),
    .A_ADDR     (addr),
    .A_DIN      (din),
    .A_DLY      (1'b1),
    .A_DOUT     (model_dout),
    .A_BM       (bm),
    .A_BIST_CLK (1'b0),
    .A_BIST_EN  (1'b0),
    .A_BIST_MEN (1'b0),
    .A_BIST_WEN (1'b0),
    .A_BIST_REN (1'b0),
    .A_BIST_ADDR(8'h00),
    .A_BIST_DIN (48'h0),
    .A_BIST_BM  (48'h0)
  );

  SRAM_1P_behavioral_bm_bist #(
    .P_DATA_WIDTH(48),
    .P_ADDR_WIDTH(8)
  ) u_pdk_1p (
    .A_CLK      (clk),
    .A_MEN      (men),
    .A_WEN      (wen),
    .A_REN      (ren),
    .A_ADDR     (addr),
    .A_DIN      (din),
    .A_DLY      (1'b1),
    .A_DOUT     (pdk_dout),
    .A_BM       (bm),
    .A_BIST_CLK (1'b0),
    .A_BIST_EN  (1'b0),
    .A_BIST_MEN (1'b0),
    .A_BIST_WEN (1'b0),
    .A_BIST_REN (1'b0),
    .A_BIST_ADDR(8'h00),
    .A_BIST_DIN (48'h0),
    .A_BIST_BM  (48'h0)
  );

  // ===========================================================================
  // Two-port macro
  // ===========================================================================

  RM_IHPSG13_2P_256x8_c2_bm_bist u_model_2p (
    .A_CLK      (clk),
    .A_MEN      (write_en),
    .A_WEN      (write_en),
    .A_REN      (1'b0),
    .A_ADDR     (write_addr),
    .A_DIN      (write_data),
    .A_DLY      (1'b1),
    .A_DOUT     (),
    .A_BM       (write_mask),
    .A_BIST_CLK (1'b0),
    .A_BIST_EN  (1'b0),
    .A_BIST_MEN (1'b0),
    .A_BIST_WEN (1'b0),
    .A_BIST_REN (1'b0),
    .A_BIST_ADDR(8'h00),
    .A_BIST_DIN (8'h00),
    .A_BIST_BM  (8'h00),
    .B_CLK      (clk),
    .B_MEN      (read_en),
    .B_WEN      (1'b0),
    .B_REN      (read_en),
    .B_ADDR     (read_addr),
    .B_DIN      (8'h00),
    .B_DLY      (1'b1),
    .B_DOUT     (model_read),
    .B_BM       (8'h00),
    .B_BIST_CLK (1'b0),
    .B_BIST_EN  (1'b0),
    .B_BIST_MEN (1'b0),
    .B_BIST_WEN (1'b0),
    .B_BIST_REN (1'b0),
    .B_BIST_ADDR(8'h00),
    .B_BIST_DIN (8'h00),
    .B_BIST_BM  (8'h00)
  );

  SRAM_2P_behavioral_bm_bist #(
    .P_DATA_WIDTH(8),
    .P_ADDR_WIDTH(8)
  ) u_pdk_2p (
    .A_CLK      (clk),
    .A_DLY      (1'b1),
    .A_MEN      (write_en),
    .A_ADDR     (write_addr),
    .A_DIN      (write_data),
    .A_BM       (write_mask),
    .A_WEN      (write_en),
    .A_REN      (1'b0),
    .A_DOUT     (),
    .A_BIST_EN  (1'b0),
    .A_BIST_ADDR(8'h00),
    .A_BIST_DIN (8'h00),
    .A_BIST_BM  (8'h00),
    .A_BIST_MEN (1'b0),
    .A_BIST_WEN (1'b0),
    .A_BIST_REN (1'b0),
    .A_BIST_CLK (1'b0),
    .B_CLK      (clk),
    .B_DLY      (1'b1),
    .B_MEN      (read_en),
    .B_ADDR     (read_addr),
    .B_DIN      (8'h00),
    .B_BM       (8'h00),
    .B_WEN      (1'b0),
    .B_REN      (read_en),
    .B_DOUT     (pdk_read),
    .B_BIST_EN  (1'b0),
    .B_BIST_ADDR(8'h00),
    .B_BIST_DIN (8'h00),
    .B_BIST_BM  (8'h00),
    .B_BIST_MEN (1'b0),
    .B_BIST_WEN (1'b0),
    .B_BIST_REN (1'b0),
    .B_BIST_CLK (1'b0)
  );

  // ===========================================================================
  // Stimulus and comparison
  // ===========================================================================

  // Addresses come from the first 32 words, so most reads hit written data.
  task drive;
    begin
      men        = ($random(seed) & 3) != 0;
      wen        = $random(seed);
      ren        = (($random(seed) & 7) == 0) ? wen : !wen;
      addr       = $random(seed) & 31;
      din        = {$random(seed), $random(seed)};
      bm         = (($random(seed) & 3) == 0) ? {$random(seed), $random(seed)} : {48{1'b1}};
      write_en   = $random(seed);
      write_addr = $random(seed) & 31;
      write_data = $random(seed);
      write_mask = (($random(seed) & 3) == 0) ? $random(seed) : 8'hFF;
      read_en    = $random(seed);
      read_addr  = $random(seed) & 31;
      if (write_en && read_addr == write_addr) read_addr = read_addr ^ 8'h01;
    end
  endtask

  task compare;
    begin
      compared = compared + 2;
      if (^pdk_dout !== 1'bx) known = known + 1;
      if (^pdk_read !== 1'bx) known = known + 1;
      if (model_dout !== pdk_dout || model_read !== pdk_read) begin
        mismatches = mismatches + 1;
        if (mismatches <= 10) begin
          $display("mismatch cycle %0d: 1P model %h PDK %h, 2P model %h PDK %h", cycle, model_dout,
                   pdk_dout, model_read, pdk_read);
        end
      end
    end
  endtask

  initial begin
    seed       = SRAM_STIMULUS_SEED;
    compared   = 0;
    known      = 0;
    mismatches = 0;
    clk        = 1'b0;
    drive();
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      #5 clk = 1'b1;
      #1 compare();
      drive();
      #4 clk = 1'b0;
    end

    // reads of words never written stay X in both, so most must be known
    $display("%0d comparisons, %0d with known data, %0d mismatches", compared, known, mismatches);
    if (mismatches == 0 && known > compared / 2) $display("SRAM models agree");
    else $display("SRAM models differ");
    $finish;
  end

endmodule
