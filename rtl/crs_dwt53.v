`include "crs_defs.vh"

module crs_dwt53 (
    input         clk,
    input         rst_n,
    input         slot_valid,
    input  [ 3:0] slot_channel,
    input  [ 2:0] slot_level,
    input  [13:0] slot_sample,
    input         slot_has_sample,
    input         slot_first,
    input         slot_last,
    // verilator lint_off UNUSEDSIGNAL
    // W is a multiple of 32, so its low bit is not needed
    input  [11:0] slot_w,
    // verilator lint_on UNUSEDSIGNAL
    input         slot_ue,
    input         scrub_en,
    input         scrub_tick,
    input         event_clear,
    input         sched_abort,
    output        init_busy,
    output        coef_valid,
    output [ 3:0] coef_channel,
    output [ 2:0] coef_band,
    output [15:0] coef_data,
    output        coef_first,
    output        coef_last,
    output        coef_ue,
    output        err_valid,
    output        err_ue,
    output [ 5:0] err_mem,
    output [15:0] err_addr,
    output [ 2:0] err_ce_count,
    output [ 2:0] err_ue_count,
    output        err_lost,
    output        ctl_abort,
    output        tmr_fix
);

  wire [2:0] context_fix;

  localparam VAL_W = `CRS_COEF_W;
  localparam PAIR_W = 11;
  localparam LEVELS = 5;

  // context words of levels 1, 2 and 4, and 3 and 5
  localparam WORD1_W = 4 * VAL_W;
  localparam WORD24_W = 5 * VAL_W;
  localparam WORD35_W = 6 * VAL_W;

  localparam ENTRY_W = 42;

  localparam [5:0] MEM_LEVEL1 = `CRS_MEM_DWT53;
  localparam [5:0] MEM_LEVEL24 = `CRS_MEM_DWT53 + 6'd1;
  localparam [5:0] MEM_LEVEL35 = `CRS_MEM_DWT53 + 6'd2;
  localparam [5:0] MEM_OUTQ = `CRS_MEM_DWT53 + 6'd3;

  // written flags in groups of eight: 0 and 1 level 1, 2 to 5 levels 2 and 4, 6 to 9 levels 3 and 5
  localparam FLAGS = 80;
  localparam GROUPS = FLAGS / 8;
  localparam FLAG_CHECK = 5;

  reg         [            15:0] written1_reg;
  reg         [            31:0] written24_reg;
  reg         [            31:0] written35_reg;
  reg         [2*FLAG_CHECK-1:0] written1_check_reg;
  reg         [4*FLAG_CHECK-1:0] written24_check_reg;
  reg         [4*FLAG_CHECK-1:0] written35_check_reg;
  wire        [       FLAGS-1:0] written;
  wire        [            15:0] written1;
  wire        [            31:0] written24;
  wire        [            31:0] written35;
  wire        [      GROUPS-1:0] group_ce;
  wire        [      GROUPS-1:0] group_ue;
  wire                           written_ue;

  // stage 0
  wire        [      PAIR_W-1:0] pairs_now;
  wire                           finish;
  wire                           out;
  wire        [             1:0] push_pos;
  wire                           epoch_next;
  wire                           level_bad;
  wire                           epoch_fix;

  wire                           use1;
  wire                           use24;
  wire                           use35;
  wire                           write1;
  wire                           write24;
  wire                           write35;
  wire        [             3:0] addr1;
  wire        [             4:0] addr24;
  wire        [             4:0] addr35;
  wire                           read1;
  wire                           read24;
  wire                           read35;

  // stage 1 and 2 pipeline
  reg                            s1_valid_reg;
  reg                            s2_valid_reg;
  reg         [             2:0] s1_level_reg;
  reg         [             2:0] s2_level_reg;
  reg                            s2_level1_reg;
  reg                            s2_step24_reg;
  reg                            s2_step35_reg;
  reg                            s2_push24_reg;
  reg         [             3:0] s1_channel_reg;
  reg         [             3:0] s2_channel_reg;
  reg         [            13:0] s1_sample_reg;
  reg         [            13:0] s2_sample_reg;
  reg                            s1_finish_reg;
  reg                            s2_finish_reg;
  reg                            s1_out_reg;
  reg                            s2_out_reg;
  reg                            s1_pair1_reg;
  reg                            s2_pair1_reg;
  reg         [             1:0] s1_push_pos_reg;
  reg         [             1:0] s2_push_pos_reg;
  reg                            s1_last_reg;
  reg                            s2_last_reg;
  reg                            s1_first_reg;
  reg                            s2_first_reg;
  reg                            s1_epoch_reg;
  reg                            s2_epoch_reg;
  wire                           s1_ue;
  wire                           s2_ue;
  reg         [             2:0] s1_write_reg;
  reg         [             2:0] s2_write_reg;
  reg         [             3:0] s1_addr1_reg;
  reg         [             3:0] s2_addr1_reg;
  reg         [             4:0] s1_addr24_reg;
  reg         [             4:0] s2_addr24_reg;
  reg         [             4:0] s1_addr35_reg;
  reg         [             4:0] s2_addr35_reg;
  reg         [             2:0] s1_read_reg;
  reg         [             2:0] s2_read_reg;

  // stage 3
  reg                            s3_valid_reg;
  reg                            s3_first_reg;
  reg                            s3_epoch_reg;
  wire                           s3_ue;
  wire                           ue_stage_fix;
  reg                            s3_out_reg;
  reg         [             2:0] s3_write_reg;
  reg         [             3:0] s3_addr1_reg;
  reg         [             4:0] s3_addr24_reg;
  reg         [             4:0] s3_addr35_reg;
  reg         [     WORD1_W-1:0] s3_word1_reg;
  reg         [    WORD24_W-1:0] s3_word24_reg;
  reg         [    WORD35_W-1:0] s3_word35_reg;
  reg         [             3:0] s3_channel_reg;
  reg         [             2:0] s3_band_reg;
  reg         [       VAL_W-1:0] s3_detail_reg;
  reg         [       VAL_W-1:0] s3_low_reg;
  reg                            s3_last_reg;
  wire                           first_pending;
  wire                           ue_event;
  wire                           stage_counted;
  wire                           ctl_seen;
  wire                           event_fix;
  wire                           outq_fix;
  wire                           errq_fix;
  wire                           count_fix;
  wire                           entry_bad;

  // array responses
  wire        [             2:0] mem_init_busy;
  // verilator lint_off UNUSEDSIGNAL
  // the stage's own read flags select the words
  wire                           rsp1_valid;
  wire                           rsp24_valid;
  wire                           rsp35_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire        [     WORD1_W-1:0] rsp1_data;
  wire        [    WORD24_W-1:0] rsp24_data;
  wire        [    WORD35_W-1:0] rsp35_data;
  // verilator lint_off UNUSEDSIGNAL
  // corrections need no action here, the error port reports them
  wire        [             2:0] rsp_ce;
  // verilator lint_on UNUSEDSIGNAL
  wire        [             2:0] rsp_ue;
  // verilator lint_off UNUSEDSIGNAL
  // the sweep of a flop array is not reported
  wire        [             2:0] scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL
  wire        [              3:0] report_valid;
  wire        [              3:0] report_ue;
  wire        [              3:0] drop_valid;
  wire        [              3:0] drop_ue;
  wire        [              3:0] report_addr1;
  wire        [              4:0] report_addr24;
  wire        [              4:0] report_addr35;
  wire        [              4:0] report_addr_outq;
  wire                            ctl_failed;
  wire                            abort_fix;
  wire                            ctl_fail;
  wire                            ctl_report;
  wire                            outq_init_busy;
  wire                            queue_lost;

  // stage 2 datapath
  wire        [     WORD1_W-1:0] word1;
  wire        [    WORD24_W-1:0] word24;
  wire        [    WORD35_W-1:0] word35;
  // verilator lint_off UNUSEDSIGNAL
  // the top bits only show an overflow, which the bound checker watches
  wire signed [       VAL_W+1:0] detail_wide;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [       VAL_W-1:0] detail;
  // verilator lint_off UNUSEDSIGNAL
  // the top bits only show an overflow, which the bound checker watches
  wire signed [       VAL_W+1:0] low_wide;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [       VAL_W-1:0] low;
  wire        [    WORD35_W-1:0] step_next;
  wire        [    WORD35_W-1:0] push_next;
  wire        [     WORD1_W-1:0] store_next;
  wire                           s2_rsp_ue;
  wire                           s3_event_ue;

  wire                           entry_valid;
  wire        [     ENTRY_W-1:0] entry;

  // level schedule and the context words of each step
  crs_dwt53_levels #(
      .PAIR_W(PAIR_W),
      .LEVELS(LEVELS)
  ) u_levels (
      .clk(clk),
      .rst_n(rst_n),
      .slot_valid(slot_valid),
      .slot_channel(slot_channel),
      .slot_level(slot_level),
      .slot_has_sample(slot_has_sample),
      .slot_first(slot_first),
      .slot_w(slot_w[11:1]),
      .event_clear(event_clear),
      .pairs_now(pairs_now),
      .finish(finish),
      .out(out),
      .push_pos(push_pos),
      .epoch_next(epoch_next),
      .level_bad(level_bad),
      .epoch_fix(epoch_fix),
      .use1(use1),
      .use24(use24),
      .use35(use35),
      .write1(write1),
      .write24(write24),
      .write35(write35),
      .addr1(addr1),
      .addr24(addr24),
      .addr35(addr35)
  );

  // a word not written since the event started reads as zero, so it is not read at all
  assign read1  = use1 & ~slot_first & written1[addr1];
  assign read24 = use24 & ~slot_first & written24[addr24];
  assign read35 = use35 & ~slot_first & written35[addr35];

  // written flags
  wire flag_set_ok = s3_valid_reg & (s3_epoch_reg == epoch_next);
  // each shift is selected by its enable, because the addresses are not reset and a shift by an
  // unknown amount is unknown in every bit in four-state simulation
  wire [15:0] set1 = (flag_set_ok & s3_write_reg[0]) ? 16'd1 << s3_addr1_reg : 16'd0;
  wire [31:0] set24 = (flag_set_ok & s3_write_reg[1]) ? 32'd1 << s3_addr24_reg : 32'd0;
  wire [31:0] set35 = (flag_set_ok & s3_write_reg[2]) ? 32'd1 << s3_addr35_reg : 32'd0;
  wire [FLAGS-1:0] flag_set = {set35, set24, set1};
  wire [FLAGS-1:0] flags_stored = {written35_reg, written24_reg, written1_reg};
  wire [GROUPS*FLAG_CHECK-1:0] checks_stored = {
    written35_check_reg, written24_check_reg, written1_check_reg
  };
  wire flags_checked = slot_valid & ~slot_first;
  wire [GROUPS-1:0] group_fix = group_ce & {GROUPS{flags_checked}};
  wire [FLAGS-1:0] flags_next;
  wire [GROUPS*FLAG_CHECK-1:0] checks_next;

  // A group is written back clean after a check corrects it. A flag set elsewhere keeps the
  // syndrome, so that an upset is left to the next check instead of being encoded in the flags.
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_written
      wire [           7:0] stored = flags_stored[group*8+:8];
      wire [FLAG_CHECK-1:0] stored_check = checks_stored[group*FLAG_CHECK+:FLAG_CHECK];
      wire [           7:0] set = flag_set[group*8+:8];
      wire [           7:0] fixed;
      // verilator lint_off UNUSEDSIGNAL
      // only the check bits of the encoded words are used
      wire [FLAG_CHECK-1:0] syndrome;
      wire [FLAG_CHECK+7:0] fresh_code;
      wire [FLAG_CHECK+7:0] delta_code;
      // verilator lint_on UNUSEDSIGNAL

      crs_secded_dec #(
          .DATA_W(8)
      ) u_dec (
          .code({stored_check, stored}),
          .data(fixed),
          .ce(group_ce[group]),
          .ue(group_ue[group]),
          .syndrome(syndrome)
      );

      crs_secded_enc #(
          .DATA_W(8)
      ) u_fresh (
          .data(fixed | set),
          .code(fresh_code)
      );

      crs_secded_enc #(
          .DATA_W(8)
      ) u_delta (
          .data(set & ~fixed),
          .code(delta_code)
      );

      assign written[group*8+:8] = fixed;
      assign flags_next[group*8+:8] = group_fix[group] ? fixed | set : stored | set;
      assign checks_next[group*FLAG_CHECK+:FLAG_CHECK] = group_fix[group] ?
          fresh_code[8+:FLAG_CHECK] : stored_check ^ delta_code[8+:FLAG_CHECK];
    end
  endgenerate

  assign written1   = written[15:0];
  assign written24  = written[47:16];
  assign written35  = written[79:48];
  assign written_ue = |group_ue;

  always @(posedge clk) begin
    if (!rst_n || (slot_valid && slot_first) || event_clear) begin
      written1_reg        <= 16'd0;
      written24_reg       <= 32'd0;
      written35_reg       <= 32'd0;
      written1_check_reg  <= {2 * FLAG_CHECK{1'b0}};
      written24_check_reg <= {4 * FLAG_CHECK{1'b0}};
      written35_check_reg <= {4 * FLAG_CHECK{1'b0}};
    end else begin
      {written35_reg, written24_reg, written1_reg} <= flags_next;
      {written35_check_reg, written24_check_reg, written1_check_reg} <= checks_next;
    end
  end

  // Every corrected group is counted. An uncorrectable group is counted once per event, in the
  // first slot that finds it, because the flags stay wrong until the next event clears them.
  wire              stage_found;
  wire              stage_ue;
  wire [GROUPS-1:0] stage_ce;
  wire              stage_extra;
  wire              stage_lost;
  wire [       1:0] stage_fix;
  reg  [       4:0] stage_group_reg;
  reg  [       3:0] ue_first;
  reg  [       3:0] ce_first;
  reg  [       3:0] stage_cases;
  wire              stage_new_ue = flags_checked & written_ue & ~stage_counted;

  // lowest group in error of each kind
  always @(*) begin : written_pick
    integer index;
    ue_first = 4'd0;
    ce_first = 4'd0;
    stage_cases = {3'd0, stage_new_ue};
    for (index = GROUPS - 1; index >= 0; index = index - 1) begin
      if (group_ue[index]) ue_first = index[3:0];
      if (group_ce[index]) ce_first = index[3:0];
    end
    for (index = 0; index < GROUPS; index = index + 1) begin
      stage_cases = stage_cases + {3'd0, group_fix[index]};
    end
  end

  // Of several cases in one cycle one is logged, uncorrectable first, and the rest are lost.
  // The report and count flags are voted, because a flip would add or lose a count.
  crs_tmr_word #(
      .WIDTH(4),
      .RESET(4'd0)
  ) u_stage_report (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({stage_extra, stage_cases > 4'd1, stage_new_ue, stage_new_ue | (|group_fix)}),
      .value({stage_lost, stage_extra, stage_ue, stage_found}),
      .fix(stage_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(GROUPS),
      .RESET({GROUPS{1'b0}})
  ) u_stage_ce (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(group_fix),
      .value(stage_ce),
      .fix(stage_fix[1])
  );

  always @(posedge clk) begin
    stage_group_reg <= {1'b0, stage_new_ue ? ue_first : ce_first};
  end

  // context arrays
  crs_ram_secded #(
      .DATA_W (WORD1_W),
      .DEPTH  (16),
      .ADDR_W (4),
      .BACKEND(0),
      .MEM_ID (MEM_LEVEL1)
  ) u_level1 (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(1'b0),
      .init_busy(mem_init_busy[0]),
      .rd_valid(read1),
      .rd_addr(addr1),
      .wr_valid(s3_valid_reg & s3_write_reg[0]),
      .wr_addr(s3_addr1_reg),
      .wr_data(s3_word1_reg),
      .rsp_valid(rsp1_valid),
      .rsp_data(rsp1_data),
      .rsp_ce(rsp_ce[0]),
      .rsp_ue(rsp_ue[0]),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .scrub_wrap(scrub_wrap[0]),
      .err_valid(report_valid[0]),
      .err_ue(report_ue[0]),
      .err_addr(report_addr1),
      .err_drop(drop_valid[0]),
      .err_drop_ue(drop_ue[0]),
      .tmr_fix(context_fix[0])
  );

  crs_ram_secded #(
      .DATA_W (WORD24_W),
      .DEPTH  (32),
      .ADDR_W (5),
      .BACKEND(0),
      .MEM_ID (MEM_LEVEL24)
  ) u_level24 (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(1'b0),
      .init_busy(mem_init_busy[1]),
      .rd_valid(read24),
      .rd_addr(addr24),
      .wr_valid(s3_valid_reg & s3_write_reg[1]),
      .wr_addr(s3_addr24_reg),
      .wr_data(s3_word24_reg),
      .rsp_valid(rsp24_valid),
      .rsp_data(rsp24_data),
      .rsp_ce(rsp_ce[1]),
      .rsp_ue(rsp_ue[1]),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .scrub_wrap(scrub_wrap[1]),
      .err_valid(report_valid[1]),
      .err_ue(report_ue[1]),
      .err_addr(report_addr24),
      .err_drop(drop_valid[1]),
      .err_drop_ue(drop_ue[1]),
      .tmr_fix(context_fix[1])
  );

  crs_ram_secded #(
      .DATA_W (WORD35_W),
      .DEPTH  (32),
      .ADDR_W (5),
      .BACKEND(0),
      .MEM_ID (MEM_LEVEL35)
  ) u_level35 (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(1'b0),
      .init_busy(mem_init_busy[2]),
      .rd_valid(read35),
      .rd_addr(addr35),
      .wr_valid(s3_valid_reg & s3_write_reg[2]),
      .wr_addr(s3_addr35_reg),
      .wr_data(s3_word35_reg),
      .rsp_valid(rsp35_valid),
      .rsp_data(rsp35_data),
      .rsp_ce(rsp_ce[2]),
      .rsp_ue(rsp_ue[2]),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .scrub_wrap(scrub_wrap[2]),
      .err_valid(report_valid[2]),
      .err_ue(report_ue[2]),
      .err_addr(report_addr35),
      .err_drop(drop_valid[2]),
      .err_drop_ue(drop_ue[2]),
      .tmr_fix(context_fix[2])
  );

  // stage 1 and 2
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= slot_valid & ~event_clear;
      s2_valid_reg <= s1_valid_reg & ~event_clear;
    end
  end

  always @(posedge clk) begin
    s1_level_reg <= slot_level;
    s1_channel_reg <= slot_channel;
    s1_sample_reg <= slot_sample;
    s1_finish_reg <= finish;
    s1_out_reg <= out;
    s1_pair1_reg <= (pairs_now == {{PAIR_W - 1{1'b0}}, 1'b1});
    s1_push_pos_reg <= push_pos;
    s1_last_reg <= slot_last;
    s1_first_reg <= slot_first;
    s1_epoch_reg <= epoch_next;
    s1_write_reg <= {write35, write24, write1};
    s1_addr1_reg <= addr1;
    s1_addr24_reg <= addr24;
    s1_addr35_reg <= addr35;
    s1_read_reg <= {read35, read24, read1};

    s2_level_reg <= s1_level_reg;
    s2_level1_reg <= (s1_level_reg == 3'd1);
    s2_step24_reg <= (s1_level_reg == 3'd2) | (s1_level_reg == 3'd4);
    s2_step35_reg <= (s1_level_reg == 3'd3) | (s1_level_reg == 3'd5);
    s2_push24_reg <= (s1_level_reg == 3'd1) | (s1_level_reg == 3'd3);
    s2_channel_reg <= s1_channel_reg;
    s2_sample_reg <= s1_sample_reg;
    s2_finish_reg <= s1_finish_reg;
    s2_out_reg <= s1_out_reg;
    s2_pair1_reg <= s1_pair1_reg;
    s2_push_pos_reg <= s1_push_pos_reg;
    s2_last_reg <= s1_last_reg;
    s2_first_reg <= s1_first_reg;
    s2_epoch_reg <= s1_epoch_reg;
    s2_write_reg <= s1_write_reg;
    s2_addr1_reg <= s1_addr1_reg;
    s2_addr24_reg <= s1_addr24_reg;
    s2_addr35_reg <= s1_addr35_reg;
    s2_read_reg <= s1_read_reg;
  end

  // Words as read, zero where the word was not read. The stage's read flags select them, not the
  // arrays' voted response bits, because a vote in front of the lifting step misses the clock.
  assign word1 = s2_read_reg[0] ? rsp1_data : {WORD1_W{1'b0}};
  assign word24 = s2_read_reg[1] ? rsp24_data : {WORD24_W{1'b0}};
  assign word35 = s2_read_reg[2] ? rsp35_data : {WORD35_W{1'b0}};
  assign s2_rsp_ue = |rsp_ue;

  // lifting step
  crs_dwt53_lift #(
      .VAL_W(VAL_W)
  ) u_lift (
      .level1(s2_level1_reg),
      .step24(s2_step24_reg),
      .push24(s2_push24_reg),
      .finish(s2_finish_reg),
      .pair1(s2_pair1_reg),
      .push_pos(s2_push_pos_reg),
      .sample(s2_sample_reg),
      .word1(word1),
      .word24(word24),
      .word35(word35),
      .step_next(step_next),
      .push_next(push_next),
      .store_next(store_next),
      .detail(detail),
      .low(low),
      .detail_wide(detail_wide),
      .low_wide(low_wide)
  );

  // stage 3, writes and the output entry
  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
      s3_out_reg   <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg & ~event_clear;
      s3_out_reg   <= s2_valid_reg & s2_out_reg & ~event_clear;
    end
  end

  always @(posedge clk) begin
    s3_first_reg <= s2_first_reg;
    s3_epoch_reg <= s2_epoch_reg;
    s3_write_reg <= s2_write_reg;
    s3_addr1_reg <= s2_addr1_reg;
    s3_addr24_reg <= s2_addr24_reg;
    s3_addr35_reg <= s2_addr35_reg;
    s3_word1_reg <= s2_level1_reg ? step_next[WORD1_W-1:0] : store_next;
    s3_word24_reg <= s2_step24_reg ? step_next[WORD24_W-1:0] : push_next[WORD24_W-1:0];
    s3_word35_reg <= s2_step35_reg ? step_next : push_next;
    s3_channel_reg <= s2_channel_reg;
    s3_band_reg <= s2_level_reg - 3'd1;
    s3_detail_reg <= detail;
    s3_low_reg <= low;
    s3_last_reg <= s2_last_reg;
  end

  // The UE flags in flight are voted, because a flip would flag a sound event or lose the flag of
  // an event that read an uncorrectable word.
  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'd0)
  ) u_ue_stages (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({s2_ue | s2_rsp_ue, s1_ue, slot_ue | (~slot_first & written_ue)}),
      .value({s3_ue, s2_ue, s1_ue}),
      .fix(ue_stage_fix)
  );

  // event flags in stage order, so an old slot still in flight keeps its own event's flags
  assign s3_event_ue = (~s3_first_reg & ue_event) | s3_ue;

  reg ue_event_next;
  reg first_pending_next;
  reg stage_counted_next;
  reg ctl_seen_next;

  always @(*) begin
    ue_event_next = ue_event;
    first_pending_next = first_pending;
    stage_counted_next = stage_counted;
    ctl_seen_next = ctl_seen | ctl_fail;
    if (s3_valid_reg) begin
      ue_event_next = s3_event_ue;
      if (s3_first_reg) first_pending_next = 1'b1;
      else if (s3_out_reg) first_pending_next = 1'b0;
    end
    if (slot_valid && slot_first) begin
      stage_counted_next = 1'b0;
      ctl_seen_next = 1'b0;
    end else if (stage_new_ue) begin
      stage_counted_next = 1'b1;
    end
    if (event_clear) begin
      ue_event_next = 1'b0;
      first_pending_next = 1'b0;
      stage_counted_next = 1'b0;
      ctl_seen_next = 1'b0;
    end
  end

  // The event flags are small and a flip of one would reframe or reflag the event without a
  // trace, so they are voted.
  crs_tmr_word #(
      .WIDTH(4),
      .RESET(4'd0)
  ) u_event (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({ctl_seen_next, stage_counted_next, first_pending_next, ue_event_next}),
      .value({ctl_seen, stage_counted, first_pending, ue_event}),
      .fix(event_fix)
  );

  // Control check. The valid bits of the three stages have one parity bit, checked in every
  // cycle, and the control fields of each stage one more, checked while the stage is valid.
  // All are formed from the value that the registers take next. The event flags, the sample and
  // the words in flight are not covered.
  reg  s1_parity_reg;
  reg  s2_parity_reg;
  reg  s3_parity_reg;
  reg  valid_parity_reg;
  wire s1_valid_next = slot_valid & ~event_clear;
  wire s2_valid_next = s1_valid_reg & ~event_clear;
  wire s3_valid_next = s2_valid_reg & ~event_clear;
  wire s3_out_next = s2_valid_reg & s2_out_reg & ~event_clear;
  wire s1_fields_parity = ^{
    slot_level,
    slot_channel,
    finish,
    out,
    (pairs_now == {{PAIR_W - 1{1'b0}}, 1'b1}),
    push_pos,
    slot_last,
    slot_first,
    epoch_next,
    write35,
    write24,
    write1,
    addr1,
    addr24,
    addr35,
    read35,
    read24,
    read1
  };
  wire s2_fields_parity = ^{
    s1_level_reg,
    (s1_level_reg == 3'd1),
    (s1_level_reg == 3'd2) | (s1_level_reg == 3'd4),
    (s1_level_reg == 3'd3) | (s1_level_reg == 3'd5),
    (s1_level_reg == 3'd1) | (s1_level_reg == 3'd3),
    s1_channel_reg,
    s1_finish_reg,
    s1_out_reg,
    s1_pair1_reg,
    s1_push_pos_reg,
    s1_last_reg,
    s1_first_reg,
    s1_epoch_reg,
    s1_write_reg,
    s1_addr1_reg,
    s1_addr24_reg,
    s1_addr35_reg,
    s1_read_reg
  };
  wire s3_fields_parity = ^{
    s2_first_reg,
    s2_epoch_reg,
    s2_write_reg,
    s2_addr1_reg,
    s2_addr24_reg,
    s2_addr35_reg,
    s2_channel_reg,
    s2_level_reg - 3'd1,
    s2_last_reg
  };
  wire s1_bad = s1_valid_reg & (s1_parity_reg ^ (^{
    s1_level_reg,
    s1_channel_reg,
    s1_finish_reg,
    s1_out_reg,
    s1_pair1_reg,
    s1_push_pos_reg,
    s1_last_reg,
    s1_first_reg,
    s1_epoch_reg,
    s1_write_reg,
    s1_addr1_reg,
    s1_addr24_reg,
    s1_addr35_reg,
    s1_read_reg
  }));
  wire s2_bad = s2_valid_reg & (s2_parity_reg ^ (^{
    s2_level_reg,
    s2_level1_reg,
    s2_step24_reg,
    s2_step35_reg,
    s2_push24_reg,
    s2_channel_reg,
    s2_finish_reg,
    s2_out_reg,
    s2_pair1_reg,
    s2_push_pos_reg,
    s2_last_reg,
    s2_first_reg,
    s2_epoch_reg,
    s2_write_reg,
    s2_addr1_reg,
    s2_addr24_reg,
    s2_addr35_reg,
    s2_read_reg
  }));
  wire s3_bad = s3_valid_reg & (s3_parity_reg ^ (^{
    s3_first_reg,
    s3_epoch_reg,
    s3_write_reg,
    s3_addr1_reg,
    s3_addr24_reg,
    s3_addr35_reg,
    s3_channel_reg,
    s3_band_reg,
    s3_last_reg
  }));
  wire valid_bad = valid_parity_reg ^ s1_valid_reg ^ s2_valid_reg ^ s3_valid_reg ^ s3_out_reg;

  always @(posedge clk) begin
    s1_parity_reg <= s1_fields_parity;
    s2_parity_reg <= s2_fields_parity;
    s3_parity_reg <= s3_fields_parity;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_parity_reg <= 1'b0;
    end else begin
      valid_parity_reg <= s1_valid_next ^ s2_valid_next ^ s3_valid_next ^ s3_out_next;
    end
  end

  // a failed check ends the event, reported once per event as uncorrectable
  assign ctl_fail = ~event_clear & (level_bad | valid_bad | s1_bad | s2_bad | s3_bad | entry_bad);
  assign ctl_report = ctl_fail & ~ctl_seen;

  // the abort is voted, and the report and the count take the same voted pulse
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_abort (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(ctl_report),
      .value(ctl_failed),
      .fix(abort_fix)
  );

  assign ctl_abort = ctl_failed;

  assign entry_valid = s3_valid_reg & s3_out_reg;
  assign entry = {
    s3_event_ue,
    s3_last_reg,
    first_pending,
    s3_low_reg,
    s3_detail_reg,
    s3_band_reg,
    s3_channel_reg
  };

  crs_dwt53_outq #(
      .MEM_ID(MEM_OUTQ)
  ) u_outq (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(entry_valid),
      .push_entry(entry),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .event_clear(event_clear),
      .init_busy(outq_init_busy),
      .coef_valid(coef_valid),
      .coef_channel(coef_channel),
      .coef_band(coef_band),
      .coef_data(coef_data),
      .coef_first(coef_first),
      .coef_last(coef_last),
      .coef_ue(coef_ue),
      .err_valid(report_valid[3]),
      .err_ue(report_ue[3]),
      .err_addr(report_addr_outq),
      .err_drop(drop_valid[3]),
      .err_drop_ue(drop_ue[3]),
      .entry_bad(entry_bad),
      .tmr_fix(outq_fix)
  );

  crs_dwt53_errq #(
      .MEM_BASE(MEM_LEVEL1)
  ) u_errq (
      .clk(clk),
      .rst_n(rst_n),
      .report_valid({sched_abort, ctl_failed, stage_found, report_valid}),
      .report_ue({2'b11, stage_ue, report_ue}),
      .report_addr({
        5'd0,
        5'd1,
        stage_group_reg,
        report_addr_outq,
        report_addr35,
        report_addr24,
        1'b0,
        report_addr1
      }),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_lost(queue_lost),
      .tmr_fix(errq_fix)
  );

  crs_err_tally #(
      .SOURCES(GROUPS + 11)
  ) u_err_count (
      .clk(clk),
      .rst_n(rst_n),
      .found_valid({sched_abort, ctl_failed, drop_valid, stage_ue, stage_ce, report_valid}),
      .found_ue({2'b11, drop_ue, 1'b1, {GROUPS{1'b0}}, report_ue}),
      .ce_count(err_ce_count),
      .ue_count(err_ue_count),
      .tmr_fix(count_fix)
  );

  assign err_lost  = queue_lost | stage_lost | (|drop_valid);
  assign init_busy = (|mem_init_busy) | outq_init_busy;
  assign tmr_fix = epoch_fix | event_fix | outq_fix | errq_fix | count_fix | abort_fix | ue_stage_fix |
      (|stage_fix) | (|context_fix);

endmodule
