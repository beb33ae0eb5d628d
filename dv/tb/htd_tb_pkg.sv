// -----------------------------------------------------------------------------
// htd_tb_pkg.sv : testbench classes for the top-level tests
// -----------------------------------------------------------------------------

`ifndef HTD_P_MAX
`define HTD_P_MAX 16
`endif

`ifndef HTD_L_MAX
`define HTD_L_MAX 384
`endif

package htd_tb_pkg;

  // ---------------------------------------------------------------------------
  // Reference model and channel
  // ---------------------------------------------------------------------------

  import "DPI-C" function int htd_chan_block(
    int  k,
    int  f1,
    int  f2,
    int  poly,
    int  seed,
    real ebn0_db,
    int  mode
  );
  import "DPI-C" function int htd_blk_beats(int id);
  import "DPI-C" function void htd_blk_get_beat(
           int        id,
           int        idx,
    output bit [95:0] data
  );
  import "DPI-C" function void htd_blk_set_beat(
          int        id,
          int        idx,
    input bit [95:0] data
  );
  import "DPI-C" function int htd_blk_info_bit(
    int id,
    int pos
  );
  import "DPI-C" function void htd_model_run(
    int id,
    int iter_limit,
    int scale,
    int es_en,
    int poly,
    int abort_after_half,
    int compress_en,
    int early_stop_en,
    int p_max = `HTD_P_MAX,
    int l_max = `HTD_L_MAX
  );
  import "DPI-C" function int htd_model_halves(int id);
  import "DPI-C" function int htd_model_cause(int id);
  import "DPI-C" function int htd_model_crc_checked(int id);
  import "DPI-C" function int htd_model_crc_pass(int id);
  import "DPI-C" function int htd_model_word(
    int id,
    int w
  );
  import "DPI-C" function int htd_qpp_random(
           int k,
           int seed,
    output int f1,
    output int f2
  );
  import "DPI-C" function int htd_qpp_is_perm(
    int k,
    int f1,
    int f2
  );
  import "DPI-C" function void htd_blk_free(int id);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_BUILD = 12'h004;
  localparam bit [11:0] REG_DESC_K = 12'h010;
  localparam bit [11:0] REG_DESC_F1 = 12'h014;
  localparam bit [11:0] REG_DESC_F2 = 12'h018;
  localparam bit [11:0] REG_DESC_CTRL = 12'h01C;
  localparam bit [11:0] REG_DESC_POLY = 12'h020;
  localparam bit [11:0] REG_POST = 12'h024;
  localparam bit [11:0] REG_NEXT_TAG = 12'h028;
  localparam bit [11:0] REG_ABORT = 12'h02C;
  localparam bit [11:0] REG_QUEUE = 12'h030;
  localparam bit [11:0] REG_ERROR = 12'h034;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h038;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h03C;
  localparam bit [11:0] REG_LAST_STATUS = 12'h040;
  localparam bit [11:0] REG_BLOCK_COUNT = 12'h044;
  localparam bit [11:0] REG_CYCLE_COUNT = 12'h048;
  localparam bit [11:0] REG_SWITCH_IDLE = 12'h04C;
  localparam bit [11:0] REG_STARVED_IDLE = 12'h050;
  localparam bit [11:0] REG_DECODE_CYCLES = 12'h054;

  localparam bit [31:0] ID_VALUE = 32'h4854_0100;

  localparam int ERR_INVALID = 0;
  localparam int ERR_FULL = 1;
  localparam int ERR_MISSED = 2;
  localparam int ERR_FRAMING = 3;
  localparam int ERR_DISCARD = 4;
  localparam int ERR_ADDRESS = 5;
  localparam int ERR_BITS = 6;

  localparam int IRQ_DONE = 0;
  localparam int IRQ_ERROR = 1;

  localparam int QUEUE_DEPTH = 4;
  localparam int ITER_MAX = 8;
  localparam int SCALE_MAX = 16;

  localparam bit [23:0] POLY_CRC24A = 24'h864CFB;
  localparam bit [23:0] POLY_CRC24B = 24'h800063;

  // end causes
  localparam bit [1:0] CAUSE_LIMIT = 2'd0;
  localparam bit [1:0] CAUSE_EARLY = 2'd1;
  localparam bit [1:0] CAUSE_ABORT = 2'd2;

  // channel modes of the model
  localparam int CHAN_AWGN = 0;
  localparam int CHAN_ZERO = 1;
  localparam int CHAN_NOISELESS = 2;
  localparam int CHAN_RANDOM = 3;

  typedef enum int {
    FAULT_NONE,
    FAULT_EARLY_TLAST,
    FAULT_NO_TLAST,
    FAULT_LONG,
    FAULT_JUNK_BEFORE,
    FAULT_EARLY_TUSER
  } fault_e;

  typedef enum int {
    QPP_RANDOM,
    QPP_FIXED,
    QPP_NON_PERM
  } qpp_kind_e;

  // ---------------------------------------------------------------------------
  // Build under test
  // ---------------------------------------------------------------------------

  // set by the top module from its parameters before any test runs
  bit build_compress = 1'b1;
  bit build_early_stop = 1'b1;

  // array size from the same defines as the RTL package
  int build_p_max = `HTD_P_MAX;
  int build_l_max = `HTD_L_MAX;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  int unsigned n_passed = 0;
  int unsigned n_failed = 0;
  string test_name = "";
  string seed_name = "";
  bit verbose = 1'b0;

  function automatic void note_pass();
    n_passed++;
  endfunction

  function automatic void note_fail(string what);
    n_failed++;
    $display("FAIL [%s seed=%s] %s", test_name, seed_name, what);
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) note_pass();
    else note_fail(what);
  endfunction

  function automatic void info(string what);
    $display("INFO [%s] %s", test_name, what);
  endfunction

  // concurrent assertions in the top module report here, so a run goes on
  // and ends with its summary line
  function automatic void assert_failed(string what);
    note_fail({"assertion ", what});
  endfunction

  `include "htd_tb_util.svh"
  `include "htd_job.svh"
  `include "htd_sys_driver.svh"
  `include "htd_apb_driver.svh"
  `include "htd_llr_driver.svh"
  `include "htd_llr_monitor.svh"
  `include "htd_hd_monitor.svh"
  `include "htd_scoreboard.svh"
  `include "htd_env.svh"
  `include "htd_test_base.svh"
  `include "htd_tests_basic.svh"
  `include "htd_tests_control.svh"
  `include "htd_tests_perf.svh"
  `include "htd_tests_random.svh"
  `include "htd_test_select.svh"

endpackage
