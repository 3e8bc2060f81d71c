package crs_tmr_upset_pkg;

  // every copy registers here at time 0, the testbench then flips bits by index
  string copy_path[$];
  int copy_width[$];

  // flip requests, applied at the next falling clock edge by the copy they name
  int request_copy[$];
  int request_bit[$];

  // copy contents, refreshed by every copy at each falling edge
  logic [64:0] copy_word[int];

endpackage

module crs_tmr_copy_upset #(
    parameter WIDTH = 32
) (
    input clk
);

  int index;

  initial begin
    index = crs_tmr_upset_pkg::copy_path.size();
    crs_tmr_upset_pkg::copy_path.push_back($sformatf("%m"));
    crs_tmr_upset_pkg::copy_width.push_back(WIDTH + 1);
  end

  always @(negedge clk) begin
    for (int r = 0; r < crs_tmr_upset_pkg::request_copy.size(); r++) begin
      if (crs_tmr_upset_pkg::request_copy[r] == index) begin
        crs_tmr_copy.word_reg[crs_tmr_upset_pkg::request_bit[r]] =
            ~crs_tmr_copy.word_reg[crs_tmr_upset_pkg::request_bit[r]];
      end
    end
  end

  always @(posedge clk) begin
    #1 crs_tmr_upset_pkg::copy_word[index] = 65'(crs_tmr_copy.word_reg);
  end

endmodule

bind crs_tmr_copy crs_tmr_copy_upset #(.WIDTH(WIDTH)) u_upset (.clk(clk));
