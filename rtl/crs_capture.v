`include "crs_defs.vh"

module crs_capture (
    input                      clk,
    input                      rst_n,
    input                      fe_valid,
    input  [              3:0] fe_channel,
    input  [`CRS_SAMPLE_W-1:0] fe_sample,
    input  [`CRS_SAMPLE_W-1:0] fe_sample_alt,
    input  [              3:0] fe_take_main,
    input  [              4:0] fe_take_alt,
    input                      fe_take_alt_now,
    input                      fe_frame_start,
    input  [`CRS_CHANNELS-1:0] fe_end_mask,
    input  [   `CRS_SEQ_W-1:0] fe_seq,
    input                      wd_fire,
    input                      trig_valid,
    input                      trig_slot,
    input  [2*`CRS_SLOT_W-1:0] slot_info,
    input                      pay_hwm,
    input                      sched_idle,
    input                      feat_ready,
    input                      dwt_init_busy,
    input                      rice_init_busy,
    input                      rice_idle,
    input                      desc_avail,
    input                      scrub_en,
    input                      scrub_tick,
    input                      event_clear,
    input                      guard_drop,
    input                      guard_drop_slot,
    input  [              1:0] slot_held,
    input                      slot_oldest,
    input  [              1:0] slot_reserved,
    output                     ctl_abort,
    output                     cap_ready,
    output [   `CRS_SEQ_W-1:0] cap_first_seq,
    output                     ring_init_busy,
    output                     ev_start,
    output                     ev_drop,
    output                     ev_slot,
    output [              1:0] drop_free,
    output                     cnt_drop_desc,
    output                     rd_valid,
    output [              3:0] rd_channel,
    output [`CRS_SAMPLE_W-1:0] rd_sample,
    output [             10:0] rd_frame,
    output                     rd_first,
    output                     rd_last,
    output                     rd_slot,
    output                     rd_ue,
    output                     rd_active,
    output                     rd_pause,
    output                     err_valid,
    output                     err_ue,
    output [              5:0] err_mem,
    output [             15:0] err_addr,
    output [              2:0] err_ce_count,
    output [              2:0] err_ue_count,
    output                     err_lost,
    output                     tmr_fix
);


  localparam CHANNELS = `CRS_CHANNELS;
  localparam SAMPLE_W = `CRS_SAMPLE_W;
  localparam SEQ_W = `CRS_SEQ_W;
  localparam LANES = 4;
  localparam WORD_W = LANES * SAMPLE_W;
  localparam CHECK_W = 6;
  localparam WORD_CHECK_W = LANES * CHECK_W;
  localparam MACROS = CHANNELS / 2;
  localparam RING_ADDR_W = 11;
  localparam GROUP_W = RING_ADDR_W - 1;
  // a word reaches this unit this many cycles after the ADC port
  localparam FE_LATENCY = 21;
  localparam WAIT_W = 5;

  function [WORD_W-1:0] put_lane;
    input [WORD_W-1:0] word;
    input [1:0] position;
    input [SAMPLE_W-1:0] sample;
    begin
      put_lane = word;
      case (position)
        2'd0: put_lane[0*SAMPLE_W+:SAMPLE_W] = sample;
        2'd1: put_lane[1*SAMPLE_W+:SAMPLE_W] = sample;
        2'd2: put_lane[2*SAMPLE_W+:SAMPLE_W] = sample;
        default: put_lane[3*SAMPLE_W+:SAMPLE_W] = sample;
      endcase
    end
  endfunction

  function [WORD_CHECK_W-1:0] put_check;
    input [WORD_CHECK_W-1:0] checks;
    input [1:0] position;
    input [CHECK_W-1:0] check;
    begin
      put_check = checks;
      case (position)
        2'd0: put_check[0*CHECK_W+:CHECK_W] = check;
        2'd1: put_check[1*CHECK_W+:CHECK_W] = check;
        2'd2: put_check[2*CHECK_W+:CHECK_W] = check;
        default: put_check[3*CHECK_W+:CHECK_W] = check;
      endcase
    end
  endfunction

  // ring macros
  wire [            MACROS-1:0] ring_busy;
  wire [            MACROS-1:0] ring_rd_valid;
  wire [MACROS*RING_ADDR_W-1:0] ring_rd_addr;
  wire [            MACROS-1:0] ring_wr_valid;
  wire [MACROS*RING_ADDR_W-1:0] ring_wr_addr;
  wire [     MACROS*WORD_W-1:0] ring_wr_data;
  wire [            MACROS-1:0] ring_rsp_valid;
  wire [     MACROS*WORD_W-1:0] ring_rsp_data;
  wire [            MACROS-1:0] ring_rsp_ue;
  wire [            MACROS-1:0] ring_scrub_en;
  wire [            MACROS-1:0] ring_scrub_tick;
  wire [            MACROS-1:0] ring_err_valid;
  wire [            MACROS-1:0] ring_wr_bad;
  wire [            MACROS-1:0] ring_wr_fixed;
  wire [            MACROS-1:0] ring_rsp_poison;
  // verilator lint_off UNUSEDSIGNAL
  // corrected reads reach the error port, and the scrub sweep needs no report here
  wire [            MACROS-1:0] ring_rsp_ce;
  wire [            MACROS-1:0] ring_scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // a macro reads one word a cycle and never drops a report
  wire [            MACROS-1:0] ring_drop_valid;
  wire [            MACROS-1:0] ring_drop_ue;
  // verilator lint_on UNUSEDSIGNAL
  wire [            MACROS-1:0] ring_err_ue;
  wire [MACROS*RING_ADDR_W-1:0] ring_err_addr;
  wire [            MACROS-1:0] ring_fix;

  genvar k;
  genvar n;
  generate
    for (k = 0; k < MACROS; k = k + 1) begin : g_ring
      crs_ram_secded #(
          .DATA_W (WORD_W),
          .DEPTH  (2048),
          .ADDR_W (RING_ADDR_W),
          .BACKEND(1),
          .MEM_ID (`CRS_MEM_RING0 + k)
      ) u_ring (
          .clk(clk),
          .rst_n(rst_n),
          .init_start(1'b0),
          .init_busy(ring_busy[k]),
          .rd_valid(ring_rd_valid[k]),
          .rd_addr(ring_rd_addr[k*RING_ADDR_W+:RING_ADDR_W]),
          .wr_valid(ring_wr_valid[k]),
          .wr_addr(ring_wr_addr[k*RING_ADDR_W+:RING_ADDR_W]),
          .wr_data(ring_wr_data[k*WORD_W+:WORD_W]),
          .rsp_valid(ring_rsp_valid[k]),
          .rsp_data(ring_rsp_data[k*WORD_W+:WORD_W]),
          .rsp_ce(ring_rsp_ce[k]),
          .rsp_ue(ring_rsp_ue[k]),
          .scrub_en(ring_scrub_en[k]),
          .scrub_tick(ring_scrub_tick[k]),
          .scrub_wrap(ring_scrub_wrap[k]),
          .err_valid(ring_err_valid[k]),
          .err_ue(ring_err_ue[k]),
          .err_addr(ring_err_addr[k*RING_ADDR_W+:RING_ADDR_W]),
          .err_drop(ring_drop_valid[k]),
          .err_drop_ue(ring_drop_ue[k]),
          .tmr_fix(ring_fix[k])
      );
    end
  endgenerate

  assign ring_init_busy = |ring_busy;

  // frame tracking and packing
  reg [CHANNELS*WORD_W-1:0] pack_reg;
  reg [CHANNELS*SAMPLE_W-1:0] last_reg;
  reg [CHANNELS-1:0] present_reg;
  // check bits of every sample held in the packer, the last samples and the staging words
  reg [CHANNELS*WORD_CHECK_W-1:0] pack_check_reg;
  reg [CHANNELS*CHECK_W-1:0] last_check_reg;
  reg [MACROS*WORD_CHECK_W-1:0] stage_check_reg;
  reg frame_open_reg;
  reg [SEQ_W-1:0] cur_seq_reg;
  wire cap_ready_reg;
  wire [SEQ_W-1:0] cap_first_seq_voted;
  reg [SEQ_W-1:0] cap_first_seq_reg;
  reg [CHANNELS-1:0] pend_reg;
  reg [MACROS-1:0] stage_valid_reg;
  reg [MACROS*WORD_W-1:0] stage_word_reg;
  reg [MACROS*RING_ADDR_W-1:0] stage_addr_reg;
  reg [GROUP_W-1:0] pend_group_reg;
  reg [SEQ_W-1:0] closed_seq_reg;

  // packer input, the front end's stream five cycles later
  wire pk_valid;
  wire [3:0] pk_channel;
  wire [SAMPLE_W-1:0] pk_sample;
  wire pk_frame_start;
  wire [CHANNELS-1:0] pk_end_mask;
  wire [SEQ_W-1:0] pk_seq;
  wire pk_wd;
  wire pk_start;
  wire pk_ready;
  wire decide_fix;

  wire [1:0] old_lane = cur_seq_reg[1:0];
  wire [1:0] new_lane = pk_seq[1:0];
  wire close_frame = pk_valid & pk_frame_start & frame_open_reg;
  wire wd_close = pk_wd & frame_open_reg;
  // Capture waits out the front end's latency after the sweep, so its first frame is the first
  // one whose first word reached the ADC port after the sweep.
  wire [WAIT_W-1:0] ready_wait_reg;
  wire rings_ready;
  wire ready_wait_step = !ring_init_busy && !rings_ready;
  wire [WAIT_W-1:0] ready_wait_next = ready_wait_reg + {{(WAIT_W - 1) {1'b0}}, ready_wait_step};
  wire start_capture = fe_valid & fe_frame_start & ~cap_ready_reg & rings_ready;
  wire capture_now = pk_ready | pk_start;
  wire group_close = pk_ready & (close_frame | wd_close) & (old_lane == 2'd3);
  wire wd_partial = pk_ready & wd_close & (old_lane != 2'd3);
  wire [      CHANNELS-1:0] missing = close_frame ? ~pk_end_mask : wd_close ? ~present_reg : {CHANNELS{1'b0}};

  // A word that leaves the front end before a pending apply is decided carries its sample for
  // both outcomes, and the front end decides each stage's word within five cycles, the last one in
  // the apply cycle itself. The packer takes the stream a cycle later still, so that the decided
  // sample comes from a register, while the capture start stays on the front end's own timing for
  // the trigger.
  localparam DELAY = 5;
  // The flags, the channel and the lane bits of the sequence number pick the packer's lanes, so
  // they are a narrow word of their own, and a vote's parity tree stays short.
  localparam DELAY_FLAGS_W = 1 + 1 + 1 + 1 + 1 + 4 + 2;
  localparam DELAY_GROUP_W = SEQ_W - 2;

  wire [DELAY_FLAGS_W-1:0] delay_flags[0:DELAY];
  wire [CHANNELS-1:0] delay_mask[0:DELAY];
  wire [DELAY_GROUP_W-1:0] delay_group[0:DELAY];
  wire [SAMPLE_W-1:0] delay_main[0:DELAY];
  wire [SAMPLE_W-1:0] delay_alt[0:DELAY];
  wire [3*DELAY-1:0] delay_tag_fix;

  // The channel and the end mask come from unreset data registers of the front end and mean
  // nothing without fe_valid, so they are cleared there. Left as they are, they carry X from
  // power-up into the voted words and their check.
  assign delay_flags[0] = {
    fe_valid,
    fe_frame_start,
    wd_fire,
    start_capture,
    cap_ready_reg,
    fe_channel & {4{fe_valid}},
    fe_seq[1:0]
  };
  assign delay_mask[0] = fe_end_mask & {CHANNELS{fe_valid}};
  assign delay_group[0] = fe_seq[SEQ_W-1:2];
  assign delay_main[0] = fe_sample;
  assign delay_alt[0] = fe_sample_alt;

  genvar d;
  generate
    for (d = 0; d < DELAY; d = d + 1) begin : g_decide
      reg [SAMPLE_W-1:0] main_reg;

      crs_tmr_word #(
          .WIDTH(DELAY_FLAGS_W),
          .RESET({DELAY_FLAGS_W{1'b0}})
      ) u_flags (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(delay_flags[d]),
          .value(delay_flags[d+1]),
          .fix(delay_tag_fix[3*d])
      );

      crs_tmr_word #(
          .WIDTH(CHANNELS),
          .RESET({CHANNELS{1'b0}})
      ) u_mask (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(delay_mask[d]),
          .value(delay_mask[d+1]),
          .fix(delay_tag_fix[3*d+1])
      );

      crs_tmr_word #(
          .WIDTH(DELAY_GROUP_W),
          .RESET({DELAY_GROUP_W{1'b0}})
      ) u_group (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(delay_group[d]),
          .value(delay_group[d+1]),
          .fix(delay_tag_fix[3*d+2])
      );

      wire take_alt = (d == DELAY - 1) ? (fe_take_alt[d] | fe_take_alt_now) : fe_take_alt[d];

      always @(posedge clk) begin
        main_reg <= take_alt ? delay_alt[d] : delay_main[d];
      end

      assign delay_main[d+1] = main_reg;

      // the last stage is decided, so it holds one sample
      if (d < DELAY - 1) begin : g_alt
        reg [SAMPLE_W-1:0] alt_reg;

        always @(posedge clk) begin
          alt_reg <= fe_take_main[d] ? delay_main[d] : delay_alt[d];
        end

        assign delay_alt[d+1] = alt_reg;
      end else begin : g_decided
        assign delay_alt[d+1] = main_reg;
      end
    end
  endgenerate

  assign decide_fix = |delay_tag_fix;
  // The packer takes the last stage from a copy loaded every cycle beside it, because the vote
  // leaves no time for the lanes. A difference from the voted stage fails the writer's check.
  reg [DELAY_FLAGS_W-1:0] pk_flags_reg;
  reg [CHANNELS-1:0] pk_mask_reg;
  reg [DELAY_GROUP_W-1:0] pk_group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pk_flags_reg <= {DELAY_FLAGS_W{1'b0}};
      pk_mask_reg  <= {CHANNELS{1'b0}};
      pk_group_reg <= {DELAY_GROUP_W{1'b0}};
    end else begin
      pk_flags_reg <= delay_flags[DELAY-1];
      pk_mask_reg  <= delay_mask[DELAY-1];
      pk_group_reg <= delay_group[DELAY-1];
    end
  end

  // a watchdog close still on its way to the packer, which a push of the trigger may overtake
  localparam DELAY_WD_BIT = 8;
  wire [DELAY:0] wd_ahead;

  generate
    for (d = 0; d <= DELAY; d = d + 1) begin : g_wd_ahead
      assign wd_ahead[d] = delay_flags[d][DELAY_WD_BIT];
    end
  endgenerate

  wire pk_copy_bad = {pk_flags_reg, pk_mask_reg, pk_group_reg} !=
      {delay_flags[DELAY], delay_mask[DELAY], delay_group[DELAY]};

  assign {pk_valid, pk_frame_start, pk_wd, pk_start, pk_ready, pk_channel, pk_seq[1:0]} =
      pk_flags_reg;
  assign pk_end_mask = pk_mask_reg;
  assign pk_seq[SEQ_W-1:2] = pk_group_reg;
  assign pk_sample = delay_main[DELAY];

  wire [CHANNELS*WORD_W-1:0] pack_next;
  wire [CHANNELS*WORD_W-1:0] filled_all;
  wire [CHANNELS*SAMPLE_W-1:0] last_next;
  wire [CHANNELS*WORD_CHECK_W-1:0] pack_check_next;
  wire [CHANNELS*WORD_CHECK_W-1:0] filled_check_all;
  wire [CHANNELS*CHECK_W-1:0] last_check_next;
  // verilator lint_off UNUSEDSIGNAL
  // the encoders' data bits are the input again
  wire [SAMPLE_W+CHECK_W-1:0] sample_code;
  // verilator lint_on UNUSEDSIGNAL
  wire [CHECK_W-1:0] sample_check = sample_code[SAMPLE_W+:CHECK_W];

  crs_secded_enc #(
      .DATA_W(SAMPLE_W)
  ) u_sample_enc (
      .data(pk_sample),
      .code(sample_code)
  );

  localparam WRITER_W = 2 * CHANNELS + 1 + 2 * SEQ_W + GROUP_W + MACROS + MACROS * RING_ADDR_W;
  wire [MACROS-1:0] stage_addr_parity_next;
  wire group_parity = ^cur_seq_reg[GROUP_W+1:2];
  wire [CHANNELS-1:0] lane3_write;
  wire [CHANNELS-1:0] close_write;
  wire [CHANNELS-1:0] pend_written;

  genvar m;
  generate
    for (m = 0; m < CHANNELS; m = m + 1) begin : g_channel
      wire [  WORD_W-1:0] held = pack_reg[m*WORD_W+:WORD_W];
      wire [SAMPLE_W-1:0] last = last_reg[m*SAMPLE_W+:SAMPLE_W];
      wire                arrive = pk_valid & (pk_channel == m);
      wire [  WORD_W-1:0] filled = missing[m] ? put_lane(held, old_lane, last) : held;
      wire [  WORD_W-1:0] placed = arrive ? put_lane(filled, new_lane, pk_sample) : filled;

      assign pack_next[m*WORD_W+:WORD_W] = placed;
      assign filled_all[m*WORD_W+:WORD_W] = filled;
      assign last_next[m*SAMPLE_W+:SAMPLE_W] = arrive ? pk_sample : last;

      // a fill copies the last sample with its check bits, unchecked
      wire [WORD_CHECK_W-1:0] held_check = pack_check_reg[m*WORD_CHECK_W+:WORD_CHECK_W];
      wire [CHECK_W-1:0] last_check = last_check_reg[m*CHECK_W+:CHECK_W];
      wire [WORD_CHECK_W-1:0] filled_check = missing[m] ? put_check(
          held_check, old_lane, last_check
      ) : held_check;

      assign pack_check_next[m*WORD_CHECK_W+:WORD_CHECK_W] = arrive ? put_check(
          filled_check, new_lane, sample_check
      ) : filled_check;
      assign filled_check_all[m*WORD_CHECK_W+:WORD_CHECK_W] = filled_check;
      assign last_check_next[m*CHECK_W+:CHECK_W] = arrive ? sample_check : last_check;
      assign lane3_write[m] = arrive & capture_now & (new_lane == 2'd3);
      assign close_write[m] = group_close & missing[m];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      last_reg          <= {CHANNELS * SAMPLE_W{1'b0}};
      last_check_reg    <= {CHANNELS * CHECK_W{1'b0}};
      present_reg       <= {CHANNELS{1'b0}};
      frame_open_reg    <= 1'b0;
      cur_seq_reg       <= {SEQ_W{1'b0}};
      pend_reg          <= {CHANNELS{1'b0}};
      pend_group_reg    <= {GROUP_W{1'b0}};
      closed_seq_reg    <= {SEQ_W{1'b0}};
    end else begin
      last_reg <= last_next;
      last_check_reg <= last_check_next;

      if (pk_valid) begin
        cur_seq_reg <= pk_seq;
        frame_open_reg <= 1'b1;
        present_reg <= (pk_frame_start ? {CHANNELS{1'b0}} : present_reg) | ({{(CHANNELS - 1) {1'b0}}, 1'b1} << pk_channel);
      end else if (wd_close) begin
        frame_open_reg <= 1'b0;
      end

      if (pk_start) begin
        closed_seq_reg    <= pk_seq;
      end

      // A watchdog close writes the open group as it is. Later samples change only lanes above
      // the closed frame, so these writes may wait, and the group's own completion replaces them.
      if (group_close) pend_reg <= {CHANNELS{1'b0}};
      else if (wd_partial) pend_reg <= {CHANNELS{1'b1}};
      else pend_reg <= pend_reg & ~pend_written;
      if (group_close || wd_partial) begin
        pend_group_reg <= cur_seq_reg[GROUP_W+1:2];
        closed_seq_reg <= cur_seq_reg + 1'b1;
      end
    end
  end

  // Capture start lives from reset to reset, so it is voted. The trigger takes the first frame
  // from a copy loaded every cycle, because its window start has no time for a vote. The copy is
  // compared with the voted word in every cycle, and a difference fails the writer's check.
  wire [3:0] ready_fix;

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_cap_ready (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(start_capture),
      .wr_data(1'b1),
      .value(cap_ready_reg),
      .fix(ready_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(WAIT_W),
      .RESET({WAIT_W{1'b0}})
  ) u_ready_wait (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(ready_wait_step),
      .wr_data(ready_wait_reg + 1'b1),
      .value(ready_wait_reg),
      .fix(ready_fix[1])
  );

  // The end of the wait is voted on its own, formed from the count's next value, so that the
  // count's vote and compare stay off the capture start.
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_rings_ready (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(ready_wait_next == FE_LATENCY[WAIT_W-1:0]),
      .value(rings_ready),
      .fix(ready_fix[3])
  );

  crs_tmr_word #(
      .WIDTH(SEQ_W),
      .RESET({SEQ_W{1'b0}})
  ) u_cap_first_seq (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(start_capture),
      .wr_data(fe_seq),
      .value(cap_first_seq_voted),
      .fix(ready_fix[2])
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_first_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      cap_first_seq_reg <= start_capture ? fe_seq : cap_first_seq_voted;
    end
  end

  // lanes of frames before the first captured frame are written too, and the all-zero word is
  // a codeword, so they start with good check bits
  always @(posedge clk) begin
    if (!rst_n) begin
      pack_reg       <= {CHANNELS * WORD_W{1'b0}};
      pack_check_reg <= {CHANNELS * WORD_CHECK_W{1'b0}};
    end else begin
      pack_reg       <= pack_next;
      pack_check_reg <= pack_check_next;
    end
  end

  assign cap_ready = cap_ready_reg;
  assign cap_first_seq = cap_first_seq_reg;

  // readout, reading frames behind the write position
  wire read_check_ce;
  wire read_check_ue;
  wire [5:0] read_check_addr;
  wire guard_ue;
  wire [1:0] guard_addr;
  wire poison_fail;
  wire flag_all;
  wire suspect_fix;
  wire readout_fix;
  wire readout_ctl_fail;
  wire errq_fix;

  crs_capture_readout #(
      .MACROS(MACROS),
      .ADDR_W(RING_ADDR_W)
  ) u_readout (
      .clk(clk),
      .rst_n(rst_n),
      .trig_valid(trig_valid),
      .trig_slot(trig_slot),
      .slot_info(slot_info),
      .pay_hwm(pay_hwm),
      .sched_idle(sched_idle),
      .feat_ready(feat_ready),
      .dwt_init_busy(dwt_init_busy),
      .rice_init_busy(rice_init_busy),
      .rice_idle(rice_idle),
      .desc_avail(desc_avail),
      .start_capture(pk_start),
      .fe_seq(pk_seq),
      .cur_seq(cur_seq_reg),
      .closed_seq(closed_seq_reg),
      .write_idle((pend_reg == {CHANNELS{1'b0}}) & (stage_valid_reg == {MACROS{1'b0}})),
      .wd_close(wd_close),
      .wd_ahead(|wd_ahead),
      .event_clear(event_clear),
      .guard_drop(guard_drop),
      .guard_drop_slot(guard_drop_slot),
      .flag_all(flag_all),
      .slot_held(slot_held),
      .slot_oldest(slot_oldest),
      .slot_reserved(slot_reserved),
      .ring_wr_valid(ring_wr_valid),
      .ring_rd_valid(ring_rd_valid),
      .ring_rd_addr(ring_rd_addr),
      .ring_rsp_valid(ring_rsp_valid),
      .ring_rsp_data(ring_rsp_data),
      .ring_rsp_ue(ring_rsp_ue),
      .ring_rsp_poison(ring_rsp_poison),
      .ev_start(ev_start),
      .ev_drop(ev_drop),
      .ev_slot(ev_slot),
      .drop_free(drop_free),
      .cnt_drop_desc(cnt_drop_desc),
      .rd_valid(rd_valid),
      .rd_channel(rd_channel),
      .rd_sample(rd_sample),
      .rd_frame(rd_frame),
      .rd_first(rd_first),
      .rd_last(rd_last),
      .rd_slot(rd_slot),
      .rd_ue(rd_ue),
      .rd_active(rd_active),
      .rd_pause(rd_pause),
      .read_check_ce(read_check_ce),
      .read_check_ue(read_check_ue),
      .read_check_addr(read_check_addr),
      .guard_ue(guard_ue),
      .guard_addr(guard_addr),
      .ctl_fail(readout_ctl_fail),
      .ctl_abort(ctl_abort),
      .tmr_fix(readout_fix)
  );

  generate
    for (k = 0; k < MACROS; k = k + 1) begin : g_port
      // A completed group may need both words of the macro at once. One is written now and the
      // other staged for the next cycle, because the next frame starts overwriting the lanes.
      wire       close_pick = close_write[2*k+1] & (~close_write[2*k] | (pk_valid & (pk_channel == 2 * k + 1)));
      wire use_stage = stage_valid_reg[k];
      wire use_lane3 = ~use_stage & (lane3_write[2*k] | lane3_write[2*k+1]);
      wire use_close = ~use_stage & ~use_lane3 & (close_write[2*k] | close_write[2*k+1]);
      wire use_pend = ~use_stage & ~use_lane3 & ~use_close & (pend_reg[2*k] | pend_reg[2*k+1]);
      wire pick = use_lane3 ? lane3_write[2*k+1] : use_close ? close_pick : ~pend_reg[2*k];
      wire [WORD_W-1:0] picked_next = pack_next[(2*k+pick)*WORD_W+:WORD_W];
      wire [WORD_W-1:0] picked_filled = filled_all[(2*k+pick)*WORD_W+:WORD_W];
      wire [WORD_W-1:0] picked_held = pack_reg[(2*k+pick)*WORD_W+:WORD_W];
      wire [WORD_CHECK_W-1:0] picked_next_check = pack_check_next[(2*k+pick)*WORD_CHECK_W+:WORD_CHECK_W];
      wire [WORD_CHECK_W-1:0] picked_filled_check = filled_check_all[(2*k+pick)*WORD_CHECK_W+:WORD_CHECK_W];
      wire [WORD_CHECK_W-1:0] picked_held_check = pack_check_reg[(2*k+pick)*WORD_CHECK_W+:WORD_CHECK_W];
      wire [WORD_CHECK_W-1:0] write_check = use_stage ? stage_check_reg[k*WORD_CHECK_W+:WORD_CHECK_W] : use_lane3 ? picked_next_check : use_close ? picked_filled_check : picked_held_check;
      wire [GROUP_W-1:0] picked_group = use_lane3 ? pk_seq[GROUP_W+1:2] : use_close ? cur_seq_reg[GROUP_W+1:2] : pend_group_reg;
      wire write_any = use_stage | use_lane3 | use_close | use_pend;

      assign pend_written[2*k] = use_pend & ~pick;
      assign pend_written[2*k+1] = use_pend & pick;

      // writes win the port, the reader takes the idle cycles
      assign ring_wr_valid[k] = write_any;
      assign ring_wr_addr[k*RING_ADDR_W+:RING_ADDR_W] = use_stage ? stage_addr_reg[k*RING_ADDR_W+:RING_ADDR_W] : {pick, picked_group};
      wire [WORD_W-1:0] write_word = use_stage ? stage_word_reg[k*WORD_W+:WORD_W] : use_lane3 ? picked_next : use_close ? picked_filled : picked_held;

      // every lane is corrected on its way to the ring's own encoder, and an uncorrectable lane
      // poisons the word, which is written as it is
      wire [LANES-1:0] write_lane_ce;
      wire [LANES-1:0] write_lane_ue;
      for (n = 0; n < LANES; n = n + 1) begin : g_write_lane
        // verilator lint_off UNUSEDSIGNAL
        wire [CHECK_W-1:0] syndrome;
        // verilator lint_on UNUSEDSIGNAL

        crs_secded_dec #(
            .DATA_W(SAMPLE_W)
        ) u_dec (
            .code({write_check[n*CHECK_W+:CHECK_W], write_word[n*SAMPLE_W+:SAMPLE_W]}),
            .data(ring_wr_data[k*WORD_W+n*SAMPLE_W+:SAMPLE_W]),
            .ce(write_lane_ce[n]),
            .ue(write_lane_ue[n]),
            .syndrome(syndrome)
        );
      end

      assign ring_wr_bad[k] = |write_lane_ue;
      assign ring_wr_fixed[k] = |write_lane_ce & ~|write_lane_ue;

      always @(posedge clk) begin
        if (!rst_n) begin
          stage_valid_reg[k] <= 1'b0;
        end else begin
          stage_valid_reg[k] <= close_write[2*k] & close_write[2*k+1];
        end
      end

      always @(posedge clk) begin
        if (close_write[2*k] & close_write[2*k+1]) begin
          stage_word_reg[k*WORD_W+:WORD_W] <= filled_all[(2*k+!close_pick)*WORD_W+:WORD_W];
          stage_check_reg[k*WORD_CHECK_W+:WORD_CHECK_W] <= filled_check_all[(2*k+!close_pick)*WORD_CHECK_W+:WORD_CHECK_W];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          stage_addr_reg[k*RING_ADDR_W+:RING_ADDR_W] <= {RING_ADDR_W{1'b0}};
        end else if (close_write[2*k] & close_write[2*k+1]) begin
          stage_addr_reg[k*RING_ADDR_W+:RING_ADDR_W] <= {!close_pick, cur_seq_reg[GROUP_W+1:2]};
        end
      end

      assign stage_addr_parity_next[k] = (close_write[2*k] & close_write[2*k+1]) ?
          !close_pick ^ group_parity : ^stage_addr_reg[k*RING_ADDR_W+:RING_ADDR_W];

    end
  endgenerate

  // The writer's frame and group positions carry one parity bit, formed from the value they take
  // next. A flip can misplace ring writes until the positions are loaded again, and the words it
  // could reach are all written again within 4,096 frames, so a failure flags every sample that
  // the readout sends until 4,104 frames later.
  wire [WRITER_W-1:0] writer_now = {
    present_reg,
    frame_open_reg,
    cur_seq_reg,
    pend_reg,
    pend_group_reg,
    closed_seq_reg,
    stage_valid_reg,
    stage_addr_reg
  };
  wire [SEQ_W-1:0] cur_seq_step = cur_seq_reg + 1'b1;
  wire pk_seq_parity = ^pk_seq;
  wire present_parity = ^present_reg;
  wire present_parity_next = !pk_valid ? present_parity : pk_frame_start ? 1'b1 :
      present_parity ^ !present_reg[pk_channel];
  wire frame_open_next = pk_valid | (frame_open_reg & !wd_close);
  wire cur_seq_parity_next = pk_valid ? pk_seq_parity : ^cur_seq_reg;
  wire pend_parity_next = (group_close | wd_partial) ? 1'b0 : (^pend_reg) ^ (^pend_written);
  wire pend_group_parity_next = (group_close | wd_partial) ? group_parity : ^pend_group_reg;
  wire closed_parity_next = pk_start ? pk_seq_parity :
      (group_close | wd_partial) ? ^cur_seq_step : ^closed_seq_reg;
  wire stage_valid_parity_next = ^(close_write & {close_write[CHANNELS-2:0], 1'b0} &
      {(CHANNELS / 2) {2'b10}});
  wire writer_parity_next = present_parity_next ^ frame_open_next ^ cur_seq_parity_next ^
      pend_parity_next ^ pend_group_parity_next ^ closed_parity_next ^ stage_valid_parity_next ^
      (^stage_addr_parity_next);
  wire writer_parity_now = ^writer_now;
  reg writer_parity_reg;
  reg writer_parity_inv_reg;
  wire writer_fail;
  wire writer_fail_fix;
  wire first_copy_bad = cap_first_seq_reg != cap_first_seq_voted;

  // The check bit is kept twice, the second one inverted, and fails only where both disagree
  // with the positions. Both reset to zero so that synthesis keeps them apart.
  always @(posedge clk) begin
    if (!rst_n) begin
      writer_parity_reg     <= 1'b0;
      writer_parity_inv_reg <= 1'b0;
    end else begin
      writer_parity_reg     <= writer_parity_next;
      writer_parity_inv_reg <= ~writer_parity_next;
    end
  end

  wire writer_bad = (writer_parity_now != writer_parity_reg) &
      (writer_parity_now == writer_parity_inv_reg);

  // the check's result flags every window for 4,104 frames, so a flip of it is voted away
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_writer_fail (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(writer_bad | first_copy_bad | pk_copy_bad),
      .value(writer_fail),
      .fix(writer_fail_fix)
  );

  // the check pairs agree in the first cycle after reset, which is left uncounted
  wire check_armed;
  wire check_armed_fix;
  wire poison_pair_fix;
  wire writer_pair_fix = check_armed & (writer_parity_reg == writer_parity_inv_reg);

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_check_armed (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(1'b1),
      .value(check_armed),
      .fix(check_armed_fix)
  );

  crs_capture_poison #(
      .MACROS(MACROS),
      .ADDR_W(RING_ADDR_W)
  ) u_poison (
      .clk(clk),
      .rst_n(rst_n),
      .cur_seq(cur_seq_reg),
      .wr_valid(ring_wr_valid),
      .wr_addr(ring_wr_addr),
      .wr_bad(ring_wr_bad),
      .rd_valid(ring_rd_valid),
      .rd_addr(ring_rd_addr),
      .rsp_poison(ring_rsp_poison),
      .frame_start(pk_valid & pk_frame_start),
      .writer_fail(writer_fail),
      .armed(check_armed),
      .table_fail(poison_fail),
      .flag_all(flag_all),
      .fix(suspect_fix),
      .pair_fix(poison_pair_fix)
  );

  // Ring write checks are registered before they are counted, each found flag in a one-bit word,
  // whose check bit is only its inverse, so no parity tree follows the late decoders.
  wire [MACROS-1:0] write_ce;
  wire [MACROS-1:0] write_ue;
  wire [2*MACROS-1:0] write_check_fix;
  reg [MACROS*RING_ADDR_W-1:0] write_addr_reg;

  generate
    for (k = 0; k < MACROS; k = k + 1) begin : g_write_check
      crs_tmr_word #(
          .WIDTH(1),
          .RESET(1'b0)
      ) u_ce (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(ring_wr_valid[k] & ring_wr_fixed[k]),
          .value(write_ce[k]),
          .fix(write_check_fix[2*k])
      );

      crs_tmr_word #(
          .WIDTH(1),
          .RESET(1'b0)
      ) u_ue (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(ring_wr_valid[k] & ring_wr_bad[k]),
          .value(write_ue[k]),
          .fix(write_check_fix[2*k+1])
      );
    end
  endgenerate

  always @(posedge clk) begin
    write_addr_reg <= ring_wr_addr;
  end

  // error reports and counts of the ring macros and the staging checks
  crs_capture_errq #(
      .MACROS(MACROS),
      .ADDR_W(RING_ADDR_W)
  ) u_errq (
      .clk(clk),
      .rst_n(rst_n),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .ring_err_valid(ring_err_valid),
      .ring_err_ue(ring_err_ue),
      .ring_err_addr(ring_err_addr),
      .write_ce(write_ce),
      .write_ue(write_ue),
      .write_addr(write_addr_reg),
      .read_ce(read_check_ce),
      .read_ue(read_check_ue),
      .read_addr(read_check_addr),
      .guard_ue(guard_ue),
      .guard_addr(guard_addr),
      .ctl_found({poison_fail, readout_ctl_fail, writer_fail}),
      .ring_scrub_en(ring_scrub_en),
      .ring_scrub_tick(ring_scrub_tick),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost),
      .tmr_fix(errq_fix)
  );

  assign tmr_fix = readout_fix | |ready_fix | suspect_fix | errq_fix | |ring_fix | |write_check_fix |
      writer_fail_fix | decide_fix | check_armed_fix | writer_pair_fix | poison_pair_fix;

endmodule
