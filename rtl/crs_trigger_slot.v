`include "crs_defs.vh"

module crs_trigger_slot (
    input                      clk,
    input                      rst_n,
    input                      take,
    input                      load,
    input                      free,
    input                      announce,
    input                      hit_valid,
    input                      hit_wd,
    input  [   `CRS_SEQ_W-1:0] hit_seq,
    input                      capture_end,
    input                      clear_pending,
    input  [`CRS_CHANNELS-1:0] channel_bit,
    input                      frame_error_now,
    input                      ue_now,
    input                      first_new,
    input  [              1:0] prior_error_new,
    input  [              1:0] prior_ue_new,
    input                      retrigger_mark,
    input                      capture_new,
    input                      end_new,
    input  [              7:0] flags_new,
    input  [   `CRS_SEQ_W-1:0] ws_new,
    input  [             15:0] ws_high_next_new,
    input  [             47:0] ws_prev_new,
    input  [             47:0] ws_next_new,
    input  [             11:0] w_new,
    input  [              7:0] gen_new,
    input                      bank_new,
    input  [  `CRS_TIME_W-1:0] time_new,
    input  [             10:0] p_new,
    input  [`CRS_CHANNELS-1:0] mask_new,
    input  [             31:0] event_new,
    input  [             23:0] lowconf_new,
    input  [             15:0] bank_id_new,
    input  [              3:0] classes_new,
    input  [              6:0] trees_new,
    output                     taken,
    output                     announced,
    output                     capturing,
    output                     window_end,
    output [`CRS_CHANNELS-1:0] pending,
    output [  `CRS_SLOT_W-1:0] info,
    output                     fix
);

  localparam CHANNELS = `CRS_CHANNELS;
  localparam SEQ_W = `CRS_SEQ_W;
  localparam TIME_W = `CRS_TIME_W;
  localparam PART_W = 8;
  localparam TAKE_W = SEQ_W + 16 + 48 + 48 + 12 + 8 + 1;
  localparam LOAD_W = TIME_W + 11 + CHANNELS + 32 + 24 + 16 + 4 + 7;
  localparam LOAD_PARTS = (LOAD_W + PART_W - 1) / PART_W;
  localparam PENDING_PARTS = CHANNELS / 4;
  localparam STATUS_WORDS = 5;
  localparam PRIOR_WORDS = 5;
  localparam WORDS = STATUS_WORDS + PENDING_PARTS + 1 + PRIOR_WORDS + TAKE_W + LOAD_PARTS;

  // voted fields
  wire                fresh;
  wire                from_first;
  wire [         1:0] prior_error_both;
  wire [         1:0] prior_ue_both;
  wire [   SEQ_W-1:0] ws;
  wire [        15:0] ws_high_next;
  wire [        47:0] ws_prev;
  wire [        47:0] ws_next;
  wire [        11:0] window_w;
  wire [         7:0] generation;
  wire                bank;
  wire [  TIME_W-1:0] trigger_time;
  wire [        10:0] window_p;
  wire [CHANNELS-1:0] mask;
  wire [         7:0] flags;
  wire [        31:0] event_number;
  wire [        23:0] lowconf;
  wire [        15:0] bank_id;
  wire [         3:0] classes;
  wire [         6:0] trees;
  wire [   WORDS-1:0] word_fix;

  // the age test of crs_trigger
  function age_below;
    input [SEQ_W-1:0] seq;
    input [SEQ_W-1:0] start;
    input [15:0] start_high_next;
    input [15:0] limit;
    reg [16:0] low;
    begin
      low = {1'b0, seq[15:0]} - {1'b0, start[15:0]};
      age_below = (seq[31:16] == (low[16] ? start_high_next : start[31:16])) && (low[15:0] < limit);
    end
  endfunction

  // window position
  wire [15:0] w_limit = {4'd0, window_w};
  wire in_window = age_below(hit_seq, ws, ws_high_next, w_limit);
  wire at_end = !age_below(hit_seq, ws_prev[31:0], ws_prev[47:32], w_limit);
  wire closed_in_window = age_below(hit_seq, ws_next[31:0], ws_next[47:32], w_limit);
  wire wd_stop = hit_wd && capturing;
  wire prior_error = from_first ? prior_error_both[1] : prior_error_both[0];
  wire prior_ue = from_first ? prior_ue_both[1] : prior_ue_both[0];

  // next status, written as whole words every cycle
  reg taken_next;
  reg announced_next;
  reg capturing_next;
  reg window_end_next;
  reg fresh_next;
  reg [CHANNELS-1:0] pending_next;
  reg [7:0] flags_next;

  always @(*) begin
    taken_next      = taken;
    announced_next  = announced;
    capturing_next  = capturing;
    window_end_next = window_end;
    fresh_next      = fresh;
    pending_next    = pending;
    flags_next      = flags;
    if (take) begin
      taken_next      = 1'b1;
      announced_next  = 1'b0;
      capturing_next  = capture_new;
      window_end_next = end_new;
      fresh_next      = 1'b1;
      pending_next    = {CHANNELS{1'b1}};
      flags_next      = flags_new;
    end else if (free) begin
      fresh_next     = 1'b0;
      taken_next     = 1'b0;
      announced_next = 1'b0;
      capturing_next = 1'b0;
      pending_next   = {CHANNELS{1'b0}};
    end else if (taken) begin
      if (announce) announced_next = 1'b1;
      if (hit_valid) window_end_next = at_end;
      fresh_next = 1'b0;
      if (fresh && prior_error) flags_next[`CRS_SFLAG_FRAME_ERR] = 1'b1;
      if (fresh && prior_ue) flags_next[`CRS_SFLAG_FE_UE] = 1'b1;
      if (wd_stop || capture_end) capturing_next = 1'b0;
      if (clear_pending) pending_next = pending & ~channel_bit;
      if (wd_stop) flags_next[`CRS_SFLAG_WATCHDOG] = 1'b1;
      // frames after a watchdog close reuse the numbers of the padded ones, so only a capturing
      // slot takes these flags
      if (capturing && frame_error_now && (hit_wd ? in_window : closed_in_window))
        flags_next[`CRS_SFLAG_FRAME_ERR] = 1'b1;
      if (capturing && ue_now && in_window) flags_next[`CRS_SFLAG_FE_UE] = 1'b1;
      if (retrigger_mark) flags_next[`CRS_SFLAG_RETRIGGER] = 1'b1;
    end
  end

  // The parity tree and the copy select of a wide word take a third of the cycle, so the status
  // bits and the window fields, which the capture and the flags read through long subtractions,
  // are voted one bit to a word.
  wire [STATUS_WORDS-1:0] status_next = {
    fresh_next, window_end_next, announced_next, capturing_next, taken_next
  };
  wire [STATUS_WORDS-1:0] status;

  assign {fresh, window_end, announced, capturing, taken} = status;

  wire [TAKE_W-1:0] take_new = {
    bank_new, gen_new, w_new, ws_next_new, ws_prev_new, ws_high_next_new, ws_new
  };
  wire [TAKE_W-1:0] take_value;

  assign {bank, generation, window_w, ws_next, ws_prev, ws_high_next, ws} = take_value;

  wire [LOAD_W-1:0] load_new = {
    trees_new, classes_new, bank_id_new, lowconf_new, event_new, mask_new, p_new, time_new
  };
  wire [LOAD_W-1:0] load_value;

  assign {trees, classes, bank_id, lowconf, event_number, mask, window_p, trigger_time} = load_value;

  genvar i;
  generate
    // status bits, rewritten every cycle
    for (i = 0; i < STATUS_WORDS; i = i + 1) begin : g_status
      crs_tmr_word #(
          .WIDTH(1),
          .RESET(1'b0)
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(status_next[i]),
          .value(status[i]),
          .fix(word_fix[i])
      );
    end

    for (i = 0; i < PENDING_PARTS; i = i + 1) begin : g_pending
      crs_tmr_word #(
          .WIDTH(4),
          .RESET(4'd0)
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(pending_next[4*i+:4]),
          .value(pending[4*i+:4]),
          .fix(word_fix[STATUS_WORDS+i])
      );
    end

    // window fields, written at the take
    for (i = 0; i < TAKE_W; i = i + 1) begin : g_take
      crs_tmr_word #(
          .WIDTH(1),
          .RESET(1'b0)
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(take),
          .wr_data(take_new[i]),
          .value(take_value[i]),
          .fix(word_fix[STATUS_WORDS+PENDING_PARTS+1+PRIOR_WORDS+i])
      );
    end

    // record fields, written a cycle after the take
    for (i = 0; i < LOAD_PARTS; i = i + 1) begin : g_load
      localparam LOW = PART_W * i;
      localparam WIDTH = (LOAD_W - LOW < PART_W) ? LOAD_W - LOW : PART_W;

      crs_tmr_word #(
          .WIDTH(WIDTH),
          .RESET({WIDTH{1'b0}})
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(load),
          .wr_data(load_new[LOW+:WIDTH]),
          .value(load_value[LOW+:WIDTH]),
          .fix(word_fix[STATUS_WORDS+PENDING_PARTS+1+PRIOR_WORDS+TAKE_W+i])
      );
    end
  endgenerate

  crs_tmr_word #(
      .WIDTH(8),
      .RESET(8'd0)
  ) u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(flags_next),
      .value(flags),
      .fix(word_fix[STATUS_WORDS+PENDING_PARTS])
  );

  // errors before the take that fall in the window, from either window start
  wire [PRIOR_WORDS-1:0] prior_new = {first_new, prior_ue_new, prior_error_new};
  wire [PRIOR_WORDS-1:0] prior;

  assign {from_first, prior_ue_both, prior_error_both} = prior;

  generate
    for (i = 0; i < PRIOR_WORDS; i = i + 1) begin : g_prior
      crs_tmr_word #(
          .WIDTH(1),
          .RESET(1'b0)
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(take),
          .wr_data(prior_new[i]),
          .value(prior[i]),
          .fix(word_fix[STATUS_WORDS+PENDING_PARTS+1+i])
      );
    end
  endgenerate

  assign fix = |word_fix;

  // slot information
  assign info[`CRS_SLOT_VALID] = taken;
  assign info[`CRS_SLOT_CAPTURING] = capturing;
  assign info[`CRS_SLOT_BANK] = bank;
  assign info[`CRS_SLOT_TIME_MSB:`CRS_SLOT_TIME_LSB] = trigger_time;
  assign info[`CRS_SLOT_WS_MSB:`CRS_SLOT_WS_LSB] = ws;
  assign info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB] = window_w;
  assign info[`CRS_SLOT_P_MSB:`CRS_SLOT_P_LSB] = window_p;
  assign info[`CRS_SLOT_GEN_MSB:`CRS_SLOT_GEN_LSB] = generation;
  assign info[`CRS_SLOT_HIT_MSB:`CRS_SLOT_HIT_LSB] = mask;
  assign info[`CRS_SLOT_FLAGS_MSB:`CRS_SLOT_FLAGS_LSB] = flags;
  assign info[`CRS_SLOT_EVENT_MSB:`CRS_SLOT_EVENT_LSB] = event_number;
  assign info[`CRS_SLOT_LOWCONF_MSB:`CRS_SLOT_LOWCONF_LSB] = lowconf;
  assign info[`CRS_SLOT_BANK_ID_MSB:`CRS_SLOT_BANK_ID_LSB] = bank_id;
  assign info[`CRS_SLOT_CLASSES_MSB:`CRS_SLOT_CLASSES_LSB] = classes;
  assign info[`CRS_SLOT_TREES_MSB:`CRS_SLOT_TREES_LSB] = trees;

endmodule
