`include "crs_defs.vh"

module crs_dwt_sched (
    input                      clk,
    input                      rst_n,
    input                      rd_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the schedule counts the position of each sample itself
    input  [              3:0] rd_channel,
    input  [             10:0] rd_frame,
    // verilator lint_on UNUSEDSIGNAL
    input  [             13:0] rd_sample,
    input                      rd_first,
    input                      rd_last,
    input                      rd_slot,
    input                      rd_ue,
    // verilator lint_off UNUSEDSIGNAL
    // only W is taken from the slot information
    input  [2*`CRS_SLOT_W-1:0] slot_info,
    // verilator lint_on UNUSEDSIGNAL
    input                      pay_hwm,
    input                      event_clear,
    output                     slot_valid,
    output [              3:0] slot_channel,
    output [              2:0] slot_level,
    output [             13:0] slot_sample,
    output                     slot_has_sample,
    output                     slot_first,
    output                     slot_last,
    output [             11:0] slot_w,
    output                     slot_ue,
    output                     sched_idle,
    output                     ctl_abort,
    output                     tmr_fix
);

  localparam FRAME_W = 12;
  localparam W_W = 12;
  localparam [FRAME_W-1:0] DRAIN_FRAMES = 12'd80;
  localparam [W_W-1:0] W_MIN = 12'd256;
  localparam [3:0] LAST_CHANNEL = 4'd15;
  localparam PART_W = 4;
  localparam FRAME_PARTS = FRAME_W / PART_W;
  localparam WORDS = 7 + FRAME_PARTS;

  // window length of the event, in a TMR word
  wire [    W_W-1:0] w;

  // drain control, in TMR words
  wire               busy;
  wire               drain;
  wire [FRAME_W-1:0] drain_frame;
  wire [        3:0] drain_channel;
  reg                busy_next;
  reg                drain_next;
  reg  [FRAME_W-1:0] drain_frame_next;
  reg  [        3:0] drain_channel_next;
  wire [  WORDS-1:0] word_fix;

  wire               slot_valid_voted;
  wire               slot_first_voted;
  wire               slot_last_voted;
  reg  [        3:0] slot_channel_reg;
  wire [        2:0] slot_level_voted;
  reg  [       13:0] slot_sample_reg;
  reg                slot_has_sample_reg;
  reg  [    W_W-1:0] slot_w_reg;
  reg                slot_ue_reg;
  reg                slot_parity_reg;

  wire [    W_W-1:0] info_w;
  wire [    W_W-1:0] event_w;
  wire [    W_W-1:0] cut_w;
  wire [    W_W-1:0] w_next;
  wire [FRAME_W-1:0] position_frame;
  wire [        3:0] position_channel;
  wire [FRAME_W-1:0] after_frame;
  wire [        3:0] after_channel;
  wire               pad;
  wire               drain_step;
  wire               drain_end;
  wire [FRAME_W-1:0] drain_last_frame;
  wire [        4:0] next_frame;
  wire [        2:0] next_level;
  wire               slot_valid_next;
  wire               slot_first_next;
  wire               slot_last_next;
  wire [        3:0] slot_channel_next;
  wire               slot_has_sample_next;
  wire [    W_W-1:0] slot_w_next;
  wire               slot_ue_next;

  // level of a frame slot from its trailing zeros
  function [2:0] frame_level;
    input [4:0] frame;
    begin
      if (frame[0]) frame_level = 3'd1;
      else if (frame[1]) frame_level = 3'd2;
      else if (frame[2]) frame_level = 3'd3;
      else if (frame[3]) frame_level = 3'd4;
      else if (frame[4]) frame_level = 3'd5;
      else frame_level = 3'd0;
    end
  endfunction

  assign info_w = rd_slot ? slot_info[`CRS_SLOT_W+`CRS_SLOT_W_MSB:`CRS_SLOT_W+`CRS_SLOT_W_LSB]
                          : slot_info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB];
  assign event_w = rd_first ? info_w : w;

  // slot position, counted over the readout's samples and the drain alike
  assign position_frame = (rd_valid & rd_first) ? {FRAME_W{1'b0}} : drain_frame;
  assign position_channel = (rd_valid & rd_first) ? 4'd0 : drain_channel;
  assign after_channel = position_channel + 4'd1;
  assign after_frame = position_frame + {{FRAME_W - 1{1'b0}}, position_channel == LAST_CHANNEL};

  // A readout that ends early cuts the window to the 32-frame group of its last sample, at least
  // W_MIN frames, and the rest of that group is padded with zero samples, so both engines end on
  // their usual last coefficients. The cut keeps the padding inside the progress guard's limit.
  assign cut_w = (position_frame < W_MIN) ? W_MIN : {position_frame[FRAME_W-1:5] + 7'd1, 5'd0};
  assign w_next = rd_last ? cut_w : event_w;

  // padded frames, then virtual frames after the last input frame
  assign drain_step = drain & ~pay_hwm & ~rd_valid;
  assign pad = drain_frame < w;
  assign drain_last_frame = w + DRAIN_FRAMES;
  assign drain_end = drain_step & (drain_frame == drain_last_frame) &
      (drain_channel == LAST_CHANNEL);

  assign next_frame = position_frame[4:0];
  assign next_level = frame_level(next_frame);

  // A flipped window length would move the drain's end, and with it the last coefficients of
  // both engines, so it is voted.
  crs_tmr_word #(
      .WIDTH(W_W),
      .RESET({W_W{1'b0}})
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(rd_valid),
      .wr_data(w_next),
      .value(w),
      .fix(word_fix[3+FRAME_PARTS])
  );

  always @(*) begin
    busy_next = busy;
    drain_next = drain;
    drain_frame_next = drain_frame;
    drain_channel_next = drain_channel;
    if (event_clear) begin
      busy_next = 1'b0;
      drain_next = 1'b0;
      drain_frame_next = {FRAME_W{1'b0}};
      drain_channel_next = 4'd0;
    end else if (rd_valid) begin
      busy_next = 1'b1;
      drain_next = rd_last;
      drain_frame_next = after_frame;
      drain_channel_next = after_channel;
    end else if (drain_step) begin
      busy_next = ~drain_end;
      drain_next = ~drain_end;
      drain_frame_next = after_frame;
      drain_channel_next = after_channel;
    end
  end

  // A flipped busy or drain bit would end the drain without slot_last or hold the readout, so the
  // drain control is voted and rewritten every cycle.
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_busy (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(busy_next),
      .value(busy),
      .fix(word_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(drain_next),
      .value(drain),
      .fix(word_fix[1])
  );

  crs_tmr_word #(
      .WIDTH(4),
      .RESET(4'd0)
  ) u_drain_channel (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(drain_channel_next),
      .value(drain_channel),
      .fix(word_fix[2])
  );

  genvar i;
  generate
    for (i = 0; i < FRAME_PARTS; i = i + 1) begin : g_drain_frame
      crs_tmr_word #(
          .WIDTH(PART_W),
          .RESET({PART_W{1'b0}})
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(drain_frame_next[PART_W*i+:PART_W]),
          .value(drain_frame[PART_W*i+:PART_W]),
          .fix(word_fix[3+i])
      );
    end
  endgenerate

  assign tmr_fix = |word_fix;

  // slot output, the control voted because a lost first or last slot would leave both engines
  // in the event
  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'b000)
  ) u_slot_control (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({slot_last_next, slot_first_next, slot_valid_next}),
      .value({slot_last_voted, slot_first_voted, slot_valid_voted}),
      .fix(word_fix[4+FRAME_PARTS])
  );

  // slot fields, nothing leaves in the cycle after a clear
  assign slot_valid_next = ~event_clear & (rd_valid | drain_step);
  assign slot_first_next = ~event_clear & rd_valid & rd_first;
  assign slot_last_next = ~event_clear & drain_end;
  assign slot_channel_next = position_channel;
  assign slot_has_sample_next = rd_valid | (drain_step & pad);
  assign slot_w_next = rd_valid ? w_next : w;
  assign slot_ue_next = rd_valid & rd_ue;

  always @(posedge clk) begin
    slot_channel_reg <= slot_channel_next;
    slot_sample_reg <= rd_valid ? rd_sample : 14'd0;
    slot_has_sample_reg <= slot_has_sample_next;
    slot_w_reg <= slot_w_next;
    slot_ue_reg <= slot_ue_next;
  end

  // the level picks the step of both engines, so it is voted like the slot control
  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'd0)
  ) u_slot_level (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(next_level),
      .value(slot_level_voted),
      .fix(word_fix[6+FRAME_PARTS])
  );

  // The other slot fields steer the level state of both engines, so they carry a parity bit
  // formed from their next value. The sample is data and stays out of it.
  always @(posedge clk) begin
    slot_parity_reg <= ^{slot_channel_next, slot_has_sample_next, slot_w_next, slot_ue_next};
  end

  // the abort is voted, and the 5/3 engine counts and reports the same voted pulse
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_abort (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(slot_valid_voted & ~event_clear & (slot_parity_reg ^ (^{
        slot_channel_reg, slot_has_sample_reg, slot_w_reg, slot_ue_reg
      }))),
      .value(ctl_abort),
      .fix(word_fix[5+FRAME_PARTS])
  );

  assign slot_valid = slot_valid_voted;
  assign slot_channel = slot_channel_reg;
  assign slot_level = slot_level_voted;
  assign slot_sample = slot_sample_reg;
  assign slot_has_sample = slot_has_sample_reg;
  assign slot_first = slot_first_voted;
  assign slot_last = slot_last_voted;
  assign slot_w = slot_w_reg;
  assign slot_ue = slot_ue_reg;
  assign sched_idle = ~busy;

endmodule
