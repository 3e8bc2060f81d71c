module crs_secded_dec (
    code,
    data,
    ce,
    ue,
    syndrome
);

  parameter DATA_W = 56;

  localparam CHECK_W = check_width(DATA_W);
  localparam CODE_W = DATA_W + CHECK_W;

  input [CODE_W-1:0] code;
  output [DATA_W-1:0] data;
  output ce;
  output ue;
  output [CHECK_W-1:0] syndrome;

  // same width rule as crs_secded_enc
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

  // column of data bit i: weight-3 vectors in increasing value, then weight 5, then 7
  function [CHECK_W-1:0] data_column;
    input integer index;
    integer target;
    integer value;
    integer bit_index;
    integer weight;
    integer column;
    begin
      data_column = {CHECK_W{1'b0}};
      column = 0;
      for (target = 3; target <= 7 && column <= index; target = target + 2) begin
        for (value = 0; value < (1 << CHECK_W) && column <= index; value = value + 1) begin
          weight = 0;
          for (bit_index = 0; bit_index < CHECK_W; bit_index = bit_index + 1) begin
            weight = weight + ((value >> bit_index) & 1);
          end
          if (weight == target) begin
            if (column == index) data_column = value[CHECK_W-1:0];
            column = column + 1;
          end
        end
      end
    end
  endfunction

  wire [ DATA_W-1:0] stored_data = code[DATA_W-1:0];
  wire [CHECK_W-1:0] stored_check = code[CODE_W-1:DATA_W];
  // verilator lint_off UNUSEDSIGNAL
  // only the check bits of the re-encoded word are needed
  wire [ CODE_W-1:0] recoded;
  // verilator lint_on UNUSEDSIGNAL
  wire [ DATA_W-1:0] flip;
  wire [CHECK_W-1:0] check_hit;

  crs_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(stored_data),
      .code(recoded)
  );

  assign syndrome = recoded[CODE_W-1:DATA_W] ^ stored_check;

  genvar i;
  generate
    for (i = 0; i < DATA_W; i = i + 1) begin : g_data
      localparam [CHECK_W-1:0] COLUMN = data_column(i);
      assign flip[i] = (syndrome == COLUMN);
    end
    for (i = 0; i < CHECK_W; i = i + 1) begin : g_check
      assign check_hit[i] = (syndrome == ({{(CHECK_W - 1) {1'b0}}, 1'b1} << i));
    end
  endgenerate

  assign data = stored_data ^ flip;
  assign ce   = |{flip, check_hit};
  assign ue   = |syndrome & ~ce;

endmodule
