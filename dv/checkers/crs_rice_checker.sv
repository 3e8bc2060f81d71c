module crs_rice_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        init_busy,
    input logic        coef_valid,
    input logic [ 2:0] coef_band,
    input logic        coef_first,
    input logic        coef_last,
    input logic        coef_ue,
    input logic        pay_valid,
    input logic        pay_last,
    input logic        rice_idle,
    input logic        s2_valid_reg,
    input logic        hit3,
    input logic        hit4,
    input logic        hit5,
    input logic [20:0] sum,
    input logic [20:0] block_sum,
    input logic        data_suspect,
    input logic        s3_valid_reg,
    input logic [ 5:0] s3_length_reg,
    input logic        err_valid,
    input logic [ 5:0] err_mem,
    input logic [15:0] group_fix,
    input logic [15:0] group_ce,
    input logic [15:0] group_ue,
    input logic        event_clear,
    input logic        ctl_abort,
    input logic        idle_state
);

  // failures are counted so that the testbench can report them in its result line
  int failures = 0;
  // set by a testbench from a control upset until its event clear, because the event is
  // known to be spoiled in that time
  bit upset_window = 1'b0;
  function automatic void fail(string name);
    failures++;
    $error("%m: %s", name);
  endfunction

  // in the cycle after a clear no payload word leaves and no event state is left
  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) event_clear |=> !pay_valid && idle_state)
  else fail("a_clear_quiet");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_abort |=> !ctl_abort)
  else fail("a_abort_pulse");

  a_no_coef_in_init :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) init_busy |-> !coef_valid)
  else fail("a_no_coef_in_init");

  a_band_range :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) coef_valid && !coef_ue |-> coef_band <= 3'd5)
  else fail("a_band_range");

  // the padded last word needs two quiet cycles before the next event's first code
  a_event_gap :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window)
      coef_valid && coef_last |=> !coef_valid ##1 !coef_valid)
  else fail("a_event_gap");

  // payload words are at least two cycles apart
  a_pay_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) pay_valid |=> !pay_valid)
  else fail("a_pay_spacing");

  a_pay_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) pay_last |-> pay_valid)
  else fail("a_pay_last_valid");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) rice_idle && !coef_valid |=> !pay_valid)
  else fail("a_idle_quiet");

  // the block sum never wraps
  a_sum_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) s2_valid_reg && !data_suspect |-> block_sum >= sum)
  else fail("a_sum_no_wrap");

  a_bypass_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) (hit3 || hit4 || hit5) |-> s2_valid_reg)
  else fail("a_bypass_needs_valid");

  a_code_length :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window)
      s3_valid_reg |-> s3_length_reg >= 6'd1 && s3_length_reg <= 6'd32)
  else fail("a_code_length");

  a_err_mem :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) err_valid |-> err_mem == `CRS_MEM_RICE ||
      err_mem == `CRS_MEM_STG_RICE_FLAGS || err_mem == `CRS_MEM_STG_RICE_PACK ||
      err_mem == `CRS_MEM_RICE_GUARD || err_mem == `CRS_MEM_CTL_PAYLOAD)
  else fail("a_err_mem");

  // a corrected flag group is written back with a clean code
  a_flags_rewritten :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window)
      group_fix != 16'd0 |=> ($past(group_fix) & (group_ce | group_ue)) == 16'd0)
  else fail("a_flags_rewritten");

  c_flags_fixed :
  cover property (@(posedge clk) group_fix != 16'd0);

  c_bypass3 :
  cover property (@(posedge clk) hit3);
  c_bypass5 :
  cover property (@(posedge clk) hit5 && !hit3 && !hit4);

endmodule

module crs_rice_pack_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       code_valid,
    input logic       flush_reg,
    input logic [5:0] fill,
    input logic [6:0] total,
    input logic       emit_full,
    input logic       emit_flush,
    input logic       held_ce,
    input logic       held_ue
);

  // failures are counted so that the testbench can report them in its result line
  int failures = 0;
  // set by a testbench from a control upset until its event clear, because the event is
  // known to be spoiled in that time
  bit upset_window = 1'b0;
  function automatic void fail(string name);
    failures++;
    $error("%m: %s", name);
  endfunction

  a_total_fits :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) total <= 7'd95)
  else fail("a_total_fits");

  a_no_code_while_flushing :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) flush_reg |-> !code_valid)
  else fail("a_no_code_while_flushing");

  a_one_word :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) !(emit_full && emit_flush))
  else fail("a_one_word");

  // the count of an uncorrectable entry is not bounded
  a_flush_has_bits :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) flush_reg && !held_ue |-> fill != 6'd0)
  else fail("a_flush_has_bits");

  // a corrected entry is reloaded with a clean code
  a_held_rewritten :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) held_ce |=> !held_ce && !held_ue)
  else fail("a_held_rewritten");

  c_held_fixed :
  cover property (@(posedge clk) held_ce);

endmodule

bind crs_rice crs_rice_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_busy(init_busy),
    .coef_valid(coef_valid),
    .coef_band(coef_band),
    .coef_first(coef_first),
    .coef_last(coef_last),
    .coef_ue(coef_ue),
    .pay_valid(pay_valid),
    .pay_last(pay_last),
    .rice_idle(rice_idle),
    .s2_valid_reg(s2_valid_reg),
    .hit3(hit3),
    .hit4(hit4),
    .hit5(hit5),
    .sum(sum),
    .block_sum(block_sum),
    // contexts after an uncorrectable word are not bounded
    .data_suspect(ctx_ue | s3_ue | s4_ue | u_pack.ue),
    .s3_valid_reg(s3_valid_reg),
    .s3_length_reg(s3_length_reg),
    .err_valid(err_valid),
    .err_mem(err_mem),
    .group_fix(group_fix),
    .group_ce(group_ce),
    .group_ue(group_ue),
    .event_clear(event_clear),
    .ctl_abort(ctl_abort),
    .idle_state(rice_idle && written_reg == 128'd0 && !event_open && !running &&
                guard_count == 8'd0 && !u_pack.event_open && !u_pack.ue && !u_pack.idle_bad)
);

bind crs_rice_pack crs_rice_pack_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .code_valid(code_valid),
    .flush_reg(flush),
    .fill(fill),
    .total(total),
    .emit_full(emit_full),
    .emit_flush(emit_flush),
    .held_ce(held_ce),
    .held_ue(held_ue)
);
