// Function table store: bank state per class, image loading, and the reciprocal and rsqrt RAMs.
module snr_vec_tables
  import snr_pkg::*;
  import snr_vec_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // table load op
    input logic load_begin,  // the shadow bank turns invalid
    input logic load_start,
    input logic cls,
    input logic [1:0] table_id,
    input logic [31:0] image_line,
    input logic [15:0] win_limit,
    output logic [6:0] image_lines,  // lines the read side may fetch
    input logic line_full,
    input logic [LINE_BITS-1:0] line,
    output logic line_free,
    output logic load_done,
    output err_e load_err,
    // lane copies of exp and GELU
    output logic tw_exp,
    output logic tw_gelu,
    output logic [7:0] tw_addr,
    output logic [127:0] tw_data,
    // images latched by the op in flight
    input logic [NUM_TABLES-1:0] lat_bank,
    output tbl_hdr_t [NUM_TABLES-1:0] hdr,
    output logic [NUM_TABLES-1:0][1:0] ram_base,
    // reciprocal and rsqrt reads
    input logic norm_ce,
    input logic norm_rsqrt,
    input logic [5:0] norm_addr,
    output logic [63:0] norm_rdata,
    // bank state
    output logic [1:0][NUM_TABLES-1:0][1:0] valid,  // class, table, bank
    output logic [1:0][NUM_TABLES-1:0] active,  // class, table
    output logic [23:0] status
);

  typedef enum logic [2:0] {
    T_IDLE,
    T_HEADER,
    T_ENTRY,
    T_COMMIT,
    T_DONE
  } load_state_e;

  // BANK STATE
  tbl_hdr_t    [ 1:0][           1:0][NUM_TABLES-1:0] hdr_q;  // class, bank, table
  logic        [ 1:0][NUM_TABLES-1:0][           1:0] valid_q;
  logic        [ 1:0][NUM_TABLES-1:0]                 active_q;
  logic                                               shadow_q;

  load_state_e                                        state_q;
  tbl_hdr_t                                           hdr_new_q;
  logic        [ 3:0]                                 line_index_q;
  logic        [ 2:0]                                 slot_q;
  err_e                                               err_q;

  // HEADER CHECK
  logic                                               gelu;
  logic        [ 7:0]                                 id_field;
  logic        [ 7:0]                                 count_field;
  logic        [ 7:0]                                 shift_field;
  logic        [ 7:0]                                 below_field;
  logic        [ 7:0]                                 above_field;
  logic                                               header_ok;
  logic        [ 4:0]                                 lines_needed;
  logic        [33:0]                                 image_end;
  logic                                               window_ok;

  assign gelu = (table_id == 2'(TBL_GELU));
  assign id_field = line[39:32];
  assign count_field = line[47:40];
  assign shift_field = line[55:48];
  assign below_field = line[63:56];
  assign above_field = line[71:64];
  assign header_ok   = (line[31:0] == TABLE_MAGIC) && (id_field == 8'(table_id)) &&
                       (count_field != '0) && (count_field <= 8'(TABLE_MAX_ENTRIES)) &&
                       (shift_field <= 8'd24) && (below_field <= 8'd2) && (above_field <= 8'd2);
  assign lines_needed = gelu ? 5'((count_field + 8'd3) >> 2) : 5'((count_field + 8'd7) >> 3);
  assign image_end = 34'(image_line) + 34'd1 + 34'(lines_needed);
  assign window_ok = (image_end <= 34'(win_limit));

  // ENTRY WRITES
  // One entry a cycle. exp and GELU go to every lane copy at once.
  logic [6:0] entry_index;
  logic       entry_last;
  logic       slot_last;
  logic       writing;

  assign entry_index = gelu ? 7'({line_index_q, slot_q[1:0]}) : {line_index_q, slot_q};
  assign entry_last  = ((entry_index + 7'd1) == hdr_new_q.count);
  assign slot_last   = gelu ? (slot_q[1:0] == 2'd3) : (slot_q == 3'd7);
  assign writing     = (state_q == T_ENTRY) && line_full;

  assign tw_addr     = {cls, shadow_q, entry_index[5:0]};
  assign tw_data     = gelu ? line[128*slot_q[1:0]+:128] : {64'd0, line[64*slot_q+:64]};
  assign tw_exp      = writing && (table_id == 2'(TBL_EXP));
  assign tw_gelu     = writing && gelu;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= T_IDLE;
      valid_q      <= '0;
      active_q     <= '0;
      shadow_q     <= 1'b0;
      image_lines  <= '0;
      line_index_q <= '0;
      slot_q       <= '0;
      err_q        <= ERR_NONE;
    end else begin
      if (load_begin) begin
        shadow_q <= !active_q[cls][table_id];
        valid_q[cls][table_id][!active_q[cls][table_id]] <= 1'b0;
      end
      case (state_q)
        T_IDLE: begin
          if (load_start) begin
            state_q      <= T_HEADER;
            image_lines  <= 7'd1;
            line_index_q <= '0;
            slot_q       <= '0;
            err_q        <= ERR_NONE;
          end
        end
        T_HEADER: begin
          if (line_full) begin
            if (!header_ok) begin
              err_q   <= ERR_BAD_TABLE;
              state_q <= T_DONE;
            end else if (!window_ok) begin
              err_q   <= ERR_WINDOW;
              state_q <= T_DONE;
            end else begin
              image_lines <= 7'd1 + 7'(lines_needed);
              state_q     <= T_ENTRY;
            end
          end
        end
        T_ENTRY: begin
          if (writing) begin
            slot_q <= slot_q + 3'd1;
            if (entry_last || slot_last) begin
              slot_q       <= '0;
              line_index_q <= line_index_q + 4'd1;
            end
            if (entry_last) begin
              state_q <= T_COMMIT;
            end
          end
        end
        T_COMMIT: begin
          valid_q[cls][table_id][shadow_q] <= 1'b1;
          active_q[cls][table_id]          <= shadow_q;
          state_q                          <= T_DONE;
        end
        T_DONE: begin
          if (load_start) begin
            state_q      <= T_HEADER;
            image_lines  <= 7'd1;
            line_index_q <= '0;
            slot_q       <= '0;
            err_q        <= ERR_NONE;
          end
        end
        default: state_q <= T_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == T_HEADER) && line_full) begin
      hdr_new_q <= '{
          x0: line[127:96],
          shift: shift_field[4:0],
          count: count_field[6:0],
          below: below_field[1:0],
          above: above_field[1:0]
      };
    end
    if (state_q == T_COMMIT) begin
      hdr_q[cls][shadow_q][table_id] <= hdr_new_q;
    end
  end

  assign line_free = ((state_q == T_HEADER) && line_full) || (writing && (entry_last || slot_last));
  assign load_done = (state_q == T_DONE);
  assign load_err = err_q;

  // RECIPROCAL AND RSQRT RAMS
  logic [63:0] recip_rdata;
  logic [63:0] rsqrt_rdata;
  logic        recip_we;
  logic        rsqrt_we;

  assign recip_we = writing && (table_id == 2'(TBL_RECIP));
  assign rsqrt_we = writing && (table_id == 2'(TBL_RSQRT));

  snr_ram_sp #(
      .DEPTH(1 << TBL_ADDR_W),
      .WIDTH(64)
  ) u_recip_ram (
      .clk  (clk),
      .ce   (recip_we || (norm_ce && !norm_rsqrt)),
      .we   (recip_we),
      .addr (recip_we ? tw_addr : {ram_base[TBL_RECIP], norm_addr}),
      .wdata(tw_data[63:0]),
      .rdata(recip_rdata)
  );

  snr_ram_sp #(
      .DEPTH(1 << TBL_ADDR_W),
      .WIDTH(64)
  ) u_rsqrt_ram (
      .clk  (clk),
      .ce   (rsqrt_we || (norm_ce && norm_rsqrt)),
      .we   (rsqrt_we),
      .addr (rsqrt_we ? tw_addr : {ram_base[TBL_RSQRT], norm_addr}),
      .wdata(tw_data[63:0]),
      .rdata(rsqrt_rdata)
  );

  assign norm_rdata = norm_rsqrt ? rsqrt_rdata : recip_rdata;

  // LATCHED IMAGES
  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      hdr[t]      = hdr_q[cls][lat_bank[t]][t];
      ram_base[t] = {cls, lat_bank[t]};
    end
  end

  // STATUS
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        status[3*(4*c+t)+:3] = {active_q[c][t], valid_q[c][t][1], valid_q[c][t][0]};
      end
    end
  end

  assign valid  = valid_q;
  assign active = active_q;

  logic unused;
  assign unused = ^{line[95:72]};

endmodule
