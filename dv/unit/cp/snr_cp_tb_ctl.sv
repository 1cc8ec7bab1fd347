// Behavioural DMA control port: descriptor fetch, program preload and status write-back.
module snr_cp_tb_ctl
  import snr_pkg::*;
  import snr_cp_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         ctl_valid,
    output logic         ctl_ready,
    input  dma_ctl_req_t ctl,
    output logic         rsp_valid,
    output dma_ctl_rsp_t rsp
);

  bit              busy;
  dma_ctl_req_t    req;
  longint unsigned due;

  function automatic bit fails(input longint unsigned addr);
    foreach (ctl_fail_addr[i]) begin
      if ((ctl_fail_addr[i] >> 6) == (addr >> 6)) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy = 0;
      ctl_ready <= 1'b0;
      rsp_valid <= 1'b0;
      rsp       <= '0;
    end else begin
      rsp_valid <= 1'b0;
      if (!busy) begin
        if (ctl_valid && ctl_ready) begin
          busy = 1;
          req  = ctl;
          due  = cycle + ctl_lat_min + rand_below(ctl_lat_max - ctl_lat_min + 1);
          ctl_ready <= 1'b0;
        end else begin
          ctl_ready <= chance(ctl_ready_pct);
        end
      end else if (cycle >= due) begin
        automatic
        bit
        err = fails(
            64'(req.addr)
        ) || (ctl_fail_status && (req.kind == CTL_STATUS_WRITE));
        busy = 0;
        rsp_valid <= 1'b1;
        rsp.error <= err;
        if (err && (req.kind == CTL_STATUS_WRITE)) ctl_wr_err_set[req.cls] = 1'b1;
        else if (err) ctl_rd_err_set[req.cls] = 1'b1;
        rsp.data <= '0;
        case (req.kind)
          CTL_DESC_FETCH: begin
            if (req.addr[5:0] != 0) fail("descriptor fetch not 64-byte aligned");
            rsp.data <= mem_read(64'(req.addr));
          end
          CTL_STATUS_WRITE: begin
            status_t st;
            if (req.addr[5:0] != 6'd56) fail("status write not at byte 56 of a descriptor");
            if (!err) mem_write32(64'(req.addr), req.data);
            st.cls   = req.cls;
            st.addr  = 64'(req.addr);
            st.data  = req.data;
            st.error = err;
            st.cycle = cycle;
            status_log.push_back(st);
            drop_stopped(req.cls);
          end
          CTL_PRELOAD: begin
            if (!err) begin
              for (int i = 0; i < int'(req.lines); i++) begin
                spad_lines[int'(req.line)+i] = mem_read(64'(req.addr) + 64 * i);
              end
            end
          end
          default: fail("unknown control request");
        endcase
      end
    end
  end

endmodule
