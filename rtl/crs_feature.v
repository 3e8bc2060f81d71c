`include "crs_defs.vh"

module crs_feature (
    input         clk,
    input         rst_n,
    input         rd_valid,
    input  [ 3:0] rd_channel,
    input  [13:0] rd_sample,
    input  [10:0] rd_frame,
    input         rd_first,
    input         rd_last,
    input         rd_slot,
    input         rd_ue,
    input         slot_last,
    input         c97_valid,
    input  [ 3:0] c97_channel,
    input  [ 2:0] c97_band,
    // verilator lint_off UNUSEDSIGNAL
    // the energies are formed from the fine copies, so the integer copies are not used here
    input  [15:0] c97_data,
    // verilator lint_on UNUSEDSIGNAL
    input  [22:0] c97_fine,
    input         a5_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  [15:0] a5_data,
    // verilator lint_on UNUSEDSIGNAL
    input  [22:0] a5_fine,
    input         c97_done,
    input         c97_ue,
    output        thr_rd_valid,
    output        thr_rd_slot,
    output [ 3:0] thr_rd_channel,
    input  [47:0] thr_rsp_data,
    input         thr_rsp_ue,
    input         tree_ready,
    output        feat_ready,
    output        fv_valid,
    output [ 5:0] fv_index,
    output [15:0] fv_data,
    output        fv_slot,
    output        fv_last,
    output        fv_ue,
    input         scrub_en,
    input         scrub_tick,
    output        err_valid,
    output        err_ue,
    output [ 5:0] err_mem,
    output [15:0] err_addr,
    output [ 2:0] err_ce_count,
    output [ 2:0] err_ue_count,
    output        err_lost,
    output        tmr_fix,
    input         event_clear,
    output        ctl_abort
);

  wire array_fix;
  wire errq_fix;
  wire count_fix;

  localparam FRAME_W = 11;
  localparam PEAK_W = 14;
  localparam CLIP_W = 12;
  localparam SQUARE_W = 28;

  // channel state word
  localparam PEAK_LSB = 0;
  localparam PEAK_FRAME_LSB = PEAK_LSB + PEAK_W;
  localparam ARRIVED_BIT = PEAK_FRAME_LSB + FRAME_W;
  localparam FIRST_LSB = ARRIVED_BIT + 1;
  localparam LAST_LSB = FIRST_LSB + FRAME_W;
  localparam CLIP_LSB = LAST_LSB + FRAME_W;
  localparam STATE_W = CLIP_LSB + CLIP_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_COLLECT = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_SEND = 2'd3;

  localparam [13:0] RAIL_LOW = 14'h2000;
  localparam [13:0] RAIL_HIGH = 14'h1FFF;
  localparam [15:0] NONE = 16'hFFFF;
  localparam [15:0] CLIP_SATURATED = 16'h7FFF;
  localparam ORDER_SLOTS = 4;
  localparam BANDS = 6;
  localparam ENERGY_ENTRIES = 7;
  localparam ENERGY_W = ENERGY_ENTRIES * 16;
  localparam FLAG_GROUPS = BANDS * 2;
  localparam ERR_SOURCES = BANDS + 4;
  localparam MEM_IDS_W = 6 * ERR_SOURCES;
  localparam SEND_STAGES = 3;
  localparam STAGE_W = 7;
  localparam SAMPLE_STAGES = 3;
  localparam CONTROLS = 2 + SEND_STAGES + SAMPLE_STAGES;

  // event and send control, in TMR words
  wire        [            1:0] state;
  wire                          slot;
  reg         [            1:0] state_next;
  reg                           slot_next;
  wire        [            5:0] emit_index;
  wire                          emit_done;
  reg         [            5:0] emit_index_next;
  reg                           emit_done_next;
  wire        [    STAGE_W-1:0] stage_in            [  0:SEND_STAGES-1];
  wire        [    STAGE_W-1:0] stage_word          [  0:SEND_STAGES-1];
  wire        [            1:0] sample_in           [0:SAMPLE_STAGES-1];
  wire        [            1:0] sample_word         [0:SAMPLE_STAGES-1];
  wire                          s1_valid;
  wire                          s1_last;
  wire                          s2_valid;
  wire                          s2_last;
  wire                          s3_valid;
  wire                          s3_last;
  wire        [   CONTROLS-1:0] control_fix;
  wire                          energy_fix;

  reg                           event_ue_reg;
  wire                          event_ue_next;
  reg                           check_reg;
  wire                          check_next;
  wire                          feature_fail;
  wire                          feature_bad;
  wire                          energy_fail;
  wire                          energy_bad;
  wire                          fail_fix;
  wire                          fv_ue_next;

  // update pipeline
  reg         [            3:0] s1_channel_reg;
  reg         [           13:0] s1_sample_reg;
  reg         [    FRAME_W-1:0] s1_frame_reg;
  reg                           s1_fresh_reg;
  reg                           s1_ue_reg;

  reg         [            3:0] s2_channel_reg;
  reg         [     PEAK_W-1:0] s2_magnitude_reg;
  reg         [   SQUARE_W-1:0] s2_square_reg;
  reg         [    FRAME_W-1:0] s2_frame_reg;
  reg                           s2_fresh_reg;
  reg                           s2_rail_reg;
  reg                           s2_ue_reg;

  reg         [            3:0] s3_channel_reg;
  reg         [    STATE_W-1:0] s3_state_reg;

  // send pipeline
  wire                          e2_valid;
  wire        [            5:0] e2_index;
  wire                          out_valid;
  wire        [            5:0] out_index;

  reg         [           15:0] fv_data_reg;
  reg                           fv_ue_reg;

  // aggregates over channels
  reg         [            4:0] hits_reg;
  reg         [    FRAME_W-1:0] arrival_min_reg;
  reg         [    FRAME_W-1:0] arrival_max_reg;
  reg         [           15:0] clip_sum_reg;
  reg         [     PEAK_W-1:0] best_peak_reg;
  reg         [            3:0] best_channel_reg;
  reg         [    FRAME_W-1:0] best_peak_frame_reg;
  reg                           best_arrived_reg;
  reg         [    FRAME_W-1:0] best_first_reg;
  reg         [ORDER_SLOTS-1:0] order_valid_reg;
  reg         [  FRAME_W*4-1:0] order_time_reg;
  reg         [        4*4-1:0] order_channel_reg;

  wire                          init_busy;
  wire                          mem_rd_valid;
  wire        [            3:0] mem_rd_addr;
  wire        [    STATE_W-1:0] mem_rsp_data;
  wire                          mem_rsp_ue;
  wire        [            3:0] mem_err_addr;
  wire                          mem_err_valid;
  wire                          mem_err_ue;

  wire                          state_init_busy;
  wire                          energy_init_busy;
  wire                          energy_ready;
  wire                          energy_ue;
  wire        [   ENERGY_W-1:0] energy_entries;
  wire        [      BANDS-1:0] energy_report_valid;
  wire        [      BANDS-1:0] energy_report_ue;
  wire        [      BANDS-1:0] energy_drop_valid;
  wire        [      BANDS-1:0] energy_drop_ue;
  wire                          mem_drop_valid;
  wire                          mem_drop_ue;
  wire        [    BANDS*4-1:0] energy_report_addr;
  wire                          flag_report_valid;
  wire                          flag_report_ue;
  wire        [            3:0] flag_report_addr;
  wire        [FLAG_GROUPS-1:0] flag_unlogged;
  wire                          timeout_report;
  wire                          queue_lost;
  wire        [  MEM_IDS_W-1:0] report_mem;
  reg         [           15:0] energy_entry;

  wire                          accept_first;
  wire                          emit_read;
  wire signed [   SQUARE_W-1:0] s1_square;
  wire                          aggregate_step;
  // verilator lint_off UNUSEDSIGNAL
  // response valid, corrected flag and sweep wrap are not needed, since reads have a fixed latency
  wire                          mem_rsp_valid;
  wire                          mem_rsp_ce;
  wire                          mem_scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL
  wire                          send_issue;

  // fields of the word read back
  wire        [     PEAK_W-1:0] old_peak;
  wire        [    FRAME_W-1:0] old_peak_frame;
  wire                          old_arrived;
  wire        [    FRAME_W-1:0] old_first;
  wire        [    FRAME_W-1:0] old_last;
  wire        [     CLIP_W-1:0] old_clips;
  wire                          over;
  reg         [    STATE_W-1:0] new_state;

  wire        [     PEAK_W-1:0] rsp_peak;
  wire        [    FRAME_W-1:0] rsp_peak_frame;
  wire                          rsp_arrived;
  wire        [    FRAME_W-1:0] rsp_first;
  wire        [    FRAME_W-1:0] rsp_last;
  wire        [     CLIP_W-1:0] rsp_clips;
  wire        [      FRAME_W:0] rsp_duration;
  wire        [      FRAME_W:0] spread;
  wire        [      FRAME_W:0] rise;
  reg         [           15:0] entry;
  reg         [ORDER_SLOTS-1:0] order_before;
  reg         [ORDER_SLOTS-1:0] order_valid_next;
  reg         [  FRAME_W*4-1:0] order_time_next;
  reg         [        4*4-1:0] order_channel_next;
  integer                       j;
  genvar band;

  assign accept_first = rd_valid & rd_first & (state == ST_IDLE);
  assign send_issue   = (state == ST_SEND) & ~emit_done;

  // event control
  always @(*) begin
    state_next = state;
    slot_next = slot;
    emit_index_next = emit_index;
    emit_done_next = emit_done;
    case (state)
      ST_IDLE: begin
        if (accept_first) begin
          state_next = ST_COLLECT;
          slot_next  = rd_slot;
        end
      end
      ST_COLLECT: begin
        if (s3_valid & s3_last) state_next = ST_WAIT;
      end
      ST_WAIT: begin
        if (tree_ready & energy_ready) begin
          state_next      = ST_SEND;
          emit_index_next = 6'd0;
          emit_done_next  = 1'b0;
        end
      end
      default: begin
        if (send_issue) begin
          emit_index_next = emit_index + 6'd1;
          emit_done_next  = (emit_index == 6'd63);
        end
        if (out_valid & (out_index == 6'd63)) state_next = ST_IDLE;
      end
    endcase
  end

  // A flipped state, emit index or pipeline index could skip entry 63 and hold this unit and the
  // tree engine's vector load, so the event and send control is voted and rewritten every cycle.
  crs_tmr_word #(
      .WIDTH(3),
      .RESET({1'b0, ST_IDLE})
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(event_clear ? {1'b0, ST_IDLE} : {slot_next, state_next}),
      .value({slot, state}),
      .fix(control_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(7),
      .RESET(7'd0)
  ) u_emit (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(event_clear ? 7'd0 : {emit_done_next, emit_index_next}),
      .value({emit_done, emit_index}),
      .fix(control_fix[1])
  );

  // send pipeline, read in stage 1, data in stage 2 and the vector entry in stage 3
  assign stage_in[0] = {send_issue, emit_index};
  assign stage_in[1] = stage_word[0];
  assign stage_in[2] = stage_word[1];

  genvar stage;
  generate
    for (stage = 0; stage < SEND_STAGES; stage = stage + 1) begin : g_send
      crs_tmr_word #(
          .WIDTH(STAGE_W),
          .RESET({STAGE_W{1'b0}})
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(event_clear ? {STAGE_W{1'b0}} : stage_in[stage]),
          .value(stage_word[stage]),
          .fix(control_fix[2+stage])
      );
    end
  endgenerate

  assign {e2_valid, e2_index} = stage_word[1];
  assign {out_valid, out_index} = stage_word[2];
  assign tmr_fix = energy_fix | fail_fix | (|control_fix) | array_fix | errq_fix | count_fix;

  // the state and accumulator arrays sweep together after reset
  assign init_busy = state_init_busy | energy_init_busy;
  assign feat_ready = (state == ST_IDLE) & ~init_busy;

  // The valid and last bits of the sample pipeline are voted too, because a lost last sample
  // would hold the collect state.
  assign sample_in[0] = {rd_valid & ((state == ST_COLLECT) | accept_first), rd_last};
  assign sample_in[1] = {s1_valid, s1_last};
  assign sample_in[2] = {s2_valid, s2_valid & s2_last};

  generate
    for (stage = 0; stage < SAMPLE_STAGES; stage = stage + 1) begin : g_sample
      crs_tmr_word #(
          .WIDTH(2),
          .RESET(2'd0)
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(event_clear ? 2'd0 : sample_in[stage]),
          .value(sample_word[stage]),
          .fix(control_fix[2+SEND_STAGES+stage])
      );
    end
  endgenerate

  assign {s1_valid, s1_last} = sample_word[0];
  assign {s2_valid, s2_last} = sample_word[1];
  assign {s3_valid, s3_last} = sample_word[2];

  // sample pipeline, stage 1
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_channel_reg <= 4'd0;
      s1_fresh_reg   <= 1'b0;
      s1_ue_reg      <= 1'b0;
      s2_channel_reg <= 4'd0;
      s2_fresh_reg   <= 1'b0;
      s2_ue_reg      <= 1'b0;
      s3_channel_reg <= 4'd0;
    end else begin
      s1_channel_reg <= rd_channel;
      s1_fresh_reg   <= (rd_frame == {FRAME_W{1'b0}});
      s1_ue_reg      <= rd_valid & rd_ue;
      s2_channel_reg <= s1_channel_reg;
      s2_fresh_reg   <= s1_fresh_reg;
      s2_ue_reg      <= s1_ue_reg;
      s3_channel_reg <= s2_channel_reg;
    end
  end

  always @(posedge clk) begin
    s1_sample_reg <= rd_sample;
    s1_frame_reg  <= rd_frame;
  end

  // stage 2, square and magnitude
  assign s1_square = $signed(s1_sample_reg) * $signed(s1_sample_reg);

  always @(posedge clk) begin
    s2_magnitude_reg <= s1_sample_reg[13] ? (~s1_sample_reg + 14'd1) : s1_sample_reg;
    s2_square_reg    <= s1_square[SQUARE_W-1:0];
    s2_frame_reg     <= s1_frame_reg;
    s2_rail_reg      <= (s1_sample_reg == RAIL_LOW) | (s1_sample_reg == RAIL_HIGH);
  end

  // stage 3, state update; the first frame of an event starts from an empty word
  assign old_peak = s2_fresh_reg ? {PEAK_W{1'b0}} : mem_rsp_data[PEAK_LSB+:PEAK_W];
  assign old_peak_frame = s2_fresh_reg ? {FRAME_W{1'b0}} : mem_rsp_data[PEAK_FRAME_LSB+:FRAME_W];
  assign old_arrived = s2_fresh_reg ? 1'b0 : mem_rsp_data[ARRIVED_BIT];
  assign old_first = s2_fresh_reg ? {FRAME_W{1'b0}} : mem_rsp_data[FIRST_LSB+:FRAME_W];
  assign old_last = s2_fresh_reg ? {FRAME_W{1'b0}} : mem_rsp_data[LAST_LSB+:FRAME_W];
  assign old_clips = s2_fresh_reg ? {CLIP_W{1'b0}} : mem_rsp_data[CLIP_LSB+:CLIP_W];
  assign over = {8'd0, s2_square_reg, 12'd0} > thr_rsp_data;

  always @(*) begin
    new_state = {STATE_W{1'b0}};
    new_state[PEAK_LSB+:PEAK_W] = (s2_magnitude_reg > old_peak) ? s2_magnitude_reg : old_peak;
    new_state[PEAK_FRAME_LSB+:FRAME_W] = (s2_magnitude_reg > old_peak) ? s2_frame_reg : old_peak_frame;
    new_state[ARRIVED_BIT] = old_arrived | over;
    new_state[FIRST_LSB+:FRAME_W] = old_arrived ? old_first : s2_frame_reg;
    new_state[LAST_LSB+:FRAME_W] = over ? s2_frame_reg : old_last;
    new_state[CLIP_LSB+:CLIP_W] = old_clips + {{(CLIP_W - 1) {1'b0}}, s2_rail_reg};
  end

  always @(posedge clk) begin
    s3_state_reg <= new_state;
  end

  // event error flag
  assign event_ue_next = ~accept_first & ~event_clear & (event_ue_reg |
      (s2_valid & (s2_ue_reg | thr_rsp_ue | mem_rsp_ue)) | (e2_valid & mem_rsp_ue));

  always @(posedge clk) begin
    if (!rst_n) event_ue_reg <= 1'b0;
    else event_ue_reg <= event_ue_next;
  end

  // One parity bit over the event flag and the sample pipeline's channel, fresh and error fields,
  // formed from the values registered next. A failure here or in the band energy is reported as
  // uncorrectable and aborts the events in flight.
  assign fv_ue_next = ~event_clear & (event_ue_reg | mem_rsp_ue | energy_ue);
  assign check_next = ^{
    rd_channel,
    rd_frame == {FRAME_W{1'b0}},
    rd_valid & rd_ue,
    s1_channel_reg,
    s1_fresh_reg,
    s1_ue_reg,
    s2_channel_reg,
    event_ue_next,
    fv_ue_next
  };

  always @(posedge clk) begin
    if (!rst_n) check_reg <= 1'b0;
    else check_reg <= check_next;
  end

  assign feature_bad = check_reg != ^{
    s1_channel_reg,
    s1_fresh_reg,
    s1_ue_reg,
    s2_channel_reg,
    s2_fresh_reg,
    s2_ue_reg,
    s3_channel_reg,
    event_ue_reg,
    fv_ue_reg
  };

  // The failures are voted, and the abort and the report both take the voted flags, so that an
  // abort never comes without its count.
  crs_tmr_word #(
      .WIDTH(2),
      .RESET(2'd0)
  ) u_fail (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({energy_bad, feature_bad}),
      .value({energy_fail, feature_fail}),
      .fix(fail_fix)
  );

  assign ctl_abort = feature_fail | energy_fail;

  // threshold reads follow the samples
  assign thr_rd_valid = rd_valid & ((state == ST_COLLECT) | accept_first);
  assign thr_rd_slot = rd_slot;
  assign thr_rd_channel = rd_channel;

  // channel state memory
  assign emit_read = (emit_index < 6'd32) | ((emit_index >= 6'd40) & (emit_index < 6'd56));
  assign mem_rd_valid = send_issue ? emit_read : thr_rd_valid & (rd_frame != {FRAME_W{1'b0}});
  assign mem_rd_addr = ~send_issue ? rd_channel :
      (emit_index >= 6'd40) ? emit_index[3:0] + 4'd8 : emit_index[3:0];

  crs_ram_secded #(
      .DATA_W (STATE_W),
      .DEPTH  (`CRS_CHANNELS),
      .ADDR_W (4),
      .BACKEND(0),
      .MEM_ID (`CRS_MEM_FEATURE_STATE)
  ) u_state (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_start (1'b0),
      .init_busy  (state_init_busy),
      .rd_valid   (mem_rd_valid),
      .rd_addr    (mem_rd_addr),
      .wr_valid   (s3_valid),
      .wr_addr    (s3_channel_reg),
      .wr_data    (s3_state_reg),
      .rsp_valid  (mem_rsp_valid),
      .rsp_data   (mem_rsp_data),
      .rsp_ce     (mem_rsp_ce),
      .rsp_ue     (mem_rsp_ue),
      .scrub_en   (scrub_en),
      .scrub_tick (scrub_tick),
      .scrub_wrap (mem_scrub_wrap),
      .err_valid  (mem_err_valid),
      .err_ue     (mem_err_ue),
      .err_addr   (mem_err_addr),
      .err_drop   (mem_drop_valid),
      .err_drop_ue(mem_drop_ue),
      .tmr_fix(array_fix)
  );

  // band energies and their end-of-event pass
  crs_feature_energy u_energy (
      .clk              (clk),
      .rst_n            (rst_n),
      .event_clear      (event_clear),
      .event_start      (accept_first),
      .samples_done     (s3_valid & s3_last),
      .slot_last        (slot_last),
      .c97_valid        (c97_valid),
      .c97_channel      (c97_channel),
      .c97_band         (c97_band),
      .c97_fine         (c97_fine),
      .a5_valid         (a5_valid),
      .a5_fine          (a5_fine),
      .c97_done         (c97_done),
      .c97_ue           (c97_ue),
      .scrub_en         (scrub_en),
      .scrub_tick       (scrub_tick),
      .init_busy        (energy_init_busy),
      .energy_ready     (energy_ready),
      .energy_ue        (energy_ue),
      .energy_entries   (energy_entries),
      .report_valid     (energy_report_valid),
      .report_ue        (energy_report_ue),
      .report_addr      (energy_report_addr),
      .drop_valid       (energy_drop_valid),
      .drop_ue          (energy_drop_ue),
      .flag_report_valid(flag_report_valid),
      .flag_report_ue   (flag_report_ue),
      .flag_report_addr (flag_report_addr),
      .flag_unlogged    (flag_unlogged),
      .timeout_report   (timeout_report),
      .ctl_fail         (energy_bad),
      .tmr_fix          (energy_fix)
  );

  // error reports: the state, the six energy arrays, the energy written flags, then the time-out
  assign report_mem[5:0] = `CRS_MEM_FEATURE_STATE;
  assign report_mem[(BANDS+1)*6+:6] = `CRS_MEM_STG_ENERGY_FLAGS;
  assign report_mem[(BANDS+2)*6+:6] = `CRS_MEM_FEATURE_TIMEOUT;
  assign report_mem[(BANDS+3)*6+:6] = `CRS_MEM_CTL_FEATURE;

  generate
    for (band = 0; band < BANDS; band = band + 1) begin : g_energy_id
      assign report_mem[(band+1)*6+:6] = `CRS_MEM_ENERGY + band;
    end
  endgenerate

  crs_feature_errq #(
      .SOURCES(ERR_SOURCES),
      .ADDR_W (4)
  ) u_errq (
      .clk         (clk),
      .rst_n       (rst_n),
      .report_valid({
        feature_fail | energy_fail, timeout_report, flag_report_valid, energy_report_valid, mem_err_valid
      }),
      .report_ue({1'b1, timeout_report, flag_report_ue, energy_report_ue, mem_err_ue}),
      .report_mem(report_mem),
      .report_addr({
        3'd0, ~feature_fail, 4'd0, flag_report_addr, energy_report_addr, mem_err_addr
      }),
      .err_valid   (err_valid),
      .err_ue      (err_ue),
      .err_mem     (err_mem),
      .err_addr    (err_addr),
      .err_lost    (queue_lost),
      .tmr_fix     (errq_fix)
  );

  // flag groups corrected beside the one logged, and reports the memories dropped, are counted
  // and lost
  assign err_lost = queue_lost | (|flag_unlogged) | (|energy_drop_valid) | mem_drop_valid;

  // every word is counted, also those whose report the queue loses
  crs_err_tally #(
      .SOURCES(ERR_SOURCES + FLAG_GROUPS + BANDS + 2)
  ) u_err_count (
      .clk(clk),
      .rst_n(rst_n),
      .found_valid({
        feature_fail & energy_fail,
        feature_fail | energy_fail,
        energy_drop_valid,
        mem_drop_valid,
        flag_unlogged,
        timeout_report,
        flag_report_valid,
        energy_report_valid,
        mem_err_valid
      }),
      .found_ue({
        2'b11,
        energy_drop_ue,
        mem_drop_ue,
        {FLAG_GROUPS{1'b0}},
        timeout_report,
        flag_report_ue,
        energy_report_ue,
        mem_err_ue
      }),
      .ce_count(err_ce_count),
      .ue_count(err_ue_count),
      .tmr_fix(count_fix)
  );

  assign rsp_peak = mem_rsp_data[PEAK_LSB+:PEAK_W];
  assign rsp_peak_frame = mem_rsp_data[PEAK_FRAME_LSB+:FRAME_W];
  assign rsp_arrived = mem_rsp_data[ARRIVED_BIT];
  assign rsp_first = mem_rsp_data[FIRST_LSB+:FRAME_W];
  assign rsp_last = mem_rsp_data[LAST_LSB+:FRAME_W];
  assign rsp_clips = mem_rsp_data[CLIP_LSB+:CLIP_W];
  assign rsp_duration = {1'b0, rsp_last} - {1'b0, rsp_first} + 1'b1;
  assign spread = {1'b0, arrival_max_reg} - {1'b0, arrival_min_reg};
  assign rise = {1'b0, best_peak_frame_reg} - {1'b0, best_first_reg};
  assign aggregate_step = e2_valid & (e2_index < 6'd16);

  // arrival order, insertion into four sorted places
  always @(*) begin
    for (j = 0; j < ORDER_SLOTS; j = j + 1) begin
      order_before[j] = ~order_valid_reg[j] | (rsp_first < order_time_reg[j*FRAME_W+:FRAME_W]);
    end
    order_valid_next   = order_valid_reg;
    order_time_next    = order_time_reg;
    order_channel_next = order_channel_reg;
    for (j = 0; j < ORDER_SLOTS; j = j + 1) begin
      if (order_before[j]) begin
        if (j == 0 || !order_before[j-1]) begin
          order_valid_next[j] = 1'b1;
          order_time_next[j*FRAME_W+:FRAME_W] = rsp_first;
          order_channel_next[j*4+:4] = e2_index[3:0];
        end else begin
          order_valid_next[j] = order_valid_reg[j-1];
          order_time_next[j*FRAME_W+:FRAME_W] = order_time_reg[(j-1)*FRAME_W+:FRAME_W];
          order_channel_next[j*4+:4] = order_channel_reg[(j-1)*4+:4];
        end
      end
    end
  end

  // aggregates over the sixteen channel words
  always @(posedge clk) begin
    if (!rst_n) begin
      order_valid_reg <= {ORDER_SLOTS{1'b0}};
      hits_reg        <= 5'd0;
    end else if (state == ST_WAIT) begin
      order_valid_reg <= {ORDER_SLOTS{1'b0}};
      hits_reg        <= 5'd0;
    end else if (aggregate_step & rsp_arrived) begin
      order_valid_reg <= order_valid_next;
      hits_reg        <= hits_reg + 5'd1;
    end
  end

  always @(posedge clk) begin
    if (state == ST_WAIT) begin
      clip_sum_reg <= 16'd0;
    end else if (aggregate_step) begin
      clip_sum_reg <= clip_sum_reg + {4'd0, rsp_clips};
      if (rsp_arrived) begin
        order_time_reg    <= order_time_next;
        order_channel_reg <= order_channel_next;
        if (hits_reg == 5'd0 || rsp_first < arrival_min_reg) arrival_min_reg <= rsp_first;
        if (hits_reg == 5'd0 || rsp_first > arrival_max_reg) arrival_max_reg <= rsp_first;
      end
      if (e2_index == 6'd0 || rsp_peak > best_peak_reg) begin
        best_peak_reg       <= rsp_peak;
        best_channel_reg    <= e2_index[3:0];
        best_peak_frame_reg <= rsp_peak_frame;
        best_arrived_reg    <= rsp_arrived;
        best_first_reg      <= rsp_first;
      end
    end
  end

  // entries 56 to 62, whose index bits 2:0 count from 0
  always @(*) begin
    energy_entry = energy_entries[6*16+:16];
    for (j = 0; j < ENERGY_ENTRIES - 1; j = j + 1) begin
      if (e2_index[2:0] == j[2:0]) energy_entry = energy_entries[j*16+:16];
    end
  end

  // entry formatting
  always @(*) begin
    entry = 16'd0;
    if (e2_index < 6'd16) begin
      entry = {{(16 - PEAK_W) {1'b0}}, rsp_peak};
    end else if (e2_index < 6'd32) begin
      entry = rsp_arrived ? {{(16 - FRAME_W) {1'b0}}, rsp_first} : NONE;
    end else if (e2_index < 6'd36) begin
      entry = order_valid_reg[e2_index[1:0]] ?
          {12'd0, order_channel_reg[e2_index[1:0]*4+:4]} : NONE;
    end else if (e2_index == `CRS_FV_SPREAD) begin
      entry = (hits_reg != 5'd0) ? {{(15 - FRAME_W) {1'b0}}, spread} : 16'd0;
    end else if (e2_index == `CRS_FV_HITS) begin
      entry = {11'd0, hits_reg};
    end else if (e2_index == `CRS_FV_CLIPS) begin
      entry = clip_sum_reg[15] ? CLIP_SATURATED : clip_sum_reg;
    end else if (e2_index == `CRS_FV_RISE) begin
      entry = best_arrived_reg ? {{(15 - FRAME_W) {rise[FRAME_W]}}, rise} : NONE;
    end else if (e2_index < 6'd56) begin
      entry = rsp_arrived ? {{(15 - FRAME_W) {1'b0}}, rsp_duration} : 16'd0;
    end else if (e2_index == `CRS_FV_PEAK_CHANNEL) begin
      entry = {12'd0, best_channel_reg};
    end else begin
      entry = energy_entry;
    end
  end

  // vector entry
  always @(posedge clk) begin
    fv_data_reg <= entry;
  end

  always @(posedge clk) begin
    if (!rst_n) fv_ue_reg <= 1'b0;
    else fv_ue_reg <= fv_ue_next;
  end

  assign fv_valid = out_valid;
  assign fv_index = out_index;
  assign fv_data  = fv_data_reg;
  assign fv_slot  = slot;
  assign fv_last  = out_valid & (out_index == 6'd63);
  assign fv_ue    = fv_ue_reg;

endmodule
