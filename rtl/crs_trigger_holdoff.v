`include "crs_defs.vh"

module crs_trigger_holdoff (
    input                   clk,
    input                   rst_n,
    input                   hit_valid,
    input                   hit_frame_start,
    input  [`CRS_SEQ_W-1:0] hit_seq,
    input  [          15:0] seq_high_next,
    input  [`CRS_SEQ_W-1:0] seq_prev,
    input  [          15:0] seq_prev_high_next,
    input                   first,
    input                   trigger,
    input  [`CRS_SEQ_W-1:0] cand_t0,
    input  [          15:0] cand_t0_high_next,
    input  [`CRS_SEQ_W-1:0] cand_t0_prev,
    input  [          15:0] cand_t0_prev_high_next,
    input  [          15:0] holdoff,
    input  [          10:0] window_p,
    input                   cfg_apply,
    input                   cfg_commit,
    input                   trig_en_cancel,
    input                   capture_drop,
    input                   check_fail,
    output                  check_bad,
    output                  in_holdoff,
    output                  settle_done,
    output                  settings_hold,
    output [           4:0] settings_lag
);

  localparam SEQ_W = `CRS_SEQ_W;
  localparam SETTLE_W = 12;
  localparam [SETTLE_W-1:0] SETTLE_MAX = {SETTLE_W{1'b1}};
  localparam LAG_W = 5;

  // A frame whose first word was at the ADC port by the cycle of a COMMIT write, of a CTRL write
  // that cancels the candidate by clearing TRIG_EN, or of a DROP_DESC that stops a capture, is not
  // counted after the apply. Its start reaches the hit stage up to this many cycles after the
  // cfg_commit pulse, the cancel or the cycle after the drop.
  localparam [LAG_W-1:0] COMMIT_LAG = 5'd24;
  localparam [LAG_W-1:0] CANCEL_LAG = 5'd23;
  localparam [LAG_W-1:0] DROP_LAG = 5'd24;
  // a frame start leaves the front end's input line this many cycles ahead of the hit stage
  localparam [LAG_W-1:0] LINE_LEAD = 5'd9;

  // An age, the sequence number less a start modulo 2^32, is compared with a 16-bit limit in
  // halves. The upper half of the age is zero when the sequence's upper half equals the start's,
  // or the start's plus one where the lower half borrows, and that sum is registered with the
  // start. An age plus one is an age from the start less one, which is registered too.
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

  // frames before the boundary or the commit
  reg                 drop_reg;
  reg  [   LAG_W-1:0] lag_reg;
  reg  [   LAG_W-1:0] skip_reg;
  reg  [   LAG_W-1:0] line_skip_reg;
  reg  [SETTLE_W-1:0] settle_reg;

  // The drop is taken a cycle late, off the capture's drop decision. Its boundary cannot apply
  // before the cycle after the drop, when the slot's capturing bit has cleared.
  wire [   LAG_W-1:0] lag_event = drop_reg ? DROP_LAG : cfg_commit ? COMMIT_LAG :
                                  trig_en_cancel ? CANCEL_LAG : {LAG_W{1'b0}};
  wire [   LAG_W-1:0] lag_left = lag_reg - {{(LAG_W - 1) {1'b0}}, lag_reg != {LAG_W{1'b0}}};
  wire [   LAG_W-1:0] lag_next = (lag_event > lag_left) ? lag_event : lag_left;
  wire [   LAG_W-1:0] line_skip_next = (lag_next > LINE_LEAD) ? lag_next - LINE_LEAD : {LAG_W{1'b0}};

  // A boundary made at the hit stage was placed at a word that reached the port 25 cycles earlier,
  // so a frame start in the apply cycle itself already follows it and counts when no lag is open.
  wire frame_now = hit_valid && hit_frame_start;
  wire apply_frame = frame_now && lag_reg == {LAG_W{1'b0}} && lag_event == {LAG_W{1'b0}};

  // the word that starts a frame already counts that frame, so a whole frame is allowed or not
  wire settle_count = frame_now && settle_reg != SETTLE_MAX && skip_reg == {LAG_W{1'b0}};
  wire [SETTLE_W-1:0] settle_now = settle_reg + {{(SETTLE_W - 1) {1'b0}}, settle_count};

  assign settings_hold = line_skip_reg != {LAG_W{1'b0}};
  assign settings_lag  = lag_next;

  // A failed check restarts the count of frames after an apply, so no trigger is taken for P
  // frames, and ends the hold-off. Both already hold for the word in the hit stage in the cycle
  // of the failure, which is the first word that the check turns away.
  wire [LAG_W-1:0] skip_left = skip_reg - {{(LAG_W - 1) {1'b0}}, skip_reg != {LAG_W{1'b0}}};
  wire [LAG_W-1:0] line_skip_left = line_skip_reg -
      {{(LAG_W - 1) {1'b0}}, line_skip_reg != {LAG_W{1'b0}}};
  wire [SETTLE_W-1:0] settle_apply = {{(SETTLE_W - 1) {1'b0}}, apply_frame & ~check_fail};
  wire [SETTLE_W-1:0] settle_run = check_fail ? {SETTLE_W{1'b0}} : settle_now;
  assign settle_done = settle_run >= {1'b0, window_p};

  wire count_parity_apply = (^lag_next) ^ (^line_skip_next) ^ (^settle_apply);
  wire count_parity_run = (^skip_left) ^ (^line_skip_left) ^ (^settle_run);

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_reg      <= 1'b0;
      lag_reg       <= {LAG_W{1'b0}};
      skip_reg      <= {LAG_W{1'b0}};
      line_skip_reg <= {LAG_W{1'b0}};
      settle_reg    <= {SETTLE_W{1'b0}};
    end else begin
      drop_reg <= capture_drop;
      lag_reg  <= lag_next;

      if (cfg_apply) begin
        skip_reg      <= lag_next;
        line_skip_reg <= line_skip_next;
        settle_reg    <= settle_apply;
      end else begin
        skip_reg      <= skip_left;
        line_skip_reg <= line_skip_left;
        settle_reg    <= settle_run;
      end
    end
  end

  // hold-off of the latest trigger
  reg             hold_valid_reg;
  reg [SEQ_W-1:0] hold_t0_reg;
  reg [     15:0] hold_t0_high_next_reg;
  reg [SEQ_W-1:0] hold_t0_prev_reg;
  reg [     15:0] hold_t0_prev_high_next_reg;
  reg [     15:0] hold_len_reg;
  reg             hold_same_reg;
  reg             hold_next_reg;

  // compared a word ahead, for the next word in this frame and in the next one
  wire hold_same_new = first ? (holdoff != 16'd0) :
      age_below(hit_seq, cand_t0, cand_t0_high_next, holdoff);
  wire hold_next_new = first ? (holdoff > 16'd1) :
      age_below(hit_seq, cand_t0_prev, cand_t0_prev_high_next, holdoff);
  wire hold_same_kept = age_below(hit_seq, hold_t0_reg, hold_t0_high_next_reg, hold_len_reg);
  wire hold_next_kept = age_below(hit_seq, hold_t0_prev_reg, hold_t0_prev_high_next_reg,
                                  hold_len_reg);

  assign in_holdoff = hold_valid_reg && !check_fail &&
      (hit_frame_start ? hold_next_reg : hold_same_reg);

  wire hold_valid_kept = hold_valid_reg && !check_fail && !(hit_valid && !in_holdoff);
  wire hold_same_next = hit_valid ? (trigger ? hold_same_new : hold_same_kept) : hold_same_reg;
  wire hold_next_next = hit_valid ? (trigger ? hold_next_new : hold_next_kept) : hold_next_reg;
  wire hold_parity_new = ~^{first ? hit_seq : cand_t0, first ? seq_high_next : cand_t0_high_next,
      first ? seq_prev : cand_t0_prev, first ? seq_prev_high_next : cand_t0_prev_high_next, holdoff};
  wire hold_parity_kept = hold_valid_kept ^ (^{hold_t0_reg, hold_t0_high_next_reg,
      hold_t0_prev_reg, hold_t0_prev_high_next_reg, hold_len_reg});

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg             <= 1'b0;
      hold_t0_reg                <= {SEQ_W{1'b0}};
      hold_t0_high_next_reg      <= 16'd1;
      hold_t0_prev_reg           <= {SEQ_W{1'b1}};
      hold_t0_prev_high_next_reg <= 16'd0;
      hold_len_reg               <= 16'd0;
      hold_same_reg              <= 1'b0;
      hold_next_reg              <= 1'b0;
    end else begin
      if (hit_valid) begin
        hold_same_reg <= trigger ? hold_same_new : hold_same_kept;
        hold_next_reg <= trigger ? hold_next_new : hold_next_kept;
      end

      if (trigger) begin
        hold_valid_reg             <= 1'b1;
        hold_t0_reg                <= first ? hit_seq : cand_t0;
        hold_t0_high_next_reg      <= first ? seq_high_next : cand_t0_high_next;
        hold_t0_prev_reg           <= first ? seq_prev : cand_t0_prev;
        hold_t0_prev_high_next_reg <= first ? seq_prev_high_next : cand_t0_prev_high_next;
        hold_len_reg               <= holdoff;
      end else if (check_fail || (hit_valid && hold_valid_reg && !in_holdoff)) begin
        hold_valid_reg <= 1'b0;
      end
    end
  end

  // One parity bit over the counts after an apply and one over the hold-off, each formed from
  // the value the registers take next.
  reg count_parity_reg;
  reg hold_parity_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_parity_reg <= 1'b0;
      hold_parity_reg  <= ^{16'd1, {SEQ_W{1'b1}}};
    end else begin
      count_parity_reg <= capture_drop ^ (^lag_next) ^ (cfg_apply ? count_parity_apply : count_parity_run);
      hold_parity_reg <= hold_same_next ^ hold_next_next ^
          (trigger ? hold_parity_new : hold_parity_kept);
    end
  end

  assign check_bad = ((^{drop_reg, lag_reg, skip_reg, line_skip_reg, settle_reg}) != count_parity_reg) |
      ((^{hold_valid_reg, hold_t0_reg, hold_t0_high_next_reg, hold_t0_prev_reg,
          hold_t0_prev_high_next_reg, hold_len_reg, hold_same_reg, hold_next_reg}) != hold_parity_reg);

endmodule
