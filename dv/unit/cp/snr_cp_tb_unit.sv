// Behavioural execution unit or DMA engine: runs work units, stops at their boundaries and logs every one.
module snr_cp_tb_unit
  import snr_pkg::*;
  import snr_cp_tb_pkg::*;
#(
    parameter int unsigned UNIT = 0
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            op_valid,
    output logic            op_ready,
    input  unit_op_t        op,
    input  logic      [1:0] stop,       // per class
    output logic            rsp_valid,
    output unit_rsp_t       rsp,
    output logic            busy,
    output logic            wu_pulse,

    // DMA ONLY
    output logic [1:0] wr_pending,
    output logic [1:0] rd_pending,
    output logic [1:0] wr_err,
    output logic [1:0] rd_err,
    input  logic [1:0] flag_clear,
    output logic       dirty_valid,
    output logic [5:0] dirty_entry
);

  localparam bit ENGINE = (UNIT == UNIT_LD) || (UNIT == UNIT_ST);
  localparam int unsigned DEPTH = ENGINE ? 2 : 1;

  typedef enum int {
    PH_IDLE,
    PH_START,
    PH_WU
  } phase_e;

  // An op that has left the issue stage waits here for its answer, in order.
  typedef struct {
    rsp_status_e     status;
    err_e            err;
    bit              sat;
    int unsigned     next;
    int unsigned     token;
    int unsigned     cls;
    longint unsigned serial;
    bit              wait_data;
  } answer_t;

  typedef struct {
    longint unsigned serial;
    int unsigned     cls;
    int unsigned     tag;
    int unsigned     total;
    int unsigned     next;
  } rec_t;

  typedef struct {
    int unsigned     cls;
    longint unsigned due;
    bit              err;
    longint unsigned serial;
  } burst_t;

  // Read bursts land in order after a short latency. A stopped load answers
  // at once and leaves its bursts in flight, which holds the class drain.
  burst_t                          reads       [$];
  answer_t                         answers     [$];
  bit                              failed      [2];
  int unsigned                     rsp_cls;

  phase_e                          phase;
  rec_t                            recs        [int unsigned];
  bit                              wu_seen     [longint unsigned];
  burst_t                          bursts      [$];
  logic            [LINE_BITS-1:0] line;
  int unsigned                     cls;
  int unsigned                     token;
  int unsigned                     next_token;
  longint unsigned                 next_serial;
  longint unsigned                 serial;
  int unsigned                     wu;
  int unsigned                     total;
  int unsigned                     wu_cycles;
  int unsigned                     timer;
  logic            [          7:0] behave;
  int unsigned                     err_at;
  logic            [          7:0] err_code;
  bit                              store;
  bit                              presented;
  bit                              rsp_is_done;

  function automatic int unsigned bursts_of(input longint unsigned s);
    int unsigned n = 0;
    foreach (bursts[i]) if (bursts[i].serial == s) n++;
    return n;
  endfunction

  function automatic int unsigned reads_of(input longint unsigned s);
    int unsigned n = 0;
    foreach (reads[i]) if (reads[i].serial == s) n++;
    return n;
  endfunction

  // The op leaves the issue stage. A load answers once its reads have
  // landed, a store that finished once its write responses are back.
  task automatic respond(input rsp_status_e status, input err_e err, input bit sat,
                         input bit wait_data);
    answer_t a;
    a.status = status;
    a.err = err;
    a.sat = sat;
    a.next = wu;
    a.token = token;
    a.cls = cls;
    a.serial = serial;
    a.wait_data = wait_data;
    answers.push_back(a);
    if (status == RSP_ERROR) failed[cls] = 1;
    phase = PH_IDLE;
    if (recs.exists(token)) recs[token].next = wu;
  endtask

  function automatic bit stop_seen();
    return stop[cls] || failed[cls];
  endfunction

  function automatic bit holds_class(input int unsigned c);
    if ((phase != PH_IDLE) && (cls == c)) return 1;
    foreach (answers[i]) if (answers[i].cls == c) return 1;
    return 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase       = PH_IDLE;
      presented   = 0;
      next_token  = 1;
      next_serial = 0;
      bursts.delete();
      reads.delete();
      recs.delete();
      wu_seen.delete();
      answers.delete();
      failed[0] = 0;
      failed[1] = 0;
      op_ready    <= 1'b0;
      rsp_valid   <= 1'b0;
      rsp         <= '0;
      busy        <= 1'b0;
      wu_pulse    <= 1'b0;
      wr_pending  <= '0;
      rd_pending  <= '0;
      wr_err      <= '0;
      rd_err      <= '0;
      dirty_valid <= 1'b0;
      dirty_entry <= '0;
    end else begin
      wu_pulse    <= 1'b0;
      dirty_valid <= 1'b0;

      // RESPONSE ACCOUNTING, in the cycle the command processor samples it
      if (rsp_valid) begin
        rsp_valid <= 1'b0;
        if (rsp_is_done) begin
          open_ops[rsp_cls][UNIT]--;
        end else begin
          stopped_ops[rsp_cls][UNIT]++;
          stops++;
          stops_cls[rsp_cls]++;
        end
      end

      // WRITE RESPONSES
      while ((bursts.size() != 0) && (bursts[0].due <= cycle)) begin
        if (bursts[0].err) begin
          wr_err[bursts[0].cls] <= 1'b1;
        end
        void'(bursts.pop_front());
      end
      while ((reads.size() != 0) && (reads[0].due <= cycle)) void'(reads.pop_front());
      for (int c = 0; c < 2; c++) begin
        automatic int unsigned n = 0;
        automatic int unsigned m = 0;
        foreach (bursts[i]) if (bursts[i].cls == c) n++;
        foreach (reads[i]) if (reads[i].cls == c) m++;
        wr_pending[c] <= (n != 0);
        rd_pending[c] <= (m != 0);
        if (flag_clear[c]) begin
          wr_err[c] <= 1'b0;
          rd_err[c] <= 1'b0;
        end
        // errors of control port transfers
        if (UNIT == UNIT_LD) begin
          if (ctl_rd_err_set[c]) rd_err[c] <= 1'b1;
          if (ctl_wr_err_set[c]) wr_err[c] <= 1'b1;
          ctl_rd_err_set[c] = 1'b0;
          ctl_wr_err_set[c] = 1'b0;
        end
      end

      // PRESENTATION
      // New ops are logged when first presented, which is program order.
      if (op_valid && !presented) begin
        presented = 1;
        if (op.ctx == 0) begin
          automatic issue_t issue;
          automatic logic [7:0] mask = op.op.hdr.wait_mask;
          if (op.start != 0)
            fail($sformatf("unit %0d: first issue with start %0d", UNIT, op.start));
          for (int w = 0; w < NUM_UNITS; w++) begin
            if (mask[w] && (open_snap[op.cls][w] != 0)) begin
              fail($sformatf(
                   "unit %0d: class %0d op %0d issued while unit %0d is busy",
                   UNIT,
                   op.cls,
                   get(
                       op.op, TB_TAG, 2
                   ),
                   w
                   ));
            end
          end
          if (op.cls == CLS_TRAIN) begin
            for (int w = 0; w < NUM_UNITS; w++) begin
              if (stopped_snap[0][w] != 0) begin
                fail($sformatf(
                     "unit %0d: new training op while unit %0d holds a stopped one", UNIT, w));
              end
            end
          end
          open_ops[op.cls][UNIT]++;
          issue.unit = UNIT;
          issue.tag = get(op.op, TB_TAG, 2);
          issue.mem_offset = ENGINE ? get(op.op, 8, 8) : 0;
          issue.cycle = cycle;
          issue.store_entry = -1;
          log_issue(op.cls, issue);
          if (ENGINE && op.op[33]) fail("DMA op reached the unit with the argument flag set");
        end else begin
          if (op.cls != CLS_TRAIN) fail($sformatf("unit %0d: reissue of an inference op", UNIT));
          if (stopped_ops[0][UNIT] == 0) fail($sformatf("unit %0d: reissue without a stop", UNIT));
          else stopped_ops[0][UNIT]--;
          reissues++;
          reissue_log.push_back('{unit: UNIT, tag: get(op.op, TB_TAG, 2), start: op.start,
                                cycle: cycle});
        end
        if ((32'(op.win_base) != exp_win_base[op.cls]) ||
            (32'(op.win_limit) != exp_win_limit[op.cls])) begin
          fail($sformatf(
               "unit %0d: window %0d..%0d, expected %0d..%0d",
               UNIT,
               op.win_base,
               op.win_limit,
               exp_win_base[op.cls],
               exp_win_limit[op.cls]
               ));
        end
      end

      // ACCEPT
      if ((phase == PH_IDLE) && op_valid && op_ready) begin
        presented = 0;
        line      = op.op;
        cls       = op.cls;
        total     = get(line, TB_WU_TOTAL, 2);
        wu_cycles = get(line, TB_WU_CYCLES, 2);
        behave    = line[TB_BEHAVE*8+:8];
        err_at    = get(line, TB_ERR_AT, 1);
        err_code  = line[TB_ERR_CODE*8+:8];
        store     = (UNIT == UNIT_ST);
        if (ENGINE && ((UNIT == UNIT_ST) != line[24])) fail("DMA op sent to the wrong engine");
        if (wu_cycles == 0) wu_cycles = 1;
        if (op.ctx == 0) begin
          token = next_token;
          next_token = (next_token == 255) ? 1 : next_token + 1;
          serial = next_serial++;
          recs[token] = '{
              serial: serial,
              cls: cls,
              tag: get(line, TB_TAG, 2),
              total: total,
              next: 0
          };
          wu = 0;
        end else begin
          token = op.ctx;
          if (!recs.exists(token)) begin
            fail($sformatf("unit %0d: unknown context %0d", UNIT, token));
          end else begin
            serial = recs[token].serial;
            if (recs[token].next != op.start) begin
              fail($sformatf(
                   "unit %0d: resumed at %0d, stopped at %0d", UNIT, op.start, recs[token].next));
            end
            if (recs[token].tag != get(line, TB_TAG, 2)) fail("resumed op is another op");
          end
          wu = op.start;
          reissue_accept_cycle[UNIT] = cycle;
        end
        phase = PH_START;
        timer = ENGINE ? resolve_cycles : 1;
      end else if ((phase == PH_START) && (timer > 1)) begin
        timer--;
      end else if (phase == PH_START) begin
        // An op stopped before its first work unit answers at its own start.
        if (stop_seen() && chance(stop_early_pct)) begin
          respond(RSP_STOPPED, ERR_NONE, 1'b0, !store && ENGINE);
        end else begin
          timer = wu_cycles;
          phase = PH_WU;
        end
      end else if (phase == PH_WU) begin
        timer--;
        if (timer == 0) begin
          automatic longint unsigned key = (serial << 16) | longint'(wu);
          automatic bit fails = (behave[BEH_ERROR] || behave[BEH_RD_ERR]) && (wu == err_at);
          if (fails) begin
            if (behave[BEH_RD_ERR]) rd_err[cls] <= 1'b1;
            respond(RSP_ERROR, err_e'(err_code), 1'b0, 1'b0);
          end else begin
            if (wu_seen.exists(key))
              fail($sformatf("unit %0d: work unit %0d done twice", UNIT, wu));
            wu_seen[key] = 1;
            wu_exec[cls]++;
            wu_pulse <= 1'b1;
            if (store) begin
              burst_t b;
              b.cls = cls;
              b.due = cycle + b_lat_min + rand_below(b_lat_max - b_lat_min + 1);
              b.err = behave[BEH_WR_ERR] && (wu == err_at);
              b.serial = serial;
              if ((bursts.size() != 0) && (bursts[$].due > b.due)) b.due = bursts[$].due;
              bursts.push_back(b);
              wr_pending[cls] <= 1'b1;
              if ((cls == 0) && line[32]) begin
                dirty_valid <= 1'b1;
                dirty_entry <= 6'(get(line, 5, 1));
              end
            end else if (UNIT == UNIT_LD) begin
              burst_t b;
              b.cls = cls;
              b.due = cycle + rd_lat_min + rand_below(rd_lat_max - rd_lat_min + 1);
              b.err = 0;
              b.serial = serial;
              if ((reads.size() != 0) && (reads[$].due > b.due)) b.due = reads[$].due;
              reads.push_back(b);
              rd_pending[cls] <= 1'b1;
            end
            wu++;
            if (wu >= total) begin
              respond(RSP_DONE, ERR_NONE, behave[BEH_SAT],
                      (store && !dma_early_done) || (UNIT == UNIT_LD));
            end else if (stop_seen()) begin
              respond(RSP_STOPPED, ERR_NONE, 1'b0, UNIT == UNIT_LD);
            end else begin
              timer = wu_cycles;
            end
          end
        end
      end

      // ANSWERS, in op order
      if ((answers.size() != 0) && (!answers[0].wait_data || ((bursts_of(
              answers[0].serial
          ) == 0) && (reads_of(
              answers[0].serial
          ) == 0)))) begin
        automatic answer_t a = answers.pop_front();
        rsp_valid  <= 1'b1;
        rsp.status <= a.status;
        rsp.next   <= 32'(a.next);
        rsp.ctx    <= 8'(a.token);
        rsp.err    <= a.err;
        rsp.sat    <= a.sat;
        rsp_is_done = (a.status != RSP_STOPPED);
        rsp_cls     = a.cls;
      end
      for (int c = 0; c < 2; c++) if (!holds_class(c)) failed[c] = 0;

      if ((phase == PH_IDLE) && (answers.size() < DEPTH)) begin
        op_ready <= chance(unit_ready_pct);
      end else begin
        op_ready <= 1'b0;
      end
      busy <= (phase != PH_IDLE) || (answers.size() != 0);
    end
  end

  // Only the DMA engines report class status.
  if (!ENGINE) begin : g_no_dma
    logic unused_dma;
    assign unused_dma = ^{flag_clear};
  end

endmodule
