module crs_ram_flop #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input                   clk,
    input                   rd_en,
    input      [ADDR_W-1:0] rd_addr,
    output reg [ WIDTH-1:0] rd_data,
    input                   wr_en,
    input      [ADDR_W-1:0] wr_addr,
    input      [ WIDTH-1:0] wr_data
);

  reg [WIDTH-1:0] mem_array[0:DEPTH-1];

  always @(posedge clk) begin
    if (rd_en) rd_data <= mem_array[rd_addr];
    if (wr_en) mem_array[wr_addr] <= wr_data;
  end

endmodule
