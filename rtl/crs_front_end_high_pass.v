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

  localparam signed [ACC_W+1:0] ACC_MAX = {3'b000, {(ACC_W - 1) {1'b1}}};
  localparam signed [ACC_W+1:0] ACC_MIN = {3'b111, {(ACC_W - 1) {1'b0}}};

  wire signed [SAMPLE_W-1:0] x_new = x_now;
  wire signed [SAMPLE_W-1:0] x_old = x_prev;
  wire signed [ACC_W-1:0] acc_old = acc;

  // A restart gives a zero step from a zero accumulator, so its zero result is picked after the
  // sum and the state check is off the adder.
  wire signed [SAMPLE_W:0] x_step = {x_new[SAMPLE_W-1], x_new} - {x_old[SAMPLE_W-1], x_old};
  wire signed [ACC_W-1:0] acc_leak = acc_old >>> hp_shift;
  wire signed [ACC_W+1:0] acc_sum = {{2{acc_old[ACC_W-1]}}, acc_old} -
      {{2{acc_leak[ACC_W-1]}}, acc_leak} + {{(ACC_W - SAMPLE_W - 7) {x_step[SAMPLE_W]}}, x_step, 8'd0};

  // saturation, the sum is out of range when its three top bits differ
  wire acc_high = !acc_sum[ACC_W+1] && (acc_sum[ACC_W:ACC_W-1] != 2'b00);
  wire acc_low = acc_sum[ACC_W+1] && (acc_sum[ACC_W:ACC_W-1] != 2'b11);

  assign acc_next = restart ? {ACC_W{1'b0}} :
                    acc_high ? ACC_MAX[ACC_W-1:0] :
                    acc_low ? ACC_MIN[ACC_W-1:0] :
                    acc_sum[ACC_W-1:0];

endmodule
