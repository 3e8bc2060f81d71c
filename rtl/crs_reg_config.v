`include "crs_defs.vh"

module crs_reg_config #(
    parameter CFG_WORDS = 20
) (
    input clk,
    input rst_n,

    // register writes
    input        wr_do,
    input [ 6:0] wr_word,
    input [31:0] wr_data,
    input [31:0] wr_mask,

    // commit
    input        commit_request,
    input        boundary,
    input  [1:0] bank_bad,
    output [1:0] commit_value,
    output       commit_apply,
    output       commit_refuse,
    output [7:0] generation_value,

    // shadow and active words, word 0 in the lowest bits
    output [CFG_WORDS*32-1:0] shadow_words,
    output [CFG_WORDS*32-1:0] active_words,

    // active configuration
    output [     11:0] cfg_w,
    output [     10:0] cfg_p,
    output [     15:0] cfg_holdoff,
    output [      4:0] cfg_coinc_count,
    output [     15:0] cfg_coinc_window,
    output [      3:0] cfg_hp_shift,
    output [      3:0] cfg_ms_shift,
    output [     31:0] cfg_ms_min,
    output [     23:0] cfg_watchdog,
    output             cfg_bank_sel,
    output [     23:0] cfg_lowconf,
    output [16*12-1:0] cfg_gain,
    output [ 16*8-1:0] cfg_thresh,

    // front-end settings of the shadow set, for frames that may start after the apply
    output [      3:0] shadow_hp_shift,
    output [      3:0] shadow_ms_shift,
    output [     31:0] shadow_ms_min,
    output [16*12-1:0] shadow_gain,
    output             shadow_write,

    // corrections, two per word and then commit and generation
    output [2*CFG_WORDS+1:0] fix
);

  // configuration set, one word per shadow address from 0x040, word 7 is a hole
  localparam [6:0] REG_SHADOW = 7'h10;
  localparam CFG_HOLE = 7;
  localparam CFG_WINDOW = 0;
  localparam CFG_HOLDOFF = 1;
  localparam CFG_COINC = 2;
  localparam CFG_FILTER = 3;
  localparam CFG_MS_MIN = 4;
  localparam CFG_WATCHDOG = 5;
  localparam CFG_CLASSIFY = 6;
  localparam CFG_GAIN = 8;
  localparam CFG_THRESH = 16;
  localparam FIX_COMMIT = 2 * CFG_WORDS;
  localparam FIX_GENERATION = 2 * CFG_WORDS + 1;

  function [31:0] cfg_mask;
    input integer index;
    begin
      case (index)
        CFG_WINDOW:   cfg_mask = 32'h07FF0FFF;
        CFG_HOLDOFF:  cfg_mask = 32'h0000FFFF;
        CFG_COINC:    cfg_mask = 32'hFFFF001F;
        CFG_FILTER:   cfg_mask = 32'h00000F0F;
        CFG_MS_MIN:   cfg_mask = 32'hFFFFFFFF;
        CFG_WATCHDOG: cfg_mask = 32'h00FFFFFF;
        CFG_CLASSIFY: cfg_mask = 32'hFFFFFF01;
        CFG_HOLE:     cfg_mask = 32'h00000000;
        default:      cfg_mask = (index < CFG_THRESH) ? 32'h0FFF0FFF : 32'hFFFFFFFF;
      endcase
    end
  endfunction

  function [31:0] cfg_reset;
    input integer index;
    begin
      case (index)
        CFG_WINDOW:   cfg_reset = 32'h01000400;
        CFG_HOLDOFF:  cfg_reset = 32'h00000400;
        CFG_COINC:    cfg_reset = 32'h00400002;
        CFG_FILTER:   cfg_reset = `CRS_FILTER_RESET;
        CFG_MS_MIN:   cfg_reset = `CRS_MS_MIN_RESET;
        CFG_WATCHDOG: cfg_reset = 32'h00004000;
        CFG_CLASSIFY: cfg_reset = 32'h00000000;
        CFG_HOLE:     cfg_reset = 32'h00000000;
        default:      cfg_reset = (index < CFG_THRESH) ? `CRS_GAIN_RESET : 32'h50505050;
      endcase
    end
  endfunction

  // front-end words and the width of their held copies
  function is_front_end;
    input integer index;
    begin
      is_front_end = (index == CFG_FILTER) || (index == CFG_MS_MIN) ||
          ((index >= CFG_GAIN) && (index < CFG_THRESH));
    end
  endfunction

  function integer held_width;
    input integer index;
    begin
      held_width = (index == CFG_FILTER) ? 8 : (index == CFG_MS_MIN) ? 32 : 24;
    end
  endfunction

  // the limits that a commit checks in the shadow set, without the bank
  function fields_valid;
    input [11:0] w;
    input [10:0] p;
    input [4:0] coinc_count;
    input [15:0] coinc_window;
    input [3:0] hp_shift;
    input [3:0] ms_shift;
    begin
      fields_valid = (w >= 12'd256) && (w <= 12'd2048) && (w[4:0] == 5'd0) && (p >= 11'd128) &&
          (p <= 11'd1024) && ({1'b0, p} < w) && (coinc_count >= 5'd1) && (coinc_count <= 5'd16) &&
          (coinc_window != 16'd0) && (hp_shift >= 4'd2) && (ms_shift >= 4'd4);
    end
  endfunction

  wire [31:0] shadow_value [0:CFG_WORDS-1];
  wire [31:0] shadow_next  [0:CFG_WORDS-1];
  wire [31:0] held_value   [0:CFG_WORDS-1];
  wire [31:0] active_value [0:CFG_WORDS-1];
  wire        commit_due;
  wire        commit_valid;
  wire        hold;

  genvar i;

  // configuration set
  generate
    for (i = 0; i < CFG_WORDS; i = i + 1) begin : g_cfg
      if (i == CFG_HOLE) begin : g_hole
        assign shadow_value[i] = 32'd0;
        assign shadow_next[i] = 32'd0;
        assign held_value[i] = 32'd0;
        assign active_value[i] = 32'd0;
        assign fix[2*i] = 1'b0;
        assign fix[2*i+1] = 1'b0;
      end else begin : g_word
        localparam [31:0] MASK = cfg_mask(i);
        wire wr_shadow = wr_do & (wr_word == REG_SHADOW + i);
        wire [31:0] shadow_written = ((shadow_value[i] & ~wr_mask) | (wr_data & wr_mask)) & MASK;
        wire [31:0] shadow_stored;
        wire [31:0] active_stored;
        wire shadow_fix;
        wire held_fix;

        crs_tmr_word #(
            .WIDTH(32),
            .RESET(cfg_reset(i))
        ) u_shadow (
            .clk(clk),
            .rst_n(rst_n),
            .wr_en(wr_shadow),
            .wr_data(shadow_written),
            .value(shadow_stored),
            .fix(shadow_fix)
        );

        assign shadow_value[i] = shadow_stored & MASK;
        assign shadow_next[i]  = wr_shadow ? shadow_written : shadow_value[i];

        // The front-end fields that a commit applies are held from its COMMIT write until it is
        // applied or refused. They load in the cycle of the apply, which still takes the held value.
        if (is_front_end(i)) begin : g_held
          localparam HELD_WIDTH = held_width(i);
          localparam [31:0] RESET_WORD = cfg_reset(i);
          localparam [31:0] HELD_RESET = (i == CFG_FILTER) ?
              {24'd0, RESET_WORD[11:8], RESET_WORD[3:0]} : (i == CFG_MS_MIN) ? RESET_WORD :
              {8'd0, RESET_WORD[27:16], RESET_WORD[11:0]};
          wire [HELD_WIDTH-1:0] held_load;
          wire [HELD_WIDTH-1:0] held_stored;

          if (i == CFG_FILTER) begin : g_filter
            assign held_load = {shadow_next[i][11:8], shadow_next[i][3:0]};
            assign held_value[i] = {20'd0, held_stored[7:4], 4'd0, held_stored[3:0]};
          end else if (i == CFG_MS_MIN) begin : g_ms_min
            assign held_load = shadow_next[i];
            assign held_value[i] = held_stored;
          end else begin : g_gain_pair
            assign held_load = {shadow_next[i][27:16], shadow_next[i][11:0]};
            assign held_value[i] = {4'd0, held_stored[23:12], 4'd0, held_stored[11:0]};
          end

          crs_tmr_word #(
              .WIDTH(HELD_WIDTH),
              .RESET(HELD_RESET[HELD_WIDTH-1:0])
          ) u_held (
              .clk(clk),
              .rst_n(rst_n),
              .wr_en(~hold),
              .wr_data(held_load),
              .value(held_stored),
              .fix(held_fix)
          );
        end else begin : g_direct
          assign held_fix = 1'b0;
          assign held_value[i] = shadow_value[i];
        end

        // one upset reaches one word, so the two share a count
        assign fix[2*i] = shadow_fix | held_fix;

        crs_tmr_word #(
            .WIDTH(32),
            .RESET(cfg_reset(i))
        ) u_active (
            .clk(clk),
            .rst_n(rst_n),
            .wr_en(commit_apply),
            .wr_data(held_value[i]),
            .value(active_stored),
            .fix(fix[2*i+1])
        );

        assign active_value[i] = active_stored & MASK;
      end

      assign shadow_words[32*i+:32] = shadow_value[i];
      assign active_words[32*i+:32] = active_value[i];
    end
  endgenerate

  // The shadow set is checked a cycle ahead, from the value that each word takes next, and held
  // for each bank it selects, because the votes of the wide words and the comparisons leave no
  // time for the apply that the trigger acts on in the same cycle. Only the bank's fault is taken
  // as it is.
  localparam [31:0] RESET_WINDOW = cfg_reset(CFG_WINDOW);
  localparam [31:0] RESET_COINC = cfg_reset(CFG_COINC);
  localparam [31:0] RESET_FILTER = cfg_reset(CFG_FILTER);
  localparam [31:0] RESET_CLASSIFY = cfg_reset(CFG_CLASSIFY);
  localparam [0:0] RESET_FIELDS = fields_valid(
      RESET_WINDOW[11:0],
      RESET_WINDOW[26:16],
      RESET_COINC[4:0],
      RESET_COINC[31:16],
      RESET_FILTER[3:0],
      RESET_FILTER[11:8]
  );
  localparam [1:0] SET_RESET = {
    RESET_FIELDS & RESET_CLASSIFY[0], RESET_FIELDS & ~RESET_CLASSIFY[0]
  };

  // a pending commit checks the shifts it holds
  wire [3:0] hp_shift_next = hold ? held_value[CFG_FILTER][3:0] : shadow_next[CFG_FILTER][3:0];
  wire [3:0] ms_shift_next = hold ? held_value[CFG_FILTER][11:8] : shadow_next[CFG_FILTER][11:8];
  wire set_fields_next = fields_valid(
      shadow_next[CFG_WINDOW][11:0],
      shadow_next[CFG_WINDOW][26:16],
      shadow_next[CFG_COINC][4:0],
      shadow_next[CFG_COINC][31:16],
      hp_shift_next,
      ms_shift_next
  );
  wire set_bank_next = shadow_next[CFG_CLASSIFY][0];
  wire [1:0] set_valid;
  wire set_fix;

  crs_tmr_word #(
      .WIDTH(2),
      .RESET(SET_RESET)
  ) u_set_valid (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({set_fields_next & set_bank_next, set_fields_next & ~set_bank_next}),
      .value(set_valid),
      .fix(set_fix)
  );

  // commit, validated when it is due
  wire commit_fix;

  assign commit_valid = |(set_valid & ~bank_bad);
  assign commit_due = (commit_value[0] | commit_request) & boundary;
  assign commit_apply = commit_due & commit_valid;
  assign commit_refuse = commit_due & ~commit_valid;
  assign hold = commit_value[0] & ~commit_due;

  crs_tmr_word #(
      .WIDTH(2),
      .RESET(2'd0)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(commit_request | commit_due),
      .wr_data({
        commit_refuse | (commit_value[1] & ~commit_request),
        (commit_value[0] | commit_request) & ~commit_due
      }),
      .value(commit_value),
      .fix(commit_fix)
  );

  crs_tmr_word #(
      .WIDTH(8),
      .RESET(8'd0)
  ) u_generation (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(commit_apply),
      .wr_data((generation_value == 8'hff) ? 8'd1 : generation_value + 8'd1),
      .value(generation_value),
      .fix(fix[FIX_GENERATION])
  );

  // the set check shares the commit's correction count
  assign fix[FIX_COMMIT] = commit_fix | set_fix;

  assign cfg_w = active_value[CFG_WINDOW][11:0];
  assign cfg_p = active_value[CFG_WINDOW][26:16];
  assign cfg_holdoff = active_value[CFG_HOLDOFF][15:0];
  assign cfg_coinc_count = active_value[CFG_COINC][4:0];
  assign cfg_coinc_window = active_value[CFG_COINC][31:16];
  assign cfg_hp_shift = active_value[CFG_FILTER][3:0];
  assign cfg_ms_shift = active_value[CFG_FILTER][11:8];
  assign cfg_ms_min = active_value[CFG_MS_MIN];
  assign cfg_watchdog = active_value[CFG_WATCHDOG][23:0];
  assign cfg_bank_sel = active_value[CFG_CLASSIFY][0];
  assign cfg_lowconf = active_value[CFG_CLASSIFY][31:8];

  assign shadow_hp_shift = held_value[CFG_FILTER][3:0];
  assign shadow_ms_shift = held_value[CFG_FILTER][11:8];
  assign shadow_ms_min = held_value[CFG_MS_MIN];

  // A load that leaves the front-end settings as they are changes no alternative, so it is not
  // passed on. Writes held by a commit are passed on in the cycle of its apply or refusal. The
  // hold is applied last to keep the boundary off the comparison.
  wire [CFG_WORDS-1:0] held_changed;

  generate
    for (i = 0; i < CFG_WORDS; i = i + 1) begin : g_changed
      if (is_front_end(i)) begin : g_front_end
        assign held_changed[i] = shadow_next[i] != held_value[i];
      end else begin : g_other
        assign held_changed[i] = 1'b0;
      end
    end
  endgenerate

  assign shadow_write = ~hold & (|held_changed);

  generate
    for (i = 0; i < 8; i = i + 1) begin : g_gain
      assign cfg_gain[24*i+:12] = active_value[CFG_GAIN+i][11:0];
      assign cfg_gain[24*i+12+:12] = active_value[CFG_GAIN+i][27:16];
      assign shadow_gain[24*i+:12] = held_value[CFG_GAIN+i][11:0];
      assign shadow_gain[24*i+12+:12] = held_value[CFG_GAIN+i][27:16];
    end
    for (i = 0; i < 4; i = i + 1) begin : g_thresh
      assign cfg_thresh[32*i+:32] = active_value[CFG_THRESH+i];
    end
  endgenerate

endmodule
