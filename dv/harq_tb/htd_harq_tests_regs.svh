// -----------------------------------------------------------------------------
// htd_harq_tests_regs.svh : register access rules, status FIFO and interrupt
// -----------------------------------------------------------------------------

class htd_harq_test_regs extends htd_harq_test;

  bit [11:0] ro_regs[$] = '{
      REG_ID,
      REG_BUILD,
      REG_STORE_GROUPS,
      REG_NEXT_TAG,
      REG_QUEUE,
      REG_STATUS,
      REG_STATUS_LEVEL,
      REG_JOB_COUNT,
      REG_CYCLE_COUNT
  };
  bit [11:0] rw_regs[$] = '{
      REG_DESC_K,
      REG_DESC_E,
      REG_DESC_NCB,
      REG_DESC_CTRL,
      REG_DESC_BASE,
      REG_IRQ_ENABLE
  };
  bit [31:0] rw_masks[$] = '{
      32'h003F_1FFF,
      32'h0001_FFFF,
      32'h0000_7FFF,
      32'h0003_137F,
      32'h0001_FFFF,
      32'h0000_0003
  };
  bit [11:0] unmapped[$] = '{12'h00C, 12'h050, 12'h054, 12'h100, 12'h7FC, 12'hFFC};

  function new(htd_harq_env environment);
    super.new(environment);
  endfunction

  task body();
    env.status_reader.stop();
    reset_values();
    access_rules();
    strobes_and_commands();
    status_fifo();
    interrupt();
    w1c_sweep(REG_ERROR, ERR_DISCARD);
    w1c_sweep(REG_IRQ_STATUS, IRQ_ERROR);
    status_entry_cycle();
    queue_exit_cycle();
    shadow_during_job();
    env.llr_monitor.force_ready = -1;
    env.soft_driver.external    = 1'b0;
    env.status_reader.enabled   = 1'b1;
  endtask

  // ===========================================================================
  // Reset values and access rules
  // ===========================================================================

  task reset_values();
    bit     [31:0] data;
    bit            err;
    longint        first;
    longint        cycle;
    info("reset values");
    env.expect_read(REG_ID, ID_VALUE, "ID");
    env.expect_read(REG_BUILD, build_reg_value(), "BUILD");
    env.expect_read(REG_STORE_GROUPS, build_store_groups, "STORE_GROUPS");
    foreach (rw_regs[i])
      env.expect_read(rw_regs[i], 0, $sformatf("reset value of 0x%03h", rw_regs[i]));
    foreach (ro_regs[i])
      if (ro_regs[i] > REG_STORE_GROUPS && ro_regs[i] != REG_CYCLE_COUNT)
        env.expect_read(ro_regs[i], 0, $sformatf("reset value of 0x%03h", ro_regs[i]));
    env.expect_read(REG_POST, 0, "POST reads zero");
    env.expect_read(REG_ABORT, 0, "ABORT reads zero");
    env.expect_read(REG_ERROR, 0, "ERROR after reset");
    env.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");

    // the cycle counter advances once per cycle
    env.apb.access(1'b0, REG_CYCLE_COUNT, '0, 4'h0, data, err, first, 1'b1);
    first = first - longint'(data);
    env.sys.wait_cycles(37);
    env.apb.access(1'b0, REG_CYCLE_COUNT, '0, 4'h0, data, err, cycle, 1'b1);
    check(cycle - longint'(data) == first, $sformatf(
          "CYCLE_COUNT reads %0d at cycle %0d, counting from cycle %0d", data, cycle, first));
    check(first >= env.sys.release_cycle - 1 && first <= env.sys.release_cycle + 1, $sformatf(
          "CYCLE_COUNT counts from cycle %0d, reset released for cycle %0d",
          first,
          env.sys.release_cycle
          ));
  endtask

  task access_rules();
    bit [31:0] data;
    bit        err;
    info("access rules");
    foreach (unmapped[i])
      env.expect_read(unmapped[i], 0, $sformatf("unmapped read 0x%03h", unmapped[i]));
    env.check_error_reg("unmapped reads");

    foreach (unmapped[i]) env.expect_write(unmapped[i], 32'hFFFF_FFFF, 1'b1, "unmapped write");
    env.check_error_reg("unmapped writes");

    // read-only registers keep their value
    foreach (ro_regs[i]) begin
      env.expect_write(ro_regs[i], 32'hFFFF_FFFF, 1'b1, "read-only write");
      env.check_error_reg("read-only write");
    end
    env.expect_read(REG_ID, ID_VALUE, "ID after a write");
    env.expect_read(REG_NEXT_TAG, 0, "NEXT_TAG after a write");
    env.expect_read(REG_JOB_COUNT, 0, "JOB_COUNT after a write");

    // read-write masks
    foreach (rw_regs[i]) begin
      env.expect_write(rw_regs[i], 32'hFFFF_FFFF, 1'b0, "read-write write");
      env.expect_read(rw_regs[i], rw_masks[i], $sformatf("fields of 0x%03h", rw_regs[i]));
      env.expect_write(rw_regs[i], 32'h0, 1'b0, "read-write clear");
      env.expect_read(rw_regs[i], 0, $sformatf("cleared 0x%03h", rw_regs[i]));
    end

    // misaligned accesses change nothing and read nothing
    for (int offset = 1; offset < 4; offset++) begin
      env.expect_write(REG_DESC_E + 12'(offset), 32'h0000_1234, 1'b1, "misaligned write");
      env.expect_read(REG_DESC_E, 0, "DESC_E after a misaligned write");
      env.read_reg(REG_ID + 12'(offset), data, err);
      check(err, $sformatf("misaligned read 0x%03h got no PSLVERR", REG_ID + 12'(offset)));
      env.scoreboard.expect_error(ERR_ADDRESS, 1'b1);
      env.check_error_reg("misaligned access");
    end
    env.clear_shadow();
  endtask

  // ===========================================================================
  // Byte strobes and command registers
  // ===========================================================================

  task strobes_and_commands();
    bit          err;
    bit          accepted;
    htd_harq_job job;
    info("strobes and commands");
    env.expect_write(REG_DESC_K, 32'h0000_0000, 1'b0, "clear DESC_K");
    env.expect_write(REG_DESC_K, 32'hFFFF_FFFF, 1'b0, "byte 0 of DESC_K", 4'b0001);
    env.expect_read(REG_DESC_K, 32'h0000_00FF, "DESC_K after a byte-0 write");
    env.expect_write(REG_DESC_K, 32'hFFFF_FFFF, 1'b0, "byte 2 of DESC_K", 4'b0100);
    env.expect_read(REG_DESC_K, 32'h003F_00FF, "DESC_K after a byte-2 write");
    env.expect_write(REG_DESC_K, 32'h0000_0000, 1'b0, "no strobes", 4'b0000);
    env.expect_read(REG_DESC_K, 32'h003F_00FF, "DESC_K after a write without strobes");
    env.clear_shadow();

    // a post without strobe 0 does nothing, with it the whole word counts
    job = env.fixed_job(40, 0, 64, 96, 0, MODE_NEW, 1'b0, 0, 0);
    env.prepare(job);
    env.post(job, accepted, 1'b1);
    env.soft_driver.push(job);
    check(accepted, "post of a valid descriptor refused");
    env.write_reg(REG_POST, 32'hFFFF_FFFF, err, 4'b1110);
    check(!err, "POST without strobe 0 got PSLVERR");
    env.write_reg(REG_POST, 32'h0000_0000, err);
    check(!err, "POST without GO got PSLVERR");
    env.expect_read(REG_NEXT_TAG, 1, "NEXT_TAG after posts without GO or strobe 0");
    env.write_reg(REG_ABORT, 32'h0000_0100, err, 4'b1110);
    env.write_reg(REG_ABORT, 32'h0000_0000, err);
    drain();
    env.check_error_reg("commands without GO or strobe 0");

    // strobe 0 alone posts and aborts with the whole word
    env.soft_driver.paused = 1'b1;
    job                    = env.fixed_job(40, 0, 64, 96, 0, MODE_NEW, 1'b0, 0, 0);
    env.prepare(job);
    env.write_desc(REG_DESC_K, job.reg_k(), 1'b1);
    env.write_desc(REG_DESC_E, job.reg_e(), 1'b1);
    env.write_desc(REG_DESC_NCB, job.reg_ncb(), 1'b1);
    env.write_desc(REG_DESC_CTRL, job.reg_ctrl(), 1'b1);
    env.write_desc(REG_DESC_BASE, job.reg_base(), 1'b1);
    begin
      bit     [31:0] unused;
      longint        cycle;
      env.apb.access(1'b1, REG_POST, 32'h1, 4'b0001, unused, err, cycle);
      check(!err, "POST with strobe 0 alone refused");
      job.post_cycle = cycle;
      job.accepted   = 1'b1;
      job.tag        = env.next_tag;
      env.next_tag++;
      env.scoreboard.note_accept(job, cycle);
      env.soft_driver.push(job);
      env.apb.access(1'b1, REG_ABORT, 32'h100 | job.tag, 4'b0001, unused, err, cycle);
      check(!err, "ABORT with strobe 0 alone got PSLVERR");
      env.scoreboard.note_abort(job.tag, cycle);
      job.expect_abort_case = 1;
    end
    env.soft_driver.paused = 1'b0;
    drain();
    env.expect_read(REG_NEXT_TAG, 2, "NEXT_TAG after a post with strobe 0 alone");

    // W1C obeys the byte strobes
    env.expect_write(12'h0F0, 32'h1, 1'b1, "unmapped write to set ERROR.ADDRESS");
    env.write_reg(REG_ERROR, 32'hFFFF_FFFF, err, 4'b1110);
    env.expect_read(REG_ERROR, 32'h20, "ERROR after a W1C without strobe 0");
    env.write_reg(REG_ERROR, 32'hFFFF_FFFF, err, 4'b0001);
    env.expect_read(REG_ERROR, 32'h0, "ERROR after a W1C with strobe 0");
    env.scoreboard.clear_errors();
  endtask

  // status words are popped here while the reader is off
  task drain(int limit = 20000);
    int waited;
    waited = 0;
    while (env.scoreboard.outstanding() > 0 && waited < limit) begin
      env.status_reader.pop_once();
      env.sys.wait_cycles(5);
      waited += 7;
    end
    check(env.scoreboard.outstanding() == 0, "jobs still outstanding after draining STATUS");
  endtask

  // ===========================================================================
  // Status FIFO
  // ===========================================================================

  task status_fifo();
    htd_harq_job        jobs  [$];
    bit          [31:0] data;
    bit          [31:0] count;
    bit                 err;
    bit                 got;
    info("status FIFO");
    env.read_reg(REG_JOB_COUNT, count, err);
    for (int i = 0; i < STATUS_DEPTH + 3; i++) begin
      jobs.push_back(env.fixed_job(
                     40, 0, 8 * (i + 1), 96, 0, (i % 4 == 3) ? MODE_DISCARD : MODE_NEW, 1'b0, 0, 0
                     ));
      env.submit_job(jobs[i]);
    end
    env.sys.wait_cycles(3000);

    // a full FIFO holds the next job back until a word is read
    env.expect_read(REG_STATUS_LEVEL, STATUS_DEPTH, "STATUS_LEVEL with the FIFO full");
    env.expect_read(REG_JOB_COUNT, count + STATUS_DEPTH, "JOB_COUNT with the FIFO full");
    env.status_reader.pop(got);
    check(got, "STATUS read returned no word with the FIFO full");
    env.sys.wait_cycles(300);
    env.expect_read(REG_JOB_COUNT, count + STATUS_DEPTH + 1, "JOB_COUNT after the held job ended");
    env.expect_read(REG_STATUS_LEVEL, STATUS_DEPTH, "STATUS_LEVEL after the held job ended");
    drain();
    env.expect_read(REG_JOB_COUNT, count + STATUS_DEPTH + 3, "JOB_COUNT after every job");
    env.read_reg(REG_STATUS, data, err);
    check(data == 0 && !err, $sformatf("STATUS of an empty FIFO reads %08h", data));
    env.expect_read(REG_STATUS_LEVEL, 0, "STATUS_LEVEL after an empty read");
  endtask

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  task expect_irq(bit level, string what);
    env.sys.wait_cycles(2);
    check(env.sys.vif.cb.irq == level, $sformatf("%s: o_irq is %0d", what, env.sys.vif.cb.irq));
  endtask

  task interrupt();
    htd_harq_job job;
    bit          err;
    info("interrupt");
    env.write_reg(REG_IRQ_STATUS, 32'h3, err);
    expect_irq(1'b0, "IRQ_ENABLE clear");

    // DONE without its enable sets the cause but not the line
    job = env.fixed_job(40, 0, 40, 96, 0, MODE_NEW, 1'b0, 0, 0);
    env.submit_job(job);
    env.sys.wait_cycles(400);
    env.expect_read(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after a job");
    expect_irq(1'b0, "DONE set without its enable");
    env.write_reg(REG_IRQ_ENABLE, 32'h1, err);
    expect_irq(1'b1, "DONE set and enabled");
    env.write_reg(REG_IRQ_STATUS, 32'h2, err);
    expect_irq(1'b1, "W1C of the other cause");
    env.write_reg(REG_IRQ_STATUS, 32'h1, err);
    expect_irq(1'b0, "DONE cleared");
    drain();

    // ERROR, also when the error bit is already set
    env.write_reg(REG_IRQ_ENABLE, 32'h2, err);
    env.expect_write(12'h0F0, 32'h1, 1'b1, "unmapped write for the error interrupt");
    expect_irq(1'b1, "ERROR event enabled");
    env.expect_read(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after an error", 32'h2);
    env.write_reg(REG_IRQ_STATUS, 32'h2, err);
    expect_irq(1'b0, "ERROR cause cleared");
    env.expect_write(12'h0F0, 32'h1, 1'b1, "second unmapped write with ERROR.ADDRESS set");
    expect_irq(1'b1, "second ERROR event");
    env.write_reg(REG_IRQ_ENABLE, 32'h0, err);
    expect_irq(1'b0, "enables cleared");
    env.write_reg(REG_IRQ_STATUS, 32'h3, err);
    env.check_error_reg("interrupt");
  endtask

  // ===========================================================================
  // W1C against an error event in the same cycle
  // ===========================================================================

  // One discarded input beat is the event. A read at access cycle c sees the
  // bit iff the event's edge is before c, and a W1C at c must leave the bit
  // set iff the event's edge is at or after c, so the two sweeps complement
  // each other at every offset.
  task w1c_sweep(bit [11:0] addr, int bit_index);
    htd_harq_job job;
    bit          seen      [int];
    bit          kept      [int];
    bit          ok;
    bit          any_seen;
    bit          any_clear;
    info($sformatf("W1C of 0x%03h bit %0d against its event", addr, bit_index));
    job = env.fixed_job(40, 0, 8, 96, 0, MODE_NEW, 1'b0, 0, 0);
    env.prepare(job);
    env.soft_driver.external = 1'b1;
    env.submit(job, ok);
    env.soft_driver.flush();
    env.sys.wait_cycles(300);
    for (int offset = -4; offset <= 6; offset++) begin
      bit result;
      discard_trial(addr, bit_index, offset, 1'b0, result);
      seen[offset] = result;
      discard_trial(addr, bit_index, offset, 1'b1, result);
      kept[offset] = result;
    end
    ok        = 1'b1;
    any_seen  = 1'b0;
    any_clear = 1'b0;
    foreach (seen[offset]) begin
      if (seen[offset] == kept[offset]) ok = 1'b0;
      any_seen |= seen[offset];
      any_clear |= !seen[offset];
    end
    check(ok && any_seen && any_clear, $sformatf(
          "0x%03h bit %0d: reads see the event at offsets %p, W1C leaves it at %p",
          addr,
          bit_index,
          seen,
          kept
          ));

    // the job's own beat ends it, and the sweep leaves the bits as they fell
    drive_beat(job.tx_data[0], 1'b1, 1'b1);
    env.soft_driver.external = 1'b0;
    drain();
    env.write_reg(REG_IRQ_STATUS, 32'h3, ok);
    env.write_reg(REG_ERROR, 32'h3F, ok);
    env.scoreboard.clear_errors();
  endtask

  task drive_beat(bit [47:0] data, bit user, bit last);
    env.soft_driver.vif.cb.tvalid <= 1'b1;
    env.soft_driver.vif.cb.tdata  <= data;
    env.soft_driver.vif.cb.tuser  <= user;
    env.soft_driver.vif.cb.tlast  <= last;
    do @(env.soft_driver.vif.cb); while (!env.soft_driver.vif.cb.tready);
    env.soft_driver.vif.cb.tvalid <= 1'b0;
  endtask

  // a junk beat transferred at edge X and an access with its access phase at
  // X + offset; returns the bit as read, or as left by the W1C
  task discard_trial(input bit [11:0] addr, input int bit_index, input int offset, input bit clear,
                     output bit result);
    bit     [31:0] data;
    bit            err;
    longint        beat_cycle;
    longint        access_cycle;
    env.write_reg(addr, 32'h3F, err);
    env.sys.wait_cycles(10);
    beat_cycle = env.sys.now() + 6;
    fork
      begin
        env.sys.wait_cycles(5);
        drive_beat(48'h0, 1'b0, 1'b0);
      end
      begin
        bit [31:0] unused;
        env.sys.wait_cycles(offset + 4);
        env.apb.access(clear, addr, 32'(1) << bit_index, 4'hF, data, err, access_cycle, 1'b1);
      end
    join
    env.sys.wait_cycles(1);
    check(
        env.soft_monitor.last_cycle == beat_cycle && access_cycle == beat_cycle + longint'(offset),
        $sformatf(
        "sweep timing: beat at %0d (planned %0d), access at %0d (planned %0d)",
        env.soft_monitor.last_cycle,
        beat_cycle,
        access_cycle,
        beat_cycle + longint'(offset)
        ));
    env.sys.wait_cycles(10);
    if (clear) env.read_reg(addr, data, err);
    result = data[bit_index];
    env.scoreboard.expect_error(ERR_DISCARD, 1'b1);
  endtask

  // ===========================================================================
  // Accesses in the cycle a status word enters an empty FIFO
  // ===========================================================================

  // A K = 40 block waits for tready, which rises for edge F, so the block's
  // last beat and its status word follow at fixed distances from F. The
  // access runs with its access phase at F + offset.
  task timed_trial(input int offset, input bit is_write, input bit [11:0] addr,
                   input bit [31:0] wdata, output bit [31:0] data, output longint last_offset,
                   output htd_harq_job job);
    bit     err;
    longint first;
    longint cycle;
    job                         = env.fixed_job(40, 0, 64, 96, 0, MODE_NEW, 1'b0, 0, 0);
    env.llr_monitor.force_ready = 0;
    env.submit_job(job);
    while (env.llr_monitor.present_cycle < 0) @(env.sys.vif.cb);
    env.sys.wait_cycles(30);
    first = env.sys.now() + 2;
    fork
      begin
        #2;
        env.llr_monitor.force_ready = 1;
      end
      begin
        env.sys.wait_cycles(offset);
        env.apb.access(is_write, addr, wdata, 4'hF, data, err, cycle, 1'b1);
      end
    join
    while (!job.have_block) @(env.sys.vif.cb);
    env.llr_monitor.force_ready = 0;
    check(job.first_out_cycle == first && cycle == first + longint'(offset), $sformatf(
          "timed trial: first beat at %0d (planned %0d), access at %0d (planned %0d)",
          job.first_out_cycle,
          first,
          cycle,
          first + longint'(offset)
          ));
    last_offset = job.last_out_cycle - first;
  endtask

  task status_entry_cycle();
    htd_harq_job        job;
    bit          [31:0] data;
    bit                 err;
    bit                 got;
    longint             last_offset;
    longint             reference_offset;
    int                 entry;
    info("accesses in the cycle a status word enters the FIFO");

    // STATUS_LEVEL reads the value before the cycle's update, so its first
    // nonzero offset is one past the entry edge
    entry = -1;
    for (int offset = 0; offset < 60 && entry < 0; offset++) begin
      timed_trial(offset, 1'b0, REG_STATUS_LEVEL, 0, data, last_offset, job);
      if (offset == 0) reference_offset = last_offset;
      check(last_offset == reference_offset, $sformatf(
            "block of %0d cycles, earlier %0d", last_offset + 1, reference_offset + 1));
      if (data != 0) entry = offset - 1;
      drain();
    end
    check(longint'(entry) >= reference_offset, $sformatf(
          "status word enters at offset %0d, last beat at %0d", entry, reference_offset));
    if (entry < 0) return;
    info($sformatf(
         "status word enters the FIFO %0d cycles after the last output beat",
         longint'(entry) - reference_offset
         ));

    // STATUS in the entry cycle reads zero and leaves the word
    timed_trial(entry, 1'b0, REG_STATUS, 0, data, last_offset, job);
    check(data == 0, $sformatf("STATUS read in the entry cycle returned %08h", data));
    env.status_reader.pop(got);
    check(got, "word not left in the FIFO by a read in its entry cycle");
    drain();
    timed_trial(entry + 1, 1'b0, REG_STATUS, 0, data, last_offset, job);
    check(data[31], $sformatf("STATUS read after the entry cycle returned %08h", data));
    if (data[31]) env.scoreboard.note_status(status_t'(data), env.apb.last_access_cycle);
    drain();
    env.expect_read(REG_STATUS_LEVEL, 0, "STATUS_LEVEL after the timed reads");

    // IRQ_STATUS.DONE written in the entry cycle stays set
    env.write_reg(REG_IRQ_STATUS, 32'h3, err);
    timed_trial(entry, 1'b1, REG_IRQ_STATUS, 32'h1, data, last_offset, job);
    env.expect_read(REG_IRQ_STATUS, 32'h1, "DONE cleared in its entry cycle", 32'h1);
    drain();
    env.write_reg(REG_IRQ_STATUS, 32'h3, err);
    timed_trial(entry + 1, 1'b1, REG_IRQ_STATUS, 32'h1, data, last_offset, job);
    env.expect_read(REG_IRQ_STATUS, 32'h0, "DONE cleared after its entry cycle", 32'h1);
    drain();

    // an abort in the entry cycle is missed, one cycle earlier it is taken
    timed_abort(entry, 0);
    timed_abort(entry - 1, 2);
    env.check_error_reg("timed aborts");
  endtask

  task timed_abort(int offset, int expected);
    htd_harq_job        job;
    bit          [31:0] data;
    longint             last_offset;
    job = env.fixed_job(40, 0, 64, 96, 0, MODE_NEW, 1'b0, 0, 0);
    timed_trial(offset, 1'b1, REG_ABORT, 32'h100 | env.next_tag, data, last_offset, job);
    job.expect_abort_case = expected;
    env.scoreboard.note_abort(job.tag, job.first_out_cycle + longint'(offset));
    if (expected == 0) env.scoreboard.expect_error(ERR_MISSED, 1'b1);
    drain();
  endtask

  // ===========================================================================
  // A post in the cycle an entry leaves the full queue
  // ===========================================================================

  // Prefill and accumulate hold a job each and four entries wait, all for
  // input, whatever the number of working buffers. The first job's one beat
  // is transferred at edge X, so its block, its end and the entry that then
  // leaves the queue follow at fixed distances from X. The access runs with
  // its access phase at X + offset, offset 2 or more.
  task queue_trial(input int offset, input bit is_post, output bit [31:0] data,
                   output bit accepted);
    htd_harq_job        held       [$];
    htd_harq_job        job;
    bit          [31:0] level;
    bit                 err;
    longint             beat_cycle;
    longint             cycle;
    env.soft_driver.external    = 1'b1;
    env.llr_monitor.force_ready = 1;
    for (int i = 0; i < STAGES_BEFORE_INPUT + QUEUE_DEPTH; i++) begin
      job = env.fixed_job(40, 0, 8, 96, 0, MODE_NEW, 1'b0, 0, 0);
      env.prepare(job);
      env.post(job, accepted);
      check(accepted, "post refused while the queue fills");
      held.push_back(job);
      env.sys.wait_cycles(20);
    end
    env.sys.wait_cycles(200);
    env.read_reg(REG_QUEUE, level, err);
    check(level == QUEUE_DEPTH, $sformatf("queue level %0d with two stages taken", level));

    job = env.fixed_job(40, 0, 8, 96, 0, MODE_NEW, 1'b0, 0, 0);
    env.prepare(job);
    accepted = 1'b0;
    drive_beat(held[0].tx_data[0], 1'b1, 1'b1);
    beat_cycle = env.sys.now();
    env.sys.wait_cycles(offset - 2);
    if (is_post) begin
      env.post(job, accepted);
      cycle = job.post_cycle;
    end else begin
      env.apb.access(1'b0, REG_QUEUE, '0, 4'h0, data, err, cycle, 1'b1);
    end
    check(cycle == beat_cycle + longint'(offset), $sformatf(
          "queue trial: access at %0d, planned %0d", cycle, beat_cycle + longint'(offset)));

    // the other jobs take their beats from the driver
    if (accepted) held.push_back(job);
    for (int i = 1; i < held.size(); i++) env.soft_driver.push(held[i]);
    env.soft_driver.external = 1'b0;
    drain(60000);
    env.llr_monitor.force_ready = -1;
  endtask

  task queue_exit_cycle();
    bit [31:0] data;
    bit        accepted;
    int        exit_offset;
    info("a post in the cycle an entry leaves the full queue");

    // QUEUE reads the level before the cycle's update, so its first offset
    // below four is one past the edge the entry leaves at
    exit_offset = -1;
    for (int offset = 2; offset < 200 && exit_offset < 0; offset++) begin
      queue_trial(offset, 1'b0, data, accepted);
      if (data != QUEUE_DEPTH) begin
        check(data == QUEUE_DEPTH - 1, $sformatf("QUEUE reads %0d as an entry leaves", data));
        exit_offset = offset - 1;
      end
    end
    check(exit_offset > 2, $sformatf(
          "entry left the queue at offset %0d after the first beat", exit_offset));
    if (exit_offset <= 2) return;
    info($sformatf("an entry leaves the queue %0d cycles after the first job's beat", exit_offset));

    queue_trial(exit_offset, 1'b1, data, accepted);
    check(!accepted, "post accepted in the cycle an entry leaves a full queue");
    env.check_error_reg("post in the exit cycle");
    queue_trial(exit_offset + 1, 1'b1, data, accepted);
    check(accepted, "post refused in the cycle after an entry left the queue");
    env.check_error_reg("post after the exit cycle");
  endtask

  // ===========================================================================
  // Shadow writes while jobs run
  // ===========================================================================

  task shadow_during_job();
    htd_harq_job jobs[$];
    bit          err;
    info("shadow writes during jobs");
    env.llr_monitor.force_ready = -1;
    env.status_reader.enabled   = 1'b1;
    for (int i = 0; i < 4; i++) begin
      jobs.push_back(
          rv_job(1024, 8, 1500, k_w_of(1024), i, i == 0 ? MODE_NEW : MODE_COMBINE, 1'b1, i, 500));
      env.submit_job(jobs[i]);
      env.write_reg(REG_DESC_K, env.rng.next32(), err);
      env.write_reg(REG_DESC_E, env.rng.next32(), err);
      env.write_reg(REG_DESC_NCB, env.rng.next32(), err);
      env.write_reg(REG_DESC_CTRL, env.rng.next32(), err);
      env.write_reg(REG_DESC_BASE, env.rng.next32(), err);
    end
    env.wait_idle();
  endtask
endclass
