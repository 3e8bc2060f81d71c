`include "crs_defs.vh"

module crs_desc_buf (
    input clk,
    input rst_n,

    input  scrub_en,
    input  scrub_tick,
    output init_busy,

    // feature vector, four features to a word
    input        fv_valid,
    input [ 5:0] fv_index,
    input [15:0] fv_data,
    input        fv_slot,

    // tree result, written over six cycles
    input                                  res_valid,
    input                                  res_slot,
    input  [                          3:0] res_class,
    input  [             `CRS_SCORE_W-1:0] res_margin,
    input  [`CRS_CLASSES*`CRS_SCORE_W-1:0] res_scores,
    input  [                          7:0] res_flags,
    output                                 res_busy,
    output                                 res_stored,
    output                                 res_stored_slot,

    // a held feature or result word failed its parity when it was written
    output [1:0] hold_ue,

    // payload start and length
    input         info_valid,
    input         info_slot,
    input  [31:0] info_start,
    input  [31:0] info_length,
    output        info_ready,

    // send: a check pass over the slot's words, then the words in order, and on request
    // words 0 to 3 again
    input         send_start,
    input         send_slot,
    input         fix_start,
    output        scan_done,
    output        scan_ue,
    output        stream_ue,
    output        ds_valid,
    output [63:0] ds_data,
    output [ 4:0] ds_index,
    input         ds_ready,
    output        send_busy,

    // error reports of the two slot buffers, slot 0 in bit 0
    output [1:0] err_valid,
    output [1:0] err_ue,
    output [9:0] err_addr
);

  localparam ADDR_W = 5;
  localparam WORDS = `CRS_DESC_WORDS;
  localparam [ADDR_W-1:0] WORD_FLAGS = 5'd0;
  localparam [ADDR_W-1:0] WORD_CLASS = 5'd3;
  localparam [ADDR_W-1:0] WORD_PAYLOAD = 5'd4;
  localparam [ADDR_W-1:0] WORD_SCORES = 5'd6;
  localparam [ADDR_W-1:0] WORD_FEATURES = 5'd10;
  localparam [2:0] RES_STEPS = 3'd6;
  localparam SKID_DEPTH = 4;
  localparam SKID_PTR_W = 2;
  localparam [ADDR_W-1:0] LAST_WORD = 5'd31;
  localparam [ADDR_W-1:0] LAST_FIX_WORD = 5'd3;
  // words whose stored bits reach the descriptor: 0, 3, 4 and 6 to 25
  localparam [WORDS-1:0] WORDS_USED = 32'h03FF_FFD9;

  localparam [1:0] SEND_IDLE = 2'd0;
  localparam [1:0] SEND_SCAN = 2'd1;
  localparam [1:0] SEND_STREAM = 2'd2;

  // feature word assembly, parity per feature
  reg  [                         47:0] fv_word_reg;
  reg  [                          2:0] fv_parity_reg;

  // result holding
  reg                                  res_hold_valid_reg;
  reg                                  res_hold_slot_reg;
  reg  [                          2:0] res_hold_step_reg;
  reg  [                          3:0] res_hold_class_reg;
  reg  [             `CRS_SCORE_W-1:0] res_hold_margin_reg;
  reg  [`CRS_CLASSES*`CRS_SCORE_W-1:0] res_hold_scores_reg;
  reg  [                          7:0] res_hold_flags_reg;
  reg  [                          1:0] res_hold_parity_reg;
  reg  [             `CRS_CLASSES-1:0] res_hold_score_parity_reg;

  // send sequencer
  reg  [                          1:0] send_state_reg;
  reg                                  send_slot_reg;
  reg  [                     ADDR_W:0] issue_count_reg;
  reg  [                     ADDR_W:0] rsp_count_reg;
  reg  [                   ADDR_W-1:0] last_word_reg;
  reg                                  scan_ue_reg;
  reg  [                          1:0] inflight_reg;
  reg  [                          2:0] skid_count_reg;
  reg  [               SKID_PTR_W-1:0] skid_head_reg;
  reg  [               SKID_PTR_W-1:0] skid_tail_reg;
  reg  [                         63:0] skid_data                 [0:SKID_DEPTH-1];
  reg  [                   ADDR_W-1:0] skid_index                [0:SKID_DEPTH-1];
  reg  [               SKID_DEPTH-1:0] skid_parity;
  reg  [                   ADDR_W-1:0] rsp_index_reg;

  wire [                          1:0] slot_init_busy;
  wire [                          1:0] slot_rsp_valid;
  wire [                         63:0] slot_rsp_data             [           0:1];
  wire [                          1:0] slot_rsp_ue;
  // verilator lint_off UNUSEDSIGNAL
  // corrected words need no action here, the wrappers report them
  wire [                          1:0] slot_rsp_ce;
  wire [                          1:0] slot_scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL

  wire [                          1:0] fv_write;
  wire [                          1:0] res_write;
  wire [                          1:0] info_write;
  wire [                   ADDR_W-1:0] fv_addr;
  wire [                         63:0] fv_word;
  wire [                   ADDR_W-1:0] res_addr;
  wire [                         63:0] res_word;
  wire [                         63:0] info_word;
  wire [                          1:0] score_pair;
  wire [             `CRS_SCORE_W-1:0] score_low;
  wire [             `CRS_SCORE_W-1:0] score_high;

  wire                                 read_issue;
  wire                                 rsp_valid;
  wire [                         63:0] rsp_data;
  wire                                 rsp_ue;
  wire                                 scan_last_rsp;
  wire                                 issue_left;
  wire                                 scan_rsp_ue;
  wire                                 pop;
  wire [                          2:0] credit_used;
  wire                                 fv_hold_ue;
  wire                                 res_hold_ue;
  reg                                  res_fail;
  wire                                 pop_ue;
  wire [                   ADDR_W-1:0] pop_index;

  assign init_busy = |slot_init_busy;

  // feature words
  always @(posedge clk) begin
    if (fv_valid && fv_index[1:0] != 2'd3) begin
      fv_word_reg[16*fv_index[1:0]+:16] <= fv_data;
      fv_parity_reg[fv_index[1:0]] <= ^fv_data;
    end
  end

  assign fv_hold_ue = fv_valid && (fv_index[1:0] == 2'd3) &&
      ((^fv_word_reg[15:0] != fv_parity_reg[0]) || (^fv_word_reg[31:16] != fv_parity_reg[1]) ||
       (^fv_word_reg[47:32] != fv_parity_reg[2]));

  assign fv_addr = WORD_FEATURES + {1'b0, fv_index[5:2]};
  assign fv_word = {fv_data, fv_word_reg};

  // result words
  always @(posedge clk) begin
    if (!rst_n) begin
      res_hold_valid_reg <= 1'b0;
      res_hold_slot_reg  <= 1'b0;
      res_hold_step_reg  <= 3'd0;
    end else if (res_valid && !res_hold_valid_reg) begin
      res_hold_valid_reg <= 1'b1;
      res_hold_slot_reg  <= res_slot;
      res_hold_step_reg  <= 3'd0;
    end else if (|res_write) begin
      res_hold_valid_reg <= (res_hold_step_reg != RES_STEPS - 3'd1);
      res_hold_step_reg  <= res_hold_step_reg + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (res_valid && !res_hold_valid_reg) begin
      res_hold_class_reg  <= res_class;
      res_hold_margin_reg <= res_margin;
      res_hold_scores_reg <= res_scores;
      res_hold_flags_reg  <= res_flags;
      res_hold_parity_reg <= {^res_margin, ^{res_class, res_flags}};
    end
  end

  always @(posedge clk) begin : score_parity
    integer class_index;
    if (res_valid && !res_hold_valid_reg) begin
      for (class_index = 0; class_index < `CRS_CLASSES; class_index = class_index + 1)
      res_hold_score_parity_reg[class_index] <= ^res_scores[`CRS_SCORE_W*class_index+:`CRS_SCORE_W];
    end
  end

  assign res_busy = res_hold_valid_reg;
  assign res_stored = (|res_write) && (res_hold_step_reg == RES_STEPS - 3'd1);
  assign res_stored_slot = res_hold_slot_reg;

  assign score_pair = res_hold_step_reg[1:0] - 2'd2;
  assign score_low = res_hold_scores_reg[2*`CRS_SCORE_W*score_pair+:`CRS_SCORE_W];
  assign score_high = res_hold_scores_reg[2*`CRS_SCORE_W*score_pair+`CRS_SCORE_W+:`CRS_SCORE_W];

  // only the fields that the step writes are checked
  always @(*) begin
    case (res_hold_step_reg)
      3'd0: res_fail = (^{res_hold_class_reg, res_hold_flags_reg} != res_hold_parity_reg[0]);
      3'd1:
      res_fail = (^{res_hold_class_reg, res_hold_flags_reg} != res_hold_parity_reg[0]) ||
          (^res_hold_margin_reg != res_hold_parity_reg[1]);
      default:
      res_fail = (^score_low != res_hold_score_parity_reg[2*score_pair]) ||
          (^score_high != res_hold_score_parity_reg[2*score_pair+1]);
    endcase
  end

  assign res_hold_ue = (|res_write) && res_fail;
  assign hold_ue = ({2{fv_hold_ue}} & (2'b01 << fv_slot)) |
      ({2{res_hold_ue}} & (2'b01 << res_hold_slot_reg));

  assign res_addr = (res_hold_step_reg == 3'd0) ? WORD_FLAGS :
                    (res_hold_step_reg == 3'd1) ? WORD_CLASS :
                    WORD_SCORES + {3'd0, score_pair};
  assign res_word = (res_hold_step_reg == 3'd0) ? {40'd0, res_hold_flags_reg, 16'd0} :
                    (res_hold_step_reg == 3'd1) ?
                    {16'd0, res_hold_margin_reg, 4'd0, res_hold_class_reg, 16'd0} :
                    {{(32 - `CRS_SCORE_W) {score_high[`CRS_SCORE_W-1]}}, score_high,
                     {(32 - `CRS_SCORE_W) {score_low[`CRS_SCORE_W-1]}}, score_low};

  assign info_word = {info_length, info_start};

  // one write port per slot buffer, features first because their stream cannot wait
  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      assign fv_write[slot] = fv_valid && (fv_index[1:0] == 2'd3) && (fv_slot == slot);
      assign res_write[slot] = res_hold_valid_reg && (res_hold_slot_reg == slot) && !fv_write[slot];
      assign info_write[slot] = info_valid && (info_slot == slot) && !fv_write[slot] &&
          !res_write[slot];

      crs_ram_secded #(
          .DATA_W (64),
          .DEPTH  (WORDS),
          .ADDR_W (ADDR_W),
          .BACKEND(0),
          .MEM_ID (`CRS_MEM_DESC_BUF + slot)
      ) u_ram (
          .clk(clk),
          .rst_n(rst_n),
          .init_start(1'b0),
          .init_busy(slot_init_busy[slot]),
          .rd_valid(read_issue && (send_slot_reg == slot)),
          .rd_addr(issue_count_reg[ADDR_W-1:0]),
          .wr_valid(fv_write[slot] | res_write[slot] | info_write[slot]),
          .wr_addr(fv_write[slot] ? fv_addr : res_write[slot] ? res_addr : WORD_PAYLOAD),
          .wr_data(fv_write[slot] ? fv_word : res_write[slot] ? res_word : info_word),
          .rsp_valid(slot_rsp_valid[slot]),
          .rsp_data(slot_rsp_data[slot]),
          .rsp_ce(slot_rsp_ce[slot]),
          .rsp_ue(slot_rsp_ue[slot]),
          .scrub_en(scrub_en),
          .scrub_tick(scrub_tick),
          .scrub_wrap(slot_scrub_wrap[slot]),
          .err_valid(err_valid[slot]),
          .err_ue(err_ue[slot]),
          .err_addr(err_addr[ADDR_W*slot+:ADDR_W])
      );
    end
  endgenerate

  assign info_ready = |info_write;

  assign rsp_valid = |slot_rsp_valid;
  assign rsp_data = slot_rsp_valid[1] ? slot_rsp_data[1] : slot_rsp_data[0];
  assign rsp_ue = |slot_rsp_ue;

  // send sequencer, the check pass reads every word before the first one leaves
  assign credit_used = skid_count_reg + {1'b0, inflight_reg};
  assign issue_left = (issue_count_reg <= {1'b0, last_word_reg});
  assign read_issue = issue_left &&
      ((send_state_reg == SEND_SCAN) ||
       ((send_state_reg == SEND_STREAM) && (credit_used < SKID_DEPTH[2:0])));
  assign scan_last_rsp = (send_state_reg == SEND_SCAN) && rsp_valid &&
      (rsp_count_reg == WORDS[ADDR_W:0] - 1'b1);
  assign pop = ds_valid && ds_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      send_state_reg  <= SEND_IDLE;
      send_slot_reg   <= 1'b0;
      issue_count_reg <= {(ADDR_W + 1) {1'b0}};
      rsp_count_reg   <= {(ADDR_W + 1) {1'b0}};
      last_word_reg   <= LAST_WORD;
      scan_ue_reg     <= 1'b0;
    end else begin
      case (send_state_reg)
        SEND_IDLE: begin
          if (send_start || fix_start) begin
            send_state_reg  <= send_start ? SEND_SCAN : SEND_STREAM;
            send_slot_reg   <= send_slot;
            issue_count_reg <= {(ADDR_W + 1) {1'b0}};
            rsp_count_reg   <= {(ADDR_W + 1) {1'b0}};
            last_word_reg   <= send_start ? LAST_WORD : LAST_FIX_WORD;
            scan_ue_reg     <= 1'b0;
          end
        end
        SEND_SCAN: begin
          if (read_issue) issue_count_reg <= issue_count_reg + 1'b1;
          if (rsp_valid) begin
            rsp_count_reg <= rsp_count_reg + 1'b1;
            scan_ue_reg   <= scan_ue_reg | scan_rsp_ue;
          end
          if (scan_last_rsp) begin
            send_state_reg  <= SEND_STREAM;
            issue_count_reg <= {(ADDR_W + 1) {1'b0}};
            rsp_count_reg   <= {(ADDR_W + 1) {1'b0}};
          end
        end
        SEND_STREAM: begin
          if (read_issue) issue_count_reg <= issue_count_reg + 1'b1;
          if (pop) rsp_count_reg <= rsp_count_reg + 1'b1;
          if (pop && rsp_count_reg == {1'b0, last_word_reg}) send_state_reg <= SEND_IDLE;
        end
        default: send_state_reg <= SEND_IDLE;
      endcase
    end
  end

  assign scan_done = scan_last_rsp;
  // an uncorrectable word that no descriptor field comes from flags nothing
  assign scan_rsp_ue = rsp_ue && WORDS_USED[rsp_count_reg[ADDR_W-1:0]];
  assign scan_ue = scan_ue_reg | scan_rsp_ue;
  assign send_busy = (send_state_reg != SEND_IDLE);

  // stream skid buffer
  wire stream_rsp = rsp_valid && (send_state_reg == SEND_STREAM);

  // A word that fails its parity in the skid buffer is reported as it leaves, like a word that
  // the memory found uncorrectable while streaming.
  assign pop_index = skid_index[skid_head_reg];
  assign pop_ue = pop && (^{pop_index, skid_data[skid_head_reg]} != skid_parity[skid_head_reg]) &&
      WORDS_USED[pop_index];
  assign stream_ue = (stream_rsp && rsp_ue && WORDS_USED[rsp_index_reg]) || pop_ue;

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg   <= 2'd0;
      skid_count_reg <= 3'd0;
      skid_head_reg  <= {SKID_PTR_W{1'b0}};
      skid_tail_reg  <= {SKID_PTR_W{1'b0}};
      rsp_index_reg  <= {ADDR_W{1'b0}};
    end else begin
      inflight_reg <= inflight_reg + {1'b0, read_issue && (send_state_reg == SEND_STREAM)} -
          {1'b0, stream_rsp};
      skid_count_reg <= skid_count_reg + {2'b0, stream_rsp} - {2'b0, pop};
      if (send_state_reg == SEND_IDLE) rsp_index_reg <= {ADDR_W{1'b0}};
      else if (stream_rsp) rsp_index_reg <= rsp_index_reg + 1'b1;
      if (stream_rsp) skid_tail_reg <= skid_tail_reg + 1'b1;
      if (pop) skid_head_reg <= skid_head_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (stream_rsp) begin
      skid_data[skid_tail_reg]   <= rsp_data;
      skid_index[skid_tail_reg]  <= rsp_index_reg;
      skid_parity[skid_tail_reg] <= ^{rsp_index_reg, rsp_data};
    end
  end

  assign ds_valid = (skid_count_reg != 3'd0);
  assign ds_data  = skid_data[skid_head_reg];
  assign ds_index = pop_index;

endmodule
