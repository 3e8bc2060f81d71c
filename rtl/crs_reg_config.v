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
        CFG_FILTER:   cfg_reset = 32'h00000C0A;
        CFG_MS_MIN:   cfg_reset = 32'h00000100;
        CFG_WATCHDOG: cfg_reset = 32'h00004000;
        CFG_CLASSIFY: cfg_reset = 32'h00000000;
        CFG_HOLE:     cfg_reset = 32'h00000000;
        default:      cfg_reset = (index < CFG_THRESH) ? 32'h04000400 : 32'h50505050;
      endcase
    end
  endfunction

  wire [31:0] shadow_value        [0:CFG_WORDS-1];
  wire [31:0] active_value        [0:CFG_WORDS-1];
  wire        commit_due;
  wire        commit_valid;
  wire [11:0] shadow_w;
  wire [10:0] shadow_p;
  wire [ 4:0] shadow_coinc_count;
  wire [15:0] shadow_coinc_window;
  wire [ 3:0] shadow_hp_shift;
  wire [ 3:0] shadow_ms_shift;
  wire        shadow_bank_sel;

  genvar i;

  // configuration set
  assign shadow_w = shadow_value[CFG_WINDOW][11:0];
  assign shadow_p = shadow_value[CFG_WINDOW][26:16];
  assign shadow_coinc_count = shadow_value[CFG_COINC][4:0];
  assign shadow_coinc_window = shadow_value[CFG_COINC][31:16];
  assign shadow_hp_shift = shadow_value[CFG_FILTER][3:0];
  assign shadow_ms_shift = shadow_value[CFG_FILTER][11:8];
  assign shadow_bank_sel = shadow_value[CFG_CLASSIFY][0];

  generate
    for (i = 0; i < CFG_WORDS; i = i + 1) begin : g_cfg
      if (i == CFG_HOLE) begin : g_hole
        assign shadow_value[i] = 32'd0;
        assign active_value[i] = 32'd0;
        assign fix[2*i] = 1'b0;
        assign fix[2*i+1] = 1'b0;
      end else begin : g_word
        localparam [31:0] MASK = cfg_mask(i);
        wire wr_shadow = wr_do & (wr_word == REG_SHADOW + i);
        wire [31:0] shadow_stored;
        wire [31:0] active_stored;

        crs_tmr_word #(
            .WIDTH(32),
            .RESET(cfg_reset(i))
        ) u_shadow (
            .clk(clk),
            .rst_n(rst_n),
            .wr_en(wr_shadow),
            .wr_data(((shadow_value[i] & ~wr_mask) | (wr_data & wr_mask)) & MASK),
            .value(shadow_stored),
            .fix(fix[2*i])
        );

        crs_tmr_word #(
            .WIDTH(32),
            .RESET(cfg_reset(i))
        ) u_active (
            .clk(clk),
            .rst_n(rst_n),
            .wr_en(commit_apply),
            .wr_data(shadow_value[i]),
            .value(active_stored),
            .fix(fix[2*i+1])
        );

        assign shadow_value[i] = shadow_stored & MASK;
        assign active_value[i] = active_stored & MASK;
      end

      assign shadow_words[32*i+:32] = shadow_value[i];
      assign active_words[32*i+:32] = active_value[i];
    end
  endgenerate

  // commit, validated when it is due
  assign commit_valid = (shadow_w >= 12'd256) & (shadow_w <= 12'd2048) & (shadow_w[4:0] == 5'd0) &
      (shadow_p >= 11'd128) & (shadow_p <= 11'd1024) & ({1'b0, shadow_p} < shadow_w) &
      (shadow_coinc_count >= 5'd1) & (shadow_coinc_count <= 5'd16) &
      (shadow_coinc_window != 16'd0) & (shadow_hp_shift >= 4'd2) & (shadow_ms_shift >= 4'd4) &
      ~bank_bad[shadow_bank_sel];
  assign commit_due = (commit_value[0] | commit_request) & boundary;
  assign commit_apply = commit_due & commit_valid;
  assign commit_refuse = commit_due & ~commit_valid;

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
      .fix(fix[FIX_COMMIT])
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

  generate
    for (i = 0; i < 8; i = i + 1) begin : g_gain
      assign cfg_gain[24*i+:12] = active_value[CFG_GAIN+i][11:0];
      assign cfg_gain[24*i+12+:12] = active_value[CFG_GAIN+i][27:16];
    end
    for (i = 0; i < 4; i = i + 1) begin : g_thresh
      assign cfg_thresh[32*i+:32] = active_value[CFG_THRESH+i];
    end
  endgenerate

endmodule
