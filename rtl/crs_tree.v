`include "crs_defs.vh"

module crs_tree (
    input                      clk,
    input                      rst_n,
    input                      fv_valid,
    input  [              5:0] fv_index,
    input  [             15:0] fv_data,
    input                      fv_slot,
    input                      fv_last,
    input                      fv_ue,
    output                     tree_ready,
    input  [2*`CRS_SLOT_W-1:0] slot_info,
    input  [              1:0] bank_bad,
    input  [              1:0] bank_clear,
    input                      bank_req_valid,
    output                     bank_req_ready,
    input                      bank_req_write,
    input                      bank_req_bank,
    input                      bank_req_root,
    input  [             12:0] bank_req_addr,
    input  [             55:0] bank_req_data,
    output                     bank_rsp_valid,
    output [             55:0] bank_rsp_data,
    output                     bank_rsp_ue,
    output                     res_valid,
    output                     res_slot,
    output [              3:0] res_class,
    output [             23:0] res_margin,
    output [            191:0] res_scores,
    output [              7:0] res_flags,
    output [              1:0] bank_bad_set,
    output [              1:0] bank_init_busy,
    input                      scrub_en,
    input                      scrub_tick,
    output                     err_valid,
    output                     err_ue,
    output [              5:0] err_mem,
    output [             15:0] err_addr,
    output [              2:0] err_ce_count,
    output [              2:0] err_ue_count,
    output                     err_lost,
    output                     tmr_fix,
    input                      event_clear,
    output                     ctl_abort
);


  localparam CLASSES = `CRS_CLASSES;
  localparam SCORE_W = `CRS_SCORE_W;
  localparam NODE_W = `CRS_NODE_W;
  localparam SLOT_W = `CRS_SLOT_W;
  localparam SOURCES = 12;
  localparam SOURCE_ADDR_W = 11;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOAD = 3'd1;
  localparam [2:0] ST_START = 3'd2;
  localparam [2:0] ST_WALK = 3'd3;
  localparam [2:0] ST_RANK = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  localparam [SCORE_W-1:0] SCORE_MIN = {1'b1, {(SCORE_W - 1) {1'b0}}};

  // event control, in TMR words
  wire    [                      2:0] state;
  reg     [                      2:0] state_next;
  wire                                slot;
  wire                                bank;
  wire    [                      6:0] trees;
  wire    [                      3:0] classes;
  wire    [                      2:0] rank_index;
  wire    [                      9:0] word_fix;
  wire                               store_fix;
  wire                               count_fix;
  wire    [                      1:0] bank_fix;
  reg     [              SCORE_W-1:0] lowconf_reg;
  reg                                 fe_ue_reg;
  reg                                 no_bank_reg;
  reg                                 malformed_reg;
  reg                                 bank_ue_reg;
  reg                                 window_ue_reg;
  reg                                 clear_hold_reg;

  reg     [      CLASSES*SCORE_W-1:0] score_reg;
  reg     [              SCORE_W-1:0] best_reg;
  reg     [              SCORE_W-1:0] second_reg;
  reg     [                      2:0] best_class_reg;

  reg                                 res_valid_reg;
  reg     [                      3:0] res_class_reg;
  reg     [              SCORE_W-1:0] res_margin_reg;
  reg     [                      7:0] res_flags_reg;

  // next values of the event flags, ranking and result, and their check bits
  reg     [              SCORE_W-1:0] lowconf_next;
  reg                                 fe_ue_next;
  reg                                 no_bank_next;
  reg                                 malformed_next;
  reg                                 bank_ue_next;
  reg                                 window_ue_next;
  reg     [              SCORE_W-1:0] best_next;
  reg     [              SCORE_W-1:0] second_next;
  reg     [                      2:0] best_class_next;
  reg                                 res_valid_next;
  reg     [                      3:0] res_class_next;
  reg     [              SCORE_W-1:0] res_margin_next;
  reg     [                      7:0] res_flags_next;
  reg     [                      2:0] check_reg;
  wire    [                      2:0] check_next;
  wire    [                      2:0] check_now;
  wire                                engine_fail;
  wire                                walker_fail;
  wire                                result_bad;
  wire                                walker_bad;

  // window response pipeline, voted values
  wire                                w1_valid;
  wire                                w1_bank;
  wire                                w1_root;
  wire                                w1_write;
  wire                                w2_valid;
  wire                                w2_bank;
  wire                                w2_root;
  wire                                w2_write;

  // error report holding places and port, voted values
  wire    [              SOURCES-1:0] hold_valid;
  wire    [              SOURCES-1:0] hold_ue_reg;
  wire    [SOURCES*SOURCE_ADDR_W-1:0] hold_addr_reg;
  wire                                err_valid_reg;
  wire                                err_ue_reg;
  wire    [                      5:0] err_mem_reg;
  wire    [        SOURCE_ADDR_W-1:0] err_addr_reg;
  wire                                err_lost_reg;
  reg     [                      5:0] sent_mem;
  wire    [              SOURCES-1:0] hold_fix;
  wire                                port_fix;
  reg                                 sent_ue;
  reg     [        SOURCE_ADDR_W-1:0] sent_addr;
  wire    [                      1:0] bank_bad_set_next;

  wire    [                      6:0] slot_trees;
  wire    [                      3:0] slot_classes;
  wire                                slot_bank;
  wire                                vector_end;
  wire                                vector_take;

  wire                                store_init_busy;
  wire                                store_rsp_ue;
  wire    [                     15:0] store_rsp_data;

  wire                                walk_start;
  wire                                walk_owns;
  wire                                walker_busy;
  wire                                root_rd_valid;
  wire    [                      5:0] root_rd_addr;
  wire                                node_rd_valid;
  wire    [                     12:0] node_rd_addr;
  wire                                feat_rd_valid;
  wire    [                      5:0] feat_rd_addr;
  wire                                leaf_valid;
  wire    [                      2:0] leaf_class;
  wire    [                     15:0] leaf_score;
  wire                                walk_malformed;
  wire                                walk_bank_ue;
  wire                                walk_window_ue;

  wire                                req_accept;
  wire    [                      1:0] bank_init;
  wire    [             2*NODE_W-1:0] bank_node_rsp_data;
  wire    [                      1:0] bank_node_rsp_ue;
  wire    [                      1:0] bank_root_rsp_valid;
  wire    [                 2*13-1:0] bank_root_rsp_data;
  wire    [                      1:0] bank_root_rsp_ue;
  wire    [                      9:0] bank_err_valid;
  wire    [                      9:0] bank_err_ue;
  wire    [                    109:0] bank_err_addr;
  wire    [                      1:0] root_drop_valid;
  wire    [                      1:0] root_drop_ue;
  wire                                store_drop_valid;
  wire                                store_drop_ue;
  wire                                store_err_valid;
  wire                                store_err_ue;
  wire    [                      5:0] store_err_addr;

  wire    [              SOURCES-1:0] source_valid;
  wire    [              SOURCES-1:0] source_ue;
  wire    [SOURCES*SOURCE_ADDR_W-1:0] source_addr;
  reg     [              SOURCES-1:0] source_take;
  reg     [                      3:0] source_pick;
  reg                                 source_any;

  wire    [              SCORE_W-1:0] rank_score;
  wire    [              SCORE_W-1:0] margin;
  wire                                unclassified;
  integer                             i;

  // verilator lint_off UNUSEDSIGNAL
  // reads answer with a fixed latency, and the slot fields other than the engine's own are unused
  wire    [               SLOT_W-1:0] slot_fields;
  wire    [                      1:0] bank_node_rsp_valid;
  wire                                store_rsp_valid;
  wire                                store_rsp_ce;
  wire                                store_scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL

  // slot fields at the end of the vector
  assign slot_fields = fv_slot ? slot_info[SLOT_W+:SLOT_W] : slot_info[0+:SLOT_W];
  assign slot_bank = slot_fields[`CRS_SLOT_BANK];
  assign slot_trees = (slot_fields[`CRS_SLOT_TREES_MSB:`CRS_SLOT_TREES_LSB] > 7'd64) ? 7'd64 :
      slot_fields[`CRS_SLOT_TREES_MSB:`CRS_SLOT_TREES_LSB];
  assign slot_classes = (slot_fields[`CRS_SLOT_CLASSES_MSB:`CRS_SLOT_CLASSES_LSB] < 4'd2) ? 4'd2 :
      (slot_fields[`CRS_SLOT_CLASSES_MSB:`CRS_SLOT_CLASSES_LSB] > 4'd8) ? 4'd8 :
      slot_fields[`CRS_SLOT_CLASSES_MSB:`CRS_SLOT_CLASSES_LSB];

  // vector entries in the cycle of a clear and the next one belong to the cleared event
  assign vector_take = fv_valid & ((state == ST_IDLE) | (state == ST_LOAD)) & ~event_clear &
      ~clear_hold_reg;
  assign vector_end = vector_take & fv_last;
  assign tree_ready = (state == ST_IDLE) & ~store_init_busy;

  // event control
  always @(*) begin
    state_next = state;
    case (state)
      ST_IDLE, ST_LOAD: begin
        if (vector_end) begin
          state_next = (bank_bad[slot_bank] | (slot_trees == 7'd0)) ? ST_RANK : ST_START;
        end else if (vector_take) begin
          state_next = ST_LOAD;
        end
      end
      ST_START: begin
        if (!bank_init[bank]) state_next = ST_WALK;
      end
      ST_WALK: begin
        if (!walker_busy) state_next = ST_RANK;
      end
      ST_RANK: begin
        if ({1'b0, rank_index} == classes - 4'd1) state_next = ST_DONE;
      end
      default: state_next = ST_IDLE;
    endcase
    if (event_clear) state_next = ST_IDLE;
  end

  // A flipped state, tree count, class count or rank index could stop the walk or the ranking
  // and hold tree_ready low, so these are voted. The state and the rank index are rewritten every
  // cycle, the slot fields at the end of the vector.
  crs_tmr_word #(
      .WIDTH(3),
      .RESET(ST_IDLE)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(state_next),
      .value(state),
      .fix(word_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'd0)
  ) u_rank_index (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(((state == ST_RANK) & ~event_clear) ? rank_index + 3'd1 : 3'd0),
      .value(rank_index),
      .fix(word_fix[1])
  );

  crs_tmr_word #(
      .WIDTH(6),
      .RESET(6'd0)
  ) u_slot_fields (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(vector_end | event_clear),
      .wr_data(event_clear ? 6'd0 : {fv_slot, slot_bank, slot_classes}),
      .value({slot, bank, classes}),
      .fix(word_fix[2])
  );

  crs_tmr_word #(
      .WIDTH(7),
      .RESET(7'd0)
  ) u_trees (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(vector_end | event_clear),
      .wr_data(event_clear ? 7'd0 : slot_trees),
      .value(trees),
      .fix(word_fix[3])
  );

  assign tmr_fix = |{word_fix, store_fix, bank_fix, count_fix, hold_fix, port_fix};

  // event flags
  always @(*) begin
    lowconf_next   = lowconf_reg;
    fe_ue_next     = fe_ue_reg;
    no_bank_next   = no_bank_reg;
    malformed_next = malformed_reg;
    bank_ue_next   = bank_ue_reg;
    window_ue_next = window_ue_reg;
    if (vector_end) begin
      lowconf_next   = slot_fields[`CRS_SLOT_LOWCONF_MSB:`CRS_SLOT_LOWCONF_LSB];
      fe_ue_next     = slot_fields[`CRS_SLOT_FLAGS_LSB+`CRS_SFLAG_FE_UE];
      no_bank_next   = bank_bad[slot_bank] | (slot_trees == 7'd0);
      malformed_next = 1'b0;
      bank_ue_next   = 1'b0;
    end else begin
      if (walk_malformed) malformed_next = 1'b1;
      if (walk_bank_ue) bank_ue_next = 1'b1;
    end
    if (vector_take & (state == ST_IDLE)) window_ue_next = fv_ue;
    else if ((vector_take & fv_ue) | walk_window_ue) window_ue_next = 1'b1;
    if (event_clear) begin
      lowconf_next   = {SCORE_W{1'b0}};
      fe_ue_next     = 1'b0;
      no_bank_next   = 1'b0;
      malformed_next = 1'b0;
      bank_ue_next   = 1'b0;
      window_ue_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lowconf_reg   <= {SCORE_W{1'b0}};
      fe_ue_reg     <= 1'b0;
      no_bank_reg   <= 1'b0;
      malformed_reg <= 1'b0;
      bank_ue_reg   <= 1'b0;
      window_ue_reg <= 1'b0;
      clear_hold_reg <= 1'b0;
    end else begin
      lowconf_reg   <= lowconf_next;
      fe_ue_reg     <= fe_ue_next;
      no_bank_reg   <= no_bank_next;
      malformed_reg <= malformed_next;
      bank_ue_reg   <= bank_ue_next;
      window_ue_reg <= window_ue_next;
      clear_hold_reg <= event_clear;
    end
  end

  // feature vector store
  crs_ram_secded #(
      .DATA_W (`CRS_FEATURE_W),
      .DEPTH  (`CRS_FEATURES),
      .ADDR_W (6),
      .BACKEND(0),
      .MEM_ID (`CRS_MEM_FEATURE_VEC)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_start (1'b0),
      .init_busy  (store_init_busy),
      .rd_valid   (feat_rd_valid),
      .rd_addr    (feat_rd_addr),
      .wr_valid   (vector_take),
      .wr_addr    (fv_index),
      .wr_data    (fv_data),
      .rsp_valid  (store_rsp_valid),
      .rsp_data   (store_rsp_data),
      .rsp_ce     (store_rsp_ce),
      .rsp_ue     (store_rsp_ue),
      .scrub_en   (scrub_en),
      .scrub_tick (scrub_tick),
      .scrub_wrap (store_scrub_wrap),
      .err_valid  (store_err_valid),
      .err_ue     (store_err_ue),
      .err_addr   (store_err_addr),
      .err_drop   (store_drop_valid),
      .err_drop_ue(store_drop_ue),
      .tmr_fix    (store_fix)
  );

  // walkers
  assign walk_start = (state == ST_START) & ~bank_init[bank];
  assign walk_owns  = (state == ST_START) | (state == ST_WALK);

  crs_tree_walker u_walker (
      .clk           (clk),
      .rst_n         (rst_n),
      .event_clear   (event_clear),
      .start         (walk_start),
      .tree_count    (trees),
      .root_rd_valid (root_rd_valid),
      .root_rd_addr  (root_rd_addr),
      .root_rsp_valid(bank_root_rsp_valid[bank]),
      .root_rsp_data (bank_root_rsp_data[bank*13+:13]),
      .root_rsp_ue   (bank_root_rsp_ue[bank]),
      .node_rd_valid (node_rd_valid),
      .node_rd_addr  (node_rd_addr),
      .node_rsp_data (bank_node_rsp_data[bank*NODE_W+:NODE_W]),
      .node_rsp_ue   (bank_node_rsp_ue[bank]),
      .feat_rd_valid (feat_rd_valid),
      .feat_rd_addr  (feat_rd_addr),
      .feat_rsp_data (store_rsp_data),
      .feat_rsp_ue   (store_rsp_ue),
      .leaf_valid    (leaf_valid),
      .leaf_class    (leaf_class),
      .leaf_score    (leaf_score),
      .malformed     (walk_malformed),
      .bank_ue       (walk_bank_ue),
      .window_ue     (walk_window_ue),
      .busy          (walker_busy),
      .ctl_fail      (walker_bad),
      .tmr_fix       (word_fix[4])
  );

  // class scores, one adder
  always @(posedge clk) begin
    if (vector_end | event_clear) begin
      score_reg <= {CLASSES * SCORE_W{1'b0}};
    end else if (leaf_valid) begin
      score_reg[leaf_class*SCORE_W+:SCORE_W] <= score_reg[leaf_class*SCORE_W+:SCORE_W] +
          {{(SCORE_W - 16) {leaf_score[15]}}, leaf_score};
    end
  end

  // argmax, one class per cycle, ties to the lower class
  assign rank_score = score_reg[rank_index*SCORE_W+:SCORE_W];

  always @(*) begin
    best_next       = best_reg;
    second_next     = second_reg;
    best_class_next = best_class_reg;
    if (state == ST_RANK) begin
      if (rank_index == 3'd0) begin
        best_next       = rank_score;
        second_next     = SCORE_MIN;
        best_class_next = 3'd0;
      end else if ($signed(rank_score) > $signed(best_reg)) begin
        best_next       = rank_score;
        second_next     = best_reg;
        best_class_next = rank_index;
      end else if ($signed(rank_score) > $signed(second_reg)) begin
        second_next = rank_score;
      end
    end
    if (event_clear) begin
      best_next       = {SCORE_W{1'b0}};
      second_next     = {SCORE_W{1'b0}};
      best_class_next = 3'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      best_reg       <= {SCORE_W{1'b0}};
      second_reg     <= {SCORE_W{1'b0}};
      best_class_reg <= 3'd0;
    end else begin
      best_reg       <= best_next;
      second_reg     <= second_next;
      best_class_reg <= best_class_next;
    end
  end

  // result
  // best is never below second and their distance is far inside 24 bits
  assign margin = best_reg - second_reg;
  assign unclassified = no_bank_reg | malformed_reg | bank_ue_reg | window_ue_reg | fe_ue_reg;

  always @(*) begin
    res_valid_next  = (state == ST_DONE) & ~event_clear;
    res_class_next  = res_class_reg;
    res_margin_next = res_margin_reg;
    res_flags_next  = res_flags_reg;
    if (state == ST_DONE) begin
      res_class_next = unclassified ? `CRS_CLASS_NONE : {1'b0, best_class_reg};
      res_margin_next = margin;
      res_flags_next = 8'd0;
      res_flags_next[`CRS_DFLAG_WINDOW_UE] = window_ue_reg;
      res_flags_next[`CRS_DFLAG_UNCLASSIFIED] = unclassified;
      res_flags_next[`CRS_DFLAG_MALFORMED] = malformed_reg;
      res_flags_next[`CRS_DFLAG_NO_BANK] = no_bank_reg;
      res_flags_next[`CRS_DFLAG_BANK_UE] = bank_ue_reg;
      res_flags_next[`CRS_DFLAG_LOW_CONF] = (margin < lowconf_reg);
    end
    if (event_clear) begin
      res_class_next  = 4'd0;
      res_margin_next = {SCORE_W{1'b0}};
      res_flags_next  = 8'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg  <= 1'b0;
      res_class_reg  <= 4'd0;
      res_margin_reg <= {SCORE_W{1'b0}};
      res_flags_reg  <= 8'd0;
    end else begin
      res_valid_reg  <= res_valid_next;
      res_class_reg  <= res_class_next;
      res_margin_reg <= res_margin_next;
      res_flags_reg  <= res_flags_next;
    end
  end

  // One parity bit each over the event flags, the ranking and the result, formed from the values
  // registered next. A failure is reported as uncorrectable and aborts the events in flight.
  assign check_next = {
    ^{res_valid_next, res_class_next, res_margin_next, res_flags_next},
    ^{best_next, second_next, best_class_next},
    ^{lowconf_next, fe_ue_next, no_bank_next, malformed_next, bank_ue_next, window_ue_next,
        event_clear}
  };
  assign check_now = {
    ^{res_valid_reg, res_class_reg, res_margin_reg, res_flags_reg},
    ^{best_reg, second_reg, best_class_reg},
    ^{lowconf_reg, fe_ue_reg, no_bank_reg, malformed_reg, bank_ue_reg, window_ue_reg,
        clear_hold_reg}
  };

  always @(posedge clk) begin
    if (!rst_n) check_reg <= 3'd0;
    else check_reg <= check_next;
  end

  // The failures are voted, and the abort and the report both take the voted flags, so that an
  // abort never comes without its count.
  crs_tmr_word #(
      .WIDTH(2),
      .RESET(2'd0)
  ) u_fail (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({walker_bad, |(check_now ^ check_reg)}),
      .value({walker_fail, engine_fail}),
      .fix(word_fix[5])
  );

  assign ctl_abort = engine_fail | walker_fail;

  // The record writer takes a result in the cycle it is given, and its clear comes two cycles
  // after a failure is found. A result whose own check fails in that cycle, or that is given with
  // the abort, is therefore held back, so the event ends without it.
  assign result_bad = check_now[2] ^ check_reg[2];
  assign res_valid = res_valid_reg & ~result_bad & ~ctl_abort;
  assign res_slot = slot;
  assign res_class = res_class_reg;
  assign res_margin = res_margin_reg;
  assign res_scores = score_reg;
  assign res_flags = res_flags_reg;

  // bank window, held while the bank sweeps or is walked
  assign bank_req_ready = ~bank_init[bank_req_bank] & ~(walk_owns & (bank_req_bank == bank));
  assign req_accept = bank_req_valid & bank_req_ready;

  // A lost response would hold the register file's window for ever, so both stages are voted.
  // Each is written every cycle, so a flipped copy is rewritten with the next value. The request
  // fields are taken only with an accepted request, because they are unreset data without one.
  crs_tmr_word #(
      .WIDTH(4),
      .RESET(4'd0)
  ) u_window_first (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({req_accept, req_accept & bank_req_bank, req_accept & bank_req_root, req_accept & bank_req_write}),
      .value({w1_valid, w1_bank, w1_root, w1_write}),
      .fix(word_fix[6])
  );

  crs_tmr_word #(
      .WIDTH(4),
      .RESET(4'd0)
  ) u_window_second (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({w1_valid, w1_bank, w1_root, w1_write}),
      .value({w2_valid, w2_bank, w2_root, w2_write}),
      .fix(word_fix[7])
  );

  assign bank_rsp_valid = w2_valid;
  assign bank_rsp_data = w2_write ? {NODE_W{1'b0}} :
      w2_root ? {{(NODE_W - 13) {1'b0}}, bank_root_rsp_data[w2_bank*13+:13]} :
      bank_node_rsp_data[w2_bank*NODE_W+:NODE_W];
  assign bank_rsp_ue = w2_valid & ~w2_write &
      (w2_root ? bank_root_rsp_ue[w2_bank] : bank_node_rsp_ue[w2_bank]);

  // two banks
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire window_hit = req_accept & (bank_req_bank == b);
      wire walker_here = walk_owns & (bank == b);

      crs_tree_bank #(
          .MACRO_ID(b ? `CRS_MEM_BANK1 : `CRS_MEM_BANK0),
          .ROOT_ID (b ? `CRS_MEM_ROOT1 : `CRS_MEM_ROOT0)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .init_start(bank_clear[b]),
          .init_busy(bank_init[b]),
          .node_rd_valid (walker_here ? node_rd_valid : window_hit & ~bank_req_root & ~bank_req_write),
          .node_rd_addr(walker_here ? node_rd_addr : bank_req_addr),
          .node_wr_valid(window_hit & ~bank_req_root & bank_req_write),
          .node_wr_addr(bank_req_addr),
          .node_wr_data(bank_req_data),
          .node_rsp_valid(bank_node_rsp_valid[b]),
          .node_rsp_data(bank_node_rsp_data[b*NODE_W+:NODE_W]),
          .node_rsp_ue(bank_node_rsp_ue[b]),
          .root_rd_valid (walker_here ? root_rd_valid : window_hit & bank_req_root & ~bank_req_write),
          .root_rd_addr(walker_here ? root_rd_addr : bank_req_addr[5:0]),
          .root_wr_valid(window_hit & bank_req_root & bank_req_write),
          .root_wr_addr(bank_req_addr[5:0]),
          .root_wr_data(bank_req_data[12:0]),
          .root_rsp_valid(bank_root_rsp_valid[b]),
          .root_rsp_data(bank_root_rsp_data[b*13+:13]),
          .root_rsp_ue(bank_root_rsp_ue[b]),
          .scrub_en(scrub_en),
          .scrub_tick(scrub_tick),
          .err_valid(bank_err_valid[b*5+:5]),
          .err_ue(bank_err_ue[b*5+:5]),
          .err_addr(bank_err_addr[b*55+:55]),
          .root_drop_valid(root_drop_valid[b]),
          .root_drop_ue(root_drop_ue[b]),
          .tmr_fix(bank_fix[b])
      );
    end
  endgenerate

  assign bank_init_busy = bank_init;

  // bad-bank pulses, voted because a lost one leaves a bank with an uncorrectable word in use
  assign bank_bad_set_next = {
    (|(bank_err_valid[9:5] & bank_err_ue[9:5])) | root_drop_ue[1],
    (|(bank_err_valid[4:0] & bank_err_ue[4:0])) | root_drop_ue[0]
  };

  crs_tmr_word #(
      .WIDTH(2),
      .RESET(2'd0)
  ) u_bad_set (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(bank_bad_set_next),
      .value(bank_bad_set),
      .fix(word_fix[8])
  );

  // error reports, one per cycle in memory ID order
  assign source_valid = {
    engine_fail | walker_fail,
    store_err_valid,
    bank_err_valid[9],
    bank_err_valid[4],
    bank_err_valid[8:5],
    bank_err_valid[3:0]
  };
  assign source_ue = {
    1'b1, store_err_ue, bank_err_ue[9], bank_err_ue[4], bank_err_ue[8:5], bank_err_ue[3:0]
  };
  assign source_addr = {
    {(SOURCE_ADDR_W - 1) {1'b0}},
    ~engine_fail,
    {(SOURCE_ADDR_W - 6) {1'b0}},
    store_err_addr,
    bank_err_addr[109:55+44],
    bank_err_addr[54:44],
    bank_err_addr[55+43:55],
    bank_err_addr[43:0]
  };

  always @(*) begin
    source_take = {SOURCES{1'b0}};
    source_pick = 4'd0;
    source_any  = 1'b0;
    for (i = SOURCES - 1; i >= 0; i = i - 1) begin
      if (hold_valid[i]) begin
        source_take    = {SOURCES{1'b0}};
        source_take[i] = 1'b1;
        source_pick    = i[3:0];
        source_any     = 1'b1;
      end
    end
  end

  // the one-hot take selects the report, so no index reaches past the holding places
  always @(*) begin
    sent_ue   = 1'b0;
    sent_addr = {SOURCE_ADDR_W{1'b0}};
    for (i = 0; i < SOURCES; i = i + 1) begin
      sent_ue = sent_ue | (source_take[i] & hold_ue_reg[i]);
      sent_addr = sent_addr |
          ({SOURCE_ADDR_W{source_take[i]}} & hold_addr_reg[i*SOURCE_ADDR_W+:SOURCE_ADDR_W]);
    end
  end

  // a flipped wait would lose a report or log a stale one
  crs_tmr_word #(
      .WIDTH(SOURCES),
      .RESET({SOURCES{1'b0}})
  ) u_report_wait (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data((hold_valid & ~source_take) | source_valid),
      .value(hold_valid),
      .fix(word_fix[9])
  );

  always @(*) begin
    case (source_pick)
      4'd8: sent_mem = `CRS_MEM_ROOT0;
      4'd9: sent_mem = `CRS_MEM_ROOT1;
      4'd10: sent_mem = `CRS_MEM_FEATURE_VEC;
      4'd11: sent_mem = `CRS_MEM_CTL_TREE;
      default: sent_mem = `CRS_MEM_BANK0 + {2'd0, source_pick};
    endcase
  end

  crs_tmr_word #(
      .WIDTH(SOURCE_ADDR_W + 9),
      .RESET({(SOURCE_ADDR_W + 9) {1'b0}})
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        source_any,
        (|(hold_valid & ~source_take & source_valid)) | (|root_drop_valid) | store_drop_valid,
        sent_ue,
        sent_mem,
        sent_addr
      }),
      .value({err_valid_reg, err_lost_reg, err_ue_reg, err_mem_reg, err_addr_reg}),
      .fix(port_fix)
  );

  crs_err_tally #(
      .SOURCES(SOURCES + 4)
  ) u_err_count (
      .clk(clk),
      .rst_n(rst_n),
      .found_valid({engine_fail & walker_fail, store_drop_valid, root_drop_valid, source_valid}),
      .found_ue({1'b1, store_drop_ue, root_drop_ue, source_ue}),
      .ce_count(err_ce_count),
      .ue_count(err_ue_count),
      .tmr_fix(count_fix)
  );

  assign err_lost = err_lost_reg;

  // a report that finds its place still full replaces the waiting one
  genvar place;
  generate
    for (place = 0; place < SOURCES; place = place + 1) begin : g_hold
      crs_tmr_word #(
          .WIDTH(SOURCE_ADDR_W + 1),
          .RESET({(SOURCE_ADDR_W + 1) {1'b0}})
      ) u_report (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(source_valid[place]),
          .wr_data({source_ue[place], source_addr[place*SOURCE_ADDR_W+:SOURCE_ADDR_W]}),
          .value({hold_ue_reg[place], hold_addr_reg[place*SOURCE_ADDR_W+:SOURCE_ADDR_W]}),
          .fix(hold_fix[place])
      );
    end
  endgenerate

  assign err_valid = err_valid_reg;
  assign err_ue    = err_ue_reg;
  assign err_mem   = err_mem_reg;
  assign err_addr  = {{(16 - SOURCE_ADDR_W) {1'b0}}, err_addr_reg};

endmodule
