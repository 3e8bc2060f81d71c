module crs_dwt53_levels #(
    parameter PAIR_W = 11,
    parameter LEVELS = 5
) (
    input clk,
    input rst_n,

    // slot
    input        slot_valid,
    input [ 3:0] slot_channel,
    input [ 2:0] slot_level,
    input        slot_has_sample,
    input        slot_first,
    input [11:1] slot_w,
    input        event_clear,

    // step of the slot's level
    output reg [PAIR_W-1:0] pairs_now,
    output                  finish,
    output                  out,
    output reg [       1:0] push_pos,
    output                  epoch_next,
    output                  level_bad,
    output                  epoch_fix,

    // context words of the step
    output       use1,
    output       use24,
    output       use35,
    output       write1,
    output       write24,
    output       write35,
    output [3:0] addr1,
    output [4:0] addr24,
    output [4:0] addr35
);

  // level schedule state, the same for every channel, with one parity bit per level
  reg  [     2*LEVELS-1:0] avail_reg;
  reg  [PAIR_W*LEVELS-1:0] pairs_reg;
  reg  [       LEVELS-1:0] done_reg;
  reg  [       LEVELS-1:0] parity_reg;
  wire                     epoch;

  reg  [     2*LEVELS-1:0] avail_next;
  reg  [PAIR_W*LEVELS-1:0] pairs_next;
  reg  [       LEVELS-1:0] done_next;
  reg  [       LEVELS-1:0] parity_next;
  reg  [       LEVELS-1:0] parity_now;
  wire                     state_write;

  wire [              2:0] avail_eff;
  wire                     consume;
  wire                     push;
  wire                     store;
  wire                     level_step;
  wire [              2:0] level_index;
  wire [              2:0] push_index;
  reg  [              1:0] avail_now;
  reg                      done_now;
  wire [       PAIR_W-1:0] half_len;
  wire                     step_active;
  wire                     frame_end;

  // step of the slot's level
  assign level_step  = (slot_level != 3'd0);
  // indices stay inside the five levels for every slot level, the unused cases are gated later
  assign level_index = level_step ? slot_level - 3'd1 : 3'd0;
  assign push_index  = (slot_level == 3'd5 || !level_step) ? 3'd4 : slot_level;

  always @(*) begin : level_select
    integer level;
    avail_now = 2'd0;
    pairs_now = {PAIR_W{1'b0}};
    done_now  = 1'b0;
    push_pos  = 2'd0;
    for (level = 0; level < LEVELS; level = level + 1) begin
      if (level_index == level[2:0]) begin
        avail_now = avail_reg[level*2+:2];
        pairs_now = pairs_reg[level*PAIR_W+:PAIR_W];
        done_now  = done_reg[level];
      end
      if (push_index == level[2:0]) push_pos = avail_reg[level*2+:2];
    end
  end

  assign avail_eff = {1'b0, avail_now} + {2'b00, (slot_level == 3'd1) & slot_has_sample};
  assign half_len = slot_w[11:1] >> level_index;
  assign consume = slot_valid & level_step & (avail_eff >= 3'd2);
  assign finish = slot_valid & level_step & ~consume & (pairs_now == half_len) & ~done_now;
  assign out = (consume & (pairs_now != {PAIR_W{1'b0}})) | finish;
  assign step_active = consume | finish;
  assign push = out & (slot_level != 3'd5);
  assign store = slot_valid & slot_has_sample & (slot_level != 3'd1);
  assign frame_end = slot_valid & (slot_channel == 4'd15);
  assign epoch_next = ~event_clear & (epoch ^ (slot_valid & slot_first));

  // level 1 in its own array, levels 2 and 4 share one and levels 3 and 5 another
  assign addr1 = slot_channel;
  assign addr24 = {(slot_level == 3'd3) | (slot_level == 3'd4), slot_channel};
  assign addr35 = {(slot_level == 3'd4) | (slot_level == 3'd5), slot_channel};
  assign use1 = ((slot_level == 3'd1) & step_active) | store;
  assign use24 = (((slot_level == 3'd2) | (slot_level == 3'd4)) & step_active) |
      (((slot_level == 3'd1) | (slot_level == 3'd3)) & push);
  assign use35 = (((slot_level == 3'd3) | (slot_level == 3'd5)) & step_active) |
      (((slot_level == 3'd2) | (slot_level == 3'd4)) & push);
  assign write1 = ((slot_level == 3'd1) & consume) | store;
  assign write24 = (((slot_level == 3'd2) | (slot_level == 3'd4)) & consume) |
      (((slot_level == 3'd1) | (slot_level == 3'd3)) & push);
  assign write35 = (((slot_level == 3'd3) | (slot_level == 3'd5)) & consume) |
      (((slot_level == 3'd2) | (slot_level == 3'd4)) & push);

  // level schedule update at the end of each frame
  always @(*) begin : level_update
    integer level;
    reg [PAIR_W-1:0] pairs_step;
    avail_next = avail_reg;
    pairs_next = pairs_reg;
    done_next  = done_reg;
    if (slot_valid && slot_first) begin
      avail_next = {2 * LEVELS{1'b0}};
      pairs_next = {PAIR_W * LEVELS{1'b0}};
      done_next  = {LEVELS{1'b0}};
    end
    if (frame_end) begin
      for (level = 0; level < LEVELS; level = level + 1) begin
        if (consume && level_index == level[2:0]) begin
          avail_next[level*2+:2] = avail_eff[1:0] - 2'd2;
          pairs_next[level*PAIR_W+:PAIR_W] = pairs_now + 1'b1;
        end
        if (finish && level_index == level[2:0]) done_next[level] = 1'b1;
        if (push && push_index == level[2:0]) avail_next[level*2+:2] = push_pos + 2'd1;
      end
      if (store) avail_next[1:0] = avail_reg[1:0] + 2'd1;
    end
    if (event_clear) begin
      avail_next = {2 * LEVELS{1'b0}};
      pairs_next = {PAIR_W * LEVELS{1'b0}};
      done_next  = {LEVELS{1'b0}};
    end

    // The pair count's parity is taken from the stored count and its increment, which are ready
    // early, so only the few bits of the step decision lie in front of the parity bit.
    for (level = 0; level < LEVELS; level = level + 1) begin
      pairs_step = pairs_reg[level*PAIR_W+:PAIR_W] + 1'b1;
      parity_now[level] = ^{avail_reg[level*2+:2], pairs_reg[level*PAIR_W+:PAIR_W], done_reg[level]};
      parity_next[level] = ^{avail_next[level*2+:2], done_next[level]} ^
          ((slot_valid && slot_first) || event_clear ? 1'b0 :
           (frame_end && consume && level_index == level[2:0]) ? ^pairs_step :
           ^pairs_reg[level*PAIR_W+:PAIR_W]);
    end
  end

  assign state_write = (slot_valid & slot_first) | frame_end | event_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      avail_reg  <= {2 * LEVELS{1'b0}};
      pairs_reg  <= {PAIR_W * LEVELS{1'b0}};
      done_reg   <= {LEVELS{1'b0}};
      parity_reg <= {LEVELS{1'b0}};
    end else if (state_write) begin
      avail_reg  <= avail_next;
      pairs_reg  <= pairs_next;
      done_reg   <= done_next;
      parity_reg <= parity_next;
    end
  end

  // Every slot after the first reads the state, so a flip is found at the next slot. The state
  // is cleared at the first slot, so a flip between events is never seen.
  assign level_bad = slot_valid & ~slot_first & (parity_now != parity_reg);

  // An old slot still in the pipeline must not set a written flag of the next event, so the
  // epoch lives across events and is voted.
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_epoch (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(epoch_next),
      .value(epoch),
      .fix(epoch_fix)
  );

endmodule
