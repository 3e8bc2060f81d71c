`include "crs_defs.vh"

module crs_dwt_sched (
    input                      clk,
    input                      rst_n,
    input                      rd_valid,
    input  [              3:0] rd_channel,
    input  [             13:0] rd_sample,
    // verilator lint_off UNUSEDSIGNAL
    // the slot level depends on the low five frame bits only
    input  [             10:0] rd_frame,
    // verilator lint_on UNUSEDSIGNAL
    input                      rd_first,
    input                      rd_last,
    input                      rd_slot,
    input                      rd_ue,
    // verilator lint_off UNUSEDSIGNAL
    // only W is taken from the slot information
    input  [2*`CRS_SLOT_W-1:0] slot_info,
    // verilator lint_on UNUSEDSIGNAL
    input                      pay_hwm,
    output                     slot_valid,
    output [              3:0] slot_channel,
    output [              2:0] slot_level,
    output [             13:0] slot_sample,
    output                     slot_has_sample,
    output                     slot_first,
    output                     slot_last,
    output [             11:0] slot_w,
    output                     slot_ue,
    output                     sched_idle
);

  localparam FRAME_W = 12;
  localparam W_W = 12;
  localparam [FRAME_W-1:0] DRAIN_FRAMES = 12'd80;
  localparam [3:0] LAST_CHANNEL = 4'd15;

  reg                busy_reg;
  reg                drain_reg;
  reg  [    W_W-1:0] w_reg;
  reg  [FRAME_W-1:0] drain_frame_reg;
  reg  [        3:0] drain_channel_reg;

  reg                slot_valid_reg;
  reg  [        3:0] slot_channel_reg;
  reg  [        2:0] slot_level_reg;
  reg  [       13:0] slot_sample_reg;
  reg                slot_has_sample_reg;
  reg                slot_first_reg;
  reg                slot_last_reg;
  reg  [    W_W-1:0] slot_w_reg;
  reg                slot_ue_reg;

  wire [    W_W-1:0] info_w;
  wire [    W_W-1:0] event_w;
  wire               drain_step;
  wire               drain_end;
  wire [FRAME_W-1:0] drain_last_frame;
  wire [        4:0] next_frame;
  wire [        2:0] next_level;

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
  assign event_w = rd_first ? info_w : w_reg;

  // virtual frames after the last input frame
  assign drain_step = drain_reg & ~pay_hwm & ~rd_valid;
  assign drain_last_frame = w_reg + DRAIN_FRAMES;
  assign drain_end = drain_step & (drain_frame_reg == drain_last_frame) &
      (drain_channel_reg == LAST_CHANNEL);

  assign next_frame = rd_valid ? rd_frame[4:0] : drain_frame_reg[4:0];
  assign next_level = frame_level(next_frame);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      drain_reg <= 1'b0;
      w_reg <= {W_W{1'b0}};
      drain_frame_reg <= {FRAME_W{1'b0}};
      drain_channel_reg <= 4'd0;
    end else if (rd_valid) begin
      busy_reg <= 1'b1;
      w_reg <= event_w;
      drain_reg <= rd_last;
      drain_frame_reg <= event_w;
      drain_channel_reg <= 4'd0;
    end else if (drain_step) begin
      busy_reg <= ~drain_end;
      drain_reg <= ~drain_end;
      drain_channel_reg <= drain_channel_reg + 4'd1;
      if (drain_channel_reg == LAST_CHANNEL) drain_frame_reg <= drain_frame_reg + 1'b1;
    end
  end

  // slot output
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= 1'b0;
      slot_first_reg <= 1'b0;
      slot_last_reg  <= 1'b0;
    end else begin
      slot_valid_reg <= rd_valid | drain_step;
      slot_first_reg <= rd_valid & rd_first;
      slot_last_reg  <= drain_end;
    end
  end

  always @(posedge clk) begin
    slot_channel_reg <= rd_valid ? rd_channel : drain_channel_reg;
    slot_level_reg <= next_level;
    slot_sample_reg <= rd_sample;
    slot_has_sample_reg <= rd_valid;
    slot_w_reg <= rd_valid ? event_w : w_reg;
    slot_ue_reg <= rd_valid & rd_ue;
  end

  assign slot_valid = slot_valid_reg;
  assign slot_channel = slot_channel_reg;
  assign slot_level = slot_level_reg;
  assign slot_sample = slot_sample_reg;
  assign slot_has_sample = slot_has_sample_reg;
  assign slot_first = slot_first_reg;
  assign slot_last = slot_last_reg;
  assign slot_w = slot_w_reg;
  assign slot_ue = slot_ue_reg;
  assign sched_idle = ~busy_reg;

endmodule
