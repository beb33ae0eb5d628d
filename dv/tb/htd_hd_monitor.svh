// -----------------------------------------------------------------------------
// htd_hd_monitor.svh : output sink with random backpressure
// -----------------------------------------------------------------------------

class htd_hd_monitor;

  virtual htd_hd_if        vif;
  htd_sys_driver           sys;
  htd_rng                  rng;
  htd_scoreboard           scoreboard;

  // tready is high in a cycle with this probability, and long stalls start
  // with stall_permille
  int                      ready_permille      = 1000;
  int                      stall_permille      = 0;
  int                      stall_max           = 40;

  bit               [31:0] words          [$];
  longint                  first_cycle         = -1;
  int unsigned             words_seen          = 0;
  int unsigned             statuses_seen       = 0;
  longint                  last_word_cycle     = -1;

  bit                      ready_now           = 1'b0;
  int                      stall_left          = 0;

  function new(virtual htd_hd_if bus, htd_sys_driver system, htd_rng source, htd_scoreboard board);
    vif        = bus;
    sys        = system;
    rng        = source;
    scoreboard = board;
  endfunction

  function bit pick_ready();
    if (stall_left > 0) begin
      stall_left--;
      return 1'b0;
    end
    if (stall_permille > 0 && rng.chance(stall_permille)) begin
      stall_left = rng.range(1, stall_max);
      return 1'b0;
    end
    if (ready_permille >= 1000) return 1'b1;
    return rng.chance(ready_permille);
  endfunction

  function void flush();
    words.delete();
    first_cycle = -1;
  endfunction

  task run();
    forever begin
      ready_now = pick_ready();
      vif.cb.tready <= ready_now;
      @(vif.cb);
      if (sys.in_reset()) begin
        flush();
      end else if (vif.cb.tvalid && ready_now) begin
        words_seen++;
        last_word_cycle = sys.now();
        if (first_cycle < 0) first_cycle = sys.now();
        if (vif.cb.tuser) begin
          statuses_seen++;
          scoreboard.take_output(words, status_t'(vif.cb.tdata), first_cycle, sys.now());
          flush();
        end else begin
          words.push_back(vif.cb.tdata);
        end
      end
    end
  endtask

endclass
