`include "crs_defs.vh"

// the schedule as its consumer sees it: the first readout sample after reset carries rd_first, as
// the capture buffer guarantees, and slot fields count only with slot_valid
module crs_dwt_sched_view (
    input clk,
    input rst_n,
    input rd_valid,
    input [3:0] rd_channel,
    input [13:0] rd_sample,
    input [10:0] rd_frame,
    input rd_first,
    input rd_last,
    input rd_slot,
    input rd_ue,
    input [2*`CRS_SLOT_W-1:0] slot_info,
    input pay_hwm,
    output slot_valid,
    output [36:0] slot_fields,
    output sched_idle
);

  reg started_reg;
  wire [3:0] channel;
  wire [2:0] level;
  wire [13:0] sample;
  wire has_sample;
  wire first;
  wire last;
  wire [11:0] width;
  wire ue;

  always @(posedge clk) begin
    if (!rst_n) started_reg <= 1'b0;
    else if (rd_valid) started_reg <= 1'b1;
  end

  crs_dwt_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(rd_valid),
      .rd_channel(rd_channel),
      .rd_sample(rd_sample),
      .rd_frame(rd_frame),
      .rd_first(rd_first | ~started_reg),
      .rd_last(rd_last),
      .rd_slot(rd_slot),
      .rd_ue(rd_ue),
      .slot_info(slot_info),
      .pay_hwm(pay_hwm),
      .event_clear(1'b0),
      .slot_valid(slot_valid),
      .slot_channel(channel),
      .slot_level(level),
      .slot_sample(sample),
      .slot_has_sample(has_sample),
      .slot_first(first),
      .slot_last(last),
      .slot_w(width),
      .slot_ue(ue),
      .sched_idle(sched_idle)
  );

  assign slot_fields = slot_valid ? {channel, level, sample, has_sample, first, last, width, ue} : 37'd0;

endmodule
