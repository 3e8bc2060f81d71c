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
    output        err_lost
);

  localparam VAL_W = `CRS_COEF_W;
  localparam PAIR_W = 11;
  localparam LEVELS = 5;

  // context words: even input, odd input, last detail, then the level's input queue
  localparam WORD1_W = 4 * VAL_W;
  localparam WORD24_W = 5 * VAL_W;
  localparam WORD35_W = 6 * VAL_W;
  localparam EVEN_LSB = 0;
  localparam ODD_LSB = VAL_W;
  localparam DETAIL_LSB = 2 * VAL_W;
  localparam QUEUE_LSB = 3 * VAL_W;

  localparam ENTRY_W = 42;

  localparam [5:0] MEM_LEVEL1 = `CRS_MEM_DWT53;
  localparam [5:0] MEM_LEVEL24 = `CRS_MEM_DWT53 + 6'd1;
  localparam [5:0] MEM_LEVEL35 = `CRS_MEM_DWT53 + 6'd2;
  localparam [5:0] MEM_OUTQ = `CRS_MEM_DWT53 + 6'd3;

  // level schedule state, the same for every channel
  reg         [     2*LEVELS-1:0] avail_reg;
  reg         [PAIR_W*LEVELS-1:0] pairs_reg;
  reg         [       LEVELS-1:0] done_reg;
  reg                             epoch_reg;

  reg         [             15:0] written1_reg;
  reg         [             31:0] written24_reg;
  reg         [             31:0] written35_reg;
  // even parity of each group of eight written flags
  reg         [              1:0] written1_par_reg;
  reg         [              3:0] written24_par_reg;
  reg         [              3:0] written35_par_reg;
  reg                             written_bad;

  // stage 0
  wire                            level_step;
  wire        [              2:0] level_index;
  wire        [              2:0] push_index;
  reg         [              1:0] avail_now;
  wire        [              2:0] avail_eff;
  reg         [       PAIR_W-1:0] pairs_now;
  reg                             done_now;
  wire        [       PAIR_W-1:0] half_len;
  wire                            consume;
  wire                            finish;
  wire                            out;
  wire                            push;
  reg         [              1:0] push_pos;
  wire                            store;
  wire                            step_active;
  wire                            epoch_next;
  wire                            frame_end;

  wire                            use1;
  wire                            use24;
  wire                            use35;
  wire                            write1;
  wire                            write24;
  wire                            write35;
  wire        [              3:0] addr1;
  wire        [              4:0] addr24;
  wire        [              4:0] addr35;
  wire                            read1;
  wire                            read24;
  wire                            read35;

  // stage 1 and 2 pipeline
  reg                             s1_valid_reg;
  reg                             s2_valid_reg;
  reg         [              2:0] s1_level_reg;
  reg         [              2:0] s2_level_reg;
  reg         [              3:0] s1_channel_reg;
  reg         [              3:0] s2_channel_reg;
  reg         [             13:0] s1_sample_reg;
  reg         [             13:0] s2_sample_reg;
  reg                             s1_finish_reg;
  reg                             s2_finish_reg;
  reg                             s1_out_reg;
  reg                             s2_out_reg;
  reg                             s1_pair1_reg;
  reg                             s2_pair1_reg;
  reg         [              1:0] s1_push_pos_reg;
  reg         [              1:0] s2_push_pos_reg;
  reg                             s1_last_reg;
  reg                             s2_last_reg;
  reg                             s1_first_reg;
  reg                             s2_first_reg;
  reg                             s1_epoch_reg;
  reg                             s2_epoch_reg;
  reg                             s1_ue_reg;
  reg                             s2_ue_reg;
  reg         [              2:0] s1_write_reg;
  reg         [              2:0] s2_write_reg;
  reg         [              3:0] s1_addr1_reg;
  reg         [              3:0] s2_addr1_reg;
  reg         [              4:0] s1_addr24_reg;
  reg         [              4:0] s2_addr24_reg;
  reg         [              4:0] s1_addr35_reg;
  reg         [              4:0] s2_addr35_reg;

  // stage 3
  reg                             s3_valid_reg;
  reg                             s3_first_reg;
  reg                             s3_epoch_reg;
  reg                             s3_ue_reg;
  reg                             s3_out_reg;
  reg         [              2:0] s3_write_reg;
  reg         [              3:0] s3_addr1_reg;
  reg         [              4:0] s3_addr24_reg;
  reg         [              4:0] s3_addr35_reg;
  reg         [      WORD1_W-1:0] s3_word1_reg;
  reg         [     WORD24_W-1:0] s3_word24_reg;
  reg         [     WORD35_W-1:0] s3_word35_reg;
  reg         [              3:0] s3_channel_reg;
  reg         [              2:0] s3_band_reg;
  reg         [        VAL_W-1:0] s3_detail_reg;
  reg         [        VAL_W-1:0] s3_low_reg;
  reg                             s3_last_reg;
  reg                             first_pending_reg;
  reg                             ue_event_reg;

  // array responses
  wire        [              2:0] mem_init_busy;
  wire                            rsp1_valid;
  wire                            rsp24_valid;
  wire                            rsp35_valid;
  wire        [      WORD1_W-1:0] rsp1_data;
  wire        [     WORD24_W-1:0] rsp24_data;
  wire        [     WORD35_W-1:0] rsp35_data;
  // verilator lint_off UNUSEDSIGNAL
  // corrections need no action here, the error port reports them
  wire        [              2:0] rsp_ce;
  // verilator lint_on UNUSEDSIGNAL
  wire        [              2:0] rsp_ue;
  // verilator lint_off UNUSEDSIGNAL
  // the sweep of a flop array is not reported
  wire        [              2:0] scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL
  wire        [              3:0] report_valid;
  wire        [              3:0] report_ue;
  wire        [              3:0] report_addr1;
  wire        [              4:0] report_addr24;
  wire        [              4:0] report_addr35;
  wire        [              4:0] report_addr_outq;
  wire                            outq_init_busy;

  // stage 2 datapath
  wire        [      WORD1_W-1:0] word1;
  wire        [     WORD24_W-1:0] word24;
  wire        [     WORD35_W-1:0] word35;
  wire        [     WORD35_W-1:0] step_word;
  wire        [     WORD35_W-1:0] push_word;
  wire signed [        VAL_W-1:0] even;
  wire signed [        VAL_W-1:0] odd;
  wire signed [        VAL_W-1:0] detail_prev;
  wire signed [        VAL_W-1:0] queue0;
  wire signed [        VAL_W-1:0] queue1;
  wire signed [        VAL_W-1:0] queue2;
  wire signed [        VAL_W-1:0] sample_ext;
  wire signed [        VAL_W+1:0] even_sum;
  wire signed [        VAL_W+1:0] even_wide;
  wire signed [        VAL_W+1:0] odd_wide;
  wire signed [        VAL_W+1:0] right_wide;
  // verilator lint_off UNUSEDSIGNAL
  // the top bits only show an overflow, which the bound checker watches
  wire signed [        VAL_W+1:0] detail_wide;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [        VAL_W-1:0] detail;
  wire signed [        VAL_W-1:0] detail_left;
  wire signed [        VAL_W+1:0] update_sum;
  // verilator lint_off UNUSEDSIGNAL
  // the top bits only show an overflow, which the bound checker watches
  wire signed [        VAL_W+1:0] low_wide;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [        VAL_W-1:0] low;
  wire        [     WORD35_W-1:0] step_next;
  wire        [     WORD35_W-1:0] push_next;
  wire        [      WORD1_W-1:0] store_next;
  wire                            s2_rsp_ue;
  wire                            s3_event_ue;

  wire                            entry_valid;
  wire        [      ENTRY_W-1:0] entry;

  // step of the slot's level
  assign level_step  = (slot_level != 3'd0);
  // indices stay inside the five levels for every slot level, the unused cases are gated later
  assign level_index = level_step ? slot_level - 3'd1 : 3'd0;
  assign push_index  = (slot_level == 3'd5 || !level_step) ? 3'd4 : slot_level;

  always @(*) begin : level_select
    integer level;
    avail_now = 2'd0;
    pairs_now = {PAIR_W{1'b0}};
    done_now  = 1'b0;
    push_pos  = 2'd0;
    for (level = 0; level < LEVELS; level = level + 1) begin
      if (level_index == level[2:0]) begin
        avail_now = avail_reg[level*2+:2];
        pairs_now = pairs_reg[level*PAIR_W+:PAIR_W];
        done_now  = done_reg[level];
      end
      if (push_index == level[2:0]) push_pos = avail_reg[level*2+:2];
    end
  end

  assign avail_eff = {1'b0, avail_now} + {2'b00, (slot_level == 3'd1) & slot_has_sample};
  assign half_len = slot_w[11:1] >> level_index;
  assign consume = slot_valid & level_step & (avail_eff >= 3'd2);
  assign finish = slot_valid & level_step & ~consume & (pairs_now == half_len) & ~done_now;
  assign out = (consume & (pairs_now != {PAIR_W{1'b0}})) | finish;
  assign step_active = consume | finish;
  assign push = out & (slot_level != 3'd5);
  assign store = slot_valid & slot_has_sample & (slot_level != 3'd1);
  assign frame_end = slot_valid & (slot_channel == 4'd15);
  assign epoch_next = epoch_reg ^ (slot_valid & slot_first);

  // level 1 in its own array, levels 2 and 4 share one and levels 3 and 5 another
  assign addr1 = slot_channel;
  assign addr24 = {(slot_level == 3'd3) | (slot_level == 3'd4), slot_channel};
  assign addr35 = {(slot_level == 3'd4) | (slot_level == 3'd5), slot_channel};
  assign use1 = ((slot_level == 3'd1) & step_active) | store;
  assign use24 = (((slot_level == 3'd2) | (slot_level == 3'd4)) & step_active) |
      (((slot_level == 3'd1) | (slot_level == 3'd3)) & push);
  assign use35 = (((slot_level == 3'd3) | (slot_level == 3'd5)) & step_active) |
      (((slot_level == 3'd2) | (slot_level == 3'd4)) & push);
  assign write1 = ((slot_level == 3'd1) & consume) | store;
  assign write24 = (((slot_level == 3'd2) | (slot_level == 3'd4)) & consume) |
      (((slot_level == 3'd1) | (slot_level == 3'd3)) & push);
  assign write35 = (((slot_level == 3'd3) | (slot_level == 3'd5)) & consume) |
      (((slot_level == 3'd2) | (slot_level == 3'd4)) & push);

  // a word not written since the event started reads as zero, so it is not read at all
  assign read1 = use1 & ~slot_first & written1_reg[addr1];
  assign read24 = use24 & ~slot_first & written24_reg[addr24];
  assign read35 = use35 & ~slot_first & written35_reg[addr35];

  // level schedule update at the end of each frame
  always @(posedge clk) begin
    if (!rst_n) begin
      avail_reg <= {2 * LEVELS{1'b0}};
      pairs_reg <= {PAIR_W * LEVELS{1'b0}};
      done_reg  <= {LEVELS{1'b0}};
      epoch_reg <= 1'b0;
    end else begin
      epoch_reg <= epoch_next;
      if (slot_valid && slot_first) begin
        avail_reg <= {2 * LEVELS{1'b0}};
        pairs_reg <= {PAIR_W * LEVELS{1'b0}};
        done_reg  <= {LEVELS{1'b0}};
      end
      if (frame_end) begin : level_update
        integer level;
        for (level = 0; level < LEVELS; level = level + 1) begin
          if (consume && level_index == level[2:0]) begin
            avail_reg[level*2+:2] <= avail_eff[1:0] - 2'd2;
            pairs_reg[level*PAIR_W+:PAIR_W] <= pairs_now + 1'b1;
          end
          if (finish && level_index == level[2:0]) done_reg[level] <= 1'b1;
          if (push && push_index == level[2:0]) avail_reg[level*2+:2] <= push_pos + 2'd1;
        end
        if (store) avail_reg[1:0] <= avail_reg[1:0] + 2'd1;
      end
    end
  end

  // written flags, a flag and its group parity change together
  always @(posedge clk) begin
    if (!rst_n) begin
      written1_reg      <= 16'd0;
      written24_reg     <= 32'd0;
      written35_reg     <= 32'd0;
      written1_par_reg  <= 2'd0;
      written24_par_reg <= 4'd0;
      written35_par_reg <= 4'd0;
    end else begin
      if (slot_valid && slot_first) begin
        written1_reg      <= 16'd0;
        written24_reg     <= 32'd0;
        written35_reg     <= 32'd0;
        written1_par_reg  <= 2'd0;
        written24_par_reg <= 4'd0;
        written35_par_reg <= 4'd0;
      end
      if (s3_valid_reg && s3_epoch_reg == epoch_next) begin
        if (s3_write_reg[0]) begin
          written1_reg[s3_addr1_reg] <= 1'b1;
          written1_par_reg[s3_addr1_reg[3]] <= written1_par_reg[s3_addr1_reg[3]] ^
              ~written1_reg[s3_addr1_reg];
        end
        if (s3_write_reg[1]) begin
          written24_reg[s3_addr24_reg] <= 1'b1;
          written24_par_reg[s3_addr24_reg[4:3]] <= written24_par_reg[s3_addr24_reg[4:3]] ^
              ~written24_reg[s3_addr24_reg];
        end
        if (s3_write_reg[2]) begin
          written35_reg[s3_addr35_reg] <= 1'b1;
          written35_par_reg[s3_addr35_reg[4:3]] <= written35_par_reg[s3_addr35_reg[4:3]] ^
              ~written35_reg[s3_addr35_reg];
        end
      end
    end
  end

  // an upset in the flags marks the event of the next slot uncorrectable
  always @(*) begin : written_check
    integer group;
    written_bad = 1'b0;
    for (group = 0; group < 2; group = group + 1) begin
      written_bad = written_bad | (^written1_reg[group*8+:8] != written1_par_reg[group]);
    end
    for (group = 0; group < 4; group = group + 1) begin
      written_bad = written_bad | (^written24_reg[group*8+:8] != written24_par_reg[group]);
      written_bad = written_bad | (^written35_reg[group*8+:8] != written35_par_reg[group]);
    end
  end

  // A failing flag group is counted once per event, in the first slot that finds it, because
  // the flags stay wrong until the next event clears them.
  reg       stage_counted_reg;
  reg       stage_found_reg;
  reg [4:0] stage_group_reg;
  reg [3:0] written_first_bad;
  wire      stage_found = slot_valid & ~slot_first & written_bad & ~stage_counted_reg;

  // lowest failing group: 0 and 1 level 1, 2 to 5 levels 2 and 4, 6 to 9 levels 3 and 5
  always @(*) begin : written_pick
    integer group;
    written_first_bad = 4'd0;
    for (group = 3; group >= 0; group = group - 1) begin
      if (^written35_reg[group*8+:8] != written35_par_reg[group]) written_first_bad = 4'd6 + group[3:0];
    end
    for (group = 3; group >= 0; group = group - 1) begin
      if (^written24_reg[group*8+:8] != written24_par_reg[group]) written_first_bad = 4'd2 + group[3:0];
    end
    for (group = 1; group >= 0; group = group - 1) begin
      if (^written1_reg[group*8+:8] != written1_par_reg[group]) written_first_bad = group[3:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_counted_reg <= 1'b0;
      stage_found_reg   <= 1'b0;
    end else begin
      if (slot_valid && slot_first) stage_counted_reg <= 1'b0;
      else if (stage_found) stage_counted_reg <= 1'b1;
      stage_found_reg <= stage_found;
    end
  end

  always @(posedge clk) begin
    stage_group_reg <= {1'b0, written_first_bad};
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
      .err_addr(report_addr1)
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
      .err_addr(report_addr24)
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
      .err_addr(report_addr35)
  );

  // stage 1 and 2
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= slot_valid;
      s2_valid_reg <= s1_valid_reg;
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
    s1_ue_reg <= slot_ue | (~slot_first & written_bad);
    s1_write_reg <= {write35, write24, write1};
    s1_addr1_reg <= addr1;
    s1_addr24_reg <= addr24;
    s1_addr35_reg <= addr35;

    s2_level_reg <= s1_level_reg;
    s2_channel_reg <= s1_channel_reg;
    s2_sample_reg <= s1_sample_reg;
    s2_finish_reg <= s1_finish_reg;
    s2_out_reg <= s1_out_reg;
    s2_pair1_reg <= s1_pair1_reg;
    s2_push_pos_reg <= s1_push_pos_reg;
    s2_last_reg <= s1_last_reg;
    s2_first_reg <= s1_first_reg;
    s2_epoch_reg <= s1_epoch_reg;
    s2_ue_reg <= s1_ue_reg;
    s2_write_reg <= s1_write_reg;
    s2_addr1_reg <= s1_addr1_reg;
    s2_addr24_reg <= s1_addr24_reg;
    s2_addr35_reg <= s1_addr35_reg;
  end

  // words as read, zero where the word was not read
  assign word1 = rsp1_valid ? rsp1_data : {WORD1_W{1'b0}};
  assign word24 = rsp24_valid ? rsp24_data : {WORD24_W{1'b0}};
  assign word35 = rsp35_valid ? rsp35_data : {WORD35_W{1'b0}};
  assign s2_rsp_ue = |rsp_ue;

  assign step_word = (s2_level_reg == 3'd1) ? {{2 * VAL_W{1'b0}}, word1} :
      ((s2_level_reg == 3'd2) | (s2_level_reg == 3'd4)) ? {{VAL_W{1'b0}}, word24} : word35;
  assign push_word = ((s2_level_reg == 3'd1) | (s2_level_reg == 3'd3)) ?
      {{VAL_W{1'b0}}, word24} : word35;

  assign even = step_word[EVEN_LSB+:VAL_W];
  assign odd = step_word[ODD_LSB+:VAL_W];
  assign detail_prev = step_word[DETAIL_LSB+:VAL_W];
  assign queue0 = step_word[QUEUE_LSB+:VAL_W];
  assign queue1 = step_word[QUEUE_LSB+VAL_W+:VAL_W];
  assign queue2 = step_word[QUEUE_LSB+2*VAL_W+:VAL_W];
  assign sample_ext = {{VAL_W - 14{s2_sample_reg[13]}}, s2_sample_reg};

  // predict and update, the last pair mirrors its even neighbour
  assign even_wide = $signed({{2{even[VAL_W-1]}}, even});
  assign odd_wide = $signed({{2{odd[VAL_W-1]}}, odd});
  assign right_wide = s2_finish_reg ? even_wide : $signed({{2{queue0[VAL_W-1]}}, queue0});
  assign even_sum = even_wide + right_wide;
  assign detail_wide = odd_wide - (even_sum >>> 1);
  assign detail = detail_wide[VAL_W-1:0];
  assign detail_left = s2_pair1_reg ? detail : detail_prev;
  assign update_sum = $signed(
      {{2{detail_left[VAL_W-1]}}, detail_left}
  ) + $signed(
      {{2{detail[VAL_W-1]}}, detail}
  ) + 18'sd2;
  assign low_wide = even_wide + (update_sum >>> 2);
  assign low = low_wide[VAL_W-1:0];

  // new words
  assign step_next[EVEN_LSB+:VAL_W] = queue0;
  assign step_next[ODD_LSB+:VAL_W] = (s2_level_reg == 3'd1) ? sample_ext : queue1;
  assign step_next[DETAIL_LSB+:VAL_W] = detail;
  assign step_next[QUEUE_LSB+:VAL_W] = queue2;
  assign step_next[QUEUE_LSB+VAL_W+:2*VAL_W] = {2 * VAL_W{1'b0}};

  assign push_next[QUEUE_LSB-1:0] = push_word[QUEUE_LSB-1:0];
  assign push_next[QUEUE_LSB+:VAL_W] = (s2_push_pos_reg == 2'd0) ? low :
      push_word[QUEUE_LSB+:VAL_W];
  assign push_next[QUEUE_LSB+VAL_W+:VAL_W] = (s2_push_pos_reg == 2'd1) ? low :
      push_word[QUEUE_LSB+VAL_W+:VAL_W];
  assign push_next[QUEUE_LSB+2*VAL_W+:VAL_W] = (s2_push_pos_reg == 2'd2) ? low :
      push_word[QUEUE_LSB+2*VAL_W+:VAL_W];

  assign store_next = {sample_ext, word1[QUEUE_LSB-1:0]};

  // stage 3, writes and the output entry
  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
      s3_out_reg   <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
      s3_out_reg   <= s2_valid_reg & s2_out_reg;
    end
  end

  always @(posedge clk) begin
    s3_first_reg <= s2_first_reg;
    s3_epoch_reg <= s2_epoch_reg;
    s3_ue_reg <= s2_ue_reg | s2_rsp_ue;
    s3_write_reg <= s2_write_reg;
    s3_addr1_reg <= s2_addr1_reg;
    s3_addr24_reg <= s2_addr24_reg;
    s3_addr35_reg <= s2_addr35_reg;
    s3_word1_reg <= (s2_level_reg == 3'd1) ? step_next[WORD1_W-1:0] : store_next;
    s3_word24_reg <= ((s2_level_reg == 3'd2) | (s2_level_reg == 3'd4)) ?
        step_next[WORD24_W-1:0] : push_next[WORD24_W-1:0];
    s3_word35_reg <= ((s2_level_reg == 3'd3) | (s2_level_reg == 3'd5)) ? step_next : push_next;
    s3_channel_reg <= s2_channel_reg;
    s3_band_reg <= s2_level_reg - 3'd1;
    s3_detail_reg <= detail;
    s3_low_reg <= low;
    s3_last_reg <= s2_last_reg;
  end

  // event flags in stage order, so an old slot still in flight keeps its own event's flags
  assign s3_event_ue = (~s3_first_reg & ue_event_reg) | s3_ue_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ue_event_reg <= 1'b0;
      first_pending_reg <= 1'b0;
    end else if (s3_valid_reg) begin
      ue_event_reg <= s3_event_ue;
      if (s3_first_reg) first_pending_reg <= 1'b1;
      else if (s3_out_reg) first_pending_reg <= 1'b0;
    end
  end

  assign entry_valid = s3_valid_reg & s3_out_reg;
  assign entry = {
    s3_event_ue,
    s3_last_reg,
    first_pending_reg,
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
      .err_addr(report_addr_outq)
  );

  crs_dwt53_errq #(
      .MEM_BASE(MEM_LEVEL1)
  ) u_errq (
      .clk(clk),
      .rst_n(rst_n),
      .report_valid({stage_found_reg, report_valid}),
      .report_ue({1'b1, report_ue}),
      .report_addr({stage_group_reg, report_addr_outq, report_addr35, report_addr24, 1'b0, report_addr1}),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_lost(err_lost)
  );

  crs_err_count #(
      .SOURCES(5)
  ) u_err_count (
      .clk(clk),
      .rst_n(rst_n),
      .found_valid({stage_found_reg, report_valid}),
      .found_ue({1'b1, report_ue}),
      .ce_count(err_ce_count),
      .ue_count(err_ue_count)
  );

  assign init_busy = (|mem_init_busy) | outq_init_busy;

endmodule
