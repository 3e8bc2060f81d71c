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
    input        active_reg,
    input        emit,
    input        pause,
    input        fe_valid,
    input        fe_frame_start,
    input [ 7:0] ring_rd_valid,
    input [ 7:0] ring_wr_valid
);

  // starts and stream framing
  a_start_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_start && ev_drop))
  else $error("ev_start and ev_drop together");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (ev_start || ev_drop) |-> !active_reg)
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
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> !pause && active_reg)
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
  assert property (@(posedge clk) disable iff (!rst_n) cap_ready_reg |-> $signed(
      closed_seq_reg - written_seq_reg
  ) >= 0)
  else $error("written position ahead of the closed frames");

  a_written_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) cap_ready_reg && $past(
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
    .queue_count_reg(queue_count_reg),
    .cap_ready_reg(cap_ready_reg),
    .written_seq_reg(written_seq_reg),
    .closed_seq_reg(closed_seq_reg),
    .pend_reg(pend_reg),
    .active_reg(active_reg),
    .emit(emit),
    .pause(pause),
    .fe_valid(fe_valid),
    .fe_frame_start(fe_frame_start),
    .ring_rd_valid(ring_rd_valid),
    .ring_wr_valid(ring_wr_valid)
);
