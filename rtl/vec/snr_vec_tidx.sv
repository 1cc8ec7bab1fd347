// Function table lookup: entry address, interpolation fraction and range policy.
module snr_vec_tidx
  import snr_pkg::*;
  import snr_vec_pkg::*;
(
    input  logic            clk,
    input  logic            en,
    input  q_t              x,
    input  tbl_hdr_t        hdr,
    output logic     [ 5:0] ram_addr,  // for the read issued in this cycle
    output logic     [24:0] frac_q,    // aligned with the read data
    output tbl_ovr_e        ovr_q,
    output q_t              x_q
);

  // OFFSET
  logic signed [32:0] offset_s1;
  q_t                 x_s1;

  always_ff @(posedge clk) begin
    if (en) begin
      offset_s1 <= 33'(x) - 33'(signed'(hdr.x0));
      x_s1      <= x;
    end
  end

  // SEGMENT
  logic signed [32:0] index;
  logic        [24:0] frac_in;
  logic        [24:0] seg_width;
  logic               below;
  logic               above;
  logic        [ 1:0] policy;
  logic        [ 5:0] addr;
  logic        [24:0] frac;
  tbl_ovr_e           ovr;

  always_comb begin
    index     = offset_s1 >>> hdr.shift;
    seg_width = 25'd1 << hdr.shift;
    frac_in   = offset_s1[24:0] & (seg_width - 25'd1);
    below     = offset_s1[32];
    above     = !below && ((index[32:7] != '0) || (index[6:0] >= hdr.count));
    policy    = below ? hdr.below : hdr.above;
    addr      = index[5:0];
    frac      = frac_in;
    ovr       = OVR_NONE;

    // Clamp reads entry 0 with no slope, or the last entry with a full
    // segment of slope, which gives v + d exactly.
    if (below || above) begin
      case (policy)
        2'd0: begin
          addr = below ? 6'd0 : 6'(hdr.count - 7'd1);
          frac = below ? 25'd0 : seg_width;
        end
        2'd1:    ovr = OVR_ZERO;
        default: ovr = OVR_IDENT;
      endcase
    end
  end

  assign ram_addr = addr;

  always_ff @(posedge clk) begin
    if (en) begin
      frac_q <= frac;
      ovr_q  <= ovr;
      x_q    <= x_s1;
    end
  end

endmodule
