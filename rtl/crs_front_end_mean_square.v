`include "crs_defs.vh"

module crs_front_end_mean_square (
    input                      clk,
    input                      rst_n,
    input                      s_valid,
    input  [              3:0] s_channel,
    input  [`CRS_SAMPLE_W-1:0] s_sample,
    input  [    `CRS_MS_W-1:0] s_ms,
    input  [              3:0] s_ms_shift,
    input  [    `CRS_MS_W-1:0] s_ms_min,
    input  [`CRS_CHANNELS-1:0] freeze_mask,
    output                     wr_valid,
    output [              3:0] wr_addr,
    output [      `CRS_MS_W:0] wr_data
);

  localparam SAMPLE_W = `CRS_SAMPLE_W;
  localparam MS_W = `CRS_MS_W;
  localparam SQUARE_W = 2 * SAMPLE_W - 1;
  localparam DIFF_W = MS_W + 2;

  wire signed [SAMPLE_W-1:0] z_out = s_sample;

  reg m1_valid_reg;
  reg [3:0] m1_channel_reg;
  reg [SQUARE_W-1:0] m1_square_reg;
  reg [MS_W-1:0] m1_ms_reg;
  reg [3:0] m1_ms_shift_reg;
  reg [MS_W-1:0] m1_ms_min_reg;
  reg m2_valid_reg;
  reg [3:0] m2_channel_reg;
  reg [DIFF_W-1:0] m2_diff_reg;
  reg [MS_W-1:0] m2_ms_reg;
  reg [3:0] m2_ms_shift_reg;
  reg [MS_W-1:0] m2_ms_min_reg;
  reg m3_valid_reg;
  reg [3:0] m3_channel_reg;
  reg [MS_W-1:0] m3_update_reg;
  reg [MS_W-1:0] m3_ms_reg;
  reg [MS_W-1:0] m3_ms_min_reg;
  reg m4_valid_reg;
  reg [3:0] m4_channel_reg;
  reg [MS_W-1:0] m4_update_reg;
  reg [MS_W-1:0] m4_ms_reg;

  wire [SQUARE_W-1:0] square = z_out * z_out;
  wire signed [DIFF_W-1:0] diff = $signed(
      {3'b000, m1_square_reg, 4'd0}
  ) - $signed(
      {2'b00, m1_ms_reg}
  );
  // verilator lint_off UNUSEDSIGNAL
  // the updated mean square lies between the old value and the new square, so 32 bits hold the sum
  wire signed [DIFF_W-1:0] diff_step = $signed(m2_diff_reg) >>> m2_ms_shift_reg;
  // verilator lint_on UNUSEDSIGNAL
  wire [MS_W-1:0] update_sum = m2_ms_reg + diff_step[MS_W-1:0];
  wire [MS_W-1:0] clamped = (m3_update_reg < m3_ms_min_reg) ? m3_ms_min_reg : m3_update_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m1_valid_reg <= 1'b0;
      m2_valid_reg <= 1'b0;
      m3_valid_reg <= 1'b0;
      m4_valid_reg <= 1'b0;
    end else begin
      m1_valid_reg <= s_valid;
      m2_valid_reg <= m1_valid_reg;
      m3_valid_reg <= m2_valid_reg;
      m4_valid_reg <= m3_valid_reg;
    end
  end

  always @(posedge clk) begin
    m1_channel_reg  <= s_channel;
    m1_square_reg   <= square;
    m1_ms_reg       <= s_ms;
    m1_ms_shift_reg <= s_ms_shift;
    m1_ms_min_reg   <= s_ms_min;
    m2_channel_reg  <= m1_channel_reg;
    m2_diff_reg     <= diff;
    m2_ms_reg       <= m1_ms_reg;
    m2_ms_shift_reg <= m1_ms_shift_reg;
    m2_ms_min_reg   <= m1_ms_min_reg;
    m3_channel_reg  <= m2_channel_reg;
    m3_update_reg   <= update_sum;
    m3_ms_reg       <= m2_ms_reg;
    m3_ms_min_reg   <= m2_ms_min_reg;
    m4_channel_reg  <= m3_channel_reg;
    m4_update_reg   <= clamped;
    m4_ms_reg       <= m3_ms_reg;
  end

  assign wr_valid = m4_valid_reg;
  assign wr_addr  = m4_channel_reg;
  assign wr_data  = {1'b1, freeze_mask[m4_channel_reg] ? m4_ms_reg : m4_update_reg};

endmodule
