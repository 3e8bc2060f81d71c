module crs_reg_control (
    input clk,
    input rst_n,

    // register writes
    input        wr_do,
    input [ 6:0] wr_word,
    input [31:0] wr_data,
    input [31:0] wr_mask,

    // sweeps that follow reset
    input       ring_init_busy,
    input [1:0] bank_init_busy,

    // whole register values
    output [ 2:0] ctrl_value,
    output [15:0] scrub_value,
    output [31:0] time_load_lo_value,
    output [15:0] time_load_hi_value,
    output        init_done_value,
    output        scrub_tick,

    // corrections of CTRL, SCRUB_INTERVAL, TIME_LOAD_LO, TIME_LOAD_HI, init done, the scrub count
    // and the scrub tick
    output [6:0] fix
);

  localparam [6:0] REG_CTRL = 7'h02;
  localparam [6:0] REG_SCRUB_INTERVAL = 7'h06;
  localparam [6:0] REG_TIME_LOAD_LO = 7'h0E;
  localparam [6:0] REG_TIME_LOAD_HI = 7'h0F;

  localparam FIX_CTRL = 0;
  localparam FIX_SCRUB = 1;
  localparam FIX_TIME_LOAD_LO = 2;
  localparam FIX_TIME_LOAD_HI = 3;
  localparam FIX_INIT_DONE = 4;
  localparam FIX_SCRUB_COUNT = 5;
  localparam FIX_SCRUB_TICK = 6;

  wire [15:0] scrub_count;
  wire [15:0] scrub_count_next;
  wire [16:0] scrub_count_after;
  wire scrub_tick_next;

  wire wr_is_ctrl = wr_do & (wr_word == REG_CTRL);
  wire wr_is_scrub = wr_do & (wr_word == REG_SCRUB_INTERVAL);
  wire wr_is_time_lo = wr_do & (wr_word == REG_TIME_LOAD_LO);
  wire wr_is_time_hi = wr_do & (wr_word == REG_TIME_LOAD_HI);

  // control words
  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'b100)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wr_is_ctrl),
      .wr_data((ctrl_value & ~wr_mask[2:0]) | (wr_data[2:0] & wr_mask[2:0])),
      .value(ctrl_value),
      .fix(fix[FIX_CTRL])
  );

  crs_tmr_word #(
      .WIDTH(16),
      .RESET(16'h0100)
  ) u_scrub_interval (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wr_is_scrub),
      .wr_data((scrub_value & ~wr_mask[15:0]) | (wr_data[15:0] & wr_mask[15:0])),
      .value(scrub_value),
      .fix(fix[FIX_SCRUB])
  );

  crs_tmr_word #(
      .WIDTH(32),
      .RESET(32'd0)
  ) u_time_load_lo (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wr_is_time_lo),
      .wr_data((time_load_lo_value & ~wr_mask) | (wr_data & wr_mask)),
      .value(time_load_lo_value),
      .fix(fix[FIX_TIME_LOAD_LO])
  );

  crs_tmr_word #(
      .WIDTH(16),
      .RESET(16'd0)
  ) u_time_load_hi (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wr_is_time_hi),
      .wr_data((time_load_hi_value & ~wr_mask[15:0]) | (wr_data[15:0] & wr_mask[15:0])),
      .value(time_load_hi_value),
      .fix(fix[FIX_TIME_LOAD_HI])
  );

  // init done, sticky after the sweeps that follow reset
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_init_done (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(~init_done_value & ~ring_init_busy & ~|bank_init_busy),
      .wr_data(1'b1),
      .value(init_done_value),
      .fix(fix[FIX_INIT_DONE])
  );

  // Scrub tick, an interval of 0 acts as 1. The tick is decided a cycle ahead and kept in a word of
  // its own, because the vote of the count, its increment and the compare do not fit in front of
  // the tick's fan-out. A new interval is seen a cycle later.
  assign scrub_count_next  = scrub_tick ? 16'd0 : scrub_count + 16'd1;
  assign scrub_count_after = scrub_tick ? 17'd1 : {1'b0, scrub_count} + 17'd2;
  assign scrub_tick_next   = (scrub_count_after >= {1'b0, scrub_value});

  crs_tmr_word #(
      .WIDTH(16),
      .RESET(16'd0)
  ) u_scrub_count (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(scrub_count_next),
      .value(scrub_count),
      .fix(fix[FIX_SCRUB_COUNT])
  );

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_scrub_tick (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(scrub_tick_next),
      .value(scrub_tick),
      .fix(fix[FIX_SCRUB_TICK])
  );

endmodule
