// the 9/7 engine as the schedule drives it, with the slot level made from the low five frame bits
// by their trailing zeros, so it never exceeds 5
module crs_dwt97_view (
    input         clk,
    input         rst_n,
    input         slot_valid,
    input  [ 3:0] slot_channel,
    input  [ 4:0] slot_frame,
    input  [13:0] slot_sample,
    input         slot_has_sample,
    input         slot_first,
    input         slot_last,
    input  [11:0] slot_w,
    input         slot_ue,
    input         scrub_en,
    input         scrub_tick,
    output        init_busy,
    output        c97_valid,
    output [ 3:0] c97_channel,
    output [ 2:0] c97_band,
    output [15:0] c97_data,
    output [22:0] c97_fine,
    output        a5_valid,
    output [15:0] a5_data,
    output [22:0] a5_fine,
    output        c97_done,
    output        c97_ue,
    output        err_valid,
    output        err_ue,
    output [ 5:0] err_mem,
    output [15:0] err_addr,
    output [ 2:0] err_ce_count,
    output [ 2:0] err_ue_count,
    output        err_lost
);

  wire [2:0] slot_level = slot_frame[0] ? 3'd1 :
                          slot_frame[1] ? 3'd2 :
                          slot_frame[2] ? 3'd3 :
                          slot_frame[3] ? 3'd4 :
                          slot_frame[4] ? 3'd5 : 3'd0;

  crs_dwt97 u_dwt97 (
      .clk(clk),
      .rst_n(rst_n),
      .slot_valid(slot_valid),
      .slot_channel(slot_channel),
      .slot_level(slot_level),
      .slot_sample(slot_sample),
      .slot_has_sample(slot_has_sample),
      .slot_first(slot_first),
      .slot_last(slot_last),
      .slot_w(slot_w),
      .slot_ue(slot_ue),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .init_busy(init_busy),
      .c97_valid(c97_valid),
      .c97_channel(c97_channel),
      .c97_band(c97_band),
      .c97_data(c97_data),
      .c97_fine(c97_fine),
      .a5_valid(a5_valid),
      .a5_data(a5_data),
      .a5_fine(a5_fine),
      .c97_done(c97_done),
      .c97_ue(c97_ue),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost)
  );

endmodule
