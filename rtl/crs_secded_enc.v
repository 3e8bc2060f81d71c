module crs_secded_enc (
    data,
    code
);

  parameter DATA_W = 56;

  localparam CHECK_W = check_width(DATA_W);
  localparam CODE_W = DATA_W + CHECK_W;

  input [DATA_W-1:0] data;
  output [CODE_W-1:0] code;

  // the smallest r with more vectors of weight 3 or 5 than data bits, so 56 data
  // bits get 8 check bits and fill the 64-bit macro word
  function integer check_width;
    input integer data_width;
    integer r;
    integer value;
    integer bit_index;
    integer weight;
    integer count;
    begin
      check_width = 0;
      for (r = 3; r <= 12; r = r + 1) begin
        if (check_width == 0) begin
          count = 0;
          for (value = 0; value < (1 << r); value = value + 1) begin
            weight = 0;
            for (bit_index = 0; bit_index < r; bit_index = bit_index + 1) begin
              weight = weight + ((value >> bit_index) & 1);
            end
            if (weight == 3 || weight == 5) count = count + 1;
          end
          if (count > data_width) check_width = r;
        end
      end
    end
  endfunction

  // row j of the parity matrix: data bits whose column has bit j set
  function [DATA_W-1:0] check_row;
    input integer row;
    integer target;
    integer value;
    integer bit_index;
    integer weight;
    integer column;
    begin
      check_row = {DATA_W{1'b0}};
      column = 0;
      for (target = 3; target <= 7; target = target + 2) begin
        for (value = 0; value < (1 << CHECK_W); value = value + 1) begin
          weight = 0;
          for (bit_index = 0; bit_index < CHECK_W; bit_index = bit_index + 1) begin
            weight = weight + ((value >> bit_index) & 1);
          end
          if (weight == target && column < DATA_W) begin
            check_row[column] = |(value & (1 << row));
            column = column + 1;
          end
        end
      end
    end
  endfunction

  genvar j;
  generate
    for (j = 0; j < CHECK_W; j = j + 1) begin : g_check
      localparam [DATA_W-1:0] ROW = check_row(j);
      assign code[DATA_W+j] = ^(data & ROW);
    end
  endgenerate

  assign code[DATA_W-1:0] = data;

endmodule
