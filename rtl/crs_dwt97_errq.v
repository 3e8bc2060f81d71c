module crs_dwt97_errq #(
    parameter SOURCES  = 14,
    parameter UNLOGGED = 1
) (
    input                   clk,
    input                   rst_n,
    input  [   SOURCES-1:0] report_valid,
    input  [   SOURCES-1:0] report_ue,
    input  [ 6*SOURCES-1:0] report_mem,
    input  [16*SOURCES-1:0] report_addr,
    input  [  UNLOGGED-1:0] unlogged,
    input  [   SOURCES-1:0] dropped,
    input  [   SOURCES-1:0] dropped_ue,
    output                  err_valid,
    output                  err_ue,
    output [           5:0] err_mem,
    output [          15:0] err_addr,
    output [           2:0] err_ce_count,
    output [           2:0] err_ue_count,
    output                  err_lost,
    output                  tmr_fix
);

  localparam DEPTH = 2;
  localparam COUNT_W = 2;
  localparam ENTRY_W = 6 + 16 + 1;
  localparam TALLY_W = 8;
  localparam [TALLY_W-1:0] COUNT_MAX = 8'd7;
  localparam FLAG_W = 32;

  // voted values of the TMR words below
  wire [DEPTH*ENTRY_W-1:0] queue_reg;
  wire [      COUNT_W-1:0] count_reg;
  wire                     err_valid_reg;
  wire [      ENTRY_W-1:0] err_entry_reg;
  wire                     err_lost_reg;
  wire [      TALLY_W-1:0] ce_pending_reg;
  wire [      TALLY_W-1:0] ue_pending_reg;
  wire [      TALLY_W-1:0] lost_pending_reg;
  wire [              2:0] ce_count_reg;
  wire [              2:0] ue_count_reg;

  reg  [DEPTH*ENTRY_W-1:0] queue_next;
  reg  [      COUNT_W-1:0] count_next;
  reg  [      TALLY_W-1:0] ce_new;
  reg  [      TALLY_W-1:0] ue_new;
  reg                      first_valid;
  reg                      second_valid;
  reg  [      ENTRY_W-1:0] first_entry;
  reg  [      ENTRY_W-1:0] second_entry;
  wire                     pop;
  wire [      COUNT_W-1:0] kept;
  wire [      TALLY_W-1:0] valid_count;
  wire [      TALLY_W-1:0] valid_but_one;
  wire [      TALLY_W-1:0] valid_but_two;
  wire [      TALLY_W-1:0] unlogged_count;
  wire [      TALLY_W-1:0] dropped_ce_count;
  wire [      TALLY_W-1:0] dropped_ue_count;
  wire [      TALLY_W-1:0] lost_fixed;
  wire [      TALLY_W-1:0] lost_new_empty;
  wire [      TALLY_W-1:0] lost_new_one;
  wire [      TALLY_W-1:0] lost_new;
  wire [      TALLY_W-1:0] lost_negated;
  wire                     lost_none;
  wire [      TALLY_W-1:0] lost_rest;
  wire [      TALLY_W-1:0] lost_next;
  wire [      TALLY_W-1:0] ce_total;
  wire [      TALLY_W-1:0] ue_total;
  wire [      TALLY_W-1:0] ce_over;
  wire [      TALLY_W-1:0] ue_over;
  wire                     ce_carry;
  wire                     ue_carry;
  wire [              2:0] ce_out;
  wire [              2:0] ue_out;
  wire [      TALLY_W-1:0] ce_next;
  wire [      TALLY_W-1:0] ue_next;
  wire [       FLAG_W-1:0] valid_flags;
  wire [       FLAG_W-1:0] ce_flags;
  wire [       FLAG_W-1:0] ue_flags;
  wire [       FLAG_W-1:0] unlogged_flags;
  wire [       FLAG_W-1:0] dropped_ce_flags;
  wire [       FLAG_W-1:0] dropped_ue_flags;
  wire [       FLAG_W-1:0] lost_flags;
  wire [              5:0] word_fix;

  // population count of up to 32 flags as a tree of four-bit group counts
  function [TALLY_W-1:0] ones;
    input [FLAG_W-1:0] flags;
    reg [3*8-1:0] group_count;
    reg [4*4-1:0] pair_count;
    reg [5*2-1:0] quad_count;
    integer group;
    begin
      for (group = 0; group < 8; group = group + 1) begin
        group_count[3*group+:3] = {2'd0, flags[4*group+3]} + {2'd0, flags[4*group+2]} +
            {2'd0, flags[4*group+1]} + {2'd0, flags[4*group]};
      end
      for (group = 0; group < 4; group = group + 1) begin
        pair_count[4*group+:4] = {1'b0, group_count[6*group+:3]} +
            {1'b0, group_count[6*group+3+:3]};
      end
      for (group = 0; group < 2; group = group + 1) begin
        quad_count[5*group+:5] = {1'b0, pair_count[8*group+:4]} + {1'b0, pair_count[8*group+4+:4]};
      end
      ones = {{TALLY_W - 6{1'b0}}, {1'b0, quad_count[0+:5]} + {1'b0, quad_count[5+:5]}};
    end
  endfunction

  // the oldest entry leaves every cycle, and the first two arrivals in source order take the
  // free places, so the two lowest reports are found by priority rather than by a running count
  assign pop  = (count_reg != {COUNT_W{1'b0}});
  assign kept = count_reg - {{COUNT_W - 1{1'b0}}, pop};

  always @(*) begin : arrivals
    integer source;
    first_valid  = 1'b0;
    second_valid = 1'b0;
    first_entry  = {ENTRY_W{1'b0}};
    second_entry = {ENTRY_W{1'b0}};
    for (source = SOURCES - 1; source >= 0; source = source - 1) begin
      if (report_valid[source]) begin
        second_valid = first_valid | second_valid;
        second_entry = first_valid ? first_entry : second_entry;
        first_valid  = 1'b1;
        first_entry  = {report_mem[source*6+:6], report_addr[source*16+:16], report_ue[source]};
      end
    end
  end

  // the unlogged corrections come from registers, so their count is added off the report path
  assign valid_flags = {{FLAG_W - SOURCES{1'b0}}, report_valid};
  assign ce_flags = {{FLAG_W - SOURCES{1'b0}}, report_valid & ~report_ue};
  assign ue_flags = {{FLAG_W - SOURCES{1'b0}}, report_valid & report_ue};
  assign unlogged_flags = {{FLAG_W - UNLOGGED{1'b0}}, unlogged};
  assign unlogged_count = ones(unlogged_flags);
  assign dropped_ce_flags = {{FLAG_W - SOURCES{1'b0}}, dropped & ~dropped_ue};
  assign dropped_ue_flags = {{FLAG_W - SOURCES{1'b0}}, dropped & dropped_ue};
  assign dropped_ce_count = ones(dropped_ce_flags);
  assign dropped_ue_count = ones(dropped_ue_flags);
  assign lost_flags = {{FLAG_W - UNLOGGED - SOURCES{1'b0}}, unlogged, dropped};

  always @(*) begin : tally
    ce_new = ones(ce_flags) + unlogged_count + dropped_ce_count;
    ue_new = ones(ue_flags) + dropped_ue_count;
  end

  always @(*) begin : place
    queue_next = queue_reg;
    if (pop) queue_next[0+:ENTRY_W] = queue_reg[ENTRY_W+:ENTRY_W];
    count_next = kept;
    if (kept == {COUNT_W{1'b0}}) begin
      if (first_valid) queue_next[0+:ENTRY_W] = first_entry;
      if (second_valid) queue_next[ENTRY_W+:ENTRY_W] = second_entry;
      count_next = {1'b0, first_valid} + {1'b0, second_valid};
    end else if (kept == 2'd1) begin
      if (first_valid) queue_next[ENTRY_W+:ENTRY_W] = first_entry;
      count_next = kept + {1'b0, first_valid};
    end
  end

  // Reports that found no place, corrections counted without a report and reports dropped by a
  // memory give one err_lost pulse each over the following cycles. The reports without a place
  // are counted for both fills of the queue, and the voted count picks one.
  assign valid_count = ones(valid_flags);
  assign valid_but_one = (valid_count > 8'd1) ? valid_count - 8'd1 : 8'd0;
  assign valid_but_two = (valid_count > 8'd2) ? valid_count - 8'd2 : 8'd0;
  assign lost_fixed = ones(lost_flags);
  assign lost_new_empty = lost_fixed + valid_but_two;
  assign lost_new_one = lost_fixed + valid_but_one;
  assign lost_new = (kept == {COUNT_W{1'b0}}) ? lost_new_empty : lost_new_one;

  // The pulse of this cycle is taken off in parallel with the sum, and the sum is zero exactly
  // when the new count is the negated tally, which is known before the new count.
  assign lost_negated = {TALLY_W{1'b0}} - lost_pending_reg;
  assign lost_none = (lost_new == lost_negated);
  assign lost_rest = (lost_pending_reg - 8'd1) + lost_new;
  assign lost_next = lost_none ? {TALLY_W{1'b0}} : lost_rest;

  // Counts go out at most seven a cycle, and a larger burst is carried to the next cycles. The
  // carried rest is summed in parallel with the total.
  assign ce_total = ce_pending_reg + ce_new;
  assign ue_total = ue_pending_reg + ue_new;
  assign ce_over = ce_pending_reg + (ce_new - COUNT_MAX);
  assign ue_over = ue_pending_reg + (ue_new - COUNT_MAX);
  assign ce_carry = (ce_total > COUNT_MAX);
  assign ue_carry = (ue_total > COUNT_MAX);
  assign ce_out = ce_carry ? COUNT_MAX[2:0] : ce_total[2:0];
  assign ue_out = ue_carry ? COUNT_MAX[2:0] : ue_total[2:0];
  assign ce_next = ce_carry ? ce_over : {TALLY_W{1'b0}};
  assign ue_next = ue_carry ? ue_over : {TALLY_W{1'b0}};

  // The queue count and the tallies carried to later cycles live across events, so a flip would
  // send stale entries or add counts that no error made. They are voted, the count with the lost
  // tally and the CE and UE tallies apart, because one wide word does not fit the cycle.
  crs_tmr_word #(
      .WIDTH(COUNT_W + TALLY_W),
      .RESET({(COUNT_W + TALLY_W) {1'b0}})
  ) u_count_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({count_next, lost_next}),
      .value({count_reg, lost_pending_reg}),
      .fix(word_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(2 * TALLY_W),
      .RESET({(2 * TALLY_W) {1'b0}})
  ) u_tally_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({ce_next, ue_next}),
      .value({ce_pending_reg, ue_pending_reg}),
      .fix(word_fix[1])
  );

  // The entries, the port and the counts sent out are voted as well, because a flip there adds,
  // loses or misaddresses a report or its count. Each entry is a word of its own to keep the
  // parity trees short.
  genvar held;
  generate
    for (held = 0; held < DEPTH; held = held + 1) begin : g_place
      crs_tmr_word #(
          .WIDTH(ENTRY_W),
          .RESET({ENTRY_W{1'b0}})
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(queue_next[held*ENTRY_W+:ENTRY_W]),
          .value(queue_reg[held*ENTRY_W+:ENTRY_W]),
          .fix(word_fix[2+held])
      );
    end
  endgenerate

  crs_tmr_word #(
      .WIDTH(ENTRY_W + 1),
      .RESET({(ENTRY_W + 1) {1'b0}})
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({queue_reg[0+:ENTRY_W], pop}),
      .value({err_entry_reg, err_valid_reg}),
      .fix(word_fix[4])
  );

  crs_tmr_word #(
      .WIDTH(7),
      .RESET(7'd0)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({ce_out, ue_out, !lost_none}),
      .value({ce_count_reg, ue_count_reg, err_lost_reg}),
      .fix(word_fix[5])
  );

  assign tmr_fix = |word_fix;

  assign err_valid = err_valid_reg;
  assign err_ue = err_valid_reg & err_entry_reg[0];
  assign err_addr = err_entry_reg[16:1];
  assign err_mem = err_entry_reg[ENTRY_W-1:17];
  assign err_ce_count = ce_count_reg;
  assign err_ue_count = ue_count_reg;
  assign err_lost = err_lost_reg;

endmodule
