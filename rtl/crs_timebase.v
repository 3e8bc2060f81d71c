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

  wire              sync_level;
  wire              sync_edge;
  wire [TIME_W-1:0] time_count;
  wire [TIME_W-1:0] time_next;
  wire              load_now;

  reg               sync_prev_reg;
  reg               load_pending_reg;
  reg  [TIME_W-1:0] time_reg;
  reg               late_reg;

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

  // frame counter
  assign time_count = time_reg + 1'b1;
  assign time_next  = load_now ? load_value : time_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      time_reg <= {TIME_W{1'b0}};
      late_reg <= 1'b0;
    end else begin
      if (frame_start) time_reg <= time_next;
      late_reg <= load_now & (load_value < time_count);
    end
  end

  assign time_frame = frame_start ? time_next : time_reg;
  assign time_now   = time_reg;
  assign time_late  = late_reg;

endmodule
