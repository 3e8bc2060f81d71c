// The routed netlist of crs_timebase under the name and ports of the RTL module, for the unit
// testbench. The netlist keeps neither the voted flag word, the voted time_sync level nor the nets
// that the testbench reads, so they are formed again here from the netlist's own registers.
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

  crs_timebase_routed u_routed (
      .clk(clk),
      .rst_n(rst_n),
      .frame_start(frame_start),
      .time_sync(time_sync),
      .load_value(load_value),
      .time_frame(time_frame),
      .time_now(time_now),
      .time_late(time_late),
      .tmr_fix(tmr_fix)
  );

  // copy registers of the TMR words and the time_sync synchronizers, written from the netlist for
  // each run
  `include "tmr_cells.svh"

  // Flag word as the timebase votes it. A copy with even parity is good, and a lone good copy
  // outvotes the other two.
  function automatic logic [2:0] vote(input logic [3:0] copy0, input logic [3:0] copy1,
                                      input logic [3:0] copy2);
    logic [2:0] majority;
    logic [2:0] good;
    majority = (copy0[2:0] & copy1[2:0]) | (copy0[2:0] & copy2[2:0]) | (copy1[2:0] & copy2[2:0]);
    good = ~{^copy2, ^copy1, ^copy0};
    case (good)
      3'b001:  return copy0[2:0];
      3'b010:  return copy1[2:0];
      3'b100:  return copy2[2:0];
      default: return majority;
    endcase
  endfunction

  wire [2:0] flag_word = vote(
      gate_u_flags_word_reg[0], gate_u_flags_word_reg[1], gate_u_flags_word_reg[2]
  );

  // time_sync level, the majority of the three synchronizers
  wire sync_level = (gate_u_sync_sync_reg[0] & gate_u_sync_sync_reg[1])
                  | (gate_u_sync_sync_reg[0] & gate_u_sync_sync_reg[2])
                  | (gate_u_sync_sync_reg[1] & gate_u_sync_sync_reg[2]);

  // probes of the testbench
  wire load_pending = flag_word[1];
  wire load_now = frame_start & load_pending;
  wire sync_edge = sync_level & ~flag_word[2];

endmodule
