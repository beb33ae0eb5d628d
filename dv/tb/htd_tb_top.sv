// -----------------------------------------------------------------------------
// htd_tb_top.sv : top-level testbench of htd_top
// -----------------------------------------------------------------------------

module htd_tb_top #(
  parameter bit COMPRESS_EN   = 1'b1,
  parameter bit EARLY_STOP_EN = 1'b1
);

  import htd_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and interfaces
  // ---------------------------------------------------------------------------

  logic   clk;
  longint max_cycles;

  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  htd_sys_if sys_if (.clk(clk));
  htd_apb_if apb_if (.clk(clk));
  htd_llr_if llr_if (.clk(clk));
  htd_hd_if hd_if (.clk(clk));

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  htd_top #(
    .COMPRESS_EN  (COMPRESS_EN),
    .EARLY_STOP_EN(EARLY_STOP_EN)
  ) dut (
    .i_clk       (clk),
    .i_rst_n     (sys_if.rst_n),
    .i_psel      (apb_if.psel),
    .i_penable   (apb_if.penable),
    .i_pwrite    (apb_if.pwrite),
    .i_paddr     (apb_if.paddr),
    .i_pwdata    (apb_if.pwdata),
    .i_pstrb     (apb_if.pstrb),
    .i_pprot     (apb_if.pprot),
    .o_prdata    (apb_if.prdata),
    .o_pready    (apb_if.pready),
    .o_pslverr   (apb_if.pslverr),
    .i_llr_tvalid(llr_if.tvalid),
    .o_llr_tready(llr_if.tready),
    .i_llr_tdata (llr_if.tdata),
    .i_llr_tlast (llr_if.tlast),
    .i_llr_tuser (llr_if.tuser),
    .o_hd_tvalid (hd_if.tvalid),
    .i_hd_tready (hd_if.tready),
    .o_hd_tdata  (hd_if.tdata),
    .o_hd_tlast  (hd_if.tlast),
    .o_hd_tuser  (hd_if.tuser),
    .o_irq       (sys_if.irq)
  );

  // ---------------------------------------------------------------------------
  // Test run
  // ---------------------------------------------------------------------------

  initial begin : run
    string   name;
    string   seed;
    htd_env  env;
    htd_test test;

    build_compress   = COMPRESS_EN;
    build_early_stop = EARLY_STOP_EN;
    if (!$value$plusargs("TEST=%s", name)) name = "top_smoke";
    test_name = name;
    seed_name = test_seed(name);
    if (seed_name == "") $fatal(1, "unknown test '%s'", name);
    if ($value$plusargs("SEED=%s", seed)) seed_name = seed;
    verbose    = $test$plusargs("VERBOSE");
    max_cycles = test_budget(name);
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    $display("TEST %s seed %s build COMPRESS_EN=%0d EARLY_STOP_EN=%0d", test_name, seed_name,
             COMPRESS_EN, EARLY_STOP_EN);

    env  = new(sys_if, apb_if, llr_if, hd_if);
    test = make_test(name, env);
    test.run();
    report_and_finish();
  end

  // cycle watchdog
  initial begin : watchdog
    wait (max_cycles > 0);
    forever begin
      @(posedge clk);
      if (sys_if.cycle > max_cycles && !stop_requested) begin
        stop_requested = 1'b1;
        note_fail($sformatf("watchdog: cycle budget of %0d cycles used up", max_cycles));
        report_and_finish();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port assertions
  // ---------------------------------------------------------------------------

  // no port accepts or offers a transfer in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !sys_if.rst_n |-> !llr_if.tready && !hd_if.tvalid && !apb_if.pready && !sys_if.irq)
  else
    assert_failed($sformatf(
                  "a_reset_quiet at cycle %0d: a handshake or o_irq is high in reset", sys_if.cycle
                  ));

  // APB handshake, no wait states, setup held into the access phase
  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (!sys_if.rst_n)
    apb_if.psel && apb_if.penable |-> apb_if.pready)
  else
    assert_failed($sformatf(
                  "a_apb_no_wait at cycle %0d: o_pready low in an access phase", sys_if.cycle));

  a_apb_setup_access :
  assert property (@(posedge clk) disable iff (!sys_if.rst_n)
    apb_if.psel && !apb_if.penable |=> apb_if.psel && apb_if.penable && $stable(
      apb_if.paddr
  ) && $stable(
      apb_if.pwrite
  ) && $stable(
      apb_if.pwdata
  ) && $stable(
      apb_if.pstrb
  ))
  else
    assert_failed(
        $sformatf(
        "a_apb_setup_access at cycle %0d: testbench broke the APB setup phase", sys_if.cycle));

  a_apb_access_ends :
  assert property (@(posedge clk) disable iff (!sys_if.rst_n)
    apb_if.psel && apb_if.penable |=> !apb_if.penable)
  else
    assert_failed($sformatf(
                  "a_apb_access_ends at cycle %0d: access phase longer than a cycle", sys_if.cycle
                  ));

  a_apb_idle_to_setup :
  assert property (@(posedge clk) disable iff (!sys_if.rst_n) !apb_if.psel |=> !apb_if.penable)
  else
    assert_failed($sformatf(
                  "a_apb_idle_to_setup at cycle %0d: access phase without setup", sys_if.cycle));

  // the LLR source holds a beat until it is taken
  a_llr_hold :
  assert property (@(posedge clk) disable iff (!sys_if.rst_n)
    llr_if.tvalid && !llr_if.tready |=> llr_if.tvalid && $stable(
      llr_if.tdata
  ) && $stable(
      llr_if.tlast
  ) && $stable(
      llr_if.tuser
  ))
  else
    assert_failed($sformatf("a_llr_hold at cycle %0d: testbench dropped an LLR beat", sys_if.cycle
                  ));

  // an output word waits unchanged for i_hd_tready
  a_hd_hold :
  assert property (@(posedge clk) disable iff (!sys_if.rst_n)
    hd_if.tvalid && !hd_if.tready |=> hd_if.tvalid && $stable(
      hd_if.tdata
  ) && $stable(
      hd_if.tlast
  ) && $stable(
      hd_if.tuser
  ))
  else
    assert_failed(
        $sformatf(
        "a_hd_hold at cycle %0d: output word changed or withdrawn while waiting", sys_if.cycle));

  // TLAST and TUSER together, and only on the status word
  a_hd_marks :
  assert property (@(posedge clk) disable iff (!sys_if.rst_n)
    hd_if.tvalid |-> hd_if.tlast == hd_if.tuser)
  else
    assert_failed($sformatf(
                  "a_hd_marks at cycle %0d: o_hd_tlast and o_hd_tuser differ", sys_if.cycle));

  // status word fields inside their ranges
  a_hd_status_fields :
  assert property (@(posedge clk) disable iff (!sys_if.rst_n)
    hd_if.tvalid && hd_if.tuser |-> !hd_if.tdata[31] && hd_if.tdata[14:13] != 2'd3
      && hd_if.tdata[12:8] >= 5'd1 && hd_if.tdata[12:8] <= 5'd16
      && hd_if.tdata[30:18] >= 13'd40 && hd_if.tdata[30:18] <= 13'd6144)
  else
    assert_failed($sformatf(
                  "a_hd_status_fields at cycle %0d: status word field out of range", sys_if.cycle));

endmodule
