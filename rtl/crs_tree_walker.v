`include "crs_defs.vh"

module crs_tree_walker (
    input         clk,
    input         rst_n,
    input         event_clear,
    input         start,
    input  [ 6:0] tree_count,
    output        root_rd_valid,
    output [ 5:0] root_rd_addr,
    input         root_rsp_valid,
    input  [12:0] root_rsp_data,
    input         root_rsp_ue,
    output        node_rd_valid,
    output [12:0] node_rd_addr,
    input  [55:0] node_rsp_data,
    input         node_rsp_ue,
    output        feat_rd_valid,
    output [ 5:0] feat_rd_addr,
    input  [15:0] feat_rsp_data,
    input         feat_rsp_ue,
    output        leaf_valid,
    output [ 2:0] leaf_class,
    output [15:0] leaf_score,
    output        malformed,
    output        bank_ue,
    output        window_ue,
    output        busy,
    output        ctl_fail,
    output        tmr_fix
);

  localparam WALKERS = 4;
  localparam NODE_ADDR_W = 13;
  localparam DEPTH_W = 4;
  localparam ROOT_SLOTS = 4;
  localparam [DEPTH_W-1:0] DEPTH_LIMIT = `CRS_DEPTH;

  // node word fields
  localparam LEAF_BIT = 55;
  localparam INDEX_LSB = 49;
  localparam THRESHOLD_LSB = 33;
  localparam LEFT_LSB = 13;
  localparam RIGHT_LSB = 0;
  localparam CLASS_LSB = 52;

  reg         [                    1:0] phase_reg;
  reg         [                    1:0] phase_next;

  // walker contexts
  reg         [            WALKERS-1:0] cont_reg;
  reg         [    WALKERS*DEPTH_W-1:0] depth_reg;
  reg         [         WALKERS*16-1:0] threshold_reg;
  reg         [WALKERS*NODE_ADDR_W-1:0] left_reg;
  reg         [WALKERS*NODE_ADDR_W-1:0] right_reg;

  // run flag and root index, in TMR words
  wire                                  active;
  wire        [                    6:0] root_index;
  wire        [                    1:0] word_fix;

  // root prefetch
  reg                                   r1_valid_reg;
  reg                                   r2_valid_reg;
  reg         [      ROOT_SLOTS*14-1:0] root_fifo_reg;
  reg         [                    1:0] root_head_reg;
  reg         [                    1:0] root_tail_reg;
  reg         [                    2:0] root_count_reg;
  reg                                   r1_valid_next;
  reg                                   r2_valid_next;
  reg         [                    1:0] root_head_next;
  reg         [                    1:0] root_tail_next;
  reg         [                    2:0] root_count_next;

  // node read pipeline
  reg                                   a1_valid_reg;
  reg         [                    1:0] a1_walker_reg;
  reg         [            DEPTH_W-1:0] a1_depth_reg;
  reg                                   a2_valid_reg;
  reg         [                    1:0] a2_walker_reg;
  reg         [            DEPTH_W-1:0] a2_depth_reg;
  reg         [            WALKERS-1:0] cont_next;

  reg                                   leaf_valid_reg;
  reg         [                    2:0] leaf_class_reg;
  reg         [                   15:0] leaf_score_reg;
  reg                                   malformed_reg;
  reg                                   bank_ue_reg;
  reg                                   window_ue_reg;

  // check bits: one per walker context, one per root entry and one over the pipeline control
  reg         [            WALKERS-1:0] context_parity_reg;
  reg         [         ROOT_SLOTS-1:0] root_parity_reg;
  reg                                   pipe_parity_reg;
  reg                                   pipe_parity_next;
  wire        [            WALKERS-1:0] context_bad;
  wire        [            WALKERS-1:0] context_now;
  wire        [         ROOT_SLOTS-1:0] root_now;
  wire        [         ROOT_SLOTS-1:0] root_bad;
  wire                                  pipe_bad;

  wire                                  walker_cont;
  wire signed [                   15:0] walker_threshold;
  wire        [        NODE_ADDR_W-1:0] walker_left;
  wire        [        NODE_ADDR_W-1:0] walker_right;
  wire        [            DEPTH_W-1:0] walker_depth;
  wire                                  go_left;
  wire                                  root_ready;
  wire        [                   13:0] root_head;
  wire                                  root_pop;
  wire                                  root_push;
  wire                                  issue;
  wire        [        NODE_ADDR_W-1:0] issue_addr;
  wire        [            DEPTH_W-1:0] issue_depth;
  wire        [                    2:0] root_pending;
  wire                                  node_leaf;
  wire                                  node_deep;
  wire                                  node_follow;
  wire                                  finished;

  // walker in its issue slot
  assign walker_cont = cont_reg[phase_reg];
  assign walker_threshold = threshold_reg[phase_reg*16+:16];
  assign walker_left = left_reg[phase_reg*NODE_ADDR_W+:NODE_ADDR_W];
  assign walker_right = right_reg[phase_reg*NODE_ADDR_W+:NODE_ADDR_W];
  assign walker_depth = depth_reg[phase_reg*DEPTH_W+:DEPTH_W];
  assign go_left = $signed(feat_rsp_data) < walker_threshold;

  assign root_head = root_fifo_reg[root_head_reg*14+:14];
  assign root_ready = (root_count_reg != 3'd0);
  assign root_pop = active & ~walker_cont & root_ready;
  assign issue = active & (walker_cont | (root_ready & ~root_head[13]));
  assign issue_addr = walker_cont ? (go_left ? walker_left : walker_right) : root_head[12:0];
  assign issue_depth = walker_cont ? walker_depth + 1'b1 : {{(DEPTH_W - 1) {1'b0}}, 1'b1};

  // phase and run state
  always @(*) begin
    phase_next = event_clear ? 2'd0 : phase_reg + 2'd1;
  end

  always @(posedge clk) begin
    if (!rst_n) phase_reg <= 2'd0;
    else phase_reg <= phase_next;
  end

  // A flipped root index above the tree count would never finish the walk, so the run flag and
  // the root index are voted.
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_active (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(~event_clear & (start | (active & ~finished))),
      .value(active),
      .fix(word_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(7),
      .RESET(7'd0)
  ) u_root_index (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(start | root_rd_valid | event_clear),
      .wr_data((start | event_clear) ? 7'd0 : root_index + 7'd1),
      .value(root_index),
      .fix(word_fix[1])
  );

  assign tmr_fix = |word_fix;

  // root prefetch, at most four roots read ahead
  assign root_pending = root_count_reg + {2'd0, r1_valid_reg} + {2'd0, r2_valid_reg};
  assign root_rd_valid = active & (root_index < tree_count) & (root_pending < 3'd4);
  assign root_rd_addr = root_index[5:0];
  assign root_push = root_rsp_valid & r2_valid_reg;

  always @(*) begin
    r1_valid_next   = root_rd_valid;
    r2_valid_next   = r1_valid_reg;
    root_head_next  = root_head_reg + {1'b0, root_pop};
    root_tail_next  = root_tail_reg + {1'b0, root_push};
    root_count_next = root_count_reg + {2'd0, root_push} - {2'd0, root_pop};
    if (event_clear) begin
      r1_valid_next   = 1'b0;
      r2_valid_next   = 1'b0;
      root_head_next  = 2'd0;
      root_tail_next  = 2'd0;
      root_count_next = 3'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg   <= 1'b0;
      r2_valid_reg   <= 1'b0;
      root_head_reg  <= 2'd0;
      root_tail_reg  <= 2'd0;
      root_count_reg <= 3'd0;
    end else begin
      r1_valid_reg   <= r1_valid_next;
      r2_valid_reg   <= r2_valid_next;
      root_head_reg  <= root_head_next;
      root_tail_reg  <= root_tail_next;
      root_count_reg <= root_count_next;
    end
  end

  // Each entry keeps the parity of the root read that it took, and an entry that is not written
  // takes its own parity again, so that a flip is found exactly once.
  always @(posedge clk) begin
    if (!rst_n) root_fifo_reg <= {ROOT_SLOTS * 14{1'b0}};
    else if (root_push) root_fifo_reg[root_tail_reg*14+:14] <= {root_rsp_ue, root_rsp_data};
  end

  always @(posedge clk) begin : root_parity
    integer e;
    if (!rst_n) root_parity_reg <= {ROOT_SLOTS{1'b0}};
    else
      for (e = 0; e < ROOT_SLOTS; e = e + 1)
        root_parity_reg[e] <= (root_push && root_tail_reg == e[1:0]) ? ^{root_rsp_ue, root_rsp_data} :
            root_now[e];
  end

  // node reads, one per cycle from the walker in its slot
  assign node_rd_valid = issue;
  assign node_rd_addr  = issue_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      a1_valid_reg  <= 1'b0;
      a2_valid_reg  <= 1'b0;
      a1_walker_reg <= 2'd0;
      a1_depth_reg  <= {DEPTH_W{1'b0}};
      a2_walker_reg <= 2'd0;
      a2_depth_reg  <= {DEPTH_W{1'b0}};
    end else begin
      a1_valid_reg  <= issue & ~event_clear;
      a2_valid_reg  <= a1_valid_reg & ~event_clear;
      a1_walker_reg <= phase_reg;
      a1_depth_reg  <= issue_depth;
      a2_walker_reg <= a1_walker_reg;
      a2_depth_reg  <= a1_depth_reg;
    end
  end

  // node decode, two cycles after the read
  assign node_leaf = node_rsp_data[LEAF_BIT];
  assign node_deep = (a2_depth_reg == DEPTH_LIMIT);
  assign node_follow = a2_valid_reg & ~node_rsp_ue & ~node_leaf & ~node_deep;
  assign feat_rd_valid = node_follow;
  assign feat_rd_addr = node_rsp_data[INDEX_LSB+:6];

  always @(*) begin
    cont_next = cont_reg;
    if (a2_valid_reg) cont_next[a2_walker_reg] = node_follow;
    if (event_clear) cont_next = {WALKERS{1'b0}};
  end

  always @(posedge clk) begin
    if (!rst_n) cont_reg <= {WALKERS{1'b0}};
    else cont_reg <= cont_next;
  end

  always @(posedge clk) begin
    if (node_follow) begin
      depth_reg[a2_walker_reg*DEPTH_W+:DEPTH_W] <= a2_depth_reg;
      threshold_reg[a2_walker_reg*16+:16] <= node_rsp_data[THRESHOLD_LSB+:16];
      left_reg[a2_walker_reg*NODE_ADDR_W+:NODE_ADDR_W] <= node_rsp_data[LEFT_LSB+:NODE_ADDR_W];
      right_reg[a2_walker_reg*NODE_ADDR_W+:NODE_ADDR_W] <= node_rsp_data[RIGHT_LSB+:NODE_ADDR_W];
    end
  end

  // A context is checked only while its walker continues. It is loaded with its parity, and a
  // context that is not loaded takes its own parity again.
  always @(posedge clk) begin : context_parity
    integer k;
    if (!rst_n) context_parity_reg <= {WALKERS{1'b0}};
    else
      for (k = 0; k < WALKERS; k = k + 1)
        context_parity_reg[k] <= (node_follow && a2_walker_reg == k[1:0]) ? ^{a2_depth_reg,
            node_rsp_data[THRESHOLD_LSB+:16], node_rsp_data[LEFT_LSB+:NODE_ADDR_W],
            node_rsp_data[RIGHT_LSB+:NODE_ADDR_W]} : context_now[k];
  end

  // leaves and error pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      leaf_valid_reg <= 1'b0;
      malformed_reg  <= 1'b0;
      bank_ue_reg    <= 1'b0;
      window_ue_reg  <= 1'b0;
      leaf_class_reg <= 3'd0;
    end else begin
      leaf_valid_reg <= ~event_clear & a2_valid_reg & ~node_rsp_ue & node_leaf;
      malformed_reg  <= ~event_clear & a2_valid_reg & ~node_rsp_ue & ~node_leaf & node_deep;
      bank_ue_reg    <= ~event_clear & ((a2_valid_reg & node_rsp_ue) | (root_pop & root_head[13]));
      window_ue_reg  <= ~event_clear & active & walker_cont & feat_rsp_ue;
      leaf_class_reg <= node_rsp_data[CLASS_LSB+:3];
    end
  end

  always @(posedge clk) begin
    leaf_score_reg <= node_rsp_data[15:0];
  end

  // pipeline control parity, formed from the values registered next
  always @(*) begin
    pipe_parity_next = ^{
      phase_next,
      cont_next,
      r1_valid_next,
      r2_valid_next,
      root_head_next,
      root_tail_next,
      root_count_next,
      issue & ~event_clear,
      a1_valid_reg & ~event_clear,
      phase_reg,
      issue_depth,
      a1_walker_reg,
      a1_depth_reg,
      ~event_clear & a2_valid_reg & ~node_rsp_ue & node_leaf,
      ~event_clear & a2_valid_reg & ~node_rsp_ue & ~node_leaf & node_deep,
      ~event_clear & ((a2_valid_reg & node_rsp_ue) | (root_pop & root_head[13])),
      ~event_clear & active & walker_cont & feat_rsp_ue,
      node_rsp_data[CLASS_LSB+:3]
    };
  end

  always @(posedge clk) begin
    if (!rst_n) pipe_parity_reg <= 1'b0;
    else pipe_parity_reg <= pipe_parity_next;
  end

  // checks, every cycle
  genvar w;
  generate
    for (w = 0; w < WALKERS; w = w + 1) begin : g_context_check
      assign context_now[w] = ^{
        depth_reg[w*DEPTH_W+:DEPTH_W],
        threshold_reg[w*16+:16],
        left_reg[w*NODE_ADDR_W+:NODE_ADDR_W],
        right_reg[w*NODE_ADDR_W+:NODE_ADDR_W]
      };
      assign context_bad[w] = cont_reg[w] & (context_parity_reg[w] != context_now[w]);
    end
    for (w = 0; w < ROOT_SLOTS; w = w + 1) begin : g_root_check
      assign root_now[w] = ^root_fifo_reg[w*14+:14];
      assign root_bad[w] = root_parity_reg[w] != root_now[w];
    end
  endgenerate

  assign pipe_bad = pipe_parity_reg != ^{
    phase_reg,
    cont_reg,
    r1_valid_reg,
    r2_valid_reg,
    root_head_reg,
    root_tail_reg,
    root_count_reg,
    a1_valid_reg,
    a2_valid_reg,
    a1_walker_reg,
    a1_depth_reg,
    a2_walker_reg,
    a2_depth_reg,
    leaf_valid_reg,
    malformed_reg,
    bank_ue_reg,
    window_ue_reg,
    leaf_class_reg
  };

  assign ctl_fail = (|context_bad) | (|root_bad) | pipe_bad;

  assign leaf_valid = leaf_valid_reg;
  assign leaf_class = leaf_class_reg;
  assign leaf_score = leaf_score_reg;
  assign malformed = malformed_reg;
  assign bank_ue = bank_ue_reg;
  assign window_ue = window_ue_reg;

  // done once every root is taken and no walk or leaf is in flight
  assign finished = active & ~start & (root_index == tree_count) & (root_pending == 3'd0) &
      (cont_reg == {WALKERS{1'b0}}) & ~a1_valid_reg & ~a2_valid_reg;
  assign busy = active | leaf_valid_reg | malformed_reg | bank_ue_reg | window_ue_reg;

endmodule
