`include "crs_defs.vh"

module crs_feature_energy (
    input                         clk,
    input                         rst_n,
    input                         event_clear,
    input                         event_start,
    input                         samples_done,
    input                         slot_last,
    input                         c97_valid,
    input  [                 3:0] c97_channel,
    input  [                 2:0] c97_band,
    input  [                22:0] c97_fine,
    input                         a5_valid,
    input  [                22:0] a5_fine,
    input                         c97_done,
    input                         c97_ue,
    input                         scrub_en,
    input                         scrub_tick,
    output                        init_busy,
    output                        energy_ready,
    output                        energy_ue,
    output [7*`CRS_FEATURE_W-1:0] energy_entries,
    output [                 5:0] report_valid,
    output [                 5:0] report_ue,
    output [                23:0] report_addr,
    output [                 5:0] drop_valid,
    output [                 5:0] drop_ue,
    output                        flag_report_valid,
    output                        flag_report_ue,
    output [                 3:0] flag_report_addr,
    output [                11:0] flag_unlogged,
    output                        timeout_report,
    output                        ctl_fail,
    output                        tmr_fix
);


  localparam BANDS = 6;
  localparam PATHS = 2;
  localparam CHANNELS = `CRS_CHANNELS;
  localparam FINE_W = 23;
  localparam LOW_W = 7;
  localparam LANE_W = 16;
  localparam LANES_W = 2 * LANE_W;
  localparam SQUARE_W = 2 * LANE_W;
  localparam CROSS_W = LANE_W + LOW_W + 2;
  localparam LOW_SQUARE_W = 2 * LOW_W;
  localparam SUM_W = 32;
  localparam ACC_W = 48;
  localparam ACC_LOW_W = ACC_W / 2;
  localparam ACC_HIGH_W = ACC_W - ACC_LOW_W;
  localparam [2:0] BAND_A5 = `CRS_BAND_A5;
  localparam FLAG_GROUPS = BANDS * CHANNELS / 8;

  localparam [2:0] PASS_IDLE = 3'd0;
  localparam [2:0] PASS_READ = 3'd1;
  localparam [2:0] PASS_TOTAL = 3'd2;
  localparam [2:0] PASS_LOG = 3'd3;
  localparam [2:0] PASS_FLUSH = 3'd4;
  localparam [2:0] PASS_DONE = 3'd5;

  localparam [4:0] READ_LAST = 5'd19;
  localparam [4:0] TOTAL_LAST = 5'd7;
  localparam [4:0] LOG_LAST = 5'd6;
  localparam WAIT_W = 8;
  localparam [WAIT_W-1:0] WAIT_LAST = 8'd255;
  localparam WAIT_STATE_W = WAIT_W + 1;

  // accumulate pipeline, one entry per path (details, A5)
  reg     [             PATHS-1:0] s1_valid_reg;
  reg     [             PATHS-1:0] s1_read_reg;
  reg     [                   3:0] s1_channel_reg;
  reg     [                   2:0] s1_band_reg;
  reg     [     PATHS*LANES_W-1:0] s1_lanes_reg;

  reg     [             PATHS-1:0] s2_valid_reg;
  reg     [             PATHS-1:0] s2_read_reg;
  reg     [                   3:0] s2_channel_reg;
  reg     [                   2:0] s2_band_reg;
  reg     [    PATHS*SQUARE_W-1:0] s2_high_square_reg;
  reg     [     PATHS*CROSS_W-1:0] s2_cross_reg;
  reg     [PATHS*LOW_SQUARE_W-1:0] s2_low_square_reg;

  reg     [             PATHS-1:0] s3_valid_reg;
  reg     [             PATHS-1:0] s3_read_reg;
  reg     [                   3:0] s3_channel_reg;
  reg     [                   2:0] s3_band_reg;
  reg     [    PATHS*SQUARE_W-1:0] s3_high_square_reg;
  reg     [       PATHS*SUM_W-1:0] s3_sum_reg;

  reg     [             PATHS-1:0] s4_valid_reg;
  reg     [                   3:0] s4_channel_reg;
  reg     [                   2:0] s4_band_reg;
  reg     [       PATHS*ACC_W-1:0] s4_old_reg;
  reg     [             PATHS-1:0] s4_ue_reg;
  reg     [    PATHS*SQUARE_W-1:0] s4_high_square_reg;
  reg     [       PATHS*SUM_W-1:0] s4_sum_reg;

  reg     [             PATHS-1:0] s5_valid_reg;
  reg     [                   3:0] s5_channel_reg;
  reg     [                   2:0] s5_band_reg;
  reg     [   PATHS*ACC_LOW_W-1:0] s5_low_reg;
  reg     [           PATHS*2-1:0] s5_carry_reg;
  reg     [  PATHS*ACC_HIGH_W-1:0] s5_old_high_reg;
  reg     [  PATHS*ACC_HIGH_W-1:0] s5_square_high_reg;
  reg     [  PATHS*ACC_HIGH_W-1:0] s5_sum_high_reg;

  reg     [             PATHS-1:0] s6_valid_reg;
  reg     [                   3:0] s6_channel_reg;
  reg     [                   2:0] s6_band_reg;
  reg     [       PATHS*ACC_W-1:0] s6_acc_reg;

  reg     [    BANDS*CHANNELS-1:0] written_reg;
  reg     [     FLAG_GROUPS*5-1:0] written_check_reg;
  wire    [    BANDS*CHANNELS-1:0] written_fixed;

  // end-of-event pass
  reg     [                   2:0] pass_state_reg;
  reg     [                   4:0] pass_count_reg;
  reg                              samples_seen_reg;
  reg                              done_seen_reg;
  reg                              event_ue_reg;
  wire                             timeout_found;
  reg     [                   2:0] pass_state_next;
  reg     [                   4:0] pass_count_next;
  reg                              samples_seen_next;
  reg                              done_seen_next;
  wire                             event_ue_next;
  reg                              check_reg;
  wire                             check_next;
  wire                             ratio_bad;

  // arrays
  wire    [             BANDS-1:0] band_init_busy;
  reg     [             BANDS-1:0] mem_rd_valid;
  reg     [           BANDS*4-1:0] mem_rd_addr;
  reg     [             BANDS-1:0] mem_wr_valid;
  reg     [           BANDS*4-1:0] mem_wr_addr;
  reg     [       BANDS*ACC_W-1:0] mem_wr_data;
  wire    [       BANDS*ACC_W-1:0] mem_rsp_data;
  wire    [             BANDS-1:0] mem_rsp_ue;
  // verilator lint_off UNUSEDSIGNAL
  // reads have a fixed latency and a corrected word needs no action here
  wire    [             BANDS-1:0] mem_rsp_valid;
  wire    [             BANDS-1:0] mem_rsp_ce;
  wire    [             BANDS-1:0] mem_scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL

  wire    [     PATHS*LANES_W-1:0] lanes;
  wire    [             PATHS-1:0] path_valid;
  wire    [             PATHS-1:0] path_read;
  wire    [       PATHS*ACC_W-1:0] path_old;
  wire    [             PATHS-1:0] path_ue;
  wire                             pass_start;
  wire                             pass_reading;
  wire                             pass_totaling;
  wire                             pass_logging;
  wire                             pass_ue;
  wire                             log_last;
  wire                             pipeline_busy;
  wire                             waiting;
  wire    [            WAIT_W-1:0] wait_count;
  reg                              wait_write;
  reg     [      WAIT_STATE_W-1:0] wait_next;
  wire                             done_taken;
  wire                             timeout;
  reg                              detail_written;
  reg     [             ACC_W-1:0] detail_rsp_data;
  reg                              detail_rsp_ue;
  integer                          b;
  integer                          g;
  wire [BANDS-1:0] array_fix;

  genvar p;
  genvar band;

  assign init_busy = |band_init_busy;

  // square bits dropped to reach the band's accumulator: D1 6, D2 and D3 4, D4, D5 and A5 2
  function automatic [2:0] square_drop;
    input [2:0] band_index;
    begin
      case (band_index)
        3'd0: square_drop = 3'd6;
        3'd1, 3'd2: square_drop = 3'd4;
        default: square_drop = 3'd2;
      endcase
    end
  endfunction

  // lane packing at bit 7 for every band, high lane in the lower half; the high lane is the fine
  // value's upper 16 bits, so it needs no sign extension
  assign path_valid = {a5_valid, c97_valid};
  assign lanes[0+:LANES_W] = {
    {(LANE_W - LOW_W) {1'b0}}, c97_fine[LOW_W-1:0], c97_fine[FINE_W-1:LOW_W]
  };
  assign lanes[LANES_W+:LANES_W] = {
    {(LANE_W - LOW_W) {1'b0}}, a5_fine[LOW_W-1:0], a5_fine[FINE_W-1:LOW_W]
  };

  // an accumulator not written in this event reads as zero, so it is not read
  always @(*) begin
    detail_written = 1'b0;
    for (b = 0; b < BANDS - 1; b = b + 1) begin
      if (c97_band == b[2:0]) detail_written = written_fixed[{b[2:0], c97_channel}];
    end
  end

  assign path_read[0] = c97_valid & detail_written;
  assign path_read[1] = a5_valid & written_fixed[{BAND_A5, c97_channel}];

  // stage 1, packed lanes
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg   <= {PATHS{1'b0}};
      s1_read_reg    <= {PATHS{1'b0}};
      s1_channel_reg <= 4'd0;
      s1_band_reg    <= 3'd0;
    end else begin
      s1_valid_reg   <= path_valid & ~{PATHS{event_clear}};
      s1_read_reg    <= path_read;
      s1_channel_reg <= c97_valid ? c97_channel : 4'd0;
      s1_band_reg    <= c97_valid ? c97_band : 3'd0;
    end
  end

  always @(posedge clk) begin
    s1_lanes_reg <= lanes;
  end

  // stage 2, lane products
  always @(posedge clk) begin
    if (!rst_n) s2_valid_reg <= {PATHS{1'b0}};
    else s2_valid_reg <= s1_valid_reg & ~{PATHS{event_clear}};
  end

  generate
    for (p = 0; p < PATHS; p = p + 1) begin : g_path
      wire signed [LANE_W-1:0] high_lane = s1_lanes_reg[p*LANES_W+:LANE_W];
      // verilator lint_off UNUSEDSIGNAL
      // the low lane carries seven bits, so its upper bits are zero
      wire [LANE_W-1:0] low_lane = s1_lanes_reg[p*LANES_W+LANE_W+:LANE_W];
      // verilator lint_on UNUSEDSIGNAL
      wire [2:0] drop1 = square_drop(p == 0 ? s1_band_reg : BAND_A5);
      wire [2:0] drop2 = square_drop(p == 0 ? s2_band_reg : BAND_A5);
      wire [2:0] drop4 = square_drop(p == 0 ? s4_band_reg : BAND_A5);
      wire [LOW_SQUARE_W-1:0] half = {{(LOW_SQUARE_W - 1) {1'b0}}, 1'b1} << (drop1 - 3'd1);
      wire signed [SQUARE_W-1:0] high_square = high_lane * high_lane;
      wire signed [CROSS_W-1:0] cross_term = (high_lane * $signed(
          {1'b0, low_lane[LOW_W-1:0]}
      )) <<< 1;
      // the rounding half of the dropped bits rides on the low square, which stays below 2^14
      wire [LOW_SQUARE_W-1:0] low_square = low_lane[LOW_W-1:0] * low_lane[LOW_W-1:0] + half;
      wire [SUM_W-1:0] sum = {s2_cross_reg[p*CROSS_W+:CROSS_W], {LOW_W{1'b0}}} +
          {{(SUM_W - LOW_SQUARE_W) {1'b0}}, s2_low_square_reg[p*LOW_SQUARE_W+:LOW_SQUARE_W]};

      always @(posedge clk) begin
        s2_high_square_reg[p*SQUARE_W+:SQUARE_W] <= high_square;
        s2_cross_reg[p*CROSS_W+:CROSS_W] <= cross_term;
        s2_low_square_reg[p*LOW_SQUARE_W+:LOW_SQUARE_W] <= low_square;
      end

      // stage 3, cross product at weight 128 and low product summed beside the high square, then rounded
      always @(posedge clk) begin
        s3_high_square_reg[p*SQUARE_W+:SQUARE_W] <= s2_high_square_reg[p*SQUARE_W+:SQUARE_W];
        s3_sum_reg[p*SUM_W+:SUM_W] <= $signed(sum) >>> drop2;
      end

      // stage 4, accumulator word
      always @(posedge clk) begin
        s4_old_reg[p*ACC_W+:ACC_W] <= path_old[p*ACC_W+:ACC_W];
        s4_high_square_reg[p*SQUARE_W+:SQUARE_W] <= s3_high_square_reg[p*SQUARE_W+:SQUARE_W];
        s4_sum_reg[p*SUM_W+:SUM_W] <= s3_sum_reg[p*SUM_W+:SUM_W];
      end

      // stage 5, low half of the add; the high square is 16384 times heavier than the unrounded sum
      wire [ACC_W-1:0] square_addend = {
        {(ACC_W - SQUARE_W) {1'b0}}, s4_high_square_reg[p*SQUARE_W+:SQUARE_W]
      } << (2 * LOW_W - drop4);
      wire [ACC_W-1:0] sum_addend = {
        {(ACC_W - SUM_W) {s4_sum_reg[p*SUM_W+SUM_W-1]}}, s4_sum_reg[p*SUM_W+:SUM_W]
      };
      wire [ACC_LOW_W+1:0] low_new = {2'b00, s4_old_reg[p*ACC_W+:ACC_LOW_W]} +
          {2'b00, square_addend[ACC_LOW_W-1:0]} + {2'b00, sum_addend[ACC_LOW_W-1:0]};

      always @(posedge clk) begin
        s5_low_reg[p*ACC_LOW_W+:ACC_LOW_W] <= low_new[ACC_LOW_W-1:0];
        s5_carry_reg[p*2+:2] <= low_new[ACC_LOW_W+:2];
        s5_old_high_reg[p*ACC_HIGH_W+:ACC_HIGH_W] <= s4_old_reg[p*ACC_W+ACC_LOW_W+:ACC_HIGH_W];
        s5_square_high_reg[p*ACC_HIGH_W+:ACC_HIGH_W] <= square_addend[ACC_LOW_W+:ACC_HIGH_W];
        s5_sum_high_reg[p*ACC_HIGH_W+:ACC_HIGH_W] <= sum_addend[ACC_LOW_W+:ACC_HIGH_W];
      end

      // stage 6, high half with the low carry
      wire [ACC_HIGH_W-1:0] high_new = s5_old_high_reg[p*ACC_HIGH_W+:ACC_HIGH_W] +
          s5_square_high_reg[p*ACC_HIGH_W+:ACC_HIGH_W] + s5_sum_high_reg[p*ACC_HIGH_W+:ACC_HIGH_W] +
          {{(ACC_HIGH_W - 2) {1'b0}}, s5_carry_reg[p*2+:2]};

      always @(posedge clk) begin
        s6_acc_reg[p*ACC_W+:ACC_W] <= {high_new, s5_low_reg[p*ACC_LOW_W+:ACC_LOW_W]};
      end
    end
  endgenerate

  always @(*) begin
    detail_rsp_data = {ACC_W{1'b0}};
    detail_rsp_ue   = 1'b0;
    for (b = 0; b < BANDS - 1; b = b + 1) begin
      if (s3_band_reg == b[2:0]) begin
        detail_rsp_data = mem_rsp_data[b*ACC_W+:ACC_W];
        detail_rsp_ue   = mem_rsp_ue[b];
      end
    end
  end

  assign path_old[0+:ACC_W] = s3_read_reg[0] ? detail_rsp_data : {ACC_W{1'b0}};
  assign path_old[ACC_W+:ACC_W] = s3_read_reg[1] ? mem_rsp_data[BAND_A5*ACC_W+:ACC_W] : {ACC_W{1'b0}};
  assign path_ue[0] = s3_valid_reg[0] & s3_read_reg[0] & detail_rsp_ue;
  assign path_ue[1] = s3_valid_reg[1] & s3_read_reg[1] & mem_rsp_ue[BAND_A5];

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= {PATHS{1'b0}};
      s4_valid_reg <= {PATHS{1'b0}};
      s4_ue_reg    <= {PATHS{1'b0}};
      s5_valid_reg <= {PATHS{1'b0}};
      s6_valid_reg <= {PATHS{1'b0}};
    end else begin
      s3_valid_reg <= s2_valid_reg & ~{PATHS{event_clear}};
      s4_valid_reg <= s3_valid_reg & ~{PATHS{event_clear}};
      s4_ue_reg    <= path_ue & ~{PATHS{event_clear}};
      s5_valid_reg <= s4_valid_reg & ~{PATHS{event_clear}};
      s6_valid_reg <= s5_valid_reg & ~{PATHS{event_clear}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_read_reg    <= {PATHS{1'b0}};
      s2_channel_reg <= 4'd0;
      s2_band_reg    <= 3'd0;
      s3_read_reg    <= {PATHS{1'b0}};
      s3_channel_reg <= 4'd0;
      s3_band_reg    <= 3'd0;
      s4_channel_reg <= 4'd0;
      s4_band_reg    <= 3'd0;
      s5_channel_reg <= 4'd0;
      s5_band_reg    <= 3'd0;
      s6_channel_reg <= 4'd0;
      s6_band_reg    <= 3'd0;
    end else begin
      s2_read_reg    <= s1_read_reg;
      s2_channel_reg <= s1_channel_reg;
      s2_band_reg    <= s1_band_reg;
      s3_read_reg    <= s2_read_reg;
      s3_channel_reg <= s2_channel_reg;
      s3_band_reg    <= s2_band_reg;
      s4_channel_reg <= s3_channel_reg;
      s4_band_reg    <= s3_band_reg;
      s5_channel_reg <= s4_channel_reg;
      s5_band_reg    <= s4_band_reg;
      s6_channel_reg <= s5_channel_reg;
      s6_band_reg    <= s5_band_reg;
    end
  end

  // written flags, checked at every update and at every pass read
  wire [BANDS*CHANNELS-1:0] written_next;
  wire [ FLAG_GROUPS*5-1:0] written_check_next;
  wire [   FLAG_GROUPS-1:0] written_ce;
  wire [   FLAG_GROUPS-1:0] written_ue;
  reg  [BANDS*CHANNELS-1:0] written_set;
  wire                      flag_check;
  wire                      restart;

  assign restart = event_start | event_clear;
  assign flag_check = (|path_valid) | pass_reading;

  always @(*) begin
    written_set = {BANDS * CHANNELS{1'b0}};
    if (s6_valid_reg[0]) written_set[{s6_band_reg, s6_channel_reg}] = 1'b1;
    if (s6_valid_reg[1]) written_set[{BAND_A5, s6_channel_reg}] = 1'b1;
  end

  // a group corrected by a check is written back with new check bits. Otherwise a set flag
  // keeps the group's syndrome, so that an upset stays visible to the next check, unless the
  // set flag is the bit in error.
  genvar group;
  generate
    for (group = 0; group < FLAG_GROUPS; group = group + 1) begin : g_flag_group
      wire [ 7:0] stored = written_reg[group*8+:8];
      wire [ 7:0] set = written_set[group*8+:8];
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
          .code    ({written_check_reg[group*5+:5], stored}),
          .data    (fixed),
          .ce      (written_ce[group]),
          .ue      (written_ue[group]),
          .syndrome(syndrome)
      );

      assign corrected = flag_check & written_ce[group];
      assign group_next = (corrected ? fixed : stored) | set;
      assign keep_syndrome = ~corrected & ~|((stored ^ fixed) & set);

      crs_secded_enc #(
          .DATA_W(8)
      ) u_enc (
          .data(group_next),
          .code(recoded)
      );

      assign written_fixed[group*8+:8] = fixed;
      assign written_next[group*8+:8] = group_next;
      assign written_check_next[group*5+:5] = recoded[12:8] ^ (keep_syndrome ? syndrome : 5'd0);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg       <= {BANDS * CHANNELS{1'b0}};
      written_check_reg <= {FLAG_GROUPS * 5{1'b0}};
    end else if (restart) begin
      written_reg       <= {BANDS * CHANNELS{1'b0}};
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
  reg  [            3:0] flag_report_addr_reg;
  wire [            2:0] report_fix;
  wire                   wait_fix;
  reg  [            3:0] flag_ue_group;
  reg  [            3:0] flag_ce_group;
  wire [FLAG_GROUPS-1:0] flag_ce_found;
  wire [FLAG_GROUPS-1:0] flag_ce_lowest;
  wire                   flag_ue_found;
  wire                   flag_ue_counted_next;

  assign flag_ce_found  = {FLAG_GROUPS{flag_check}} & written_ce;
  assign flag_ce_lowest = flag_ce_found & (~flag_ce_found + 1'b1);
  assign flag_ue_found  = flag_check & (|written_ue) & ~flag_ue_counted_reg;
  assign flag_ue_counted_next = ~restart & (flag_ue_found | flag_ue_counted_reg);

  always @(*) begin
    flag_ue_group = 4'd0;
    flag_ce_group = 4'd0;
    for (g = FLAG_GROUPS - 1; g >= 0; g = g - 1) begin
      if (written_ue[g]) flag_ue_group = g[3:0];
      if (written_ce[g]) flag_ce_group = g[3:0];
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
  ) u_flag_report (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({flag_ue_found, flag_ue_found | (|flag_ce_found)}),
      .value({flag_report_ue, flag_report_valid}),
      .fix(report_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(FLAG_GROUPS),
      .RESET({FLAG_GROUPS{1'b0}})
  ) u_flag_unlogged (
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

  assign flag_report_addr = flag_report_addr_reg;

  // array ports; the pass reads one channel of every band per cycle
  assign pass_reading = (pass_state_reg == PASS_READ) & (pass_count_reg < CHANNELS);

  always @(*) begin
    for (b = 0; b < BANDS; b = b + 1) begin
      if (pass_reading) begin
        mem_rd_valid[b] = written_fixed[{b[2:0], pass_count_reg[3:0]}];
        mem_rd_addr[b*4+:4] = pass_count_reg[3:0];
      end else if (b[2:0] == BAND_A5) begin
        mem_rd_valid[b] = s1_valid_reg[1] & s1_read_reg[1];
        mem_rd_addr[b*4+:4] = s1_channel_reg;
      end else begin
        mem_rd_valid[b] = s1_valid_reg[0] & s1_read_reg[0] & (s1_band_reg == b[2:0]);
        mem_rd_addr[b*4+:4] = s1_channel_reg;
      end
      if (b[2:0] == BAND_A5) begin
        mem_wr_valid[b] = s6_valid_reg[1];
        mem_wr_data[b*ACC_W+:ACC_W] = s6_acc_reg[ACC_W+:ACC_W];
      end else begin
        mem_wr_valid[b] = s6_valid_reg[0] & (s6_band_reg == b[2:0]);
        mem_wr_data[b*ACC_W+:ACC_W] = s6_acc_reg[0+:ACC_W];
      end
      mem_wr_addr[b*4+:4] = s6_channel_reg;
    end
  end

  generate
    for (band = 0; band < BANDS; band = band + 1) begin : g_band
      wire [3:0] err_addr;

      crs_ram_secded #(
          .DATA_W (ACC_W),
          .DEPTH  (CHANNELS),
          .ADDR_W (4),
          .BACKEND(0),
          .MEM_ID (`CRS_MEM_ENERGY + band)
      ) u_accumulator (
          .clk        (clk),
          .rst_n      (rst_n),
          .init_start (1'b0),
          .init_busy  (band_init_busy[band]),
          .rd_valid   (mem_rd_valid[band]),
          .rd_addr    (mem_rd_addr[band*4+:4]),
          .wr_valid   (mem_wr_valid[band]),
          .wr_addr    (mem_wr_addr[band*4+:4]),
          .wr_data    (mem_wr_data[band*ACC_W+:ACC_W]),
          .rsp_valid  (mem_rsp_valid[band]),
          .rsp_data   (mem_rsp_data[band*ACC_W+:ACC_W]),
          .rsp_ce     (mem_rsp_ce[band]),
          .rsp_ue     (mem_rsp_ue[band]),
          .scrub_en   (scrub_en),
          .scrub_tick (scrub_tick),
          .scrub_wrap (mem_scrub_wrap[band]),
          .err_valid  (report_valid[band]),
          .err_ue     (report_ue[band]),
          .err_addr   (err_addr),
          .err_drop   (drop_valid[band]),
          .err_drop_ue(drop_ue[band]),
          .tmr_fix(array_fix[band])
      );

      assign report_addr[band*4+:4] = err_addr;
    end
  endgenerate

  // pass control
  assign pipeline_busy = |{
    s1_valid_reg, s2_valid_reg, s3_valid_reg, s4_valid_reg, s5_valid_reg, s6_valid_reg
  };
  assign pass_start = (pass_state_reg == PASS_IDLE) & samples_seen_reg & done_seen_reg & ~pipeline_busy;

  // wait from the last slot, held in TMR so that one flip cannot stop it. The engine's done is
  // taken only inside the wait, so a done that comes after the time-out is ignored.
  assign done_taken = c97_done & waiting;
  assign timeout = waiting & ~energy_ready & (wait_count == WAIT_LAST);

  always @(*) begin
    wait_write = 1'b1;
    if (restart | timeout) wait_next = {WAIT_STATE_W{1'b0}};
    else if (slot_last) wait_next = {1'b1, {WAIT_W{1'b0}}};
    else if (waiting & ~energy_ready) wait_next = {1'b1, wait_count + 1'b1};
    else begin
      wait_write = 1'b0;
      wait_next  = {waiting, wait_count};
    end
  end

  crs_tmr_word #(
      .WIDTH(WAIT_STATE_W),
      .RESET({WAIT_STATE_W{1'b0}})
  ) u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wait_write),
      .wr_data(wait_next),
      .value({waiting, wait_count}),
      .fix(wait_fix)
  );

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_timeout (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(timeout),
      .value(timeout_found),
      .fix(report_fix[2])
  );


  always @(*) begin
    pass_state_next   = pass_state_reg;
    pass_count_next   = pass_count_reg;
    samples_seen_next = samples_seen_reg | samples_done;
    done_seen_next    = done_seen_reg | done_taken;
    case (pass_state_reg)
      PASS_IDLE: begin
        if (pass_start) begin
          pass_state_next = PASS_READ;
          pass_count_next = 5'd0;
        end
      end
      PASS_READ: begin
        pass_count_next = (pass_count_reg == READ_LAST) ? 5'd0 : pass_count_reg + 5'd1;
        if (pass_count_reg == READ_LAST) pass_state_next = PASS_TOTAL;
      end
      PASS_TOTAL: begin
        pass_count_next = (pass_count_reg == TOTAL_LAST) ? 5'd0 : pass_count_reg + 5'd1;
        if (pass_count_reg == TOTAL_LAST) pass_state_next = PASS_LOG;
      end
      PASS_LOG: begin
        pass_count_next = pass_count_reg + 5'd1;
        if (pass_count_reg == LOG_LAST) pass_state_next = PASS_FLUSH;
      end
      PASS_FLUSH: begin
        if (log_last) pass_state_next = PASS_DONE;
      end
      default: ;
    endcase
    if (timeout) pass_state_next = PASS_DONE;
    if (restart) begin
      pass_state_next   = PASS_IDLE;
      pass_count_next   = 5'd0;
      samples_seen_next = 1'b0;
      done_seen_next    = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_state_reg   <= PASS_IDLE;
      pass_count_reg   <= 5'd0;
      samples_seen_reg <= 1'b0;
      done_seen_reg    <= 1'b0;
    end else begin
      pass_state_reg   <= pass_state_next;
      pass_count_reg   <= pass_count_next;
      samples_seen_reg <= samples_seen_next;
      done_seen_reg    <= done_seen_next;
    end
  end

  assign energy_ready  = (pass_state_reg == PASS_DONE);
  assign pass_totaling = (pass_state_reg == PASS_TOTAL) & (pass_count_reg < BANDS);
  assign pass_logging  = (pass_state_reg == PASS_LOG);

  // band sums, total and log2 ratios
  crs_feature_energy_ratio u_ratio (
      .clk         (clk),
      .rst_n       (rst_n),
      .event_clear (event_clear),
      .pass_start  (pass_start),
      .pass_reading(pass_reading),
      .total_valid (pass_totaling),
      .log_valid   (pass_logging),
      .pass_index  (pass_count_reg[2:0]),
      .rd_valid    (mem_rd_valid),
      .rsp_data    (mem_rsp_data),
      .rsp_ue      (mem_rsp_ue),
      .timeout     (timeout),
      .energy_ready(energy_ready),
      .pass_ue     (pass_ue),
      .log_last    (log_last),
      .check_bad   (ratio_bad),
      .entries     (energy_entries)
  );

  // event error flag
  assign event_ue_next = ~restart & (event_ue_reg | (done_taken & c97_ue) | (|s4_ue_reg) | pass_ue |
      (flag_check & (|written_ue)) | timeout);

  always @(posedge clk) begin
    if (!rst_n) event_ue_reg <= 1'b0;
    else event_ue_reg <= event_ue_next;
  end

  // One parity bit over the pass state, the event flags and the pipeline control, formed from the
  // values registered next. The ratio pipeline checks its own control.
  assign check_next = ^{
    pass_state_next,
    pass_count_next,
    samples_seen_next,
    done_seen_next,
    event_ue_next,
    flag_ue_counted_next,
    path_valid & ~{PATHS{event_clear}},
    path_read,
    c97_valid ? c97_channel : 4'd0,
    c97_valid ? c97_band : 3'd0,
    s1_valid_reg & ~{PATHS{event_clear}},
    s1_read_reg,
    s1_channel_reg,
    s1_band_reg,
    s2_valid_reg & ~{PATHS{event_clear}},
    s2_read_reg,
    s2_channel_reg,
    s2_band_reg,
    s3_valid_reg & ~{PATHS{event_clear}},
    path_ue & ~{PATHS{event_clear}},
    s3_channel_reg,
    s3_band_reg,
    s4_valid_reg & ~{PATHS{event_clear}},
    s4_channel_reg,
    s4_band_reg,
    s5_valid_reg & ~{PATHS{event_clear}},
    s5_channel_reg,
    s5_band_reg
  };

  always @(posedge clk) begin
    if (!rst_n) check_reg <= 1'b0;
    else check_reg <= check_next;
  end

  assign ctl_fail = ratio_bad | (check_reg != ^{
    pass_state_reg,
    pass_count_reg,
    samples_seen_reg,
    done_seen_reg,
    event_ue_reg,
    flag_ue_counted_reg,
    s1_valid_reg,
    s1_read_reg,
    s1_channel_reg,
    s1_band_reg,
    s2_valid_reg,
    s2_read_reg,
    s2_channel_reg,
    s2_band_reg,
    s3_valid_reg,
    s3_read_reg,
    s3_channel_reg,
    s3_band_reg,
    s4_valid_reg,
    s4_ue_reg,
    s4_channel_reg,
    s4_band_reg,
    s5_valid_reg,
    s5_channel_reg,
    s5_band_reg,
    s6_valid_reg,
    s6_channel_reg,
    s6_band_reg
  });

  assign energy_ue = event_ue_reg;
  assign timeout_report = timeout_found;

  assign tmr_fix = wait_fix | (|report_fix) | (|array_fix);

endmodule
