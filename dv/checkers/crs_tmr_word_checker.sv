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

  // the written-back word always carries good parity
  a_parity :
  assert property (@(posedge clk) disable iff (!rst_n) ^voted_word == 1'b0)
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
