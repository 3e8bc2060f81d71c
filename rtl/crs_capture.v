`include "crs_defs.vh"

module crs_capture (
    input                      clk,
    input                      rst_n,
    input                      fe_valid,
    input  [              3:0] fe_channel,
    input  [`CRS_SAMPLE_W-1:0] fe_sample,
    input                      fe_frame_start,
    input  [`CRS_CHANNELS-1:0] fe_end_mask,
    input  [   `CRS_SEQ_W-1:0] fe_seq,
    input                      wd_fire,
    input                      trig_valid,
    input                      trig_slot,
    // verilator lint_off UNUSEDSIGNAL
    // only the window fields are used here
    input  [2*`CRS_SLOT_W-1:0] slot_info,
    // verilator lint_on UNUSEDSIGNAL
    input                      pay_hwm,
    input                      sched_idle,
    input                      feat_ready,
    input                      dwt_init_busy,
    input                      rice_init_busy,
    input                      rice_idle,
    input                      desc_avail,
    input                      scrub_en,
    input                      scrub_tick,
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
    output                     err_valid,
    output                     err_ue,
    output [              5:0] err_mem,
    output [             15:0] err_addr,
    output [              2:0] err_ce_count,
    output [              2:0] err_ue_count,
    output                     err_lost
);

  localparam CHANNELS = `CRS_CHANNELS;
  localparam SAMPLE_W = `CRS_SAMPLE_W;
  localparam SEQ_W = `CRS_SEQ_W;
  localparam SLOT_W = `CRS_SLOT_W;
  localparam LANES = 4;
  localparam WORD_W = LANES * SAMPLE_W;
  localparam MACROS = CHANNELS / 2;
  localparam RING_ADDR_W = 11;
  localparam GROUP_W = RING_ADDR_W - 1;
  localparam FRAME_W = 11;
  localparam LENGTH_W = 12;
  localparam [SEQ_W-1:0] AGE_CURRENT_MAX = `CRS_AGE_LIMIT - 1;
  localparam [LENGTH_W:0] AGE_QUEUED_BUDGET = `CRS_AGE_LIMIT - `CRS_DRAIN_MAX;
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

  function [LANES-1:0] put_bit;
    input [LANES-1:0] bits;
    input [1:0] position;
    input value;
    begin
      put_bit = bits;
      put_bit[position] = value;
    end
  endfunction

  function [LANES-1:0] lane_parity;
    input [WORD_W-1:0] word;
    begin
      lane_parity = {
        ^word[3*SAMPLE_W+:SAMPLE_W],
        ^word[2*SAMPLE_W+:SAMPLE_W],
        ^word[SAMPLE_W+:SAMPLE_W],
        ^word[0+:SAMPLE_W]
      };
    end
  endfunction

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

  // slot fields
  wire [SEQ_W-1:0] slot_ws[0:1];
  wire [LENGTH_W-1:0] slot_w[0:1];
  assign slot_ws[0] = slot_info[`CRS_SLOT_WS_MSB:`CRS_SLOT_WS_LSB];
  assign slot_ws[1] = slot_info[SLOT_W+`CRS_SLOT_WS_MSB:SLOT_W+`CRS_SLOT_WS_LSB];
  assign slot_w[0]  = slot_info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB];
  assign slot_w[1]  = slot_info[SLOT_W+`CRS_SLOT_W_MSB:SLOT_W+`CRS_SLOT_W_LSB];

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
  wire [            MACROS-1:0] ring_rsp_poison;
  // verilator lint_off UNUSEDSIGNAL
  // corrected reads reach the error port, and the scrub sweep needs no report here
  wire [            MACROS-1:0] ring_rsp_ce;
  wire [            MACROS-1:0] ring_scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL
  wire [            MACROS-1:0] ring_err_ue;
  wire [MACROS*RING_ADDR_W-1:0] ring_err_addr;

  genvar k;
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
          .err_addr(ring_err_addr[k*RING_ADDR_W+:RING_ADDR_W])
      );
    end
  endgenerate

  assign ring_init_busy = |ring_busy;

  // frame tracking and packing
  reg [CHANNELS*WORD_W-1:0] pack_reg;
  reg [CHANNELS*SAMPLE_W-1:0] last_reg;
  reg [CHANNELS-1:0] present_reg;
  // even parity of every sample held in the packer and the staging registers
  reg [CHANNELS*LANES-1:0] pack_par_reg;
  reg [CHANNELS-1:0] last_par_reg;
  reg [MACROS*LANES-1:0] stage_par_reg;
  reg frame_open_reg;
  reg [SEQ_W-1:0] cur_seq_reg;
  reg cap_ready_reg;
  reg [SEQ_W-1:0] cap_first_seq_reg;
  reg [CHANNELS-1:0] pend_reg;
  reg [MACROS-1:0] stage_valid_reg;
  reg [MACROS*WORD_W-1:0] stage_word_reg;
  reg [MACROS*RING_ADDR_W-1:0] stage_addr_reg;
  reg [GROUP_W-1:0] pend_group_reg;
  reg [SEQ_W-1:0] closed_seq_reg;
  reg [SEQ_W-1:0] written_seq_reg;

  wire [1:0] old_lane = cur_seq_reg[1:0];
  wire [1:0] new_lane = fe_seq[1:0];
  wire close_frame = fe_valid & fe_frame_start & frame_open_reg;
  wire wd_close = wd_fire & frame_open_reg;
  // Capture waits out the front end's latency after the sweep, so its first frame is the first
  // one whose first word reached the ADC port after the sweep.
  reg [WAIT_W-1:0] ready_wait_reg;
  wire rings_ready = (ready_wait_reg == FE_LATENCY[WAIT_W-1:0]);
  wire start_capture = fe_valid & fe_frame_start & ~cap_ready_reg & rings_ready;
  wire capture_now = cap_ready_reg | start_capture;
  wire group_close = cap_ready_reg & (close_frame | wd_close) & (old_lane == 2'd3);
  wire wd_partial = cap_ready_reg & wd_close & (old_lane != 2'd3);
  wire [      CHANNELS-1:0] missing = close_frame ? ~fe_end_mask : wd_close ? ~present_reg : {CHANNELS{1'b0}};

  wire [CHANNELS*WORD_W-1:0] pack_next;
  wire [CHANNELS*WORD_W-1:0] filled_all;
  wire [CHANNELS*SAMPLE_W-1:0] last_next;
  wire [CHANNELS*LANES-1:0] pack_par_next;
  wire [CHANNELS*LANES-1:0] filled_par_all;
  wire [CHANNELS-1:0] last_par_next;
  wire sample_par = ^fe_sample;
  wire [CHANNELS-1:0] lane3_write;
  wire [CHANNELS-1:0] close_write;
  wire [CHANNELS-1:0] pend_written;

  genvar m;
  generate
    for (m = 0; m < CHANNELS; m = m + 1) begin : g_channel
      wire [  WORD_W-1:0] held = pack_reg[m*WORD_W+:WORD_W];
      wire [SAMPLE_W-1:0] last = last_reg[m*SAMPLE_W+:SAMPLE_W];
      wire                arrive = fe_valid & (fe_channel == m);
      wire [  WORD_W-1:0] filled = missing[m] ? put_lane(held, old_lane, last) : held;
      wire [  WORD_W-1:0] placed = arrive ? put_lane(filled, new_lane, fe_sample) : filled;

      assign pack_next[m*WORD_W+:WORD_W] = placed;
      assign filled_all[m*WORD_W+:WORD_W] = filled;
      assign last_next[m*SAMPLE_W+:SAMPLE_W] = arrive ? fe_sample : last;
      wire [LANES-1:0] held_par = pack_par_reg[m*LANES+:LANES];
      wire [LANES-1:0] filled_par = missing[m] ? put_bit(
          held_par, old_lane, last_par_reg[m]
      ) : held_par;

      assign pack_par_next[m*LANES+:LANES] = arrive ? put_bit(
          filled_par, new_lane, sample_par
      ) : filled_par;
      assign filled_par_all[m*LANES+:LANES] = filled_par;
      assign last_par_next[m] = arrive ? sample_par : last_par_reg[m];
      assign lane3_write[m] = arrive & capture_now & (new_lane == 2'd3);
      assign close_write[m] = group_close & missing[m];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      last_reg          <= {CHANNELS * SAMPLE_W{1'b0}};
      last_par_reg      <= {CHANNELS{1'b0}};
      ready_wait_reg    <= {WAIT_W{1'b0}};
      present_reg       <= {CHANNELS{1'b0}};
      frame_open_reg    <= 1'b0;
      cur_seq_reg       <= {SEQ_W{1'b0}};
      cap_ready_reg     <= 1'b0;
      cap_first_seq_reg <= {SEQ_W{1'b0}};
      pend_reg          <= {CHANNELS{1'b0}};
      pend_group_reg    <= {GROUP_W{1'b0}};
      closed_seq_reg    <= {SEQ_W{1'b0}};
      written_seq_reg   <= {SEQ_W{1'b0}};
    end else begin
      last_reg <= last_next;
      last_par_reg <= last_par_next;

      if (!ring_init_busy && !rings_ready) ready_wait_reg <= ready_wait_reg + 1'b1;

      if (fe_valid) begin
        cur_seq_reg <= fe_seq;
        frame_open_reg <= 1'b1;
        present_reg <= (fe_frame_start ? {CHANNELS{1'b0}} : present_reg) | ({{(CHANNELS - 1) {1'b0}}, 1'b1} << fe_channel);
      end else if (wd_close) begin
        frame_open_reg <= 1'b0;
      end

      if (start_capture) begin
        cap_ready_reg     <= 1'b1;
        cap_first_seq_reg <= fe_seq;
        closed_seq_reg    <= fe_seq;
        written_seq_reg   <= fe_seq;
      end else if (pend_reg == {CHANNELS{1'b0}} && stage_valid_reg == {MACROS{1'b0}}) begin
        written_seq_reg <= closed_seq_reg;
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

  // lanes of frames before the first captured frame are written too, so they start with good parity
  always @(posedge clk) begin
    if (!rst_n) begin
      pack_reg     <= {CHANNELS * WORD_W{1'b0}};
      pack_par_reg <= {CHANNELS * LANES{1'b0}};
    end else begin
      pack_reg     <= pack_next;
      pack_par_reg <= pack_par_next;
    end
  end

  assign cap_ready = cap_ready_reg;
  assign cap_first_seq = cap_first_seq_reg;

  // readout queue in trigger order
  reg [1:0] queue_count_reg;
  reg queue_first_reg;
  reg queue_second_reg;
  reg [1:0] pad_valid_reg;
  reg [SEQ_W-1:0] pad_seq_reg[0:1];

  // readout position
  reg active_reg;
  reg slot_reg;
  reg [FRAME_W-1:0] frame_reg;
  reg [FRAME_W-1:0] last_frame_reg;
  reg [LENGTH_W-1:0] remain_reg;
  reg [3:0] chan_reg;
  reg [SEQ_W-1:0] fseq_reg;
  reg [SEQ_W-1:0] fseq_next_reg;
  reg [CHANNELS*WORD_W-1:0] buf_data_reg;
  reg [CHANNELS*LANES-1:0] buf_par_reg;
  reg [CHANNELS-1:0] buf_ue_reg;
  reg [CHANNELS-1:0] buf_valid_reg;
  reg [CHANNELS-1:0] req_reg;
  reg [MACROS-1:0] lane_s1_reg;
  reg [MACROS-1:0] lane_s2_reg;
  reg pause_ok_reg;

  reg out_valid_reg;
  reg [3:0] out_channel_reg;
  reg [SAMPLE_W-1:0] out_sample_reg;
  reg [FRAME_W-1:0] out_frame_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg out_slot_reg;
  reg out_ue_reg;

  wire head = queue_first_reg;
  wire ready_down = sched_idle & feat_ready & rice_idle & ~dwt_init_busy & ~rice_init_busy;
  wire                       start_now = ~active_reg & ~out_valid_reg & (queue_count_reg != 2'd0) & ready_down & seq_before(
      slot_ws[head], written_seq_reg
  );

  assign ev_start = start_now & desc_avail;
  assign ev_drop = start_now & ~desc_avail;
  assign ev_slot = head;
  assign drop_free = ev_drop ? (head ? 2'b10 : 2'b01) : 2'b00;
  assign cnt_drop_desc = ev_drop;

  // emission of one sample
  wire pad_now = pad_valid_reg[slot_reg];
  wire [SEQ_W-1:0] pad_seq_now = pad_seq_reg[slot_reg];
  wire beyond = pad_now & seq_before(pad_seq_now, fseq_reg);
  wire at_pad = pad_now & (fseq_reg == pad_seq_now);
  wire [1:0] lane = beyond ? pad_seq_now[1:0] : fseq_reg[1:0];
  wire [WORD_W-1:0] buf_word = buf_data_reg[chan_reg*WORD_W+:WORD_W];
  wire [SAMPLE_W-1:0] buf_sample = buf_word[lane*SAMPLE_W+:SAMPLE_W];
  wire last_frame = (frame_reg == last_frame_reg);
  wire last_sample = last_frame & (chan_reg == 4'd15);
  wire pause = pay_hwm & pause_ok_reg;
  wire emit = active_reg & buf_valid_reg[chan_reg] & ~pause;
  wire word_done = ~beyond & ~at_pad & (fseq_reg[1:0] == 2'd3) & ~last_frame;
  wire [CHANNELS-1:0] chan_bit = {{(CHANNELS - 1) {1'b0}}, 1'b1} << chan_reg;
  wire finish = emit & last_sample;
  wire push = trig_valid;
  wire pop = finish | ev_drop;

  // words a request may read, frames behind chan_reg need the next frame's word
  wire group_ready_now = seq_before({fseq_reg[SEQ_W-1:2], 2'b11}, written_seq_reg);
  wire group_ready_next = seq_before({fseq_next_reg[SEQ_W-1:2], 2'b11}, written_seq_reg);
  wire pad_ready = pad_now & seq_before(pad_seq_now, written_seq_reg);

  wire [CHANNELS-1:0] behind_mask = chan_bit - 1'b1;
  wire [CHANNELS-1:0] read_grant;
  wire [CHANNELS-1:0] buf_fill;
  wire [CHANNELS*WORD_W-1:0] buf_fill_data;
  wire [CHANNELS-1:0] buf_fill_ue;

  generate
    for (k = 0; k < MACROS; k = k + 1) begin : g_port
      wire [1:0] behind = behind_mask[2*k+:2];
      wire [1:0] ready = {behind[1] ? group_ready_next : group_ready_now, behind[0] ? group_ready_next : group_ready_now} | {2{pad_ready}};
      wire [1:0] want = req_reg[2*k+:2] & ready & {2{active_reg}};
      // A completed group may need both words of the macro at once. One is written now and the
      // other staged for the next cycle, because the next frame starts overwriting the lanes.
      wire       close_pick = close_write[2*k+1] & (~close_write[2*k] | (fe_valid & (fe_channel == 2 * k + 1)));
      wire use_stage = stage_valid_reg[k];
      wire use_lane3 = ~use_stage & (lane3_write[2*k] | lane3_write[2*k+1]);
      wire use_close = ~use_stage & ~use_lane3 & (close_write[2*k] | close_write[2*k+1]);
      wire use_pend = ~use_stage & ~use_lane3 & ~use_close & (pend_reg[2*k] | pend_reg[2*k+1]);
      wire pick = use_lane3 ? lane3_write[2*k+1] : use_close ? close_pick : ~pend_reg[2*k];
      wire [WORD_W-1:0] picked_next = pack_next[(2*k+pick)*WORD_W+:WORD_W];
      wire [WORD_W-1:0] picked_filled = filled_all[(2*k+pick)*WORD_W+:WORD_W];
      wire [WORD_W-1:0] picked_held = pack_reg[(2*k+pick)*WORD_W+:WORD_W];
      wire [LANES-1:0] picked_next_par = pack_par_next[(2*k+pick)*LANES+:LANES];
      wire [LANES-1:0] picked_filled_par = filled_par_all[(2*k+pick)*LANES+:LANES];
      wire [LANES-1:0] picked_held_par = pack_par_reg[(2*k+pick)*LANES+:LANES];
      wire [LANES-1:0] write_par = use_stage ? stage_par_reg[k*LANES+:LANES] : use_lane3 ? picked_next_par : use_close ? picked_filled_par : picked_held_par;
      wire [GROUP_W-1:0] picked_group = use_lane3 ? fe_seq[GROUP_W+1:2] : use_close ? cur_seq_reg[GROUP_W+1:2] : pend_group_reg;
      wire write_any = use_stage | use_lane3 | use_close | use_pend;
      wire read_pick = ~want[0];
      wire read_go = ~write_any & (want != 2'b00);
      wire [GROUP_W-1:0] read_group = (read_pick ? behind[1] : behind[0]) ? fseq_next_reg[GROUP_W+1:2] : fseq_reg[GROUP_W+1:2];

      assign pend_written[2*k] = use_pend & ~pick;
      assign pend_written[2*k+1] = use_pend & pick;

      // writes win the port, the reader takes the idle cycles
      assign ring_wr_valid[k] = write_any;
      assign ring_wr_addr[k*RING_ADDR_W+:RING_ADDR_W] = use_stage ? stage_addr_reg[k*RING_ADDR_W+:RING_ADDR_W] : {pick, picked_group};
      assign ring_wr_data[k*WORD_W+:WORD_W] = use_stage ? stage_word_reg[k*WORD_W+:WORD_W] : use_lane3 ? picked_next : use_close ? picked_filled : picked_held;

      // a sample that lost its parity on the way poisons the ring word it is written into
      assign ring_wr_bad[k] = lane_parity(ring_wr_data[k*WORD_W+:WORD_W]) != write_par;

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
          stage_par_reg[k*LANES+:LANES] <= filled_par_all[(2*k+!close_pick)*LANES+:LANES];
          stage_addr_reg[k*RING_ADDR_W+:RING_ADDR_W] <= {!close_pick, cur_seq_reg[GROUP_W+1:2]};
        end
      end

      assign read_grant[2*k] = read_go & ~read_pick;
      assign read_grant[2*k+1] = read_go & read_pick;
      assign ring_rd_valid[k] = read_go;
      assign ring_rd_addr[k*RING_ADDR_W+:RING_ADDR_W] = {read_pick, read_group};

      // responses return to the channel that asked two cycles earlier
      assign buf_fill[2*k] = ring_rsp_valid[k] & ~lane_s2_reg[k];
      assign buf_fill[2*k+1] = ring_rsp_valid[k] & lane_s2_reg[k];
      assign buf_fill_data[2*k*WORD_W+:WORD_W] = ring_rsp_data[k*WORD_W+:WORD_W];
      assign buf_fill_data[(2*k+1)*WORD_W+:WORD_W] = ring_rsp_data[k*WORD_W+:WORD_W];
      assign buf_fill_ue[2*k] = ring_rsp_ue[k] | ring_rsp_poison[k];
      assign buf_fill_ue[2*k+1] = ring_rsp_ue[k] | ring_rsp_poison[k];

      always @(posedge clk) begin
        lane_s1_reg[k] <= read_pick;
        lane_s2_reg[k] <= lane_s1_reg[k];
      end
    end
  endgenerate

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
      .rsp_poison(ring_rsp_poison)
  );

  // queue
  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_reg  <= 2'd0;
      queue_first_reg  <= 1'b0;
      queue_second_reg <= 1'b0;
    end else begin
      case ({
        push, pop
      })
        2'b10: begin
          queue_count_reg <= queue_count_reg + 2'd1;
          if (queue_count_reg == 2'd0) queue_first_reg <= trig_slot;
          else queue_second_reg <= trig_slot;
        end
        2'b01: begin
          queue_count_reg <= queue_count_reg - 2'd1;
          queue_first_reg <= queue_second_reg;
        end
        2'b11: begin
          if (queue_count_reg == 2'd1) queue_first_reg <= trig_slot;
          else begin
            queue_first_reg  <= queue_second_reg;
            queue_second_reg <= trig_slot;
          end
        end
        default: ;
      endcase
    end
  end

  // watchdog padding marks every queued window that ends after the closed frame, a window
  // padded once is complete and keeps its padding
  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_pad
      wire [SEQ_W-1:0] window_end = slot_ws[s] + {{(SEQ_W - LENGTH_W) {1'b0}}, slot_w[s]} - 1'b1;
      wire queued = (queue_count_reg != 2'd0 && queue_first_reg == s) || (queue_count_reg == 2'd2 && queue_second_reg == s);

      always @(posedge clk) begin
        if (!rst_n) begin
          pad_valid_reg[s] <= 1'b0;
          pad_seq_reg[s]   <= {SEQ_W{1'b0}};
        end else if (push && trig_slot == s) begin
          pad_valid_reg[s] <= wd_close & seq_before(cur_seq_reg, window_end);
          pad_seq_reg[s]   <= cur_seq_reg;
        end else if (wd_close && queued && !pad_valid_reg[s] && seq_before(
                cur_seq_reg, window_end
            )) begin
          pad_valid_reg[s] <= 1'b1;
          pad_seq_reg[s]   <= cur_seq_reg;
        end
      end
    end
  endgenerate

  // pause rule
  wire [SEQ_W-1:0] current_age = cur_seq_reg - fseq_reg;
  wire [SEQ_W-1:0] queued_age = cur_seq_reg - slot_ws[queue_second_reg];
  wire [LENGTH_W:0] queued_budget = AGE_QUEUED_BUDGET - {1'b0, remain_reg};
  wire current_young = current_age < AGE_CURRENT_MAX;
  wire queued_young = (queue_count_reg != 2'd2) ||
                      (queued_age < {{(SEQ_W - LENGTH_W - 1) {1'b0}}, queued_budget});

  // readout
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg    <= 1'b0;
      slot_reg      <= 1'b0;
      frame_reg     <= {FRAME_W{1'b0}};
      chan_reg      <= 4'd0;
      buf_valid_reg <= {CHANNELS{1'b0}};
      req_reg       <= {CHANNELS{1'b0}};
      pause_ok_reg  <= 1'b0;
    end else begin
      if (ev_start) begin
        active_reg    <= 1'b1;
        slot_reg      <= head;
        frame_reg     <= {FRAME_W{1'b0}};
        chan_reg      <= 4'd0;
        buf_valid_reg <= {CHANNELS{1'b0}};
        req_reg       <= {CHANNELS{1'b1}};
      end else begin
        buf_valid_reg <= (buf_valid_reg & ~((emit & word_done) ? chan_bit : {CHANNELS{1'b0}})) | buf_fill;
        req_reg <= (req_reg & ~read_grant) | ((emit & word_done) ? chan_bit : {CHANNELS{1'b0}});
        if (emit) begin
          chan_reg <= chan_reg + 4'd1;
          if (chan_reg == 4'd15) frame_reg <= frame_reg + 1'b1;
          if (last_sample) active_reg <= 1'b0;
        end
      end

      // the pause may hold the readout only while every queued frame stays young enough
      pause_ok_reg <= current_young && queued_young;
    end
  end

  always @(posedge clk) begin
    if (ev_start) begin
      last_frame_reg <= slot_w[head][FRAME_W-1:0] - 1'b1;
      remain_reg     <= slot_w[head];
      fseq_reg       <= slot_ws[head];
      fseq_next_reg  <= slot_ws[head] + 1'b1;
    end else if (emit && chan_reg == 4'd15) begin
      remain_reg    <= remain_reg - 1'b1;
      fseq_reg      <= fseq_next_reg;
      fseq_next_reg <= fseq_next_reg + 1'b1;
    end
  end

  // staging checks, registered before they are counted
  reg [MACROS-1:0] write_bad_reg;
  reg [MACROS*RING_ADDR_W-1:0] write_addr_reg;
  reg read_bad_reg;
  reg [5:0] read_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_bad_reg <= {MACROS{1'b0}};
      read_bad_reg  <= 1'b0;
    end else begin
      write_bad_reg <= ring_wr_valid & ring_wr_bad;
      read_bad_reg  <= emit & (^buf_sample != buf_par_reg[{chan_reg, lane}]);
    end
  end

  always @(posedge clk) begin
    write_addr_reg <= ring_wr_addr;
    read_addr_reg  <= {chan_reg, lane};
  end

  integer c;
  always @(posedge clk) begin
    for (c = 0; c < CHANNELS; c = c + 1) begin
      if (buf_fill[c]) begin
        buf_data_reg[c*WORD_W+:WORD_W] <= buf_fill_data[c*WORD_W+:WORD_W];
        buf_par_reg[c*LANES+:LANES] <= lane_parity(buf_fill_data[c*WORD_W+:WORD_W]);
        buf_ue_reg[c] <= buf_fill_ue[c];
      end
    end
  end

  // output stage
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_first_reg <= 1'b0;
      out_last_reg  <= 1'b0;
    end else begin
      out_valid_reg <= emit;
      out_first_reg <= emit & (frame_reg == {FRAME_W{1'b0}}) & (chan_reg == 4'd0);
      out_last_reg  <= finish;
    end
  end

  always @(posedge clk) begin
    out_channel_reg <= chan_reg;
    out_sample_reg  <= buf_sample;
    out_frame_reg   <= frame_reg;
    out_slot_reg    <= slot_reg;
    out_ue_reg      <= buf_ue_reg[chan_reg] | (^buf_sample != buf_par_reg[{chan_reg, lane}]);
  end

  assign rd_valid = out_valid_reg;
  assign rd_channel = out_channel_reg;
  assign rd_sample = out_sample_reg;
  assign rd_frame = out_frame_reg;
  assign rd_first = out_first_reg;
  assign rd_last = out_last_reg;
  assign rd_slot = out_slot_reg;
  assign rd_ue = out_ue_reg;
  assign rd_active = active_reg | out_valid_reg;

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
      .write_bad(write_bad_reg),
      .write_addr(write_addr_reg),
      .read_bad(read_bad_reg),
      .read_addr(read_addr_reg),
      .ring_scrub_en(ring_scrub_en),
      .ring_scrub_tick(ring_scrub_tick),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost)
  );

endmodule
