// Behavioural model of the ASAP7 fakeram7_256x256 single-port macro.
`timescale 1ns / 1ps
module fakeram7_256x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  7:0] addr_in,
    input      [255:0] wd_in,
    output reg [255:0] rd_out
);

  reg     [255:0] mem  [0:255];
  integer         word;

  // An unknown enable, or an unknown address of an enabled access, spoils
  // every word. The read data is X except in the cycle after a read, because
  // the RAM wrapper must hold it itself.
  always @(posedge clk) begin
    if ((ce_in === 1'bx) || (ce_in && ((we_in === 1'bx) || (^addr_in === 1'bx)))) begin
      for (word = 0; word < 256; word = word + 1) begin
        mem[word] <= {256{1'bx}};
      end
      rd_out <= {256{1'bx}};
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {256{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {256{1'bx}};
    end
  end

endmodule
