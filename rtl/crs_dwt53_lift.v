module crs_dwt53_lift #(
    parameter VAL_W = 16
) (
    // stage 2 controls, the level decoded a stage early
    input        level1,
    input        step24,
    input        push24,
    input        finish,
    input        pair1,
    input [ 1:0] push_pos,
    input [13:0] sample,

    // context words as read, zero where a word was not read
    input [4*VAL_W-1:0] word1,
    input [5*VAL_W-1:0] word24,
    input [6*VAL_W-1:0] word35,

    // new words and the coefficients of the step
    output [6*VAL_W-1:0] step_next,
    output [6*VAL_W-1:0] push_next,
    output [4*VAL_W-1:0] store_next,
    output [  VAL_W-1:0] detail,
    output [  VAL_W-1:0] low,
    output [  VAL_W+1:0] detail_wide,
    output [  VAL_W+1:0] low_wide
);

  // context words: even input, odd input, last detail, then the level's input queue
  localparam WORD35_W = 6 * VAL_W;
  localparam EVEN_LSB = 0;
  localparam ODD_LSB = VAL_W;
  localparam DETAIL_LSB = 2 * VAL_W;
  localparam QUEUE_LSB = 3 * VAL_W;
  localparam PREDICT_W = VAL_W + 3;
  localparam UPDATE_W = VAL_W + 4;

  wire        [ WORD35_W-1:0] step_word;
  wire        [ WORD35_W-1:0] push_word;
  wire signed [    VAL_W-1:0] even;
  wire signed [    VAL_W-1:0] odd;
  wire signed [    VAL_W-1:0] detail_prev;
  wire signed [    VAL_W-1:0] queue0;
  wire signed [    VAL_W-1:0] queue1;
  wire signed [    VAL_W-1:0] queue2;
  wire signed [    VAL_W-1:0] sample_ext;
  wire signed [    VAL_W+1:0] even_wide;
  wire signed [    VAL_W+1:0] odd_wide;
  wire signed [    VAL_W+1:0] right_wide;
  wire signed [    VAL_W-1:0] detail_left;

  // carry-save operands of the predict and the update
  wire                        pair_parity;
  wire        [PREDICT_W-1:0] predict_odd;
  wire        [PREDICT_W-1:0] predict_even;
  wire        [PREDICT_W-1:0] predict_right;
  wire        [PREDICT_W-1:0] predict_sum;
  wire        [PREDICT_W-2:0] predict_carry;
  // verilator lint_off UNUSEDSIGNAL
  // the low bits are the halving and the rounding, which the shifts drop
  wire        [PREDICT_W-1:0] detail_twice;
  wire        [ UPDATE_W-1:0] update_total;
  // verilator lint_on UNUSEDSIGNAL
  wire        [ UPDATE_W-1:0] update_even;
  wire        [ UPDATE_W-1:0] update_left;
  wire        [ UPDATE_W-1:0] update_detail;
  wire        [ UPDATE_W-1:0] update_sum;
  wire        [ UPDATE_W-2:0] update_carry;

  // the level is decoded a stage early, because its selects lead the lifting step
  assign step_word = level1 ? {{2 * VAL_W{1'b0}}, word1} :
      step24 ? {{VAL_W{1'b0}}, word24} : word35;
  assign push_word = push24 ? {{VAL_W{1'b0}}, word24} : word35;

  assign even = step_word[EVEN_LSB+:VAL_W];
  assign odd = step_word[ODD_LSB+:VAL_W];
  assign detail_prev = step_word[DETAIL_LSB+:VAL_W];
  assign queue0 = step_word[QUEUE_LSB+:VAL_W];
  assign queue1 = step_word[QUEUE_LSB+VAL_W+:VAL_W];
  assign queue2 = step_word[QUEUE_LSB+2*VAL_W+:VAL_W];
  assign sample_ext = {{VAL_W - 14{sample[13]}}, sample};

  // predict and update, the last pair mirrors its even neighbour
  assign even_wide = $signed({{2{even[VAL_W-1]}}, even});
  assign odd_wide = $signed({{2{odd[VAL_W-1]}}, odd});
  assign right_wide = finish ? even_wide : $signed({{2{queue0[VAL_W-1]}}, queue0});

  // Each step is one carry-save row and one carry-propagate adder, so the stage holds two adders
  // in series instead of four. The predict is formed doubled, as 2 * odd - even - right plus the
  // parity of even + right, which is exactly twice odd - ((even + right) >>> 1).
  assign pair_parity = even_wide[0] ^ right_wide[0];
  assign predict_odd = {odd_wide, pair_parity};
  assign predict_even = ~{even_wide[VAL_W+1], even_wide};
  assign predict_right = ~{right_wide[VAL_W+1], right_wide};
  assign predict_sum = predict_odd ^ predict_even ^ predict_right;
  assign predict_carry = (predict_odd[PREDICT_W-2:0] & predict_even[PREDICT_W-2:0]) |
      (predict_odd[PREDICT_W-2:0] & predict_right[PREDICT_W-2:0]) |
      (predict_even[PREDICT_W-2:0] & predict_right[PREDICT_W-2:0]);

  // each inverted operand lacks a one, which goes in the carry row's free low bit and the carry-in
  assign detail_twice = predict_sum + {predict_carry, 1'b1} + 1'b1;
  assign detail_wide = detail_twice[PREDICT_W-1:1];
  assign detail = detail_wide[VAL_W-1:0];
  assign detail_left = pair1 ? detail : detail_prev;

  // update as (4 * even + 2 + detail_left + detail) >>> 2
  assign update_even = {even_wide, 2'b10};
  assign update_left = {{4{detail_left[VAL_W-1]}}, detail_left};
  assign update_detail = {{4{detail[VAL_W-1]}}, detail};
  assign update_sum = update_even ^ update_left ^ update_detail;
  assign update_carry = (update_even[UPDATE_W-2:0] & update_left[UPDATE_W-2:0]) |
      (update_even[UPDATE_W-2:0] & update_detail[UPDATE_W-2:0]) |
      (update_left[UPDATE_W-2:0] & update_detail[UPDATE_W-2:0]);
  assign update_total = update_sum + {update_carry, 1'b0};
  assign low_wide = update_total[UPDATE_W-1:2];
  assign low = low_wide[VAL_W-1:0];

  // new words
  assign step_next[EVEN_LSB+:VAL_W] = queue0;
  assign step_next[ODD_LSB+:VAL_W] = level1 ? sample_ext : queue1;
  assign step_next[DETAIL_LSB+:VAL_W] = detail;
  assign step_next[QUEUE_LSB+:VAL_W] = queue2;
  assign step_next[QUEUE_LSB+VAL_W+:2*VAL_W] = {2 * VAL_W{1'b0}};

  assign push_next[QUEUE_LSB-1:0] = push_word[QUEUE_LSB-1:0];
  assign push_next[QUEUE_LSB+:VAL_W] = (push_pos == 2'd0) ? low : push_word[QUEUE_LSB+:VAL_W];
  assign push_next[QUEUE_LSB+VAL_W+:VAL_W] = (push_pos == 2'd1) ? low :
      push_word[QUEUE_LSB+VAL_W+:VAL_W];
  assign push_next[QUEUE_LSB+2*VAL_W+:VAL_W] = (push_pos == 2'd2) ? low :
      push_word[QUEUE_LSB+2*VAL_W+:VAL_W];

  assign store_next = {sample_ext, word1[QUEUE_LSB-1:0]};

endmodule
