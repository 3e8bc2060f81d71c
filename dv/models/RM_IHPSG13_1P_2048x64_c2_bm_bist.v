module RM_IHPSG13_1P_2048x64_c2_bm_bist (
    input             A_CLK,
    input             A_MEN,
    input             A_WEN,
    input             A_REN,
    input      [10:0] A_ADDR,
    input      [63:0] A_DIN,
    input             A_DLY,
    output reg [63:0] A_DOUT,
    input      [63:0] A_BM,
    input             A_BIST_CLK,
    input             A_BIST_EN,
    input             A_BIST_MEN,
    input             A_BIST_WEN,
    input             A_BIST_REN,
    input      [10:0] A_BIST_ADDR,
    input      [63:0] A_BIST_DIN,
    input      [63:0] A_BIST_BM
);

  localparam WORDS = 2048;

  reg  [63:0] storage                                            [0:WORDS-1];

  // test mode takes every pin from the bist side, clock included
  wire        clock = A_BIST_EN ? A_BIST_CLK : A_CLK;
  wire        enable = A_BIST_EN ? A_BIST_MEN : A_MEN;
  wire        write = A_BIST_EN ? A_BIST_WEN : A_WEN;
  wire        read = A_BIST_EN ? A_BIST_REN : A_REN;
  wire [10:0] address = A_BIST_EN ? A_BIST_ADDR : A_ADDR;
  wire [63:0] din = A_BIST_EN ? A_BIST_DIN : A_DIN;
  wire [63:0] mask = A_BIST_EN ? A_BIST_BM : A_BM;

  wire [63:0] merged = (storage[address] & ~mask) | (din & mask);

  // a write with read enable is a write-through, the output shows the merged word
  always @(posedge clock) begin
    if (enable && write) begin
      storage[address] <= merged;
      if (read) A_DOUT <= merged;
    end else if (enable && read) begin
      A_DOUT <= storage[address];
    end
  end

  task flip_bit(input integer addr, input integer bit_index);
    begin
      if (addr < 0 || addr >= WORDS || bit_index < 0 || bit_index >= 64)
        $error("flip_bit: word %0d bit %0d outside 2048x64", addr, bit_index);
      else storage[addr][bit_index] = ~storage[addr][bit_index];
    end
  endtask

  function [63:0] peek(input [10:0] addr);
    peek = storage[addr];
  endfunction

endmodule
