module crs_ram_sp (
    input         clk,
    input         ce,
    input         we,
    input  [10:0] addr,
    input  [63:0] wdata,
    output [63:0] rdata
);

  // read enable stays low on writes, so the macro never does a write-through
  RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
      .A_CLK(clk),
      .A_MEN(ce),
      .A_WEN(we),
      .A_REN(ce & ~we),
      .A_ADDR(addr),
      .A_DIN(wdata),
      .A_DLY(1'b1),
      .A_DOUT(rdata),
      .A_BM({64{1'b1}}),
      .A_BIST_CLK(1'b0),
      .A_BIST_EN(1'b0),
      .A_BIST_MEN(1'b0),
      .A_BIST_WEN(1'b0),
      .A_BIST_REN(1'b0),
      .A_BIST_ADDR(11'd0),
      .A_BIST_DIN(64'd0),
      .A_BIST_BM(64'd0)
  );

endmodule
