`include "crs_defs.vh"

module crs_capture_readout #(
    parameter MACROS = 8,
    parameter ADDR_W = 11
) (
    input clk,
    input rst_n,

    // triggers and the slots' windows
    input trig_valid,
    input trig_slot,
    // verilator lint_off UNUSEDSIGNAL
    // only the window fields are used here
    input [2*`CRS_SLOT_W-1:0] slot_info,
    // verilator lint_on UNUSEDSIGNAL

    // downstream state
    input pay_hwm,
    input sched_idle,
    input feat_ready,
    input dwt_init_busy,
    input rice_init_busy,
    input rice_idle,
    input desc_avail,

    // frames closed and written by the packer
    input                  start_capture,
    input [`CRS_SEQ_W-1:0] fe_seq,
    input [`CRS_SEQ_W-1:0] cur_seq,
    input [`CRS_SEQ_W-1:0] closed_seq,
    input                  write_idle,
    input                  wd_close,
    input                  wd_ahead,

    // event clear, progress guard drop, and the writer's or poison table's failed check
    input event_clear,
    input guard_drop,
    input guard_drop_slot,
    input flag_all,

    // held slots in trigger order and the record writer's reservations, for the queue's rebuild
    input [1:0] slot_held,
    input       slot_oldest,
    input [1:0] slot_reserved,

    // ring read ports, each free while its macro is not written
    input  [                MACROS-1:0] ring_wr_valid,
    output [                MACROS-1:0] ring_rd_valid,
    output [         MACROS*ADDR_W-1:0] ring_rd_addr,
    input  [                MACROS-1:0] ring_rsp_valid,
    input  [MACROS*4*`CRS_SAMPLE_W-1:0] ring_rsp_data,
    input  [                MACROS-1:0] ring_rsp_ue,
    input  [                MACROS-1:0] ring_rsp_poison,

    // event start
    output       ev_start,
    output       ev_drop,
    output       ev_slot,
    output [1:0] drop_free,
    output       cnt_drop_desc,

    // readout stream
    output                     rd_valid,
    output [              3:0] rd_channel,
    output [`CRS_SAMPLE_W-1:0] rd_sample,
    output [             10:0] rd_frame,
    output                     rd_first,
    output                     rd_last,
    output                     rd_slot,
    output                     rd_ue,
    output                     rd_active,

    // payload pause of the readout and the drain
    output rd_pause,

    // check of the sample that left
    output       read_check_ce,
    output       read_check_ue,
    output [5:0] read_check_addr,

    // readout ended by its guard, and TMR corrections
    output guard_ue,
    output [1:0] guard_addr,
    output ctl_fail,
    output ctl_abort,
    output tmr_fix
);

  localparam CHANNELS = `CRS_CHANNELS;
  localparam SAMPLE_W = `CRS_SAMPLE_W;
  localparam SEQ_W = `CRS_SEQ_W;
  localparam SLOT_W = `CRS_SLOT_W;
  localparam LANES = 4;
  localparam WORD_W = LANES * SAMPLE_W;
  localparam CHECK_W = 6;
  localparam WORD_CHECK_W = LANES * CHECK_W;
  localparam GROUP_W = ADDR_W - 1;
  localparam FRAME_W = 11;
  localparam LENGTH_W = 12;
  localparam [SEQ_W-1:0] AGE_CURRENT_MAX = `CRS_AGE_LIMIT - 1;
  localparam [SEQ_W-1:0] AGE_RING_MAX = `CRS_RING_FRAMES - 32;
  localparam [LENGTH_W:0] AGE_QUEUED_BUDGET = `CRS_AGE_LIMIT - `CRS_DRAIN_MAX;
  localparam GUARD_SHIFT = 5;
  localparam GUARD_W = LENGTH_W + GUARD_SHIFT;
  localparam TRACK_W = 1 + 2 * FRAME_W + 4 + LENGTH_W + 5 * SEQ_W + 2 * CHANNELS;
  localparam SETTLE_W = 6;
  localparam [SETTLE_W-1:0] CLEAR_SETTLE = 6'd32;

  // sequence numbers wrap, so order is taken from the sign of the difference
  function seq_before;
    input [SEQ_W-1:0] first;
    input [SEQ_W-1:0] second;
    reg [SEQ_W-1:0] difference;
    begin
      difference = first - second;
      seq_before = difference[SEQ_W-1];
    end
  endfunction

  // frame read against the padded frame, {beyond, at}
  function [1:0] pad_position;
    input [SEQ_W-1:0] pad_seq;
    input [SEQ_W-1:0] frame_seq;
    begin
      pad_position = {seq_before(pad_seq, frame_seq), frame_seq == pad_seq};
    end
  endfunction

  // slot fields
  wire [SEQ_W-1:0] info_ws[0:1];
  wire [LENGTH_W-1:0] info_w[0:1];
  assign info_ws[0] = slot_info[`CRS_SLOT_WS_MSB:`CRS_SLOT_WS_LSB];
  assign info_ws[1] = slot_info[SLOT_W+`CRS_SLOT_WS_MSB:SLOT_W+`CRS_SLOT_WS_LSB];
  assign info_w[0]  = slot_info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB];
  assign info_w[1]  = slot_info[SLOT_W+`CRS_SLOT_W_MSB:SLOT_W+`CRS_SLOT_W_LSB];

  // Queued slots read their window fields a cycle late, from registers loaded every cycle,
  // because the vote of each bit leaves no time for the adders and comparisons behind it. The
  // fields of a queued slot never change, and only the push reads them as they are. The copies
  // are compared with the voted fields in every cycle (field_bad_reg). Their reset values are
  // those of the slots' reset fields, so that the comparison holds from reset.
  reg [SEQ_W-1:0] slot_ws_reg[0:1];
  reg [SEQ_W-1:0] slot_ws_next_reg[0:1];
  reg [LENGTH_W-1:0] slot_w_reg[0:1];
  reg [1:0] field_bad_reg;
  reg [1:0] field_bad_inv_reg;
  reg [1:0] pushed_reg;
  reg [1:0] pushed_inv_reg;
  reg [1:0] pushed_late_reg;
  reg [1:0] pushed_late_inv_reg;
  wire [1:0] field_bad;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_ws_reg[0] <= {SEQ_W{1'b0}};
      slot_ws_reg[1] <= {SEQ_W{1'b0}};
      slot_ws_next_reg[0] <= {{(SEQ_W - 1) {1'b0}}, 1'b1};
      slot_ws_next_reg[1] <= {{(SEQ_W - 1) {1'b0}}, 1'b1};
      slot_w_reg[0] <= {LENGTH_W{1'b0}};
      slot_w_reg[1] <= {LENGTH_W{1'b0}};
    end else begin
      slot_ws_reg[0] <= info_ws[0];
      slot_ws_reg[1] <= info_ws[1];
      slot_ws_next_reg[0] <= info_ws[0] + 1'b1;
      slot_ws_next_reg[1] <= info_ws[1] + 1'b1;
      slot_w_reg[0] <= info_w[0];
      slot_w_reg[1] <= info_w[1];
    end
  end

  // write position, every frame before it is in the ring
  reg [SEQ_W-1:0] written_seq_reg;
  wire [SEQ_W-1:0] written_next = start_capture ? fe_seq : write_idle ? closed_seq : written_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      written_seq_reg <= written_next;
    end
  end

  // readout queue in trigger order
  wire [1:0] queue_count;
  wire queue_first;
  wire queue_second;
  reg [1:0] pad_valid_reg;
  reg [SEQ_W-1:0] pad_seq_reg[0:1];

  // readout position
  wire run;
  wire first_due;
  reg slot_reg;
  reg [FRAME_W-1:0] frame_reg;
  reg [FRAME_W-1:0] last_frame_reg;
  reg [LENGTH_W-1:0] remain_reg;
  reg [3:0] chan_reg;
  reg [SEQ_W-1:0] fseq_reg;
  reg [SEQ_W-1:0] fseq_next_reg;
  reg [SEQ_W-1:0] fseq_after_reg;
  reg [SEQ_W-1:0] fseq_after_step_reg;
  reg [CHANNELS*WORD_W-1:0] buf_data_reg;
  reg [CHANNELS*WORD_CHECK_W-1:0] buf_check_reg;
  reg [CHANNELS-1:0] buf_ue_reg;
  reg [CHANNELS-1:0] buf_valid_reg;
  reg [CHANNELS-1:0] req_reg;
  reg [MACROS-1:0] lane_s1_reg;
  reg [MACROS-1:0] lane_s2_reg;
  wire pause_ok;

  wire out_valid;
  wire out_first;
  wire out_last;
  reg [3:0] out_channel_reg;
  reg [SAMPLE_W-1:0] out_sample_reg;
  reg [FRAME_W-1:0] out_frame_reg;
  reg out_slot_reg;
  reg out_ue_reg;

  // The window tests of both slots are formed beside the queue's vote, which then only picks one.
  wire head = queue_first;
  wire [SETTLE_W-1:0] settle;
  wire ready_down = sched_idle & feat_ready & rice_idle & ~dwt_init_busy & ~rice_init_busy;
  wire [1:0] window_written = {
    seq_before(slot_ws_reg[1], written_seq_reg), seq_before(slot_ws_reg[0], written_seq_reg)
  };
  wire rebuild;
  wire start_ready = ~run & ~out_valid & (queue_count != 2'd0) & ready_down & window_written[head] &
      ~event_clear & ~rebuild & (settle == {SETTLE_W{1'b0}});

  // The progress guard drops a held slot whose readout has not started, also one that the queue
  // lost. A slot whose readout starts or runs is never dropped, and no other slot starts in a
  // drop cycle, so that one drop at most is counted.
  wire guard_drop_now = guard_drop & ~(run & (slot_reg == guard_drop_slot)) &
      ~(start_ready & (head == guard_drop_slot));
  wire start_now = start_ready & ~guard_drop_now;
  wire [1:0] guard_drop_bit = guard_drop_now ? (guard_drop_slot ? 2'b10 : 2'b01) : 2'b00;

  assign ev_start = start_now & desc_avail;
  assign ev_drop = start_now & ~desc_avail;
  assign ev_slot = head;
  assign drop_free = (ev_drop ? (head ? 2'b10 : 2'b01) : 2'b00) | guard_drop_bit;
  assign cnt_drop_desc = ev_drop | guard_drop_now;

  // emission of one sample
  wire pad_now = pad_valid_reg[slot_reg];
  wire [SEQ_W-1:0] pad_seq_now = pad_seq_reg[slot_reg];
  wire beyond;
  wire at_pad;
  wire [1:0] lane = beyond ? pad_seq_now[1:0] : fseq_reg[1:0];
  wire [WORD_W-1:0] buf_word = buf_data_reg[chan_reg*WORD_W+:WORD_W];
  wire [WORD_CHECK_W-1:0] buf_word_check = buf_check_reg[chan_reg*WORD_CHECK_W+:WORD_CHECK_W];
  wire [SAMPLE_W-1:0] buf_sample = buf_word[lane*SAMPLE_W+:SAMPLE_W];
  wire [CHECK_W-1:0] buf_sample_check = buf_word_check[lane*CHECK_W+:CHECK_W];
  wire [SAMPLE_W-1:0] read_sample;
  wire read_ce;
  wire read_ue;
  // verilator lint_off UNUSEDSIGNAL
  wire [CHECK_W-1:0] read_syndrome;
  wire [SAMPLE_W+CHECK_W-1:0] read_recode;
  // verilator lint_on UNUSEDSIGNAL

  // the sample is corrected as it leaves
  crs_secded_dec #(
      .DATA_W(SAMPLE_W)
  ) u_read_dec (
      .code({buf_sample_check, buf_sample}),
      .data(read_sample),
      .ce(read_ce),
      .ue(read_ue),
      .syndrome(read_syndrome)
  );

  crs_secded_enc #(
      .DATA_W(SAMPLE_W)
  ) u_read_enc (
      .data(read_sample),
      .code(read_recode)
  );

  wire last_frame = (frame_reg == last_frame_reg);
  wire last_sample = last_frame & (chan_reg == 4'd15);
  wire pause = pay_hwm & pause_ok;
  wire emit = run & buf_valid_reg[chan_reg] & ~pause;
  wire word_done = ~beyond & ~at_pad & (fseq_reg[1:0] == 2'd3) & ~last_frame;
  wire [CHANNELS-1:0] chan_bit = {{(CHANNELS - 1) {1'b0}}, 1'b1} << chan_reg;
  wire guard_expired;
  wire track_error;
  wire field_error;
  wire late_start;
  wire aged;
  wire ahead_error;
  wire abort = run & (guard_expired | track_error | field_error | ahead_error | late_start | aged);
  wire send = emit | abort;
  wire finish = (emit & last_sample) | abort;
  wire step = emit & (chan_reg == 4'd15);
  wire push = trig_valid;
  wire pop = finish | ev_drop | (event_clear & run);

  // words a request may read, frames behind chan_reg need the next frame's word
  wire group_ready_now;
  wire group_ready_next;
  wire pad_ready;

  wire [CHANNELS-1:0] behind_mask = chan_bit - 1'b1;
  wire [CHANNELS-1:0] read_grant;
  wire [CHANNELS-1:0] read_grant_run;
  wire [CHANNELS-1:0] buf_fill;
  wire [CHANNELS*WORD_W-1:0] buf_fill_data;
  wire [CHANNELS-1:0] buf_fill_ue;
  wire [MACROS*WORD_CHECK_W-1:0] buf_fill_check;
  wire [MACROS-1:0] read_pick_all;

  genvar k;
  genvar n;
  generate
    for (k = 0; k < MACROS; k = k + 1) begin : g_port
      wire [1:0] behind = behind_mask[2*k+:2];
      wire [1:0] ready = {behind[1] ? group_ready_next : group_ready_now, behind[0] ? group_ready_next : group_ready_now} | {2{pad_ready}};
      wire [1:0] want_run = req_reg[2*k+:2] & ready;
      wire [1:0] want = want_run & {2{run}};
      wire read_go_run = ~ring_wr_valid[k] & (want_run != 2'b00);
      wire read_pick = ~want[0];
      wire read_go = ~ring_wr_valid[k] & (want != 2'b00);
      wire [GROUP_W-1:0] read_group = (read_pick ? behind[1] : behind[0]) ? fseq_next_reg[GROUP_W+1:2] : fseq_reg[GROUP_W+1:2];

      // the reader takes the cycles in which the macro is not written
      assign read_grant[2*k] = read_go & ~read_pick;
      assign read_grant[2*k+1] = read_go & read_pick;
      assign read_grant_run[2*k] = read_go_run & want_run[0];
      assign read_grant_run[2*k+1] = read_go_run & ~want_run[0];
      assign ring_rd_valid[k] = read_go;
      assign ring_rd_addr[k*ADDR_W+:ADDR_W] = {read_pick, read_group};

      // responses return to the channel that asked two cycles earlier
      assign buf_fill[2*k] = ring_rsp_valid[k] & ~lane_s2_reg[k];
      assign buf_fill[2*k+1] = ring_rsp_valid[k] & lane_s2_reg[k];
      assign buf_fill_data[2*k*WORD_W+:WORD_W] = ring_rsp_data[k*WORD_W+:WORD_W];
      assign buf_fill_data[(2*k+1)*WORD_W+:WORD_W] = ring_rsp_data[k*WORD_W+:WORD_W];
      assign buf_fill_ue[2*k] = ring_rsp_ue[k] | ring_rsp_poison[k];
      assign buf_fill_ue[2*k+1] = ring_rsp_ue[k] | ring_rsp_poison[k];

      // new check bits from the word the ring has corrected
      for (n = 0; n < LANES; n = n + 1) begin : g_fill_lane
        // verilator lint_off UNUSEDSIGNAL
        wire [SAMPLE_W+CHECK_W-1:0] code;
        // verilator lint_on UNUSEDSIGNAL

        crs_secded_enc #(
            .DATA_W(SAMPLE_W)
        ) u_enc (
            .data(ring_rsp_data[k*WORD_W+n*SAMPLE_W+:SAMPLE_W]),
            .code(code)
        );

        assign buf_fill_check[k*WORD_CHECK_W+n*CHECK_W+:CHECK_W] = code[SAMPLE_W+:CHECK_W];
      end

      assign read_pick_all[k] = read_pick;

      always @(posedge clk) begin
        if (!rst_n) begin
          lane_s1_reg[k] <= 1'b0;
          lane_s2_reg[k] <= 1'b0;
        end else begin
          lane_s1_reg[k] <= read_pick;
          lane_s2_reg[k] <= lane_s1_reg[k];
        end
      end
    end
  endgenerate


  // queue, a one-bit TMR word per field because the start picks its slot with them
  wire [1:0] queue_kept_count = (queue_count == 2'd0) ? 2'd0 : pop ? queue_count - 2'd1 : queue_count;
  wire queue_kept_first = pop ? queue_second : queue_first;
  reg [1:0] queue_count_next;
  reg queue_first_next;
  reg queue_second_next;

  // Each slot's place in the queue is kept once more in a voted bit, set by its push and cleared
  // by its start or drop. In the cycle after every clear and guard drop the queue is formed again
  // from these bits, for the slots that the trigger holds and the record writer has not reserved,
  // in trigger order, behind the slot being read. No readout starts in that cycle, so the start
  // decision stays off the rebuild, and a slot dropped by the guard leaves the queue there.
  wire [1:0] queued_bit;
  wire [1:0] queued_leave = ((ev_start | ev_drop) ? (head ? 2'b10 : 2'b01) : 2'b00) | guard_drop_bit;
  wire [1:0] queued_push = push ? (trig_slot ? 2'b10 : 2'b01) : 2'b00;
  wire [1:0] queued_next = (queued_bit & ~queued_leave) | queued_push;
  wire [1:0] rebuild_slots = queued_bit & slot_held & ~slot_reserved;
  wire [1:0] rebuild_count = {1'b0, rebuild_slots[0]} + {1'b0, rebuild_slots[1]};
  wire rebuild_first = (rebuild_slots == 2'b11) ? slot_oldest : rebuild_slots[1];
  wire keep_running = run & ~finish;
  wire [1:0] base_count = !rebuild ? queue_kept_count :
      keep_running ? rebuild_count + 2'd1 : rebuild_count;
  wire base_first = !rebuild ? queue_kept_first : keep_running ? slot_reg : rebuild_first;
  wire base_second = !rebuild ? queue_second : keep_running ? rebuild_slots[1] : ~rebuild_first;
  wire push_new = ~(base_count != 2'd0 && base_first == trig_slot) &
      ~(base_count == 2'd2 && base_second == trig_slot);

  always @(*) begin
    queue_count_next  = base_count;
    queue_first_next  = base_first;
    queue_second_next = base_second;
    if (push && push_new) begin
      case (base_count)
        2'd0: begin
          queue_count_next = 2'd1;
          queue_first_next = trig_slot;
        end
        2'd1: begin
          queue_count_next  = 2'd2;
          queue_second_next = trig_slot;
        end
        default: ;
      endcase
    end
  end

  wire [6:0] queue_next = {
    event_clear | guard_drop, queued_next, queue_second_next, queue_first_next, queue_count_next
  };
  wire [6:0] queue_value;
  wire [6:0] queue_fix;

  assign {rebuild, queued_bit, queue_second, queue_first, queue_count} = queue_value;

  generate
    for (k = 0; k < 7; k = k + 1) begin : g_queue
      crs_tmr_word #(
          .WIDTH(1),
          .RESET(1'b0)
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(queue_next[k]),
          .value(queue_value[k]),
          .fix(queue_fix[k])
      );
    end
  endgenerate

  // watchdog padding marks every queued window that ends after the closed frame, a window
  // padded once is complete and keeps its padding
  wire [1:0] pad_load;
  wire [1:0] pad_valid_load;
  wire [1:0] pad_bad;
  reg [1:0] pad_parity_reg;
  reg [1:0] pad_parity_inv_reg;
  wire [1:0] pad_parity_lone;
  wire cur_seq_parity = ^cur_seq;

  // A slot whose threshold snapshot the watchdog fills is pushed after the close. The closed frame
  // and the slots' windows open at the close are kept, and such a slot is padded in the cycle
  // after its push when the trigger has flagged it WATCHDOG. The pad waits a cycle so that the
  // push stays off the registered pad comparisons. Only one close can come between a take and
  // its push, because the fill ends long before the next one.
  // A push that overtakes a close still in the packer's delay is padded at that close instead.
  reg [SEQ_W-1:0] close_seq_reg;
  reg close_parity_reg;
  reg close_parity_inv_reg;
  wire [1:0] close_open;
  wire [1:0] close_open_now;
  wire close_open_fix;
  wire [1:0] close_pad;
  wire close_pad_fix;
  wire [1:0] pad_from_close;
  wire [1:0] slot_watchdog = {
    slot_info[SLOT_W+`CRS_SLOT_FLAGS_LSB+`CRS_SFLAG_WATCHDOG],
    slot_info[`CRS_SLOT_FLAGS_LSB+`CRS_SFLAG_WATCHDOG]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      close_seq_reg <= {SEQ_W{1'b0}};
    end else if (wd_close) begin
      close_seq_reg <= cur_seq;
    end
  end

  // The closed frame's parity is kept twice, once inverted. Where the two disagree only one of
  // them flipped, so the frame itself is sound: its own parity is used and written back to both,
  // and the repair is counted as a TMR fix.
  wire close_seq_parity = ^close_seq_reg;
  wire close_parity_lone = close_parity_reg == close_parity_inv_reg;
  wire close_parity = close_parity_lone ? close_seq_parity : close_parity_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      close_parity_reg     <= 1'b0;
      close_parity_inv_reg <= 1'b0;
    end else if (wd_close) begin
      close_parity_reg     <= cur_seq_parity;
      close_parity_inv_reg <= ~cur_seq_parity;
    end else if (close_parity_lone) begin
      close_parity_reg     <= close_seq_parity;
      close_parity_inv_reg <= ~close_seq_parity;
    end
  end

  crs_tmr_word #(
      .WIDTH(2),
      .RESET(2'b00)
  ) u_close_pad (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(pad_from_close),
      .value(close_pad),
      .fix(close_pad_fix)
  );

  crs_tmr_word #(
      .WIDTH(2),
      .RESET(2'b00)
  ) u_close_open (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wd_close),
      .wr_data(close_open_now),
      .value(close_open),
      .fix(close_open_fix)
  );

  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_pad
      wire [SEQ_W-1:0] window_end = slot_ws_reg[s] + {{(SEQ_W - LENGTH_W) {1'b0}}, slot_w_reg[s]} - 1'b1;
      wire [SEQ_W-1:0] pushed_end = info_ws[s] + {{(SEQ_W - LENGTH_W) {1'b0}}, info_w[s]} - 1'b1;
      wire queued = (queue_count != 2'd0 && queue_first == s) || (queue_count == 2'd2 && queue_second == s);
      wire window_open = seq_before(cur_seq, window_end);
      wire pushed_open = seq_before(cur_seq, pushed_end);
      wire taken = push && trig_slot == s;
      wire marked = wd_close && queued && !pad_valid_reg[s] && window_open;
      wire late_pad = slot_watchdog[s] & close_open[s] & ~wd_ahead;
      wire from_close = taken & ~wd_close & late_pad;

      assign pad_from_close[s] = from_close;

      // A copy found flipped while its slot is queued may have decided a pad or a start, so the
      // slot's pad parity is failed on purpose and its readout ends at its first cycle. A marked
      // pad keeps a failed parity. The copies take new fields at a push, which is not an upset.
      // a push mark held by either register of its pair skips the comparison
      wire pad_parity = ^{pad_valid_reg[s], pad_seq_reg[s]};
      wire pushed_any = pushed_reg[s] | ~pushed_inv_reg[s];
      wire pushed_late_any = pushed_late_reg[s] | ~pushed_late_inv_reg[s];
      wire copy_failed = queued & field_bad[s] & ~pushed_any & ~pushed_late_any;
      wire keep_failed = ~taken & (pad_bad[s] | copy_failed);
      wire pad_parity_next = pad_valid_load[s] ^ (close_pad[s] ? close_parity : cur_seq_parity) ^
          keep_failed;

      assign close_open_now[s] = window_open;
      assign pad_load[s] = taken | marked | close_pad[s];
      assign pad_valid_load[s] = taken ? wd_close & pushed_open : 1'b1;

      always @(posedge clk) begin
        if (!rst_n) begin
          pad_valid_reg[s] <= 1'b0;
          pad_seq_reg[s]   <= {SEQ_W{1'b0}};
        end else if (pad_load[s]) begin
          pad_valid_reg[s] <= pad_valid_load[s];
          pad_seq_reg[s]   <= close_pad[s] ? close_seq_reg : cur_seq;
        end
      end

      // The pad parity is kept twice, once inverted, and fails the pad only where both disagree
      // with it. A lone disagreement is a flip of one of the two, which is rewritten from the pad
      // and counted as a TMR fix. The kept parity goes into the pad's parity, so a flip of the
      // kept frame fails the pad.
      assign pad_parity_lone[s] = pad_parity_reg[s] == pad_parity_inv_reg[s];

      always @(posedge clk) begin
        if (!rst_n) begin
          pad_parity_reg[s]     <= 1'b0;
          pad_parity_inv_reg[s] <= 1'b0;
        end else if (pad_load[s]) begin
          pad_parity_reg[s]     <= pad_parity_next;
          pad_parity_inv_reg[s] <= ~pad_parity_next;
        end else if (copy_failed) begin
          pad_parity_reg[s]     <= ~pad_parity;
          pad_parity_inv_reg[s] <= pad_parity;
        end else if (pad_parity_lone[s]) begin
          pad_parity_reg[s]     <= pad_parity;
          pad_parity_inv_reg[s] <= ~pad_parity;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          pushed_reg[s]          <= 1'b0;
          pushed_inv_reg[s]      <= 1'b0;
          pushed_late_reg[s]     <= 1'b0;
          pushed_late_inv_reg[s] <= 1'b0;
        end else begin
          pushed_reg[s]          <= taken;
          pushed_inv_reg[s]      <= ~taken;
          pushed_late_reg[s]     <= pushed_any;
          pushed_late_inv_reg[s] <= ~pushed_any;
        end
      end

      assign pad_bad[s] = (pad_parity != pad_parity_reg[s]) & (pad_parity == pad_parity_inv_reg[s]);
    end
  endgenerate

  // The readout compares its frame and padding with full-width subtractions that do not fit
  // ahead of the ring read or the buffer check. Each comparison is registered a cycle ahead for
  // every value that its operands can take next, and the one that holds is picked after the
  // register, so the start, step and pad load that pick it stay off the subtractions.
  // a pad loaded after a push takes the kept closed frame, for either slot
  wire load_close = |close_pad;
  wire [SEQ_W-1:0] start_seq = slot_ws_reg[head];
  wire [SEQ_W-1:0] start_pad_seq = pad_seq_reg[head];
  wire slot_next = ev_start ? head : slot_reg;

  reg started_reg;
  reg stepped_reg;
  reg pad_loaded_reg;
  reg group_start_reg;
  reg group_start_next_reg;
  reg group_fseq_reg;
  reg group_fseq_next_reg;
  reg group_fseq_after_reg;
  reg ready_start_held_reg;
  reg ready_run_held_reg;
  reg ready_load_reg;
  reg [1:0] position_start_held_reg;
  reg [1:0] position_start_load_reg;
  reg [1:0] position_held_reg;
  reg [1:0] position_held_next_reg;
  reg [1:0] position_load_reg;
  reg [1:0] position_load_next_reg;

  localparam AHEAD_W = 23;

  wire [AHEAD_W-1:0] ahead_next = {
    ev_start,
    step,
    pad_load[slot_next],
    seq_before({start_seq[SEQ_W-1:2], 2'b11}, written_next),
    seq_before({slot_ws_next_reg[head][SEQ_W-1:2], 2'b11}, written_next),
    seq_before({fseq_reg[SEQ_W-1:2], 2'b11}, written_next),
    seq_before({fseq_next_reg[SEQ_W-1:2], 2'b11}, written_next),
    seq_before({fseq_after_reg[SEQ_W-1:2], 2'b11}, written_next),
    seq_before(start_pad_seq, written_next),
    seq_before(pad_seq_now, written_next),
    load_close ? seq_before(close_seq_reg, written_next) : seq_before(cur_seq, written_next),
    pad_position(start_pad_seq, start_seq),
    load_close ? pad_position(close_seq_reg, start_seq) : pad_position(cur_seq, start_seq),
    pad_position(pad_seq_now, fseq_reg),
    pad_position(pad_seq_now, fseq_next_reg),
    load_close ? pad_position(close_seq_reg, fseq_reg) : pad_position(cur_seq, fseq_reg),
    load_close ? pad_position(close_seq_reg, fseq_next_reg) : pad_position(cur_seq, fseq_next_reg)
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      {
        started_reg,
        stepped_reg,
        pad_loaded_reg,
        group_start_reg,
        group_start_next_reg,
        group_fseq_reg,
        group_fseq_next_reg,
        group_fseq_after_reg,
        ready_start_held_reg,
        ready_run_held_reg,
        ready_load_reg,
        position_start_held_reg,
        position_start_load_reg,
        position_held_reg,
        position_held_next_reg,
        position_load_reg,
        position_load_next_reg
      } <= {AHEAD_W{1'b0}};
    end else begin
      {
        started_reg,
        stepped_reg,
        pad_loaded_reg,
        group_start_reg,
        group_start_next_reg,
        group_fseq_reg,
        group_fseq_next_reg,
        group_fseq_after_reg,
        ready_start_held_reg,
        ready_run_held_reg,
        ready_load_reg,
        position_start_held_reg,
        position_start_load_reg,
        position_held_reg,
        position_held_next_reg,
        position_load_reg,
        position_load_next_reg
      } <= ahead_next;
    end
  end

  // A flipped comparison can read a ring word before it is written or send a sample from the
  // wrong lane, so each one is kept twice more, inverted. Where both copies differ from it the
  // readout ends in the next cycle as a failed position check, and where only one does, that copy
  // flipped and is counted as a TMR fix. Synthesis merges a register into an inverted copy that
  // agrees with it in every state from reset, which would leave no check, so the first copy
  // resets to the same value as the comparisons and the second sits in a kept instance, cleared
  // in reset. The copies then differ from the comparisons only in the first cycle after reset,
  // when no readout runs.
  wire [AHEAD_W-1:0] ahead_now = {
    started_reg,
    stepped_reg,
    pad_loaded_reg,
    group_start_reg,
    group_start_next_reg,
    group_fseq_reg,
    group_fseq_next_reg,
    group_fseq_after_reg,
    ready_start_held_reg,
    ready_run_held_reg,
    ready_load_reg,
    position_start_held_reg,
    position_start_load_reg,
    position_held_reg,
    position_held_next_reg,
    position_load_reg,
    position_load_next_reg
  };
  reg [AHEAD_W-1:0] ahead_inv_reg;
  wire [AHEAD_W-1:0] ahead_copy;
  reg ahead_bad_reg;
  reg ahead_bad_inv_reg;

  crs_copy_reg #(
      .WIDTH(AHEAD_W)
  ) u_ahead_copy (
      .clk(clk),
      .load_word(~ahead_next & {AHEAD_W{rst_n}}),
      .word(ahead_copy)
  );

  wire ahead_differ = |((ahead_inv_reg ~^ ahead_now) & (ahead_copy ~^ ahead_now));
  wire ahead_copy_lone = |(ahead_inv_reg ^ ahead_copy);

  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_inv_reg     <= {AHEAD_W{1'b0}};
      ahead_bad_reg     <= 1'b0;
      ahead_bad_inv_reg <= 1'b0;
    end else begin
      ahead_inv_reg     <= ~ahead_next;
      ahead_bad_reg     <= ahead_differ;
      ahead_bad_inv_reg <= ~ahead_differ;
    end
  end

  wire [1:0] position_run_held = stepped_reg ? position_held_next_reg : position_held_reg;
  wire [1:0] position_run_load = stepped_reg ? position_load_next_reg : position_load_reg;
  wire [1:0] position_held = started_reg ? position_start_held_reg : position_run_held;
  wire [1:0] position_load = started_reg ? position_start_load_reg : position_run_load;
  wire [1:0] position = pad_loaded_reg ? position_load : position_held;
  wire ready_held = started_reg ? ready_start_held_reg : ready_run_held_reg;

  assign beyond = pad_now & position[1];
  assign at_pad = pad_now & position[0];
  assign group_ready_now = started_reg ? group_start_reg : stepped_reg ? group_fseq_next_reg : group_fseq_reg;
  assign group_ready_next = started_reg ? group_start_next_reg : stepped_reg ? group_fseq_after_reg : group_fseq_next_reg;
  assign pad_ready = pad_now & (pad_loaded_reg ? ready_load_reg : ready_held);

  // pause rule
  wire [SEQ_W-1:0] current_age = cur_seq - fseq_reg;
  wire [LENGTH_W:0] queued_budget = AGE_QUEUED_BUDGET - {1'b0, remain_reg};
  wire current_young = current_age < AGE_CURRENT_MAX;

  // A window whose first frame is already past the age limit when its readout starts, which only
  // a readout held by an upset ahead of it can cause, may have been overwritten in the ring. The
  // test is registered, so such a readout ends two cycles after its start. A running readout
  // whose next frame nears the ring's depth, which frames shorter than 16 words can cause, ends
  // the same way. A padded frame beyond the closed one has a negative age and passes. The test is
  // stale in the cycle after a start.
  reg late_start_reg;
  reg late_start_inv_reg;
  reg aged_reg;
  reg aged_inv_reg;
  wire late_start_next = started_reg & ~current_young;
  wire aged_next = (current_age >= AGE_RING_MAX) & ~current_age[SEQ_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      late_start_reg     <= 1'b0;
      late_start_inv_reg <= 1'b0;
      aged_reg           <= 1'b0;
      aged_inv_reg       <= 1'b0;
    end else begin
      late_start_reg     <= late_start_next;
      late_start_inv_reg <= ~late_start_next;
      aged_reg           <= aged_next;
      aged_inv_reg       <= ~aged_next;
    end
  end

  assign late_start = late_start_reg & ~late_start_inv_reg;
  assign aged = aged_reg & ~aged_inv_reg & ~started_reg;

  // The age of each slot's first frame is taken in two parts, because the window start leaves no
  // time for a full-width subtraction. Its upper part is zero when the start's upper part equals
  // the current one, or the current one less one where the low part borrows. The voted queue
  // only picks among the results.
  wire [SEQ_W-LENGTH_W-2:0] cur_high_prev = cur_seq[SEQ_W-1:LENGTH_W+1] - 1'b1;
  wire [1:0] young_behind;
  wire [1:0] young_waiting;
  wire [1:0] young_second;

  generate
    for (k = 0; k < 2; k = k + 1) begin : g_age
      wire [LENGTH_W+1:0] low = {1'b0, cur_seq[LENGTH_W:0]} - {1'b0, slot_ws_reg[k][LENGTH_W:0]};
      wire high_zero = slot_ws_reg[k][SEQ_W-1:LENGTH_W+1] ==
          (low[LENGTH_W+1] ? cur_high_prev : cur_seq[SEQ_W-1:LENGTH_W+1]);

      wire [LENGTH_W:0] second_budget = AGE_QUEUED_BUDGET - {1'b0, slot_w_reg[1-k]};

      assign young_behind[k]  = high_zero && low[LENGTH_W:0] < queued_budget;
      assign young_waiting[k] = high_zero && low[LENGTH_W:0] < AGE_QUEUED_BUDGET;
      assign young_second[k]  = high_zero && low[LENGTH_W:0] < second_budget;
    end
  endgenerate

  // While a readout runs, the event queued behind it waits. Otherwise the drain of the event read
  // last may hold the start of every queued event, and the second one is read after the first.
  wire waiting_young = run ? (queue_count != 2'd2) || young_behind[queue_second] :
      (queue_count == 2'd0) ||
      (young_waiting[queue_first] && ((queue_count != 2'd2) || young_second[queue_second]));
  wire pause_ok_next = (current_young | ~run) & waiting_young;

  // readout position, next values while a readout runs and at a start
  wire [FRAME_W-1:0] frame_run = step ? frame_reg + 1'b1 : frame_reg;
  wire [3:0] chan_run = emit ? chan_reg + 4'd1 : chan_reg;
  wire [LENGTH_W-1:0] remain_run = step ? remain_reg - 1'b1 : remain_reg;
  wire [SEQ_W-1:0] fseq_run = step ? fseq_next_reg : fseq_reg;
  wire [SEQ_W-1:0] fseq_next_run = step ? fseq_after_reg : fseq_next_reg;
  wire [SEQ_W-1:0] fseq_after_run = step ? fseq_after_step_reg : fseq_after_reg;
  wire [CHANNELS-1:0] done_bit = (emit & word_done) ? chan_bit : {CHANNELS{1'b0}};
  wire [CHANNELS-1:0] buf_valid_run = (buf_valid_reg & ~done_bit) | buf_fill;
  wire [CHANNELS-1:0] req_run = (req_reg & ~read_grant) | done_bit;
  wire [FRAME_W-1:0] last_frame_start = slot_w_reg[head][FRAME_W-1:0] - 1'b1;
  wire [SEQ_W-1:0] fseq_after_start = slot_ws_next_reg[head] + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg      <= 1'b0;
      frame_reg     <= {FRAME_W{1'b0}};
      chan_reg      <= 4'd0;
      buf_valid_reg <= {CHANNELS{1'b0}};
      req_reg       <= {CHANNELS{1'b0}};
    end else begin
      slot_reg      <= slot_next;
      frame_reg     <= ev_start ? {FRAME_W{1'b0}} : frame_run;
      chan_reg      <= ev_start ? 4'd0 : chan_run;
      buf_valid_reg <= ev_start ? {CHANNELS{1'b0}} : buf_valid_run;
      req_reg       <= ev_start ? {CHANNELS{1'b1}} : req_run;
    end
  end

  // The comparisons registered a cycle ahead are formed from the position before the first
  // start too, and are checked in every cycle, so the whole position is reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      last_frame_reg <= {FRAME_W{1'b0}};
      remain_reg     <= {LENGTH_W{1'b0}};
      fseq_reg       <= {SEQ_W{1'b0}};
      fseq_next_reg  <= {SEQ_W{1'b0}};
      fseq_after_reg <= {SEQ_W{1'b0}};
    end else begin
      last_frame_reg <= ev_start ? last_frame_start : last_frame_reg;
      remain_reg     <= ev_start ? slot_w_reg[head] : remain_run;
      fseq_reg       <= ev_start ? slot_ws_reg[head] : fseq_run;
      fseq_next_reg  <= ev_start ? slot_ws_next_reg[head] : fseq_next_run;
      fseq_after_reg <= ev_start ? fseq_after_start : fseq_after_run;
    end
  end

  // The increment of fseq_after_reg is registered so that step only selects it, because an adder
  // behind step missed 64 MHz. It lags a cycle after every start and step, both of which leave
  // chan_reg at 0, so the next step finds it current.
  always @(posedge clk) begin
    if (!rst_n) begin
      fseq_after_step_reg <= {SEQ_W{1'b0}};
    end else begin
      fseq_after_step_reg <= fseq_after_reg + 1'b1;
    end
  end

  // A flip in the readout position can misplace or stop the readout for the rest of the event.
  // One parity bit is formed from the position's next value, once for a start and once for a
  // running readout so that the start decision stays off the parity tree, and a position that
  // fails it while a readout runs ends that readout flagged. The position resets to zero, which
  // has even parity.
  wire [SEQ_W-1:0] fseq_after_step_next = fseq_after_reg + 1'b1;
  wire [TRACK_W-1:0] track_now = {
    slot_reg,
    frame_reg,
    last_frame_reg,
    chan_reg,
    remain_reg,
    fseq_reg,
    fseq_next_reg,
    fseq_after_reg,
    fseq_after_step_reg,
    buf_valid_reg,
    req_reg,
    written_seq_reg
  };

  // The start's parity is formed for both slots, and the voted head only picks one, so that the
  // vote stays off the parity tree. The zero and all-ones fields of a start add nothing.
  wire [1:0] track_start_slot;

  generate
    for (k = 0; k < 2; k = k + 1) begin : g_track_start
      wire [FRAME_W-1:0] slot_last_frame = slot_w_reg[k][FRAME_W-1:0] - 1'b1;
      wire [  SEQ_W-1:0] slot_fseq_after = slot_ws_next_reg[k] + 1'b1;

      assign track_start_slot[k] = ^{
        k == 1, slot_last_frame, slot_w_reg[k], slot_ws_reg[k], slot_ws_next_reg[k], slot_fseq_after
      };
    end
  endgenerate

  wire track_start = track_start_slot[head] ^ (^{fseq_after_step_next, written_next});

  // The running parity is formed for every outcome of emit, step and a finished word from
  // registered values, and emit, step and run only select among those bits, because a parity
  // tree behind them missed 64 MHz. A step always comes with an emit.
  wire track_fixed = ^{slot_reg, last_frame_reg, fseq_after_step_next, written_next};
  wire track_hold = ^{frame_reg, chan_reg, remain_reg, fseq_reg, fseq_next_reg, fseq_after_reg};
  wire track_emit = ^{
    frame_reg, chan_reg + 4'd1, remain_reg, fseq_reg, fseq_next_reg, fseq_after_reg
  };
  wire track_step = ^{
    frame_reg + 1'b1,
    chan_reg + 4'd1,
    remain_reg - 1'b1,
    fseq_next_reg,
    fseq_after_reg,
    fseq_after_step_reg
  };
  wire [CHANNELS-1:0] req_kept = req_reg & ~read_grant_run;
  wire track_idle_words = ^{buf_valid_reg | buf_fill, req_reg};
  wire track_run_words = ^{buf_valid_reg | buf_fill, req_kept};
  wire track_done_words = ^{(buf_valid_reg & ~chan_bit) | buf_fill, req_kept | chan_bit};
  wire track_position = step ? track_step : emit ? track_emit : track_hold;
  wire track_words = (emit & word_done) ? track_done_words : run ? track_run_words : track_idle_words;
  wire track_parity_next = ev_start ? track_start : track_fixed ^ track_position ^ track_words;
  wire track_parity_now = ^track_now;
  reg track_parity_reg;
  reg track_parity_inv_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      track_parity_reg     <= 1'b0;
      track_parity_inv_reg <= 1'b0;
    end else begin
      track_parity_reg     <= track_parity_next;
      track_parity_inv_reg <= ~track_parity_next;
    end
  end

  assign track_error = (track_parity_now != track_parity_reg) & (track_parity_now == track_parity_inv_reg);

  // The window fields of a queued slot equal the voted fields of the trigger's slot, so a start
  // from a flipped copy is found by comparing the two. The comparison is registered for both
  // slots in every cycle. It ends a readout in the cycle after its start, and it fails the pad
  // check of a queued slot at any other time (g_pad).
  wire [1:0] field_bad_next;

  assign field_bad_next[0] = (slot_ws_reg[0] != info_ws[0]) | (slot_w_reg[0] != info_w[0]) |
      (slot_ws_next_reg[0] != slot_ws_reg[0] + 1'b1);
  assign field_bad_next[1] = (slot_ws_reg[1] != info_ws[1]) | (slot_w_reg[1] != info_w[1]) |
      (slot_ws_next_reg[1] != slot_ws_reg[1] + 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      field_bad_reg     <= 2'b00;
      field_bad_inv_reg <= 2'b00;
    end else begin
      field_bad_reg     <= field_bad_next;
      field_bad_inv_reg <= ~field_bad_next;
    end
  end

  assign field_bad = field_bad_reg & ~field_bad_inv_reg;
  assign field_error = started_reg & field_bad[slot_reg];
  assign ahead_error = ahead_bad_reg & ~ahead_bad_inv_reg;

  // Every check result, check bit and push mark of one cycle is kept twice, once inverted, and
  // acts only where both agree, so a flip of either one acts on nothing and is counted as a TMR
  // fix. Both reset to zero so that synthesis keeps them apart, and the pairs then agree in the
  // first cycle after reset, which the armed word leaves uncounted. The check bits that are held
  // (pad and closed frame) are rewritten there, and those of the ring word flags and the lanes
  // are formed again.
  wire armed;
  wire armed_fix;
  wire buf_ue_parity_lone;
  wire lane_s1_parity_lone;
  wire lane_s2_parity_lone;
  wire [9:0] result_pair_same = {
    track_parity_reg ~^ track_parity_inv_reg,
    field_bad_reg ~^ field_bad_inv_reg,
    ahead_bad_reg ~^ ahead_bad_inv_reg,
    late_start_reg ~^ late_start_inv_reg,
    aged_reg ~^ aged_inv_reg,
    pushed_reg ~^ pushed_inv_reg,
    pushed_late_reg ~^ pushed_late_inv_reg
  };
  wire [6:0] check_pair_lone = {
    pad_parity_lone,
    close_parity_lone,
    buf_ue_parity_lone,
    lane_s1_parity_lone,
    lane_s2_parity_lone,
    ahead_copy_lone
  };
  wire result_fix = armed & ((result_pair_same != 10'd0) | (check_pair_lone != 7'd0));

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_armed (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(1'b1),
      .value(armed),
      .fix(armed_fix)
  );

  // Guard on the length of a readout. It counts the cycles in which the readout runs, is not
  // paused and does not wait for the writer, and ends the readout flagged at 32 x W of them.
  wire [GUARD_W-1:0] guard_count;
  wire writer_wait = ~buf_valid_reg[chan_reg] & ~(group_ready_now | pad_ready);
  wire guard_counted;
  wire [6:0] control_fix;

  // The cycle is counted one cycle late, which keeps pay_hwm off the count's adder. The late bit
  // is voted in a one-bit word, because in a wider word pay_hwm would reach the parity.
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_counted (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(run & ~pause & ~writer_wait),
      .value(guard_counted),
      .fix(control_fix[6])
  );

  wire [GUARD_W-1:0] guard_count_next = (ev_start | event_clear) ? {GUARD_W{1'b0}} :
      guard_count + {{(GUARD_W - 1) {1'b0}}, guard_counted};
  wire guard_expired_next = ~ev_start & ~event_clear &
      (guard_count_next[GUARD_W-1:GUARD_SHIFT] >= info_w[slot_reg]);
  wire run_next = ~event_clear & (ev_start | (run & ~finish));
  wire first_due_next = ~event_clear & (ev_start | (first_due & ~send));

  crs_tmr_word #(
      .WIDTH(2),
      .RESET(2'b00)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({first_due_next, run_next}),
      .value({first_due, run}),
      .fix(control_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(GUARD_W + 1),
      .RESET({(GUARD_W + 1) {1'b0}})
  ) u_guard (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({guard_expired_next, guard_count_next}),
      .value({guard_expired, guard_count}),
      .fix(control_fix[1])
  );

  // The guard's report and the check of the sample that left are registered before they are
  // counted, each in a one-bit word, whose check bit is only its inverse, so no parity tree
  // follows the late decoder and abort.
  wire [2:0] report_next = {abort, emit & read_ue, emit & read_ce};
  wire [2:0] report_value;
  wire [2:0] report_fix;
  reg [1:0] guard_addr_reg;
  reg [5:0] read_addr_reg;

  generate
    for (k = 0; k < 3; k = k + 1) begin : g_report
      crs_tmr_word #(
          .WIDTH(1),
          .RESET(1'b0)
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(report_next[k]),
          .value(report_value[k]),
          .fix(report_fix[k])
      );
    end
  endgenerate

  assign {guard_ue, read_check_ue, read_check_ce} = report_value;

  always @(posedge clk) begin
    if (!rst_n) begin
      guard_addr_reg <= 2'd0;
    end else begin
      guard_addr_reg <= (late_start | aged) ? 2'd2 : (track_error | field_error | ahead_error) ? 2'd1 : 2'd0;
    end
  end

  always @(posedge clk) begin
    read_addr_reg <= {chan_reg, lane};
  end

  assign guard_addr = guard_addr_reg;
  assign read_check_addr = read_addr_reg;

  // A corrected sample is written back with new check bits, because a padded frame sends the
  // same sample again and its upset must be counted once.
  wire read_fix = emit & read_ce & ~buf_fill[chan_reg];

  integer c;
  integer l;
  always @(posedge clk) begin
    for (c = 0; c < CHANNELS; c = c + 1) begin
      if (buf_fill[c]) begin
        buf_data_reg[c*WORD_W+:WORD_W] <= buf_fill_data[c*WORD_W+:WORD_W];
        buf_check_reg[c*WORD_CHECK_W+:WORD_CHECK_W] <= buf_fill_check[(c/2)*WORD_CHECK_W+:WORD_CHECK_W];
      end else begin
        for (l = 0; l < LANES; l = l + 1) begin
          if (read_fix && chan_reg == c[3:0] && lane == l[1:0]) begin
            buf_data_reg[c*WORD_W+l*SAMPLE_W+:SAMPLE_W] <= read_sample;
            buf_check_reg[c*WORD_CHECK_W+l*CHECK_W+:CHECK_W] <= read_recode[SAMPLE_W+:CHECK_W];
          end
        end
      end
    end
  end

  // output stage, the stream control voted because a lost first or last sample would hold the
  // units downstream
  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'b000)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({send & first_due, finish, send} & {3{~event_clear}}),
      .value({out_first, out_last, out_valid}),
      .fix(control_fix[2])
  );

  always @(posedge clk) begin
    out_channel_reg <= chan_reg;
    out_sample_reg  <= read_sample;
    out_frame_reg   <= frame_reg;
    out_slot_reg    <= slot_reg;
    out_ue_reg      <= abort | buf_ue_reg[chan_reg] | read_ue | flag_all;
  end

  // ring word flags, with a parity pair formed from their next value
  wire [CHANNELS-1:0] buf_ue_next = (buf_ue_reg & ~buf_fill) | (buf_fill_ue & buf_fill);
  wire buf_ue_parity_next = ^buf_ue_next;
  reg buf_ue_parity_reg;
  reg buf_ue_parity_inv_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_ue_reg            <= {CHANNELS{1'b0}};
      buf_ue_parity_reg     <= 1'b0;
      buf_ue_parity_inv_reg <= 1'b0;
    end else begin
      buf_ue_reg            <= buf_ue_next;
      buf_ue_parity_reg     <= buf_ue_parity_next;
      buf_ue_parity_inv_reg <= ~buf_ue_parity_next;
    end
  end

  // Response lanes, a parity pair per stage. The second stage takes the first stage's parity as
  // its pair shows it, or the lanes' own parity where the pair disagrees, so that one flip is
  // counted once and not again a stage later.
  reg lane_s1_parity_reg;
  reg lane_s1_parity_inv_reg;
  reg lane_s2_parity_reg;
  reg lane_s2_parity_inv_reg;
  wire lane_pick_parity = ^read_pick_all;
  wire lane_s1_now = ^lane_s1_reg;
  wire lane_s2_now = ^lane_s2_reg;
  wire lane_s1_parity = lane_s1_parity_lone ? lane_s1_now : lane_s1_parity_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_s1_parity_reg     <= 1'b0;
      lane_s1_parity_inv_reg <= 1'b0;
      lane_s2_parity_reg     <= 1'b0;
      lane_s2_parity_inv_reg <= 1'b0;
    end else begin
      lane_s1_parity_reg     <= lane_pick_parity;
      lane_s1_parity_inv_reg <= ~lane_pick_parity;
      lane_s2_parity_reg     <= lane_s1_parity;
      lane_s2_parity_inv_reg <= ~lane_s1_parity;
    end
  end

  assign buf_ue_parity_lone  = buf_ue_parity_reg == buf_ue_parity_inv_reg;
  assign lane_s1_parity_lone = lane_s1_parity_reg == lane_s1_parity_inv_reg;
  assign lane_s2_parity_lone = lane_s2_parity_reg == lane_s2_parity_inv_reg;

  // The pads, ring word flags and lanes are checked while a readout runs, and a parity fails
  // only where both registers of its pair disagree with the data. A failure is reported once and
  // raises ctl_abort, and the record writer's event_clear then ends the readout. The abort and
  // the report come from one voted flag, so no abort comes without its count.
  wire buf_ue_now = ^buf_ue_reg;
  wire buf_ue_bad = (buf_ue_now != buf_ue_parity_reg) & (buf_ue_now == buf_ue_parity_inv_reg);
  wire lane_s1_bad = (lane_s1_now != lane_s1_parity_reg) & (lane_s1_now == lane_s1_parity_inv_reg);
  wire lane_s2_bad = (lane_s2_now != lane_s2_parity_reg) & (lane_s2_now == lane_s2_parity_inv_reg);
  wire ctl_bad = run & (pad_bad[slot_reg] | buf_ue_bad | lane_s1_bad | lane_s2_bad);
  wire ctl_found;

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_abort (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(ctl_bad & ~ctl_found & ~event_clear),
      .value(ctl_found),
      .fix(control_fix[4])
  );

  assign ctl_fail  = ctl_found;
  assign ctl_abort = ctl_found;

  // the pause may hold the readout and the drain only while every waiting frame stays young enough
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_pause (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(pause_ok_next),
      .value(pause_ok),
      .fix(control_fix[5])
  );

  // no start for CLEAR_SETTLE cycles after a clear, so that the ring reads of the ended readout
  // have returned
  wire [SETTLE_W-1:0] settle_next = event_clear ? CLEAR_SETTLE :
      settle - {{(SETTLE_W - 1) {1'b0}}, settle != {SETTLE_W{1'b0}}};

  crs_tmr_word #(
      .WIDTH(SETTLE_W),
      .RESET({SETTLE_W{1'b0}})
  ) u_settle (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(settle_next),
      .value(settle),
      .fix(control_fix[3])
  );

  assign rd_valid = out_valid;
  assign rd_channel = out_channel_reg;
  assign rd_sample = out_sample_reg;
  assign rd_frame = out_frame_reg;
  assign rd_first = out_first;
  assign rd_last = out_last;
  assign rd_slot = out_slot_reg;
  assign rd_ue = out_ue_reg;
  assign rd_active = run | out_valid;
  assign rd_pause = pause;
  assign tmr_fix = |control_fix | |queue_fix | |report_fix | close_open_fix | close_pad_fix |
      armed_fix | result_fix;

endmodule
