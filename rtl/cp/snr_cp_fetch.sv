// Scratchpad read port of the command processor, shared by both program contexts.
module snr_cp_fetch
  import snr_pkg::*;
  import snr_cp_pkg::*;
#(
    parameter int unsigned TAGS = 2 * OP_FIFO_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // CONTEXT REQUESTS
    input  logic       [           1:0] ctx_fetch_valid,
    input  spad_line_t                  ctx_fetch_line [2],
    input  logic       [OP_INDEX_W-1:0] ctx_fetch_index[2],
    input  logic       [           1:0] ctx_fetch_epoch,
    output logic       [           1:0] fetch_ctx_grant,

    // RESPONSES, ROUTED BY TAG
    output logic [           1:0] fetch_ctx_rsp_valid,
    output logic [ LINE_BITS-1:0] fetch_ctx_rsp_data,
    output logic [OP_INDEX_W-1:0] fetch_ctx_rsp_index,
    output logic                  fetch_ctx_rsp_epoch,

    // SCRATCHPAD PORT
    output logic                      cp_spad_req_valid,
    input  logic                      spad_cp_req_ready,
    output spad_req_t                 cp_spad_req,
    input  logic                      spad_cp_rsp_valid,
    input  logic      [LINE_BITS-1:0] spad_cp_rsp_data,

    // OBSERVATION
    output logic fetch_tag_ready
);

  typedef struct packed {
    job_class_e            cls;
    logic                  epoch;
    logic [OP_INDEX_W-1:0] index;
  } fetch_tag_t;

  logic                            req_valid_q;
  spad_line_t                      req_line_q;
  fetch_tag_t                      req_tag_q;
  logic                            req_fire;
  logic                            load;
  job_class_e                      pick;
  logic                            pick_infer;
  fetch_tag_t                      rsp_tag;
  logic                            tag_valid;
  logic       [$clog2(TAGS+1)-1:0] tag_count;

  // REQUEST REGISTER
  // Inference lines go first. A request is held until the scratchpad takes it.
  assign req_fire = req_valid_q && spad_cp_req_ready;
  assign pick_infer = ctx_fetch_valid[CLS_INFER];
  assign pick = pick_infer ? CLS_INFER : CLS_TRAIN;
  assign load = (!req_valid_q || req_fire) && (ctx_fetch_valid != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_line_q  <= '0;
      req_tag_q   <= '0;
    end else begin
      if (load) begin
        req_valid_q <= 1'b1;
        req_line_q <= pick_infer ? ctx_fetch_line[CLS_INFER] : ctx_fetch_line[CLS_TRAIN];
        req_tag_q <= '{
            cls: pick,
            epoch: ctx_fetch_epoch[pick],
            index: pick_infer ? ctx_fetch_index[CLS_INFER] : ctx_fetch_index[CLS_TRAIN]
        };
      end else if (req_fire) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_grant
    assign fetch_ctx_grant[c] = load && (pick == job_class_e'(c));
  end

  assign cp_spad_req_valid = req_valid_q;
  assign cp_spad_req = '{line: req_line_q, write: 1'b0, mask: '0, data: '0};

  // TAGS OF LINES IN FLIGHT
  // Read data returns in order, so a FIFO of tags matches each line to its
  // context whatever the scratchpad latency.
  snr_fifo #(
      .DEPTH(TAGS),
      .T    (fetch_tag_t)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_fire),
      .in_ready (fetch_tag_ready),
      .in_data  (req_tag_q),
      .out_valid(tag_valid),
      .out_ready(spad_cp_rsp_valid),
      .out_data (rsp_tag),
      .count    (tag_count)
  );

  for (genvar c = 0; c < 2; c++) begin : g_rsp
    assign fetch_ctx_rsp_valid[c] = spad_cp_rsp_valid && tag_valid && (rsp_tag.cls == job_class_e'(c));
  end
  assign fetch_ctx_rsp_data  = spad_cp_rsp_data;
  assign fetch_ctx_rsp_index = rsp_tag.index;
  assign fetch_ctx_rsp_epoch = rsp_tag.epoch;

  logic unused_tag_count;
  assign unused_tag_count = ^tag_count;

endmodule
