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

    // a held feature or result field was uncorrectable when its word was written
    output [1:0] hold_ue,

    // checks of the held registers that found an error, the uncorrectable result once, and the
    // two result fields of a write apart
    output       fv_found_ce,
    output       fv_found_ue,
    output [1:0] res_found_ce,
    output [1:0] res_found_ue,
    output [4:0] res_found_word,
    output       skid_found_ce,
    output       skid_found_ue,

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
    output        ds_payload,
    input         ds_ready,
    output        send_busy,

    // error reports of the two slot buffers, slot 0 in bit 0
    output [1:0] err_valid,
    output [1:0] err_ue,
    output [9:0] err_addr,
    output [1:0] err_drop,
    output [1:0] err_drop_ue,

    output tmr_fix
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
  localparam FIELD_CHECK_W = 6;
  localparam SKID_CHECK_W = 8;

  localparam [1:0] SEND_IDLE = 2'd0;
  localparam [1:0] SEND_SCAN = 2'd1;
  localparam [1:0] SEND_STREAM = 2'd2;

  // feature word assembly
  reg  [                          47:0] fv_word_reg;
  reg  [                          17:0] fv_check_reg;

  // result holding, control voted in u_hold_word
  wire                                  res_hold_valid_reg;
  wire                                  res_hold_slot_reg;
  wire [                           2:0] res_hold_step_reg;
  reg                                   res_hold_valid_next;
  reg                                   res_hold_slot_next;
  reg  [                           2:0] res_hold_step_next;
  reg                                   res_counted_next;
  reg  [                           3:0] res_hold_class_reg;
  reg  [              `CRS_SCORE_W-1:0] res_hold_margin_reg;
  reg  [ `CRS_CLASSES*`CRS_SCORE_W-1:0] res_hold_scores_reg;
  reg  [                           7:0] res_hold_flags_reg;
  reg  [                          11:0] res_hold_check_reg;
  reg  [`CRS_CLASSES*FIELD_CHECK_W-1:0] res_hold_score_check_reg;
  wire                                  res_counted_reg;

  // send sequencer and skid positions, voted every cycle
  wire [                           1:0] send_state;
  wire                                  stream_slot;
  wire [                      ADDR_W:0] issue_count;
  wire [                      ADDR_W:0] rsp_count;
  wire [                    ADDR_W-1:0] last_word;
  wire                                  scan_ue_held;
  wire [                           1:0] inflight;
  wire [                           2:0] skid_count;
  wire [                SKID_PTR_W-1:0] skid_head;
  wire [                SKID_PTR_W-1:0] skid_tail;
  wire [                    ADDR_W-1:0] rsp_index;
  reg  [                           1:0] send_state_next;
  reg                                   stream_slot_next;
  reg  [                      ADDR_W:0] issue_count_next;
  reg  [                      ADDR_W:0] rsp_count_next;
  reg  [                    ADDR_W-1:0] last_word_next;
  reg                                   scan_ue_next;
  wire [                           1:0] inflight_next;
  wire [                           2:0] skid_count_next;
  wire [                SKID_PTR_W-1:0] skid_head_next;
  wire [                SKID_PTR_W-1:0] skid_tail_next;
  wire [                    ADDR_W-1:0] rsp_index_next;
  wire [                           2:0] word_fix;
  wire [                           1:0] ram_fix;
  reg  [                          63:0] skid_data                [0:SKID_DEPTH-1];
  reg  [                    ADDR_W-1:0] skid_index               [0:SKID_DEPTH-1];
  reg  [   SKID_DEPTH*SKID_CHECK_W-1:0] skid_check;
  reg  [                SKID_DEPTH-1:0] skid_pick_reg;
  reg  [             SKID_CHECK_W+68:0] skid_pick_code;
  wire                                  skid_pick_bad;

  wire [                           1:0] slot_init_busy;
  wire [                           1:0] slot_rsp_valid;
  wire [                          63:0] slot_rsp_data            [           0:1];
  wire [                           1:0] slot_rsp_ue;
  // verilator lint_off UNUSEDSIGNAL
  // corrected words need no action here, the wrappers report them
  wire [                           1:0] slot_rsp_ce;
  wire [                           1:0] slot_scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL

  wire [                           1:0] fv_write;
  wire [                           1:0] res_write;
  wire [                           1:0] info_write;
  wire [                    ADDR_W-1:0] fv_addr;
  wire [                          63:0] fv_word;
  wire [                    ADDR_W-1:0] res_addr;
  wire [                          63:0] res_word;
  wire [                          63:0] info_word;
  wire [                           1:0] score_pair;
  wire [              `CRS_SCORE_W-1:0] score_low;
  wire [              `CRS_SCORE_W-1:0] score_high;
  wire [                           2:0] score_low_index;
  wire [                           2:0] score_high_index;

  wire                                  read_issue;
  wire                                  stream_rsp;
  wire                                  rsp_valid;
  wire [                          63:0] rsp_data;
  wire                                  rsp_ue;
  wire                                  scan_last_rsp;
  wire                                  issue_left;
  wire                                  scan_rsp_ue;
  wire                                  pop;
  wire [                           2:0] credit_used;
  wire                                  fv_check;
  wire [                          47:0] fv_held;
  wire [                           2:0] fv_held_ce;
  wire [                           2:0] fv_held_ue;
  wire                                  fv_hold_ue;
  wire                                  res_hold_ue;
  wire                                  res_load;
  wire                                  res_check;
  reg  [                           1:0] res_check_ce;
  reg  [                           1:0] res_check_ue;
  wire [                          11:0] res_head;
  wire [                          11:0] res_head_fixed;
  wire                                  res_head_ce;
  wire                                  res_head_ue;
  wire [              `CRS_SCORE_W-1:0] margin_fixed;
  wire                                  margin_ce;
  wire                                  margin_ue;
  wire [              `CRS_SCORE_W-1:0] score_low_fixed;
  wire                                  score_low_ce;
  wire                                  score_low_ue;
  wire [              `CRS_SCORE_W-1:0] score_high_fixed;
  wire                                  score_high_ce;
  wire                                  score_high_ue;
  wire [`CRS_CLASSES*FIELD_CHECK_W-1:0] res_scores_check;
  wire [                          63:0] pop_data;
  wire [                    ADDR_W-1:0] pop_index;
  wire                                  pop_ce;
  wire                                  pop_ue;
  wire                                  pop_found_ue;
  // verilator lint_off UNUSEDSIGNAL
  // the encoders pass the data through, only their check bits are kept
  wire [                          21:0] fv_code;
  wire [                          17:0] res_head_code;
  wire [              `CRS_SCORE_W+5:0] margin_code;
  wire [              `CRS_SCORE_W+5:0] score_low_code;
  wire [              `CRS_SCORE_W+5:0] score_high_code;
  wire [             SKID_CHECK_W+68:0] rsp_code;
  wire [           FIELD_CHECK_W*3-1:0] fv_syndrome;
  wire [                           5:0] res_head_syndrome;
  wire [                           5:0] margin_syndrome;
  wire [                           5:0] score_low_syndrome;
  wire [                           5:0] score_high_syndrome;
  wire [              SKID_CHECK_W-1:0] pop_syndrome;
  // verilator lint_on UNUSEDSIGNAL

  assign init_busy = |slot_init_busy;

  // feature words
  crs_secded_enc #(
      .DATA_W(16)
  ) u_fv_enc (
      .data(fv_data),
      .code(fv_code)
  );

  always @(posedge clk) begin
    if (fv_valid && fv_index[1:0] != 2'd3) begin
      fv_word_reg[16*fv_index[1:0]+:16] <= fv_data;
      fv_check_reg[FIELD_CHECK_W*fv_index[1:0]+:FIELD_CHECK_W] <= fv_code[21:16];
    end
  end

  genvar feature;
  generate
    for (feature = 0; feature < 3; feature = feature + 1) begin : g_fv_dec
      crs_secded_dec #(
          .DATA_W(16)
      ) u_dec (
          .code({fv_check_reg[FIELD_CHECK_W*feature+:FIELD_CHECK_W], fv_word_reg[16*feature+:16]}),
          .data(fv_held[16*feature+:16]),
          .ce(fv_held_ce[feature]),
          .ue(fv_held_ue[feature]),
          .syndrome(fv_syndrome[FIELD_CHECK_W*feature+:FIELD_CHECK_W])
      );
    end
  endgenerate

  // the three held features are checked when the fourth writes the word
  assign fv_check = fv_valid && (fv_index[1:0] == 2'd3);
  assign fv_hold_ue = fv_check && (|fv_held_ue);
  assign fv_found_ue = fv_hold_ue;
  assign fv_found_ce = fv_check && (|fv_held_ce) && !(|fv_held_ue);

  assign fv_addr = WORD_FEATURES + {1'b0, fv_index[5:2]};
  assign fv_word = {fv_data, fv_held};

  // result words
  assign res_load = res_valid && !res_hold_valid_reg;

  always @(*) begin
    res_hold_valid_next = res_hold_valid_reg;
    res_hold_slot_next  = res_hold_slot_reg;
    res_hold_step_next  = res_hold_step_reg;
    if (res_load) begin
      res_hold_valid_next = 1'b1;
      res_hold_slot_next  = res_slot;
      res_hold_step_next  = 3'd0;
    end else if (|res_write) begin
      res_hold_valid_next = (res_hold_step_reg != RES_STEPS - 3'd1);
      res_hold_step_next  = res_hold_step_reg + 3'd1;
    end

    res_counted_next = res_counted_reg;
    if (res_load) res_counted_next = 1'b0;
    else if (res_hold_ue) res_counted_next = 1'b1;
  end

  // a lost step of the hold writes result fields to the wrong slot or word, or never ends it
  crs_tmr_word #(
      .WIDTH(6),
      .RESET(6'd0)
  ) u_hold_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({res_hold_valid_next, res_hold_slot_next, res_hold_step_next, res_counted_next}),
      .value({res_hold_valid_reg, res_hold_slot_reg, res_hold_step_reg, res_counted_reg}),
      .fix(word_fix[2])
  );

  assign score_pair = res_hold_step_reg[1:0] - 2'd2;
  assign score_low_index = {score_pair, 1'b0};
  assign score_high_index = {score_pair, 1'b1};
  assign score_low = res_hold_scores_reg[`CRS_SCORE_W*score_low_index+:`CRS_SCORE_W];
  assign score_high = res_hold_scores_reg[`CRS_SCORE_W*score_high_index+:`CRS_SCORE_W];
  assign res_head = {res_hold_flags_reg, res_hold_class_reg};

  crs_secded_dec #(
      .DATA_W(12)
  ) u_head_dec (
      .code({res_hold_check_reg[5:0], res_head}),
      .data(res_head_fixed),
      .ce(res_head_ce),
      .ue(res_head_ue),
      .syndrome(res_head_syndrome)
  );

  crs_secded_dec #(
      .DATA_W(`CRS_SCORE_W)
  ) u_margin_dec (
      .code({res_hold_check_reg[11:6], res_hold_margin_reg}),
      .data(margin_fixed),
      .ce(margin_ce),
      .ue(margin_ue),
      .syndrome(margin_syndrome)
  );

  crs_secded_dec #(
      .DATA_W(`CRS_SCORE_W)
  ) u_score_low_dec (
      .code({res_hold_score_check_reg[FIELD_CHECK_W*score_low_index+:FIELD_CHECK_W], score_low}),
      .data(score_low_fixed),
      .ce(score_low_ce),
      .ue(score_low_ue),
      .syndrome(score_low_syndrome)
  );

  crs_secded_dec #(
      .DATA_W(`CRS_SCORE_W)
  ) u_score_high_dec (
      .code({res_hold_score_check_reg[FIELD_CHECK_W*score_high_index+:FIELD_CHECK_W], score_high}),
      .data(score_high_fixed),
      .ce(score_high_ce),
      .ue(score_high_ue),
      .syndrome(score_high_syndrome)
  );

  // one encoder per field serves both the load and the write-back of a corrected field, which
  // never meet because a result is only loaded while none is held
  crs_secded_enc #(
      .DATA_W(12)
  ) u_head_enc (
      .data(res_hold_valid_reg ? res_head_fixed : {res_flags, res_class}),
      .code(res_head_code)
  );

  crs_secded_enc #(
      .DATA_W(`CRS_SCORE_W)
  ) u_margin_enc (
      .data(res_hold_valid_reg ? margin_fixed : res_margin),
      .code(margin_code)
  );

  crs_secded_enc #(
      .DATA_W(`CRS_SCORE_W)
  ) u_score_low_enc (
      .data(score_low_fixed),
      .code(score_low_code)
  );

  crs_secded_enc #(
      .DATA_W(`CRS_SCORE_W)
  ) u_score_high_enc (
      .data(score_high_fixed),
      .code(score_high_code)
  );

  genvar score;
  generate
    for (score = 0; score < `CRS_CLASSES; score = score + 1) begin : g_score_enc
      // verilator lint_off UNUSEDSIGNAL
      wire [`CRS_SCORE_W+5:0] code;
      // verilator lint_on UNUSEDSIGNAL
      crs_secded_enc #(
          .DATA_W(`CRS_SCORE_W)
      ) u_enc (
          .data(res_scores[`CRS_SCORE_W*score+:`CRS_SCORE_W]),
          .code(code)
      );
      assign res_scores_check[FIELD_CHECK_W*score+:FIELD_CHECK_W] =
          code[`CRS_SCORE_W+:FIELD_CHECK_W];
    end
  endgenerate

  // only the fields that the step writes are checked, class and flags or the low score in bit 0
  always @(*) begin
    case (res_hold_step_reg)
      3'd0: begin
        res_check_ce = {1'b0, res_head_ce};
        res_check_ue = {1'b0, res_head_ue};
      end
      3'd1: begin
        res_check_ce = {margin_ce, res_head_ce};
        res_check_ue = {margin_ue, res_head_ue};
      end
      default: begin
        res_check_ce = {score_high_ce, score_low_ce};
        res_check_ue = {score_high_ue, score_low_ue};
      end
    endcase
  end

  assign res_check = |res_write;

  // A field that a write corrected is written back with new check bits, so that the next write
  // of it finds it clean and the upset counts once. An uncorrectable field is left as it is.
  always @(posedge clk) begin
    if (res_load) begin
      res_hold_class_reg <= res_class;
      res_hold_margin_reg <= res_margin;
      res_hold_scores_reg <= res_scores;
      res_hold_flags_reg <= res_flags;
      res_hold_check_reg <= {margin_code[`CRS_SCORE_W+:6], res_head_code[17:12]};
      res_hold_score_check_reg <= res_scores_check;
    end else if (res_check) begin
      if (res_hold_step_reg <= 3'd1 && res_head_ce) begin
        {res_hold_flags_reg, res_hold_class_reg} <= res_head_fixed;
        res_hold_check_reg[5:0] <= res_head_code[17:12];
      end
      if (res_hold_step_reg == 3'd1 && margin_ce) begin
        res_hold_margin_reg <= margin_fixed;
        res_hold_check_reg[11:6] <= margin_code[`CRS_SCORE_W+:6];
      end
      if (res_hold_step_reg >= 3'd2 && score_low_ce) begin
        res_hold_scores_reg[`CRS_SCORE_W*score_low_index+:`CRS_SCORE_W] <= score_low_fixed;
        res_hold_score_check_reg[FIELD_CHECK_W*score_low_index+:FIELD_CHECK_W] <=
            score_low_code[`CRS_SCORE_W+:6];
      end
      if (res_hold_step_reg >= 3'd2 && score_high_ce) begin
        res_hold_scores_reg[`CRS_SCORE_W*score_high_index+:`CRS_SCORE_W] <= score_high_fixed;
        res_hold_score_check_reg[FIELD_CHECK_W*score_high_index+:FIELD_CHECK_W] <=
            score_high_code[`CRS_SCORE_W+:6];
      end
    end
  end

  assign res_busy = res_hold_valid_reg;
  assign res_stored = (|res_write) && (res_hold_step_reg == RES_STEPS - 3'd1);
  assign res_stored_slot = res_hold_slot_reg;

  assign res_hold_ue = res_check && (|res_check_ue);

  // Each field in error counts, so that two upsets found by one write count twice. A write that
  // finds an uncorrectable field already counted still counts a corrected one.
  assign res_found_ue = {2{res_check && !res_counted_reg}} & res_check_ue;
  assign res_found_ce = {2{res_check}} & res_check_ce;
  assign res_found_word = res_addr;
  assign hold_ue = ({2{fv_hold_ue}} & (2'b01 << fv_slot)) |
      ({2{res_hold_ue}} & (2'b01 << res_hold_slot_reg));

  assign res_addr = (res_hold_step_reg == 3'd0) ? WORD_FLAGS :
                    (res_hold_step_reg == 3'd1) ? WORD_CLASS :
                    WORD_SCORES + {3'd0, score_pair};
  assign res_word = (res_hold_step_reg == 3'd0) ? {40'd0, res_head_fixed[11:4], 16'd0} :
                    (res_hold_step_reg == 3'd1) ?
                    {16'd0, margin_fixed, 4'd0, res_head_fixed[3:0], 16'd0} :
                    {{(32 - `CRS_SCORE_W) {score_high_fixed[`CRS_SCORE_W-1]}}, score_high_fixed,
                     {(32 - `CRS_SCORE_W) {score_low_fixed[`CRS_SCORE_W-1]}}, score_low_fixed};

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
          .rd_valid(read_issue && (stream_slot == slot)),
          .rd_addr(issue_count[ADDR_W-1:0]),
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
          .err_addr(err_addr[ADDR_W*slot+:ADDR_W]),
          .err_drop(err_drop[slot]),
          .err_drop_ue(err_drop_ue[slot]),
          .tmr_fix(ram_fix[slot])
      );
    end
  endgenerate

  assign info_ready = |info_write;

  assign rsp_valid = |slot_rsp_valid;
  assign rsp_data = slot_rsp_valid[1] ? slot_rsp_data[1] : slot_rsp_data[0];
  assign rsp_ue = |slot_rsp_ue;

  // send sequencer, the check pass reads every word before the first one leaves
  assign credit_used = skid_count + {1'b0, inflight};
  assign issue_left = (issue_count <= {1'b0, last_word});
  assign read_issue = issue_left &&
      ((send_state == SEND_SCAN) ||
       ((send_state == SEND_STREAM) && (credit_used < SKID_DEPTH[2:0])));
  assign scan_last_rsp = (send_state == SEND_SCAN) && rsp_valid &&
      (rsp_count == WORDS[ADDR_W:0] - 1'b1);
  assign pop = ds_valid && ds_ready;

  always @(*) begin
    send_state_next  = send_state;
    stream_slot_next = stream_slot;
    issue_count_next = issue_count;
    rsp_count_next   = rsp_count;
    last_word_next   = last_word;
    scan_ue_next     = scan_ue_held;
    case (send_state)
      SEND_IDLE: begin
        if (send_start || fix_start) begin
          send_state_next  = send_start ? SEND_SCAN : SEND_STREAM;
          stream_slot_next = send_slot;
          issue_count_next = {(ADDR_W + 1) {1'b0}};
          rsp_count_next   = {(ADDR_W + 1) {1'b0}};
          last_word_next   = send_start ? LAST_WORD : LAST_FIX_WORD;
          scan_ue_next     = 1'b0;
        end
      end
      SEND_SCAN: begin
        if (read_issue) issue_count_next = issue_count + 1'b1;
        if (rsp_valid) begin
          rsp_count_next = rsp_count + 1'b1;
          scan_ue_next   = scan_ue_held | scan_rsp_ue;
        end
        if (scan_last_rsp) begin
          send_state_next  = SEND_STREAM;
          issue_count_next = {(ADDR_W + 1) {1'b0}};
          rsp_count_next   = {(ADDR_W + 1) {1'b0}};
        end
      end
      SEND_STREAM: begin
        if (read_issue) issue_count_next = issue_count + 1'b1;
        if (pop) rsp_count_next = rsp_count + 1'b1;
        if (pop && rsp_count == {1'b0, last_word}) send_state_next = SEND_IDLE;
      end
      default: send_state_next = SEND_IDLE;
    endcase
  end

  // A lost step of the sequencer could stop the writer or misplace every word of a descriptor,
  // so its state is a TMR word loaded every cycle.
  crs_tmr_word #(
      .WIDTH(2 + 1 + 2 * (ADDR_W + 1) + ADDR_W + 1),
      .RESET({SEND_IDLE, 1'b0, {(2 * (ADDR_W + 1)) {1'b0}}, LAST_WORD, 1'b0})
  ) u_send_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        send_state_next,
        stream_slot_next,
        issue_count_next,
        rsp_count_next,
        last_word_next,
        scan_ue_next
      }),
      .value({send_state, stream_slot, issue_count, rsp_count, last_word, scan_ue_held}),
      .fix(word_fix[0])
  );

  assign scan_done = scan_last_rsp;
  // an uncorrectable word that no descriptor field comes from flags nothing
  assign scan_rsp_ue = rsp_ue && WORDS_USED[rsp_count[ADDR_W-1:0]];
  assign scan_ue = scan_ue_held | scan_rsp_ue;
  assign send_busy = (send_state != SEND_IDLE);

  // stream skid buffer
  assign stream_rsp = rsp_valid && (send_state == SEND_STREAM);

  // The head entry is selected by a one-hot copy of the next head position, because the vote of
  // the position leaves no time for the decoder, the descriptor word and the W check bits behind
  // it. The copy is compared with the voted position in every cycle, and a cycle in which they
  // differ offers no word.
  always @(posedge clk) begin
    if (!rst_n) begin
      skid_pick_reg <= {{(SKID_DEPTH - 1) {1'b0}}, 1'b1};
    end else begin
      skid_pick_reg <= {{(SKID_DEPTH - 1) {1'b0}}, 1'b1} << skid_head_next;
    end
  end

  assign skid_pick_bad = (skid_pick_reg != ({{(SKID_DEPTH - 1) {1'b0}}, 1'b1} << skid_head));

  always @(*) begin : pick
    integer entry;
    skid_pick_code = {(SKID_CHECK_W + 69) {1'b0}};
    for (entry = 0; entry < SKID_DEPTH; entry = entry + 1) begin
      skid_pick_code = skid_pick_code | ({(SKID_CHECK_W + 69) {skid_pick_reg[entry]}} & {
        skid_check[SKID_CHECK_W*entry+:SKID_CHECK_W], skid_index[entry], skid_data[entry]
      });
    end
  end

  // The head entry is checked as it leaves and leaves corrected. An uncorrectable entry is
  // reported like a word that the memory found uncorrectable while streaming, whatever its index,
  // because the index may hold the flipped bits.
  crs_secded_dec #(
      .DATA_W(64 + ADDR_W)
  ) u_skid_dec (
      .code(skid_pick_code),
      .data({pop_index, pop_data}),
      .ce(pop_ce),
      .ue(pop_ue),
      .syndrome(pop_syndrome)
  );

  assign pop_found_ue = pop && pop_ue;
  assign skid_found_ce = pop && pop_ce;
  assign skid_found_ue = pop_found_ue;
  assign stream_ue = (stream_rsp && rsp_ue && WORDS_USED[rsp_index]) || pop_found_ue;

  // the skid positions live across descriptors, so a lost step would misplace every later word
  assign inflight_next = inflight + {1'b0, read_issue && (send_state == SEND_STREAM)} -
      {1'b0, stream_rsp};
  assign skid_count_next = skid_count + {2'b0, stream_rsp} - {2'b0, pop};
  assign rsp_index_next = (send_state == SEND_IDLE) ? {ADDR_W{1'b0}} :
      rsp_index + {{(ADDR_W - 1) {1'b0}}, stream_rsp};
  assign skid_tail_next = skid_tail + {{(SKID_PTR_W - 1) {1'b0}}, stream_rsp};
  assign skid_head_next = skid_head + {{(SKID_PTR_W - 1) {1'b0}}, pop};

  crs_tmr_word #(
      .WIDTH(5 + 2 * SKID_PTR_W + ADDR_W),
      .RESET({(5 + 2 * SKID_PTR_W + ADDR_W) {1'b0}})
  ) u_skid_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({inflight_next, skid_count_next, skid_head_next, skid_tail_next, rsp_index_next}),
      .value({inflight, skid_count, skid_head, skid_tail, rsp_index}),
      .fix(word_fix[1])
  );

  assign tmr_fix = |{word_fix, ram_fix};

  crs_secded_enc #(
      .DATA_W(64 + ADDR_W)
  ) u_skid_enc (
      .data({rsp_index, rsp_data}),
      .code(rsp_code)
  );

  always @(posedge clk) begin
    if (stream_rsp) begin
      skid_data[skid_tail] <= rsp_data;
      skid_index[skid_tail] <= rsp_index;
      skid_check[SKID_CHECK_W*skid_tail+:SKID_CHECK_W] <= rsp_code[64+ADDR_W+:SKID_CHECK_W];
    end
  end

  assign ds_valid = (skid_count != 3'd0) && !skid_pick_bad;
  assign ds_data = pop_data;
  assign ds_index = pop_index;

  // the stream position, not the stored index, tells where word 4 leaves
  assign ds_payload = (send_state == SEND_STREAM) && (last_word == LAST_WORD) &&
      (rsp_count == {1'b0, WORD_PAYLOAD});

endmodule
