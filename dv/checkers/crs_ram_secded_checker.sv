module crs_ram_secded_checker #(
    parameter DATA_W  = 56,
    parameter DEPTH   = 2048,
    parameter ADDR_W  = 11,
    parameter BACKEND = 1,
    parameter MEM_ID  = 0,
    parameter CODE_W  = 64
) (
    input clk,
    input rst_n,
    input init_start,
    input init_busy,
    input rd_valid,
    input [ADDR_W-1:0] rd_addr,
    input wr_valid,
    input [ADDR_W-1:0] wr_addr,
    input rsp_valid,
    input rsp_ce,
    input rsp_ue,
    input scrub_en,
    input scrub_wrap,
    input err_valid,
    input err_ue,
    input err_drop,
    input err_drop_ue,
    input scrub_read,
    input [1:0] scrub_credit,
    input wb_write,
    input [ADDR_W-1:0] wb_addr,
    input fix_valid,
    input [ADDR_W-1:0] fix_addr,
    input s2_ue_reg,
    input fix_scrub,
    input wb_free,
    input wb_take,
    input wb_scrub,
    input read_fix,
    input s2_user_reg,
    input [ADDR_W-1:0] s2_addr_reg,
    input user_wb_write,
    input [ADDR_W-1:0] user_wb_addr,
    input user_wb_free,
    input scrub_rescan,
    input mark_set,
    input [31:0] mark_word,
    input rescan_active,
    input [4:0] rescan_block,
    input [ADDR_W-1:0] rescan_offset
);

  localparam FLOP_BITS_MAX = 4096;

  // sizes
  initial begin
    if (BACKEND == 0 && DEPTH * CODE_W > FLOP_BITS_MAX)
      $error(
          "memory %0d: flop array of %0d x %0d bits is over %0d",
          MEM_ID,
          DEPTH,
          CODE_W,
          FLOP_BITS_MAX
      );
    if (BACKEND == 1 && (DATA_W != 56 || DEPTH > 2048))
      $error("memory %0d: the macro backend takes 56 data bits and at most 2048 words", MEM_ID);
    if (DEPTH > (1 << ADDR_W))
      $error("memory %0d: %0d words need more than %0d address bits", MEM_ID, DEPTH, ADDR_W);
  end

  // users
  a_idle_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !rd_valid && !wr_valid)
  else $error("memory %0d: access while init_busy", MEM_ID);

  // words past DEPTH do not exist, a flop array of other than 2^n words reads any value there
  a_address_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!rd_valid || rd_addr < DEPTH) && (!wr_valid || wr_addr < DEPTH))
  else $error("memory %0d: access past word %0d", MEM_ID, DEPTH - 1);

  a_single_port :
  assert property (@(posedge clk) disable iff (!rst_n) (BACKEND == 1) |-> !(rd_valid && wr_valid))
  else $error("memory %0d: read and write in one cycle on the macro", MEM_ID);

  // responses
  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> ##2 rsp_valid)
  else $error("memory %0d: read without a response two cycles later", MEM_ID);

  a_rsp_source :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(rd_valid, 2))
  else $error("memory %0d: response without a read two cycles earlier", MEM_ID);

  a_rsp_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsp_ce || rsp_ue) |-> rsp_valid && !(rsp_ce && rsp_ue))
  else $error("memory %0d: response flags without a response, or both set", MEM_ID);

  a_err_ue :
  assert property (@(posedge clk) disable iff (!rst_n) err_ue |-> err_valid)
  else $error("memory %0d: err_ue without err_valid", MEM_ID);

  a_err_source :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> $past(
      rd_valid || scrub_read, 2
  ))
  else $error("memory %0d: error report without a read two cycles earlier", MEM_ID);

  // a flop array's scrub report that meets a read report is dropped, never held
  a_drop_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_drop |-> BACKEND == 0 && err_valid && $past(rd_valid && scrub_read, 2))
  else $error("memory %0d: dropped report without a read and a scrub read", MEM_ID);

  a_drop_ue :
  assert property (@(posedge clk) disable iff (!rst_n) err_drop_ue |-> err_drop)
  else $error("memory %0d: err_drop_ue without err_drop", MEM_ID);

  // scrubber, the flop backend reads for the scrubber on a port of its own
  a_scrub_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_read |-> (scrub_en || scrub_rescan) && !init_busy &&
      (BACKEND == 0 || (!rd_valid && !wr_valid && !wb_write && !user_wb_write)))
  else $error("memory %0d: scrub read on a busy port", MEM_ID);

  a_flop_scrub_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    (BACKEND == 0 && scrub_credit != 2'd0 && scrub_en && !init_busy) |-> scrub_read)
  else $error("memory %0d: flop array's scrub read waits with a credit", MEM_ID);

  // a flop array writes back on a port of its own, beside functional writes to other words
  a_writeback_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_write |-> !init_busy && (BACKEND == 0 ? !(wr_valid && wr_addr == wb_addr) :
                                               !wr_valid && !rd_valid && !user_wb_write))
  else $error("memory %0d: write-back on a busy port", MEM_ID);

  a_scrub_fix_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fix_valid && fix_scrub && !init_busy) |-> wb_free)
  else $error("memory %0d: correction of a scrub read lost behind a held write-back", MEM_ID);

  a_flop_writeback_free :
  assert property (@(posedge clk) disable iff (!rst_n) (BACKEND == 0 && !init_busy) |-> wb_free)
  else $error("memory %0d: flop array's write-back register held for a second cycle", MEM_ID);

  // A flop array keeps every correction, the scrubber's in its entry and a user read's in a second
  // one, and writes it back in the next cycle unless a functional write or an init sweep takes over
  // the word.
  a_flop_fix_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (BACKEND == 0 && !init_busy) |->
      (!fix_valid || wb_free) && (!read_fix || user_wb_free))
  else $error("memory %0d: correction found its write-back entry taken", MEM_ID);

  a_flop_scrub_fix_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    (BACKEND == 0 && !init_busy && fix_valid) |=>
      init_busy || (wb_write && wb_addr == $past(fix_addr)) ||
      (wr_valid && wr_addr == $past(fix_addr)))
  else $error("memory %0d: scrub correction not written back", MEM_ID);

  a_flop_user_fix_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    (BACKEND == 0 && !init_busy && read_fix) |=>
      init_busy || (user_wb_write && user_wb_addr == $past(s2_addr_reg)) ||
      (wr_valid && wr_addr == $past(s2_addr_reg)))
  else $error("memory %0d: user read correction not written back", MEM_ID);

  a_user_writeback_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    user_wb_write |-> !init_busy && (BACKEND == 0 ? !(wr_valid && wr_addr == user_wb_addr) :
                                                    !wr_valid && !rd_valid))
  else $error("memory %0d: user read write-back on a busy port", MEM_ID);

  // A macro's user read correction is kept in the user entry, merged with a held correction of
  // its own word, taken by the scrubber's register, evicting a held sweep correction, or marked
  // for a rescan of its block. No correction is dropped.
  a_macro_user_fix_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    (BACKEND == 1 && !init_busy && read_fix && s2_user_reg) |->
      user_wb_free || user_wb_addr == s2_addr_reg ||
      (fix_valid && (wb_take || wb_addr == s2_addr_reg || mark_set)))
  else $error("memory %0d: user read correction dropped", MEM_ID);

  a_fix_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!init_busy && fix_valid) |-> wb_take || wb_addr == fix_addr || mark_set)
  else $error("memory %0d: correction neither held, covered nor marked", MEM_ID);

  a_mark_user_only :
  assert property (@(posedge clk) disable iff (!rst_n) mark_set |-> BACKEND == 1 && !fix_scrub)
  else $error("memory %0d: scrub correction marked for a rescan", MEM_ID);

  // a new mark reaches the marks two cycles after its correction
  a_mark_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    mark_set |=> ##1 init_busy || $past(init_busy) || mark_word[$past(fix_addr >> (ADDR_W - 5), 2)])
  else $error("memory %0d: marked block lost its mark", MEM_ID);

  // a mark leaves only for the rescan of its block, which starts at its first word
  a_mark_cleared_by_rescan :
  assert property (@(posedge clk) disable iff (!rst_n)
    (($past(mark_word) & ~mark_word) == 32'd0) || init_busy || $past(init_busy) ||
      ($past(!rescan_active) && rescan_active && rescan_offset == '0 &&
       ($past(mark_word) & ~mark_word) == (32'd1 << rescan_block)))
  else $error("memory %0d: block mark cleared without its rescan", MEM_ID);

  a_rescan_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rescan_active && !scrub_rescan && !init_busy) |=> init_busy ||
      (rescan_active && $stable(rescan_block) && $stable(rescan_offset)))
  else $error("memory %0d: rescan moved without a read", MEM_ID);

  a_macro_user_fix_to_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    (BACKEND == 1 && !init_busy && read_fix && s2_user_reg && user_wb_free) |=>
      user_wb_addr == $past(s2_addr_reg) || init_busy)
  else $error("memory %0d: user read correction missed a free user entry", MEM_ID);

  a_fix_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    fix_valid |-> (BACKEND == 1 ? fix_scrub == !$past(rd_valid, 2) : !fix_scrub || $past(
        scrub_read, 2
    )))
  else $error("memory %0d: correction credited to the wrong reader", MEM_ID);

  // a flop array's scrub correction may come beside an uncorrectable user read
  a_no_ue_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((fix_valid && (BACKEND == 1 || !fix_scrub)) || read_fix) |-> !s2_ue_reg)
  else $error("memory %0d: uncorrectable word queued for write-back", MEM_ID);

  a_wrap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (DEPTH > 1 && scrub_wrap) |=> !scrub_wrap)
  else $error("memory %0d: scrub_wrap longer than one cycle", MEM_ID);

  // init sweep
  a_init_rerun :
  assert property (@(posedge clk) disable iff (!rst_n) init_start |=> init_busy)
  else $error("memory %0d: init_start without a sweep", MEM_ID);

  a_init_done :
  assert property (@(posedge clk) disable iff (!rst_n) !init_busy && !init_start |=> !init_busy)
  else $error("memory %0d: init_busy rose without init_start", MEM_ID);

