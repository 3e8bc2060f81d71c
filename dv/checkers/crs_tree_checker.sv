module crs_tree_checker (
    input        clk,
    input        rst_n,
    input        fv_valid,
    input        fv_last,
    input        tree_ready,
    input        bank_req_valid,
    input        bank_req_ready,
    input        bank_req_write,
    input        bank_req_bank,
    input        bank_req_root,
    input [12:0] bank_req_addr,
    input [55:0] bank_req_data,
    input        bank_rsp_valid,
    input        res_valid,
    input [ 3:0] res_class,
    input [ 2:0] state_reg,
    input        bank_reg,
    input [ 6:0] trees_reg,
    input [ 3:0] classes,
    input        walk_owns,
    input [ 1:0] bank_init,
    input        node_rd_valid,
    input        leaf_valid,
    input [23:0] best_reg,
    input [23:0] second_reg,
    input [11:0] source_valid,
    input [11:0] hold_valid,
    input [11:0] source_take,
    input [ 6:0] walker_root_index,
    input        event_clear
);

  // set by a testbench while a flipped control register and its event clear are in flight
  bit control_upset = 1'b0;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOAD = 3'd1;
  localparam [2:0] ST_WALK = 3'd3;
  localparam [2:0] ST_RANK = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  wire       req_accept = bank_req_valid & bank_req_ready;
  reg  [1:0] outstanding_reg;

  always @(posedge clk) begin
    if (!rst_n) outstanding_reg <= 2'd0;
    else outstanding_reg <= outstanding_reg + {1'b0, req_accept} - {1'b0, bank_rsp_valid};
  end

  // bank window handshake
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      bank_req_valid && !bank_req_ready |=> bank_req_valid && $stable(
      bank_req_write
  ) && $stable(
      bank_req_bank
  ) && $stable(
      bank_req_root
  ) && $stable(
      bank_req_addr
  ) && $stable(
      bank_req_data
  ))
  else $error("crs_tree: window request changed before it was accepted");

  a_response_in_two :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) req_accept |-> ##2 bank_rsp_valid)
  else $error("crs_tree: window request without its response");

  a_response_has_request :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) bank_rsp_valid |-> outstanding_reg != 2'd0)
  else $error("crs_tree: window response without a request");

  a_window_not_walked_bank :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      req_accept |-> !(walk_owns && bank_req_bank == bank_reg))
  else $error("crs_tree: window access accepted on the walked bank");

  a_window_not_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) req_accept |-> !bank_init[bank_req_bank])
  else $error("crs_tree: window access accepted during the bank's init sweep");

  a_walk_not_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) node_rd_valid |-> !bank_init[bank_reg])
  else $error("crs_tree: node read during the bank's init sweep");

  // vector handshake
  a_vector_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      fv_valid |-> tree_ready || state_reg == ST_LOAD)
  else $error("crs_tree: vector entry while the engine is busy");

  a_vector_continuous :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) fv_valid && !fv_last |=> fv_valid)
  else $error("crs_tree: gap inside a vector");

  a_ready_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) tree_ready |-> state_reg == ST_IDLE)
  else $error("crs_tree: tree_ready with an event in flight");

  // an event clear leaves the engine idle in the next cycle
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) event_clear |=> state_reg == ST_IDLE &&
      !res_valid && !leaf_valid)
  else $error("crs_tree: event in flight after an event clear");

  // walk and result
  a_leaf_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) leaf_valid |-> state_reg == ST_WALK)
  else $error("crs_tree: leaf score outside the walk");

  a_every_tree_taken :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      state_reg == ST_WALK ##1 state_reg == ST_RANK |-> walker_root_index == trees_reg)
  else $error("crs_tree: walk ended before every tree was taken");

  // the ranking ends only with a class count of 2 to 8
  a_classes_range :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      state_reg != ST_IDLE && state_reg != ST_LOAD |-> classes >= 4'd2 && classes <= 4'd8)
  else $error("crs_tree: class count %0d", classes);

  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) res_valid |=> !res_valid)
  else $error("crs_tree: res_valid longer than one cycle");

  a_result_after_rank :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) res_valid |-> $past(state_reg) == ST_DONE)
  else $error("crs_tree: result without a ranking");

  a_margin_positive :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) state_reg == ST_DONE |-> $signed(
      best_reg
  ) >= $signed(
      second_reg
  ))
  else $error("crs_tree: best score below the second");

  a_class_range :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      res_valid |-> res_class < 4'd8 || res_class == 4'd15)
  else $error("crs_tree: class %0d out of range", res_class);

  // error reports
  a_report_kept :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      (source_valid & hold_valid & ~source_take) == 12'd0)
  else $error("crs_tree: an error report replaced one still waiting");

