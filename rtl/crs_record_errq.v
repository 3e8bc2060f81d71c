`include "crs_defs.vh"

module crs_record_errq (
    input clk,
    input rst_n,

    // reports of the fifo halves and the descriptor buffers, in memory order
    input [ 3:0] new_valid,
    input [ 3:0] new_ue,
    input [19:0] new_addr,

    // reports the memories dropped, counted and lost
    input [3:0] drop_valid,
    input [3:0] drop_ue,

    // register checks that found an error, one memory identifier for all, with the address of
    // the one to log
    input [5:0] stage_found,
    input [5:0] stage_ue,
    input [7:0] stage_addr,

    // progress guard firing for the slot given
    input guard_found,
    input guard_slot,

    // failed control check of the writer's own registers
    input control_found,

    output [3:0] waiting,

    output        err_valid,
    output        err_ue,
    output [ 5:0] err_mem,
    output [15:0] err_addr,
    output [ 2:0] err_ce_count,
    output [ 2:0] err_ue_count,
    output        err_lost,
    output        tmr_fix
);

  localparam ERR_SOURCES = 4;
  localparam STAGE_SOURCES = 6;
  localparam ERR_COUNT_W = 6;
  localparam [ERR_COUNT_W-1:0] ERR_COUNT_MAX = {ERR_COUNT_W{1'b1}};

  localparam WAIT_W = 2 * ERR_SOURCES * ERR_COUNT_W + 2 * ERR_COUNT_W + 3;

  // error reports waiting, counted per memory and kind, voted values of u_wait_word
  wire [ERR_COUNT_W-1:0] err_ce_count_reg [0:ERR_SOURCES-1];
  wire                   wait_fix;
  wire                   count_fix;
  wire [ERR_COUNT_W-1:0] err_ue_count_reg [0:ERR_SOURCES-1];
  reg  [ERR_COUNT_W-1:0] err_ce_count_next[0:ERR_SOURCES-1];
  reg  [ERR_COUNT_W-1:0] err_ue_count_next[0:ERR_SOURCES-1];
  // last addresses and the port, voted values of u_last_word and u_port
  wire [            4:0] err_last_addr_reg[0:ERR_SOURCES-1];
  wire                   err_valid_reg;
  wire                   err_lost_reg;
  wire                   err_ue_reg;
  wire [            5:0] err_mem_reg;
  wire [            7:0] err_addr_reg;
  reg  [           19:0] err_last_addr_next;
  reg                    err_lost_next;
  reg                    err_ue_next;
  reg  [            5:0] err_mem_next;
  reg  [            7:0] err_addr_next;
  wire                   last_fix;
  wire                   port_fix;

  wire [            3:0] err_waiting;
  wire [            3:0] err_ue_waiting;
  wire [            3:0] err_take_ue;
  reg  [            3:0] err_pick;

  generate
    genvar source;
    for (source = 0; source < ERR_SOURCES; source = source + 1) begin : g_err_waiting
      assign err_ue_waiting[source] = (err_ue_count_reg[source] != {ERR_COUNT_W{1'b0}});
      assign err_waiting[source] = (err_ce_count_reg[source] != {ERR_COUNT_W{1'b0}}) ||
          err_ue_waiting[source];
    end
  endgenerate

  always @(*) begin
    casez (err_waiting)
      4'b???1: err_pick = 4'b0001;
      4'b??10: err_pick = 4'b0010;
      4'b?100: err_pick = 4'b0100;
      4'b1000: err_pick = 4'b1000;
      default: err_pick = 4'b0000;
    endcase
  end

  // A memory that reports again before its last report has left is counted, not overwritten.
  // Reports that wait together leave with the memory's latest address, uncorrectable ones first.
  assign err_take_ue = err_pick & err_ue_waiting;

  // The guard's report waits in a place of its own, behind the memory reports and ahead of the
  // register checks. A second fire while one waits is counted and lost.
  wire guard_wait_reg;
  wire guard_addr_reg;
  reg  guard_wait_next;
  reg  guard_addr_next;
  wire guard_lost_reg;
  wire guard_pick = guard_wait_reg && !(|err_waiting);

  always @(*) begin
    guard_wait_next = guard_wait_reg;
    guard_addr_next = guard_addr_reg;
    if (guard_found) begin
      guard_wait_next = 1'b1;
      guard_addr_next = guard_slot;
    end else if (guard_pick) begin
      guard_wait_next = 1'b0;
    end
  end

  // register reports wait behind every memory report, counted per kind with the latest address
  wire [ERR_COUNT_W-1:0] stage_ce_count_reg;
  wire [ERR_COUNT_W-1:0] stage_ue_count_reg;
  reg [ERR_COUNT_W-1:0] stage_ce_count_next;
  reg [ERR_COUNT_W-1:0] stage_ue_count_next;
  wire [7:0] stage_ce_addr_reg;
  wire [7:0] stage_ue_addr_reg;
  wire stage_lost_reg;
  reg [7:0] stage_ce_addr_next;
  reg [7:0] stage_ue_addr_next;
  wire stage_fix;
  wire stage_new_ce = (stage_found != 6'd0) && (stage_ue == 6'd0);
  wire stage_new_ue = (stage_ue != 6'd0);
  wire stage_ce_waiting = (stage_ce_count_reg != {ERR_COUNT_W{1'b0}});
  wire stage_ue_waiting = (stage_ue_count_reg != {ERR_COUNT_W{1'b0}});
  wire stage_pick = (stage_ce_waiting || stage_ue_waiting) && !(|err_waiting) && !guard_wait_reg;

  // The control check's report waits in a place of its own and leaves last, after the register
  // checks. A second failure while one waits is counted and lost.
  wire control_wait_reg;
  reg  control_wait_next;
  wire control_lost_reg;
  wire control_pick = control_wait_reg && !(|err_waiting) && !guard_wait_reg &&
      !stage_ce_waiting && !stage_ue_waiting;

  always @(*) begin
    control_wait_next = control_wait_reg;
    if (control_found) control_wait_next = 1'b1;
    else if (control_pick) control_wait_next = 1'b0;
  end
  wire stage_take_ue = stage_pick && stage_ue_waiting;
  wire stage_take_ce = stage_pick && !stage_ue_waiting;
  wire stage_several = |(stage_found & (stage_found - 6'd1));
  wire stage_full_ce = stage_new_ce && !stage_take_ce && (stage_ce_count_reg == ERR_COUNT_MAX);
  wire stage_full_ue = stage_new_ue && !stage_take_ue && (stage_ue_count_reg == ERR_COUNT_MAX);

  always @(*) begin
    stage_ce_count_next = stage_ce_count_reg;
    stage_ue_count_next = stage_ue_count_reg;
    if (stage_new_ce && !stage_take_ce && !stage_full_ce)
      stage_ce_count_next = stage_ce_count_reg + 1'b1;
    else if (!stage_new_ce && stage_take_ce) stage_ce_count_next = stage_ce_count_reg - 1'b1;
    if (stage_new_ue && !stage_take_ue && !stage_full_ue)
      stage_ue_count_next = stage_ue_count_reg + 1'b1;
    else if (!stage_new_ue && stage_take_ue) stage_ue_count_next = stage_ue_count_reg - 1'b1;
  end

  always @(*) begin
    stage_ce_addr_next = stage_ce_addr_reg;
    stage_ue_addr_next = stage_ue_addr_reg;
    if (stage_new_ce) stage_ce_addr_next = stage_addr;
    if (stage_new_ue) stage_ue_addr_next = stage_addr;
  end

  // the addresses wait with their reports, and the lost pulse sets OVERFLOW
  crs_tmr_word #(
      .WIDTH(17),
      .RESET(17'd0)
  ) u_stage_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        stage_ce_addr_next, stage_ue_addr_next, stage_several || stage_full_ce || stage_full_ue
      }),
      .value({stage_ce_addr_reg, stage_ue_addr_reg, stage_lost_reg}),
      .fix(stage_fix)
  );

  always @(*) begin : err_queue
    integer index;
    for (index = 0; index < ERR_SOURCES; index = index + 1) begin
      err_ce_count_next[index] = err_ce_count_reg[index];
      err_ue_count_next[index] = err_ue_count_reg[index];
      if (new_valid[index] && new_ue[index]) begin
        if (!err_take_ue[index] && err_ue_count_reg[index] != ERR_COUNT_MAX)
          err_ue_count_next[index] = err_ue_count_reg[index] + 1'b1;
      end else if (err_take_ue[index]) begin
        err_ue_count_next[index] = err_ue_count_reg[index] - 1'b1;
      end
      if (new_valid[index] && !new_ue[index]) begin
        if ((err_take_ue[index] || !err_pick[index]) && err_ce_count_reg[index] != ERR_COUNT_MAX)
          err_ce_count_next[index] = err_ce_count_reg[index] + 1'b1;
      end else if (err_pick[index] && !err_take_ue[index]) begin
        err_ce_count_next[index] = err_ce_count_reg[index] - 1'b1;
      end
    end
  end

  // The waiting counts and places live until their reports leave, which can be events later, so
  // a flip would repeat stale reports or lose waiting ones.
  wire [WAIT_W-1:0] wait_next;
  wire [WAIT_W-1:0] wait_value;

  generate
    for (source = 0; source < ERR_SOURCES; source = source + 1) begin : g_wait
      assign wait_next[2*ERR_COUNT_W*source+:2*ERR_COUNT_W] = {
        err_ue_count_next[source], err_ce_count_next[source]
      };
      assign err_ce_count_reg[source] = wait_value[2*ERR_COUNT_W*source+:ERR_COUNT_W];
      assign err_ue_count_reg[source] = wait_value[2*ERR_COUNT_W*source+ERR_COUNT_W+:ERR_COUNT_W];
    end
  endgenerate

  assign wait_next[WAIT_W-1:2*ERR_SOURCES*ERR_COUNT_W] = {
    stage_ue_count_next, stage_ce_count_next, guard_wait_next, guard_addr_next, control_wait_next
  };
  assign {stage_ue_count_reg, stage_ce_count_reg, guard_wait_reg, guard_addr_reg,
          control_wait_reg} = wait_value[WAIT_W-1:2*ERR_SOURCES*ERR_COUNT_W];

  crs_tmr_word #(
      .WIDTH(WAIT_W),
      .RESET({WAIT_W{1'b0}})
  ) u_wait_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(wait_next),
      .value(wait_value),
      .fix(wait_fix)
  );

  assign tmr_fix = wait_fix | count_fix | stage_fix | last_fix | port_fix;

  // every word is counted, also when its memory's waiting count is full
  crs_err_tally #(
      .SOURCES(2 * ERR_SOURCES + STAGE_SOURCES + 2)
  ) u_err_count (
      .clk(clk),
      .rst_n(rst_n),
      .found_valid({control_found, guard_found, drop_valid, stage_found, new_valid}),
      .found_ue({2'b11, drop_ue, stage_ue, new_ue}),
      .ce_count(err_ce_count),
      .ue_count(err_ue_count),
      .tmr_fix(count_fix)
  );

  always @(*) begin : err_full
    integer index;
    err_lost_next = |drop_valid;
    for (index = 0; index < ERR_SOURCES; index = index + 1) begin
      if (new_valid[index] && new_ue[index] && !err_take_ue[index] &&
          err_ue_count_reg[index] == ERR_COUNT_MAX)
        err_lost_next = 1'b1;
      if (new_valid[index] && !new_ue[index] && (err_take_ue[index] || !err_pick[index]) &&
          err_ce_count_reg[index] == ERR_COUNT_MAX)
        err_lost_next = 1'b1;
    end
  end

  assign err_lost = err_lost_reg || stage_lost_reg || guard_lost_reg || control_lost_reg;

  always @(*) begin : err_data
    integer index;
    err_ue_next   = err_ue_reg;
    err_addr_next = err_addr_reg;
    err_mem_next  = err_mem_reg;
    for (index = 0; index < ERR_SOURCES; index = index + 1) begin
      err_last_addr_next[5*index+:5] = new_valid[index] ? new_addr[5*index+:5] :
          err_last_addr_reg[index];
      if (err_pick[index]) begin
        err_ue_next   = err_ue_waiting[index];
        err_addr_next = {3'd0, err_last_addr_reg[index]};
        err_mem_next  = `CRS_MEM_PAY_FIFO + index[5:0];
      end
    end
    if (guard_pick) begin
      err_ue_next   = 1'b1;
      err_addr_next = {7'd0, guard_addr_reg};
      err_mem_next  = `CRS_MEM_GUARD;
    end
    if (stage_pick) begin
      err_ue_next   = stage_ue_waiting;
      err_addr_next = stage_ue_waiting ? stage_ue_addr_reg : stage_ce_addr_reg;
      err_mem_next  = `CRS_MEM_STG_RECORD;
    end
    if (control_pick) begin
      err_ue_next   = 1'b1;
      err_addr_next = 8'd1;
      err_mem_next  = `CRS_MEM_CTL_PAYLOAD;
    end
  end

  // A flip in the port or a held address would add, lose or misaddress a report, so both are
  // voted. The port word also holds the lost pulses of the guard and the control check.
  crs_tmr_word #(
      .WIDTH(20),
      .RESET(20'd0)
  ) u_last_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(err_last_addr_next),
      .value({err_last_addr_reg[3], err_last_addr_reg[2], err_last_addr_reg[1], err_last_addr_reg[0]}),
      .fix(last_fix)
  );

  crs_tmr_word #(
      .WIDTH(19),
      .RESET(19'd0)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        |err_waiting || guard_wait_reg || stage_ce_waiting || stage_ue_waiting || control_wait_reg,
        err_lost_next,
        guard_found && guard_wait_reg && !guard_pick,
        control_found && control_wait_reg && !control_pick,
        err_ue_next,
        err_mem_next,
        err_addr_next
      }),
      .value({
        err_valid_reg,
        err_lost_reg,
        guard_lost_reg,
        control_lost_reg,
        err_ue_reg,
        err_mem_reg,
        err_addr_reg
      }),
      .fix(port_fix)
  );

  assign waiting = err_waiting;
  assign err_valid = err_valid_reg;
  assign err_ue = err_ue_reg;
  assign err_mem = err_mem_reg;
  assign err_addr = {8'd0, err_addr_reg};

endmodule
