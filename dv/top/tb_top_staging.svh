  // upsets in the parity-checked staging registers, flipped while they hold an event's data and while they hold
  // none, under back-to-back events and payload backpressure; paths are the design description's names

  `define CRS_STG_CAP u0.u_dut.u_capture
  `define CRS_STG_DWT u0.u_dut.u_dwt53
  `define CRS_STG_RICE u0.u_dut.u_rice
  `define CRS_STG_REC u0.u_dut.u_record

  localparam int STG_PACK = 0;
  localparam int STG_LAST = 1;
  localparam int STG_STAGE = 2;
  localparam int STG_BUF = 3;
  localparam int STG_WRITTEN1 = 4;
  localparam int STG_WRITTEN24 = 5;
  localparam int STG_WRITTEN35 = 6;
  localparam int STG_CODER = 7;
  localparam int STG_PACKER = 8;
  localparam int STG_PAY_SKID = 9;
  localparam int STG_FEATURE = 10;
  localparam int STG_RESULT = 11;
  localparam int STG_INFO = 12;
  localparam int STG_NONE = 13;
  localparam int STG_DESC_SKID = 14;

  // flip kinds: one bit or two bits in two parity groups of live data, or one bit where no data is live
  localparam int STG_DEAD = 0;
  localparam int STG_SINGLE = 1;
  localparam int STG_DOUBLE = 2;

  localparam int STG_MEM_CAPTURE = 48;
  localparam int STG_MEM_READOUT = 49;
  localparam int STG_MEM_DWT53 = 50;
  localparam int STG_MEM_CODER = 51;
  localparam int STG_MEM_PACKER = 52;
  localparam int STG_MEM_RECORD = 53;

  localparam int STG_SPACING = 640;
  localparam int STG_TIMEOUT = 60000;

  string stg_target_name[15] = '{"pack", "last", "stage", "buf", "written1", "written24", "written35", "coder_written",
                                 "packer", "pay_skid", "feature_word", "tree_result", "pay_info", "none",
                                 "desc_skid"};
  string stg_kind_name[3] = '{"dead", "single", "double"};

  // readouts started since the test's reset, and cycles with the payload FIFO above its high-water mark
  int stg_readouts = 0;
  longint unsigned stg_hwm_cycles = 0;
  always @(posedge clk) begin
    if (rst_n && `CRS_STG_CAP.rd_valid && `CRS_STG_CAP.rd_first) stg_readouts++;
    if (rst_n && `CRS_STG_CAP.pay_hwm) stg_hwm_cycles++;
  end

  // error reports a phase expects: memory, one or two accepted addresses, UE counts, and whether the report must
  // reach the log (a second report of one group in the same cycle may only set OVERFLOW)
  typedef struct {
    int memory;
    int address[2];
    int low;
    int high;
    bit required;
    string what;
  } stg_report_t;
  stg_report_t stg_reports[$];
  int stg_ue_expected = 0;
  int stg_flagged_expected = 0;
  int stg_failures = 0;

  function automatic void stg_expect(int memory, int address, int alternative, int low, int high, bit required,
                                     string what);
    stg_report_t report;
    report.memory = memory;
    report.address = '{address, alternative};
    report.low = low;
    report.high = high;
    report.required = required;
    report.what = what;
    stg_reports.push_back(report);
  endfunction

  function automatic bit stg_matches(stg_report_t report, errlog_entry_t entry);
    if (report.memory != entry.memory || !entry.uncorrectable) return 0;
    if (report.low >= 0) return entry.address >= report.low && entry.address <= report.high;
    return entry.address == report.address[0] || entry.address == report.address[1];
  endfunction

  // stimulus frame minus the frame sequence number at the capture's input; words reach it 21 cycles after the port
  longint stg_offset = 0;

  task automatic stg_align();
    longint adc_words;
    longint capture_words;
    do @(negedge clk); while (!`CRS_STG_CAP.fe_valid);
    adc_words = 16 * longint'(u0.u_adc.frame) + longint'(u0.u_adc.channel);
    capture_words = 16 * longint'(`CRS_STG_CAP.fe_seq) + longint'(`CRS_STG_CAP.fe_channel);
    stg_offset = (adc_words - capture_words - 13 + 64'sd1600000) / 16 - 100000;
  endtask

  function automatic longint stg_capture_seq();
    return longint'(`CRS_STG_CAP.fe_seq);
  endfunction

  // the negedge at which the capture's input holds frame seq at channel or later
  task automatic stg_wait_capture(longint seq, int channel);
    int cycles = 0;
    do begin
      @(negedge clk);
      cycles++;
    end while (!(`CRS_STG_CAP.fe_valid && `CRS_STG_CAP.fe_seq == 32'(seq) && int'(`CRS_STG_CAP.fe_channel) >= channel) &&
               cycles < STG_TIMEOUT);
    if (cycles >= STG_TIMEOUT) begin
      stg_failures++;
      check_fail($sformatf("staging: frame %0d channel %0d never reached the capture", seq, channel));
    end
  endtask

  // mid-readout of the k-th event since reset, at window frame 160 or later
  task automatic stg_wait_readout(int event_index, int frame);
    int cycles = 0;
    do begin
      @(negedge clk);
      cycles++;
    end while (!(stg_readouts >= event_index && `CRS_STG_CAP.rd_valid && int'(`CRS_STG_CAP.rd_frame) >= frame) &&
               cycles < 10 * STG_TIMEOUT);
    if (cycles >= 10 * STG_TIMEOUT) begin
      stg_failures++;
      check_fail($sformatf("staging: readout %0d never reached frame %0d", event_index, frame));
    end
  endtask

  // after the k-th readout has ended
  task automatic stg_wait_readout_done(int event_index);
    int cycles = 0;
    do begin
      @(negedge clk);
      cycles++;
    end while (!(stg_readouts >= event_index && !`CRS_STG_CAP.rd_active) && cycles < 10 * STG_TIMEOUT);
    if (cycles >= 10 * STG_TIMEOUT) begin
      stg_failures++;
      check_fail($sformatf("staging: readout %0d never ended", event_index));
    end
  endtask

  // no readout, schedule or coder activity and every earlier record published: the time between events
  task automatic stg_wait_idle(int event_index);
    int quiet = 0;
    int cycles = 0;
    while (quiet < 200 && cycles < 20 * STG_TIMEOUT) begin
      @(negedge clk);
      cycles++;
      if (!`CRS_STG_CAP.rd_active && `CRS_STG_CAP.sched_idle && `CRS_STG_CAP.rice_idle && int'(u0.desc_prod_seen) >= event_index - 1)
        quiet++;
      else quiet = 0;
    end
    if (cycles >= 20 * STG_TIMEOUT) begin
      stg_failures++;
      check_fail("staging: the pipeline never went idle");
    end
  endtask

  function automatic int stg_other(int low, int high, int not_this);
    int value;
    do value = $urandom_range(high, low); while (value == not_this);
    return value;
  endfunction

  // capture packer: at the start of frame 4a + 2 lanes 0 and 1 hold frames 4a and 4a + 1, and lane 3 holds frame
  // 4a - 1, whose word went to the ring two frames earlier
  task automatic stg_pack(int kind, int channel);
    longint base = (stg_capture_seq() / 4 + 2) * 4;
    int lane = kind == STG_DEAD ? 3 : 0;
    stg_wait_capture(base + 2, 0);
    repeat (6) @(negedge clk);
    for (int n = 0; n < (kind == STG_DOUBLE ? 2 : 1); n++) begin
      int position = 56 * channel + 14 * (lane + n) + $urandom_range(13);
      `CRS_STG_CAP.pack_reg[position] = ~`CRS_STG_CAP.pack_reg[position];
    end
    if (kind != STG_DEAD)
      stg_expect(STG_MEM_CAPTURE, 1024 * channel + int'((base / 4) % 1024), -1, -1, -1, 1, "packer");
    $display("staging: pack %s channel %0d lane %0d of group %0d at cycle %0d", stg_kind_name[kind], channel, lane,
             base / 4, u0.cycle);
  endtask

  // last samples: the channels lose their words of frames 4a + 1 and 4a + 2, so both lanes are filled from the
  // last sample; flipped in frame 4a + 2, it reaches lane 2 at that frame's close
  task automatic stg_last(int kind, int channels[2]);
    longint base;
    stg_align();
    base = (stg_capture_seq() / 4 + 3) * 4;
    if (kind != STG_DEAD)
      for (int n = 0; n < kind; n++) begin
        u0.u_adc.inject(longint'(base + 1 + stg_offset), channels[n], u0.u_adc.LOSE, 0);
        u0.u_adc.inject(longint'(base + 2 + stg_offset), channels[n], u0.u_adc.LOSE, 0);
      end
    stg_wait_capture(base + 2, 8);
    for (int n = 0; n < (kind == STG_DOUBLE ? 2 : 1); n++) begin
      int position = 14 * channels[n] + $urandom_range(13);
      `CRS_STG_CAP.last_reg[position] = ~`CRS_STG_CAP.last_reg[position];
    end
    // two words written at one close may be reported once, the other only counted
    if (kind == STG_SINGLE)
      stg_expect(STG_MEM_CAPTURE, 1024 * channels[0] + int'((base / 4) % 1024), -1, -1, -1, 1, "last sample");
    if (kind == STG_DOUBLE)
      for (int n = 0; n < 2; n++)
        stg_expect(STG_MEM_CAPTURE, 1024 * channels[n] + int'((base / 4) % 1024), -1, -1, -1,
                   channels[n] < channels[1-n], "last sample");
    $display("staging: last %s channels %0d %0d, group %0d at cycle %0d", stg_kind_name[kind], channels[0],
             channels[1], base / 4, u0.cycle);
  endtask

  // staging word: both channels of one macro lose their word of frame 4a + 3, so the close writes two words to
  // the macro and the second waits a cycle in the staging word
  task automatic stg_stage(int kind, int macro);
    longint base;
    logic [55:0] previous;
    bit loaded = 0;
    stg_align();
    base = (stg_capture_seq() / 4 + 3) * 4;
    if (kind != STG_DEAD) begin
      u0.u_adc.inject(longint'(base + 3 + stg_offset), 2 * macro, u0.u_adc.LOSE, 0);
      u0.u_adc.inject(longint'(base + 3 + stg_offset), 2 * macro + 1, u0.u_adc.LOSE, 0);
    end
    stg_wait_capture(base + (kind == STG_DEAD ? 2 : 3), 8);
    previous = `CRS_STG_CAP.stage_word_reg[56*macro+:56];
    if (kind != STG_DEAD) begin
      for (int cycles = 0; cycles < 64 && !loaded; cycles++) begin
        @(negedge clk);
        loaded = `CRS_STG_CAP.stage_word_reg[56*macro+:56] !== previous;
      end
      if (!loaded) begin
        stg_failures++;
        check_fail($sformatf("staging: macro %0d staging word not loaded after the close of group %0d", macro,
                             base / 4));
      end
    end
    for (int n = 0; n < (kind == STG_DOUBLE ? 2 : 1); n++) begin
      int position = 56 * macro + 14 * (n == 0 ? 1 : 3) + $urandom_range(13);
      `CRS_STG_CAP.stage_word_reg[position] = ~`CRS_STG_CAP.stage_word_reg[position];
    end
    if (kind != STG_DEAD)
      stg_expect(STG_MEM_CAPTURE, 1024 * (2 * macro) + int'((base / 4) % 1024),
                 1024 * (2 * macro + 1) + int'((base / 4) % 1024), -1, -1, 1, "staging word");
    $display("staging: stage %s macro %0d, group %0d at cycle %0d", stg_kind_name[kind], macro, base / 4, u0.cycle);
  endtask

  // readout buffer: right after a channel's word is reloaded every lane of it is still to leave
  task automatic stg_buf(int kind, int event_index, int channel);
    logic [55:0] previous;
    bit loaded = 0;
    int lane = $urandom_range(3);
    if (kind != STG_DEAD) begin
      stg_wait_readout(event_index, 160);
      previous = `CRS_STG_CAP.buf_data_reg[56*channel+:56];
      for (int cycles = 0; cycles < STG_TIMEOUT && !loaded; cycles++) begin
        @(negedge clk);
        loaded = `CRS_STG_CAP.buf_data_reg[56*channel+:56] !== previous;
      end
      if (!loaded) begin
        stg_failures++;
        check_fail($sformatf("staging: readout buffer of channel %0d never reloaded", channel));
      end
      lane = kind == STG_DOUBLE ? 2 : 3;
    end
    for (int n = 0; n < (kind == STG_DOUBLE ? 2 : 1); n++) begin
      int position = 56 * channel + 14 * (lane + n) + $urandom_range(13);
      `CRS_STG_CAP.buf_data_reg[position] = ~`CRS_STG_CAP.buf_data_reg[position];
      if (kind != STG_DEAD) stg_expect(STG_MEM_READOUT, 4 * channel + lane + n, -1, -1, -1, 1, "readout buffer");
    end
    $display("staging: buf %s channel %0d lane %0d at cycle %0d", stg_kind_name[kind], channel, lane, u0.cycle);
  endtask

  // 5/3 written flags of one array; flag groups of eight, logged as 0 and 1, 2 to 5, 6 to 9
  task automatic stg_written(int kind, int target, int event_index);
    int flags = target == STG_WRITTEN1 ? 16 : 32;
    int first_group = target == STG_WRITTEN1 ? 0 : target == STG_WRITTEN24 ? 2 : 6;
    int group[2];
    group[0] = $urandom_range(flags / 8 - 1);
    group[1] = stg_other(0, flags / 8 - 1, group[0]);
    if (kind != STG_DEAD) stg_wait_readout(event_index, 160);
    for (int n = 0; n < (kind == STG_DOUBLE ? 2 : 1); n++) begin
      int index = 8 * group[n] + $urandom_range(7);
      case (target)
        STG_WRITTEN1: `CRS_STG_DWT.written1_reg[index] = ~`CRS_STG_DWT.written1_reg[index];
        STG_WRITTEN24: `CRS_STG_DWT.written24_reg[index] = ~`CRS_STG_DWT.written24_reg[index];
        default: `CRS_STG_DWT.written35_reg[index] = ~`CRS_STG_DWT.written35_reg[index];
      endcase
    end
    if (kind != STG_DEAD)
      stg_expect(STG_MEM_DWT53, first_group + (kind == STG_DOUBLE && group[1] < group[0] ? group[1] : group[0]), -1,
                 -1, -1, 1, stg_target_name[target]);
    $display("staging: %s %s groups %0d %0d at cycle %0d", stg_target_name[target], stg_kind_name[kind], group[0],
             group[1], u0.cycle);
  endtask

  // coder written flags, flag 16 * band + channel for bands 0 to 5
  task automatic stg_coder(int kind, int event_index);
    int group[2];
    group[0] = $urandom_range(11);
    group[1] = stg_other(0, 11, group[0]);
    if (kind != STG_DEAD) stg_wait_readout(event_index, 160);
    for (int n = 0; n < (kind == STG_DOUBLE ? 2 : 1); n++) begin
      int index = 8 * group[n] + $urandom_range(7);
      `CRS_STG_RICE.written_reg[index] = ~`CRS_STG_RICE.written_reg[index];
    end
    if (kind != STG_DEAD)
      stg_expect(STG_MEM_CODER, kind == STG_DOUBLE && group[1] < group[0] ? group[1] : group[0], -1, -1, -1, 1,
                 "coder written flags");
    $display("staging: coder flags %s groups %0d %0d at cycle %0d", stg_kind_name[kind], group[0], group[1],
             u0.cycle);
  endtask

  // coder packer: one parity bit over buffer and fill, so only single flips; idle, it flags the next event
  task automatic stg_packer(int kind, int event_index);
    int position = $urandom_range(63);
    if (kind != STG_DEAD) stg_wait_readout(event_index, 160);
    `CRS_STG_RICE.u_pack.buffer_reg[position] = ~`CRS_STG_RICE.u_pack.buffer_reg[position];
    stg_expect(STG_MEM_PACKER, 0, -1, -1, -1, 1, "coder packer");
    $display("staging: packer %s bit %0d at cycle %0d", stg_kind_name[kind == STG_DEAD ? 0 : 1], position, u0.cycle);
  endtask

  // skid buffers of the payload FIFO and the descriptor buffer: an entry that has just changed holds a word until it
  // leaves for the AXI writer
  function automatic logic [63:0] stg_skid_word(bit descriptor, int entry);
    return descriptor ? `CRS_STG_REC.u_desc_buf.skid_data[entry] : `CRS_STG_REC.u_pay_fifo.skid_data[entry];
  endfunction

  // descriptor entries are flipped in their parity bit, because a flipped data bit would reach a descriptor field
  // that the scoreboard compares
  task automatic stg_skid_flip(bit descriptor, int entry);
    int position = $urandom_range(63);
    if (descriptor)
      `CRS_STG_REC.u_desc_buf.skid_parity[entry] = ~`CRS_STG_REC.u_desc_buf.skid_parity[entry];
    else `CRS_STG_REC.u_pay_fifo.skid_data[entry][position] = ~`CRS_STG_REC.u_pay_fifo.skid_data[entry][position];
  endtask

  task automatic stg_skid_loaded(bit descriptor, int not_this, int limit, output int entry);
    logic [63:0] previous[4];
    entry = -1;
    for (int e = 0; e < 4; e++) previous[e] = stg_skid_word(descriptor, e);
    for (int cycles = 0; cycles < limit && entry < 0; cycles++) begin
      @(negedge clk);
      for (int e = 0; e < 4; e++)
        if (entry < 0 && e != not_this && stg_skid_word(descriptor, e) !== previous[e]) entry = e;
    end
  endtask

  task automatic stg_skid(int kind, int event_index, bit descriptor);
    string name = descriptor ? "descriptor skid" : "payload skid";
    int entry = $urandom_range(3);
    int second = -1;
    if (kind != STG_DEAD) begin
      if (descriptor) stg_wait_readout_done(event_index);
      else stg_wait_readout(event_index, 160);
      stg_skid_loaded(descriptor, -1, 10 * STG_TIMEOUT, entry);
      if (entry < 0) begin
        stg_failures++;
        check_fail($sformatf("staging: no %s entry was loaded", name));
        return;
      end
    end
    stg_skid_flip(descriptor, entry);
    // the second bit goes to the next entry that takes a word, since one entry is one parity group
    if (kind == STG_DOUBLE) begin
      stg_skid_loaded(descriptor, entry, STG_TIMEOUT, second);
      if (second < 0) begin
        stg_failures++;
        check_fail($sformatf("staging: no second %s entry was loaded", name));
      end else begin
        stg_skid_flip(descriptor, second);
      end
    end
    for (int n = 0; n < (kind == STG_DOUBLE && second >= 0 ? 2 : kind == STG_DEAD ? 0 : 1); n++)
      if (descriptor) stg_expect(STG_MEM_RECORD, -1, -1, 32, 63, 1, name);
      else stg_expect(STG_MEM_RECORD, 0, -1, -1, -1, 1, name);
    $display("staging: %s %s entries %0d %0d at cycle %0d", name, stg_kind_name[kind], entry, second, u0.cycle);
  endtask

  // feature word assembly: the first slot holds feature 4i from its arrival until feature 4i + 3 writes word
  // 10 + i; a double flip takes the first two slots
  task automatic stg_feature(int kind, int event_index);
    logic [47:0] previous;
    bit loaded = 0;
    if (kind != STG_DEAD) begin
      stg_wait_readout_done(event_index);
      previous = `CRS_STG_REC.u_desc_buf.fv_word_reg;
      for (int cycles = 0; cycles < STG_TIMEOUT && !loaded; cycles++) begin
        @(negedge clk);
        loaded = `CRS_STG_REC.u_desc_buf.fv_word_reg[15:0] !== previous[15:0];
      end
      if (!loaded) begin
        stg_failures++;
        check_fail("staging: the feature word assembly never took a feature");
        return;
      end
    end
    // for two bits the second slot takes feature 4i + 1 first
    if (kind == STG_DOUBLE) @(negedge clk);
    for (int n = 0; n < (kind == STG_DOUBLE ? 2 : 1); n++) begin
      int position = 16 * n + $urandom_range(15);
      `CRS_STG_REC.u_desc_buf.fv_word_reg[position] = ~`CRS_STG_REC.u_desc_buf.fv_word_reg[position];
    end
    if (kind != STG_DEAD) stg_expect(STG_MEM_RECORD, -1, -1, 64 + 10, 64 + 25, 1, "feature word");
    $display("staging: feature word %s at cycle %0d", stg_kind_name[kind], u0.cycle);
  endtask

  // held tree result: class and flags until the second buffer write, score 7 until the sixth
  task automatic stg_result(int kind, int event_index);
    logic [227:0] previous;
    bit loaded = 0;
    if (kind != STG_DEAD) begin
      stg_wait_readout_done(event_index);
      previous = {`CRS_STG_REC.u_desc_buf.res_hold_class_reg, `CRS_STG_REC.u_desc_buf.res_hold_flags_reg,
                `CRS_STG_REC.u_desc_buf.res_hold_margin_reg, `CRS_STG_REC.u_desc_buf.res_hold_scores_reg};
      for (int cycles = 0; cycles < STG_TIMEOUT && !loaded; cycles++) begin
        @(negedge clk);
        loaded = {`CRS_STG_REC.u_desc_buf.res_hold_class_reg, `CRS_STG_REC.u_desc_buf.res_hold_flags_reg,
                  `CRS_STG_REC.u_desc_buf.res_hold_margin_reg, `CRS_STG_REC.u_desc_buf.res_hold_scores_reg} !== previous;
      end
      if (!loaded) begin
        stg_failures++;
        check_fail("staging: no tree result was taken");
        return;
      end
    end
    begin
      int position = $urandom_range(3);
      `CRS_STG_REC.u_desc_buf.res_hold_class_reg[position] = ~`CRS_STG_REC.u_desc_buf.res_hold_class_reg[position];
    end
    if (kind == STG_DOUBLE) begin
      int position = 24 * 7 + $urandom_range(23);
      `CRS_STG_REC.u_desc_buf.res_hold_scores_reg[position] = ~`CRS_STG_REC.u_desc_buf.res_hold_scores_reg[position];
    end
    if (kind != STG_DEAD) stg_expect(STG_MEM_RECORD, -1, -1, 96, 127, 1, "tree result");
    $display("staging: tree result %s at cycle %0d", stg_kind_name[kind], u0.cycle);
  endtask

  // payload start, end and length, from the end of the event's burst plan until the descriptor buffer takes them
  task automatic stg_info(int kind, int event_index);
    logic [63:0] previous;
    bit loaded = 0;
    if (kind != STG_DEAD) begin
      stg_wait_readout_done(event_index);
      previous = {`CRS_STG_REC.u_plan.info_start_reg, `CRS_STG_REC.u_plan.info_end_reg};
      for (int cycles = 0; cycles < 10 * STG_TIMEOUT && !loaded; cycles++) begin
        @(negedge clk);
        loaded = {`CRS_STG_REC.u_plan.info_start_reg, `CRS_STG_REC.u_plan.info_end_reg} !== previous;
      end
      if (!loaded) begin
        stg_failures++;
        check_fail("staging: the payload start and end were never registered");
        return;
      end
    end
    begin
      int position = $urandom_range(31);
      `CRS_STG_REC.u_plan.info_start_reg[position] = ~`CRS_STG_REC.u_plan.info_start_reg[position];
    end
    if (kind == STG_DOUBLE) begin
      int position = $urandom_range(31);
      `CRS_STG_REC.u_plan.info_end_reg[position] = ~`CRS_STG_REC.u_plan.info_end_reg[position];
    end
    if (kind != STG_DEAD) stg_expect(STG_MEM_RECORD, 32 * 4 + 4, -1, -1, -1, 1, "payload start and length");
    $display("staging: payload info %s at cycle %0d", stg_kind_name[kind], u0.cycle);
  endtask

  // one event and one flip; the event's record must carry WINDOW_UE exactly when the flip reached its data
  task automatic stg_phase(int target, int kind, int event_index, ref int macros[$]);
    longint unsigned onset;
    bit flagged = target != STG_NONE && (kind != STG_DEAD || target == STG_PACKER);
    bit before_event = kind == STG_DEAD && target >= STG_BUF && target != STG_NONE;
    int samples = -1;
    int channels[2];

    $display("staging: event %0d, %s %s", event_index, stg_target_name[target], stg_kind_name[kind]);
    if (before_event) begin
      stg_wait_idle(event_index);
      case (target)
        STG_BUF: stg_buf(kind, event_index, $urandom_range(15));
        STG_WRITTEN1, STG_WRITTEN24, STG_WRITTEN35: stg_written(kind, target, event_index);
        STG_CODER: stg_coder(kind, event_index);
        STG_PACKER: stg_packer(kind, event_index);
        STG_PAY_SKID: stg_skid(kind, event_index, 0);
        STG_DESC_SKID: stg_skid(kind, event_index, 1);
        STG_FEATURE: stg_feature(kind, event_index);
        STG_RESULT: stg_result(kind, event_index);
        default: stg_info(kind, event_index);
      endcase
    end

    onset = u0.u_adc.frame + 200;
    u0.u_adc.add_impact(onset, 2000.0 + 250.0 * (event_index % 8), 1 + (5 * event_index) % 14, 1 + event_index % 3,
                        40.0, 12.0);

    // the capture's registers are flipped 100 frames after onset, well inside the window
    if (target <= STG_STAGE) begin
      while (u0.u_adc.frame < onset + 100) @(posedge clk);
      case (target)
        STG_PACK: stg_pack(kind, macros[0] == 0 ? 1 : macros[0] == 7 ? 14 : 2 * macros[0] + $urandom_range(1));
        STG_LAST: begin
          channels[0] = macros[0] == 0 ? 1 : macros[0] == 7 ? 14 : 2 * macros[0] + $urandom_range(1);
          channels[1] = macros[1] == 0 ? 1 : macros[1] == 7 ? 14 : 2 * macros[1] + $urandom_range(1);
          stg_last(kind, channels);
        end
        default: stg_stage(kind, macros[0]);
      endcase
      // each poisoned ring word takes a macro of its own
      if (kind != STG_DEAD) void'(macros.pop_front());
      if (kind == STG_DOUBLE && target == STG_LAST) void'(macros.pop_front());
      samples = kind == STG_DEAD ? 0 : 8;
    end else if (!before_event) begin
      case (target)
        STG_BUF: begin
          stg_buf(kind, event_index, $urandom_range(15));
          samples = 8;
        end
        STG_WRITTEN1, STG_WRITTEN24, STG_WRITTEN35: stg_written(kind, target, event_index);
        STG_CODER: stg_coder(kind, event_index);
        STG_PACKER: stg_packer(kind, event_index);
        STG_PAY_SKID: stg_skid(kind, event_index, 0);
        STG_DESC_SKID: stg_skid(kind, event_index, 1);
        STG_FEATURE: stg_feature(kind, event_index);
        STG_RESULT: stg_result(kind, event_index);
        STG_INFO: stg_info(kind, event_index);
        default: ;
      endcase
    end

    // onsets are at least 840 frames apart with W 512, so only this event's window holds the flipped data
    u0.window_ue_expected[event_index] = flagged;
    u0.ue_samples_by_event[event_index] = samples;
    if (target == STG_INFO && kind != STG_DEAD) u0.pay_info_upset[event_index] = 1;
    if (flagged) stg_flagged_expected++;
    while (u0.u_adc.frame < onset + STG_SPACING) @(posedge clk);
  endtask

  task automatic stg_plan(string group, output int targets[$], output int kinds[$]);
    case (group)
      "capture": begin
        targets = '{STG_STAGE, STG_STAGE, STG_STAGE, STG_PACK, STG_PACK, STG_PACK, STG_LAST, STG_LAST, STG_LAST, STG_NONE};
        kinds = '{STG_SINGLE, STG_DEAD, STG_DOUBLE, STG_SINGLE, STG_DEAD, STG_DOUBLE, STG_SINGLE, STG_DEAD, STG_DOUBLE,
                  STG_DEAD};
      end
      "readout": begin
        targets = '{STG_BUF, STG_BUF, STG_BUF, STG_WRITTEN1, STG_WRITTEN1, STG_WRITTEN1, STG_WRITTEN24, STG_WRITTEN24,
                    STG_WRITTEN35, STG_WRITTEN35, STG_WRITTEN35, STG_NONE};
        kinds = '{STG_SINGLE, STG_DEAD, STG_DOUBLE, STG_SINGLE, STG_DEAD, STG_DOUBLE, STG_SINGLE, STG_DOUBLE,
                  STG_SINGLE, STG_DEAD, STG_DOUBLE, STG_DEAD};
      end
      "coder": begin
        targets = '{STG_CODER, STG_CODER, STG_CODER, STG_PACKER, STG_NONE, STG_PACKER, STG_NONE};
        kinds = '{STG_SINGLE, STG_DEAD, STG_DOUBLE, STG_SINGLE, STG_DEAD, STG_DEAD, STG_DEAD};
      end
      "skid": begin
        targets = '{STG_PAY_SKID, STG_PAY_SKID, STG_PAY_SKID, STG_DESC_SKID, STG_DESC_SKID, STG_DESC_SKID, STG_INFO,
                    STG_INFO, STG_INFO, STG_NONE};
        kinds = '{STG_SINGLE, STG_DEAD, STG_DOUBLE, STG_SINGLE, STG_DEAD, STG_DOUBLE, STG_SINGLE, STG_DEAD, STG_DOUBLE,
                  STG_DEAD};
      end
      default: begin
        targets = '{STG_FEATURE, STG_FEATURE, STG_FEATURE, STG_RESULT, STG_RESULT, STG_RESULT, STG_NONE};
        kinds = '{STG_SINGLE, STG_DEAD, STG_DOUBLE, STG_SINGLE, STG_DEAD, STG_DOUBLE, STG_DEAD};
      end
    endcase
  endtask

  // UE and the error log against the reports the flips must give
  task automatic stg_check_counts(logic [31:0] uncorrectable_before);
    logic [31:0] uncorrectable;
    logic [31:0] status;
    int counted = 0;
    pop_errlog();
    foreach (stg_reports[r]) counted++;
    u0.read_ok(CNT_UE, uncorrectable);
    $display("staging: UE grew by %0d, %0d failing checks expected, %0d log entries", uncorrectable -
             uncorrectable_before, counted, errlog_entries.size());
    check(uncorrectable - uncorrectable_before == counted,
          $sformatf("staging: UE grew by %0d over the flips, expected %0d", uncorrectable - uncorrectable_before,
                    counted));
    foreach (errlog_entries[i]) begin
      bit matched = 0;
      foreach (stg_reports[r]) if (stg_matches(stg_reports[r], errlog_entries[i])) matched = 1;
      check(matched, $sformatf("staging: log entry memory %0d word %0d UE %0b matches no flip",
                               errlog_entries[i].memory, errlog_entries[i].address, errlog_entries[i].uncorrectable));
    end
    foreach (stg_reports[r]) begin
      bit found = 0;
      foreach (errlog_entries[i]) if (stg_matches(stg_reports[r], errlog_entries[i])) found = 1;
      check(found || (!stg_reports[r].required && errlog_overflow_seen),
            $sformatf("staging: %s flip never logged with memory %0d word %0d", stg_reports[r].what,
                      stg_reports[r].memory, stg_reports[r].low >= 0 ? stg_reports[r].low : stg_reports[r].address[0]));
    end
    if (counted > 0) begin
      u0.read_ok(REG_IRQ_STATUS, status);
      check(status[IRQ_UE], $sformatf("staging: IRQ_STATUS %08h after parity failures, expected UE", status));
    end
  endtask

  // the layouts the flips assume: packed vectors with channel, macro or entry 0 in the lowest bits
  `define CRS_STG_LAYOUT(path, width) \
    check($unpacked_dimensions(path) == 0 && $bits(path) == (width), \
          $sformatf("staging: %s holds %0d bits in %0d unpacked dimensions, expected one packed vector of %0d", \
                    `"path`", $bits(path), $unpacked_dimensions(path), width));

  task automatic stg_check_layout(string group);
    case (group)
      "capture": begin
        `CRS_STG_LAYOUT(`CRS_STG_CAP.pack_reg, 16 * 4 * 14)
        `CRS_STG_LAYOUT(`CRS_STG_CAP.last_reg, 16 * 14)
        `CRS_STG_LAYOUT(`CRS_STG_CAP.stage_word_reg, 8 * 56)
      end
      "readout": begin
        `CRS_STG_LAYOUT(`CRS_STG_CAP.buf_data_reg, 16 * 56)
        `CRS_STG_LAYOUT(`CRS_STG_DWT.written1_reg, 16)
        `CRS_STG_LAYOUT(`CRS_STG_DWT.written24_reg, 32)
        `CRS_STG_LAYOUT(`CRS_STG_DWT.written35_reg, 32)
      end
      "coder": begin
        check($unpacked_dimensions(`CRS_STG_RICE.written_reg) == 0 && $bits(`CRS_STG_RICE.written_reg) >= 96,
              $sformatf("staging: coder written flags hold %0d bits, expected a packed vector of 96 or more",
                        $bits(`CRS_STG_RICE.written_reg)));
        `CRS_STG_LAYOUT(`CRS_STG_RICE.u_pack.buffer_reg, 64)
      end
      "skid": begin
        check($unpacked_dimensions(`CRS_STG_REC.u_pay_fifo.skid_data) == 1 &&
              $bits(`CRS_STG_REC.u_pay_fifo.skid_data) == 4 * 64,
              "staging: the payload skid buffer is not four entries of 64 bits");
        check($unpacked_dimensions(`CRS_STG_REC.u_desc_buf.skid_data) == 1 &&
              $bits(`CRS_STG_REC.u_desc_buf.skid_data) == 4 * 64 && $bits(`CRS_STG_REC.u_desc_buf.skid_parity) == 4,
              "staging: the descriptor skid buffer is not four entries of 64 bits with a parity bit each");
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_plan.info_start_reg, 32)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_plan.info_end_reg, 32)
      end
      default: begin
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_desc_buf.fv_word_reg, 3 * 16)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_desc_buf.res_hold_class_reg, 4)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_desc_buf.res_hold_scores_reg, 8 * 24)
      end
    endcase
  endtask

  // +group names the registers: capture, readout, coder, skid or result; +counts adds UE and the error log
  task automatic test_staging();
    string group = "capture";
    int targets[$];
    int kinds[$];
    int macros[$] = '{1, 2, 3, 4, 5, 6};
    bit counts = $test$plusargs("counts");
    logic [31:0] corrected;
    logic [31:0] uncorrectable_before;
    logic [31:0] value;
    int flagged = 0;

    void'($value$plusargs("group=%s", group));
    stg_plan(group, targets, kinds);
    // the staging word needs both channels of its macro away from the frame-boundary tags 0 and 15
    macros.shuffle();
    macros.push_back(0);
    macros.push_back(7);
    $display("staging: group %s, %0d events, counts %0b", group, targets.size(), counts);
    stg_check_layout(group);

    bring_up(512, 128, 64);
    u0.set_holdoff(520);
    u0.commit_ok();
    u0.observed_flags = 1 << FLAG_WINDOW_UE;
    u_mem.aw_stall_percent = 55;
    u_mem.w_stall_percent = 80;
    u_mem.b_latency_max = 50;
    pop_errlog();
    errlog_entries.delete();
    errlog_overflow_seen = 0;
    u0.read_ok(CNT_UE, uncorrectable_before);
    stg_readouts = 0;
    stg_hwm_cycles = 0;

    foreach (targets[p]) stg_phase(targets[p], kinds[p], p + 1, macros);

    wait_records(targets.size(), 40 * STG_TIMEOUT);
    u_mem.aw_stall_percent = 20;
    u_mem.w_stall_percent = 20;
    u_mem.b_latency_max = 12;
    finish();

    for (int position = 0; position < int'(u0.desc_prod_seen); position++) begin
      logic [63:0] word0 = memory_read(longint'(DESC_RING) + 256 * (position % 16));
      if (word0[16 + FLAG_WINDOW_UE]) flagged++;
    end
    $display("staging: %0d of %0d records flagged WINDOW_UE, %0d expected; %0d cycles above the high-water mark, %0d descriptor rewrites",
             flagged, u0.desc_prod_seen, stg_flagged_expected, stg_hwm_cycles, u0.desc_rewrites);
    check(flagged == stg_flagged_expected, $sformatf("staging: %0d records flagged WINDOW_UE, expected %0d", flagged,
                                                     stg_flagged_expected));
    check(stg_hwm_cycles > 0, "staging: the payload FIFO never passed its high-water mark, so no backpressure");
    expect_counter(CNT_TRIGGERS, "TRIGGERS, one per event", targets.size());
    expect_counter(CNT_RECORDS, "RECORDS, one per event", targets.size());
    expect_counter(CNT_DROPS, "DROPS", 0);
    u0.read_ok(CNT_CE, corrected);
    check(corrected == 0, $sformatf("staging: CE %0d with no memory word flipped", corrected));
    if (counts) stg_check_counts(uncorrectable_before);
  endtask

  `define CRS_STAGING_TESTS `CRS_TEST(staging)

  `define CRS_STAGING_NAMES "staging"
