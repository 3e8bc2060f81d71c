module crs_dwt97_delay #(
    parameter WIDTH  = 26,
    parameter STAGES = 4
) (
    input              clk,
    input  [WIDTH-1:0] value,
    output [WIDTH-1:0] delayed
);

  reg [WIDTH-1:0] stage_reg[0:STAGES-1];

  always @(posedge clk) begin : shift
    integer index;
    stage_reg[0] <= value;
    for (index = 1; index < STAGES; index = index + 1) stage_reg[index] <= stage_reg[index-1];
  end

  assign delayed = stage_reg[STAGES-1];

endmodule
