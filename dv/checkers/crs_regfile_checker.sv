`include "crs_defs.vh"

module crs_regfile_checker (
    input        clk,
    input        rst_n,
    input        s_axil_awvalid,
    input        s_axil_awready,
    input        s_axil_wvalid,
    input        s_axil_wready,
    input        s_axil_bvalid,
    input        s_axil_bready,
    input [ 1:0] s_axil_bresp,
    input        s_axil_arvalid,
    input        s_axil_arready,
    input        s_axil_rvalid,
    input        s_axil_rready,
    input [31:0] s_axil_rdata,
    input [ 1:0] s_axil_rresp,
    input        irq,

    input        boundary,
    input        cfg_apply,
    input [ 7:0] cfg_generation,
    input [31:0] active_window,
    input        cfg_bank_sel,
    input        commit_pending,

    input        cnt_trigger,
    input        cnt_clear,
    input [31:0] triggers_count,

    input        bank_req_valid,
    input        bank_req_ready,
    input        bank_req_write,
    input        bank_req_bank,
    input        bank_req_root,
    input [12:0] bank_req_addr,
    input [55:0] bank_req_data,
    input        bank_rsp_valid,
    input [ 1:0] bank_init_busy,
    input [ 1:0] cmd_bank_clear,
    input [ 1:0] use_zero,

    input        scrub_tick,
    input [15:0] scrub_interval
);

  // nothing is accepted or offered while reset is low
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                                              !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("regfile: port active in reset");

  // responses hold until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("regfile: B dropped or changed before bready");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("regfile: R dropped or changed before rready");

  a_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!s_axil_bvalid || s_axil_bresp[0] == 1'b0) &&
                   (!s_axil_rvalid || s_axil_rresp[0] == 1'b0))
  else $error("regfile: response code other than OKAY or SLVERR");

  // one response per request on each path
  int writes_open;
  int reads_open;
  int aw_taken;
  int w_taken;
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_taken <= 0;
      w_taken <= 0;
      reads_open <= 0;
    end else begin
      aw_taken <= aw_taken + (s_axil_awvalid && s_axil_awready) - (s_axil_bvalid && s_axil_bready);
      w_taken <= w_taken + (s_axil_wvalid && s_axil_wready) - (s_axil_bvalid && s_axil_bready);
      reads_open <= reads_open + (s_axil_arvalid && s_axil_arready) -
          (s_axil_rvalid && s_axil_rready);
    end
  end

  a_write_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_taken >= 0 && aw_taken <= 1 && w_taken >= 0 && w_taken <= 1 &&
                   (!s_axil_bvalid || (aw_taken == 1 && w_taken == 1)))
  else $error("regfile: write responses out of step, aw %0d w %0d", aw_taken, w_taken);

  a_read_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
                   reads_open >= 0 && reads_open <= 1 && (!s_axil_rvalid || reads_open == 1))
  else $error("regfile: read responses out of step, %0d open", reads_open);

  // configuration changes only when applied, and only at a boundary
  a_apply_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_apply |-> boundary)
  else $error("regfile: cfg_apply outside a boundary");

  a_generation :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_apply |=> cfg_generation == $past(
      cfg_generation
  ) + 8'd1)
  else $error("regfile: generation not advanced by an apply");

  a_active_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_apply |=> $stable(
      cfg_generation
  ) && $stable(
      active_window
  ) && $stable(
      cfg_bank_sel
  ))
  else $error("regfile: active configuration changed without an apply");

  a_apply_pending :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_apply |=> !commit_pending)
  else $error("regfile: commit still pending after its apply");

  // counters, clear first and then the increment
  a_counter_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cnt_clear |=> triggers_count == {31'd0, $past(
      cnt_trigger
  )})
  else $error("regfile: TRIGGERS after a clear is %0d", triggers_count);

  a_counter_count :
  assert property (@(posedge clk) disable iff (!rst_n) !cnt_clear |=> triggers_count == $past(
      triggers_count
  ) + {31'd0, $past(
      cnt_trigger
  )})
  else $error("regfile: TRIGGERS did not count");

  // bank window
  a_bank_not_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bank_req_valid |-> !bank_init_busy[bank_req_bank])
  else $error("regfile: bank request during the bank's init sweep");

  a_clear_free :
  assert property (@(posedge clk) disable iff (!rst_n) (cmd_bank_clear & ~use_zero) == 2'b00)
  else $error("regfile: BANK_CLEAR of a bank in use");

  // scrub tick period
  a_scrub_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scrub_tick && scrub_interval > 16'd1 |=> !scrub_tick)
  else $error("regfile: scrub ticks in two cycles at interval %0d", scrub_interval);

endmodule

module crs_bank_window_checker (
    input        clk,
    input        rst_n,
    input        bank_req_valid,
    input        bank_req_ready,
    input        bank_req_write,
    input        bank_req_bank,
    input        bank_req_root,
    input [12:0] bank_req_addr,
    input [55:0] bank_req_data,
    input        bank_rsp_valid,
    input        req_busy,
    input        wr_finish,
    input        rd_finish
);

  a_bank_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bank_req_valid && !bank_req_ready |=>
                   bank_req_valid && $stable(
      bank_req_write
  ) && $stable(
      bank_req_bank
  ) && $stable(
      bank_req_root
  ) && $stable(
      bank_req_addr
  ) && (!bank_req_write || $stable(
      bank_req_data
  )))
  else $error("regfile: bank request changed before it was taken");

  a_bank_one_open :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!bank_req_valid || !req_busy) && (!bank_rsp_valid || req_busy))
  else $error("regfile: second bank request, or a response without a request");

  a_finish_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_finish && rd_finish && bank_rsp_valid))
  else $error("bank window: one response finished both paths");

endmodule

module crs_reg_events_checker (
    input        clk,
    input        rst_n,
    input        irq,
    input [13:0] status_value,
    input [13:0] enable_value,
    input [13:0] irq_set
);

  // interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == |(status_value & enable_value));

  a_irq_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) irq_set != 14'd0 |=> (status_value & $past(
      irq_set
  )) == $past(
      irq_set
  ))
  else $error("regfile: interrupt cause lost");

  // a write executes in the cycle after its acceptance, so a cause keeps its bit for two cycles
  a_irq_clear_spares :
  assert property (@(posedge clk) disable iff (!rst_n) irq_set != 14'd0 |=> ##1 (status_value & $past(
      irq_set, 2
  )) == $past(
      irq_set, 2
  ))
  else $error("regfile: a clear accepted in the cycle of a cause cleared it");

endmodule

module crs_err_log_checker (
    input       clk,
    input       rst_n,
    input [4:0] count_reg,
    input [3:0] head_reg,
    input [3:0] tail_reg,
    input       push,
    input       pop_take,
    input       log_full,
    input       entry_rd_valid,
    input       hold_any,
    input       hold_any_old
);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 5'd16)
  else $error("err log: %0d entries", count_reg);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg[3:0] == tail_reg - head_reg)
  else $error("err log: count %0d, head %0d, tail %0d", count_reg, head_reg, tail_reg);

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !log_full)
  else $error("err log: push into a full log");

  a_read_empty :
  assert property (@(posedge clk) disable iff (!rst_n) entry_rd_valid |-> count_reg != 5'd0)
  else $error("err log: entry read of an empty log");

  a_old_batch :
  assert property (@(posedge clk) disable iff (!rst_n) hold_any |-> hold_any_old)
  else $error("err log: holding stage has entries but no oldest batch");

endmodule

bind crs_regfile crs_regfile_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .irq(irq),
    .boundary(boundary),
    .cfg_apply(cfg_apply),
    .cfg_generation(cfg_generation),
    .active_window({9'd0, cfg_p, cfg_w}),
    .cfg_bank_sel(cfg_bank_sel),
    .commit_pending(commit_value[0]),
    .cnt_trigger(cnt_trigger),
    .cnt_clear(cnt_clear),
    .triggers_count(triggers_count),
    .bank_req_valid(bank_req_valid),
    .bank_req_ready(bank_req_ready),
    .bank_req_write(bank_req_write),
    .bank_req_bank(bank_req_bank),
    .bank_req_root(bank_req_root),
    .bank_req_addr(bank_req_addr),
    .bank_req_data(bank_req_data),
    .bank_rsp_valid(bank_rsp_valid),
    .bank_init_busy(bank_init_busy),
    .cmd_bank_clear(cmd_bank_clear),
    .use_zero(use_zero_reg),
    .scrub_tick(scrub_tick),
    .scrub_interval(scrub_value)
);

bind crs_err_log crs_err_log_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .count_reg(count_value),
    .head_reg(head),
    .tail_reg(tail),
    .push(push),
    .pop_take(pop_take),
    .log_full(log_full),
    .entry_rd_valid(entry_rd_valid),
    .hold_any(|first_valid),
    .hold_any_old(|(first_valid & first_old))
);

bind crs_reg_events crs_reg_events_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .irq(irq),
    .status_value(status_value),
    .enable_value(enable_value),
    .irq_set(irq_set)
);

bind crs_bank_window crs_bank_window_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .bank_req_valid(bank_req_valid),
    .bank_req_ready(bank_req_ready),
    .bank_req_write(bank_req_write),
    .bank_req_bank(bank_req_bank),
    .bank_req_root(bank_req_root),
    .bank_req_addr(bank_req_addr),
    .bank_req_data(bank_req_data),
    .bank_rsp_valid(bank_rsp_valid),
    .req_busy(req_busy),
    .wr_finish(wr_finish),
    .rd_finish(rd_finish)
);

module crs_reg_config_checker (
    input             clk,
    input             rst_n,
    input [    639:0] shadow_words,
    input [      1:0] set_valid,
    input             hold,
    input [      3:0] shadow_hp_shift,
    input [      3:0] shadow_ms_shift,
    input [     31:0] shadow_ms_min,
    input [16*12-1:0] shadow_gain,
    input             shadow_write
);

  // the set check registered a cycle ahead, against the limits of the shadow words now, with the
  // shifts that the front end sees
  wire [31:0] window_word = shadow_words[0*32+:32];
  wire [31:0] coinc_word = shadow_words[2*32+:32];
  wire [11:0] w = window_word[11:0];
  wire [10:0] p = window_word[26:16];
  wire bank_sel = shadow_words[6*32];
  wire fields = w >= 256 && w <= 2048 && w[4:0] == 0 && p >= 128 && p <= 1024 && p < w &&
      coinc_word[4:0] >= 1 && coinc_word[4:0] <= 16 && coinc_word[31:16] != 0 &&
      shadow_hp_shift >= 2 && shadow_ms_shift >= 4;

  a_set_valid :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid == {fields && bank_sel, fields && !bank_sel})
  else $error("registered check of the shadow set %b differs from the shadow words now", set_valid);

  // front-end settings held by a pending commit
  a_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=>
      $stable(shadow_hp_shift) && $stable(shadow_ms_shift) && $stable(shadow_ms_min) && $stable(shadow_gain))
  else $error("front-end settings changed while a commit held them");

  a_held_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !shadow_write)
  else $error("shadow_write while a commit held the front-end settings");

endmodule

bind crs_reg_config crs_reg_config_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .shadow_words(shadow_words),
    .set_valid(set_valid),
    .hold(hold),
    .shadow_hp_shift(shadow_hp_shift),
    .shadow_ms_shift(shadow_ms_shift),
    .shadow_ms_min(shadow_ms_min),
    .shadow_gain(shadow_gain),
    .shadow_write(shadow_write)
);
