// Shared types, formats and constants of the Sunrise-NPU block.
package snr_pkg;

  // FIXED GEOMETRY
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned SPAD_BANKS = 16;
  localparam int unsigned SPAD_BANK_W = $clog2(SPAD_BANKS);
  localparam int unsigned SPAD_LINE_W = 16;  // line address, up to 4 MiB
  localparam int unsigned SPAD_RD_LAT = 5;  // accept to read data, cycles, at the least
  localparam int unsigned SPAD_PORTS = 10;

  localparam int unsigned AXI_AW = 40;
  localparam int unsigned AXI_DW = 128;
  localparam int unsigned AXI_IDW = 4;
  localparam int unsigned AXI_STRBW = AXI_DW / 8;
  localparam int unsigned AXIL_AW = 12;
  localparam int unsigned AXIL_DW = 32;

  localparam int unsigned TT_ENTRIES = 64;
  localparam int unsigned TT_IDX_W = $clog2(TT_ENTRIES);
  localparam int unsigned NUM_ARGS = 8;
  localparam int unsigned NUM_UNITS = 5;  // DMA load, GEMM, vector, optimizer, DMA store

  localparam int unsigned ACC_W = 48;  // array accumulator
  localparam int unsigned TABLE_MAX_ENTRIES = 64;

  // SCRATCHPAD REQUESTERS
  typedef enum logic [3:0] {
    SPAD_PORT_STG_A = 4'd0,
    SPAD_PORT_STG_B = 4'd1,
    SPAD_PORT_ARR_W = 4'd2,
    SPAD_PORT_VEC_R = 4'd3,
    SPAD_PORT_VEC_W = 4'd4,
    SPAD_PORT_OPT_R = 4'd5,
    SPAD_PORT_OPT_W = 4'd6,
    SPAD_PORT_DMA_R = 4'd7,
    SPAD_PORT_DMA_W = 4'd8,
    SPAD_PORT_CP_R  = 4'd9
  } spad_port_e;

  typedef logic [SPAD_LINE_W-1:0] spad_line_t;

  typedef struct packed {
    spad_line_t             line;
    logic                   write;
    logic [LINE_BYTES-1:0]  mask;   // byte enables, writes only
    logic [LINE_BITS-1:0]   data;
  } spad_req_t;

  // JOB CLASSES AND UNITS
  typedef enum logic {
    CLS_TRAIN = 1'b0,
    CLS_INFER = 1'b1
  } job_class_e;

  // Unit numbers are the wait-mask bits.
  typedef enum logic [2:0] {
    UNIT_LD   = 3'd0,
    UNIT_GEMM = 3'd1,
    UNIT_VEC  = 3'd2,
    UNIT_OPT  = 3'd3,
    UNIT_ST   = 3'd4
  } unit_e;

  // ERROR CODES
  typedef enum logic [7:0] {
    ERR_NONE      = 8'h00,
    ERR_BAD_OP    = 8'h01,  // unknown opcode or field out of range
    ERR_WINDOW    = 8'h02,  // scratchpad access outside the class window
    ERR_ENTRY     = 8'h03,  // tensor entry invalid or of the wrong kind
    ERR_BOUNDS    = 8'h04,  // access past the tensor entry size
    ERR_VER_WRITE = 8'h05,  // inference write to a versioned entry
    ERR_ABS_READ  = 8'h06,  // absolute read overlapping a versioned region
    ERR_RD_RESP   = 8'h07,  // AXI read error response
    ERR_WR_RESP   = 8'h08,  // AXI write error response
    ERR_NO_TABLE  = 8'h09,  // function table never loaded
    ERR_BAD_TABLE = 8'h0A,  // table image header invalid
    ERR_CLASS     = 8'h0B,  // op not allowed in this job class
    ERR_PRELOAD   = 8'h0C,  // program preload outside the class window
    ERR_DESC      = 8'h0D   // descriptor fetch or status write failed
  } err_e;

  // ELEMENT FORMATS
  typedef enum logic [7:0] {
    FMT_INT8  = 8'd0,
    FMT_INT16 = 8'd1,
    FMT_INT32 = 8'd2
  } fmt_e;

  // OP LINE
  // An op line is 64 bytes, little-endian: byte i is bits [8i+7:8i]. Packed
  // structs list fields from the highest byte down.
  typedef enum logic [7:0] {
    OPC_END    = 8'h01,
    OPC_LOOP   = 8'h02,
    OPC_COMMIT = 8'h03,
    OPC_DMA    = 8'h10,
    OPC_GEMM   = 8'h20,
    OPC_VEC    = 8'h30,
    OPC_OPT    = 8'h40
  } opcode_e;

  localparam int unsigned OP_FLAG_GRAD = 0;  // saturation marks the step invalid
  localparam int unsigned OP_FLAG_BCAST1 = 1;  // ref 1 is one row used for every row
  localparam int unsigned OP_FLAG_BCAST2 = 2;  // ref 2 is one row used for every row
  localparam int unsigned OP_FLAG_CAUSAL = 3;  // softmax causal mask
  localparam int unsigned OP_FLAG_FIRST = 4;  // optimizer accumulate overwrites

  typedef struct packed {
    logic [7:0] subop;  // byte 3
    logic [7:0] flags;  // byte 2
    logic [7:0] wait_mask;  // byte 1, bit u waits on unit u
    logic [7:0] opcode;  // byte 0
  } op_hdr_t;

  // scratchpad tensor reference, 8 bytes
  typedef struct packed {
    logic [7:0]  frac;  // binary point, or INT8 shift for GEMM operands
    logic [7:0]  fmt;
    logic [15:0] pitch;  // row pitch in lines
    logic [31:0] line;
  } spad_ref_t;

  typedef struct packed {
    logic [479:0] body;  // bytes 4..63
    op_hdr_t      hdr;
  } op_line_t;

  // DMA: subop 0 load (memory to scratchpad), 1 store
  localparam logic [7:0] DMA_LOAD = 8'd0;
  localparam logic [7:0] DMA_STORE = 8'd1;
  localparam int unsigned DMA_MF_ENTRY = 0;
  localparam int unsigned DMA_MF_ARG = 1;

  typedef struct packed {
    logic [255:0] rsvd;  // bytes 32..63
    logic [31:0]  spad_line;  // bytes 28..31
    logic [15:0]  spad_pitch;  // bytes 26..27
    logic [15:0]  rows;  // bytes 24..25
    logic [31:0]  row_bytes;  // bytes 20..23
    logic [31:0]  mem_pitch;  // bytes 16..19
    logic [63:0]  mem_offset;  // bytes 8..15
    logic [7:0]   rsvd7;  // byte 7
    logic [7:0]   arg;  // byte 6
    logic [7:0]   entry;  // byte 5
    logic [7:0]   mflags;  // byte 4
  } op_dma_t;

  // GEMM: mode in subop
  localparam logic [7:0] GEMM_AB = 8'd0;
  localparam logic [7:0] GEMM_ATB = 8'd1;
  localparam logic [7:0] GEMM_ABT = 8'd2;

  typedef struct packed {
    logic [191:0] rsvd;  // bytes 40..63
    spad_ref_t    c;  // bytes 32..39
    spad_ref_t    b;  // bytes 24..31
    spad_ref_t    a;  // bytes 16..23
    logic [15:0]  rsvd14;  // bytes 14..15
    logic [7:0]   out_shift;  // byte 13
    logic [7:0]   out_fmt;  // byte 12
    logic [15:0]  m0;  // bytes 10..11, signed
    logic [15:0]  k;  // bytes 8..9
    logic [15:0]  n;  // bytes 6..7
    logic [15:0]  m;  // bytes 4..5
  } op_gemm_t;

  // VECTOR: function in subop
  typedef enum logic [7:0] {
    VEC_ADD      = 8'd0,
    VEC_SUB      = 8'd1,
    VEC_MUL      = 8'd2,
    VEC_SCALE    = 8'd3,
    VEC_CONVERT  = 8'd4,
    VEC_SMAX_FWD = 8'd5,
    VEC_SMAX_BWD = 8'd6,
    VEC_LN_FWD   = 8'd7,
    VEC_LN_BWD   = 8'd8,
    VEC_GELU     = 8'd9,
    VEC_MSE      = 8'd10,
    VEC_TLOAD    = 8'd11
  } vec_fn_e;

  typedef struct packed {
    logic [31:0] c1;  // bytes 60..63
    logic [31:0] c0;  // bytes 56..59
    spad_ref_t   r5;  // bytes 48..55
    spad_ref_t   r4;  // bytes 40..47
    spad_ref_t   r3;  // bytes 32..39
    spad_ref_t   r2;  // bytes 24..31
    spad_ref_t   r1;  // bytes 16..23
    spad_ref_t   r0;  // bytes 8..15
    logic [15:0] cols;  // bytes 6..7
    logic [15:0] rows;  // bytes 4..5
  } op_vec_t;

  // OPTIMIZER: subop 0 accumulate, 1 update
  localparam logic [7:0] OPT_ACC = 8'd0;
  localparam logic [7:0] OPT_UPD = 8'd1;

  typedef struct packed {
    logic [63:0] rsvd;  // bytes 56..63
    spad_ref_t   r5;  // bytes 48..55
    spad_ref_t   r4;  // bytes 40..47
    spad_ref_t   r3;  // bytes 32..39
    spad_ref_t   r2;  // bytes 24..31
    spad_ref_t   r1;  // bytes 16..23
    spad_ref_t   r0;  // bytes 8..15
    logic [31:0] count;  // bytes 4..7, elements
  } op_opt_t;

  // LOOP
  typedef struct packed {
    logic [127:0]     rsvd;  // bytes 48..63
    logic [255:0]     step;  // bytes 16..47, signed 32-bit step of arg i at bytes 16+4i
    logic [63:0]      rsvd8;  // bytes 8..15
    logic [15:0]      count;  // bytes 6..7
    logic [15:0]      target;  // bytes 4..5
  } op_loop_t;
  localparam int unsigned LOOP_LEVEL_BIT = 0;  // subop bit 0 selects loop counter

  // TABLE IMAGES
  typedef enum logic [7:0] {
    TBL_EXP   = 8'd0,
    TBL_RECIP = 8'd1,
    TBL_RSQRT = 8'd2,
    TBL_GELU  = 8'd3
  } table_id_e;
  localparam int unsigned NUM_TABLES = 4;
  localparam logic [31:0] TABLE_MAGIC = 32'h5442_4C53;  // "SLBT" little-endian

  typedef enum logic [7:0] {
    TPOL_CLAMP = 8'd0,
    TPOL_ZERO  = 8'd1,
    TPOL_IDENT = 8'd2
  } table_policy_e;

  // DESCRIPTOR
  localparam int unsigned DESC_FLAG_IRQ = 0;

  typedef struct packed {
    logic [31:0]  rsvd60;  // bytes 60..63
    logic [31:0]  status;  // bytes 56..59, written at completion
    logic [63:0]  user;  // bytes 48..55, untouched
    logic [255:0] args;  // bytes 16..47, arg i at bytes 16+4i
    logic [63:0]  preload_addr;  // bytes 8..15
    logic [15:0]  flags;  // bytes 6..7
    logic [15:0]  preload_ops;  // bytes 4..5
    logic [31:0]  prog_line;  // bytes 0..3
  } desc_t;

  typedef enum logic [3:0] {
    OUT_NONE      = 4'd0,
    OUT_DONE      = 4'd1,
    OUT_COMMITTED = 4'd2,
    OUT_DISCARDED = 4'd3,
    OUT_ABORTED   = 4'd4,
    OUT_ERROR     = 4'd5
  } outcome_e;

  // status word: [3:0] outcome, [4] step invalid, [5] write error,
  // [6] read error, [7] loss saturated, [15:8] error code, [31:16] op index
  localparam int unsigned ST_STEP_INVALID = 4;
  localparam int unsigned ST_WR_ERR = 5;
  localparam int unsigned ST_RD_ERR = 6;
  localparam int unsigned ST_LOSS_SAT = 7;

  // UNIT OP PORT
  typedef enum logic [1:0] {
    RSP_DONE    = 2'd0,
    RSP_STOPPED = 2'd1,
    RSP_ERROR   = 2'd2
  } rsp_status_e;

  typedef struct packed {
    op_line_t    op;  // arguments already applied
    job_class_e  cls;
    logic [31:0] start;  // first work unit to run
    logic [7:0]  ctx;  // unit context returned by a stop, zero at first issue
    spad_line_t  win_base;  // class window, first line
    spad_line_t  win_limit;  // class window, one past the last line
  } unit_op_t;

  typedef struct packed {
    rsp_status_e status;
    logic [31:0] next;  // first unfinished work unit, with RSP_STOPPED
    logic [7:0]  ctx;
    err_e        err;
    logic        sat;  // a result saturated
  } unit_rsp_t;

  // DMA CONTROL PORT
  typedef enum logic [1:0] {
    CTL_DESC_FETCH   = 2'd0,
    CTL_STATUS_WRITE = 2'd1,
    CTL_PRELOAD      = 2'd2
  } ctl_kind_e;

  typedef struct packed {
    ctl_kind_e          kind;
    job_class_e         cls;
    logic [AXI_AW-1:0]  addr;  // 64-byte aligned, status write 4-byte aligned
    spad_line_t         line;  // preload destination
    logic [15:0]        lines;  // preload length
    logic [31:0]        data;  // status word
  } dma_ctl_req_t;

  typedef struct packed {
    logic [LINE_BITS-1:0] data;  // fetched descriptor
    logic                 error;
  } dma_ctl_rsp_t;

  // TENSOR TABLE RESOLVE PORT
  typedef struct packed {
    logic [TT_IDX_W-1:0] entry;
    job_class_e          cls;
    logic                write;
    logic                absolute;  // no entry, check against versioned regions
    logic [AXI_AW-1:0]   offset;  // or the address, when absolute
    logic [AXI_AW-1:0]   length;  // footprint in bytes
  } tt_req_t;

  typedef struct packed {
    logic [AXI_AW-1:0] addr;
    err_e              err;
  } tt_rsp_t;

  // TENSOR TABLE PROGRAMMING
  typedef enum logic [1:0] {
    TT_KIND_INVALID   = 2'd0,
    TT_KIND_SCRATCH   = 2'd1,
    TT_KIND_VERSIONED = 2'd2
  } tt_kind_e;

  typedef struct packed {
    logic [TT_IDX_W-1:0] index;
    tt_kind_e            kind;
    logic [AXI_AW-1:0]   base0;
    logic [AXI_AW-1:0]   base1;
    logic [31:0]         size;
  } tt_prog_t;

  typedef enum logic [1:0] {
    TT_PROG_OK      = 2'd0,
    TT_PROG_OVERLAP = 2'd1,
    TT_PROG_BUSY    = 2'd2,
    TT_PROG_BAD     = 2'd3
  } tt_prog_status_e;

endpackage
