`include "crs_defs.vh"

module crs_front_end_ms_update (
    // the two low bits of the shift are read with the difference
    // verilator lint_off UNUSEDSIGNAL
    input  [`CRS_MS_W+1+`CRS_MS_W*2+4-1:0] fields,
    // verilator lint_on UNUSEDSIGNAL
    output [             `CRS_MS_W*3-1:0] next
);

  localparam MS_W = `CRS_MS_W;
  localparam DIFF_W = MS_W + 2;
  localparam HELD_DIFF_W = DIFF_W - 1;
  localparam BLOCK_W = 11;
  localparam LOW_W = MS_W - 2 * BLOCK_W;

  // bit j is set when every bit below j is set
  function [BLOCK_W-1:0] lower_all_set;
    input [BLOCK_W-1:0] bits;
    integer index;
    reg run;
    reg [BLOCK_W-1:0] mask;
    begin
      run = 1'b1;
      mask = {BLOCK_W{1'b0}};
      for (index = 0; index < BLOCK_W; index = index + 1) begin
        mask[index] = run;
        run = run & bits[index];
      end
      lower_all_set = mask;
    end
  endfunction

  wire [HELD_DIFF_W-1:0] diff_held = fields[HELD_DIFF_W+MS_W+4+MS_W-1-:HELD_DIFF_W];
  wire [MS_W-1:0] ms = fields[MS_W+4+MS_W-1-:MS_W];
  wire [1:0] ms_shift_high = fields[MS_W+2+:2];
  wire [MS_W-1:0] ms_min = fields[MS_W-1:0];

  // verilator lint_off UNUSEDSIGNAL
  // the updated mean square lies between the old value and the new square, so 32 bits hold the sum
  wire signed [DIFF_W-1:0] diff_step = $signed({diff_held[HELD_DIFF_W-1], diff_held}) >>>
      {ms_shift_high, 2'b00};
  // verilator lint_on UNUSEDSIGNAL

  wire [MS_W-1:0] step = diff_step[MS_W-1:0];

  // The sum is formed in three blocks that add at once, and an upper block flips its bits above a
  // run of propagates when the carry from below comes. The flip is written as logic, not as a
  // second adder, because synthesis would otherwise share the two and rebuild the long chain.
  wire [LOW_W:0] low_sum = {1'b0, ms[LOW_W-1:0]} + {1'b0, step[LOW_W-1:0]};

  wire [BLOCK_W:0] mid_sum = {1'b0, ms[LOW_W+:BLOCK_W]} + {1'b0, step[LOW_W+:BLOCK_W]};
  wire [BLOCK_W-1:0] mid_propagate = ms[LOW_W+:BLOCK_W] ^ step[LOW_W+:BLOCK_W];
  wire [BLOCK_W-1:0] mid_flip = lower_all_set(mid_propagate) & {BLOCK_W{low_sum[LOW_W]}};
  wire mid_carry = mid_sum[BLOCK_W] | (low_sum[LOW_W] & (&mid_propagate));

  wire [BLOCK_W-1:0] high_sum = ms[MS_W-1-:BLOCK_W] + step[MS_W-1-:BLOCK_W];
  wire [BLOCK_W-1:0] high_propagate = ms[MS_W-1-:BLOCK_W] ^ step[MS_W-1-:BLOCK_W];
  wire [BLOCK_W-1:0] high_flip = lower_all_set(high_propagate) & {BLOCK_W{mid_carry}};

  wire [MS_W-1:0] ms_next = {
    high_sum ^ high_flip, mid_sum[BLOCK_W-1:0] ^ mid_flip, low_sum[LOW_W-1:0]
  };

  assign next = {ms_next, ms, ms_min};

endmodule
