// Internal types and register map of the command processor.
package snr_cp_pkg;
  import snr_pkg::*;

  // SIZES
  localparam int unsigned LINE_OFFSET_W = $clog2(LINE_BYTES);
  localparam int unsigned OP_INDEX_W = 16;
  localparam logic [OP_INDEX_W-1:0] OP_INDEX_NONE = '1;
  localparam int unsigned RING_SIZE_MAX = 12;  // log2 of the largest ring
  localparam int unsigned RING_PTR_W = RING_SIZE_MAX + 1;  // slot index and wrap bit
  localparam int unsigned SB_CNT_W = 2;  // scoreboard counters, two ops per DMA engine in flight
  localparam int unsigned OP_FIFO_DEPTH = 4;
  localparam int unsigned LOOPS = 2;  // loop counters per context
  localparam int unsigned LOOP_W = 16;
  localparam int unsigned NUM_STATS = 27;
  localparam int unsigned STAT_W = $clog2(NUM_STATS);
  localparam int unsigned STAT_UNITS = 5;  // unit numbers of the busy counters, store engine last
  localparam int unsigned SPAD_GROUPS = 5;
  localparam int unsigned AXI_OPEN_W = 5;  // open bursts of one direction, 16 at most
  localparam int unsigned LATENCY_W = 32;

  // OP FIFO ENTRY
  typedef enum logic [2:0] {
    KIND_UNIT   = 3'd0,
    KIND_LOOP   = 3'd1,
    KIND_END    = 3'd2,
    KIND_COMMIT = 3'd3,
    KIND_ERROR  = 3'd4
  } op_kind_e;

  typedef struct packed {
    op_line_t              line;
    logic [OP_INDEX_W-1:0] index;
    op_kind_e              kind;
    unit_e                 unit;
    err_e                  err;    // with KIND_ERROR
  } op_entry_t;

  // JOB STATES
  typedef enum logic [3:0] {
    JOB_IDLE    = 4'd0,
    JOB_FETCH   = 4'd1,
    JOB_START   = 4'd2,
    JOB_SETUP   = 4'd3,
    JOB_PRELOAD = 4'd4,
    JOB_RUN     = 4'd5,
    JOB_STOP    = 4'd6,
    JOB_DRAIN   = 4'd7,
    JOB_COMMIT  = 4'd8,
    JOB_FINAL   = 4'd9,
    JOB_STATUS  = 4'd10
  } job_state_e;

  // UNIT SLOT STATES
  typedef enum logic [1:0] {
    SLOT_IDLE = 2'd0,
    SLOT_PEND = 2'd1,  // presented, not yet taken
    SLOT_RUN  = 2'd2   // taken, waiting for the response
  } slot_state_e;

  // STATISTICS
  // Busy counter of class c and unit u is STAT_BUSY + STAT_UNITS * c + u.
  typedef enum logic [STAT_W-1:0] {
    STAT_CYCLES         = 5'd0,
    STAT_MAC            = 5'd1,
    STAT_TILES          = 5'd2,
    STAT_PREEMPT        = 5'd3,
    STAT_COMMITS        = 5'd4,
    STAT_DISCARDS       = 5'd5,
    STAT_JOBS_TRAIN     = 5'd6,
    STAT_JOBS_INFER     = 5'd7,
    STAT_BYTES_LOADED   = 5'd8,
    STAT_BYTES_STORED   = 5'd9,
    STAT_AXI_RD_WAIT    = 5'd10,
    STAT_AXI_WR_WAIT    = 5'd11,
    STAT_SPAD_WAIT_GEMM = 5'd12,
    STAT_SPAD_WAIT_VEC  = 5'd13,
    STAT_SPAD_WAIT_OPT  = 5'd14,
    STAT_SPAD_WAIT_DMA  = 5'd15,
    STAT_SPAD_WAIT_CP   = 5'd16,
    STAT_BUSY           = 5'd17
  } stat_e;

  // REGISTER MAP
  localparam logic [AXIL_AW-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_AW-1:0] REG_BUILD = 12'h004;
  localparam logic [AXIL_AW-1:0] REG_VERSION = 12'h008;
  localparam logic [AXIL_AW-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [AXIL_AW-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [AXIL_AW-1:0] REG_ABORT = 12'h018;
  localparam logic [AXIL_AW-1:0] REG_STATE = 12'h01C;
  localparam logic [AXIL_AW-1:0] REG_ERR_INFO = 12'h020;
  localparam logic [AXIL_AW-1:0] REG_TRAIN_RING = 12'h040;
  localparam logic [AXIL_AW-1:0] REG_INFER_RING = 12'h060;
  localparam logic [AXIL_AW-1:0] RING_BASE_LO = 12'h000;  // offsets inside a ring block
  localparam logic [AXIL_AW-1:0] RING_BASE_HI = 12'h004;
  localparam logic [AXIL_AW-1:0] RING_SIZE = 12'h008;
  localparam logic [AXIL_AW-1:0] RING_TAIL = 12'h00C;
  localparam logic [AXIL_AW-1:0] RING_HEAD = 12'h010;
  localparam logic [AXIL_AW-1:0] REG_CFG_LR = 12'h080;
  localparam logic [AXIL_AW-1:0] REG_CFG_MU = 12'h084;
  localparam logic [AXIL_AW-1:0] REG_CFG_GSCALE = 12'h088;
  localparam logic [AXIL_AW-1:0] REG_CFG_TWIN_BASE = 12'h08C;
  localparam logic [AXIL_AW-1:0] REG_CFG_TWIN_LIMIT = 12'h090;
  localparam logic [AXIL_AW-1:0] REG_INF_WIN_BASE = 12'h094;
  localparam logic [AXIL_AW-1:0] REG_INF_WIN_LIMIT = 12'h098;
  localparam logic [AXIL_AW-1:0] REG_ACT_LR = 12'h0A0;
  localparam logic [AXIL_AW-1:0] REG_ACT_MU = 12'h0A4;
  localparam logic [AXIL_AW-1:0] REG_ACT_GSCALE = 12'h0A8;
  localparam logic [AXIL_AW-1:0] REG_ACT_TWIN_BASE = 12'h0AC;
  localparam logic [AXIL_AW-1:0] REG_ACT_TWIN_LIMIT = 12'h0B0;
  localparam logic [AXIL_AW-1:0] REG_TT_INDEX = 12'h0C0;
  localparam logic [AXIL_AW-1:0] REG_TT_BASE0_LO = 12'h0C4;
  localparam logic [AXIL_AW-1:0] REG_TT_BASE0_HI = 12'h0C8;
  localparam logic [AXIL_AW-1:0] REG_TT_BASE1_LO = 12'h0CC;
  localparam logic [AXIL_AW-1:0] REG_TT_BASE1_HI = 12'h0D0;
  localparam logic [AXIL_AW-1:0] REG_TT_SIZE = 12'h0D4;
  localparam logic [AXIL_AW-1:0] REG_TT_CMD = 12'h0D8;
  localparam logic [AXIL_AW-1:0] REG_TT_STATUS = 12'h0DC;
  localparam logic [AXIL_AW-1:0] REG_TT_COMMITTED_LO = 12'h0E0;
  localparam logic [AXIL_AW-1:0] REG_TT_COMMITTED_HI = 12'h0E4;
  localparam logic [AXIL_AW-1:0] REG_TT_DIRTY_LO = 12'h0E8;
  localparam logic [AXIL_AW-1:0] REG_TT_DIRTY_HI = 12'h0EC;
  localparam logic [AXIL_AW-1:0] REG_LOSS_LO = 12'h100;
  localparam logic [AXIL_AW-1:0] REG_LOSS_HI = 12'h104;
  localparam logic [AXIL_AW-1:0] REG_NORM_LO = 12'h108;
  localparam logic [AXIL_AW-1:0] REG_NORM_HI = 12'h10C;
  localparam logic [AXIL_AW-1:0] REG_STEP_FLAGS = 12'h110;
  localparam logic [AXIL_AW-1:0] REG_TABLE_STATUS = 12'h114;
  localparam logic [AXIL_AW-1:0] REG_TRAIN_CTX = 12'h120;
  localparam logic [AXIL_AW-1:0] REG_TRAIN_LOOP = 12'h124;
  localparam logic [AXIL_AW-1:0] REG_INFER_CTX = 12'h128;
  localparam logic [AXIL_AW-1:0] REG_INFER_LOOP = 12'h12C;
  localparam logic [AXIL_AW-1:0] REG_STATS = 12'h200;
  localparam logic [AXIL_AW-1:0] REG_INFER_LATENCY_MAX = 12'h2E0;
  localparam logic [AXIL_AW-1:0] REG_STATS_FREEZE = 12'h2F8;
  localparam logic [AXIL_AW-1:0] REG_STATS_CLEAR = 12'h2FC;

  localparam logic [AXIL_DW-1:0] ID_VALUE = 32'h534E_5231;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;

  // STATUS REGISTER BITS
  localparam int unsigned STATE_TRAIN_ACTIVE = 0;
  localparam int unsigned STATE_TRAIN_PREEMPTED = 1;
  localparam int unsigned STATE_INFER_ACTIVE = 2;
  localparam int unsigned STATE_COMMIT = 3;
  localparam int unsigned STATE_ABORT_PENDING = 4;
  localparam int unsigned STATE_W = 5;

  localparam int unsigned IRQ_INFER_DONE = 0;
  localparam int unsigned IRQ_TRAIN_COMMITTED = 1;
  localparam int unsigned IRQ_TRAIN_UNCOMMITTED = 2;
  localparam int unsigned IRQ_ERROR = 3;
  localparam int unsigned IRQ_W = 4;

  localparam int unsigned STEP_FLAGS_W = 7;

  localparam logic [5:0] STATUS_WORD_OFFSET = 6'd56;  // status word inside a descriptor

endpackage
