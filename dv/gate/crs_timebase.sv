// The routed netlist of crs_timebase under the name and ports of the RTL module, for the unit
// testbench. The testbench reads three internal nets of the RTL, which the netlist does not keep,
// so they are formed again here from the netlist's own registers.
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

  crs_timebase_routed u_routed (
      .clk(clk),
      .rst_n(rst_n),
      .frame_start(frame_start),
      .time_sync(time_sync),
      .load_value(load_value),
      .time_frame(time_frame),
      .time_now(time_now),
      .time_late(time_late)
  );

  // probes of the testbench
  wire load_pending_reg = u_routed.load_pending_reg;
  wire load_now = frame_start & load_pending_reg;
  wire sync_edge = u_routed.\u_sync.sync_reg & ~u_routed.sync_prev_reg;

endmodule
