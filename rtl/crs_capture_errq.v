`include "crs_defs.vh"

module crs_capture_errq #(
    parameter MACROS = 8,
    parameter ADDR_W = 11
) (
    input                      clk,
    input                      rst_n,
    input                      scrub_en,
    input                      scrub_tick,
    input  [       MACROS-1:0] ring_err_valid,
    input  [       MACROS-1:0] ring_err_ue,
    input  [MACROS*ADDR_W-1:0] ring_err_addr,
    input  [       MACROS-1:0] write_ce,
    input  [       MACROS-1:0] write_ue,
    input  [MACROS*ADDR_W-1:0] write_addr,
    input                      read_ce,
    input                      read_ue,
    input  [              5:0] read_addr,
    input                      guard_ue,
    input  [              1:0] guard_addr,
    input  [              2:0] ctl_found,
    output [       MACROS-1:0] ring_scrub_en,
    output [       MACROS-1:0] ring_scrub_tick,
    output                     err_valid,
    output                     err_ue,
    output [              5:0] err_mem,
    output [             15:0] err_addr,
    output [              2:0] err_ce_count,
    output [              2:0] err_ue_count,
    output                     err_lost,
    output                     tmr_fix
);

  localparam REPORT_W = 1 + ADDR_W;
  localparam HOLD = 4;
  localparam HOLD_COUNT_W = 3;

  genvar k;

  // Error reports wait in a queue per macro and leave lowest macro first. A macro with a report
  // waiting stops scrubbing, so at most two scrub reads and two readout reads can add to it, and
  // a tick in that time is kept until the queue is empty again.
  wire [              MACROS-1:0] tick_wait;
  wire [ MACROS*HOLD_COUNT_W-1:0] hold_count_reg;
  wire [              MACROS-1:0] count_fix;
  wire [              MACROS-1:0] tick_wait_fix;
  wire [              MACROS-1:0] hold_fix;
  wire [MACROS*HOLD*REPORT_W-1:0] hold_reg;
  wire                            report_valid;
  wire                            err_ue_reg;
  wire [                     5:0] err_mem_reg;
  wire [              ADDR_W+2:0] err_addr_reg;
  wire [              MACROS-1:0] hold_any;
  wire [              MACROS-1:0] send;
  wire [              MACROS-1:0] report_accept;

  generate
    for (k = 0; k < MACROS; k = k + 1) begin : g_report
      wire [HOLD_COUNT_W-1:0] count = hold_count_reg[k*HOLD_COUNT_W+:HOLD_COUNT_W];
      wire [HOLD_COUNT_W-1:0] kept = count - {{(HOLD_COUNT_W - 1) {1'b0}}, send[k]};
      wire [REPORT_W-1:0] incoming = {ring_err_ue[k], ring_err_addr[k*ADDR_W+:ADDR_W]};
      wire accept = ring_err_valid[k] & (kept != HOLD[HOLD_COUNT_W-1:0]);

      assign report_accept[k] = accept;

      assign hold_any[k] = (count != {HOLD_COUNT_W{1'b0}});
      if (k == 0) begin : g_first
        assign send[k] = hold_any[k];
      end else begin : g_rest
        assign send[k] = hold_any[k] & ~|hold_any[k-1:0];
      end

      assign ring_scrub_en[k]   = scrub_en & ~hold_any[k];
      assign ring_scrub_tick[k] = (scrub_tick | tick_wait[k]) & ~hold_any[k];

      // the count of waiting reports gates the macro's scrubber, so it is voted
      crs_tmr_word #(
          .WIDTH(HOLD_COUNT_W),
          .RESET({HOLD_COUNT_W{1'b0}})
      ) u_count (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(kept + {{(HOLD_COUNT_W - 1) {1'b0}}, accept}),
          .value(hold_count_reg[k*HOLD_COUNT_W+:HOLD_COUNT_W]),
          .fix(count_fix[k])
      );

      // a tick kept while reports wait
      crs_tmr_word #(
          .WIDTH(1),
          .RESET(1'b0)
      ) u_tick_wait (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(hold_any[k] & (tick_wait[k] | scrub_tick)),
          .value(tick_wait[k]),
          .fix(tick_wait_fix[k])
      );

      // waiting reports, voted because a flip would misaddress or change a logged report
      wire [HOLD*REPORT_W-1:0] held = hold_reg[k*HOLD*REPORT_W+:HOLD*REPORT_W];
      wire [HOLD*REPORT_W-1:0] held_next;

      genvar e;
      for (e = 0; e < HOLD; e = e + 1) begin : g_entry
        wire [REPORT_W-1:0] above;
        if (e + 1 < HOLD) begin : g_shift
          assign above = held[(e+1)*REPORT_W+:REPORT_W];
        end else begin : g_top
          assign above = incoming;
        end

        assign held_next[e*REPORT_W+:REPORT_W] = (accept && kept == e) ? incoming :
            send[k] ? above : held[e*REPORT_W+:REPORT_W];
      end

      crs_tmr_word #(
          .WIDTH(HOLD * REPORT_W),
          .RESET({(HOLD * REPORT_W) {1'b0}})
      ) u_hold (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(held_next),
          .value(hold_reg[k*HOLD*REPORT_W+:HOLD*REPORT_W]),
          .fix(hold_fix[k])
      );
    end
  endgenerate

  integer sender;
  reg [REPORT_W-1:0] sent;
  reg [2:0] sent_macro;
  always @(*) begin
    sent = {REPORT_W{1'b0}};
    sent_macro = 3'd0;
    for (sender = 0; sender < MACROS; sender = sender + 1) begin
      if (send[sender]) begin
        sent = hold_reg[sender*HOLD*REPORT_W+:REPORT_W];
        sent_macro = sender[2:0];
      end
    end
  end

  // Staging reports wait in one place per group and leave after every ring report. Of several
  // words found in one cycle the lowest uncorrectable one is reported, or the lowest corrected
  // one when none is uncorrectable.
  localparam STAGE_ADDR_W = ADDR_W + 3;

  wire                   write_hold_valid;
  wire                   write_hold_ue_reg;
  wire [STAGE_ADDR_W-1:0] write_hold_addr_reg;
  wire                   read_hold_valid;
  wire                   read_hold_ue_reg;
  wire [             5:0] read_hold_addr_reg;
  wire                   guard_hold_valid;
  wire [             1:0] guard_hold_addr_reg;
  wire                   ctl_hold_valid;
  wire [             1:0] ctl_hold_addr_reg;
  wire                   stage_lost;
  reg [STAGE_ADDR_W-1:0] write_first_addr;
  reg                    write_several;

  wire [MACROS-1:0] write_found = write_ce | write_ue;
  wire write_any = |write_found;
  wire write_any_ue = |write_ue;
  wire read_found = read_ce | read_ue;

  wire send_write = write_hold_valid & ~|hold_any;
  wire send_read = read_hold_valid & ~|hold_any & ~write_hold_valid;
  wire send_guard = guard_hold_valid & ~|hold_any & ~write_hold_valid & ~read_hold_valid;
  wire send_ctl = ctl_hold_valid & ~|hold_any & ~write_hold_valid & ~read_hold_valid &
      ~guard_hold_valid;
  wire write_accept = ~write_hold_valid | send_write;
  wire read_accept = ~read_hold_valid | send_read;
  wire guard_accept = ~guard_hold_valid | send_guard;
  wire ctl_any = |ctl_found;
  wire ctl_accept = ~ctl_hold_valid | send_ctl;
  wire ctl_several = (ctl_found[0] & ctl_found[1]) | (ctl_found[0] & ctl_found[2]) |
      (ctl_found[1] & ctl_found[2]);
  wire [1:0] ctl_first_addr = ctl_found[0] ? 2'd0 : ctl_found[1] ? 2'd1 : 2'd2;

  always @(*) begin : write_pick
    integer macro;
    reg found;
    found = 1'b0;
    write_first_addr = {STAGE_ADDR_W{1'b0}};
    write_several = 1'b0;
    for (macro = MACROS - 1; macro >= 0; macro = macro - 1) begin
      if (write_found[macro]) begin
        write_several = write_several | found;
        found = 1'b1;
        if (write_ue[macro] || !write_any_ue)
          write_first_addr = {macro[2:0], write_addr[macro*ADDR_W+:ADDR_W]};
      end
    end
  end

  // a flipped wait would lose a waiting report or log a stale one, so the waits are voted
  wire [3:0] stage_wait_next = {
    (ctl_any & ctl_accept) | (ctl_hold_valid & ~send_ctl),
    (guard_ue & guard_accept) | (guard_hold_valid & ~send_guard),
    (read_found & read_accept) | (read_hold_valid & ~send_read),
    (write_any & write_accept) | (write_hold_valid & ~send_write)
  };
  wire stage_fix;

  crs_tmr_word #(
      .WIDTH(4),
      .RESET(4'd0)
  ) u_stage_wait (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(stage_wait_next),
      .value({ctl_hold_valid, guard_hold_valid, read_hold_valid, write_hold_valid}),
      .fix(stage_fix)
  );

  // reports lost to OVERFLOW, and the valid of the report port, voted like the waits
  wire stage_lost_next = write_several | (write_any & ~write_accept) | (read_found & ~read_accept) |
      (guard_ue & ~guard_accept) | ctl_several | (ctl_any & ~ctl_accept);
  wire [1:0] report_fix;

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_stage_lost (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(stage_lost_next),
      .value(stage_lost),
      .fix(report_fix[0])
  );

  // staging reports held, voted like the ring reports
  localparam STAGE_HOLD_W = STAGE_ADDR_W + 12;
  wire [STAGE_HOLD_W-1:0] stage_hold_next = {
    (write_any & write_accept) ? write_any_ue : write_hold_ue_reg,
    (write_any & write_accept) ? write_first_addr : write_hold_addr_reg,
    (read_found & read_accept) ? read_ue : read_hold_ue_reg,
    (read_found & read_accept) ? read_addr : read_hold_addr_reg,
    (guard_ue & guard_accept) ? guard_addr : guard_hold_addr_reg,
    (ctl_any & ctl_accept) ? ctl_first_addr : ctl_hold_addr_reg
  };
  wire stage_hold_fix;

  crs_tmr_word #(
      .WIDTH(STAGE_HOLD_W),
      .RESET({STAGE_HOLD_W{1'b0}})
  ) u_stage_hold (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(stage_hold_next),
      .value({
        write_hold_ue_reg,
        write_hold_addr_reg,
        read_hold_ue_reg,
        read_hold_addr_reg,
        guard_hold_addr_reg,
        ctl_hold_addr_reg
      }),
      .fix(stage_hold_fix)
  );

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_err_valid (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(|send | send_write | send_read | send_guard | send_ctl),
      .value(report_valid),
      .fix(report_fix[1])
  );

  // registered report port
  reg                    port_ue_next;
  reg [STAGE_ADDR_W-1:0] port_addr_next;
  reg [             5:0] port_mem_next;
  wire                   port_fix;

  always @(*) begin
    if (|send) begin
      port_ue_next   = sent[REPORT_W-1];
      port_addr_next = {3'd0, sent[ADDR_W-1:0]};
      port_mem_next  = `CRS_MEM_RING0 + {3'd0, sent_macro};
    end else if (send_write) begin
      port_ue_next   = write_hold_ue_reg;
      port_addr_next = write_hold_addr_reg;
      port_mem_next  = `CRS_MEM_STG_RING_WRITE;
    end else if (send_read) begin
      port_ue_next   = read_hold_ue_reg;
      port_addr_next = {{(STAGE_ADDR_W - 6) {1'b0}}, read_hold_addr_reg};
      port_mem_next  = `CRS_MEM_STG_READOUT;
    end else if (send_guard) begin
      port_ue_next   = 1'b1;
      port_addr_next = {{(STAGE_ADDR_W - 2) {1'b0}}, guard_hold_addr_reg};
      port_mem_next  = `CRS_MEM_READOUT_GUARD;
    end else begin
      port_ue_next   = 1'b1;
      port_addr_next = {{(STAGE_ADDR_W - 2) {1'b0}}, ctl_hold_addr_reg};
      port_mem_next  = `CRS_MEM_CTL_CAPTURE;
    end
  end

  crs_tmr_word #(
      .WIDTH(STAGE_ADDR_W + 7),
      .RESET({(STAGE_ADDR_W + 7) {1'b0}})
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({port_ue_next, port_addr_next, port_mem_next}),
      .value({err_ue_reg, err_addr_reg, err_mem_reg}),
      .fix(port_fix)
  );

  assign err_valid = report_valid;
  assign err_ue = report_valid & err_ue_reg;
  assign err_mem = err_mem_reg;
  assign err_addr = {{(16 - STAGE_ADDR_W) {1'b0}}, err_addr_reg};

  wire tally_fix;

  // every word is counted, also when its report finds the queue full
  crs_err_tally #(
      .SOURCES(2 * MACROS + 5)
  ) u_err_count (
      .clk(clk),
      .rst_n(rst_n),
      .found_valid({ctl_found, guard_ue, read_found, write_found, ring_err_valid}),
      .found_ue({ctl_found, guard_ue, read_ue, write_ue, ring_err_ue}),
      .ce_count(err_ce_count),
      .ue_count(err_ue_count),
      .tmr_fix(tally_fix)
  );

  assign err_lost = |(ring_err_valid & ~report_accept) | stage_lost;
  assign tmr_fix  = |count_fix | |tick_wait_fix | |hold_fix | stage_fix | stage_hold_fix | port_fix |
      |report_fix | tally_fix;

endmodule
