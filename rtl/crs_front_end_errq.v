`include "crs_defs.vh"

module crs_front_end_errq (
    input         clk,
    input         rst_n,
    input         filter_err_valid,
    input         filter_err_ue,
    input  [ 3:0] filter_err_addr,
    input         filter_drop_valid,
    input         filter_drop_ue,
    input         ms_err_valid,
    input         ms_err_ue,
    input  [ 3:0] ms_err_addr,
    input         ms_drop_valid,
    input         ms_drop_ue,
    output        err_valid,
    output        err_ue,
    output [ 5:0] err_mem,
    output [15:0] err_addr,
    output [ 2:0] err_ce_count,
    output [ 2:0] err_ue_count,
    output        err_lost,
    output        tmr_fix
);

  // two memories into one port through a two-entry queue
  wire    [ 1:0] queue_valid;
  wire           queue_fix;
  wire           count_fix;
  wire           port_fix;
  wire    [11:0] queue_entry_reg;
  wire    [ 5:0] port_entry;
  reg     [ 5:0] entry           [0:3];
  reg     [ 3:0] entry_valid;
  reg     [ 5:0] pick            [0:2];
  reg     [ 2:0] pick_valid;
  integer        index;
  integer        slot;

  always @(*) begin
    entry[0]    = queue_entry_reg[5:0];
    entry[1]    = queue_entry_reg[11:6];
    entry[2]    = {filter_err_ue, 1'b0, filter_err_addr};
    entry[3]    = {ms_err_ue, 1'b1, ms_err_addr};
    entry_valid = {ms_err_valid, filter_err_valid, queue_valid};
    pick[0]     = 6'd0;
    pick[1]     = 6'd0;
    pick[2]     = 6'd0;
    pick_valid  = 3'd0;
    slot        = 0;
    for (index = 0; index < 4; index = index + 1) begin
      if (entry_valid[index] && slot < 3) begin
        pick[slot]       = entry[index];
        pick_valid[slot] = 1'b1;
        slot             = slot + 1;
      end
    end
  end

  crs_tmr_word #(
      .WIDTH(2),
      .RESET(2'b00)
  ) u_queue_valid (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(pick_valid[2:1]),
      .value(queue_valid),
      .fix(queue_fix)
  );

  // waiting entries and the registered port
  crs_tmr_word #(
      .WIDTH(20),
      .RESET(20'd0)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        pick[2], pick[1], pick[0], pick_valid[0], (&entry_valid) | filter_drop_valid | ms_drop_valid
      }),
      .value({queue_entry_reg, port_entry, err_valid, err_lost}),
      .fix(port_fix)
  );

  crs_err_tally #(
      .SOURCES(4)
  ) u_err_count (
      .clk(clk),
      .rst_n(rst_n),
      .found_valid({ms_drop_valid, filter_drop_valid, ms_err_valid, filter_err_valid}),
      .found_ue({ms_drop_ue, filter_drop_ue, ms_err_ue, filter_err_ue}),
      .ce_count(err_ce_count),
      .ue_count(err_ue_count),
      .tmr_fix(count_fix)
  );

  assign err_ue   = port_entry[5];
  assign err_mem  = port_entry[4] ? `CRS_MEM_FE_MS : `CRS_MEM_FE_FILTER;
  assign err_addr = {12'd0, port_entry[3:0]};
  assign tmr_fix  = queue_fix | count_fix | port_fix;

endmodule
