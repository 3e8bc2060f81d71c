module crs_ram_flop #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input                   clk,
    input                   rd_en,
    input      [ADDR_W-1:0] rd_addr,
    output reg [ WIDTH-1:0] rd_data,
    input                   scrub_rd_en,
    input      [ADDR_W-1:0] scrub_rd_addr,
    output reg [ WIDTH-1:0] scrub_rd_data,
    input                   wr_en,
    input      [ADDR_W-1:0] wr_addr,
    input      [ WIDTH-1:0] wr_data,
    input                   wb_en,
    input      [ADDR_W-1:0] wb_addr,
    input      [ WIDTH-1:0] wb_data,
    input                   user_wb_en,
    input      [ADDR_W-1:0] user_wb_addr,
    input      [ WIDTH-1:0] user_wb_data
);

  localparam WORDS = 1 << ADDR_W;

  reg [WIDTH-1:0] mem_array[0:DEPTH-1];

  // a write to the word of a write-back in the same cycle goes last and wins
  always @(posedge clk) begin
    if (wb_en) mem_array[wb_addr] <= wb_data;
    if (user_wb_en) mem_array[user_wb_addr] <= user_wb_data;
    if (wr_en) mem_array[wr_addr] <= wr_data;
  end

  // the scrub port has its own read mux, so user reads on every cycle cannot starve the sweep
  generate
    if (DEPTH == WORDS) begin : g_full
      always @(posedge clk) begin
        if (rd_en) rd_data <= mem_array[rd_addr];
        if (scrub_rd_en) scrub_rd_data <= mem_array[scrub_rd_addr];
      end
    end else begin : g_partial
      integer i;

      // an address past the last word reads as zero, in simulation and in the netlist alike
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data <= {WIDTH{1'b0}};
          for (i = 0; i < DEPTH; i = i + 1) begin
            if (rd_addr == i[ADDR_W-1:0]) rd_data <= mem_array[i];
          end
        end
        if (scrub_rd_en) begin
          scrub_rd_data <= {WIDTH{1'b0}};
          for (i = 0; i < DEPTH; i = i + 1) begin
            if (scrub_rd_addr == i[ADDR_W-1:0]) scrub_rd_data <= mem_array[i];
          end
        end
      end
    end
  endgenerate

endmodule
