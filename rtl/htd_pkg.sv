// -----------------------------------------------------------------------------
// htd_pkg.sv : shared constants, types and register map
// -----------------------------------------------------------------------------

`ifndef HTD_P_MAX
`define HTD_P_MAX 16
`endif

`ifndef HTD_L_MAX
`define HTD_L_MAX 384
`endif

package htd_pkg;

  // ===========================================================================
  // Array size
  // ===========================================================================

  localparam int P_MAX = `HTD_P_MAX;
  localparam int L_MAX = `HTD_L_MAX;
  localparam int K_MAX = P_MAX * L_MAX;
  localparam int K_MIN = 40;
  localparam int L_MIN = 32;
  localparam int P_LOG2_W = 3;
  localparam int BANK_W = (P_MAX > 1) ? $clog2(P_MAX) : 1;

  // windows and periods
  localparam int WIN = 32;
  localparam int WIN_PAIRS = WIN / 2;
  localparam int NWIN_MAX = (L_MAX + WIN - 1) / WIN;
  localparam int PERIOD_W = 4;
  localparam int CYCLE_W = 4;
  localparam int PAIRS_W = 5;
  localparam int NWIN_W = 4;
  localparam int PROLOGUE = 4;

  // ===========================================================================
  // Numeric formats
  // ===========================================================================

  localparam int LLR_W = 6;
  localparam int V_W = 7;
  localparam int SM_W = 10;
  localparam int NSTATE = 8;
  localparam int LAM_W = 12;
  localparam int SCALE_W = 5;
  localparam int SCALE_MAX = 16;
  localparam int SM_TBW = 8;
  localparam int SHIFT_W = 2;

  localparam int K_W = 13;
  localparam int L_W = 9;
  localparam int TAG_W = 8;
  localparam int ITER_W = 4;
  localparam int ITER_MAX = 8;
  localparam int HALF_W = 5;
  localparam int CRC_W = 24;

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [V_W-1:0] v_t;
  typedef logic [SM_W-1:0] sm_t;
  typedef logic [NSTATE-1:0][SM_W-1:0] sm_vec_t;
  typedef logic signed [LAM_W-1:0] lam_t;

  // stored state-metric word, compressed or raw
  localparam int SMW_RAW_W = NSTATE * SM_W;
  localparam int SMW_CMP_W = SHIFT_W + (NSTATE - 1) * SM_TBW;

  function automatic int smw_width(input bit compress_en);
    return compress_en ? SMW_CMP_W : SMW_RAW_W;
  endfunction

  // segment-0 start vector offset for states 1 to 7
  localparam logic [SM_W-1:0] START_OFFSET = SM_W'(-128);

  // ===========================================================================
  // Input and output streams
  // ===========================================================================

  localparam int LANES = 16;
  localparam int BEAT_W = LANES * LLR_W;
  localparam int ROW_W = BEAT_W;
  localparam int WORD_W = 32;

  // ===========================================================================
  // Memories
  // ===========================================================================

  localparam int LLR_ROWS = 256;
  localparam int LLR_ROW_AW = 8;

  localparam int APRI_DEPTH = L_MAX / 2;
  localparam int APRI_AW = $clog2(APRI_DEPTH);

  localparam int HD_LINE_ROWS = 16;
  localparam int HD_LINES = 3 * ((L_MAX + WIN - 1) / WIN);
  localparam int HD_LINE_W = (HD_LINES > 1) ? $clog2(HD_LINES) : 1;

  localparam int LOADED_DEPTH = 3;
  localparam int DRAIN_DEPTH = 4;
  localparam int QUEUE_DEPTH = 4;

  // cycles from a forward-phase schedule slot at a SISO input to its output
  localparam int SISO_FWD_LAT = 14;

  // ===========================================================================
  // Descriptors, contexts and status
  // ===========================================================================

  typedef struct packed {
    logic [K_W-1:0]     k;
    logic [K_W-1:0]     f1;
    logic [K_W-1:0]     f2;
    logic [ITER_W-1:0]  iter_limit;
    logic [SCALE_W-1:0] scale;
    logic               es_en;
    logic [CRC_W-1:0]   crc_poly;
  } htd_desc_t;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    htd_desc_t           desc;
    logic [P_LOG2_W-1:0] p_log2;
    logic [L_W-1:0]      l;
    logic [NWIN_W-1:0]   nwin;
    logic [PAIRS_W-1:0]  last_pairs;
  } htd_job_t;

  // job after loading, as handed to decode
  typedef struct packed {
    htd_job_t                         job;
    logic [LLR_ROW_AW-1:0]            llr_base;
    logic [LLR_ROW_AW:0]              llr_rows;
    logic                             framing_err;
    logic [1:0][NSTATE-1:0][SM_W-1:0] tail;
    logic [P_MAX-1:0][CRC_W-1:0]      crc_seed;
  } htd_ctx_t;

  typedef enum logic [1:0] {
    CAUSE_LIMIT = 2'd0,
    CAUSE_EARLY = 2'd1,
    CAUSE_ABORT = 2'd2
  } htd_cause_e;

  // job after decoding, as handed to the output packer
  typedef struct packed {
    htd_job_t             job;
    logic [HD_LINE_W-1:0] hd_base;
    logic [HALF_W-1:0]    halves;
    htd_cause_e           cause;
    logic                 framing_err;
  } htd_drain_t;

  typedef struct packed {
    logic              reserved;
    logic [K_W-1:0]    k;
    logic              framing_err;
    logic              crc_pass;
    logic              crc_checked;
    htd_cause_e        cause;
    logic [HALF_W-1:0] halves;
    logic [TAG_W-1:0]  tag;
  } htd_status_t;

  // ===========================================================================
  // Decode schedule and SISO data
  // ===========================================================================

  typedef enum logic {
    PASS_NAT = 1'b0,
    PASS_INT = 1'b1
  } htd_pass_e;

  typedef struct packed {
    logic                active;
    logic                prologue;
    logic [PERIOD_W-1:0] period;
    logic [CYCLE_W-1:0]  cycle;
    logic                bwd_valid;
    logic                fwd_valid;
    htd_pass_e           pass;
    logic [HALF_W-1:0]   half;
    logic [NWIN_W-1:0]   nwin;
    logic [PAIRS_W-1:0]  last_pairs;
    logic [P_LOG2_W-1:0] p_log2;
    logic [SCALE_W-1:0]  scale;
  } htd_sched_t;

  typedef struct packed {
    logic [1:0][LLR_W-1:0] sys;
    logic [1:0][LLR_W-1:0] par;
    logic [1:0][V_W-1:0]   apri;
  } htd_siso_in_t;

  typedef struct packed {
    logic                valid;
    logic [1:0][V_W-1:0] ext;
    logic [1:0]          hd;
  } htd_siso_out_t;

  // ===========================================================================
  // APB register map (byte addresses)
  // ===========================================================================

  localparam int APB_AW = 12;
  localparam int APB_DW = 32;

  localparam logic [APB_AW-1:0] REG_ID = 12'h000;
  localparam logic [APB_AW-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_AW-1:0] REG_DESC_K = 12'h010;
  localparam logic [APB_AW-1:0] REG_DESC_F1 = 12'h014;
  localparam logic [APB_AW-1:0] REG_DESC_F2 = 12'h018;
  localparam logic [APB_AW-1:0] REG_DESC_CTRL = 12'h01C;
  localparam logic [APB_AW-1:0] REG_DESC_POLY = 12'h020;
  localparam logic [APB_AW-1:0] REG_POST = 12'h024;
  localparam logic [APB_AW-1:0] REG_NEXT_TAG = 12'h028;
  localparam logic [APB_AW-1:0] REG_ABORT = 12'h02C;
  localparam logic [APB_AW-1:0] REG_QUEUE = 12'h030;
  localparam logic [APB_AW-1:0] REG_ERROR = 12'h034;
  localparam logic [APB_AW-1:0] REG_IRQ_ENABLE = 12'h038;
  localparam logic [APB_AW-1:0] REG_IRQ_STATUS = 12'h03C;
  localparam logic [APB_AW-1:0] REG_LAST_STATUS = 12'h040;
  localparam logic [APB_AW-1:0] REG_BLOCK_COUNT = 12'h044;
  localparam logic [APB_AW-1:0] REG_CYCLE_COUNT = 12'h048;
  localparam logic [APB_AW-1:0] REG_SWITCH_IDLE = 12'h04C;
  localparam logic [APB_AW-1:0] REG_STARVED_IDLE = 12'h050;
  localparam logic [APB_AW-1:0] REG_DECODE_CYCLES = 12'h054;

  localparam logic [31:0] ID_VALUE = 32'h4854_0100;

endpackage
