`include "crs_defs.vh"

module crs_front_end_high_pass (
    input  [`CRS_SAMPLE_W-1:0] x_now,
    input  [`CRS_SAMPLE_W-1:0] x_prev,
    input  [             24-1:0] acc,
    input  [                3:0] hp_shift,
    input                        restart,
    output [             24-1:0] acc_next
);

  localparam SAMPLE_W = `CRS_SAMPLE_W;
  localparam ACC_W = 24;

  localparam SUM_W = ACC_W + 2;
  localparam LOW_W = 8;
  localparam BLOCK_W = (SUM_W - LOW_W) / 2;

  localparam signed [ACC_W+1:0] ACC_MAX = {3'b000, {(ACC_W - 1) {1'b1}}};
  localparam signed [ACC_W+1:0] ACC_MIN = {3'b111, {(ACC_W - 1) {1'b0}}};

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

  wire signed [SAMPLE_W-1:0] x_new = x_now;
  wire signed [SAMPLE_W-1:0] x_old = x_prev;
  wire signed [ACC_W-1:0] acc_old = acc;

  // A restart gives a zero step from a zero accumulator, so its zero result is picked after the
  // sum and the state check is off the adder.
  wire signed [SAMPLE_W:0] x_step = {x_new[SAMPLE_W-1], x_new} - {x_old[SAMPLE_W-1], x_old};
  wire signed [ACC_W-1:0] acc_leak = acc_old >>> hp_shift;

  wire [SUM_W-1:0] term_acc = {{2{acc_old[ACC_W-1]}}, acc_old};
  wire [SUM_W-1:0] term_leak = ~{{2{acc_leak[ACC_W-1]}}, acc_leak};
  wire [SUM_W-1:0] term_step = {{(ACC_W - SAMPLE_W - 7) {x_step[SAMPLE_W]}}, x_step, 8'd0};

  // carry-save row, whose carry into bit 0 completes the subtraction of the leak
  wire [SUM_W-1:0] row_sum = term_acc ^ term_leak ^ term_step;
  wire [SUM_W-1:0] row_carry = {
    (term_acc[SUM_W-2:0] & term_leak[SUM_W-2:0]) | (term_acc[SUM_W-2:0] & term_step[SUM_W-2:0]) |
        (term_leak[SUM_W-2:0] & term_step[SUM_W-2:0]),
    1'b1
  };

  // The sum is formed in three blocks that add at once. An upper block flips its bits above a run
  // of propagates when the carry from below comes, so the loop waits for one block and two carry
  // gates instead of the whole carry chain. The flip is written as logic, not as a second adder,
  // because synthesis would otherwise share the two adders and rebuild the long chain.
  wire [LOW_W:0] low_sum = {1'b0, row_sum[LOW_W-1:0]} + {1'b0, row_carry[LOW_W-1:0]};

  wire [BLOCK_W:0] mid_sum = {1'b0, row_sum[LOW_W+:BLOCK_W]} + {1'b0, row_carry[LOW_W+:BLOCK_W]};
  wire [BLOCK_W-1:0] mid_propagate = row_sum[LOW_W+:BLOCK_W] ^ row_carry[LOW_W+:BLOCK_W];
  wire [BLOCK_W-1:0] mid_flip = lower_all_set(mid_propagate) & {BLOCK_W{low_sum[LOW_W]}};
  wire mid_carry = mid_sum[BLOCK_W] | (low_sum[LOW_W] & (&mid_propagate));

  wire [BLOCK_W-1:0] high_sum = row_sum[SUM_W-1-:BLOCK_W] + row_carry[SUM_W-1-:BLOCK_W];
  wire [BLOCK_W-1:0] high_propagate = row_sum[SUM_W-1-:BLOCK_W] ^ row_carry[SUM_W-1-:BLOCK_W];
  wire [BLOCK_W-1:0] high_flip = lower_all_set(high_propagate) & {BLOCK_W{mid_carry}};

  wire [SUM_W-1:0] acc_sum = {
    high_sum ^ high_flip, mid_sum[BLOCK_W-1:0] ^ mid_flip, low_sum[LOW_W-1:0]
  };

  // saturation, the sum is out of range when its three top bits differ
  wire acc_high = !acc_sum[ACC_W+1] && (acc_sum[ACC_W:ACC_W-1] != 2'b00);
  wire acc_low = acc_sum[ACC_W+1] && (acc_sum[ACC_W:ACC_W-1] != 2'b11);

  assign acc_next = restart ? {ACC_W{1'b0}} :
                    acc_high ? ACC_MAX[ACC_W-1:0] :
                    acc_low ? ACC_MIN[ACC_W-1:0] :
                    acc_sum[ACC_W-1:0];

endmodule
