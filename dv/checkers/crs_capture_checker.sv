module crs_capture_checker (
    input        clk,
    input        rst_n,
    input        ev_start,
    input        ev_drop,
    input        rd_valid,
    input        rd_first,
    input        rd_last,
    input        rd_active,
    input        trig_valid,
    input [ 1:0] queue_count_reg,
    input        cap_ready_reg,
    input [31:0] written_seq_reg,
    input [31:0] closed_seq_reg,
    input [15:0] pend_reg,
    input        active,
    input        emit,
    input        pause,
    input        fe_valid,
    input        fe_frame_start,
    input [ 7:0] ring_rd_valid,
    input [ 7:0] ring_wr_valid,
    input        read_fix,
    input [ 3:0] chan_reg,
    input [ 1:0] lane,
    input [895:0] buf_data_reg,
    input [383:0] buf_check_reg,
    input        pad_now,
    input [31:0] pad_seq_now,
    input [31:0] fseq_reg,
    input [31:0] fseq_next_reg,
    input        track_error,
    input        beyond,
    input        at_pad,
    input        pad_ready,
    input        group_ready_now,
    input        group_ready_next,
    input        queue_first_reg,
    input        queue_second_reg,
    input [87:0] window_live,
    input [87:0] window_copy,
    input [1:0]  field_bad_reg,
    input        ctl_bad,
    input        writer_bad,
    input        flag_all,
    input        event_clear
);

  a_clear_silent :
  assert property (@(posedge clk) disable iff (!rst_n) event_clear |=> !rd_valid && !rd_active)
  else $error("readout output in the cycle after event_clear");

  // starts and stream framing
  a_start_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_start && ev_drop))
  else $error("ev_start and ev_drop together");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (ev_start || ev_drop) |-> !active)
  else $error("readout started while one is running");

  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_first || rd_last) |-> rd_valid)
  else $error("rd_first or rd_last without rd_valid");

  a_valid_active :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_active)
  else $error("rd_valid outside rd_active");

  a_last_ends :
  assert property (@(posedge clk) disable iff (!rst_n) rd_last |=> !rd_valid)
  else $error("sample after rd_last without a new start");

  a_emit_not_paused :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> !pause && active)
  else $error("sample sent while paused");

  // queue of at most two slots
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_reg <= 2'd2)
  else $error("readout queue holds more than two slots");

  a_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n) trig_valid |-> queue_count_reg != 2'd2)
  else $error("trigger with the readout queue full");

  // ring ports and the write position
  a_ring_port :
  assert property (@(posedge clk) disable iff (!rst_n) (ring_rd_valid & ring_wr_valid) == 8'd0)
  else $error("ring read and write in one cycle on one macro");

  a_written_behind_closed :
  assert property (@(posedge clk) disable iff (!rst_n || writer_bad || flag_all) cap_ready_reg |-> $signed(
      closed_seq_reg - written_seq_reg
  ) >= 0)
  else $error("written position ahead of the closed frames");

  a_written_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n || writer_bad || flag_all) cap_ready_reg && $past(
      cap_ready_reg
  ) |-> $signed(
      written_seq_reg - $past(written_seq_reg)
  ) >= 0)
  else $error("written position moved back");

  a_no_write_before_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cap_ready_reg && !(fe_valid && fe_frame_start) |-> ring_wr_valid == 8'd0)
  else $error("ring write before capture started");

  a_pending_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) pend_reg != 16'd0 |-> ##[1:3] pend_reg == 16'd0)
  else $error("ring write still pending three cycles after a frame close");

  // a sample corrected as it left is held with a clean code from the next cycle
  logic       fix_reg;
  logic [5:0] fix_entry_reg;
  logic [13:0] fix_data;
  logic [ 5:0] fix_check;
  logic [19:0] fix_code;

  always_ff @(posedge clk) begin
    fix_reg <= rst_n && read_fix;
    fix_entry_reg <= {chan_reg, lane};
  end

  assign fix_data  = buf_data_reg[fix_entry_reg*14+:14];
  assign fix_check = buf_check_reg[fix_entry_reg*6+:6];

  crs_secded_enc #(
      .DATA_W(14)
  ) u_fix_enc (
      .data(fix_data),
      .code(fix_code)
  );

  // Comparisons registered a cycle ahead, against the same comparisons made now. A cycle whose
  // position or pad fails its parity is left out, because the comparisons then hold for the
  // values before the flip and the readout is ended.
  function automatic bit seq_earlier(input [31:0] first, input [31:0] second);
    return $signed(first - second) < 0;
  endfunction

  a_pad_beyond :
  assert property (@(posedge clk) disable iff (!rst_n || track_error || ctl_bad) beyond == (pad_now && seq_earlier(pad_seq_now, fseq_reg)))
  else $error("beyond differs from the pad and frame now held");

  a_pad_at :
  assert property (@(posedge clk) disable iff (!rst_n || track_error || ctl_bad) at_pad == (pad_now && pad_seq_now == fseq_reg))
  else $error("at_pad differs from the pad and frame now held");

  a_pad_ready :
  assert property (@(posedge clk) disable iff (!rst_n || track_error || ctl_bad)
    pad_ready == (pad_now && seq_earlier(pad_seq_now, written_seq_reg)))
  else $error("pad_ready differs from the pad and write position now held");

  // the write position is reset in the cycle after its comparisons were registered
  logic settled_reg;

  always_ff @(posedge clk) settled_reg <= rst_n;

  a_group_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !settled_reg || track_error)
    group_ready_now == seq_earlier({fseq_reg[31:2], 2'b11}, written_seq_reg) &&
    group_ready_next == seq_earlier({fseq_next_reg[31:2], 2'b11}, written_seq_reg))
  else $error("group readiness differs from the frames and write position now held");

  // the window fields of a queued slot hold, and a registered copy that differs from them is
  // found by the comparison in the next cycle
  logic [1:0] queued;

  assign queued[0] = (queue_count_reg != 2'd0 && !queue_first_reg) || (queue_count_reg == 2'd2 && !queue_second_reg);
  assign queued[1] = (queue_count_reg != 2'd0 && queue_first_reg) || (queue_count_reg == 2'd2 && queue_second_reg);

  a_queued_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(queued[0] && $past(queued[0])) || window_live[43:0] == $past(window_live[43:0])) &&
    (!(queued[1] && $past(queued[1])) || window_live[87:44] == $past(window_live[87:44])))
  else $error("window fields of a queued slot changed");

  a_copy_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queued[0] && window_copy[43:0] != window_live[43:0]) |=> field_bad_reg[0])
  else $error("a differing window field copy of slot 0 was not found");

  a_copy_found_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queued[1] && window_copy[87:44] != window_live[87:44]) |=> field_bad_reg[1])
  else $error("a differing window field copy of slot 1 was not found");

  a_fix_rewritten :
  assert property (@(posedge clk) disable iff (!rst_n) fix_reg |-> fix_code[19:14] == fix_check)
  else $error("readout buffer entry %0d not rewritten clean after its correction", fix_entry_reg);

