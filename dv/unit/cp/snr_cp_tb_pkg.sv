// Shared state, op builders and the job-level reference rules of the command processor testbench.
package snr_cp_tb_pkg;
  import snr_pkg::*;

  // TEST OP FIELDS
  // Bytes 55..63 of every unit op belong to the testbench models. The
  // command processor passes them through untouched.
  localparam int unsigned TB_ERR_CODE = 55;  // u8
  localparam int unsigned TB_TAG = 56;  // u16, op index for the logs
  localparam int unsigned TB_WU_TOTAL = 58;  // u16, work units of the op
  localparam int unsigned TB_WU_CYCLES = 60;  // u16, cycles per work unit
  localparam int unsigned TB_BEHAVE = 62;  // u8, bits below
  localparam int unsigned TB_ERR_AT = 63;  // u8, work unit that fails

  localparam int unsigned BEH_SAT = 0;  // response carries sat
  localparam int unsigned BEH_ERROR = 1;  // fail with TB_ERR_CODE at TB_ERR_AT
  localparam int unsigned BEH_WR_ERR = 2;  // DMA store: the burst of TB_ERR_AT answers SLVERR
  localparam int unsigned BEH_RD_ERR = 3;  // DMA load: the burst of TB_ERR_AT answers SLVERR

  // RANDOM
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic int unsigned rand_below(input int unsigned n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (n == 0) ? 0 : int'(rng_state % longint'(n));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // KNOBS
  int unsigned unit_ready_pct = 80;
  int unsigned spad_ready_pct = 75;
  int unsigned ctl_ready_pct = 70;
  int unsigned ctl_lat_min = 8;
  int unsigned ctl_lat_max = 40;
  int unsigned b_lat_min = 4;
  int unsigned b_lat_max = 40;
  int unsigned stop_early_pct = 30;  // stopped before the first work unit
  bit dma_early_done = 1'b0;  // answer stores before their write responses
  int unsigned rd_lat_min = 0;  // load burst to its data written
  int unsigned rd_lat_max = 23;
  int unsigned resolve_cycles = 1;  // engine op check and resolution before its first burst
  longint unsigned ctl_fail_addr[$];
  bit ctl_fail_status = 1'b0;  // every status write answers with an error
  bit ctl_rd_err_set[2];  // a control read failed: the DMA sets the class flag
  bit ctl_wr_err_set[2];

  // STORAGE
  logic [LINE_BITS-1:0] mem_lines[longint unsigned];  // key: address / 64
  logic [LINE_BITS-1:0] spad_lines[int unsigned];

  function automatic logic [LINE_BITS-1:0] mem_read(input longint unsigned addr);
    longint unsigned key = addr >> 6;
    return mem_lines.exists(key) ? mem_lines[key] : '0;
  endfunction

  function automatic void mem_write32(input longint unsigned addr, input logic [31:0] data);
    longint unsigned key = addr >> 6;
    logic [LINE_BITS-1:0] line = mem_read(addr);
    line[(addr%64)*8+:32] = data;
    mem_lines[key] = line;
  endfunction

  function automatic logic [LINE_BITS-1:0] spad_read(input int unsigned line);
    return spad_lines.exists(line) ? spad_lines[line] : '0;
  endfunction

  // BYTE FIELDS
  function automatic logic [LINE_BITS-1:0] put(input logic [LINE_BITS-1:0] line,
                                               input int unsigned offset, input int unsigned bytes,
                                               input longint unsigned value);
    for (int b = 0; b < bytes; b++) begin
      line[(offset+b)*8+:8] = value[b*8+:8];
    end
    return line;
  endfunction

  function automatic longint unsigned get(input logic [LINE_BITS-1:0] line,
                                          input int unsigned offset, input int unsigned bytes);
    longint unsigned value = 0;
    for (int b = 0; b < bytes; b++) begin
      value[b*8+:8] = line[(offset+b)*8+:8];
    end
    return value;
  endfunction

  // OP BUILDERS
  function automatic logic [LINE_BITS-1:0] op_unit(
      input logic [7:0] opcode, input logic [7:0] wait_mask, input int unsigned tag,
      input int unsigned wu_total, input int unsigned wu_cycles, input logic [7:0] flags = 0,
      input logic [7:0] subop = 0, input logic [7:0] behave = 0, input int unsigned err_at = 0,
      input logic [7:0] err_code = 0);
    logic [LINE_BITS-1:0] line = '0;
    line = put(line, 0, 1, opcode);
    line = put(line, 1, 1, wait_mask);
    line = put(line, 2, 1, flags);
    line = put(line, 3, 1, subop);
    line = put(line, TB_TAG, 2, tag);
    line = put(line, TB_WU_TOTAL, 2, wu_total);
    line = put(line, TB_WU_CYCLES, 2, wu_cycles);
    line = put(line, TB_BEHAVE, 1, behave);
    line = put(line, TB_ERR_AT, 1, err_at);
    line = put(line, TB_ERR_CODE, 1, err_code);
    return line;
  endfunction

  function automatic logic [LINE_BITS-1:0] op_dma(
      input logic [7:0] wait_mask, input int unsigned tag, input int unsigned wu_total,
      input int unsigned wu_cycles, input bit store = 0, input logic [7:0] mflags = 0,
      input int unsigned entry = 0, input int unsigned arg = 0,
      input longint unsigned mem_offset = 0, input logic [7:0] behave = 0,
      input int unsigned err_at = 0);
    logic [LINE_BITS-1:0] line;
    line = op_unit(
        OPC_DMA,
        wait_mask,
        tag,
        wu_total,
        wu_cycles,
        0,
        {
          7'd0, store
        },
        behave,
        err_at,
        (behave[BEH_RD_ERR] ? ERR_RD_RESP : ERR_NONE)
    );
    line = put(line, 4, 1, mflags);
    line = put(line, 5, 1, entry);
    line = put(line, 6, 1, arg);
    line = put(line, 8, 8, mem_offset);
    return line;
  endfunction

  function automatic logic [LINE_BITS-1:0] op_loop(
      input int unsigned level, input int unsigned target, input int unsigned count,
      input int signed step0 = 0, input int signed step1 = 0);
    logic [LINE_BITS-1:0] line = '0;
    line = put(line, 0, 1, OPC_LOOP);
    line = put(line, 3, 1, level);
    line = put(line, 4, 2, target);
    line = put(line, 6, 2, count);
    line = put(line, 16, 4, step0);
    line = put(line, 20, 4, step1);
    return line;
  endfunction

  function automatic logic [LINE_BITS-1:0] op_plain(input logic [7:0] opcode);
    logic [LINE_BITS-1:0] line = '0;
    line = put(line, 0, 1, opcode);
    return line;
  endfunction

  function automatic logic [LINE_BITS-1:0] desc_line(
      input int unsigned prog_line, input bit irq_flag = 1, input int unsigned preload_ops = 0,
      input longint unsigned preload_addr = 0, input logic [31:0] arg0 = 0,
      input logic [31:0] arg1 = 0);
    logic [LINE_BITS-1:0] line = '0;
    line = put(line, 0, 4, prog_line);
    line = put(line, 4, 2, preload_ops);
    line = put(line, 6, 2, {15'd0, irq_flag});
    line = put(line, 8, 8, preload_addr);
    line = put(line, 16, 4, arg0);
    line = put(line, 20, 4, arg1);
    line = put(line, 48, 8, 64'hA5A5_0000_1234_5678);  // user field, never touched
    line = put(line, 56, 4, 32'hDEAD_BEEF);  // status, overwritten at completion
    return line;
  endfunction

  // CHECK REPORTING
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  // LOGS
  typedef struct {
    int unsigned     unit;
    int unsigned     tag;
    longint unsigned mem_offset;
    longint unsigned cycle;
    int              store_entry;  // entry of a DMA store through an entry, else -1
  } issue_t;

  issue_t issue_log_train[$];
  issue_t issue_log_infer[$];
  int unsigned wu_exec[2];

  typedef struct {
    int unsigned     cls;
    longint unsigned addr;
    logic [31:0]     data;
    bit              error;
    longint unsigned cycle;
  } status_t;

  status_t status_log[$];
  longint unsigned commit_cycles[$];
  longint unsigned discard_cycles[$];
  longint unsigned pin_cycles[$];
  int unsigned train_start_count = 0;

  // OUTSTANDING OPS SEEN BY THE UNIT MODELS
  // An op counts from the cycle it is first presented until it responds
  // done or error; a stopped op stays counted until its class writes a
  // status word.
  int unsigned open_ops[2][NUM_UNITS];
  int unsigned stopped_ops[2][NUM_UNITS];
  int unsigned open_snap[2][NUM_UNITS];  // as of the last falling edge
  int unsigned stopped_snap[2][NUM_UNITS];
  int unsigned exp_win_base[2];
  int unsigned exp_win_limit[2];
  int unsigned reissues = 0;
  int unsigned stops = 0;
  int unsigned stops_cls[2];

  // Reissued ops as presented, and the handshake of the last one per unit.
  typedef struct {
    int unsigned     unit;
    int unsigned     tag;
    int unsigned     start;
    longint unsigned cycle;
  } reissue_t;

  reissue_t reissue_log[$];
  longint unsigned reissue_accept_cycle[NUM_UNITS];

  // A class has written its status word: its stopped ops were dropped.
  function automatic void drop_stopped(input int unsigned cls);
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (open_ops[cls][u] != stopped_ops[cls][u]) begin
        fail($sformatf("class %0d ended with unit %0d still running", cls, u));
      end
      open_ops[cls][u] -= stopped_ops[cls][u];
      stopped_ops[cls][u] = 0;
    end
  endfunction

  function automatic void log_issue(input int unsigned cls, input issue_t rec);
    if (cls == 0) issue_log_train.push_back(rec);
    else issue_log_infer.push_back(rec);
  endfunction

  function automatic void clear_tracking();
    issue_log_train.delete();
    issue_log_infer.delete();
    status_log.delete();
    commit_cycles.delete();
    discard_cycles.delete();
    pin_cycles.delete();
    ctl_fail_addr.delete();
    reissue_log.delete();
    stops_cls[0] = 0;
    stops_cls[1] = 0;
    for (int c = 0; c < 2; c++) begin
      wu_exec[c] = 0;
      for (int u = 0; u < NUM_UNITS; u++) begin
        open_ops[c][u] = 0;
        stopped_ops[c][u] = 0;
      end
    end
  endfunction

  // REFERENCE PROGRAM WALK
  // The job-level rules of the specification, written without reference to
  // the design: which unit ops a program sends, in which order, with which
  // applied memory offset, and how it ends.
  typedef enum int {
    END_DONE,
    END_COMMIT,
    END_ERROR
  } end_kind_e;

  issue_t exp_issues[$];
  end_kind_e exp_end;
  logic [7:0] exp_err;
  int unsigned exp_err_index;
  int unsigned exp_wu_total;

  function automatic void walk_program(input int unsigned cls, input int unsigned prog_line,
                                       input logic [31:0] arg0, input logic [31:0] arg1,
                                       input int unsigned win_base, input int unsigned win_limit);
    logic [31:0] args[8];
    bit loop_busy[2];
    int unsigned loop_count[2];
    int unsigned pc = 0;
    exp_issues.delete();
    exp_wu_total = 0;
    foreach (args[i]) args[i] = 0;
    args[0] = arg0;
    args[1] = arg1;
    loop_busy[0] = 0;
    loop_busy[1] = 0;
    for (int step = 0; step < 100000; step++) begin
      logic [LINE_BITS-1:0] line;
      logic [7:0] opcode;
      int unsigned line_no = prog_line + pc;
      exp_err_index = pc;
      if (line_no < win_base || line_no >= win_limit) begin
        exp_end = END_ERROR;
        exp_err = ERR_WINDOW;
        return;
      end
      line   = spad_read(line_no);
      opcode = line[7:0];
      case (opcode)
        OPC_END: begin
          exp_end = END_DONE;
          return;
        end
        OPC_COMMIT: begin
          exp_end = (cls == 1) ? END_ERROR : END_COMMIT;
          exp_err = ERR_CLASS;
          return;
        end
        OPC_LOOP: begin
          int unsigned level = get(line, 3, 1) & 1;
          int unsigned count = get(line, 6, 2);
          if (count == 0) begin
            exp_end = END_ERROR;
            exp_err = ERR_BAD_OP;
            return;
          end
          for (int i = 0; i < 8; i++) args[i] = args[i] + 32'(get(line, 16 + 4 * i, 4));
          if (!loop_busy[level]) begin
            loop_count[level] = count - 1;
            loop_busy[level]  = 1;
          end
          if (loop_count[level] == 0) begin
            loop_busy[level] = 0;
            pc++;
          end else begin
            loop_count[level]--;
            pc = get(line, 4, 2);
          end
        end
        OPC_DMA, OPC_GEMM, OPC_VEC, OPC_OPT: begin
          issue_t rec;
          if ((cls == 1) && ((opcode == OPC_OPT) ||
                             ((opcode == OPC_VEC) && (line[31:24] == VEC_MSE)))) begin
            exp_end = END_ERROR;
            exp_err = ERR_CLASS;
            return;
          end
          rec.unit = (opcode == OPC_GEMM) ? 1 : (opcode == OPC_VEC) ? 2 : (opcode == OPC_OPT) ? 3 :
              (line[31:24] == DMA_STORE) ? 4 : 0;
          rec.tag = get(line, TB_TAG, 2);
          rec.mem_offset = 0;
          rec.cycle = 0;
          rec.store_entry = ((opcode == OPC_DMA) && line[24] && line[32]) ? int'(line[45:40]) : -1;
          if (opcode == OPC_DMA) begin
            longint unsigned offset = get(line, 8, 8);
            int unsigned arg = get(line, 6, 1);
            if (line[33]) begin
              if (arg > 7) begin
                exp_end = END_ERROR;
                exp_err = ERR_BAD_OP;
                return;
              end
              offset = offset + longint'(signed'(args[arg]));
            end
            rec.mem_offset = offset;
          end
          exp_issues.push_back(rec);
          exp_wu_total += get(line, TB_WU_TOTAL, 2);
          pc++;
        end
        default: begin
          exp_end = END_ERROR;
          exp_err = ERR_BAD_OP;
          return;
        end
      endcase
    end
    fail("reference walk did not end");
  endfunction

endpackage
