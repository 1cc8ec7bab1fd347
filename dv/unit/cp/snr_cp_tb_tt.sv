// Behavioural tensor version table: programming, pin, commit and discard.
module snr_cp_tb_tt
  import snr_pkg::*;
  import snr_cp_tb_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             prog_valid,
    input  tt_prog_t                         prog,
    output logic                             prog_done,
    output tt_prog_status_e                  prog_status,
    input  logic            [    AXI_AW-1:0] ring_base  [2],
    input  logic            [    AXI_AW-1:0] ring_bytes [2],
    input  logic                             pin,
    input  logic                             commit,
    input  logic                             discard,
    output logic            [TT_ENTRIES-1:0] committed,
    output logic            [TT_ENTRIES-1:0] dirty,
    input  logic                             dirty_valid,
    input  logic            [           5:0] dirty_entry
);

  int unsigned                  countdown;
  tt_prog_t                     cmd;
  logic        [TT_ENTRIES-1:0] pinned;

  function automatic bit overlaps(input longint unsigned a, input longint unsigned a_len,
                                  input longint unsigned b, input longint unsigned b_len);
    return (a < b + b_len) && (b < a + a_len);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      countdown = 0;
      prog_done   <= 1'b0;
      prog_status <= TT_PROG_OK;
      committed   <= '0;
      dirty       <= '0;
      pinned = '0;
    end else begin
      automatic logic [TT_ENTRIES-1:0] committed_d = committed;
      automatic logic [TT_ENTRIES-1:0] dirty_d = dirty;
      prog_done <= 1'b0;
      if (prog_valid) begin
        if (countdown != 0) fail("table command while one is pending");
        cmd = prog;
        countdown = 3;
      end else if (countdown != 0) begin
        countdown--;
        if (countdown == 0) begin
          automatic tt_prog_status_e st = TT_PROG_OK;
          if (cmd.kind == TT_KIND_INVALID) begin
            st = TT_PROG_OK;
          end else if ((cmd.base0[5:0] != 0) || (cmd.size == 0) || (cmd.size[5:0] != 0)) begin
            st = TT_PROG_BAD;
          end else begin
            for (int c = 0; c < 2; c++) begin
              if (overlaps(
                      64'(cmd.base0), 64'(cmd.size), 64'(ring_base[c]), 64'(ring_bytes[c])
                  )) begin
                st = TT_PROG_OVERLAP;
              end
            end
          end
          prog_done   <= 1'b1;
          prog_status <= st;
          if (st == TT_PROG_OK) begin
            committed_d[cmd.index] = 1'b0;
            dirty_d[cmd.index] = 1'b0;
          end
        end
      end
      if (commit && discard) fail("commit and discard in one cycle");
      if (commit) begin
        for (int u = 0; u < NUM_UNITS; u++) begin
          if (open_ops[0][u] != 0) fail($sformatf("commit with training unit %0d open", u));
        end
        committed_d = committed_d ^ dirty_d;
        dirty_d = '0;
        commit_cycles.push_back(cycle);
      end
      if (discard) begin
        dirty_d = '0;
        discard_cycles.push_back(cycle);
      end
      if (dirty_valid) dirty_d[dirty_entry] = 1'b1;
      if (pin) begin
        pinned = committed;
        pin_cycles.push_back(cycle);
      end
      committed <= committed_d;
      dirty <= dirty_d;
    end
  end

endmodule
