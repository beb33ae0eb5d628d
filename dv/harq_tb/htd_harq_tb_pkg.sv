// -----------------------------------------------------------------------------
// htd_harq_tb_pkg.sv : testbench classes of the HARQ top-level tests
// -----------------------------------------------------------------------------

`ifndef HTD_HARQ_K_MAX
`define HTD_HARQ_K_MAX 6144
`endif

`ifndef HTD_HARQ_STORE_CAP
`define HTD_HARQ_STORE_CAP 1830192
`endif

package htd_harq_tb_pkg;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  import "DPI-C" function void harq_model_init(
    int k_max,
    int store_cap,
    int compress_en,
    int mant_w
  );
  import "DPI-C" function void harq_model_reset();
  import "DPI-C" function int harq_model_check(
    int k,
    int f,
    int e,
    int ncb,
    int k0_col,
    int mode,
    int store,
    int out_shift,
    int base
  );
  import "DPI-C" function void harq_model_accept(
    int tag,
    int k,
    int f,
    int e,
    int ncb,
    int k0_col,
    int mode,
    int store,
    int out_shift,
    int base
  );
  import "DPI-C" function void harq_model_beat(
    input int lanes[],
    input int tuser,
    input int tlast
  );
  import "DPI-C" function int harq_model_discards();
  import "DPI-C" function int harq_model_ready(int tag);
  import "DPI-C" function int harq_model_end(
    input  int tag,
    input  int abort_case,
    output int beats     [],
    output int known     [],
    output int status    []
  );

  // ===========================================================================
  // Forward rate matcher
  // ===========================================================================

  import "DPI-C" function int harq_rm_dpi_run(
    input  int k,
    input  int f,
    input  int ncb,
    input  int rv,
    input  int e,
    input  int d0   [],
    input  int d1   [],
    input  int d2   [],
    output int e_out[]
  );
  import "DPI-C" function int harq_rm_dpi_positions(
    input  int k,
    input  int f,
    input  int ncb,
    input  int rv,
    input  int e,
    output int pos_out[]
  );
  import "DPI-C" function int harq_rm_dpi_k0_col(
    input int k,
    input int ncb,
    input int rv
  );

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_BUILD = 12'h004;
  localparam bit [11:0] REG_STORE_GROUPS = 12'h008;
  localparam bit [11:0] REG_DESC_K = 12'h010;
  localparam bit [11:0] REG_DESC_E = 12'h014;
  localparam bit [11:0] REG_DESC_NCB = 12'h018;
  localparam bit [11:0] REG_DESC_CTRL = 12'h01C;
  localparam bit [11:0] REG_DESC_BASE = 12'h020;
  localparam bit [11:0] REG_POST = 12'h024;
  localparam bit [11:0] REG_NEXT_TAG = 12'h028;
  localparam bit [11:0] REG_ABORT = 12'h02C;
  localparam bit [11:0] REG_QUEUE = 12'h030;
  localparam bit [11:0] REG_ERROR = 12'h034;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h038;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h03C;
  localparam bit [11:0] REG_STATUS = 12'h040;
  localparam bit [11:0] REG_STATUS_LEVEL = 12'h044;
  localparam bit [11:0] REG_JOB_COUNT = 12'h048;
  localparam bit [11:0] REG_CYCLE_COUNT = 12'h04C;

  localparam bit [31:0] ID_VALUE = 32'h4851_0100;

  localparam int ERR_INVALID = 0;
  localparam int ERR_FULL = 1;
  localparam int ERR_MISSED = 2;
  localparam int ERR_FRAMING = 3;
  localparam int ERR_DISCARD = 4;
  localparam int ERR_ADDRESS = 5;

  localparam int IRQ_ERROR = 1;

  localparam int QUEUE_DEPTH = 4;
  localparam int STAGES_BEFORE_INPUT = 2;
  localparam int STATUS_DEPTH = 8;

  // ===========================================================================
  // Build under test
  // ===========================================================================

  int build_k_max = `HTD_HARQ_K_MAX;
  int build_store_cap = `HTD_HARQ_STORE_CAP;
  int build_store_groups = `HTD_HARQ_STORE_CAP / 16;

  // set by the top module from its parameters before any test runs
  bit build_compress = 1'b1;
  int build_mant_w = 4;
  int build_wbuf_n = 2;

  // lanes of the longest block, and the largest E
  localparam int OUT_LANE_MAX = 16 * (3 * ((`HTD_HARQ_K_MAX + 15) / 16) + 1);
  localparam int SOFT_MAX = 1 << 17;

  // rate matcher arguments, sized for every K and E
  int rm_d0[6148];
  int rm_d1[6148];
  int rm_d2[6148];
  int rm_out[SOFT_MAX];

  // ===========================================================================
  // Results
  // ===========================================================================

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

  `include "htd_harq_tb_util.svh"
  `include "htd_harq_job.svh"
  `include "htd_harq_sys_driver.svh"
  `include "htd_harq_apb_driver.svh"
  `include "htd_harq_soft_driver.svh"
  `include "htd_harq_soft_monitor.svh"
  `include "htd_harq_llr_monitor.svh"
  `include "htd_harq_status_reader.svh"
  `include "htd_harq_scoreboard.svh"
  `include "htd_harq_env.svh"
  `include "htd_harq_test_base.svh"
  `include "htd_harq_tests_basic.svh"
  `include "htd_harq_tests_random.svh"
  `include "htd_harq_tests_control.svh"
  `include "htd_harq_tests_regs.svh"
  `include "htd_harq_tests_perf.svh"
  `include "htd_harq_tests_spec.svh"
  `include "htd_harq_tests_gaps.svh"
  `include "htd_harq_tests_forward.svh"
  `include "htd_harq_test_select.svh"

endpackage
