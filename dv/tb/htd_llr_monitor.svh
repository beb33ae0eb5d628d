// -----------------------------------------------------------------------------
// htd_llr_monitor.svh : records every accepted input beat
// -----------------------------------------------------------------------------

typedef class htd_scoreboard;

class htd_llr_monitor;

  virtual htd_llr_if vif;
  htd_sys_driver     sys;
  htd_scoreboard     scoreboard;
  int unsigned       beats_taken = 0;
  bit                reported    = 1'b0;

  function new(virtual htd_llr_if bus, htd_sys_driver system, htd_scoreboard board);
    vif        = bus;
    sys        = system;
    scoreboard = board;
  endfunction

  // o_llr_tready needs a posted job whose block is not complete, reported
  // once per episode
  task run();
    forever begin
      @(vif.mon_cb);
      if (sys.in_reset()) begin
        reported = 1'b0;
        continue;
      end
      if (vif.mon_cb.tready && !scoreboard.awaiting_input()) begin
        if (!reported)
          note_fail($sformatf(
                    "o_llr_tready high at cycle %0d with no posted job waiting for input", sys.now()
                    ));
        reported = 1'b1;
      end else begin
        reported = 1'b0;
      end
      if (vif.mon_cb.tvalid && vif.mon_cb.tready) begin
        beats_taken++;
        scoreboard.take_beat(vif.mon_cb.tdata, vif.mon_cb.tuser, vif.mon_cb.tlast, sys.now());
      end
    end
  endtask

endclass
