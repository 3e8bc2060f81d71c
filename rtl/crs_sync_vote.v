module crs_sync_vote #(
    parameter WIDTH = 1
) (
    input              clk,
    input              rst_n,
    input  [WIDTH-1:0] d,
    output [WIDTH-1:0] q
);

  wire [WIDTH-1:0] level[0:2];

  genvar i;

  // Three synchronizers, each kept as its own instance by synthesis. At a real edge they can
  // resolve a cycle apart, so a disagreement is voted out and never counted as an upset.
  generate
    for (i = 0; i < 3; i = i + 1) begin : g_sync
      crs_sync2 #(
          .WIDTH(WIDTH)
      ) u_sync (
          .clk(clk),
          .rst_n(rst_n),
          .d(d),
          .q(level[i])
      );
    end
  endgenerate

  assign q = (level[0] & level[1]) | (level[0] & level[2]) | (level[1] & level[2]);

endmodule