endmodule

bind crs_capture crs_capture_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ev_start(ev_start),
    .ev_drop(ev_drop),
    .rd_valid(rd_valid),
    .rd_first(rd_first),
    .rd_last(rd_last),
    .rd_active(rd_active),
    .trig_valid(trig_valid),
    .queue_count_reg(u_readout.queue_count),
    .cap_ready_reg(pk_ready),
    .written_seq_reg(u_readout.written_seq_reg),
    .closed_seq_reg(closed_seq_reg),
    .pend_reg(pend_reg),
    .active(u_readout.run),
    .emit(u_readout.emit),
    .pause(u_readout.pause),
    .fe_valid(pk_valid),
    .fe_frame_start(pk_frame_start),
    .ring_rd_valid(ring_rd_valid),
    .ring_wr_valid(ring_wr_valid),
    .read_fix(u_readout.read_fix),
    .chan_reg(u_readout.chan_reg),
    .lane(u_readout.lane),
    .buf_data_reg(u_readout.buf_data_reg),
    .buf_check_reg(u_readout.buf_check_reg),
    .pad_now(u_readout.pad_now),
    .pad_seq_now(u_readout.pad_seq_now),
    .fseq_reg(u_readout.fseq_reg),
    .fseq_next_reg(u_readout.fseq_next_reg),
    .track_error(u_readout.track_error | u_readout.ahead_differ),
    .beyond(u_readout.beyond),
    .at_pad(u_readout.at_pad),
    .pad_ready(u_readout.pad_ready),
    .group_ready_now(u_readout.group_ready_now),
    .group_ready_next(u_readout.group_ready_next),
    .queue_first_reg(u_readout.queue_first),
    .queue_second_reg(u_readout.queue_second),
    .window_live({
      u_readout.info_ws[1], u_readout.info_w[1], u_readout.info_ws[0], u_readout.info_w[0]
    }),
    .window_copy({
      u_readout.slot_ws_reg[1], u_readout.slot_w_reg[1], u_readout.slot_ws_reg[0], u_readout.slot_w_reg[0]
    }),
    .field_bad_reg(u_readout.field_bad_reg),
    .ctl_bad(u_readout.ctl_bad),
    .writer_bad(writer_bad),
    .flag_all(flag_all),
    .event_clear(event_clear)
);