endmodule

module crs_tree_walker_checker (
    input       clk,
    input       rst_n,
    input       start,
    input       active_reg,
    input [1:0] phase_reg,
    input       a2_valid_reg,
    input [1:0] a2_walker_reg,
    input [3:0] a2_depth_reg,
    input       feat_rd_valid,
    input [2:0] root_count_reg,
    input       root_push,
    input       root_pop,
    input       root_rsp_valid,
    input       r2_valid_reg,
    input [6:0] root_index,
    input [6:0] tree_count
);

  bit control_upset = 1'b0;

  // the node answer belongs to the walker two slots back, and its feature answer comes in its next slot
  a_answer_walker :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      a2_valid_reg |-> a2_walker_reg == phase_reg - 2'd2)
  else $error("crs_tree_walker: node answer out of its walker's slot");

  a_feature_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) feat_rd_valid |-> ##2 phase_reg == $past(
      a2_walker_reg, 2
  ))
  else $error("crs_tree_walker: feature answer out of its walker's slot");

  a_depth_bound :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      a2_valid_reg |-> a2_depth_reg >= 4'd1 && a2_depth_reg <= 4'd8)
  else $error("crs_tree_walker: walk depth %0d", a2_depth_reg);

  a_root_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) root_count_reg <= 3'd4)
  else $error("crs_tree_walker: root queue holds %0d", root_count_reg);

  a_root_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      root_push && !root_pop |-> root_count_reg < 3'd4)
  else $error("crs_tree_walker: root queue overflow");

  a_root_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) root_pop |-> root_count_reg != 3'd0)
  else $error("crs_tree_walker: root queue underflow");

  a_root_answer :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) r2_valid_reg |-> root_rsp_valid)
  else $error("crs_tree_walker: root read without its answer");

  // the walk ends only when the root index meets the tree count
  a_root_index_bound :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) active_reg |-> root_index <= tree_count)
  else $error("crs_tree_walker: root index %0d above %0d trees", root_index, tree_count);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) start |-> !active_reg)
  else $error("crs_tree_walker: start while a walk runs");

endmodule

bind crs_tree crs_tree_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .fv_valid         (fv_valid),
    .fv_last          (fv_last),
    .tree_ready       (tree_ready),
    .bank_req_valid   (bank_req_valid),
    .bank_req_ready   (bank_req_ready),
    .bank_req_write   (bank_req_write),
    .bank_req_bank    (bank_req_bank),
    .bank_req_root    (bank_req_root),
    .bank_req_addr    (bank_req_addr),
    .bank_req_data    (bank_req_data),
    .bank_rsp_valid   (bank_rsp_valid),
    .res_valid        (res_valid),
    .res_class        (res_class),
    .state_reg        (state),
    .bank_reg         (bank),
    .trees_reg        (trees),
    .classes          (classes),
    .walk_owns        (walk_owns),
    .bank_init        (bank_init),
    .node_rd_valid    (node_rd_valid),
    .leaf_valid       (leaf_valid),
    .best_reg         (best_reg),
    .second_reg       (second_reg),
    .source_valid     (source_valid),
    .hold_valid       (hold_valid),
    .source_take      (source_take),
    .walker_root_index(u_walker.root_index),
    .event_clear      (event_clear)
);

bind crs_tree_walker crs_tree_walker_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .active_reg    (active),
    .phase_reg     (phase_reg),
    .a2_valid_reg  (a2_valid_reg),
    .a2_walker_reg (a2_walker_reg),
    .a2_depth_reg  (a2_depth_reg),
    .feat_rd_valid (feat_rd_valid),
    .root_count_reg(root_count_reg),
    .root_push     (root_push),
    .root_pop      (root_pop),
    .root_rsp_valid(root_rsp_valid),
    .r2_valid_reg  (r2_valid_reg),
    .root_index    (root_index),
    .tree_count    (tree_count)
);
