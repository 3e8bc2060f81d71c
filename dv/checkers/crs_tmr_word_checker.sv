module crs_tmr_word_checker #(
    parameter WIDTH = 32
) (
    input             clk,
    input             rst_n,
    input             wr_en,
    input [WIDTH-1:0] wr_data,
    input [WIDTH-1:0] value,
    input             fix,
    input             mismatch,
    input [  WIDTH:0] voted_word
);

  // the voted value changes only by a write, whatever up to two flipped bits did to the copies
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_en |=> value == $past(value))
  else $error("tmr word %m: value changed from %h to %h without a write", $past(value), value);

  a_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |=> value == $past(wr_data))
  else $error("tmr word %m: write of %h reads %h", $past(wr_data), value);

  // a correction is reported exactly once, in the cycle after the mismatch
  a_fix :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) || fix == $past(mismatch))
  else $error("tmr word %m: fix %b after mismatch %b", fix, $past(mismatch));

  // the written-back word always carries good parity, odd in a one-bit word
  a_parity :
  assert property (@(posedge clk) disable iff (!rst_n) ^voted_word == (WIDTH == 1))
  else $error("tmr word %m: voted word %h has bad parity", voted_word);

endmodule

bind crs_tmr_word crs_tmr_word_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wr_en(wr_en),
    .wr_data(wr_data),
    .value(value),
    .fix(fix),
    .mismatch(mismatch),
    .voted_word(voted_word)
);

module crs_tmr_counter_checker #(
    parameter WIDTH = 32,
    parameter INC_W = 8
) (
    input             clk,
    input             rst_n,
    input             clear,
    input [INC_W-1:0] inc,
    input [  INC_W:0] inc_total,
    input             count_write,
    input             lone_copy,
    input [WIDTH-1:0] value,
    input             fix,
    input             mismatch,
    input [  WIDTH:0] load_word
);

  // the count moves only by a clear or an increment, and by exactly the increment
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !count_write |=> value == $past(value))
  else $error("tmr counter %m: value changed from %h to %h without a count", $past(value), value);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_write && !clear |=> value == $past(
      value
  ) + WIDTH'($past(
      inc_total
  )))
  else $error("tmr counter %m: %h plus %0d reads %h", $past(value), $past(inc_total), value);

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> value == WIDTH'($past(inc)))
  else $error("tmr counter %m: clear with increment %0d reads %h", $past(inc), value);

  // an increment is held only while a lone copy passes parity
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    inc_total != 0 && !count_write |-> lone_copy && !clear)
  else $error("tmr counter %m: increment %0d dropped", inc_total);

  a_fix :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) || fix == $past(mismatch))
  else $error("tmr counter %m: fix %b after mismatch %b", fix, $past(mismatch));

  a_parity :
  assert property (@(posedge clk) disable iff (!rst_n) ^load_word == 1'b0)
  else $error("tmr counter %m: loaded word %h has bad parity", load_word);

endmodule

bind crs_tmr_counter crs_tmr_counter_checker #(
    .WIDTH(WIDTH),
    .INC_W(INC_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .inc(inc),
    .inc_total(inc_total),
    .count_write(count_write),
    .lone_copy(lone_copy),
    .value(value),
    .fix(fix),
    .mismatch(mismatch),
    .load_word(load_word)
);
