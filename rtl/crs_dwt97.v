`include "crs_defs.vh"

module crs_dwt97 (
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
    output        c97_valid,
    output [ 3:0] c97_channel,
    output [ 2:0] c97_band,
    output [15:0] c97_data,
    output [22:0] c97_fine,
    output        a5_valid,
    output [15:0] a5_data,
    output [22:0] a5_fine,
    output        c97_done,
    output        c97_ue,
    output        err_valid,
    output        err_ue,
    output [ 5:0] err_mem,
    output [15:0] err_addr,
    output [ 2:0] err_ce_count,
    output [ 2:0] err_ue_count,
    output        err_lost,
    input         event_clear,
    output        ctl_abort,
    output        tmr_fix
);


  localparam LEVELS = 5;
  localparam CHANNELS = 16;
  localparam VAL_W = 26;
  localparam SAMPLE_W = 14;
  localparam FRAC_W = 9;
  localparam PAIR_W = 11;
  localparam COUNT_W = 3;
  localparam HEAD_W = 2;
  localparam TAIL_W = 3;
  localparam QADDR_W = 6;
  localparam [2:0] TOP_INDEX = 3'd4;
  localparam [3:0] LAST_CHANNEL = 4'd15;

  // context words: x_even, x_odd, a, b, d, with level-1 inputs kept as samples
  localparam CTX1_W = 2 * SAMPLE_W + 3 * VAL_W;
  localparam CTX_W = 5 * VAL_W;

  // stages after the slot. A context word is written before the channel's next slot reads it, at
  // least 16 cycles on, so it needs no bypass. A low is written later than that, and the step
  // rule first consumes it two frames after the slot that made it.
  localparam OPERAND_STAGE = 2;
  localparam WRITE_STAGE = 14;
  localparam OUT_STAGE = 21;

  // memories: five context arrays, then the queue memory (sample array and level queues)
  localparam QUEUES = 2 * (LEVELS - 1);
  localparam SOURCES = LEVELS + 1 + QUEUES;
  localparam FLAG_GROUPS = CHANNELS * LEVELS / 8;

  function [HEAD_W-1:0] last_head;
    input integer level;
    begin
      last_head = (level == 1) ? 2'd1 : 2'd2;
    end
  endfunction

  function [TAIL_W-1:0] last_tail;
    input integer level;
    begin
      last_tail = (level == 1) ? 3'd3 : 3'd5;
    end
  endfunction

  // level state, the same for every channel, updated at the end of each frame
  reg                              stored_reg;
  reg         [ LEVELS*PAIR_W-1:0] pairs_reg;
  reg         [      LEVELS*2-1:0] finish_reg;
  reg         [LEVELS*COUNT_W-1:0] count_reg;
  reg         [ LEVELS*HEAD_W-1:0] head_reg;
  reg         [ LEVELS*TAIL_W-1:0] tail_reg;
  // verilator lint_off UNUSEDSIGNAL
  // watched by the bound checker, a low is never consumed in the frame after its push
  reg         [        LEVELS-1:0] landed_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg         [              10:0] half_w_reg;
  reg                              stored_next;
  reg         [ LEVELS*PAIR_W-1:0] pairs_next;
  reg         [      LEVELS*2-1:0] finish_next;
  reg         [LEVELS*COUNT_W-1:0] count_next;
  reg         [ LEVELS*HEAD_W-1:0] head_next;
  reg         [ LEVELS*TAIL_W-1:0] tail_next;
  reg         [        LEVELS-1:0] landed_next;
  wire        [              10:0] half_w_next;

  // slot decision
  wire                             stored_now;
  wire                             store;
  reg         [        LEVELS-1:0] can_consume;
  reg         [        LEVELS-1:0] can_finish;
  wire        [        LEVELS-1:0] has_step;
  reg         [               2:0] lowest_index;
  reg                              lowest_found;
  wire        [               2:0] window_index;
  wire                             step;
  wire        [               2:0] step_index;
  reg         [        PAIR_W-1:0] step_pairs;
  reg         [               1:0] step_finish;
  reg         [        HEAD_W-1:0] step_head;
  reg                              consume;
  reg                              window_step;
  wire                             out;
  wire                             push;
  wire        [               2:0] push_index;
  reg         [        TAIL_W-1:0] push_tail;
  wire                             frame_end;

  // control pipeline, one TMR word per stage
  wire        [       OUT_STAGE:1] valid_pipe;
  wire        [       OUT_STAGE:1] step_pipe;
  wire        [       OUT_STAGE:1] out_pipe;
  wire        [       OUT_STAGE:1] last_pipe;
  wire        [       OUT_STAGE:1] pipe_fix;

  // control fields up to the operand stage
  reg         [               2:0] s1_index_reg;
  reg         [               2:0] s2_index_reg;
  reg         [               3:0] s1_channel_reg;
  reg         [               3:0] s2_channel_reg;
  reg         [               4:0] s1_mode_reg;
  reg         [               4:0] s2_mode_reg;
  reg         [      SAMPLE_W-1:0] s1_sample_reg;
  reg         [      SAMPLE_W-1:0] s2_sample_reg;
  reg         [        TAIL_W-1:0] s1_push_reg;
  reg         [        TAIL_W-1:0] s2_push_reg;
  reg                              s1_first_reg;
  reg                              s2_first_reg;
  reg                              s1_ue_reg;
  reg                              s2_ue_reg;
  reg                              s1_fetch_reg;
  reg                              s2_fetch_reg;
  reg                              s1_context_reg;
  reg                              s2_context_reg;
  wire                             fetch;
  wire                             context_read;
  reg                              event_ue_reg;
  reg                              s1_check_reg;
  reg                              s2_check_reg;
  wire        [               4:0] s1_mode_next;
  wire                             s1_ue_next;
  wire                             s2_bad;
  wire                             write_check;
  wire                             late_check;
  reg                              o_check_reg;
  reg                              flags_check_reg;
  wire                             flags_check_next;
  wire                             event_ue_reg_next;
  wire                             late_bad;
  wire                             write_bad;
  wire                             out_bad;
  wire                             flags_bad;
  wire                             ctl_fail;

  // fields carried from the operand stage
  wire        [               2:0] w_index;
  wire        [               3:0] w_channel;
  wire        [         VAL_W-1:0] w_x_even;
  wire        [         VAL_W-1:0] w_x_odd;
  wire        [               2:0] late_index;
  wire        [               3:0] late_channel;
  wire        [        TAIL_W-1:0] late_push;
  wire                             late_event_ue;
  reg         [               2:0] o_index_reg;
  reg         [               3:0] o_channel_reg;
  reg         [        TAIL_W-1:1] o_slot_reg;
  reg                              o_event_ue_reg;

  // memory ports
  wire        [       SOURCES-1:0] mem_init_busy;
  wire        [       SOURCES-1:0] report_valid;
  wire        [       SOURCES-1:0] report_ue;
  wire        [       SOURCES-1:0] drop_valid;
  wire        [       SOURCES-1:0] drop_ue;
  wire        [    16*SOURCES-1:0] report_addr;
  wire        [     6*SOURCES-1:0] report_mem;
  wire        [       SOURCES-1:0] rsp_ue;
  wire        [        LEVELS-1:0] ctx_read;
  wire        [        LEVELS-1:0] ctx_write;
  wire        [  LEVELS*CTX_W-1:0] ctx_rsp_data;
  wire                             sample_read;
  wire        [      SAMPLE_W-1:0] sample_rsp_data;
  wire        [        LEVELS-1:1] queue_read;
  wire        [       QADDR_W-1:0] queue_rd_addr;
  wire        [  QUEUES*VAL_W-1:0] queue_rsp_data;
  // verilator lint_off UNUSEDSIGNAL
  // the stage's own read flags select the responses
  wire        [        LEVELS-1:0] ctx_rsp_valid;
  wire                             sample_rsp_valid;
  wire        [        QUEUES-1:0] queue_rsp_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire        [        QUEUES-1:0] queue_write;
  wire        [        QUEUES-1:0] queue_write_next;
  reg         [        QUEUES-1:0] queue_write_reg;
  wire        [       QADDR_W-1:0] queue_wr_addr;

  // operand stage
  reg         [         CTX_W-1:0] ctx_word;
  reg         [         VAL_W-1:0] x_even;
  reg         [         VAL_W-1:0] x_odd;
  reg         [         VAL_W-1:0] a_prev;
  reg         [         VAL_W-1:0] b_prev;
  reg         [         VAL_W-1:0] d_prev;
  reg         [         VAL_W-1:0] even_in;
  reg         [         VAL_W-1:0] odd_in;
  wire        [         VAL_W-1:0] x_right;
  wire        [         VAL_W-1:0] x_even_next;
  wire        [         VAL_W-1:0] x_odd_next;
  wire                             s2_consume;
  wire                             s2_mirror;
  wire                             s2_a_edge;
  wire                             s2_b_edge;
  wire                             s2_d_edge;
  wire                             event_ue_next;

  // datapath results
  wire signed [         VAL_W-1:0] a_next;
  wire signed [         VAL_W-1:0] b_next;
  wire signed [         VAL_W-1:0] d_next;
  wire signed [              15:0] detail_coef;
  wire signed [              22:0] detail_fine;
  wire signed [         VAL_W-1:0] low;
  wire signed [              15:0] approx_coef;
  wire signed [              22:0] approx_fine;
  // verilator lint_off UNUSEDSIGNAL
  // wide values are watched by the bound checker only
  wire        [             107:0] sum_wide;
  wire        [             171:0] lift_wide;
  wire        [              41:0] detail_product;
  wire        [              41:0] low_product;
  // verilator lint_on UNUSEDSIGNAL

  // sign extension of a sample to the internal format
  function [VAL_W-1:0] sample_value;
    input [SAMPLE_W-1:0] sample;
    begin
      sample_value = {{VAL_W - SAMPLE_W - FRAC_W{sample[SAMPLE_W-1]}}, sample, {FRAC_W{1'b0}}};
    end
  endfunction

  // steps available at each level
  assign stored_now = stored_reg & ~slot_first;
  assign store = slot_has_sample & ~stored_now;

  always @(*) begin : level_steps
    integer level;
    for (level = 0; level < LEVELS; level = level + 1) begin
      if (level == 0) can_consume[level] = stored_now & slot_has_sample;
      else can_consume[level] = (count_reg[level*COUNT_W+:COUNT_W] >= 3'd2);
      can_finish[level] = (pairs_reg[level*PAIR_W+:PAIR_W] == (half_w_reg >> level)) &&
          (finish_reg[level*2+:2] != 2'd2);
    end
  end

  assign has_step = can_consume | can_finish;

  // after the last input frame the lowest level with a step to do takes the slot
  always @(*) begin : lowest_level
    integer level;
    lowest_index = 3'd0;
    lowest_found = 1'b0;
    for (level = LEVELS - 1; level >= 0; level = level - 1) begin
      if (has_step[level]) begin
        lowest_index = level[2:0];
        lowest_found = 1'b1;
      end
    end
  end

  assign window_index = (slot_level == 3'd0) ? 3'd0 : slot_level - 3'd1;
  assign step_index = slot_has_sample ? window_index : lowest_index;
  assign step = slot_valid & ~slot_first & (slot_has_sample ?
      ((slot_level != 3'd0) & window_step) : lowest_found);

  always @(*) begin : step_state
    integer level;
    window_step = 1'b0;
    consume     = 1'b0;
    step_pairs  = {PAIR_W{1'b0}};
    step_finish = 2'd0;
    step_head   = {HEAD_W{1'b0}};
    push_tail   = {TAIL_W{1'b0}};
    for (level = 0; level < LEVELS; level = level + 1) begin
      if (window_index == level[2:0]) window_step = has_step[level];
      if (step_index == level[2:0]) begin
        consume     = can_consume[level];
        step_pairs  = pairs_reg[level*PAIR_W+:PAIR_W];
        step_finish = finish_reg[level*2+:2];
        step_head   = head_reg[level*HEAD_W+:HEAD_W];
      end
      if (push_index == level[2:0]) push_tail = tail_reg[level*TAIL_W+:TAIL_W];
    end
  end

  assign out = ~consume | (step_pairs >= 11'd2);
  assign push = step & out & (step_index != TOP_INDEX);
  assign push_index = step_index + 3'd1;
  assign frame_end = slot_valid & (slot_channel == LAST_CHANNEL);

  // W is taken from the previous slot, which keeps the input port out of the step decision; the
  // first slot of an event has no step, and the event's later slots see its own W
  assign half_w_next = slot_valid ? slot_w[11:1] : half_w_reg;

  // level state update, once per frame on the last channel's slot
  always @(*) begin : level_next
    integer level;
    stored_next = stored_reg;
    pairs_next  = pairs_reg;
    finish_next = finish_reg;
    count_next  = count_reg;
    head_next   = head_reg;
    tail_next   = tail_reg;
    landed_next = landed_reg;
    if ((slot_valid && slot_first) || event_clear) begin
      stored_next = 1'b0;
      pairs_next  = {LEVELS * PAIR_W{1'b0}};
      finish_next = {LEVELS * 2{1'b0}};
      count_next  = {LEVELS * COUNT_W{1'b0}};
      head_next   = {LEVELS * HEAD_W{1'b0}};
      tail_next   = {LEVELS * TAIL_W{1'b0}};
      landed_next = {LEVELS{1'b0}};
    end else if (frame_end) begin
      stored_next = store | (stored_reg & ~(step & consume & (step_index == 3'd0)));
      for (level = 0; level < LEVELS; level = level + 1) begin
        if (step && step_index == level[2:0]) begin
          if (consume) begin
            pairs_next[level*PAIR_W+:PAIR_W] = step_pairs + 1'b1;
          end
          if (consume && level != 0) begin
            count_next[level*COUNT_W+:COUNT_W] = count_reg[level*COUNT_W+:COUNT_W] - 3'd2;
            head_next[level*HEAD_W+:HEAD_W] = (step_head == last_head(
                level
            )) ? {HEAD_W{1'b0}} : step_head + 1'b1;
          end
          if (!consume) begin
            finish_next[level*2+:2] = step_finish + 1'b1;
          end
        end
        if (push && push_index == level[2:0]) begin
          count_next[level*COUNT_W+:COUNT_W] = count_reg[level*COUNT_W+:COUNT_W] + 3'd1;
          tail_next[level*TAIL_W+:TAIL_W] = (push_tail == last_tail(
              level
          )) ? {TAIL_W{1'b0}} : push_tail + 1'b1;
        end
        landed_next[level] = push && push_index == level[2:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      half_w_reg <= 11'd0;
      stored_reg <= 1'b0;
      pairs_reg  <= {LEVELS * PAIR_W{1'b0}};
      finish_reg <= {LEVELS * 2{1'b0}};
      count_reg  <= {LEVELS * COUNT_W{1'b0}};
      head_reg   <= {LEVELS * HEAD_W{1'b0}};
      tail_reg   <= {LEVELS * TAIL_W{1'b0}};
      landed_reg <= {LEVELS{1'b0}};
    end else begin
      half_w_reg <= half_w_next;
      stored_reg <= stored_next;
      pairs_reg  <= pairs_next;
      finish_reg <= finish_next;
      count_reg  <= count_next;
      head_reg   <= head_next;
      tail_reg   <= tail_next;
      landed_reg <= landed_next;
    end
  end

  // A flipped level state shifts the coefficients of its level for the rest of the event. One
  // parity bit per level, and one over the stored flag and W, formed from the next value check
  // it in every cycle, and a failure flags the event at its next c97_done and is counted. The
  // bits are kept per level so that each parity tree is short behind the step decision.
  localparam PARITY_GROUPS = LEVELS + 1;

  reg [PARITY_GROUPS-1:0] level_parity_now;
  reg [PARITY_GROUPS-1:0] level_parity_next;
  reg [PARITY_GROUPS-1:0] level_parity_reg;

  always @(*) begin : level_parity
    integer level;
    for (level = 0; level < LEVELS; level = level + 1) begin
      level_parity_now[level] = ^{
        pairs_reg[level*PAIR_W+:PAIR_W],
        finish_reg[level*2+:2],
        count_reg[level*COUNT_W+:COUNT_W],
        head_reg[level*HEAD_W+:HEAD_W],
        tail_reg[level*TAIL_W+:TAIL_W],
        landed_reg[level]
      };
      level_parity_next[level] = ^{
        pairs_next[level*PAIR_W+:PAIR_W],
        finish_next[level*2+:2],
        count_next[level*COUNT_W+:COUNT_W],
        head_next[level*HEAD_W+:HEAD_W],
        tail_next[level*TAIL_W+:TAIL_W],
        landed_next[level]
      };
    end
    level_parity_now[LEVELS]  = ^{stored_reg, half_w_reg};
    level_parity_next[LEVELS] = ^{stored_next, half_w_next};
  end

  wire level_failed;
  wire level_fail_fix;
  wire flags_fix;
  wire fail_fix;
  reg level_error_reg;
  wire level_fail = level_parity_now != level_parity_reg;
  wire level_error_next = ~event_clear & (level_fail | (level_error_reg & ~c97_done));

  // every level state register resets to zero, whose parity is zero
  always @(posedge clk) begin
    if (!rst_n) level_parity_reg <= {PARITY_GROUPS{1'b0}};
    else level_parity_reg <= level_parity_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      level_error_reg <= 1'b0;
    end else begin
      level_error_reg <= level_error_next;
    end
  end

  // the report of a failed level check is voted, because a flip would add or lose a count
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_level_fail (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(level_fail),
      .value(level_failed),
      .fix(level_fail_fix)
  );

  // written flags of the context words, so a word not yet written in the event reads as zero
  wire [CHANNELS*LEVELS-1:0] written_fixed;
  wire [    FLAG_GROUPS-1:0] written_ue;
  wire                       flag_check;
  wire                       flag_report;
  wire                       flag_report_ue;
  wire [                3:0] flag_report_addr;
  wire [    FLAG_GROUPS-1:0] flag_unlogged;
  wire                       counted_bad;

  crs_dwt97_flags #(
      .LEVELS     (LEVELS),
      .CHANNELS   (CHANNELS),
      .FLAG_GROUPS(FLAG_GROUPS)
  ) u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .slot_valid(slot_valid),
      .slot_first(slot_first),
      .event_clear(event_clear),
      .ctx_write(ctx_write),
      .w_channel(w_channel),
      .flag_check(flag_check),
      .written_fixed(written_fixed),
      .written_ue(written_ue),
      .flag_report(flag_report),
      .flag_report_ue(flag_report_ue),
      .flag_report_addr(flag_report_addr),
      .flag_unlogged(flag_unlogged),
      .counted_bad(counted_bad),
      .tmr_fix(flags_fix)
  );

  // control pipeline
  wire [OUT_STAGE-1:0] valid_into = {valid_pipe[OUT_STAGE-1:1], slot_valid};
  wire [OUT_STAGE-1:0] step_into = {step_pipe[OUT_STAGE-1:1], step};
  wire [OUT_STAGE-1:0] out_into = {out_pipe[OUT_STAGE-1:1], step & out};
  wire [OUT_STAGE-1:0] last_into = {last_pipe[OUT_STAGE-1:1], slot_valid & slot_last};

  // A flipped valid, step, output or last bit would add or drop a context write, a queue write, a
  // coefficient or a done, and a done can reach the next event, so every stage is voted.
  genvar stage_gen;
  generate
    for (stage_gen = 1; stage_gen <= OUT_STAGE; stage_gen = stage_gen + 1) begin : g_pipe
      crs_tmr_word #(
          .WIDTH(4),
          .RESET(4'd0)
      ) u_stage (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data({
            last_into[stage_gen-1],
            out_into[stage_gen-1],
            step_into[stage_gen-1],
            valid_into[stage_gen-1]
          } & ~{4{event_clear}}),
          .value({
            last_pipe[stage_gen], out_pipe[stage_gen], step_pipe[stage_gen], valid_pipe[stage_gen]
          }),
          .fix(pipe_fix[stage_gen])
      );
    end
  endgenerate

  // mode bits: consume, mirrored right input, and the three edge rules
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_index_reg   <= 3'd0;
      s1_channel_reg <= 4'd0;
      s1_mode_reg    <= 5'd0;
      s1_push_reg    <= {TAIL_W{1'b0}};
      s1_first_reg   <= 1'b0;
      s1_ue_reg      <= 1'b0;
      s1_fetch_reg   <= 1'b0;
      s1_context_reg <= 1'b0;
      s1_check_reg   <= 1'b0;
      s2_index_reg   <= 3'd0;
      s2_channel_reg <= 4'd0;
      s2_mode_reg    <= 5'd0;
      s2_push_reg    <= {TAIL_W{1'b0}};
      s2_first_reg   <= 1'b0;
      s2_ue_reg      <= 1'b0;
      s2_fetch_reg   <= 1'b0;
      s2_context_reg <= 1'b0;
      s2_check_reg   <= 1'b0;
    end else begin
      s1_index_reg <= step_index;
      s1_channel_reg <= slot_channel;
      s1_mode_reg <= s1_mode_next;
      s1_push_reg <= push_tail;
      s1_first_reg <= slot_first;
      s1_ue_reg <= s1_ue_next;
      s1_fetch_reg <= fetch;
      s1_context_reg <= context_read;
      s1_check_reg <= ^{
        step_index,
        slot_channel,
        s1_mode_next,
        push_tail,
        slot_first,
        s1_ue_next,
        fetch,
        context_read
      };

      s2_index_reg <= s1_index_reg;
      s2_channel_reg <= s1_channel_reg;
      s2_mode_reg <= s1_mode_reg;
      s2_push_reg <= s1_push_reg;
      s2_first_reg <= s1_first_reg;
      s2_ue_reg <= s1_ue_reg;
      s2_fetch_reg <= s1_fetch_reg;
      s2_context_reg <= s1_context_reg;
      s2_check_reg <= s1_check_reg;
    end
  end

  assign s1_mode_next = {
    consume,
    ~consume,
    consume & (step_pairs == 11'd1),
    ~consume & (step_finish == 2'd1),
    consume & (step_pairs == 11'd2)
  };
  assign s1_ue_next = slot_ue | (flag_check & (|written_ue));

  always @(posedge clk) begin
    s1_sample_reg <= slot_sample;
    s2_sample_reg <= s1_sample_reg;
  end

  // The parity of stage 1 is formed from its next value and checked only when the fields reach
  // stage 2, which keeps the compare off the step decision.
  assign s2_bad = s2_check_reg != ^{
    s2_index_reg,
    s2_channel_reg,
    s2_mode_reg,
    s2_push_reg,
    s2_first_reg,
    s2_ue_reg,
    s2_fetch_reg,
    s2_context_reg
  };

  assign s2_consume = s2_mode_reg[4];
  assign s2_mirror  = s2_mode_reg[3];
  assign s2_a_edge  = s2_mode_reg[2];
  assign s2_b_edge  = s2_mode_reg[1];
  assign s2_d_edge  = s2_mode_reg[0];

  // context arrays, one per level
  wire [LEVELS-1:0] context_fix;
  wire errq_fix;
  wire queues_fix;

  genvar level_gen;
  genvar bank_gen;
  generate
    for (level_gen = 0; level_gen < LEVELS; level_gen = level_gen + 1) begin : g_context
      localparam WORD_W = (level_gen == 0) ? CTX1_W : CTX_W;
      wire [WORD_W-1:0] rsp_word;
      // verilator lint_off UNUSEDSIGNAL
      // corrections need no action here, the error port reports them, and the sweep is not reported
      wire              rsp_ce;
      wire              scrub_wrap;
      // verilator lint_on UNUSEDSIGNAL
      wire [       3:0] err_word;
      wire [WORD_W-1:0] wr_word;

      assign ctx_read[level_gen] = step & (step_index == level_gen) &
          written_fixed[level_gen*CHANNELS+slot_channel];
      assign ctx_write[level_gen] = step_pipe[WRITE_STAGE] & (w_index == level_gen);

      crs_ram_secded #(
          .DATA_W (WORD_W),
          .DEPTH  (CHANNELS),
          .ADDR_W (4),
          .BACKEND(0),
          .MEM_ID (`CRS_MEM_DWT97 + level_gen)
      ) u_ram (
          .clk(clk),
          .rst_n(rst_n),
          .init_start(1'b0),
          .init_busy(mem_init_busy[level_gen]),
          .rd_valid(ctx_read[level_gen]),
          .rd_addr(slot_channel),
          .wr_valid(ctx_write[level_gen]),
          .wr_addr(w_channel),
          .wr_data(wr_word),
          .rsp_valid(ctx_rsp_valid[level_gen]),
          .rsp_data(rsp_word),
          .rsp_ce(rsp_ce),
          .rsp_ue(rsp_ue[level_gen]),
          .scrub_en(scrub_en),
          .scrub_tick(scrub_tick),
          .scrub_wrap(scrub_wrap),
          .err_valid(report_valid[level_gen]),
          .err_ue(report_ue[level_gen]),
          .err_addr(err_word),
          .err_drop(drop_valid[level_gen]),
          .err_drop_ue(drop_ue[level_gen]),
          .tmr_fix(context_fix[level_gen])
      );

      assign ctx_rsp_data[level_gen*CTX_W+:CTX_W] = {{CTX_W - WORD_W{1'b0}}, rsp_word};
      assign report_addr[level_gen*16+:16] = {12'd0, err_word};
      assign report_mem[level_gen*6+:6] = `CRS_MEM_DWT97 + level_gen;

      // new context word, level-1 inputs go back as samples
      if (level_gen == 0) begin : g_samples
        assign wr_word = {
          d_next, b_next, a_next, w_x_odd[FRAC_W+:SAMPLE_W], w_x_even[FRAC_W+:SAMPLE_W]
        };
      end else begin : g_values
        assign wr_word = {d_next, b_next, a_next, w_x_odd, w_x_even};
      end
    end
  endgenerate

  // level-1 samples and level queues
  assign fetch = step & consume;
  assign context_read = |ctx_read;
  assign sample_read = fetch & (step_index == 3'd0);
  assign queue_rd_addr = {step_head, slot_channel};
  assign queue_wr_addr = {o_slot_reg, o_channel_reg};

  generate
    for (level_gen = 1; level_gen < LEVELS; level_gen = level_gen + 1) begin : g_queue
      for (bank_gen = 0; bank_gen < 2; bank_gen = bank_gen + 1) begin : g_bank
        assign queue_write_next[2*(level_gen-1)+bank_gen] = out_pipe[OUT_STAGE-1] &
            (late_index == level_gen - 1) & (late_push[0] == bank_gen);
      end
      assign queue_read[level_gen] = fetch & (step_index == level_gen);
    end
  endgenerate

  crs_dwt97_queues #(
      .LEVELS  (LEVELS),
      .CHANNELS(CHANNELS),
      .VAL_W   (VAL_W),
      .SAMPLE_W(SAMPLE_W),
      .QADDR_W (QADDR_W),
      .QUEUES  (QUEUES),
      .SOURCES (SOURCES - LEVELS)
  ) u_queues (
      .clk(clk),
      .rst_n(rst_n),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .sample_read(sample_read),
      .sample_write(slot_valid & store),
      .sample_channel(slot_channel),
      .sample_wr_data(slot_sample),
      .sample_rsp_valid(sample_rsp_valid),
      .sample_rsp_data(sample_rsp_data),
      .queue_read(queue_read),
      .queue_rd_addr(queue_rd_addr),
      .queue_write(queue_write),
      .queue_wr_addr(queue_wr_addr),
      .low(low),
      .queue_rsp_valid(queue_rsp_valid),
      .queue_rsp_data(queue_rsp_data),
      .init_busy(mem_init_busy[SOURCES-1:LEVELS]),
      .rsp_ue(rsp_ue[SOURCES-1:LEVELS]),
      .report_valid(report_valid[SOURCES-1:LEVELS]),
      .report_ue(report_ue[SOURCES-1:LEVELS]),
      .report_addr(report_addr[16*SOURCES-1:16*LEVELS]),
      .report_mem(report_mem[6*SOURCES-1:6*LEVELS]),
      .drop_valid(drop_valid[SOURCES-1:LEVELS]),
      .drop_ue(drop_ue[SOURCES-1:LEVELS]),
      .tmr_fix(queues_fix)
  );

  // Operand stage, the stepping level's context word and its two inputs. The stage's read flags
  // select the responses, not the arrays' voted response bits, because a vote in front of the
  // first lifting sum misses the clock.
  always @(*) begin : operands
    integer level;
    ctx_word = {CTX_W{1'b0}};
    even_in  = {VAL_W{1'b0}};
    odd_in   = {VAL_W{1'b0}};
    for (level = 0; level < LEVELS; level = level + 1) begin
      if (s2_index_reg == level[2:0] && s2_context_reg) ctx_word = ctx_rsp_data[level*CTX_W+:CTX_W];
      if (level > 0 && s2_index_reg == level[2:0] && s2_fetch_reg) begin
        even_in = queue_rsp_data[2*(level-1)*VAL_W+:VAL_W];
        odd_in  = queue_rsp_data[(2*(level-1)+1)*VAL_W+:VAL_W];
      end
    end
    if (s2_index_reg == 3'd0) begin
      x_even  = sample_value(ctx_word[0+:SAMPLE_W]);
      x_odd   = sample_value(ctx_word[SAMPLE_W+:SAMPLE_W]);
      a_prev  = ctx_word[2*SAMPLE_W+:VAL_W];
      b_prev  = ctx_word[2*SAMPLE_W+VAL_W+:VAL_W];
      d_prev  = ctx_word[2*SAMPLE_W+2*VAL_W+:VAL_W];
      even_in = s2_fetch_reg ? sample_value(sample_rsp_data) : {VAL_W{1'b0}};
      odd_in  = sample_value(s2_sample_reg);
    end else begin
      x_even = ctx_word[0+:VAL_W];
      x_odd  = ctx_word[VAL_W+:VAL_W];
      a_prev = ctx_word[2*VAL_W+:VAL_W];
      b_prev = ctx_word[3*VAL_W+:VAL_W];
      d_prev = ctx_word[4*VAL_W+:VAL_W];
    end
  end

  // after the last pair the missing right input mirrors x_even
  assign x_right = s2_mirror ? x_even : even_in;
  assign x_even_next = s2_consume ? even_in : x_even;
  assign x_odd_next = s2_consume ? odd_in : x_odd;

  crs_dwt97_path u_path (
      .clk(clk),
      .x_even(x_even),
      .x_odd(x_odd),
      .x_right(x_right),
      .a_prev(a_prev),
      .b_prev(b_prev),
      .d_prev(d_prev),
      .a_edge(s2_a_edge),
      .b_edge(s2_b_edge),
      .d_edge(s2_d_edge),
      .a_next(a_next),
      .b_next(b_next),
      .d_next(d_next),
      .detail_coef(detail_coef),
      .detail_fine(detail_fine),
      .low(low),
      .approx_coef(approx_coef),
      .approx_fine(approx_fine),
      .sum_wide(sum_wide),
      .lift_wide(lift_wide),
      .detail_product(detail_product),
      .low_product(low_product)
  );

  // event flags in stage order, so an old slot still in flight keeps its own event's flags
  assign event_ue_next = (~s2_first_reg & event_ue_reg) | s2_ue_reg | (|rsp_ue);

  assign event_ue_reg_next = event_clear ? 1'b0 :
      valid_pipe[OPERAND_STAGE] ? event_ue_next : event_ue_reg;

  always @(posedge clk) begin
    if (!rst_n) event_ue_reg <= 1'b0;
    else event_ue_reg <= event_ue_reg_next;
  end

  // fields for the context write
  crs_dwt97_delay #(
      .WIDTH (1 + 3 + 4 + 2 * VAL_W),
      .STAGES(WRITE_STAGE - OPERAND_STAGE)
  ) u_to_write (
      .clk(clk),
      .value({^{s2_index_reg, s2_channel_reg}, s2_index_reg, s2_channel_reg, x_odd_next, x_even_next}),
      .delayed({write_check, w_index, w_channel, w_x_odd, w_x_even})
  );

  assign write_bad = step_pipe[WRITE_STAGE] & (write_check != ^{w_index, w_channel});

  // fields for the output and the queue write
  crs_dwt97_delay #(
      .WIDTH (1 + 3 + 4 + TAIL_W + 1),
      .STAGES(OUT_STAGE - OPERAND_STAGE - 1)
  ) u_to_out (
      .clk(clk),
      .value({
        event_ue_next ^ (^{s2_index_reg, s2_channel_reg, s2_push_reg}),
        s2_index_reg,
        s2_channel_reg,
        s2_push_reg,
        event_ue_next
      }),
      .delayed({late_check, late_index, late_channel, late_push, late_event_ue})
  );

  assign late_bad = valid_pipe[OUT_STAGE-1] &
      (late_check != ^{late_index, late_channel, late_push, late_event_ue});

  // The queue bank is decoded a cycle before its write, because the write enable also reaches the
  // scrub's cancel compare and from there the error queue's tally in the same cycle.
  always @(posedge clk) begin
    if (!rst_n) queue_write_reg <= {QUEUES{1'b0}};
    else queue_write_reg <= queue_write_next & ~{QUEUES{event_clear}};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      o_index_reg    <= 3'd0;
      o_channel_reg  <= 4'd0;
      o_slot_reg     <= {(TAIL_W - 1) {1'b0}};
      o_event_ue_reg <= 1'b0;
      o_check_reg    <= 1'b0;
    end else begin
      o_index_reg    <= late_index;
      o_channel_reg  <= late_channel;
      o_slot_reg     <= late_push[TAIL_W-1:1];
      o_event_ue_reg <= late_event_ue;
      o_check_reg    <= ^{late_index, late_channel, late_push[TAIL_W-1:1], late_event_ue};
    end
  end

  assign out_bad = valid_pipe[OUT_STAGE] &
      (o_check_reg != ^{o_index_reg, o_channel_reg, o_slot_reg, o_event_ue_reg});

  // One parity bit over the event flags and the queue write enables, formed from their next
  // values. Every failure of a control check is reported as uncorrectable and aborts the events
  // in flight.
  assign flags_check_next = ^{
    event_ue_reg_next, level_error_next, queue_write_next & ~{QUEUES{event_clear}}
  };
  assign flags_bad = flags_check_reg != ^{event_ue_reg, level_error_reg, queue_write_reg};

  always @(posedge clk) begin
    if (!rst_n) flags_check_reg <= 1'b0;
    else flags_check_reg <= flags_check_next;
  end

  // The failure is voted, and the abort and the report both take the voted flag, so that an
  // abort never comes without its count.
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_fail (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(s2_bad | write_bad | late_bad | out_bad | flags_bad | counted_bad),
      .value(ctl_fail),
      .fix(fail_fix)
  );

  assign ctl_abort = ctl_fail;

  assign queue_write = queue_write_reg;

  // outputs
  assign c97_valid = out_pipe[OUT_STAGE];
  assign c97_channel = o_channel_reg;
  assign c97_band = o_index_reg;
  assign c97_data = detail_coef;
  assign c97_fine = detail_fine;
  assign a5_valid = out_pipe[OUT_STAGE] & (o_index_reg == TOP_INDEX);
  assign a5_data = approx_coef;
  assign a5_fine = approx_fine;
  assign c97_done = valid_pipe[OUT_STAGE] & last_pipe[OUT_STAGE];
  assign c97_ue = c97_done & (o_event_ue_reg | level_error_reg);

  // the written flags are the last source, as their identifier is above the memories'
  crs_dwt97_errq #(
      .SOURCES (SOURCES + 3),
      .UNLOGGED(FLAG_GROUPS)
  ) u_errq (
      .clk(clk),
      .rst_n(rst_n),
      .report_valid({ctl_fail, level_failed, flag_report, report_valid}),
      .report_ue({1'b1, 1'b1, flag_report_ue, report_ue}),
      .report_mem({`CRS_MEM_CTL_LIFT, `CRS_MEM_DWT97_LEVELS, `CRS_MEM_STG_DWT97_FLAGS, report_mem}),
      .report_addr({16'd2, 16'd0, 12'd0, flag_report_addr, report_addr}),
      .unlogged(flag_unlogged),
      .dropped({3'b000, drop_valid}),
      .dropped_ue({3'b000, drop_ue}),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost),
      .tmr_fix(errq_fix)
  );

  assign init_busy = |mem_init_busy;

  assign tmr_fix = fail_fix | level_fail_fix | flags_fix | (|context_fix) | errq_fix | queues_fix |
      (|pipe_fix);

endmodule
