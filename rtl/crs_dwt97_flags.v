module crs_dwt97_flags #(
    parameter LEVELS      = 5,
    parameter CHANNELS    = 16,
    parameter FLAG_GROUPS = CHANNELS * LEVELS / 8
) (
    input clk,
    input rst_n,

    // slot and context writes
    input              slot_valid,
    input              slot_first,
    input              event_clear,
    input [LEVELS-1:0] ctx_write,
    input [       3:0] w_channel,

    // flags after correction, and the check of the slot
    output                       flag_check,
    output [CHANNELS*LEVELS-1:0] written_fixed,
    output [    FLAG_GROUPS-1:0] written_ue,

    // report to the error queue
    output                   flag_report,
    output                   flag_report_ue,
    output [            3:0] flag_report_addr,
    output [FLAG_GROUPS-1:0] flag_unlogged,
    output                   counted_bad,
    output                   tmr_fix
);

  reg  [CHANNELS*LEVELS-1:0] written_reg;
  reg  [  FLAG_GROUPS*5-1:0] written_check_reg;
  reg  [CHANNELS*LEVELS-1:0] written_set;
  wire [CHANNELS*LEVELS-1:0] written_next;
  wire [  FLAG_GROUPS*5-1:0] written_check_next;
  wire [    FLAG_GROUPS-1:0] written_ce;

  assign flag_check = slot_valid & ~slot_first;

  always @(*) begin : flag_sets
    integer level;
    written_set = {CHANNELS * LEVELS{1'b0}};
    for (level = 0; level < LEVELS; level = level + 1) begin
      if (ctx_write[level]) written_set[{level[2:0], w_channel}] = 1'b1;
    end
  end

  // a group corrected by a check is written back with new check bits. Otherwise a set flag
  // keeps the group's syndrome, so that an upset stays visible to the next check, unless the
  // set flag is the bit in error.
  genvar group_gen;
  generate
    for (group_gen = 0; group_gen < FLAG_GROUPS; group_gen = group_gen + 1) begin : g_flag_group
      wire [ 7:0] stored = written_reg[group_gen*8+:8];
      wire [ 7:0] set = written_set[group_gen*8+:8];
      wire [ 7:0] fixed;
      wire [ 4:0] syndrome;
      wire [ 7:0] group_next;
      // verilator lint_off UNUSEDSIGNAL
      // only the check bits of the new group are kept
      wire [12:0] recoded;
      // verilator lint_on UNUSEDSIGNAL
      wire        corrected;
      wire        keep_syndrome;

      crs_secded_dec #(
          .DATA_W(8)
      ) u_dec (
          .code({written_check_reg[group_gen*5+:5], stored}),
          .data(fixed),
          .ce(written_ce[group_gen]),
          .ue(written_ue[group_gen]),
          .syndrome(syndrome)
      );

      assign corrected = flag_check & written_ce[group_gen];
      assign group_next = (corrected ? fixed : stored) | set;
      assign keep_syndrome = ~corrected & ~|((stored ^ fixed) & set);

      crs_secded_enc #(
          .DATA_W(8)
      ) u_enc (
          .data(group_next),
          .code(recoded)
      );

      assign written_fixed[group_gen*8+:8] = fixed;
      assign written_next[group_gen*8+:8] = group_next;
      assign written_check_next[group_gen*5+:5] = recoded[12:8] ^ (keep_syndrome ? syndrome : 5'd0);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg       <= {CHANNELS * LEVELS{1'b0}};
      written_check_reg <= {FLAG_GROUPS * 5{1'b0}};
    end else if ((slot_valid && slot_first) || event_clear) begin
      written_reg       <= {CHANNELS * LEVELS{1'b0}};
      written_check_reg <= {FLAG_GROUPS * 5{1'b0}};
    end else begin
      written_reg       <= written_next;
      written_check_reg <= written_check_next;
    end
  end

  // every corrected group counts, because it is written back. An uncorrectable group counts
  // once per event, as it stays until the next event clears the flags. One report is logged,
  // the uncorrectable group or else the lowest corrected one, and the others only count.
  reg                    flag_ue_counted_reg;
  reg                    counted_check_reg;
  wire                   flag_ue_counted_next;
  reg  [            3:0] flag_report_addr_reg;
  wire [            1:0] report_fix;
  reg  [            3:0] flag_ue_group;
  reg  [            3:0] flag_ce_group;
  wire [FLAG_GROUPS-1:0] flag_ce_found;
  wire [FLAG_GROUPS-1:0] flag_ce_lowest;
  wire                   flag_ue_found;

  assign flag_ce_found  = {FLAG_GROUPS{flag_check}} & written_ce;
  assign flag_ce_lowest = flag_ce_found & (~flag_ce_found + 1'b1);
  assign flag_ue_found  = flag_check & (|written_ue) & ~flag_ue_counted_reg;
  assign flag_ue_counted_next = ~(slot_valid & slot_first) & ~event_clear &
      (flag_ue_found | flag_ue_counted_reg);

  always @(*) begin : flag_pick
    integer group;
    flag_ue_group = 4'd0;
    flag_ce_group = 4'd0;
    for (group = FLAG_GROUPS - 1; group >= 0; group = group - 1) begin
      if (written_ue[group]) flag_ue_group = group[3:0];
      if (written_ce[group]) flag_ce_group = group[3:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flag_ue_counted_reg <= 1'b0;
    end else begin
      flag_ue_counted_reg <= flag_ue_counted_next;
    end
  end

  // The report and count flags are voted, because a flip would add, lose or reclassify a count.
  // The logged group stays plain.
  crs_tmr_word #(
      .WIDTH(2),
      .RESET(2'd0)
  ) u_report (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({flag_ue_found, flag_ue_found | (|flag_ce_found)}),
      .value({flag_report_ue, flag_report}),
      .fix(report_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(FLAG_GROUPS),
      .RESET({FLAG_GROUPS{1'b0}})
  ) u_unlogged (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(flag_ue_found ? flag_ce_found : flag_ce_found & ~flag_ce_lowest),
      .value(flag_unlogged),
      .fix(report_fix[1])
  );

  always @(posedge clk) begin
    flag_report_addr_reg <= flag_ue_found ? flag_ue_group : flag_ce_group;
  end

  // The counted flag keeps an inverted copy as its check bit, because an equal copy would be
  // merged with it.
  always @(posedge clk) begin
    if (!rst_n) counted_check_reg <= 1'b1;
    else counted_check_reg <= ~flag_ue_counted_next;
  end

  assign counted_bad = counted_check_reg == flag_ue_counted_reg;

  assign flag_report_addr = flag_report_addr_reg;
  assign tmr_fix          = |report_fix;

endmodule
