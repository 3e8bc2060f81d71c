`include "crs_defs.vh"

module crs_feature_energy (
    input                         clk,
    input                         rst_n,
    input                         event_start,
    input                         samples_done,
    input                         c97_valid,
    input  [                 3:0] c97_channel,
    input  [                 2:0] c97_band,
    input  [                21:0] c97_fine,
    input                         a5_valid,
    input  [                21:0] a5_fine,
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
    output [                23:0] report_addr
);

  localparam BANDS = 6;
  localparam PATHS = 2;
  localparam CHANNELS = `CRS_CHANNELS;
  localparam FINE_W = 22;
  localparam LOW_W = 7;
  localparam LANE_W = 16;
  localparam LANES_W = 2 * LANE_W;
  localparam SQUARE_W = 2 * LANE_W;
  localparam CROSS_W = LANE_W + LOW_W + 2;
  localparam LOW_SQUARE_W = 2 * LOW_W;
  localparam SUM_W = 32;
  localparam ACC_W = 48;
  localparam BAND_SUM_W = ACC_W + 4;
  localparam TOTAL_W = 58;
  localparam LOG_IN_W = 64;
  localparam ACC_LOW_W = ACC_W / 2;
  localparam ACC_HIGH_W = ACC_W - ACC_LOW_W;
  localparam BAND_LOW_W = BAND_SUM_W / 2;
  localparam BAND_HIGH_W = BAND_SUM_W - BAND_LOW_W;
  localparam RSP_HIGH_W = ACC_W - BAND_LOW_W;
  localparam TOTAL_LOW_W = TOTAL_W / 2;
  localparam TOTAL_HIGH_W = TOTAL_W - TOTAL_LOW_W;
  localparam GROUPS = LOG_IN_W / 8;
  localparam LOG_W = `CRS_FEATURE_W;
  localparam ENTRIES = 7;
  localparam [2:0] BAND_A5 = `CRS_BAND_A5;

  localparam [2:0] PASS_IDLE = 3'd0;
  localparam [2:0] PASS_READ = 3'd1;
  localparam [2:0] PASS_TOTAL = 3'd2;
  localparam [2:0] PASS_LOG = 3'd3;
  localparam [2:0] PASS_FLUSH = 3'd4;
  localparam [2:0] PASS_DONE = 3'd5;

  localparam [4:0] READ_LAST = 5'd19;
  localparam [4:0] TOTAL_LAST = 5'd7;
  localparam [4:0] LOG_LAST = 5'd6;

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

  // end-of-event pass
  reg     [                   2:0] pass_state_reg;
  reg     [                   4:0] pass_count_reg;
  reg                              samples_seen_reg;
  reg                              done_seen_reg;
  reg                              event_ue_reg;
  reg     [             BANDS-1:0] q1_read_reg;
  reg     [             BANDS-1:0] q2_read_reg;
  reg     [             BANDS-1:0] p3_read_reg;
  reg     [       BANDS*ACC_W-1:0] p3_data_reg;
  reg     [             BANDS-1:0] p3_ue_reg;
  reg     [             BANDS-1:0] p4_read_reg;
  reg     [  BANDS*BAND_LOW_W-1:0] band_low_reg;
  reg     [             BANDS-1:0] band_carry_reg;
  reg     [  BANDS*RSP_HIGH_W-1:0] band_high_addend_reg;
  reg     [ BANDS*BAND_HIGH_W-1:0] band_high_reg;
  reg                              t1_valid_reg;
  reg     [           TOTAL_W-1:0] t1_addend_reg;
  reg                              t2_valid_reg;
  reg     [      TOTAL_HIGH_W-1:0] t2_addend_high_reg;
  reg                              total_carry_reg;
  reg     [       TOTAL_LOW_W-1:0] total_low_reg;
  reg     [      TOTAL_HIGH_W-1:0] total_high_reg;

  // log pipeline
  reg                              g0_valid_reg;
  reg     [                   2:0] g0_index_reg;
  reg     [          LOG_IN_W-1:0] g0_value_reg;
  reg                              g1_valid_reg;
  reg     [                   2:0] g1_index_reg;
  reg     [          LOG_IN_W-1:0] g1_value_reg;
  reg     [            GROUPS-1:0] g1_any_reg;
  reg     [          3*GROUPS-1:0] g1_position_reg;
  reg                              g2_valid_reg;
  reg     [                   2:0] g2_index_reg;
  reg     [          LOG_IN_W-1:0] g2_value_reg;
  reg                              g2_zero_reg;
  reg     [                   5:0] g2_lead_reg;
  reg                              g3_valid_reg;
  reg     [                   2:0] g3_index_reg;
  reg                              g3_zero_reg;
  reg     [                   5:0] g3_lead_reg;
  reg     [                   7:0] g3_fraction_reg;
  reg                              g4_valid_reg;
  reg     [                   2:0] g4_index_reg;
  reg     [             LOG_W-1:0] g4_log_reg;
  reg     [     ENTRIES*LOG_W-1:0] entries_reg;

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

  reg     [                   1:0] detail_drop;
  wire    [            FINE_W-1:0] detail_half;
  wire    [            FINE_W-1:0] detail_quarter;
  reg     [            FINE_W-1:0] detail_copy;
  wire    [     PATHS*LANES_W-1:0] lanes;
  wire    [             PATHS-1:0] path_valid;
  wire    [             PATHS-1:0] path_read;
  wire    [       PATHS*ACC_W-1:0] path_old;
  wire    [             PATHS-1:0] path_ue;
  wire    [  BANDS*BAND_SUM_W-1:0] band_sum;
  wire    [     BANDS*TOTAL_W-1:0] band_aligned;
  wire    [           TOTAL_W-1:0] total;
  wire                             pass_start;
  wire                             pass_reading;
  wire                             pipeline_busy;
  wire    [          LOG_IN_W-1:0] log_operand;
  reg     [           TOTAL_W-1:0] log_band;
  reg     [            GROUPS-1:0] group_any;
  reg     [          3*GROUPS-1:0] group_position;
  reg     [                   2:0] lead_group;
  reg     [                   2:0] lead_position;
  reg     [                   7:0] fraction;
  reg                              detail_written;
  reg     [             ACC_W-1:0] detail_rsp_data;
  reg                              detail_rsp_ue;
  reg     [           TOTAL_W-1:0] total_addend;
  reg                              lead_found;
  wire    [        LOG_IN_W+8-1:0] fraction_source;
  wire    [                   2:0] ratio_index;
  wire    [                   8:0] table_value;
  reg                              pass_ue;
  integer                          b;
  integer                          g;
  integer                          k;
  genvar p;
  genvar band;

  assign init_busy = |band_init_busy;

  // detail copies rounded to the band's fraction bits: D1 4, D2 and D3 5, D4 and D5 6
  always @(*) begin
    case (c97_band)
      3'd0: detail_drop = 2'd2;
      3'd1, 3'd2: detail_drop = 2'd1;
      default: detail_drop = 2'd0;
    endcase
  end

  assign detail_half = $signed(c97_fine + {{(FINE_W - 1) {1'b0}}, 1'b1}) >>> 1;
  assign detail_quarter = $signed(c97_fine + {{(FINE_W - 2) {1'b0}}, 2'b10}) >>> 2;

  always @(*) begin
    case (detail_drop)
      2'd2: detail_copy = detail_quarter;
      2'd1: detail_copy = detail_half;
      default: detail_copy = c97_fine;
    endcase
  end

  // lane packing at bit 7 for every band, high lane in the lower half
  assign path_valid = {a5_valid, c97_valid};
  assign lanes[0+:LANES_W] = {
    {(LANE_W - LOW_W) {1'b0}},
    detail_copy[LOW_W-1:0],
    {(LANE_W - FINE_W + LOW_W) {detail_copy[FINE_W-1]}},
    detail_copy[FINE_W-1:LOW_W]
  };
  assign lanes[LANES_W+:LANES_W] = {
    {(LANE_W - LOW_W) {1'b0}},
    a5_fine[LOW_W-1:0],
    {(LANE_W - FINE_W + LOW_W) {a5_fine[FINE_W-1]}},
    a5_fine[FINE_W-1:LOW_W]
  };

  // an accumulator not written in this event reads as zero, so it is not read
  always @(*) begin
    detail_written = 1'b0;
    for (b = 0; b < BANDS - 1; b = b + 1) begin
      if (c97_band == b[2:0]) detail_written = written_reg[{b[2:0], c97_channel}];
    end
  end

  assign path_read[0] = detail_written;
  assign path_read[1] = written_reg[{BAND_A5, c97_channel}];

  // stage 1, packed lanes
  always @(posedge clk) begin
    if (!rst_n) s1_valid_reg <= {PATHS{1'b0}};
    else s1_valid_reg <= path_valid;
  end

  always @(posedge clk) begin
    s1_read_reg    <= path_read;
    s1_channel_reg <= c97_channel;
    s1_band_reg    <= c97_band;
    s1_lanes_reg   <= lanes;
  end

  // stage 2, lane products
  always @(posedge clk) begin
    if (!rst_n) s2_valid_reg <= {PATHS{1'b0}};
    else s2_valid_reg <= s1_valid_reg;
  end

  generate
    for (p = 0; p < PATHS; p = p + 1) begin : g_path
      wire signed [LANE_W-1:0] high_lane = s1_lanes_reg[p*LANES_W+:LANE_W];
      // verilator lint_off UNUSEDSIGNAL
      // the low lane carries seven bits, so its upper bits are zero
      wire [LANE_W-1:0] low_lane = s1_lanes_reg[p*LANES_W+LANE_W+:LANE_W];
      // verilator lint_on UNUSEDSIGNAL
      wire signed [SQUARE_W-1:0] high_square = high_lane * high_lane;
      wire signed [CROSS_W-1:0] cross_term = (high_lane * $signed(
          {1'b0, low_lane[LOW_W-1:0]}
      )) <<< 1;
      wire [LOW_SQUARE_W-1:0] low_square = low_lane[LOW_W-1:0] * low_lane[LOW_W-1:0];
      wire [SUM_W-1:0] sum = {s2_cross_reg[p*CROSS_W+:CROSS_W], {LOW_W{1'b0}}} +
          {{(SUM_W - LOW_SQUARE_W) {1'b0}}, s2_low_square_reg[p*LOW_SQUARE_W+:LOW_SQUARE_W]};

      always @(posedge clk) begin
        s2_high_square_reg[p*SQUARE_W+:SQUARE_W] <= high_square;
        s2_cross_reg[p*CROSS_W+:CROSS_W] <= cross_term;
        s2_low_square_reg[p*LOW_SQUARE_W+:LOW_SQUARE_W] <= low_square;
      end

      // stage 3, cross product at weight 128 and low product summed beside the high square
      always @(posedge clk) begin
        s3_high_square_reg[p*SQUARE_W+:SQUARE_W] <= s2_high_square_reg[p*SQUARE_W+:SQUARE_W];
        s3_sum_reg[p*SUM_W+:SUM_W] <= sum;
      end

      // stage 4, accumulator word
      always @(posedge clk) begin
        s4_old_reg[p*ACC_W+:ACC_W] <= path_old[p*ACC_W+:ACC_W];
        s4_high_square_reg[p*SQUARE_W+:SQUARE_W] <= s3_high_square_reg[p*SQUARE_W+:SQUARE_W];
        s4_sum_reg[p*SUM_W+:SUM_W] <= s3_sum_reg[p*SUM_W+:SUM_W];
      end

      // stage 5, low half of the add; the high square is 16384 times heavier than the sum
      wire [ACC_W-1:0] square_addend = {
        {(ACC_W - SQUARE_W - 2 * LOW_W) {1'b0}},
        s4_high_square_reg[p*SQUARE_W+:SQUARE_W],
        {(2 * LOW_W) {1'b0}}
      };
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
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      s4_ue_reg    <= path_ue;
      s5_valid_reg <= s4_valid_reg;
      s6_valid_reg <= s5_valid_reg;
    end
  end

  always @(posedge clk) begin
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

  // written flags
  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= {BANDS * CHANNELS{1'b0}};
    end else if (event_start) begin
      written_reg <= {BANDS * CHANNELS{1'b0}};
    end else begin
      if (s6_valid_reg[0]) written_reg[{s6_band_reg, s6_channel_reg}] <= 1'b1;
      if (s6_valid_reg[1]) written_reg[{BAND_A5, s6_channel_reg}] <= 1'b1;
    end
  end

  // array ports; the pass reads one channel of every band per cycle
  assign pass_reading = (pass_state_reg == PASS_READ) & (pass_count_reg < CHANNELS);

  always @(*) begin
    for (b = 0; b < BANDS; b = b + 1) begin
      if (pass_reading) begin
        mem_rd_valid[b] = written_reg[{b[2:0], pass_count_reg[3:0]}];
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
          .clk       (clk),
          .rst_n     (rst_n),
          .init_start(1'b0),
          .init_busy (band_init_busy[band]),
          .rd_valid  (mem_rd_valid[band]),
          .rd_addr   (mem_rd_addr[band*4+:4]),
          .wr_valid  (mem_wr_valid[band]),
          .wr_addr   (mem_wr_addr[band*4+:4]),
          .wr_data   (mem_wr_data[band*ACC_W+:ACC_W]),
          .rsp_valid (mem_rsp_valid[band]),
          .rsp_data  (mem_rsp_data[band*ACC_W+:ACC_W]),
          .rsp_ce    (mem_rsp_ce[band]),
          .rsp_ue    (mem_rsp_ue[band]),
          .scrub_en  (scrub_en),
          .scrub_tick(scrub_tick),
          .scrub_wrap(mem_scrub_wrap[band]),
          .err_valid (report_valid[band]),
          .err_ue    (report_ue[band]),
          .err_addr  (err_addr)
      );

      assign report_addr[band*4+:4] = err_addr;
    end
  endgenerate

  // pass control
  assign pipeline_busy = |{
    s1_valid_reg, s2_valid_reg, s3_valid_reg, s4_valid_reg, s5_valid_reg, s6_valid_reg
  };
  assign pass_start = (pass_state_reg == PASS_IDLE) & samples_seen_reg & done_seen_reg & ~pipeline_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_state_reg   <= PASS_IDLE;
      pass_count_reg   <= 5'd0;
      samples_seen_reg <= 1'b0;
      done_seen_reg    <= 1'b0;
    end else if (event_start) begin
      pass_state_reg   <= PASS_IDLE;
      pass_count_reg   <= 5'd0;
      samples_seen_reg <= 1'b0;
      done_seen_reg    <= 1'b0;
    end else begin
      if (samples_done) samples_seen_reg <= 1'b1;
      if (c97_done) done_seen_reg <= 1'b1;
      case (pass_state_reg)
        PASS_IDLE: begin
          if (pass_start) begin
            pass_state_reg <= PASS_READ;
            pass_count_reg <= 5'd0;
          end
        end
        PASS_READ: begin
          pass_count_reg <= (pass_count_reg == READ_LAST) ? 5'd0 : pass_count_reg + 5'd1;
          if (pass_count_reg == READ_LAST) pass_state_reg <= PASS_TOTAL;
        end
        PASS_TOTAL: begin
          pass_count_reg <= (pass_count_reg == TOTAL_LAST) ? 5'd0 : pass_count_reg + 5'd1;
          if (pass_count_reg == TOTAL_LAST) pass_state_reg <= PASS_LOG;
        end
        PASS_LOG: begin
          pass_count_reg <= pass_count_reg + 5'd1;
          if (pass_count_reg == LOG_LAST) pass_state_reg <= PASS_FLUSH;
        end
        PASS_FLUSH: begin
          if (g4_valid_reg & (g4_index_reg == LOG_LAST[2:0])) pass_state_reg <= PASS_DONE;
        end
        default: ;
      endcase
    end
  end

  assign energy_ready = (pass_state_reg == PASS_DONE);

  // band sums over the sixteen channels, responses two cycles after the reads
  always @(posedge clk) begin
    if (!rst_n) begin
      q1_read_reg <= {BANDS{1'b0}};
      q2_read_reg <= {BANDS{1'b0}};
      p3_read_reg <= {BANDS{1'b0}};
      p4_read_reg <= {BANDS{1'b0}};
    end else begin
      q1_read_reg <= pass_reading ? mem_rd_valid : {BANDS{1'b0}};
      q2_read_reg <= q1_read_reg;
      p3_read_reg <= q2_read_reg;
      p4_read_reg <= p3_read_reg;
    end
  end

  // registered response
  always @(posedge clk) begin
    p3_data_reg <= mem_rsp_data;
    p3_ue_reg   <= mem_rsp_ue;
  end

  always @(*) begin
    pass_ue = |(p3_read_reg & p3_ue_reg);
  end

  // low half, then high half with the low carry
  generate
    for (band = 0; band < BANDS; band = band + 1) begin : g_sum
      wire [BAND_LOW_W:0] low_new = {1'b0, band_low_reg[band*BAND_LOW_W+:BAND_LOW_W]} +
          {1'b0, p3_data_reg[band*ACC_W+:BAND_LOW_W]};

      always @(posedge clk) begin
        if (pass_start) begin
          band_low_reg[band*BAND_LOW_W+:BAND_LOW_W] <= {BAND_LOW_W{1'b0}};
        end else if (p3_read_reg[band]) begin
          band_low_reg[band*BAND_LOW_W+:BAND_LOW_W] <= low_new[BAND_LOW_W-1:0];
        end
      end

      always @(posedge clk) begin
        band_carry_reg[band] <= low_new[BAND_LOW_W];
        band_high_addend_reg[band*RSP_HIGH_W+:RSP_HIGH_W] <=
            p3_data_reg[band*ACC_W+BAND_LOW_W+:RSP_HIGH_W];
      end

      always @(posedge clk) begin
        if (pass_start) begin
          band_high_reg[band*BAND_HIGH_W+:BAND_HIGH_W] <= {BAND_HIGH_W{1'b0}};
        end else if (p4_read_reg[band]) begin
          band_high_reg[band*BAND_HIGH_W+:BAND_HIGH_W] <=
              band_high_reg[band*BAND_HIGH_W+:BAND_HIGH_W] +
              {{(BAND_HIGH_W - RSP_HIGH_W) {1'b0}}, band_high_addend_reg[band*RSP_HIGH_W+:RSP_HIGH_W]} +
              {{(BAND_HIGH_W - 1) {1'b0}}, band_carry_reg[band]};
        end
      end

      assign band_sum[band*BAND_SUM_W+:BAND_SUM_W] = {
        band_high_reg[band*BAND_HIGH_W+:BAND_HIGH_W], band_low_reg[band*BAND_LOW_W+:BAND_LOW_W]
      };

      // every band to 14 fraction bits: shift 6 for D1, 4 for D2 and D3, 2 for D4 and D5
      localparam ALIGN = (band == 0) ? 6 : (band <= 2) ? 4 : (band <= 4) ? 2 : 0;

      assign band_aligned[band*TOTAL_W+:TOTAL_W] = {
        {(TOTAL_W - BAND_SUM_W) {1'b0}}, band_sum[band*BAND_SUM_W+:BAND_SUM_W]
      } << ALIGN;
    end
  endgenerate

  // total of the six bands: registered addend, low half, high half
  always @(*) begin
    total_addend = {TOTAL_W{1'b0}};
    for (b = 0; b < BANDS; b = b + 1) begin
      if (pass_count_reg[2:0] == b[2:0]) total_addend = band_aligned[b*TOTAL_W+:TOTAL_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_valid_reg <= 1'b0;
      t2_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= (pass_state_reg == PASS_TOTAL) & (pass_count_reg < BANDS);
      t2_valid_reg <= t1_valid_reg;
    end
  end

  always @(posedge clk) begin
    t1_addend_reg <= total_addend;
  end

  always @(posedge clk) begin
    if (pass_start) begin
      total_carry_reg <= 1'b0;
      total_low_reg   <= {TOTAL_LOW_W{1'b0}};
    end else if (t1_valid_reg) begin
      {total_carry_reg, total_low_reg} <= {1'b0, total_low_reg} +
          {1'b0, t1_addend_reg[TOTAL_LOW_W-1:0]};
    end
  end

  always @(posedge clk) begin
    t2_addend_high_reg <= t1_addend_reg[TOTAL_LOW_W+:TOTAL_HIGH_W];
  end

  always @(posedge clk) begin
    if (pass_start) begin
      total_high_reg <= {TOTAL_HIGH_W{1'b0}};
    end else if (t2_valid_reg) begin
      total_high_reg <= total_high_reg + t2_addend_high_reg +
          {{(TOTAL_HIGH_W - 1) {1'b0}}, total_carry_reg};
    end
  end

  assign total = {total_high_reg, total_low_reg};

  // event error flag
  always @(posedge clk) begin
    if (!rst_n) event_ue_reg <= 1'b0;
    else if (event_start) event_ue_reg <= 1'b0;
    else if ((c97_done & c97_ue) | (|s4_ue_reg) | pass_ue) event_ue_reg <= 1'b1;
  end

  assign energy_ue = event_ue_reg;

  // log stage 0, operand: the total first, then bands D1 to A5
  always @(*) begin
    case (pass_count_reg[2:0])
      3'd1: log_band = band_aligned[0*TOTAL_W+:TOTAL_W];
      3'd2: log_band = band_aligned[1*TOTAL_W+:TOTAL_W];
      3'd3: log_band = band_aligned[2*TOTAL_W+:TOTAL_W];
      3'd4: log_band = band_aligned[3*TOTAL_W+:TOTAL_W];
      3'd5: log_band = band_aligned[4*TOTAL_W+:TOTAL_W];
      default: log_band = band_aligned[5*TOTAL_W+:TOTAL_W];
    endcase
  end

  assign log_operand = {
    {(LOG_IN_W - TOTAL_W) {1'b0}}, (pass_count_reg[2:0] == 3'd0) ? total : log_band
  };

  always @(posedge clk) begin
    if (!rst_n) g0_valid_reg <= 1'b0;
    else g0_valid_reg <= (pass_state_reg == PASS_LOG);
  end

  always @(posedge clk) begin
    g0_index_reg <= pass_count_reg[2:0];
    g0_value_reg <= log_operand;
  end

  // log stage 1, leading one inside each byte
  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_any[g] = |g0_value_reg[g*8+:8];
      group_position[g*3+:3] = 3'd0;
      for (k = 0; k < 8; k = k + 1) begin
        if (g0_value_reg[g*8+k]) group_position[g*3+:3] = k[2:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) g1_valid_reg <= 1'b0;
    else g1_valid_reg <= g0_valid_reg;
  end

  always @(posedge clk) begin
    g1_index_reg    <= g0_index_reg;
    g1_value_reg    <= g0_value_reg;
    g1_any_reg      <= group_any;
    g1_position_reg <= group_position;
  end

  // log stage 2, the highest byte that holds a one
  always @(*) begin
    lead_group = 3'd0;
    lead_position = 3'd0;
    lead_found = 1'b0;
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (g1_any_reg[g]) begin
        lead_group = g[2:0];
        lead_position = g1_position_reg[g*3+:3];
        lead_found = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) g2_valid_reg <= 1'b0;
    else g2_valid_reg <= g1_valid_reg;
  end

  always @(posedge clk) begin
    g2_index_reg <= g1_index_reg;
    g2_value_reg <= g1_value_reg;
    g2_zero_reg  <= ~lead_found;
    g2_lead_reg  <= {lead_group, lead_position};
  end

  // log stage 3, the eight bits below the leading one, zero-filled under bit 8
  assign fraction_source = {g2_value_reg, 8'd0};

  always @(*) begin
    fraction = 8'd0;
    for (k = 0; k < LOG_IN_W; k = k + 1) begin
      if (g2_lead_reg == k[5:0]) fraction = fraction_source[k+:8];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) g3_valid_reg <= 1'b0;
    else g3_valid_reg <= g2_valid_reg;
  end

  always @(posedge clk) begin
    g3_index_reg    <= g2_index_reg;
    g3_zero_reg     <= g2_zero_reg;
    g3_lead_reg     <= g2_lead_reg;
    g3_fraction_reg <= fraction;
  end

  // log stage 4, table value on top of 256 times the position
  crs_log2_table u_table (
      .index(g3_fraction_reg),
      .value(table_value)
  );

  always @(posedge clk) begin
    if (!rst_n) g4_valid_reg <= 1'b0;
    else g4_valid_reg <= g3_valid_reg;
  end

  always @(posedge clk) begin
    g4_index_reg <= g3_index_reg;
    g4_log_reg   <= g3_zero_reg ? {LOG_W{1'b0}} :
        {2'b00, g3_lead_reg, 8'd0} + {{(LOG_W - 9) {1'b0}}, table_value};
  end

  // entries: ratios of D1 to A5 in 0 to 5, the total in 6
  assign ratio_index = g4_index_reg - 3'd1;

  always @(posedge clk) begin
    if (g4_valid_reg) begin
      if (g4_index_reg == 3'd0) entries_reg[6*LOG_W+:LOG_W] <= g4_log_reg;
      else entries_reg[ratio_index*LOG_W+:LOG_W] <= g4_log_reg - entries_reg[6*LOG_W+:LOG_W];
    end
  end

  assign energy_entries = entries_reg;

endmodule
