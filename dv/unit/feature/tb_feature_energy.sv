`include "crs_defs.vh"

module tb_feature_energy;
  import crs_tb_mem_ids_pkg::*;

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

  import "DPI-C" function void em_seed(input int seed);
  import "DPI-C" function int em_random(
    input int low,
    input int high
  );
  import "DPI-C" function void em_generate(
    input int w,
    input int mode
  );
  import "DPI-C" function int em_length(input int band);
  import "DPI-C" function int em_fine(
    input int c,
    input int band,
    input int i
  );
  import "DPI-C" function int em_data(
    input int c,
    input int band,
    input int i
  );
  import "DPI-C" function int em_feature(input int index);
  import "DPI-C" function int em_float_ratio(
    input int band,
    output real ratio
  );

  localparam int TIMEOUT = 40000;
  localparam int BANDS = 6;
  // energy modes of energy_model.c; 1 and 2 are the 3-LSB noise cases, run with +noise
  localparam int MAIN_MODES[6] = '{0, 3, 4, 5, 6, 7};
  localparam int TIME_MODES = 6;
  localparam real RATIO_LIMIT = 1.0 / 64.0;

  // event kinds
  localparam int KIND_CLEAN = 0;
  localparam int KIND_C97_UE = 1;
  localparam int KIND_DOUBLE_END = 2;
  localparam int KIND_DOUBLE_MID = 3;
  localparam int KIND_SINGLE_MID = 4;
  localparam int KIND_SINGLE_END = 5;
  localparam int KIND_FLAG_SINGLE = 6;
  localparam int KIND_FLAG_DOUBLE = 7;
  // the 9/7 done never comes, comes after the time-out, or comes inside the next event's readout
  localparam int KIND_DONE_NEVER = 8;
  localparam int KIND_DONE_LATE = 9;
  localparam int KIND_DONE_NEXT = 10;

  // c97_done is due this many cycles after the schedule's last slot, and the energies are given
  // up as uncorrectable when they are not final this many cycles after it
  localparam int DONE_DELAY = 21;
  localparam int WAIT_CYCLES = 256;

  // c97_done against rd_last
  localparam int DONE_AFTER = 0;
  localparam int DONE_BEFORE = 1;
  localparam int DONE_SAME = 2;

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
  logic          c97_valid = 1'b0;
  logic   [ 3:0] c97_channel = '0;
  logic   [ 2:0] c97_band = '0;
  logic   [15:0] c97_data = '0;
  logic   [22:0] c97_fine = '0;
  logic          a5_valid = 1'b0;
  logic   [15:0] a5_data = '0;
  logic   [22:0] a5_fine = '0;
  logic          slot_last = 1'b0;
  logic          tmr_fix;
  logic          c97_done = 1'b0;
  logic          c97_ue = 1'b0;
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

  int            seed = 1;
  int            checks = 0;
  int            errors = 0;
  longint        cycle = 0;
  longint        progress_cycle = 0;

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
      .slot_last     (slot_last),
      .thr_rd_valid  (thr_rd_valid),
      .thr_rd_slot   (thr_rd_slot),
      .thr_rd_channel(thr_rd_channel),
      .thr_rsp_data  (thr_rsp_data),
      .thr_rsp_ue    (thr_rsp_ue),
      .c97_valid     (c97_valid),
      .c97_channel   (c97_channel),
      .c97_band      (c97_band),
      .c97_data      (c97_data),
      .c97_fine      (c97_fine),
      .a5_valid      (a5_valid),
      .a5_data       (a5_data),
      .a5_fine       (a5_fine),
      .c97_done      (c97_done),
      .c97_ue        (c97_ue),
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

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    scrub_tick <= (cycle % 5) == 0;
    if (rd_valid || fv_valid || c97_valid) progress_cycle <= cycle;
    if (cycle - progress_cycle > TIMEOUT) begin
      $display("RESULT tb_feature_energy FAIL errors=%0d", errors + 1);
      $fatal(1, "watchdog: no progress for %0d cycles at cycle %0d", TIMEOUT, cycle);
    end
  end

  // threshold snapshot of the trigger, two-cycle read
  logic [47:0] thr_table[2][16];
  logic thr1_valid = 1'b0;
  logic thr1_slot;
  logic [3:0] thr1_channel;
  logic thr2_valid = 1'b0;
  logic thr2_slot;
  logic [3:0] thr2_channel;

  always @(posedge clk) begin
    thr1_valid   <= rst_n & thr_rd_valid;
    thr1_slot    <= thr_rd_slot;
    thr1_channel <= thr_rd_channel;
    thr2_valid   <= thr1_valid;
    thr2_slot    <= thr1_slot;
    thr2_channel <= thr1_channel;
  end

  assign thr_rsp_data = thr2_valid ? thr_table[thr2_slot][thr2_channel] : 48'hx;
  assign thr_rsp_ue   = 1'b0;

  // expected vector of the event in flight
  int expect_vector[64];
  bit expect_known[64];
  bit expect_slot;
  bit expect_ue;
  real expect_ratio[6];
  bit expect_ratio_known[6];
  int expect_index = 0;
  int vectors_seen = 0;
  string event_label;
  real ratio_worst = 0.0;
  string ratio_worst_label = "none";
  int ratios_checked = 0;
  real ratio_seen;
  real distance;

  always @(posedge clk) begin
    if (rst_n && fv_valid) begin
      checks++;
      if (fv_index != expect_index[5:0] ||
          (expect_known[expect_index] && fv_data !== expect_vector[expect_index][15:0]) ||
          fv_slot !== expect_slot || fv_last !== (expect_index == 63))
        fail($sformatf(
             "%s: entry %0d expected %0d slot %0d last %0d, seen index %0d data %0d slot %0d last %0d",
             event_label, expect_index, $signed(expect_vector[expect_index][15:0]), expect_slot,
             expect_index == 63, fv_index, $signed(fv_data), fv_slot, fv_last));

      // log2 ratios against float64
      if (expect_index >= 56 && expect_index < 62 && expect_ratio_known[expect_index-56]) begin
        ratio_seen = $itor($signed(fv_data)) / 256.0;
        distance = ratio_seen - expect_ratio[expect_index-56];
        if (distance < 0.0) distance = -distance;
        checks++;
        ratios_checked++;
        if (distance > ratio_worst) begin
          ratio_worst = distance;
          ratio_worst_label = $sformatf("%s entry %0d", event_label, expect_index);
        end
        if (distance > RATIO_LIMIT)
          fail($sformatf("%s: entry %0d is %0.5f, float64 ratio %0.5f, off by %0.5f (limit 1/64)",
                         event_label, expect_index, ratio_seen, expect_ratio[expect_index-56], distance));
      end

      if (fv_last) begin
        checks++;
        if (fv_ue !== expect_ue) fail($sformatf("%s: fv_ue expected %0d, seen %0d", event_label, expect_ue, fv_ue));
        vectors_seen <= vectors_seen + 1;
        expect_index <= 0;
      end else begin
        expect_index <= expect_index + 1;
      end
    end
  end

  // error port, summed per event
  int ce_counted = 0;
  int ue_counted = 0;
  int lost_seen = 0;
  int fixes_seen = 0;
  int reports[$];

  always @(posedge clk) begin
    if (rst_n) begin
      ce_counted += int'(err_ce_count);
      ue_counted += int'(err_ue_count);
      if (err_lost) lost_seen++;
      if (tmr_fix) fixes_seen++;
      if (err_valid) begin
        reports.push_back({err_ue, 9'd0, err_mem, err_addr});
        $display("%0d: error report memory %0d word %0d UE %0b", cycle, err_mem, err_addr, err_ue);
      end
    end
  end

  // tree engine: ready after a few cycles, busy while a vector arrives
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) begin
        repeat (em_random(0, 20)) @(negedge clk);
        tree_ready = 1'b1;
        do @(negedge clk); while (!fv_valid);
        tree_ready = 1'b0;
        do @(negedge clk); while (!(fv_valid && fv_last));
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
        $display("RESULT tb_feature_energy FAIL errors=%0d", errors + 1);
        $fatal(1, "feat_ready never rose");
      end
    end
  endtask

  // the schedule's last slot, returning in the cycle in which the engine's done is due
  task automatic last_slot();
    slot_last = 1'b1;
    @(negedge clk);
    slot_last = 1'b0;
    repeat (DONE_DELAY - 1) @(negedge clk);
  endtask

  function automatic void flip_wait_flag(int copy);
    case (copy)
      0: dut.u_energy.u_wait.g_copy[0].u_copy.word_reg[8] = ~dut.u_energy.u_wait.g_copy[0].u_copy.word_reg[8];
      1: dut.u_energy.u_wait.g_copy[1].u_copy.word_reg[8] = ~dut.u_energy.u_wait.g_copy[1].u_copy.word_reg[8];
      default:
      dut.u_energy.u_wait.g_copy[2].u_copy.word_reg[8] = ~dut.u_energy.u_wait.g_copy[2].u_copy.word_reg[8];
    endcase
    $display("%s: wait flag of copy %0d flipped at cycle %0d", event_label, copy, cycle);
  endfunction

  function automatic bit timeout_kind(int kind);
    return kind == KIND_DONE_NEVER || kind == KIND_DONE_LATE || kind == KIND_DONE_NEXT;
  endfunction

  // a done of an abandoned event that is still to come in the next event's readout, with c97_ue
  bit late_done_pending = 0;
  int late_done_sample;

  // handshakes between the readout and the coefficient drivers of one event
  bit readout_last_sent;
  bit readout_at_last;
  bit coef_finished;
  bit done_sent;

  // event settings shared by the drivers
  int event_w;
  int event_kind;
  int event_done_order;
  bit event_hazard;
  int flip_channel;
  int flip_band;
  int flip_memory;
  int flip_address;
  int flips_done;

  task automatic do_flips();
    bit found;
    int first_bit;
    int width;
    flip_memory = `CRS_MEM_ENERGY + flip_band;
    width = memory_width(flip_memory);
    flip_address = flip_channel;
    first_bit = em_random(0, width - 1);
    flip(flip_memory, flip_address, first_bit, found);
    if (!found) begin
      fail($sformatf("%s: no flop array found for memory %0d word %0d", event_label, flip_memory, flip_address));
      return;
    end
    flips_done++;
    if (event_kind == KIND_DOUBLE_MID || event_kind == KIND_DOUBLE_END)
      flip(flip_memory, flip_address, (first_bit + em_random(1, width - 1)) % width, found);
    $display("%s: flipped memory %0d word %0d at cycle %0d", event_label, flip_memory, flip_address, cycle);
  endtask

  // one bit, or two bits of one group, of the accumulator written flags (a group is eight flags
  // and five check bits). The flip is made beside an update that is not the event's first, so
  // that the update checks the flags before a later update can set the flipped flag again. Half
  // the flips take the set flag that the update reads, so that a flag used before its correction
  // changes an energy, and half the other single flips take another set flag. A third of the
  // events make the flip beside a D5 update whose A5 flag is set and take that flag, from the
  // second update on, because the driver spends the D5 coefficients early.
  task automatic do_flag_flips(bit on_a5);
    int set_flags[$];
    int group;
    int first_bit;
    int second_bit;
    bit was_set;
    string note;
    int read_flag;
    for (int i = 0; i < 96; i++) if (dut.u_energy.written_reg[i]) set_flags.push_back(i);
    read_flag = on_a5 ? 5 * 16 + int'(c97_channel) :
        int'(c97_band) * 16 + int'(c97_channel);
    if (dut.u_energy.written_reg[read_flag] && (on_a5 || em_random(0, 1) != 0)) begin
      group = read_flag / 8;
      first_bit = read_flag % 8;
    end else if (event_kind == KIND_FLAG_SINGLE && set_flags.size() != 0 && em_random(0, 1) != 0) begin
      first_bit = set_flags[em_random(0, set_flags.size() - 1)];
      group = first_bit / 8;
      first_bit = first_bit % 8;
    end else begin
      group = em_random(0, 11);
      first_bit = em_random(0, 12);
    end
    was_set = first_bit < 8 && dut.u_energy.written_reg[group*8+first_bit];
    flip_flag_bit(group, first_bit);
    second_bit = -1;
    if (event_kind == KIND_FLAG_DOUBLE) begin
      second_bit = (first_bit + em_random(1, 12)) % 13;
      flip_flag_bit(group, second_bit);
    end
    flip_memory = `CRS_MEM_STG_ENERGY_FLAGS;
    flip_address = group;
    flips_done++;
    note = was_set ? (group * 8 + first_bit == read_flag ? " (the set flag the update reads)" :
                      " (a set flag)") : "";
    if (second_bit >= 0) note = {note, $sformatf(" and bit %0d", second_bit)};
    $display("%s: flag group %0d bit %0d%s flipped at cycle %0d", event_label, group, first_bit, note, cycle);
  endtask

  function automatic void flip_flag_bit(int group, int bit_index);
    if (bit_index < 8)
      dut.u_energy.written_reg[group*8+bit_index] = ~dut.u_energy.written_reg[group*8+bit_index];
    else
      dut.u_energy.written_check_reg[group*5+bit_index-8] =
          ~dut.u_energy.written_check_reg[group*5+bit_index-8];
  endfunction

  task automatic readout(bit slot);
    int total = event_w * 16;
    int n = 0;
    bit driving_done = 0;
    for (int k = 0; k < event_w; k++) begin
      for (int c = 0; c < 16; c++) begin
        if (n == total - 1) begin
          readout_at_last = 1;
          if (event_done_order == DONE_BEFORE) begin
            while (!done_sent) @(negedge clk);
            repeat (em_random(0, 40)) @(negedge clk);
          end else if (event_done_order == DONE_SAME) begin
            while (!coef_finished) @(negedge clk);
            last_slot();
            driving_done = 1;
            c97_done = 1'b1;
            c97_ue   = (event_kind == KIND_C97_UE);
          end
        end
        if (late_done_pending && n == late_done_sample) begin
          c97_done = 1'b1;
          c97_ue   = 1'b1;
          $display("%s: done of the abandoned event at sample %0d, cycle %0d", event_label, n, cycle);
        end
        rd_valid   = 1'b1;
        rd_channel = c[3:0];
        rd_sample  = 14'(fm_sample(k, c));
        rd_frame   = k[10:0];
        rd_first   = (n == 0);
        rd_last    = (n == total - 1);
        rd_slot    = slot;
        @(negedge clk);
        n++;
        if (n > 1) begin
          checks++;
          if (feat_ready) fail($sformatf("%s: feat_ready high during the readout", event_label));
        end
        rd_valid = 1'b0;
        rd_first = 1'b0;
        if (late_done_pending && n - 1 == late_done_sample) begin
          late_done_pending = 0;
          c97_done = 1'b0;
          c97_ue   = 1'b0;
        end
        if (rd_last) readout_last_sent = 1;
        rd_last = 1'b0;
        if (driving_done) begin
          driving_done = 0;
          done_sent = 1;
          c97_done  = 1'b0;
          c97_ue    = 1'b0;
        end
        if (fm_random(0, 15) == 0) repeat (fm_random(1, 4)) @(negedge clk);
      end
    end
  endtask

  // one coefficient per cycle at most, a channel at most once per 16 cycles as the 9/7 engine's slots
  // give; the hazard order sends one (channel, band) exactly every 16 cycles
  task automatic coefficients();
    int sent[16][5];
    int last_cycle[16];
    int remaining = 0;
    int length[5];
    int tail;
    int slot_cycle = 0;
    bit held = 0;
    int held_since = 0;
    bit flip_pending = (event_kind == KIND_DOUBLE_MID || event_kind == KIND_SINGLE_MID);
    bit flag_pending = (event_kind == KIND_FLAG_SINGLE || event_kind == KIND_FLAG_DOUBLE);
    int flag_target;
    bit flag_on_a5 = em_random(0, 2) == 0;
    int total;
    int idle_percent = em_random(0, 3) == 0 ? em_random(10, 60) : 0;

    for (int b = 0; b < 5; b++) begin
      length[b] = em_length(b);
      remaining += 16 * length[b];
    end
    total = remaining;
    flag_target = flag_pending && !flag_on_a5 ? em_random(2, total / 2) : 2;
    for (int c = 0; c < 16; c++) begin
      last_cycle[c] = -100;
      for (int b = 0; b < 5; b++) sent[c][b] = 0;
    end
    tail = (event_done_order == DONE_AFTER) ? em_random(0, 64) : 0;
    // coefficients after the readout, which a done taken too early would leave out of the pass
    if (late_done_pending && tail < 16) tail = 16;
    repeat (em_random(1, 100)) @(negedge clk);

    while (remaining > 0) begin
      int channel = -1;
      int band = -1;

      // the held word of a mid-event flip is flipped once it has rested 40 cycles
      if (held && slot_cycle - held_since >= 40) begin
        do_flips();
        held = 0;
        flip_pending = 0;
      end

      if (remaining == tail && !readout_last_sent) begin
        @(negedge clk);
        slot_cycle++;
        continue;
      end

      if (event_hazard) begin
        int c = slot_cycle % 16;
        if (slot_cycle - last_cycle[c] >= 16) channel = c;
      end else if (em_random(0, 99) >= idle_percent) begin
        int start = em_random(0, 15);
        for (int i = 0; i < 16 && channel < 0; i++) begin
          int c = (start + i) % 16;
          if (slot_cycle - last_cycle[c] >= 16) channel = c;
        end
      end

      if (channel >= 0) begin
        int choices[$];
        for (int b = 0; b < 5; b++) begin
          if (sent[channel][b] >= length[b]) continue;
          if (held && channel == flip_channel && b == (flip_band > 4 ? 4 : flip_band)) continue;
          choices.push_back(b);
        end
        if (choices.size() > 0) band = event_hazard ? choices[0] : choices[em_random(0, choices.size() - 1)];
      end

      if (band >= 0) begin
        int i = sent[channel][band];
        c97_valid   = 1'b1;
        c97_channel = channel[3:0];
        c97_band    = band[2:0];
        c97_fine    = 23'(em_fine(channel, band, i));
        c97_data    = 16'(em_data(channel, band, i));
        a5_valid    = (band == 4);
        a5_fine     = band == 4 ? 23'(em_fine(channel, 5, i)) : 23'(em_random(0, 8388607));
        a5_data     = band == 4 ? 16'(em_data(channel, 5, i)) : 16'(em_random(0, 65535));
        sent[channel][band]++;
        last_cycle[channel] = slot_cycle;
        remaining--;

        if (flag_pending && total - remaining >= flag_target &&
            (!flag_on_a5 || (a5_valid && dut.u_energy.written_reg[5*16+channel]))) begin
          do_flag_flips(flag_on_a5);
          flag_pending = 0;
        end

        // hold the target once it has a coefficient in the event and more to come
        if (flip_pending && !held && channel == flip_channel && band == (flip_band > 4 ? 4 : flip_band) &&
            sent[channel][band] < length[band]) begin
          held = 1;
          held_since = slot_cycle;
        end
      end else begin
        c97_valid   = 1'b0;
        c97_channel = 4'(em_random(0, 15));
        c97_band    = 3'(em_random(0, 7));
        c97_fine    = 23'(em_random(0, 8388607));
        a5_valid    = 1'b0;
      end
      @(negedge clk);
      slot_cycle++;
      c97_valid = 1'b0;
      a5_valid  = 1'b0;
    end

    if (event_kind == KIND_DOUBLE_END || event_kind == KIND_SINGLE_END) begin
      repeat (40) @(negedge clk);
      do_flips();
    end
    if (flip_pending) fail($sformatf("%s: the flip target was never held", event_label));
    if (flag_pending) fail($sformatf("%s: no written flag was flipped", event_label));

    if (event_done_order == DONE_SAME) begin
      coef_finished = 1;
      return;
    end
    if (event_done_order == DONE_AFTER) while (!readout_last_sent) @(negedge clk);
    // the last slot never comes long before the last sample, which the schedule's drain follows
    if (event_done_order == DONE_BEFORE) while (!readout_at_last) @(negedge clk);
    repeat (em_random(1, 30)) @(negedge clk);
    last_slot();
    if (event_kind == KIND_DONE_NEVER) begin
      // the wait runs on through a flipped flag in one copy of its TMR word
      flip_wait_flag(em_random(0, 2));
      return;
    end
    if (event_kind == KIND_DONE_NEXT) begin
      late_done_pending = 1;
      return;
    end
    if (event_kind == KIND_DONE_LATE) begin
      repeat (WAIT_CYCLES - DONE_DELAY + em_random(2, 60)) @(negedge clk);
      $display("%s: done after the time-out at cycle %0d", event_label, cycle);
    end
    c97_done = 1'b1;
    c97_ue   = (event_kind == KIND_C97_UE) || (event_kind == KIND_DONE_LATE);
    @(negedge clk);
    c97_done  = 1'b0;
    c97_ue    = 1'b0;
    done_sent = 1;
  endtask

  function automatic int main_mode();
    return MAIN_MODES[em_random(0, 5)];
  endfunction

  int stale_memory = -1;
  bit stale_ue;

  task automatic run_event(int w, int time_mode, int energy_mode, int kind, int done_order, bit hazard,
                           string label);
    bit slot;
    int ce_before;
    int ue_before;
    int fixes_before;
    int reports_before;
    int vectors_before;
    int ce_expected;
    int ue_expected;

    wait_feat_ready();
    slot = fm_random(0, 1) != 0;
    fm_generate(w, time_mode);
    fm_run(w);
    em_generate(w, energy_mode);
    for (int c = 0; c < 16; c++) thr_table[slot][c] = 48'(fm_threshold(c));
    for (int i = 0; i < 64; i++) begin
      expect_vector[i] = (i >= 56 && i <= 62) ? em_feature(i) : fm_feature(i);
      expect_known[i]  = !(i >= 56 && i <= 62 && (kind == KIND_C97_UE || kind == KIND_DOUBLE_END ||
                                                  kind == KIND_DOUBLE_MID || kind == KIND_FLAG_DOUBLE));
      // an abandoned pass sends its energy entries as zero
      if (i >= 56 && i <= 62 && timeout_kind(kind)) expect_vector[i] = 0;
    end
    for (int b = 0; b < 6; b++) begin
      real ratio;
      expect_ratio_known[b] = expect_known[56+b] && !timeout_kind(kind) && em_float_ratio(b, ratio) != 0;
      expect_ratio[b] = ratio;
    end
    expect_slot = slot;
    expect_ue = (kind == KIND_C97_UE || kind == KIND_DOUBLE_END || kind == KIND_DOUBLE_MID ||
                 kind == KIND_FLAG_DOUBLE || timeout_kind(kind));
    event_label = $sformatf("%s (w %0d time mode %0d energy mode %0d kind %0d done %0d hazard %0d)", label, w,
                            time_mode, energy_mode, kind, done_order, hazard);

    event_w = w;
    if (late_done_pending) late_done_sample = em_random(16, 16 * w - 16);
    event_kind = kind;
    event_done_order = done_order;
    event_hazard = hazard;
    flip_channel = em_random(0, 15);
    flip_band = em_random(0, 5);
    flips_done = 0;
    readout_last_sent = 0;
    readout_at_last = 0;
    coef_finished = 0;
    done_sent = 0;
    ce_before = ce_counted;
    ue_before = ue_counted;
    fixes_before = fixes_seen;
    reports_before = reports.size();
    vectors_before = vectors_seen;

    fork
      readout(slot);
      coefficients();
    join

    // vector out, then the error counts of the event
    while (vectors_seen == vectors_before) @(negedge clk);
    repeat (4) @(negedge clk);
    ce_expected = (kind == KIND_SINGLE_MID || kind == KIND_SINGLE_END || kind == KIND_FLAG_SINGLE) ? 1 : 0;
    ue_expected = (kind == KIND_DOUBLE_MID || kind == KIND_DOUBLE_END || kind == KIND_FLAG_DOUBLE ||
                   timeout_kind(kind)) ? 1 : 0;
    if (timeout_kind(kind)) begin
      flip_memory  = `CRS_MEM_FEATURE_TIMEOUT;
      flip_address = 0;
    end
    checks++;
    if (!scrub_en) begin
      // a word flipped after its last use in the previous event may be read once more before it is rewritten
      int ce_seen = ce_counted - ce_before;
      int ue_seen = ue_counted - ue_before;
      if (stale_memory >= 0 && !stale_ue && ce_seen == ce_expected + 1) ce_seen--;
      if (stale_memory >= 0 && stale_ue && ue_seen == ue_expected + 1) ue_seen--;
      if (ce_seen != ce_expected || ue_seen != ue_expected)
        fail($sformatf("%s: counted %0d corrected and %0d uncorrectable words, expected %0d and %0d", event_label,
                       ce_counted - ce_before, ue_counted - ue_before, ce_expected, ue_expected));
    end else if (ce_counted - ce_before != ce_expected || ue_counted - ue_before != ue_expected) begin
      fail($sformatf("%s: counted %0d corrected and %0d uncorrectable words, expected %0d and %0d", event_label,
                     ce_counted - ce_before, ue_counted - ue_before, ce_expected, ue_expected));
    end
    checks++;
    if (fixes_seen - fixes_before != (kind == KIND_DONE_NEVER ? 1 : 0))
      fail($sformatf("%s: %0d TMR corrections, expected %0d", event_label, fixes_seen - fixes_before,
                     kind == KIND_DONE_NEVER ? 1 : 0));
    if (ce_expected + ue_expected > 0) begin
      bit logged = 0;
      for (int r = reports_before; r < reports.size(); r++) begin
        logic [31:0] report = reports[r];
        if (int'(report[21:16]) == flip_memory && int'(report[15:0]) == flip_address &&
            report[31] == (ue_expected > 0))
          logged = 1;
      end
      checks++;
      if (!logged)
        fail($sformatf("%s: no error report for memory %0d word %0d UE %0d", event_label, flip_memory,
                       flip_address, ue_expected));
    end
    for (int r = reports_before; r < reports.size(); r++) begin
      logic [31:0] report = reports[r];
      checks++;
      if (kind == KIND_FLAG_SINGLE || kind == KIND_FLAG_DOUBLE || timeout_kind(kind)) begin
        if (r != reports_before)
          fail($sformatf("%s: %0d error reports after one flag flip or time-out", event_label,
                         reports.size() - reports_before));
      end else if (!(report[21:16] >= `CRS_MEM_ENERGY && report[21:16] < `CRS_MEM_ENERGY + 6))
        fail($sformatf("%s: error report names memory %0d, only energy words were flipped", event_label,
                       report[21:16]));
    end
    stale_memory = (kind == KIND_SINGLE_END || kind == KIND_DOUBLE_END) ? flip_memory : -1;
    stale_ue = (kind == KIND_DOUBLE_END);
  endtask

  int events = 0;
  int w;
  int kind;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    fm_seed(seed);
    em_seed(seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    list_memories();
    for (int b = 0; b < BANDS; b++) begin
      checks++;
      if (memory_depth(`CRS_MEM_ENERGY + b) < 16)
        fail($sformatf("energy memory %0d: flop array not found or under 16 words", `CRS_MEM_ENERGY + b));
    end

    if ($test$plusargs("flag_upset")) begin
      // single and double flips of the written flags, in every done order, with and without the
      // hazard order, between clean events
      run_event(256, fm_random(0, TIME_MODES - 1), main_mode(), KIND_CLEAN, DONE_AFTER, 0, "before flags");
      events++;
      for (int e = 0; e < 16; e++) begin
        kind = (e % 2 == 0) ? KIND_FLAG_SINGLE : KIND_FLAG_DOUBLE;
        w = (e % 4 < 2) ? 256 : 32 * fm_random(8, 64);
        run_event(w, fm_random(0, TIME_MODES - 1), main_mode(), kind, (e / 2) % 3, 1'((e / 4) % 2),
                  $sformatf("flag %0d", e));
        events++;
      end
      run_event(512, 0, 0, KIND_CLEAN, DONE_AFTER, 0, "after flags");
      events++;
    end else if ($test$plusargs("timeout")) begin
      // the 9/7 done never comes, comes after the time-out, or comes inside the next event's
      // readout, each followed by a clean event with coefficients after its readout
      run_event(256, fm_random(0, TIME_MODES - 1), main_mode(), KIND_CLEAN, DONE_AFTER, 0, "before time-outs");
      events++;
      for (int e = 0; e < 9; e++) begin
        kind = KIND_DONE_NEVER + e % 3;
        w = (e < 3) ? 256 : 32 * fm_random(8, 64);
        run_event(w, fm_random(0, TIME_MODES - 1), main_mode(), kind, DONE_AFTER, 1'(em_random(0, 1)),
                  $sformatf("time-out %0d", e));
        run_event(32 * fm_random(8, 64), fm_random(0, TIME_MODES - 1), main_mode(), KIND_CLEAN, DONE_AFTER,
                  1'(em_random(0, 1)), $sformatf("after time-out %0d", e));
        events += 2;
      end
    end else if ($test$plusargs("noise")) begin
      // 3-LSB noise on one channel and on every channel, through the model's fixed-point transform
      for (int length = 256; length <= 2048; length *= 2) begin
        for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
          run_event(length, fm_random(0, TIME_MODES - 1), 1, KIND_CLEAN, DONE_AFTER, 0, "noise one channel");
          run_event(length, fm_random(0, TIME_MODES - 1), 2, KIND_CLEAN, DONE_AFTER, 0, "noise every channel");
          events += 2;
        end
      end
    end else begin
      // every other energy mode at both extreme lengths, c97_done after rd_last, random order
      foreach (MAIN_MODES[m]) begin
        run_event(256, fm_random(0, TIME_MODES - 1), MAIN_MODES[m], KIND_CLEAN, DONE_AFTER, 0, "extreme");
        run_event(2048, fm_random(0, TIME_MODES - 1), MAIN_MODES[m], KIND_CLEAN, DONE_AFTER, 0, "extreme");
        events += 2;
      end

      // c97_done before, with and after rd_last, and the 16-cycle hazard order
      for (int e = 0; e < 12; e++) begin
        w = 32 * fm_random(8, 64);
        run_event(w, fm_random(0, TIME_MODES - 1), main_mode(), KIND_CLEAN, e % 3, 1'(e % 2),
                  $sformatf("order %0d", e));
        events++;
      end

      // uncorrectable input and flipped accumulator words, with the scrubber off so the counts are exact
      scrub_en = 1'b0;
      repeat (200) @(negedge clk);
      for (int e = 0; e < 15; e++) begin
        kind = 1 + e % 5;
        w = (e % 4 == 0) ? 256 : 32 * fm_random(8, 64);
        run_event(w, fm_random(0, TIME_MODES - 1), main_mode(), kind, em_random(0, 2), 1'(em_random(0, 1)),
                  $sformatf("upset %0d", e));
        events++;
      end
      run_event(512, 0, 0, KIND_CLEAN, DONE_AFTER, 0, "after upsets");
      events++;
    end

    wait_feat_ready();
    repeat (5) @(negedge clk);
    checks++;
    if (vectors_seen != events) fail($sformatf("%0d events sent, %0d vectors seen", events, vectors_seen));
    checks++;
    if (lost_seen != 0) fail($sformatf("err_lost pulsed %0d times", lost_seen));
    checks++;
    if (late_done_pending) fail("the done of an abandoned event was never driven");
    $display("log2 ratios: %0d checked against float64, worst error %0.5f (%s), limit %0.5f", ratios_checked,
             ratio_worst, ratio_worst_label, RATIO_LIMIT);
    if (errors == 0 && checks > 0) $display("RESULT tb_feature_energy PASS checks=%0d", checks);
    else $display("RESULT tb_feature_energy FAIL errors=%0d", errors);
    $finish;
  end

endmodule
