module crs_timebase (
    input         clk,
    input         rst_n,
    input         frame_start,
    input         time_sync,
    input  [47:0] load_value,
    output [47:0] time_frame,
    output [47:0] time_now,
    output        time_late,
    output        tmr_fix
);

  localparam TIME_W = 48;
  localparam PART_W = 16;
  localparam PARTS = TIME_W / PART_W;
  localparam COUNT_W = TIME_W + PARTS;

  wire               sync_level;
  wire               sync_edge;
  wire [ TIME_W-1:0] time_count;
  wire [ TIME_W-1:0] time_next;
  wire               load_now;
  wire [  PARTS-1:0] part_carry;
  wire [  PARTS-1:0] part_next_ones;
  wire [  PARTS-1:0] part_less;
  wire [  PARTS-1:0] part_equal;
  wire               time_passed;

  wire               sync_prev;
  wire               load_pending;
  wire               late;
  wire [ TIME_W-1:0] time_value;
  wire [  PARTS-1:0] part_ones;
  wire [COUNT_W-1:0] count_word;
  wire [        2:0] flag_word;
  wire               count_fix;
  wire               flag_fix;

  genvar i;

  crs_sync_vote u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(time_sync),
      .q(sync_level)
  );

  // edge and pending load
  assign sync_edge = sync_level & ~sync_prev;
  assign load_now  = frame_start & load_pending;

  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'b000)
  ) u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({sync_level, (load_pending & ~load_now) | sync_edge, load_now & time_passed}),
      .value(flag_word),
      .fix(flag_fix)
  );

  assign sync_prev    = flag_word[2];
  assign load_pending = flag_word[1];
  assign late         = flag_word[0];

  // The counter is incremented in 16-bit parts. Each part's carry in comes from registered
  // all-ones flags of the parts below it, which change only together with the time.
  generate
    for (i = 0; i < PARTS; i = i + 1) begin : g_part
      if (i == 0) begin : g_first
        assign part_carry[i] = 1'b1;
      end else begin : g_upper
        assign part_carry[i] = &part_ones[i-1:0];
      end
      assign time_count[PART_W*i+:PART_W] = time_value[PART_W*i+:PART_W] + {{(PART_W - 1) {1'b0}},
                                                                              part_carry[i]};
      assign part_next_ones[i] = &time_next[PART_W*i+:PART_W];
      assign part_less[i] = load_value[PART_W*i+:PART_W] < time_value[PART_W*i+:PART_W];
      assign part_equal[i] = load_value[PART_W*i+:PART_W] == time_value[PART_W*i+:PART_W];
    end
  endgenerate

  assign time_next = load_now ? load_value : time_count;

  // A load below the incremented time is late. It is compared part by part with the time itself,
  // so that the increment is off the compare, and the all-ones time, whose increment wraps to 0,
  // is never late.
  assign time_passed = (part_less[2] || (part_equal[2] && (part_less[1] || (part_equal[1] &&
      (part_less[0] || part_equal[0]))))) && !(&part_ones);

  // time and its all-ones flags
  crs_tmr_word #(
      .WIDTH(COUNT_W),
      .RESET({COUNT_W{1'b0}})
  ) u_time (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(frame_start),
      .wr_data({part_next_ones, time_next}),
      .value(count_word),
      .fix(count_fix)
  );

  assign time_value = count_word[TIME_W-1:0];
  assign part_ones  = count_word[COUNT_W-1:TIME_W];

  assign time_frame = frame_start ? time_next : time_value;
  assign time_now   = time_value;
  assign time_late  = late;
  assign tmr_fix    = count_fix | flag_fix;

endmodule
