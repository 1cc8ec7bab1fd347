// Behavioural model of the ASAP7 fakeregfile register files, one read and one write port.
`timescale 1ns / 1ps
module fakeregfile_model #(
    parameter integer WORDS  = 32,
    parameter integer BITS   = 46,
    parameter integer ADDR_W = 5
) (
    input                   rclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [  BITS-1:0] rdata_out,
    input                   wclk,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [  BITS-1:0] wdata_in,
    input      [  BITS-1:0] wmask_in
);

  reg     [BITS-1:0] mem  [0:WORDS-1];
  integer            word;

  // WRITE PORT
  // Enables are active high and a mask bit of one writes its data bit. An
  // unknown enable, or an unknown address with the enable high, spoils every
  // word, because the write could have gone anywhere.
  always @(posedge wclk) begin
    if ((wen_in === 1'bx) || (wen_in && (^waddr_in === 1'bx))) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        mem[word] <= {BITS{1'bx}};
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // READ PORT
  // The read data is X except in the cycle after a read, and a read of the
  // word written at the same edge returns X. The wrapper must rely on
  // neither, so the model does not hide it.
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {BITS{1'bx}};
    end
  end

endmodule
