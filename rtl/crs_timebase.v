module crs_timebase (
    input         clk,
    input         rst_n,
    input         frame_start,
    input         time_sync,
    input  [47:0] load_value,
    output [47:0] time_frame,
    output [47:0] time_now,
    output        time_late
);

  localparam TIME_W = 48;
  localparam PART_W = 16;
  localparam PARTS = TIME_W / PART_W;

  wire                    sync_level;
  wire                    sync_edge;
  wire [      TIME_W-1:0] time_count;
  wire [      TIME_W-1:0] time_next;
  wire                    load_now;
  wire [       PARTS-1:0] part_carry;
  wire [       PARTS-1:0] part_next_ones;
  wire [       PARTS-1:0] part_less;
  wire [       PARTS-1:0] part_equal;
  wire                    time_passed;

  reg                     sync_prev_reg;
  reg                     load_pending_reg;
  reg  [      TIME_W-1:0] time_reg;
  reg  [       PARTS-1:0] part_ones_reg;
  reg                     late_reg;

  genvar i;

  crs_sync2 u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(time_sync),
      .q(sync_level)
  );

  // edge and pending load
  assign sync_edge = sync_level & ~sync_prev_reg;
  assign load_now  = frame_start & load_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_prev_reg    <= 1'b0;
      load_pending_reg <= 1'b0;
    end else begin
      sync_prev_reg    <= sync_level;
      load_pending_reg <= (load_pending_reg & ~load_now) | sync_edge;
    end
  end

  // The counter is incremented in 16-bit parts. Each part's carry in comes from registered
  // all-ones flags of the parts below it, which change only together with the time.
  generate
    for (i = 0; i < PARTS; i = i + 1) begin : g_part
      if (i == 0) begin : g_first
        assign part_carry[i] = 1'b1;
      end else begin : g_upper
        assign part_carry[i] = &part_ones_reg[i-1:0];
      end
      assign time_count[PART_W*i+:PART_W] = time_reg[PART_W*i+:PART_W] + {{(PART_W - 1) {1'b0}},
                                                                            part_carry[i]};
      assign part_next_ones[i] = &time_next[PART_W*i+:PART_W];
      assign part_less[i] = load_value[PART_W*i+:PART_W] < time_reg[PART_W*i+:PART_W];
      assign part_equal[i] = load_value[PART_W*i+:PART_W] == time_reg[PART_W*i+:PART_W];
    end
  endgenerate

  assign time_next = load_now ? load_value : time_count;

  // A load below the incremented time is late. It is compared part by part with the time itself,
  // so that the increment is off the compare, and the all-ones time, whose increment wraps to 0,
  // is never late.
  assign time_passed = (part_less[2] || (part_equal[2] && (part_less[1] || (part_equal[1] &&
      (part_less[0] || part_equal[0]))))) && !(&part_ones_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      time_reg      <= {TIME_W{1'b0}};
      part_ones_reg <= {PARTS{1'b0}};
      late_reg      <= 1'b0;
    end else begin
      if (frame_start) begin
        time_reg      <= time_next;
        part_ones_reg <= part_next_ones;
      end
      late_reg <= load_now & time_passed;
    end
  end

  assign time_frame = frame_start ? time_next : time_reg;
  assign time_now   = time_reg;
  assign time_late  = late_reg;

endmodule
