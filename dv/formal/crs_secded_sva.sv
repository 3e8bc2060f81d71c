// placed beside an encoder and decoder pair, because the property relates the encoder's input
// to the decoder's output
module crs_secded_sva #(
    parameter DATA_W = 56
) (
    input              clk,
    input [DATA_W-1:0] data,
    input [       1:0] flips,
    input [DATA_W-1:0] decoded,
    input              ce,
    input              ue
);

  int checks = 0;
  int errors = 0;

  a_clean :
  assert property (@(posedge clk) flips == 2'd0 |-> decoded == data && !ce && !ue) checks++;
  else begin
    errors++;
    $error("secded: clean word decoded as %h ce %b ue %b", decoded, ce, ue);
  end

  a_single :
  assert property (@(posedge clk) flips == 2'd1 |-> decoded == data && ce && !ue) checks++;
  else begin
    errors++;
    $error("secded: single flip decoded as %h ce %b ue %b", decoded, ce, ue);
  end

  a_double :
  assert property (@(posedge clk) flips == 2'd2 |-> ue && !ce) checks++;
  else begin
    errors++;
    $error("secded: double flip gave ce %b ue %b", ce, ue);
  end

  a_never_silent :
  assert property (@(posedge clk) flips <= 2'd2 |-> ue || decoded == data) checks++;
  else begin
    errors++;
    $error("secded: %h decoded as %h without ue", data, decoded);
  end

endmodule
