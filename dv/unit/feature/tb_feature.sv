`include "crs_defs.vh"

module tb_feature;

  import "DPI-C" function void fm_seed(input int seed);
  import "DPI-C" function int fm_random(
    input int low,
    input int high
  );
  import "DPI-C" function void fm_generate(
    input int w,
    input int mode
  );
  import "DPI-C" function int fm_sample(
    input int k,
    input int c
  );
  import "DPI-C" function longint fm_threshold(input int c);
  import "DPI-C" function void fm_run(input int w);
  import "DPI-C" function int fm_feature(input int index);

  localparam TIMEOUT = 20000;
  localparam MODES = 6;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          rd_valid = 1'b0;
  logic   [ 3:0] rd_channel = '0;
  logic   [13:0] rd_sample = '0;
  logic   [10:0] rd_frame = '0;
  logic          rd_first = 1'b0;
  logic          rd_last = 1'b0;
  logic          rd_slot = 1'b0;
  logic          rd_ue = 1'b0;
  logic          thr_rd_valid;
  logic          thr_rd_slot;
  logic   [ 3:0] thr_rd_channel;
  logic   [47:0] thr_rsp_data;
  logic          thr_rsp_ue;
  logic          tree_ready = 1'b0;
  logic          feat_ready;
  logic          fv_valid;
  logic   [ 5:0] fv_index;
  logic   [15:0] fv_data;
  logic          fv_slot;
  logic          fv_last;
  logic          fv_ue;
  logic          scrub_en = 1'b1;
  logic          scrub_tick = 1'b0;
  logic          err_valid;
  logic          err_ue;
  logic   [ 5:0] err_mem;
  logic   [15:0] err_addr;
  logic   [ 2:0] err_ce_count;
  logic   [ 2:0] err_ue_count;
  logic          err_lost;
  logic          slot_last = 1'b0;
  logic          tmr_fix;
  logic          c97_done = 1'b0;
  int            c97_done_wait = -1;

  int            seed = 1;
  int            checks = 0;
  int            errors = 0;
  longint        cycle = 0;
  longint        progress_cycle = 0;

  // expected vector of the event in flight
  int            expect_vector      [64];
  bit            expect_known       [64];
  bit            expect_slot;
  bit            expect_ue;
  int            expect_index = 0;
  int            vectors_seen = 0;
  bit            in_event = 1'b0;
  string         event_label;

  // threshold snapshot of the trigger, two-cycle read
  logic   [47:0] thr_table          [ 2] [16];
  logic          thr1_valid = 1'b0;
  logic          thr1_slot;
  logic   [ 3:0] thr1_channel;
  logic          thr2_valid = 1'b0;
  logic          thr2_slot;
  logic   [ 3:0] thr2_channel;
  bit            thr2_ue = 1'b0;
  bit            thr1_ue = 1'b0;
  int            thr_ue_at = -1;
  int            thr_reads = 0;
  bit            tree_slow = 1'b0;
  bit            discard = 1'b0;
  int            clears = 0;

  logic event_clear = 1'b0;
  logic ctl_abort;

  crs_feature dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid      (rd_valid),
      .rd_channel    (rd_channel),
      .rd_sample     (rd_sample),
      .rd_frame      (rd_frame),
      .rd_first      (rd_first),
      .rd_last       (rd_last),
      .rd_slot       (rd_slot),
      .rd_ue         (rd_ue),
      .c97_valid     (1'b0),
      .c97_channel   (4'd0),
      .c97_band      (3'd0),
      .c97_data      (16'd0),
      .c97_fine      (23'd0),
      .a5_valid      (1'b0),
      .a5_data       (16'd0),
      .a5_fine       (23'd0),
      .slot_last     (slot_last),
      .c97_done      (c97_done),
      .c97_ue        (1'b0),
      .thr_rd_valid  (thr_rd_valid),
      .thr_rd_slot   (thr_rd_slot),
      .thr_rd_channel(thr_rd_channel),
      .thr_rsp_data  (thr_rsp_data),
      .thr_rsp_ue    (thr_rsp_ue),
      .tree_ready    (tree_ready),
      .feat_ready    (feat_ready),
      .fv_valid      (fv_valid),
      .fv_index      (fv_index),
      .fv_data       (fv_data),
      .fv_slot       (fv_slot),
      .fv_last       (fv_last),
      .fv_ue         (fv_ue),
      .scrub_en      (scrub_en),
      .scrub_tick    (scrub_tick),
      .err_valid     (err_valid),
      .err_ue        (err_ue),
      .err_mem       (err_mem),
      .err_addr      (err_addr),
      .err_ce_count  (err_ce_count),
      .err_ue_count  (err_ue_count),
      .err_lost      (err_lost),
      .tmr_fix       (tmr_fix),
      .event_clear   (event_clear),
      .ctl_abort     (ctl_abort)
  );

  always #5 clk = ~clk;

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    scrub_tick <= (cycle % 7) == 0;
    if (rd_valid || fv_valid) progress_cycle <= cycle;
    if (cycle - progress_cycle > TIMEOUT) begin
      $display("RESULT tb_feature FAIL errors=%0d", errors + 1);
      $fatal(1, "watchdog: no progress for %0d cycles at cycle %0d", TIMEOUT, cycle);
    end
  end

  // threshold port
  always @(posedge clk) begin
    thr1_valid   <= rst_n & thr_rd_valid;
    thr1_slot    <= thr_rd_slot;
    thr1_channel <= thr_rd_channel;
    thr1_ue      <= 1'b0;
    if (rst_n && thr_rd_valid) begin
      thr1_ue   <= (thr_reads == thr_ue_at);
      thr_reads <= thr_reads + 1;
    end
    thr2_valid   <= thr1_valid;
    thr2_slot    <= thr1_slot;
    thr2_channel <= thr1_channel;
    thr2_ue      <= thr1_ue;
  end

  assign thr_rsp_data = thr2_valid ? thr_table[thr2_slot][thr2_channel] : 48'hx;
  assign thr_rsp_ue   = thr2_valid & thr2_ue;

  // the 9/7 engine ends each event with no coefficients, a varying time after the readout, and its
  // done comes 21 cycles after the schedule's last slot. A cleared event ends it too, and the
  // rest of a cleared readout does not start it.
  always @(posedge clk) begin
    slot_last <= (c97_done_wait == 21);
    c97_done  <= (c97_done_wait == 0);
    if (event_clear) c97_done_wait <= -1;
    else if (rst_n && rd_valid && rd_last && !discard) c97_done_wait <= 21 + 13 * int'(cycle % 97);
    else if (c97_done_wait >= 0) c97_done_wait <= c97_done_wait - 1;
  end

  // vector monitor
  always @(posedge clk) begin
    if (discard) begin
      expect_index <= 0;
    end else if (rst_n && fv_valid) begin
      checks++;
      if (fv_index != expect_index[5:0] ||
          (expect_known[expect_index] && fv_data !== expect_vector[expect_index][15:0]) ||
          fv_slot !== expect_slot || fv_last !== (expect_index == 63)) begin
        errors++;
        $error(
            "%s: entry %0d expected %0d slot %0d last %0d, seen index %0d data %0d slot %0d last %0d",
            event_label, expect_index, $signed(expect_vector[expect_index][15:0]), expect_slot,
            expect_index == 63, fv_index, $signed(fv_data), fv_slot, fv_last);
      end
      if (fv_last) begin
        checks++;
        if (fv_ue !== expect_ue) begin
          errors++;
          $error("%s: fv_ue expected %0d, seen %0d", event_label, expect_ue, fv_ue);
        end
        vectors_seen <= vectors_seen + 1;
        expect_index <= 0;
      end else begin
        expect_index <= expect_index + 1;
      end
    end
  end

  // feat_ready stays low from the first sample until the vector is out
  always @(posedge clk) begin
    if (discard) begin
      in_event <= 1'b0;
    end else if (rst_n) begin
      if (in_event && feat_ready) begin
        errors++;
        $error("%s: feat_ready high before the vector was sent", event_label);
      end
      if (rd_valid && rd_first) in_event <= 1'b1;
      else if (fv_valid && fv_last) in_event <= 1'b0;
      if (in_event) checks++;
    end
  end

  // tree engine: ready until a vector comes, then busy for a while
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) begin
        repeat (tree_slow ? fm_random(200, 3000) : fm_random(0, 20)) @(negedge clk);
        tree_ready = 1'b1;
        do @(negedge clk); while (!fv_valid);
        tree_ready = 1'b0;
        begin
          automatic int clears_before = clears;
          do @(negedge clk); while (!(fv_valid && fv_last) && clears == clears_before);
        end
      end
    end
  end

  // Control upsets: with +tmr_upset=1 one bit, with +tmr_upset=2 two bits, of one TMR word of the
  // event, send and sample pipeline control are flipped in every event, the send words while the
  // vector is sent and the sample pipeline's words while they carry the last sample. The check
  // failures and the band energy pass's report words are flipped while the vector is sent.
  // The vector monitor checks every entry against the model, and every flip must give exactly one
  // tmr_fix pulse, because the vote corrects any two bits of one word.
  localparam TMR_TARGETS = 12;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SEND = 2'd3;
  int tmr_upset = 0;
  int tmr_events = 0;
  int tmr_flips = 0;
  int tmr_fixes = 0;
  int tmr_target_flips[TMR_TARGETS] = '{default: 0};

  `define CRS_TB_FLIP_COPY(word_path) \
    case (copy) \
      0: word_path.g_copy[0].u_copy.word_reg[bit_index] = ~word_path.g_copy[0].u_copy.word_reg[bit_index]; \
      1: word_path.g_copy[1].u_copy.word_reg[bit_index] = ~word_path.g_copy[1].u_copy.word_reg[bit_index]; \
      default: word_path.g_copy[2].u_copy.word_reg[bit_index] = ~word_path.g_copy[2].u_copy.word_reg[bit_index]; \
    endcase

  // state and slot, emit index and done, the three send stages, the three sample stages, the
  // control check failures, the time-out report and the written-flag report words, each with its
  // parity bit
  task automatic flip_copy(input int target, input int copy, input int bit_index);
    case (target)
      0: `CRS_TB_FLIP_COPY(dut.u_control)
      1: `CRS_TB_FLIP_COPY(dut.u_emit)
      2: `CRS_TB_FLIP_COPY(dut.g_send[0].u_word)
      3: `CRS_TB_FLIP_COPY(dut.g_send[1].u_word)
      4: `CRS_TB_FLIP_COPY(dut.g_send[2].u_word)
      5: `CRS_TB_FLIP_COPY(dut.g_sample[0].u_word)
      6: `CRS_TB_FLIP_COPY(dut.g_sample[1].u_word)
      7: `CRS_TB_FLIP_COPY(dut.g_sample[2].u_word)
      8: `CRS_TB_FLIP_COPY(dut.u_fail)
      9: `CRS_TB_FLIP_COPY(dut.u_energy.u_timeout)
      10: `CRS_TB_FLIP_COPY(dut.u_energy.u_flag_report)
      default: `CRS_TB_FLIP_COPY(dut.u_energy.u_flag_unlogged)
    endcase
  endtask

  // one or two bits, the second in the same copy, in the same place of another copy or anywhere
  // in another copy
  task automatic flip_word(input int target, input int bits);
    int width = (target == 0) ? 4 : (target == 9) ? 2 : (target == 11) ? 13 :
        (target >= 5) ? 3 : 8;
    int copy = fm_random(0, 2);
    int bit_index = fm_random(0, width - 1);
    int other_copy = (copy + fm_random(1, 2)) % 3;
    int other_bit = (bit_index + fm_random(1, width - 1)) % width;
    flip_copy(target, copy, bit_index);
    if (bits == 2) begin
      case (fm_random(0, 2))
        0: flip_copy(target, copy, other_bit);
        1: flip_copy(target, other_copy, bit_index);
        default: flip_copy(target, other_copy, fm_random(0, width - 1));
      endcase
    end
    tmr_flips++;
    tmr_target_flips[target]++;
  endtask

  always @(posedge clk) if (rst_n && tmr_fix) tmr_fixes <= tmr_fixes + 1;

  initial begin
    int target;
    int waited;
    if (!$value$plusargs("tmr_upset=%d", tmr_upset)) tmr_upset = 0;
    if (tmr_upset != 0) begin
      forever begin
        @(posedge clk);
        if (rst_n && rd_valid && rd_first) begin
          @(negedge clk);
          target = tmr_events % TMR_TARGETS;
          tmr_events++;
          if (target >= 5 && target <= 7) begin
            do @(posedge clk); while (!(rd_valid && rd_last));
            repeat (target - 4) @(negedge clk);
            flip_word(target, tmr_upset);
          end else if (target == 0 && fm_random(0, 1) == 0) begin
            repeat (fm_random(1, 3000)) @(negedge clk);
            if (dut.state != ST_IDLE) flip_word(target, tmr_upset);
          end else begin
            waited = 0;
            while (dut.state != ST_SEND && waited < 4 * TIMEOUT) begin
              @(negedge clk);
              waited++;
            end
            repeat (fm_random(0, 66)) @(negedge clk);
            if (dut.state == ST_SEND) flip_word(target, tmr_upset);
          end
        end
      end
    end
  end

  task automatic wait_feat_ready();
    int waited = 0;
    #1;
    while (!feat_ready) begin
      @(negedge clk);
      #1;
      waited++;
      if (waited > 4 * TIMEOUT) begin
        $display("RESULT tb_feature FAIL errors=%0d", errors + 1);
        $fatal(1, "feat_ready never rose");
      end
    end
  endtask

  // upset of a channel's state word while the stream pauses
  task automatic flip_state(input int channel, input int bit_index);
    dut.u_state.g_flop.u_ram.u_upset.flip_bit(channel, bit_index);
  endtask

  // one event through the readout port; kind 0 clean, 1 rd_ue, 2 threshold ue, 3 state ue, 4 state ce
  task automatic run_event(input int w, input int mode, input int kind, input string label);
    bit slot;
    int ue_sample;
    int flip_frame;
    int flip_channel;
    int total;
    int n;
    int clears_before;
    wait_feat_ready();
    clears_before = clears;
    slot = fm_random(0, 1) != 0;
    fm_generate(w, mode);
    fm_run(w);
    for (int c = 0; c < 16; c++) thr_table[slot][c] = 48'(fm_threshold(c));
    for (int c = 0; c < 16; c++)
      thr_table[!slot][c] = {
        16'(fm_random(0, 65535)), 16'(fm_random(0, 65535)), 16'(fm_random(0, 65535))
      };
    for (int i = 0; i < 64; i++) expect_vector[i] = fm_feature(i);
    flip_channel = fm_random(0, 15);
    // an uncorrectable word leaves its channel and everything ranked over channels undefined
    for (int i = 0; i < 64; i++) begin
      expect_known[i] = !(kind == 3 && (i == flip_channel || i == 16 + flip_channel ||
                                        i == 40 + flip_channel || (i >= 32 && i < 40) || i == 63));
    end
    expect_slot = slot;
    expect_ue = (kind >= 1 && kind <= 3);
    event_label = label;
    total = w * 16;
    ue_sample = (kind == 1) ? fm_random(0, total - 1) : -1;
    thr_ue_at = (kind == 2) ? thr_reads + fm_random(0, total - 1) : -1;
    flip_frame = (kind >= 3) ? fm_random(1, w - 2) : -1;
    n = 0;
    // a clear ends the readout, as the capture does, so no sample follows it
    for (int k = 0; k < w && clears == clears_before; k++) begin
      for (int c = 0; c < 16 && clears == clears_before; c++) begin
        if (k == flip_frame && c == 0) begin
          // drained pipeline, so the flipped word is read before it is rewritten
          repeat (6) @(negedge clk);
          flip_state(flip_channel, fm_random(0, 29));
          if (kind == 3) flip_state(flip_channel, fm_random(30, 59));
        end
        rd_valid   = 1'b1;
        rd_channel = c[3:0];
        rd_sample  = 14'(fm_sample(k, c));
        rd_frame   = k[10:0];
        rd_first   = (n == 0);
        rd_last    = (n == total - 1);
        rd_slot    = slot;
        rd_ue      = (n == ue_sample);
        @(negedge clk);
        n++;
        if (n > 1) begin
          checks++;
          if (feat_ready && !discard) begin
            errors++;
            $error("%s: feat_ready high during the readout", label);
          end
        end
        rd_valid = 1'b0;
        rd_first = 1'b0;
        rd_last  = 1'b0;
        rd_ue    = 1'b0;
        if (fm_random(0, 15) == 0) repeat (fm_random(1, 4)) @(negedge clk);
      end
    end
  endtask

  int w;
  int mode;
  int kind;
  int events = 0;

  // Control checks: with +ctl_upset one bit of a register under a check bit is flipped in an
  // event, at a random time from its first sample to the end of its vector. The unit must report
  // it once as an uncorrectable word of memory CRS_MEM_CTL_FEATURE (address 0 for the feature
  // unit, 1 for the band energy) and raise ctl_abort once. The testbench clears the event as the
  // record writer does, ends its readout as the capture does and drops what is left of its
  // vector. The next event must give the model's vector. With +clear_mid the clear comes without
  // a flip, nothing may be reported, and the bound checkers stay on through the clear.
  localparam CTL_TARGETS = 24;
  int ctl_flips = 0;
  int ctl_aborts = 0;
  int ctl_reports = 0;
  int ctl_bad_reports = 0;
  int ctl_target_flips[CTL_TARGETS] = '{default: 0};
  int ctl_expect_addr = -1;
  int ue_total = 0;

  always @(posedge clk) begin
    if (rst_n && ctl_abort) ctl_aborts <= ctl_aborts + 1;
    if (rst_n) ue_total <= ue_total + int'(err_ue_count);
    if (rst_n && err_valid && err_mem == `CRS_MEM_CTL_FEATURE) begin
      ctl_reports <= ctl_reports + 1;
      if (!err_ue || int'(err_addr) != ctl_expect_addr) begin
        ctl_bad_reports <= ctl_bad_reports + 1;
        $error("control report address %0d ue %0d, expected address %0d", err_addr, err_ue,
               ctl_expect_addr);
      end
    end
  end

  // flips one bit of register target and gives the report address
  task automatic flip_control(input int target, output int addr);
    int idx;
    addr = (target < 9) ? 0 : 1;
    case (target)
      0: begin
        idx = fm_random(0, 3);
        dut.s1_channel_reg[idx] = ~dut.s1_channel_reg[idx];
      end
      1: dut.s1_fresh_reg ^= 1'b1;
      2: dut.s1_ue_reg ^= 1'b1;
      3: begin
        idx = fm_random(0, 3);
        dut.s2_channel_reg[idx] = ~dut.s2_channel_reg[idx];
      end
      4: dut.s2_fresh_reg ^= 1'b1;
      5: dut.s2_ue_reg ^= 1'b1;
      6: begin
        idx = fm_random(0, 3);
        dut.s3_channel_reg[idx] = ~dut.s3_channel_reg[idx];
      end
      7: dut.event_ue_reg ^= 1'b1;
      8: dut.fv_ue_reg ^= 1'b1;
      9: begin
        idx = fm_random(0, 2);
        dut.u_energy.pass_state_reg[idx] = ~dut.u_energy.pass_state_reg[idx];
      end
      10: begin
        idx = fm_random(0, 4);
        dut.u_energy.pass_count_reg[idx] = ~dut.u_energy.pass_count_reg[idx];
      end
      11: dut.u_energy.samples_seen_reg ^= 1'b1;
      12: dut.u_energy.done_seen_reg ^= 1'b1;
      13: dut.u_energy.event_ue_reg ^= 1'b1;
      14: dut.u_energy.flag_ue_counted_reg ^= 1'b1;
      15: begin
        case (fm_random(0, 5))
          0: begin
            idx = fm_random(0, 1);
            dut.u_energy.s1_valid_reg[idx] = ~dut.u_energy.s1_valid_reg[idx];
          end
          1: begin
            idx = fm_random(0, 1);
            dut.u_energy.s2_valid_reg[idx] = ~dut.u_energy.s2_valid_reg[idx];
          end
          2: begin
            idx = fm_random(0, 1);
            dut.u_energy.s3_valid_reg[idx] = ~dut.u_energy.s3_valid_reg[idx];
          end
          3: begin
            idx = fm_random(0, 1);
            dut.u_energy.s4_valid_reg[idx] = ~dut.u_energy.s4_valid_reg[idx];
          end
          4: begin
            idx = fm_random(0, 1);
            dut.u_energy.s5_valid_reg[idx] = ~dut.u_energy.s5_valid_reg[idx];
          end
          default: begin
            idx = fm_random(0, 1);
            dut.u_energy.s6_valid_reg[idx] = ~dut.u_energy.s6_valid_reg[idx];
          end
        endcase
      end
      16: begin
        case (fm_random(0, 3))
          0: begin
            idx = fm_random(0, 1);
            dut.u_energy.s1_read_reg[idx] = ~dut.u_energy.s1_read_reg[idx];
          end
          1: begin
            idx = fm_random(0, 1);
            dut.u_energy.s2_read_reg[idx] = ~dut.u_energy.s2_read_reg[idx];
          end
          2: begin
            idx = fm_random(0, 1);
            dut.u_energy.s3_read_reg[idx] = ~dut.u_energy.s3_read_reg[idx];
          end
          default: begin
            idx = fm_random(0, 1);
            dut.u_energy.s4_ue_reg[idx] = ~dut.u_energy.s4_ue_reg[idx];
          end
        endcase
      end
      17: begin
        case (fm_random(0, 5))
          0: begin
            idx = fm_random(0, 3);
            dut.u_energy.s1_channel_reg[idx] = ~dut.u_energy.s1_channel_reg[idx];
          end
          1: begin
            idx = fm_random(0, 3);
            dut.u_energy.s2_channel_reg[idx] = ~dut.u_energy.s2_channel_reg[idx];
          end
          2: begin
            idx = fm_random(0, 3);
            dut.u_energy.s3_channel_reg[idx] = ~dut.u_energy.s3_channel_reg[idx];
          end
          3: begin
            idx = fm_random(0, 3);
            dut.u_energy.s4_channel_reg[idx] = ~dut.u_energy.s4_channel_reg[idx];
          end
          4: begin
            idx = fm_random(0, 3);
            dut.u_energy.s5_channel_reg[idx] = ~dut.u_energy.s5_channel_reg[idx];
          end
          default: begin
            idx = fm_random(0, 3);
            dut.u_energy.s6_channel_reg[idx] = ~dut.u_energy.s6_channel_reg[idx];
          end
        endcase
      end
      18: begin
        case (fm_random(0, 5))
          0: begin
            idx = fm_random(0, 2);
            dut.u_energy.s1_band_reg[idx] = ~dut.u_energy.s1_band_reg[idx];
          end
          1: begin
            idx = fm_random(0, 2);
            dut.u_energy.s2_band_reg[idx] = ~dut.u_energy.s2_band_reg[idx];
          end
          2: begin
            idx = fm_random(0, 2);
            dut.u_energy.s3_band_reg[idx] = ~dut.u_energy.s3_band_reg[idx];
          end
          3: begin
            idx = fm_random(0, 2);
            dut.u_energy.s4_band_reg[idx] = ~dut.u_energy.s4_band_reg[idx];
          end
          4: begin
            idx = fm_random(0, 2);
            dut.u_energy.s5_band_reg[idx] = ~dut.u_energy.s5_band_reg[idx];
          end
          default: begin
            idx = fm_random(0, 2);
            dut.u_energy.s6_band_reg[idx] = ~dut.u_energy.s6_band_reg[idx];
          end
        endcase
      end
      19: begin
        case (fm_random(0, 3))
          0: begin
            idx = fm_random(0, 5);
            dut.u_energy.u_ratio.q1_read_reg[idx] = ~dut.u_energy.u_ratio.q1_read_reg[idx];
          end
          1: begin
            idx = fm_random(0, 5);
            dut.u_energy.u_ratio.q2_read_reg[idx] = ~dut.u_energy.u_ratio.q2_read_reg[idx];
          end
          2: begin
            idx = fm_random(0, 5);
            dut.u_energy.u_ratio.p3_read_reg[idx] = ~dut.u_energy.u_ratio.p3_read_reg[idx];
          end
          default: begin
            idx = fm_random(0, 5);
            dut.u_energy.u_ratio.p4_read_reg[idx] = ~dut.u_energy.u_ratio.p4_read_reg[idx];
          end
        endcase
      end
      20: begin
        idx = fm_random(0, 5);
        dut.u_energy.u_ratio.p3_ue_reg[idx] = ~dut.u_energy.u_ratio.p3_ue_reg[idx];
      end
      21: begin
        if (fm_random(0, 1) == 0) dut.u_energy.u_ratio.t1_valid_reg ^= 1'b1;
        else dut.u_energy.u_ratio.t2_valid_reg ^= 1'b1;
      end
      22: begin
        case (fm_random(0, 4))
          0: dut.u_energy.u_ratio.g0_valid_reg ^= 1'b1;
          1: dut.u_energy.u_ratio.g1_valid_reg ^= 1'b1;
          2: dut.u_energy.u_ratio.g2_valid_reg ^= 1'b1;
          3: dut.u_energy.u_ratio.g3_valid_reg ^= 1'b1;
          default: dut.u_energy.u_ratio.g4_valid_reg ^= 1'b1;
        endcase
      end
      default: begin
        case (fm_random(0, 4))
          0: begin
            idx = fm_random(0, 2);
            dut.u_energy.u_ratio.g0_index_reg[idx] = ~dut.u_energy.u_ratio.g0_index_reg[idx];
          end
          1: begin
            idx = fm_random(0, 2);
            dut.u_energy.u_ratio.g1_index_reg[idx] = ~dut.u_energy.u_ratio.g1_index_reg[idx];
          end
          2: begin
            idx = fm_random(0, 2);
            dut.u_energy.u_ratio.g2_index_reg[idx] = ~dut.u_energy.u_ratio.g2_index_reg[idx];
          end
          3: begin
            idx = fm_random(0, 2);
            dut.u_energy.u_ratio.g3_index_reg[idx] = ~dut.u_energy.u_ratio.g3_index_reg[idx];
          end
          default: begin
            idx = fm_random(0, 2);
            dut.u_energy.u_ratio.g4_index_reg[idx] = ~dut.u_energy.u_ratio.g4_index_reg[idx];
          end
        endcase
      end
    endcase
  endtask

  // one event that ends in a clear, with a flip first when target is 0 or more
  task automatic run_cleared_event(input int target, input string label);
    int addr;
    int aborts_before;
    int ue_before;
    int reports_before;
    int waited;
    fork
      run_event(256, fm_random(0, MODES - 1), 0, label);
      begin
        do @(negedge clk); while (!(rd_valid && rd_first));
        // the readout takes 4,096 cycles and the vector leaves within about 200 after it
        repeat (fm_random(0, 4400)) @(negedge clk);
        aborts_before = ctl_aborts;
        ue_before = ue_total;
        reports_before = ctl_reports;
        discard = 1'b1;
        if (target >= 0) begin
          // the flipped register breaks the checkers' rules until the clear has ended the event
          dut.u_checker.control_upset = 1'b1;
          dut.u_energy.u_checker.control_upset = 1'b1;
          flip_control(target, addr);
          ctl_expect_addr = addr;
          ctl_flips++;
          ctl_target_flips[target]++;
          waited = 0;
          while (ctl_aborts == aborts_before && waited < 8) begin
            @(negedge clk);
            waited++;
          end
          checks++;
          if (ctl_aborts == aborts_before) begin
            errors++;
            $error("%s: flip of control register %0d gave no ctl_abort", label, target);
          end
        end
        event_clear = 1'b1;
        @(negedge clk);
        event_clear = 1'b0;
        clears++;
        repeat (12) @(negedge clk);
        checks += 3;
        if (ctl_aborts != aborts_before + (target >= 0 ? 1 : 0)) begin
          errors++;
          $error("%s: %0d ctl_abort pulses", label, ctl_aborts - aborts_before);
        end
        if (ue_total != ue_before + (target >= 0 ? 1 : 0)) begin
          errors++;
          $error("%s: %0d counted uncorrectable", label, ue_total - ue_before);
        end
        if (ctl_reports != reports_before + (target >= 0 ? 1 : 0)) begin
          errors++;
          $error("%s: %0d control reports", label, ctl_reports - reports_before);
        end
      end
    join
    // what is left of the readout has been sent, so the unit must be idle for the next event
    repeat (4) @(negedge clk);
    checks++;
    if (!feat_ready) begin
      errors++;
      $error("%s: unit not idle after the clear", label);
    end
    discard = 1'b0;
    dut.u_checker.control_upset = 1'b0;
    dut.u_energy.u_checker.control_upset = 1'b0;
  endtask

  task automatic control_checks(input bit flips);
    for (int e = 0; e < (flips ? 3 * CTL_TARGETS : 24); e++) begin
      run_cleared_event(flips ? e % CTL_TARGETS : -1, $sformatf("%s e%0d",
                        flips ? "control flip" : "clear", e));
      w = 32 * fm_random(8, 20);
      run_event(w, fm_random(0, MODES - 1), 0, $sformatf("after clear e%0d w %0d", e, w));
      events++;
    end
    $display("tb_feature: %0d control flips, %0d ctl_abort pulses, %0d reports, %0d clears, by register %p",
             ctl_flips, ctl_aborts, ctl_reports, clears, ctl_target_flips);
    checks++;
    if (ctl_bad_reports != 0) errors++;
    if (flips) begin
      for (int t = 0; t < CTL_TARGETS; t++) begin
        checks++;
        if (ctl_target_flips[t] == 0) begin
          errors++;
          $error("control checks: register %0d never flipped", t);
        end
      end
    end
  endtask


  initial begin
    void'($value$plusargs("seed=%d", seed));
    fm_seed(seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if ($test$plusargs("ctl_upset") || $test$plusargs("clear_mid")) begin
      control_checks($test$plusargs("ctl_upset"));
    end else begin
    // every mode at the two extreme lengths and one between
    for (mode = 0; mode < MODES; mode++) begin
      run_event(256, mode, 0, $sformatf("mode %0d w 256", mode));
      run_event(2048, mode, 0, $sformatf("mode %0d w 2048", mode));
      w = 32 * fm_random(9, 63);
      run_event(w, mode, 0, $sformatf("mode %0d w %0d", mode, w));
      events += 3;
    end

    // random lengths, errors, and a slow tree engine so events queue
    for (int e = 0; e < 14; e++) begin
      w = (fm_random(0, 3) == 0) ? 256 : 32 * fm_random(8, 64);
      mode = fm_random(0, MODES - 1);
      kind = fm_random(0, 4);
      tree_slow = (e % 3 == 1);
      run_event(w, mode, kind, $sformatf("random %0d w %0d mode %0d kind %0d", e, w, mode, kind));
      events++;
    end
    tree_slow = 1'b0;
    end

    // last vector out
    wait_feat_ready();
    repeat (5) @(negedge clk);
    checks++;
    if (vectors_seen != events) begin
      errors++;
      $error("%0d events sent, %0d vectors seen", events, vectors_seen);
    end
    checks++;
    if (tmr_fixes != tmr_flips) begin
      errors++;
      $error("control upsets: %0d flips gave %0d tmr_fix pulses", tmr_flips, tmr_fixes);
    end
    if (tmr_upset != 0) begin
      $display("tb_feature: %0d control flips of %0d bits, %0d tmr_fix pulses, by word %p",
               tmr_flips, tmr_upset, tmr_fixes, tmr_target_flips);
      for (int t = 0; t < TMR_TARGETS; t++) begin
        checks++;
        if (tmr_target_flips[t] == 0) begin
          errors++;
          $error("control upsets: word %0d never flipped", t);
        end
      end
    end
    if (errors == 0 && checks > 0) $display("RESULT tb_feature PASS checks=%0d", checks);
    else $display("RESULT tb_feature FAIL errors=%0d", errors);
    $finish;
  end

endmodule
