// -----------------------------------------------------------------------------
// tb_regs.sv : register file and job controller unit testbench
// -----------------------------------------------------------------------------

module tb_regs #(
  parameter bit COMPRESS_EN   = 1'b1,
  parameter bit EARLY_STOP_EN = 1'b1
);
  import htd_pkg::*;

  import "DPI-C" function void tb_report(
    input int passed,
    input int failed
  );
  import "DPI-C" function int hdr_count();
  import "DPI-C" function string hdr_name(input int index);
  import "DPI-C" function int hdr_value(input int index);
  import "DPI-C" function int hdr_field_mismatches();
  import "DPI-C" function int hdr_id_major();
  import "DPI-C" function int hdr_id_minor();

  // ===========================================================================
  // Seeds and sizes
  // ===========================================================================

  localparam int unsigned SEED_RW_WALK = 32'h2E65_0001;
  localparam int unsigned SEED_UNMAPPED = 32'h2E65_0002;
  localparam int unsigned SEED_RANDOM_POST = 32'h2E65_0003;
  localparam int unsigned SEED_TAG_WRAP = 32'h2E65_0004;
  localparam int unsigned SEED_ABORT = 32'h2E65_0005;
  localparam int unsigned SEED_EVENTS = 32'h2E65_0006;
  localparam int unsigned SEED_RESET = 32'h2E65_0007;

  localparam int RW_WRITES = 400;
  localparam int UNMAPPED_PROBES = 300;
  localparam int RANDOM_POSTS = 3000;
  localparam int WRAP_POSTS = 600;
  localparam int ABORT_TRIALS = 400;
  localparam int EVENT_ROUNDS = 400;
  localparam int RESET_ROUNDS = 12;
  localparam int RUN_CYCLES_MAX = 1_000_000;

  // block sizes accepted in every build, reduced ones included
  localparam int MID_K = K_MAX / 2;
  localparam int SHORT_K_MAX = (K_MAX < 512) ? K_MAX : 512;

  // register fields as the specification gives them
  localparam int ERR_INVALID = 0;
  localparam int ERR_FULL = 1;
  localparam int ERR_MISSED = 2;
  localparam int ERR_FRAMING = 3;
  localparam int ERR_DISCARD = 4;
  localparam int ERR_ADDRESS = 5;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_ERROR = 1;

  localparam logic [31:0] BUILD_EXPECTED = 32'(P_MAX) | (32'(L_MAX) << 8) | (32'd8 << 24) |
                                           (32'(COMPRESS_EN) << 28) | (32'(EARLY_STOP_EN) << 29);

  // ===========================================================================
  // Clock, reset and devices under test
  // ===========================================================================

  logic                     clk;
  logic                     rst_n;

  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic        [APB_AW-1:0] paddr;
  logic        [APB_DW-1:0] pwdata;
  logic        [       3:0] pstrb;
  logic        [       2:0] pprot;
  logic        [APB_DW-1:0] prdata;
  logic                     pready;
  logic                     pslverr;

  logic                     post_req;
  htd_desc_t                post_desc;
  logic                     post_accept;
  logic                     post_invalid;
  logic                     post_full;
  logic                     abort_req;
  logic        [ TAG_W-1:0] abort_tag;
  logic                     abort_missed;
  logic                     abort_accept;
  logic        [ TAG_W-1:0] next_tag;
  logic        [       2:0] queue_level;
  logic                     load_valid;
  htd_job_t                 load_job;
  logic                     load_ready;

  logic                     dec_active;
  logic        [ TAG_W-1:0] dec_tag;
  logic                     err_framing;
  logic                     err_discard;
  logic                     status_valid;
  htd_status_t              status;
  logic        [      31:0] switch_idle;
  logic        [      31:0] starved_idle;
  logic        [      31:0] decode_cycles;
  logic                     irq;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  htd_apb_regs #(
    .COMPRESS_EN  (COMPRESS_EN),
    .EARLY_STOP_EN(EARLY_STOP_EN)
  ) u_regs (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_psel         (psel),
    .i_penable      (penable),
    .i_pwrite       (pwrite),
    .i_paddr        (paddr),
    .i_pwdata       (pwdata),
    .i_pstrb        (pstrb),
    .i_pprot        (pprot),
    .o_prdata       (prdata),
    .o_pready       (pready),
    .o_pslverr      (pslverr),
    .o_post_req     (post_req),
    .o_post_desc    (post_desc),
    .i_post_accept  (post_accept),
    .i_post_invalid (post_invalid),
    .i_post_full    (post_full),
    .o_abort_req    (abort_req),
    .o_abort_tag    (abort_tag),
    .i_abort_missed (abort_missed),
    .i_next_tag     (next_tag),
    .i_queue_level  (queue_level),
    .i_err_framing  (err_framing),
    .i_err_discard  (err_discard),
    .i_status_valid (status_valid),
    .i_status       (status),
    .i_switch_idle  (switch_idle),
    .i_starved_idle (starved_idle),
    .i_decode_cycles(decode_cycles),
    .o_irq          (irq)
  );

  htd_job_ctrl u_job (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_post_req    (post_req),
    .i_post_desc   (post_desc),
    .o_post_accept (post_accept),
    .o_post_invalid(post_invalid),
    .o_post_full   (post_full),
    .i_abort_req   (abort_req),
    .i_abort_tag   (abort_tag),
    .o_abort_missed(abort_missed),
    .o_abort       (abort_accept),
    .i_dec_active  (dec_active),
    .i_dec_tag     (dec_tag),
    .o_next_tag    (next_tag),
    .o_queue_level (queue_level),
    .o_load_valid  (load_valid),
    .o_load_job    (load_job),
    .i_load_ready  (load_ready)
  );

  // cycles since reset, as the counter should see them
  int unsigned cycles_since_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  int    passed;
  int    failed;
  string phase;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) begin
        $display("[%0t] FAIL %s: %s", $time, phase, what);
      end
    end
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    int unsigned k;
    int unsigned f1;
    int unsigned f2;
    int unsigned iter;
    int unsigned scale;
    bit          esen;
    int unsigned poly;
  } desc_m;

  typedef struct {
    bit          valid;
    int unsigned p;
    int unsigned l;
    int unsigned nwin;
    int unsigned last_pairs;
  } geometry_m;

  typedef struct {
    int unsigned tag;
    desc_m       desc;
    geometry_m   geo;
  } job_m;

  desc_m              m_desc;
  logic        [ 5:0] m_error;
  logic        [ 1:0] m_irq_enable;
  logic        [ 1:0] m_irq_status;
  logic        [31:0] m_last_status;
  int unsigned        m_block_count;
  int unsigned        m_next_tag;
  job_m               m_queue       [$];

  // segmentation of the specification, by division
  function automatic geometry_m geometry(input int unsigned k);
    geometry_m g;
    g = '{valid: 1'b0, p: 0, l: 0, nwin: 0, last_pairs: 0};
    for (int unsigned p = 16; p >= 1; p = p / 2) begin
      if (p <= P_MAX && k % p == 0 && (k / p) % 2 == 0 && k / p >= 32) begin
        g.valid      = (k / p) <= L_MAX;
        g.p          = p;
        g.l          = k / p;
        g.nwin       = (g.l + 31) / 32;
        g.last_pairs = (g.l - 32 * (g.nwin - 1)) / 2;
        return g;
      end
    end
    return g;
  endfunction

  function automatic bit desc_valid(input desc_m d);
    geometry_m g;
    g = geometry(d.k);
    if (d.k < 40 || d.k > K_MAX || d.k % 8 != 0) return 1'b0;
    if (!g.valid) return 1'b0;
    if (d.f1 % 2 == 0 || d.f2 % 2 == 1 || d.f1 >= d.k || d.f2 >= d.k) return 1'b0;
    if (d.iter == 0 || d.iter > 8 || d.scale == 0 || d.scale > 16) return 1'b0;
    if (EARLY_STOP_EN && d.esen && d.poly % 2 == 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [31:0] ctrl_word(input desc_m d);
    return 32'(d.iter) | (32'(d.scale) << 8) | (32'(d.esen) << 16);
  endfunction

  function automatic bit is_mapped(input logic [APB_AW-1:0] addr);
    case (addr)
      REG_ID, REG_BUILD, REG_DESC_K, REG_DESC_F1, REG_DESC_F2, REG_DESC_CTRL, REG_DESC_POLY,
      REG_POST, REG_NEXT_TAG, REG_ABORT, REG_QUEUE, REG_ERROR, REG_IRQ_ENABLE, REG_IRQ_STATUS,
      REG_LAST_STATUS, REG_BLOCK_COUNT, REG_CYCLE_COUNT, REG_SWITCH_IDLE, REG_STARVED_IDLE,
      REG_DECODE_CYCLES:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit is_writable(input logic [APB_AW-1:0] addr);
    case (addr)
      REG_DESC_K, REG_DESC_F1, REG_DESC_F2, REG_DESC_CTRL, REG_DESC_POLY, REG_POST, REG_ABORT,
      REG_ERROR, REG_IRQ_ENABLE, REG_IRQ_STATUS:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] model_read(input logic [APB_AW-1:0] addr);
    if (addr[1:0] != 2'b00) return '0;
    case (addr)
      REG_ID:            return 32'h4854_0100;
      REG_BUILD:         return BUILD_EXPECTED;
      REG_DESC_K:        return m_desc.k;
      REG_DESC_F1:       return m_desc.f1;
      REG_DESC_F2:       return m_desc.f2;
      REG_DESC_CTRL:     return ctrl_word(m_desc);
      REG_DESC_POLY:     return m_desc.poly;
      REG_NEXT_TAG:      return m_next_tag;
      REG_QUEUE:         return m_queue.size();
      REG_ERROR:         return 32'(m_error);
      REG_IRQ_ENABLE:    return 32'(m_irq_enable);
      REG_IRQ_STATUS:    return 32'(m_irq_status);
      REG_LAST_STATUS:   return m_last_status;
      REG_BLOCK_COUNT:   return m_block_count;
      REG_CYCLE_COUNT:   return cycles_since_reset;
      REG_SWITCH_IDLE:   return switch_idle;
      REG_STARVED_IDLE:  return starved_idle;
      REG_DECODE_CYCLES: return decode_cycles;
      default:           return '0;
    endcase
  endfunction

  function automatic logic [31:0] strobed(input logic [31:0] old_value, input logic [31:0] data,
                                          input logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? data[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  function automatic void model_reset();
    m_desc        = '{k: 0, f1: 0, f2: 0, iter: 0, scale: 0, esen: 1'b0, poly: 0};
    m_error       = '0;
    m_irq_enable  = '0;
    m_irq_status  = '0;
    m_last_status = '0;
    m_block_count = 0;
    m_next_tag    = 0;
    m_queue.delete();
  endfunction

  function automatic bit same_job(input htd_job_t dut, input job_m ref_job);
    return dut.tag == TAG_W'(ref_job.tag) && dut.desc.k == K_W'(ref_job.desc.k) &&
           dut.desc.f1 == K_W'(ref_job.desc.f1) && dut.desc.f2 == K_W'(ref_job.desc.f2) &&
           dut.desc.iter_limit == ITER_W'(ref_job.desc.iter) &&
           dut.desc.scale == SCALE_W'(ref_job.desc.scale) &&
           dut.desc.es_en == ref_job.desc.esen && dut.desc.crc_poly == CRC_W'(ref_job.desc.poly) &&
           (1 << dut.p_log2) == ref_job.geo.p && dut.l == L_W'(ref_job.geo.l) &&
           dut.nwin == NWIN_W'(ref_job.geo.nwin) && dut.last_pairs == PAIRS_W'(ref_job.geo.last_pairs);
  endfunction

  // ===========================================================================
  // Cycle driver
  // ===========================================================================

  // What the testbench drives besides APB in one cycle.
  typedef struct {
    bit          framing;
    bit          discard;
    bit          status_valid;
    logic [31:0] status;
    bit          pop;
  } side_t;

  localparam side_t NO_SIDE = '{framing: 0, discard: 0, status_valid: 0, status: '0, pop: 0};

  // results of the last access phase
  logic [31:0] last_rdata;
  logic        last_slverr;
  logic        last_abort;
  logic        last_missed;

  // levels held across cycles, applied at the next falling edge
  bit          hold_reset;
  bit          drv_dec_active;
  logic [ 7:0] drv_dec_tag;
  logic [31:0] drv_switch_idle;
  logic [31:0] drv_starved_idle;
  logic [31:0] drv_decode_cycles;

  // one cycle of stimulus
  typedef struct {
    bit                sel;
    bit                enable;
    bit                write;
    logic [APB_AW-1:0] addr;
    logic [31:0]       data;
    logic [3:0]        strobe;
    side_t             side;
  } cycle_t;

  cycle_t      cycle_queue      [$];
  int unsigned cycles_requested;
  int unsigned cycles_done;

  // Test code queues cycles and waits for them. A single driver process
  // runs them, so the cycle body is compiled once and not at every call.
  task automatic tick(input bit sel, input bit enable, input bit write,
                      input logic [APB_AW-1:0] addr, input logic [31:0] data,
                      input logic [3:0] strobe, input side_t side);
    int unsigned ticket;
    cycle_queue.push_back('{sel, enable, write, addr, data, strobe, side});
    cycles_requested++;
    ticket = cycles_requested;
    wait (cycles_done == ticket);
  endtask

  initial begin
    cycles_requested = 0;
    cycles_done      = 0;
    forever begin
      cycle_t request;
      wait (cycle_queue.size() != 0);
      request = cycle_queue.pop_front();
      run_cycle(request.sel, request.enable, request.write, request.addr, request.data,
                request.strobe, request.side);
      cycles_done++;
    end
  end

  // One clock cycle: drive after the falling edge, check combinational
  // outputs just before the rising edge, advance the model, and return
  // just after the rising edge.
  task automatic run_cycle(input bit sel, input bit enable, input bit write,
                           input logic [APB_AW-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe, input side_t side);
    bit          access;
    bit          addr_err;
    bit          post_go;
    bit          post_ok;
    bit          post_bad;
    bit          post_busy;
    bit          abort_go;
    bit          abort_hit;
    logic [ 5:0] error_set;
    logic [ 5:0] error_clear;
    logic [ 1:0] irq_set;
    logic [ 1:0] irq_clear;
    logic [31:0] expected_read;
    job_m        job;

    @(negedge clk);
    rst_n         = !hold_reset;
    dec_active    = drv_dec_active;
    dec_tag       = drv_dec_tag;
    switch_idle   = drv_switch_idle;
    starved_idle  = drv_starved_idle;
    decode_cycles = drv_decode_cycles;
    psel          = sel;
    penable       = enable;
    pwrite        = write;
    paddr         = addr;
    pwdata        = data;
    pstrb         = strobe;
    pprot         = 3'($urandom_range(0, 7));
    err_framing   = side.framing;
    err_discard   = side.discard;
    status_valid  = side.status_valid;
    status        = htd_status_t'(side.status);
    load_ready    = side.pop;
    #4;

    check(pready == rst_n, $sformatf("o_pready %0b with reset %0b", pready, !rst_n));
    check(irq == (rst_n && |(m_irq_status & m_irq_enable)), "o_irq level");
    if (!rst_n) begin
      @(posedge clk);
      #1;
      return;
    end

    // queue head
    check(load_valid == (m_queue.size() != 0), "queue head valid");
    if (side.pop) begin
      check(m_queue.size() != 0, "testbench popped an empty queue");
      if (m_queue.size() != 0) begin
        check(same_job(load_job, m_queue[0]), $sformatf(
              "queue head tag %0d K %0d against tag %0d K %0d",
              load_job.tag,
              load_job.desc.k,
              m_queue[0].tag,
              m_queue[0].desc.k
              ));
      end
    end

    access    = sel && enable;
    addr_err  = access && (addr[1:0] != 2'b00 || (write && !is_writable(addr)));
    post_go   = access && write && addr == REG_POST && strobe[0] && data[0];
    abort_go  = access && write && addr == REG_ABORT && strobe[0] && data[8];
    abort_hit = abort_go && dec_active && dec_tag == data[7:0];
    post_bad  = post_go && !desc_valid(m_desc);
    post_busy = post_go && !post_bad && m_queue.size() == QUEUE_DEPTH;
    post_ok   = post_go && !post_bad && !post_busy;

    // outcome of the access
    if (access) begin
      expected_read = (!write) ? model_read(addr) : '0;
      check(prdata == expected_read, $sformatf(
            "read of 0x%03h gave 0x%08h, expected 0x%08h", addr, prdata, expected_read));
      check(pslverr == (addr_err || post_bad || post_busy), $sformatf(
            "o_pslverr %0b for %s of 0x%03h", pslverr, write ? "write" : "read", addr));
      last_rdata  = prdata;
      last_slverr = pslverr;
      last_abort  = abort_accept;
      last_missed = abort_missed;
    end
    check(post_req == post_go, "post request");
    check(post_accept == post_ok && post_invalid == post_bad && post_full == post_busy,
          "post outcome");
    check(abort_req == abort_go, "abort request");
    check(abort_accept == abort_hit && abort_missed == (abort_go && !abort_hit), "abort outcome");
    if (abort_go) begin
      check(abort_tag == data[7:0], "abort tag");
    end

    // next state
    error_set              = '0;
    error_set[ERR_INVALID] = post_bad;
    error_set[ERR_FULL]    = post_busy;
    error_set[ERR_MISSED]  = abort_go && !abort_hit;
    error_set[ERR_FRAMING] = side.framing;
    error_set[ERR_DISCARD] = side.discard;
    error_set[ERR_ADDRESS] = addr_err;
    irq_set                = {|error_set, side.status_valid};
    error_clear            = '0;
    irq_clear              = '0;

    if (access && write && addr[1:0] == 2'b00) begin
      case (addr)
        REG_DESC_K:     m_desc.k = strobed(m_desc.k, data, strobe) & 32'h1FFF;
        REG_DESC_F1:    m_desc.f1 = strobed(m_desc.f1, data, strobe) & 32'h1FFF;
        REG_DESC_F2:    m_desc.f2 = strobed(m_desc.f2, data, strobe) & 32'h1FFF;
        REG_DESC_POLY:  m_desc.poly = strobed(m_desc.poly, data, strobe) & 32'hFF_FFFF;
        REG_DESC_CTRL: begin
          logic [31:0] value;
          value        = strobed(ctrl_word(m_desc), data, strobe);
          m_desc.iter  = value & 32'hF;
          m_desc.scale = (value >> 8) & 32'h1F;
          m_desc.esen  = ((value >> 16) & 32'h1) != 0 && EARLY_STOP_EN;
        end
        REG_ERROR:      error_clear = strobed('0, data, strobe) & 32'h3F;
        REG_IRQ_STATUS: irq_clear = strobed('0, data, strobe) & 32'h3;
        REG_IRQ_ENABLE: m_irq_enable = strobed(32'(m_irq_enable), data, strobe) & 32'h3;
        default:        ;
      endcase
    end

    m_error      = (m_error & ~error_clear) | error_set;
    m_irq_status = (m_irq_status & ~irq_clear) | irq_set;
    if (side.status_valid) begin
      m_last_status = side.status;
      m_block_count++;
    end
    if (side.pop && m_queue.size() != 0) begin
      void'(m_queue.pop_front());
    end
    if (post_ok) begin
      job.tag  = m_next_tag;
      job.desc = m_desc;
      job.geo  = geometry(m_desc.k);
      m_queue.push_back(job);
      m_next_tag = (m_next_tag + 1) % 256;
    end
    @(posedge clk);
    #1;
  endtask

  task automatic idle(input int cycles = 1, input side_t side = NO_SIDE);
    repeat (cycles) tick(1'b0, 1'b0, 1'b0, '0, '0, '0, side);
  endtask

  // setup then access phase; side events land in the access phase
  task automatic apb(input bit write, input logic [APB_AW-1:0] addr, input logic [31:0] data = '0,
                     input logic [3:0] strobe = 4'hF, input side_t side = NO_SIDE);
    tick(1'b1, 1'b0, write, addr, data, strobe, NO_SIDE);
    tick(1'b1, 1'b1, write, addr, data, strobe, side);
  endtask

  task automatic apb_read(input logic [APB_AW-1:0] addr, input side_t side = NO_SIDE);
    apb(1'b0, addr, '0, 4'h0, side);
  endtask

  task automatic write_desc(input desc_m d);
    apb(1'b1, REG_DESC_K, d.k);
    apb(1'b1, REG_DESC_F1, d.f1);
    apb(1'b1, REG_DESC_F2, d.f2);
    apb(1'b1, REG_DESC_CTRL, ctrl_word(d));
    apb(1'b1, REG_DESC_POLY, d.poly);
  endtask

  task automatic post(input side_t side = NO_SIDE);
    apb(1'b1, REG_POST, 32'h1, 4'h1, side);
  endtask

  task automatic pop_all();
    side_t side;
    side     = NO_SIDE;
    side.pop = 1'b1;
    while (m_queue.size() != 0) idle(1, side);
  endtask

  task automatic clear_flags();
    apb(1'b1, REG_ERROR, 32'h3F);
    apb(1'b1, REG_IRQ_STATUS, 32'h3);
  endtask

  task automatic do_reset(input int cycles);
    hold_reset = 1'b1;
    repeat (cycles) tick(1'b0, 1'b0, 1'b0, '0, '0, '0, NO_SIDE);
    model_reset();
    hold_reset = 1'b0;
  endtask

  function automatic desc_m good_desc(input int unsigned k);
    desc_m d;
    d.k     = k;
    d.f1    = 3;
    d.f2    = 10;
    d.iter  = 6;
    d.scale = 11;
    d.esen  = EARLY_STOP_EN;
    d.poly  = 32'h864CFB;
    return d;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  localparam logic [APB_AW-1:0] ALL_REGS[20] = '{
      REG_ID,
      REG_BUILD,
      REG_DESC_K,
      REG_DESC_F1,
      REG_DESC_F2,
      REG_DESC_CTRL,
      REG_DESC_POLY,
      REG_POST,
      REG_NEXT_TAG,
      REG_ABORT,
      REG_QUEUE,
      REG_ERROR,
      REG_IRQ_ENABLE,
      REG_IRQ_STATUS,
      REG_LAST_STATUS,
      REG_BLOCK_COUNT,
      REG_CYCLE_COUNT,
      REG_SWITCH_IDLE,
      REG_STARVED_IDLE,
      REG_DECODE_CYCLES
  };

  localparam logic [APB_AW-1:0] RO_REGS[10] = '{
      REG_ID,
      REG_BUILD,
      REG_NEXT_TAG,
      REG_QUEUE,
      REG_LAST_STATUS,
      REG_BLOCK_COUNT,
      REG_CYCLE_COUNT,
      REG_SWITCH_IDLE,
      REG_STARVED_IDLE,
      REG_DECODE_CYCLES
  };

  localparam logic [APB_AW-1:0] RW_REGS[6] = '{
      REG_DESC_K,
      REG_DESC_F1,
      REG_DESC_F2,
      REG_DESC_CTRL,
      REG_DESC_POLY,
      REG_IRQ_ENABLE
  };

  // C header against the package and the specification
  task automatic test_header();
    int unsigned expected[string];
    htd_status_t field;
    phase                                   = "header";

    expected["HTD_ID_OFFSET"]               = REG_ID;
    expected["HTD_BUILD_OFFSET"]            = REG_BUILD;
    expected["HTD_DESC_K_OFFSET"]           = REG_DESC_K;
    expected["HTD_DESC_F1_OFFSET"]          = REG_DESC_F1;
    expected["HTD_DESC_F2_OFFSET"]          = REG_DESC_F2;
    expected["HTD_DESC_CTRL_OFFSET"]        = REG_DESC_CTRL;
    expected["HTD_DESC_POLY_OFFSET"]        = REG_DESC_POLY;
    expected["HTD_POST_OFFSET"]             = REG_POST;
    expected["HTD_NEXT_TAG_OFFSET"]         = REG_NEXT_TAG;
    expected["HTD_ABORT_OFFSET"]            = REG_ABORT;
    expected["HTD_QUEUE_OFFSET"]            = REG_QUEUE;
    expected["HTD_ERROR_OFFSET"]            = REG_ERROR;
    expected["HTD_IRQ_ENABLE_OFFSET"]       = REG_IRQ_ENABLE;
    expected["HTD_IRQ_STATUS_OFFSET"]       = REG_IRQ_STATUS;
    expected["HTD_LAST_STATUS_OFFSET"]      = REG_LAST_STATUS;
    expected["HTD_BLOCK_COUNT_OFFSET"]      = REG_BLOCK_COUNT;
    expected["HTD_CYCLE_COUNT_OFFSET"]      = REG_CYCLE_COUNT;
    expected["HTD_SWITCH_IDLE_OFFSET"]      = REG_SWITCH_IDLE;
    expected["HTD_STARVED_IDLE_OFFSET"]     = REG_STARVED_IDLE;
    expected["HTD_DECODE_CYCLES_OFFSET"]    = REG_DECODE_CYCLES;

    expected["HTD_ID_VALUE"]                = ID_VALUE;
    expected["HTD_QUEUE_DEPTH"]             = QUEUE_DEPTH;
    expected["HTD_K_MIN"]                   = K_MIN;
    expected["HTD_ITER_MAX"]                = ITER_MAX;
    expected["HTD_SCALE_MAX"]               = SCALE_MAX;

    expected["HTD_ID_BLOCK_MASK"]           = 32'hFFFF_0000;
    expected["HTD_ID_MAJOR_MASK"]           = 32'h0000_FF00;
    expected["HTD_ID_MINOR_MASK"]           = 32'h0000_00FF;
    expected["HTD_BUILD_PMAX_MASK"]         = 32'h0000_00FF;
    expected["HTD_BUILD_LMAX_MASK"]         = 32'h000F_FF00;
    expected["HTD_BUILD_TBW_MASK"]          = 32'h0F00_0000;
    expected["HTD_BUILD_CMP_MASK"]          = 32'h1000_0000;
    expected["HTD_BUILD_ES_MASK"]           = 32'h2000_0000;
    expected["HTD_DESC_K_MASK"]             = (1 << K_W) - 1;
    expected["HTD_DESC_F1_MASK"]            = (1 << K_W) - 1;
    expected["HTD_DESC_F2_MASK"]            = (1 << K_W) - 1;
    expected["HTD_DESC_CTRL_ITER_MASK"]     = 32'h0000_000F;
    expected["HTD_DESC_CTRL_SCALE_MASK"]    = 32'h0000_1F00;
    expected["HTD_DESC_CTRL_ESEN_MASK"]     = 32'h0001_0000;
    expected["HTD_DESC_POLY_MASK"]          = (1 << CRC_W) - 1;
    expected["HTD_POST_GO_MASK"]            = 32'h0000_0001;
    expected["HTD_NEXT_TAG_MASK"]           = (1 << TAG_W) - 1;
    expected["HTD_ABORT_TAG_MASK"]          = (1 << TAG_W) - 1;
    expected["HTD_ABORT_GO_MASK"]           = 32'h0000_0100;
    expected["HTD_QUEUE_LEVEL_MASK"]        = 32'h0000_0007;
    expected["HTD_ERROR_INVALID_MASK"]      = 1 << ERR_INVALID;
    expected["HTD_ERROR_FULL_MASK"]         = 1 << ERR_FULL;
    expected["HTD_ERROR_MISSED_MASK"]       = 1 << ERR_MISSED;
    expected["HTD_ERROR_FRAMING_MASK"]      = 1 << ERR_FRAMING;
    expected["HTD_ERROR_DISCARD_MASK"]      = 1 << ERR_DISCARD;
    expected["HTD_ERROR_ADDRESS_MASK"]      = 1 << ERR_ADDRESS;
    expected["HTD_ERROR_ALL_MASK"]          = 32'h0000_003F;
    expected["HTD_IRQ_DONE_MASK"]           = 1 << IRQ_DONE;
    expected["HTD_IRQ_ERROR_MASK"]          = 1 << IRQ_ERROR;
    expected["HTD_IRQ_ALL_MASK"]            = 32'h0000_0003;

    // status fields straight from the packed type
    field                                   = '0;
    field.tag                               = '1;
    expected["HTD_STATUS_TAG_MASK"]         = 32'(field);
    field                                   = '0;
    field.halves                            = '1;
    expected["HTD_STATUS_HALVES_MASK"]      = 32'(field);
    field                                   = '0;
    field.cause                             = htd_cause_e'('1);
    expected["HTD_STATUS_CAUSE_MASK"]       = 32'(field);
    field                                   = '0;
    field.crc_checked                       = 1'b1;
    expected["HTD_STATUS_CRC_CHECKED_MASK"] = 32'(field);
    field                                   = '0;
    field.crc_pass                          = 1'b1;
    expected["HTD_STATUS_CRC_PASS_MASK"]    = 32'(field);
    field                                   = '0;
    field.framing_err                       = 1'b1;
    expected["HTD_STATUS_FRAMING_MASK"]     = 32'(field);
    field                                   = '0;
    field.k                                 = '1;
    expected["HTD_STATUS_K_MASK"]           = 32'(field);
    expected["HTD_CAUSE_LIMIT"]             = CAUSE_LIMIT;
    expected["HTD_CAUSE_EARLY_STOP"]        = CAUSE_EARLY;
    expected["HTD_CAUSE_ABORT"]             = CAUSE_ABORT;

    check(hdr_count() == expected.num(), $sformatf(
          "header has %0d entries, testbench expects %0d", hdr_count(), expected.num()));
    for (int index = 0; index < hdr_count(); index++) begin
      string name;
      name = hdr_name(index);
      check(expected.exists(name), {"unexpected header symbol ", name});
      if (expected.exists(name)) begin
        check(int'(expected[name]) == hdr_value(index), $sformatf(
              "%s is 0x%0h, expected 0x%0h", name, hdr_value(index), expected[name]));
      end
    end
    check(hdr_field_mismatches() == 0, "header shift does not match its mask");
    check(hdr_id_major() == 1 && hdr_id_minor() == 0, $sformatf(
          "header ID gives version %0d.%0d, expected 1.0", hdr_id_major(), hdr_id_minor()));
  endtask

  // reset values, reset behaviour and an access in the first cycle after reset
  task automatic test_reset_values();
    phase = "reset values";
    foreach (ALL_REGS[index]) begin
      apb_read(ALL_REGS[index]);
      check(!last_slverr, $sformatf("read of 0x%03h flagged an error", ALL_REGS[index]));
    end
    apb_read(REG_ID);
    check(last_rdata == 32'h4854_0100, "ID value");
    apb_read(REG_BUILD);
    check(last_rdata == BUILD_EXPECTED, "BUILD value");
  endtask

  task automatic test_first_cycle_after_reset();
    phase      = "first cycle after reset";

    // write whose access phase is the first cycle out of reset
    hold_reset = 1'b1;
    tick(1'b0, 1'b0, 1'b0, '0, '0, '0, NO_SIDE);
    tick(1'b1, 1'b0, 1'b1, REG_DESC_K, 32'd6144, 4'hF, NO_SIDE);
    model_reset();
    hold_reset = 1'b0;
    tick(1'b1, 1'b1, 1'b1, REG_DESC_K, 32'd6144, 4'hF, NO_SIDE);
    check(!last_slverr, "write in the first cycle after reset");
    apb_read(REG_DESC_K);
    check(last_rdata == 32'd6144, "write in the first cycle after reset took effect");

    // read of the cycle counter in the first cycle
    hold_reset = 1'b1;
    tick(1'b1, 1'b0, 1'b0, REG_CYCLE_COUNT, '0, '0, NO_SIDE);
    model_reset();
    hold_reset = 1'b0;
    tick(1'b1, 1'b1, 1'b0, REG_CYCLE_COUNT, '0, '0, NO_SIDE);
    check(last_rdata == 0, $sformatf("CYCLE_COUNT %0d in the first cycle", last_rdata));
    apb_read(REG_CYCLE_COUNT);
    check(last_rdata == 2, $sformatf("CYCLE_COUNT %0d two cycles later", last_rdata));

    // post in the first cycle
    write_desc(good_desc(40));
    hold_reset = 1'b1;
    tick(1'b1, 1'b0, 1'b1, REG_POST, 32'h1, 4'h1, NO_SIDE);
    model_reset();
    hold_reset = 1'b0;
    tick(1'b1, 1'b1, 1'b1, REG_POST, 32'h1, 4'h1, NO_SIDE);
    check(last_slverr, "post of the reset shadow descriptor is refused");
    apb_read(REG_ERROR);
    check(last_rdata == (1 << ERR_INVALID), "INVALID after posting the reset descriptor");
    clear_flags();

    // an access held through reset is not served
    hold_reset = 1'b1;
    repeat (3) tick(1'b1, 1'b1, 1'b1, REG_DESC_F1, 32'd77, 4'hF, NO_SIDE);
    model_reset();
    hold_reset = 1'b0;
    apb_read(REG_DESC_F1);
    check(last_rdata == 0, "write during reset left no trace");
  endtask

  // read-write registers with random data and strobes
  task automatic test_rw_walk();
    phase = "read-write walk";
    void'($urandom(SEED_RW_WALK));
    repeat (RW_WRITES) begin
      logic [APB_AW-1:0] addr;
      addr = RW_REGS[$urandom_range(0, 5)];
      apb(1'b1, addr, $urandom(), 4'($urandom_range(0, 15)));
      check(!last_slverr, $sformatf("write to 0x%03h flagged an error", addr));
      apb_read(addr);
    end
    foreach (RW_REGS[index]) begin
      apb(1'b1, RW_REGS[index], 32'hFFFF_FFFF);
      apb_read(RW_REGS[index]);
      apb(1'b1, RW_REGS[index], 32'h0);
      apb_read(RW_REGS[index]);
    end

    // write-only registers read as zero, without an error
    apb_read(REG_POST);
    check(!last_slverr && last_rdata == 0, "POST reads zero");
    apb_read(REG_ABORT);
    check(!last_slverr && last_rdata == 0, "ABORT reads zero");
  endtask

  // read-only, unmapped and misaligned accesses
  task automatic test_address_errors();
    phase = "address errors";
    void'($urandom(SEED_UNMAPPED));
    clear_flags();

    foreach (RO_REGS[index]) begin
      logic [31:0] value_before;
      apb_read(RO_REGS[index]);
      value_before = last_rdata;
      apb(1'b1, RO_REGS[index], 32'hFFFF_FFFF);
      check(last_slverr, $sformatf("write to read-only 0x%03h accepted", RO_REGS[index]));
      if (RO_REGS[index] != REG_CYCLE_COUNT) begin
        apb_read(RO_REGS[index]);
        check(last_rdata == value_before, $sformatf("read-only 0x%03h changed", RO_REGS[index]));
      end
      apb_read(REG_ERROR);
      check(last_rdata[ERR_ADDRESS], "ERROR.ADDRESS after a read-only write");
      clear_flags();
    end

    repeat (UNMAPPED_PROBES) begin
      logic [APB_AW-1:0] addr;
      bit                write;
      addr  = APB_AW'($urandom());
      write = $urandom_range(0, 1);
      if ($urandom_range(0, 3) == 0) begin
        addr = ALL_REGS[$urandom_range(0, 19)] | APB_AW'($urandom_range(1, 3));
      end
      if (is_mapped(addr)) continue;
      apb(write, addr, $urandom(), 4'($urandom_range(0, 15)));
      if (addr[1:0] != 2'b00 || write) begin
        check(last_slverr, $sformatf("%s of 0x%03h not flagged", write ? "write" : "read", addr));
      end else begin
        check(!last_slverr, $sformatf("read of unmapped 0x%03h flagged", addr));
      end
    end

    // a misaligned write leaves the register alone
    apb(1'b1, REG_DESC_K, 32'd1000);
    apb(1'b1, REG_DESC_K + 12'd1, 32'h0000_0000);
    apb(1'b1, REG_DESC_K + 12'd2, 32'h0000_0000);
    apb(1'b1, REG_POST + 12'd1, 32'hFFFF_FFFF);
    apb_read(REG_DESC_K);
    check(last_rdata == 32'd1000, "misaligned write changed DESC_K");
    apb_read(REG_QUEUE);
    check(last_rdata == 0, "misaligned POST queued a job");
    clear_flags();
  endtask

  // every validation rule, one at a time
  typedef struct {
    string name;
    desc_m desc;
  } corner_t;

  task automatic test_validation();
    corner_t     corners     [$];
    desc_m       d;
    int unsigned k_over_lmax;

    phase = "validation";
    clear_flags();

    corners.push_back('{"K = 40 on one SISO", good_desc(40)});
    corners.push_back('{"K = K_MAX", good_desc(K_MAX)});
    corners.push_back('{"K = 32", good_desc(32)});
    corners.push_back('{"K = 39", good_desc(39)});
    corners.push_back('{"K = 0", good_desc(0)});
    corners.push_back('{"K = 44, not a multiple of 8", good_desc(44)});
    corners.push_back('{"K = 46", good_desc(46)});
    corners.push_back('{"K = K_MAX + 8", good_desc(K_MAX + 8)});
    corners.push_back('{"K = 8184", good_desc(8184)});
    corners.push_back('{"K = 8191", good_desc(8191)});

    // a K with too few trailing zeros for a short enough segment
    k_over_lmax = 0;
    for (int unsigned k = K_MAX; k >= 40; k -= 8) begin
      if (!geometry(k).valid) begin
        k_over_lmax = k;
        break;
      end
    end
    if (k_over_lmax != 0) begin
      corners.push_back('{"segment longer than L_MAX", good_desc(k_over_lmax)});
    end
    corners.push_back('{"L = 126 on four SISOs", good_desc(504)});
    corners.push_back('{"L = 34 on sixteen SISOs", good_desc(544)});
    corners.push_back('{"L = 382 on sixteen SISOs", good_desc(6112)});

    d    = good_desc(40);
    d.f1 = 2;
    corners.push_back('{"f1 even", d});
    d    = good_desc(40);
    d.f2 = 3;
    corners.push_back('{"f2 odd", d});
    d    = good_desc(40);
    d.f1 = 41;
    corners.push_back('{"f1 above K", d});
    d    = good_desc(40);
    d.f1 = 39;
    corners.push_back('{"f1 = K - 1", d});
    d    = good_desc(48);
    d.f2 = 48;
    corners.push_back('{"f2 = K", d});
    d    = good_desc(48);
    d.f2 = 46;
    corners.push_back('{"f2 = K - 2", d});
    d    = good_desc(48);
    d.f2 = 0;
    corners.push_back('{"f2 = 0", d});
    d      = good_desc(40);
    d.iter = 0;
    corners.push_back('{"ITER = 0", d});
    d.iter = 1;
    corners.push_back('{"ITER = 1", d});
    d.iter = 8;
    corners.push_back('{"ITER = 8", d});
    d.iter = 9;
    corners.push_back('{"ITER = 9", d});
    d.iter = 15;
    corners.push_back('{"ITER = 15", d});
    d       = good_desc(40);
    d.scale = 0;
    corners.push_back('{"SCALE = 0", d});
    d.scale = 1;
    corners.push_back('{"SCALE = 1", d});
    d.scale = 16;
    corners.push_back('{"SCALE = 16", d});
    d.scale = 17;
    corners.push_back('{"SCALE = 17", d});
    d.scale = 31;
    corners.push_back('{"SCALE = 31", d});
    d      = good_desc(40);
    d.esen = 1'b1;
    d.poly = 32'h864CFA;
    corners.push_back('{"ESEN with an even polynomial", d});
    d.esen = 1'b0;
    corners.push_back('{"even polynomial without ESEN", d});
    d.esen = 1'b1;
    d.poly = 32'h1;
    corners.push_back('{"polynomial 1", d});
    d       = good_desc(2048);
    d.f1    = 2047;
    d.f2    = 2046;
    d.iter  = 15;
    d.scale = 0;
    corners.push_back('{"two control faults", d});

    foreach (corners[index]) begin
      desc_m       posted;
      bit          valid;
      int unsigned tag_before;
      posted      = corners[index].desc;
      posted.esen = posted.esen && EARLY_STOP_EN;
      valid       = desc_valid(posted);
      phase       = {"validation: ", corners[index].name};
      write_desc(corners[index].desc);
      apb_read(REG_NEXT_TAG);
      tag_before = last_rdata;
      post();
      check(last_slverr == !valid, $sformatf("post %s", valid ? "refused" : "accepted"));
      apb_read(REG_ERROR);
      check(last_rdata == (valid ? 0 : (1 << ERR_INVALID)), "ERROR after the post");
      apb_read(REG_NEXT_TAG);
      check(last_rdata == (valid ? (tag_before + 1) % 256 : tag_before), "NEXT_TAG after the post");
      apb_read(REG_QUEUE);
      check(last_rdata == (valid ? 1 : 0), "QUEUE after the post");
      pop_all();
      clear_flags();
    end
    phase = "validation";
  endtask

  // random descriptors, with the queue drained at random
  task automatic test_random_posts();
    int accepted;
    int refused;
    phase = "random posts";
    void'($urandom(SEED_RANDOM_POST));
    accepted = 0;
    refused  = 0;
    clear_flags();
    repeat (RANDOM_POSTS) begin
      desc_m d;
      side_t side;
      case ($urandom_range(
          0, 3
      ))
        0:       d.k = $urandom_range(0, 8191);
        1:       d.k = $urandom_range(5, K_MAX / 8) * 8;
        2:       d.k = $urandom_range(5, SHORT_K_MAX / 8) * 8;
        default: d.k = $urandom_range(1, K_MAX / 64) * 64;
      endcase
      d.f1 = ($urandom_range(0, 15) == 0) ?
          $urandom_range(0, 8191) : ($urandom_range(0, d.k - 2) | 1);
      d.f2 = ($urandom_range(0, 15) == 0) ?
          $urandom_range(0, 8191) : ($urandom_range(0, d.k - 1) & ~1);
      d.iter = ($urandom_range(0, 15) == 0) ? $urandom_range(0, 15) : $urandom_range(1, 8);
      d.scale = ($urandom_range(0, 15) == 0) ? $urandom_range(0, 31) : $urandom_range(1, 16);
      d.esen = $urandom_range(0, 1);
      d.poly = $urandom_range(0, 32'hFF_FFFF) | (($urandom_range(0, 15) == 0) ? 0 : 1);

      // rewrite only some registers, so old shadow values are posted too
      if ($urandom_range(0, 1)) apb(1'b1, REG_DESC_K, d.k);
      if ($urandom_range(0, 1)) apb(1'b1, REG_DESC_F1, d.f1);
      if ($urandom_range(0, 1)) apb(1'b1, REG_DESC_F2, d.f2);
      if ($urandom_range(0, 1)) apb(1'b1, REG_DESC_CTRL, ctrl_word(d));
      if ($urandom_range(0, 1)) apb(1'b1, REG_DESC_POLY, d.poly);

      side     = NO_SIDE;
      side.pop = (m_queue.size() != 0) && ($urandom_range(0, 2) != 0);
      if (desc_valid(m_desc) && m_queue.size() < QUEUE_DEPTH) accepted++;
      else refused++;
      post(side);
      if ($urandom_range(0, 3) == 0) apb_read(REG_QUEUE);
      if ($urandom_range(0, 3) == 0) apb_read(REG_NEXT_TAG);
      if ($urandom_range(0, 3) == 0) begin
        side     = NO_SIDE;
        side.pop = (m_queue.size() != 0);
        idle(1, side);
      end
    end
    $display("random posts: %0d accepted, %0d refused", accepted, refused);
    check(accepted > RANDOM_POSTS / 4 && refused > RANDOM_POSTS / 10,
          "random posts cover both outcomes");
    pop_all();
    clear_flags();
  endtask

  // every accepted K: derived fields against the division model
  task automatic test_all_k();
    phase = "all K";
    write_desc(good_desc(40));
    for (int unsigned k = 40; k <= K_MAX; k += 8) begin
      desc_m d;
      d = good_desc(k);
      apb(1'b1, REG_DESC_K, k);
      post();
      check(last_slverr == !desc_valid(d), $sformatf("post of K = %0d", k));
      pop_all();
    end
    clear_flags();
  endtask

  // full queue, including a pop in the access cycle
  task automatic test_queue_full();
    side_t side;
    desc_m bad;
    phase = "queue full";
    clear_flags();
    write_desc(good_desc(MID_K));
    repeat (QUEUE_DEPTH) post();
    apb_read(REG_QUEUE);
    check(last_rdata == QUEUE_DEPTH, "four entries queued");

    post();
    check(last_slverr, "fifth post refused");
    apb_read(REG_ERROR);
    check(last_rdata == (1 << ERR_FULL), "ERROR.FULL only");
    clear_flags();

    side     = NO_SIDE;
    side.pop = 1'b1;
    post(side);
    check(last_slverr, "post refused although an entry leaves in the same cycle");
    apb_read(REG_QUEUE);
    check(last_rdata == QUEUE_DEPTH - 1, "level after the pop");
    post();
    check(!last_slverr, "post accepted after the pop");
    clear_flags();

    // invalid and full together report INVALID alone
    bad      = good_desc(MID_K);
    bad.iter = 0;
    write_desc(bad);
    post();
    check(last_slverr, "invalid post into a full queue refused");
    apb_read(REG_ERROR);
    check(last_rdata == (1 << ERR_INVALID), "ERROR.INVALID alone when both apply");
    clear_flags();

    // a read of QUEUE in the cycle of a pop sees the level before it
    apb_read(REG_QUEUE, side);
    check(last_rdata == QUEUE_DEPTH, "QUEUE read in the pop cycle");
    apb_read(REG_QUEUE);
    check(last_rdata == QUEUE_DEPTH - 1, "QUEUE read after the pop");
    pop_all();

    // POST without GO or without byte 0 does nothing
    write_desc(good_desc(MID_K));
    apb(1'b1, REG_POST, 32'hFFFF_FFFE);
    apb(1'b1, REG_POST, 32'hFFFF_FFFF, 4'hE);
    apb_read(REG_QUEUE);
    check(last_rdata == 0, "POST without GO or strobe ignored");
    apb_read(REG_ERROR);
    check(last_rdata == 0, "POST without GO raised no error");
  endtask

  // the queued copy ignores later shadow writes
  task automatic test_shadow_isolation();
    phase = "shadow isolation";
    write_desc(good_desc(K_MAX));
    post();
    write_desc(good_desc(40));
    apb(1'b1, REG_DESC_CTRL, 32'h0001_0F03);
    pop_all();
    clear_flags();
  endtask

  // tags wrap modulo 256
  task automatic test_tag_wrap();
    phase = "tag wrap";
    void'($urandom(SEED_TAG_WRAP));
    write_desc(good_desc(MID_K));
    repeat (WRAP_POSTS) begin
      side_t side;
      side     = NO_SIDE;
      side.pop = (m_queue.size() != 0) && ($urandom_range(0, 1) == 1);
      post(side);
      if (m_queue.size() == QUEUE_DEPTH) pop_all();
    end
    pop_all();
    apb_read(REG_NEXT_TAG);
    check(last_rdata == m_next_tag, "NEXT_TAG after wrapping");
    clear_flags();
  endtask

  // abort against a driven decode tag
  task automatic test_abort();
    int hits;
    int misses;
    phase = "abort";
    void'($urandom(SEED_ABORT));
    clear_flags();
    hits   = 0;
    misses = 0;
    repeat (ABORT_TRIALS) begin
      logic [ 7:0] tag;
      logic [ 3:0] strobe;
      logic [31:0] word;
      drv_dec_active = $urandom_range(0, 3) != 0;
      drv_dec_tag    = 8'($urandom());
      tag            = ($urandom_range(0, 1) == 1) ? drv_dec_tag : 8'($urandom());
      strobe         = ($urandom_range(0, 5) == 0) ? 4'($urandom_range(0, 15)) : 4'hF;
      word           = {23'($urandom()), ($urandom_range(0, 5) != 0), tag};
      apb(1'b1, REG_ABORT, word, strobe);
      if (last_abort) hits++;
      if (last_missed) misses++;
      check(!last_slverr, "abort never ends with PSLVERR");
      if ($urandom_range(0, 3) == 0) begin
        apb_read(REG_ERROR);
        clear_flags();
      end
    end
    $display("aborts: %0d accepted, %0d missed", hits, misses);
    check(hits > ABORT_TRIALS / 8 && misses > ABORT_TRIALS / 8, "aborts cover hit and miss");

    // the cycle the last half-iteration ends: no longer active, so missed
    drv_dec_active = 1'b0;
    drv_dec_tag    = 8'd5;
    apb(1'b1, REG_ABORT, 32'h105);
    check(last_missed && !last_abort, "abort as the job ends is missed");
    drv_dec_active = 1'b1;
    apb(1'b1, REG_ABORT, 32'h105);
    check(last_abort && !last_missed, "abort of the decoding tag accepted");
    drv_dec_active = 1'b0;
    clear_flags();
  endtask

  // events, W1C, interrupt and counters
  task automatic test_events();
    phase = "events";
    void'($urandom(SEED_EVENTS));
    clear_flags();
    repeat (EVENT_ROUNDS) begin
      side_t              side;
      logic  [APB_AW-1:0] addr;
      side              = NO_SIDE;
      side.framing      = $urandom_range(0, 5) == 0;
      side.discard      = $urandom_range(0, 5) == 0;
      side.status_valid = $urandom_range(0, 3) == 0;
      side.status       = $urandom() & 32'h7FFF_FFFF;
      drv_switch_idle   = ($urandom_range(0, 7) == 0) ? $urandom() : drv_switch_idle;
      drv_starved_idle  = ($urandom_range(0, 7) == 0) ? $urandom() : drv_starved_idle;
      drv_decode_cycles = ($urandom_range(0, 7) == 0) ? $urandom() : drv_decode_cycles;
      case ($urandom_range(
          0, 9
      ))
        0:       addr = REG_ERROR;
        1:       addr = REG_IRQ_STATUS;
        2:       addr = REG_IRQ_ENABLE;
        3:       addr = REG_LAST_STATUS;
        4:       addr = REG_BLOCK_COUNT;
        5:       addr = REG_CYCLE_COUNT;
        6:       addr = REG_SWITCH_IDLE;
        7:       addr = REG_STARVED_IDLE;
        8:       addr = REG_DECODE_CYCLES;
        default: addr = 12'h058;
      endcase
      if ($urandom_range(0, 2) == 0) begin
        idle(1, side);
      end else if (addr == REG_ERROR || addr == REG_IRQ_STATUS || addr == REG_IRQ_ENABLE) begin
        if ($urandom_range(0, 1)) apb(1'b1, addr, $urandom(), 4'($urandom_range(0, 15)), side);
        else apb_read(addr, side);
      end else begin
        apb_read(addr, side);
      end
    end

    // directed same-cycle cases
    clear_flags();
    begin
      side_t side;
      side         = NO_SIDE;
      side.framing = 1'b1;
      apb(1'b1, REG_ERROR, 32'h3F, 4'hF, side);
      apb_read(REG_ERROR);
      check(last_rdata == (1 << ERR_FRAMING), "FRAMING raised in its W1C cycle stays set");
      apb_read(REG_IRQ_STATUS);
      check(last_rdata == (1 << IRQ_ERROR), "IRQ_STATUS.ERROR from FRAMING");
      apb(1'b1, REG_IRQ_STATUS, 32'h2, 4'hF, side);
      apb_read(REG_IRQ_STATUS);
      check(last_rdata == (1 << IRQ_ERROR), "IRQ_STATUS.ERROR raised in its W1C cycle stays set");
      apb(1'b1, REG_ERROR, 32'h3F, 4'hE);
      apb_read(REG_ERROR);
      check(last_rdata == (1 << ERR_FRAMING), "W1C without byte 0 clears nothing");
      clear_flags();

      side              = NO_SIDE;
      side.status_valid = 1'b1;
      side.status       = 32'h1234_5678;
      apb_read(REG_BLOCK_COUNT, side);
      check(last_rdata == m_block_count - 1, "BLOCK_COUNT read in its update cycle");
      side.status = 32'h0765_4321;
      apb_read(REG_LAST_STATUS, side);
      check(last_rdata == 32'h1234_5678, "LAST_STATUS read in its update cycle");
      apb_read(REG_LAST_STATUS);
      check(last_rdata == 32'h0765_4321, "LAST_STATUS after the update");
      apb(1'b1, REG_IRQ_STATUS, 32'h1, 4'hF, side);
      apb_read(REG_IRQ_STATUS);
      check(last_rdata[IRQ_DONE], "IRQ_STATUS.DONE raised in its W1C cycle stays set");

      // interrupt output against the enables
      clear_flags();
      apb(1'b1, REG_IRQ_ENABLE, 32'h1);
      idle(1, side);
      check(irq, "o_irq for DONE");
      apb(1'b1, REG_IRQ_STATUS, 32'h1);
      check(!irq, "o_irq after clearing DONE");
      apb(1'b1, REG_IRQ_ENABLE, 32'h2);
      apb(1'b1, REG_ABORT, 32'h1FF);
      idle(1);
      check(irq, "o_irq for ERROR after a missed abort");
      apb(1'b1, REG_IRQ_ENABLE, 32'h0);
      check(!irq, "o_irq masked");
      clear_flags();
    end
  endtask

  // reset in mid-traffic
  task automatic test_reset_under_traffic();
    phase = "reset under traffic";
    void'($urandom(SEED_RESET));
    repeat (RESET_ROUNDS) begin
      side_t side;
      write_desc(good_desc(8 * $urandom_range(5, K_MAX / 8)));
      apb(1'b1, REG_DESC_K, MID_K);
      repeat ($urandom_range(1, 5)) post();
      side              = NO_SIDE;
      side.framing      = 1'b1;
      side.status_valid = 1'b1;
      side.status       = $urandom() & 32'h7FFF_FFFF;
      apb(1'b1, REG_IRQ_ENABLE, 32'h3, 4'hF, side);
      check(irq || !rst_n, "interrupt pending before reset");

      // reset lands in the middle of a transfer
      tick(1'b1, 1'b0, 1'b1, REG_DESC_F1, 32'd99, 4'hF, NO_SIDE);
      do_reset($urandom_range(1, 4));
      check(!load_valid, "queue empty after reset");
      foreach (ALL_REGS[index]) apb_read(ALL_REGS[index]);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // A hang ends the run as a failure.
  initial begin
    repeat (RUN_CYCLES_MAX) @(posedge clk);
    $display("[%0t] FAIL watchdog: no end after %0d cycles", $time, RUN_CYCLES_MAX);
    tb_report(passed, failed + 1);
    $finish;
  end

  initial begin
    passed            = 0;
    failed            = 0;
    phase             = "start";
    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    pstrb             = '0;
    pprot             = '0;
    dec_active        = 1'b0;
    dec_tag           = '0;
    err_framing       = 1'b0;
    err_discard       = 1'b0;
    status_valid      = 1'b0;
    status            = '0;
    load_ready        = 1'b0;
    switch_idle       = 32'd17;
    starved_idle      = 32'd4242;
    decode_cycles     = 32'd2716;
    rst_n             = 1'b0;
    hold_reset        = 1'b1;
    drv_dec_active    = 1'b0;
    drv_dec_tag       = '0;
    drv_switch_idle   = 32'd17;
    drv_starved_idle  = 32'd4242;
    drv_decode_cycles = 32'd2716;
    model_reset();
    repeat (3) tick(1'b0, 1'b0, 1'b0, '0, '0, '0, NO_SIDE);
    hold_reset = 1'b0;

    test_header();
    test_reset_values();
    test_first_cycle_after_reset();
    test_rw_walk();
    test_address_errors();
    test_validation();
    test_queue_full();
    test_shadow_isolation();
    test_all_k();
    test_random_posts();
    test_tag_wrap();
    test_abort();
    test_events();
    test_reset_under_traffic();

    $display("%0d cycles", cycles_done);

    tb_report(passed, failed);
    $finish;
  end

endmodule
