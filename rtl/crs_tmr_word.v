module crs_tmr_word #(
    parameter             WIDTH = 32,
    parameter [WIDTH-1:0] RESET = {WIDTH{1'b0}}
) (
    input              clk,
    input              rst_n,
    input              wr_en,
    input  [WIDTH-1:0] wr_data,
    output [WIDTH-1:0] value,
    output             fix
);

  // A one-bit word keeps odd parity, because an even parity bit would equal the data bit and
  // synthesis would merge the two registers of a copy.
  localparam ODD = (WIDTH == 1);

  wire [  WIDTH:0] copy_word  [0:2];
  wire [      2:0] copy_good;
  wire [WIDTH-1:0] majority;
  wire [  WIDTH:0] voted_word;
  wire             mismatch;
  wire             load;
  wire [  WIDTH:0] load_word;
  reg  [WIDTH-1:0] voted;
  reg              fix_reg;

  genvar i;

  // copies
  generate
    for (i = 0; i < 3; i = i + 1) begin : g_copy
      crs_tmr_copy #(
          .WIDTH(WIDTH),
          .RESET(RESET),
          .ODD  (ODD)
      ) u_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(load),
          .load_word(load_word),
          .word(copy_word[i])
      );

      assign copy_good[i] = (^copy_word[i]) == ODD;
    end
  endgenerate

  // vote
  assign majority = (copy_word[0][WIDTH-1:0] & copy_word[1][WIDTH-1:0]) |
      (copy_word[0][WIDTH-1:0] & copy_word[2][WIDTH-1:0]) |
      (copy_word[1][WIDTH-1:0] & copy_word[2][WIDTH-1:0]);

  // where two good copies agree the majority already follows them, so only a lone good copy
  // needs its own case
  always @(*) begin
    case (copy_good)
      3'b001:  voted = copy_word[0][WIDTH-1:0];
      3'b010:  voted = copy_word[1][WIDTH-1:0];
      3'b100:  voted = copy_word[2][WIDTH-1:0];
      default: voted = majority;
    endcase
  end

  assign voted_word = {(^voted) ^ ODD, voted};
  assign mismatch = (copy_word[0] != voted_word) | (copy_word[1] != voted_word) |
      (copy_word[2] != voted_word);

  // write and refresh
  assign load = wr_en | mismatch;
  assign load_word = wr_en ? {(^wr_data) ^ ODD, wr_data} : voted_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      fix_reg <= 1'b0;
    end else begin
      fix_reg <= mismatch;
    end
  end

  assign value = voted;
  assign fix   = fix_reg;

endmodule