endmodule

bind crs_ram_secded crs_ram_secded_checker #(
    .DATA_W (DATA_W),
    .DEPTH  (DEPTH),
    .ADDR_W (ADDR_W),
    .BACKEND(BACKEND),
    .MEM_ID (MEM_ID),
    .CODE_W (CODE_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_start(init_start),
    .init_busy(init_busy),
    .rd_valid(rd_valid),
    .rd_addr(rd_addr),
    .wr_valid(wr_valid),
    .wr_addr(wr_addr),
    .rsp_valid(rsp_valid),
    .rsp_ce(rsp_ce),
    .rsp_ue(rsp_ue),
    .scrub_en(scrub_en),
    .scrub_wrap(scrub_wrap),
    .err_valid(err_valid),
    .err_ue(err_ue),
    .err_drop(err_drop),
    .err_drop_ue(err_drop_ue),
    .scrub_read(scrub_read),
    .scrub_credit(u_scrub.credit_reg),
    .wb_write(wb_write),
    .wb_addr(wb_addr),
    .fix_valid(fix_valid),
    .fix_addr(fix_addr),
    .s2_ue_reg(s2_ue_reg),
    .fix_scrub(fix_scrub),
    .wb_free(u_scrub.wb_free),
    .wb_take(u_scrub.wb_take),
    .wb_scrub(u_scrub.wb_scrub_reg),
    .read_fix(read_fix),
    .s2_user_reg(s2_user_reg),
    .s2_addr_reg(s2_addr_reg),
    .user_wb_write(user_wb_write),
    .user_wb_addr(user_wb_addr),
    .user_wb_free(user_wb_free),
    .scrub_rescan(scrub_rescan),
    .mark_set(mark_set),
    .mark_word(32'(u_scrub.mark_reg)),
    .rescan_active(u_scrub.rescan_reg),
    .rescan_block(5'(u_scrub.rescan_block_reg)),
    .rescan_offset(ADDR_W'(u_scrub.rescan_offset_reg))
);
