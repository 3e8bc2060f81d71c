  // upsets in the staging registers with check bits, flipped while they hold an event's data and while they hold
  // none, under back-to-back events and payload backpressure; paths and layouts are the design description's

  `define CRS_STG_CAP u0.u_dut.u_capture
  `define CRS_STG_READOUT u0.u_dut.u_capture.u_readout
  `define CRS_STG_DWT u0.u_dut.u_dwt53
  `define CRS_STG_DWT97 u0.u_dut.u_dwt97.u_flags
  `define CRS_STG_ENERGY u0.u_dut.u_feature.u_energy
  `define CRS_STG_FEATURE u0.u_dut.u_feature
  `define CRS_STG_RICE u0.u_dut.u_rice
  `define CRS_STG_REC u0.u_dut.u_record

  `define CRS_STG_TOGGLE(path) path = ~path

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
  localparam int STG_WRITTEN97 = 15;
  localparam int STG_ENERGY = 16;
  localparam int STG_PACKER_IDLE = 17;
  localparam int STG_LENGTH_COPY = 18;
  localparam int STG_ROOM = 19;

  // flip kinds: one data bit, one check bit or two bits of one live entry, or one bit where no data is live
  localparam int STG_DEAD = 0;
  localparam int STG_SINGLE = 1;
  localparam int STG_DOUBLE = 2;
  localparam int STG_CHECK = 3;

  localparam int STG_MEM_CAPTURE = 48;
  localparam int STG_MEM_READOUT = 49;
  localparam int STG_MEM_DWT53 = 50;
  localparam int STG_MEM_CODER = 51;
  localparam int STG_MEM_PACKER = 52;
  localparam int STG_MEM_RECORD = 53;
  localparam int STG_MEM_DWT97 = 54;
  localparam int STG_MEM_ENERGY = 55;

  localparam int STG_SPACING = 640;
  localparam int STG_TIMEOUT = 60000;

  string stg_target_name[20] = '{"pack", "last", "stage", "buf", "written1", "written24", "written35",
                                 "coder_written", "packer", "pay_skid", "feature_word", "tree_result", "pay_info",
                                 "none", "desc_skid", "written97", "energy_written", "packer_idle", "length_copy",
                                 "desc_room"};
  string stg_kind_name[4] = '{"dead", "single", "double", "single_check"};

  // readouts started since the test's reset
  int stg_readouts = 0;
  always @(posedge clk) if (rst_n && `CRS_STG_CAP.rd_valid && `CRS_STG_CAP.rd_first) stg_readouts++;

  // reports the flips must give: memory, address (or either of two), UE bit
  typedef struct {
    int memory;
    int address[2];
    bit uncorrectable;
    string what;
  } stg_report_t;
  stg_report_t stg_reports[$];
  int stg_ce_expected = 0;
  int stg_ue_expected = 0;
  int stg_flagged_expected = 0;
  int stg_failures = 0;

  function automatic void stg_expect(int memory, int address, int alternative, bit uncorrectable, string what);
    stg_report_t report;
    report.memory = memory;
    report.address = '{address, alternative};
    report.uncorrectable = uncorrectable;
    report.what = what;
    stg_reports.push_back(report);
    if (uncorrectable) stg_ue_expected++;
    else stg_ce_expected++;
  endfunction

  function automatic bit stg_matches(stg_report_t report, errlog_entry_t entry);
    return report.memory == entry.memory && report.uncorrectable == entry.uncorrectable &&
           (entry.address == report.address[0] || entry.address == report.address[1]);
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

  // entry widths: data bits, then check bits
  function automatic int stg_data_bits(int target, int entry);
    case (target)
      STG_PACK, STG_LAST, STG_STAGE, STG_BUF: return 14;
      STG_WRITTEN1, STG_WRITTEN24, STG_WRITTEN35, STG_WRITTEN97, STG_ENERGY, STG_CODER: return 8;
      STG_PACKER, STG_PACKER_IDLE: return 70;
      STG_PAY_SKID: return 64;
      STG_DESC_SKID: return 69;
      STG_FEATURE: return 16;
      STG_RESULT: return entry == 0 ? 12 : 24;
      default: return 32;
    endcase
  endfunction

  function automatic int stg_check_bits(int target);
    case (target)
      STG_PACK, STG_LAST, STG_STAGE, STG_BUF, STG_FEATURE, STG_RESULT: return 6;
      STG_WRITTEN1, STG_WRITTEN24, STG_WRITTEN35, STG_WRITTEN97, STG_ENERGY, STG_CODER: return 5;
      STG_INFO: return 7;
      default: return 8;
    endcase
  endfunction

  // one bit of an entry's codeword: data bits from 0, check bits after them
  function automatic void stg_flip(int target, int entry, int position);
    int data = stg_data_bits(target, entry);
    int check_bit = position - data;
    case (target)
      STG_PACK:
        if (position < data) `CRS_STG_TOGGLE(`CRS_STG_CAP.pack_reg[14 * entry + position]);
        else `CRS_STG_TOGGLE(`CRS_STG_CAP.pack_check_reg[6 * entry + check_bit]);
      STG_LAST:
        if (position < data) `CRS_STG_TOGGLE(`CRS_STG_CAP.last_reg[14 * entry + position]);
        else `CRS_STG_TOGGLE(`CRS_STG_CAP.last_check_reg[6 * entry + check_bit]);
      STG_STAGE:
        if (position < data) `CRS_STG_TOGGLE(`CRS_STG_CAP.stage_word_reg[14 * entry + position]);
        else `CRS_STG_TOGGLE(`CRS_STG_CAP.stage_check_reg[6 * entry + check_bit]);
      STG_BUF:
        if (position < data) `CRS_STG_TOGGLE(`CRS_STG_READOUT.buf_data_reg[14 * entry + position]);
        else `CRS_STG_TOGGLE(`CRS_STG_READOUT.buf_check_reg[6 * entry + check_bit]);
      STG_WRITTEN1:
        if (position < data) `CRS_STG_TOGGLE(`CRS_STG_DWT.written1_reg[8 * entry + position]);
        else `CRS_STG_TOGGLE(`CRS_STG_DWT.written1_check_reg[5 * entry + check_bit]);
      STG_WRITTEN24:
        if (position < data) `CRS_STG_TOGGLE(`CRS_STG_DWT.written24_reg[8 * entry + position]);
        else `CRS_STG_TOGGLE(`CRS_STG_DWT.written24_check_reg[5 * entry + check_bit]);
      STG_WRITTEN35:
        if (position < data) `CRS_STG_TOGGLE(`CRS_STG_DWT.written35_reg[8 * entry + position]);
        else `CRS_STG_TOGGLE(`CRS_STG_DWT.written35_check_reg[5 * entry + check_bit]);
      STG_WRITTEN97:
        if (position < data) `CRS_STG_TOGGLE(`CRS_STG_DWT97.written_reg[8 * entry + position]);
        else `CRS_STG_TOGGLE(`CRS_STG_DWT97.written_check_reg[5 * entry + check_bit]);
      STG_ENERGY:
        if (position < data) `CRS_STG_TOGGLE(`CRS_STG_ENERGY.written_reg[8 * entry + position]);
        else `CRS_STG_TOGGLE(`CRS_STG_ENERGY.written_check_reg[5 * entry + check_bit]);
      STG_CODER:
        if (position < data) `CRS_STG_TOGGLE(`CRS_STG_RICE.written_reg[8 * entry + position]);
        else `CRS_STG_TOGGLE(`CRS_STG_RICE.written_check_reg[5 * entry + check_bit]);
      STG_PACKER, STG_PACKER_IDLE:
        if (position < 64) `CRS_STG_TOGGLE(`CRS_STG_RICE.u_pack.buffer_reg[position]);
        else if (position < data) `CRS_STG_TOGGLE(`CRS_STG_RICE.u_pack.fill_reg[position - 64]);
        else `CRS_STG_TOGGLE(`CRS_STG_RICE.u_pack.held_check_reg[check_bit]);
      STG_PAY_SKID:
        if (position < data) `CRS_STG_TOGGLE(`CRS_STG_REC.u_pay_fifo.skid_data[entry][position]);
        else `CRS_STG_TOGGLE(`CRS_STG_REC.u_pay_fifo.skid_check[8 * entry + check_bit]);
      STG_DESC_SKID:
        if (position < 64) `CRS_STG_TOGGLE(`CRS_STG_REC.u_desc_buf.skid_data[entry][position]);
        else if (position < data) `CRS_STG_TOGGLE(`CRS_STG_REC.u_desc_buf.skid_index[entry][position - 64]);
        else `CRS_STG_TOGGLE(`CRS_STG_REC.u_desc_buf.skid_check[8 * entry + check_bit]);
      STG_FEATURE:
        if (position < data) `CRS_STG_TOGGLE(`CRS_STG_REC.u_desc_buf.fv_word_reg[16 * entry + position]);
        else `CRS_STG_TOGGLE(`CRS_STG_REC.u_desc_buf.fv_check_reg[6 * entry + check_bit]);
      STG_RESULT:
        // entry 0 class and flags, 1 margin, 2 to 9 the scores
        if (entry == 0 && position < 4) `CRS_STG_TOGGLE(`CRS_STG_REC.u_desc_buf.res_hold_class_reg[position]);
        else if (entry == 0 && position < data)
          `CRS_STG_TOGGLE(`CRS_STG_REC.u_desc_buf.res_hold_flags_reg[position - 4]);
        else if (entry == 1 && position < data)
          `CRS_STG_TOGGLE(`CRS_STG_REC.u_desc_buf.res_hold_margin_reg[position]);
        else if (position < data)
          `CRS_STG_TOGGLE(`CRS_STG_REC.u_desc_buf.res_hold_scores_reg[24 * (entry - 2) + position]);
        else if (entry < 2) `CRS_STG_TOGGLE(`CRS_STG_REC.u_desc_buf.res_hold_check_reg[6 * entry + check_bit]);
        else `CRS_STG_TOGGLE(`CRS_STG_REC.u_desc_buf.res_hold_score_check_reg[6 * (entry - 2) + check_bit]);
      STG_INFO:
        // entry 0 start, 1 end, 2 length
        if (entry == 0 && position < data) `CRS_STG_TOGGLE(`CRS_STG_REC.u_plan.info_start_reg[position]);
        else if (entry == 1 && position < data) `CRS_STG_TOGGLE(`CRS_STG_REC.u_plan.info_end_reg[position]);
        else if (position < data) `CRS_STG_TOGGLE(`CRS_STG_REC.u_plan.info_length_reg[position]);
        else `CRS_STG_TOGGLE(`CRS_STG_REC.u_plan.info_check_reg[7 * entry + check_bit]);
      default: ;
    endcase
  endfunction

  // one bit of an entry (a data bit, or a check bit for STG_CHECK), or two; a dead flip takes either
  function automatic void stg_upset(int target, int entry, int kind, bit check_only = 0);
    int data = stg_data_bits(target, entry);
    int width = data + stg_check_bits(target);
    int positions[2];
    bit in_check = check_only || kind == STG_CHECK || (kind != STG_SINGLE && $urandom_range(1));
    positions[0] = in_check ? data + $urandom_range(width - data - 1) : $urandom_range(data - 1);
    positions[1] = check_only ? stg_other(data, width - 1, positions[0]) : stg_other(0, width - 1, positions[0]);
    for (int n = 0; n < (kind == STG_DOUBLE ? 2 : 1); n++) stg_flip(target, entry, positions[n]);
    $display("staging: %s %s entry %0d bit %0d%s at cycle %0d", stg_target_name[target], stg_kind_name[kind], entry,
             positions[0], kind == STG_DOUBLE ? $sformatf(" and bit %0d", positions[1]) : "", u0.cycle);
  endfunction

  function automatic void stg_expect_kind(int kind, int memory, int address, int alternative, string what);
    if (kind != STG_DEAD) stg_expect(memory, address, alternative, kind == STG_DOUBLE, what);
  endfunction

  // capture packer: at the start of frame 4a + 2 lanes 0 and 1 hold frames 4a and 4a + 1, and lane 3 holds frame
  // 4a - 1, whose word went to the ring two frames earlier
  task automatic stg_pack(int kind, int channel);
    longint base = (stg_capture_seq() / 4 + 2) * 4;
    int lane = kind == STG_DEAD ? 3 : $urandom_range(1);
    stg_wait_capture(base + 2, 0);
    repeat (6) @(negedge clk);
    stg_upset(STG_PACK, 4 * channel + lane, kind);
    stg_expect_kind(kind, STG_MEM_CAPTURE, 1024 * channel + int'((base / 4) % 1024), -1, "packer");
    $display("staging: pack channel %0d lane %0d of group %0d", channel, lane, base / 4);
  endtask

  // last samples: the channel loses its words of frames 4a + 1 and 4a + 2, so both lanes are filled from the last
  // sample; flipped in frame 4a + 2, it reaches lane 2 alone, at that frame's close
  task automatic stg_last(int kind, int channel);
    longint base;
    stg_align();
    base = (stg_capture_seq() / 4 + 3) * 4;
    if (kind != STG_DEAD) begin
      u0.u_adc.inject(longint'(base + 1 + stg_offset), channel, u0.u_adc.LOSE, 0);
      u0.u_adc.inject(longint'(base + 2 + stg_offset), channel, u0.u_adc.LOSE, 0);
    end
    stg_wait_capture(base + 2, 8);
    stg_upset(STG_LAST, channel, kind);
    stg_expect_kind(kind, STG_MEM_CAPTURE, 1024 * channel + int'((base / 4) % 1024), -1, "last sample");
    $display("staging: last channel %0d, group %0d", channel, base / 4);
  endtask

  // staging word: both channels of one macro lose their word of frame 4a + 3, so the close writes two words to
  // the macro and the second waits a cycle in the staging word
  task automatic stg_stage(int kind, int macro);
    longint base;
    logic [55:0] previous;
    bit loaded = 0;
    int group;
    int address[2];
    int lane = $urandom_range(3);
    stg_align();
    base = (stg_capture_seq() / 4 + 3) * 4;
    group = int'((base / 4) % 1024);
    address = '{1024 * (2 * macro) + group, 1024 * (2 * macro + 1) + group};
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
      // the packer still holds both words, so the staged one names its channel
      for (int side = 0; side < 2; side++)
        if (`CRS_STG_CAP.stage_word_reg[56*macro+:56] === `CRS_STG_CAP.pack_reg[56*(2*macro+side)+:56] &&
            `CRS_STG_CAP.stage_word_reg[56*macro+:56] !== `CRS_STG_CAP.pack_reg[56*(2*macro+1-side)+:56])
          address = '{address[side], address[side]};
    end
    stg_upset(STG_STAGE, 4 * macro + lane, kind);
    stg_expect_kind(kind, STG_MEM_CAPTURE, address[0], address[1], "staging word");
    $display("staging: stage macro %0d lane %0d, group %0d, address %0d or %0d", macro, lane, base / 4, address[0],
             address[1]);
  endtask

  // readout buffer: right after a channel's word is reloaded lanes 1 to 3 are still to leave
  task automatic stg_buf(int kind, int event_index, int channel);
    logic [55:0] previous;
    bit loaded = 0;
    int lane = 1 + $urandom_range(2);
    if (kind != STG_DEAD) begin
      stg_wait_readout(event_index, 160);
      previous = `CRS_STG_READOUT.buf_data_reg[56*channel+:56];
      for (int cycles = 0; cycles < STG_TIMEOUT && !loaded; cycles++) begin
        @(negedge clk);
        loaded = `CRS_STG_READOUT.buf_data_reg[56*channel+:56] !== previous;
      end
      if (!loaded) begin
        stg_failures++;
        check_fail($sformatf("staging: readout buffer of channel %0d never reloaded", channel));
      end
    end
    stg_upset(STG_BUF, 4 * channel + lane, kind);
    stg_expect_kind(kind, STG_MEM_READOUT, 4 * channel + lane, -1, "readout buffer");
    $display("staging: buf channel %0d lane %0d", channel, lane);
  endtask

  // written flags in groups of eight: 5/3 arrays logged from groups 0, 2 and 6, the 9/7, energy and coder flags
  // from group 0
  task automatic stg_written(int kind, int target, int event_index);
    int groups;
    int first_group = 0;
    int memory;
    int group;
    case (target)
      STG_WRITTEN1: {groups, first_group, memory} = {32'd2, 32'd0, 32'(STG_MEM_DWT53)};
      STG_WRITTEN24: {groups, first_group, memory} = {32'd4, 32'd2, 32'(STG_MEM_DWT53)};
      STG_WRITTEN35: {groups, first_group, memory} = {32'd4, 32'd6, 32'(STG_MEM_DWT53)};
      STG_WRITTEN97: {groups, memory} = {32'd10, 32'(STG_MEM_DWT97)};
      STG_ENERGY: {groups, memory} = {32'd12, 32'(STG_MEM_ENERGY)};
      default: {groups, memory} = {32'd12, 32'(STG_MEM_CODER)};
    endcase
    group = $urandom_range(groups - 1);
    if (kind != STG_DEAD) stg_wait_readout(event_index, 160);
    stg_upset(target, group, kind);
    stg_expect_kind(kind, memory, first_group + group, -1, stg_target_name[target]);
  endtask

  // coder packer: buffer and fill are one entry, checked every cycle
  task automatic stg_packer(int kind, int target, int event_index);
    if (target == STG_PACKER) stg_wait_readout(event_index, 160);
    stg_upset(target, 0, kind);
    stg_expect_kind(kind, STG_MEM_PACKER, 0, -1, stg_target_name[target]);
  endtask

  // skid buffers of the payload FIFO and the descriptor buffer: an entry that has just changed holds a word until it
  // leaves for the AXI writer
  function automatic logic [68:0] stg_skid_entry(bit descriptor, int entry);
    if (descriptor) return {`CRS_STG_REC.u_desc_buf.skid_index[entry], `CRS_STG_REC.u_desc_buf.skid_data[entry]};
    return {5'h0, `CRS_STG_REC.u_pay_fifo.skid_data[entry]};
  endfunction

  task automatic stg_skid_loaded(bit descriptor, int limit, output int entry);
    logic [68:0] previous[4];
    entry = -1;
    for (int e = 0; e < 4; e++) previous[e] = stg_skid_entry(descriptor, e);
    for (int cycles = 0; cycles < limit && entry < 0; cycles++) begin
      @(negedge clk);
      for (int e = 0; e < 4; e++)
        if (entry < 0 && stg_skid_entry(descriptor, e) !== previous[e]) entry = e;
    end
  endtask

  // a descriptor entry takes two check bits for its double flip, because two data bits would leave a descriptor
  // field that the scoreboard compares uncorrected
  task automatic stg_skid(int kind, int event_index, bit descriptor);
    int target = descriptor ? STG_DESC_SKID : STG_PAY_SKID;
    int entry = $urandom_range(3);
    int address = 0;
    if (kind != STG_DEAD) begin
      if (descriptor) stg_wait_readout_done(event_index);
      else stg_wait_readout(event_index, 160);
      stg_skid_loaded(descriptor, 10 * STG_TIMEOUT, entry);
      if (entry < 0) begin
        stg_failures++;
        check_fail($sformatf("staging: no %s entry was loaded", stg_target_name[target]));
        return;
      end
      if (descriptor) address = 32 + int'(`CRS_STG_REC.u_desc_buf.skid_index[entry]);
    end
    stg_upset(target, entry, kind, descriptor && kind == STG_DOUBLE);
    stg_expect_kind(kind, STG_MEM_RECORD, address, -1, stg_target_name[target]);
  endtask

  // feature word assembly: slot 0 holds feature 4i from two cycles after it leaves the feature unit until feature
  // 4i + 3 writes word 10 + i
  task automatic stg_feature(int kind, int event_index);
    int word = $urandom_range(15);
    int cycles = 0;
    if (kind != STG_DEAD) begin
      stg_wait_readout_done(event_index);
      do begin
        @(negedge clk);
        cycles++;
      end while (!(`CRS_STG_FEATURE.fv_valid && int'(`CRS_STG_FEATURE.fv_index) == 4 * word) &&
                 cycles < 10 * STG_TIMEOUT);
      if (cycles >= 10 * STG_TIMEOUT) begin
        stg_failures++;
        check_fail($sformatf("staging: feature %0d never sent", 4 * word));
        return;
      end
      repeat (2) @(negedge clk);
    end
    stg_upset(STG_FEATURE, 0, kind);
    stg_expect_kind(kind, STG_MEM_RECORD, 64 + 10 + word, -1, "feature word");
  endtask

  // held tree result, right after it is taken: class and flags are checked first at the write of word 0, the margin
  // at word 3, scores 2p and 2p + 1 at word 6 + p
  function automatic logic [287:0] stg_result_state();
    return {`CRS_STG_REC.u_desc_buf.res_hold_class_reg, `CRS_STG_REC.u_desc_buf.res_hold_flags_reg,
            `CRS_STG_REC.u_desc_buf.res_hold_margin_reg, `CRS_STG_REC.u_desc_buf.res_hold_scores_reg,
            `CRS_STG_REC.u_desc_buf.res_hold_check_reg, `CRS_STG_REC.u_desc_buf.res_hold_score_check_reg};
  endfunction

  task automatic stg_result(int kind, int event_index);
    logic [287:0] previous;
    bit loaded = 0;
    int entry = $urandom_range(9);
    int word = entry == 0 ? 0 : entry == 1 ? 3 : 6 + (entry - 2) / 2;
    if (kind != STG_DEAD) begin
      stg_wait_readout_done(event_index);
      previous = stg_result_state();
      for (int cycles = 0; cycles < 10 * STG_TIMEOUT && !loaded; cycles++) begin
        @(negedge clk);
        loaded = stg_result_state() !== previous;
      end
      if (!loaded) begin
        stg_failures++;
        check_fail("staging: no tree result was taken");
        return;
      end
    end
    stg_upset(STG_RESULT, entry, kind);
    stg_expect_kind(kind, STG_MEM_RECORD, 96 + word, -1, "tree result");
  endtask

  // payload start and length, from the end of the event's burst plan until the descriptor buffer takes them; the
  // end is left alone, because it is live for one cycle only
  task automatic stg_info(int kind, int event_index);
    logic [63:0] previous;
    bit loaded = 0;
    int entry = $urandom_range(1) ? 2 : 0;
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
      // the length is encoded two cycles after the end, from its copies
      if (entry == 2) while (!`CRS_STG_REC.u_plan.info_valid) @(negedge clk);
    end
    stg_upset(STG_INFO, entry, kind);
    stg_expect_kind(kind, STG_MEM_RECORD, 32 * 4 + 4, -1, "payload start and length");
  endtask

  // one bit of one copy of the payload length, which is live only in the cycle that encodes it
  function automatic void stg_flip_length_copy(int copy, int position);
    case (copy)
      0: `CRS_STG_TOGGLE(`CRS_STG_REC.u_plan.g_length_copy[0].u_copy.word_reg[position]);
      1: `CRS_STG_TOGGLE(`CRS_STG_REC.u_plan.g_length_copy[1].u_copy.word_reg[position]);
      default: `CRS_STG_TOGGLE(`CRS_STG_REC.u_plan.g_length_copy[2].u_copy.word_reg[position]);
    endcase
  endfunction

  task automatic stg_wait_length_encode();
    int cycles = 0;
    while (`CRS_STG_REC.u_plan.plan_state_reg != 3'd4 && cycles < 10 * STG_TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles >= 10 * STG_TIMEOUT) begin
      stg_failures++;
      check_fail("staging: the payload length was never encoded");
    end
  endtask

  // Copies that disagree are counted and the length is formed again once, so one bit of one copy and the same bit
  // of two copies both count one CE and leave the record unchanged. STG_CHECK flips one copy at both encodes, so
  // the second takes the majority, and counts one CE too. A dead flip comes before the event.
  task automatic stg_length_copy(int kind, int event_index);
    int copy = $urandom_range(2);
    int other = (copy + 1 + $urandom_range(1)) % 3;
    int position = $urandom_range(31);
    if (kind != STG_DEAD) begin
      stg_wait_readout_done(event_index);
      stg_wait_length_encode();
    end
    stg_flip_length_copy(copy, position);
    if (kind == STG_DOUBLE) stg_flip_length_copy(other, position);
    if (kind == STG_CHECK) begin
      @(negedge clk);
      stg_wait_length_encode();
      stg_flip_length_copy(copy, position);
    end
    $display("staging: length copy %0d%s bit %0d, %s, at cycle %0d", copy,
             kind == STG_DOUBLE ? $sformatf(" and %0d", other) : "", position,
             kind == STG_CHECK ? "at both encodes" : stg_kind_name[kind], u0.cycle);
    if (kind != STG_DEAD) stg_expect(STG_MEM_RECORD, 32 * 4 + 4, -1, 0, "payload length copy");
  endtask

  // One copy of the descriptor room is held flipped in every cycle from 40 frames before the impact's onset to
  // 120 frames after it, across the capture's start decision. Each cycle gives one TMR_FIX count.
  int stg_room_fixes = 0;
  task automatic stg_room(longint unsigned onset);
    int copy = $urandom_range(2);
    int flips = 0;
    while (u0.u_adc.frame + 40 < onset) @(negedge clk);
    $display("staging: desc_room copy %0d held flipped from cycle %0d", copy, u0.cycle);
    while (u0.u_adc.frame < onset + 120) begin
      @(negedge clk);
      case (copy)
        0: `CRS_STG_TOGGLE(`CRS_STG_REC.u_desc_room.g_copy[0].u_copy.word_reg[0]);
        1: `CRS_STG_TOGGLE(`CRS_STG_REC.u_desc_room.g_copy[1].u_copy.word_reg[0]);
        default: `CRS_STG_TOGGLE(`CRS_STG_REC.u_desc_room.g_copy[2].u_copy.word_reg[0]);
      endcase
      flips++;
    end
    stg_room_fixes += flips;
    $display("staging: desc_room copy %0d flipped in %0d cycles up to cycle %0d", copy, flips, u0.cycle);
  endtask

  // flips in two entries at once: two of one group, one in each of two groups, or a single and a double of one
  // group. Checks of one group that find errors in one cycle are all counted and give one report, and the others
  // set OVERFLOW, so a plan holds at most one such phase, its last, because OVERFLOW stays set.
  localparam int STG_MULTI_FIRST = 20;
  localparam int STG_PACK_WORD2 = 20;
  localparam int STG_PACK_CHANNELS2 = 21;
  localparam int STG_BUF2 = 22;
  localparam int STG_PACK_MIXED = 23;
  localparam int STG_BUF_MIXED = 24;
  localparam int STG_CODER2 = 25;
  localparam int STG_CODER_MIXED = 26;
  localparam int STG_WRITTEN1_2 = 27;
  localparam int STG_FEATURE2 = 28;
  localparam int STG_FEATURE_MIXED = 29;
  localparam int STG_RESULT2 = 30;
  localparam int STG_RESULT_MIXED = 31;
  localparam int STG_BUF_CODER = 32;
  localparam int STG_PACK_CODER = 33;
  localparam int STG_DWT_PACKER = 34;
  localparam int STG_CODER_PACKER = 35;
  localparam int STG_PAY_SKID2 = 36;
  localparam int STG_PAY_SKID_MIXED = 37;
  localparam int STG_INFO2 = 38;
  localparam int STG_INFO_MIXED = 39;
  localparam int STG_WRITTEN97_2 = 40;
  localparam int STG_ENERGY2 = 41;
  localparam int STG_FLAGS97_ENERGY = 42;

  string stg_multi_name[23] = '{"pack_word2", "pack_channels2", "buf2", "pack_mixed", "buf_mixed", "coder2",
                                "coder_mixed", "written1_2", "feature2", "feature_mixed", "result2", "result_mixed",
                                "buf_coder", "pack_coder", "dwt_packer", "coder_packer", "pay_skid2",
                                "pay_skid_mixed", "pay_info2", "pay_info_mixed", "written97_2", "energy_written2",
                                "written97_energy"};

  // payload words accepted on the AXI W channel while a skid pair is watched
  logic [63:0] stg_beats[$];
  bit stg_beats_on = 0;
  always @(posedge clk) if (stg_beats_on && m_axi_wvalid && m_axi_wready) stg_beats.push_back(m_axi_wdata);

  function automatic bit stg_beat_seen(logic [63:0] value);
    foreach (stg_beats[i]) if (stg_beats[i] == value) return 1;
    return 0;
  endfunction

  // two payload skid entries loaded one after the other, the earlier one first
  task automatic stg_pay_skid_pair(int event_index, output int first, output int second);
    logic [68:0] previous[4];
    stg_wait_readout(event_index, 160);
    stg_skid_loaded(0, 10 * STG_TIMEOUT, first);
    second = -1;
    if (first < 0) begin
      stg_failures++;
      check_fail("staging: no pay_skid entry was loaded");
      return;
    end
    for (int e = 0; e < 4; e++) previous[e] = stg_skid_entry(0, e);
    for (int cycles = 0; cycles < 10 * STG_TIMEOUT && second < 0; cycles++) begin
      @(negedge clk);
      for (int e = 0; e < 4; e++)
        if (second < 0 && e != first && stg_skid_entry(0, e) !== previous[e]) second = e;
    end
    if (second < 0) begin
      stg_failures++;
      check_fail("staging: no second pay_skid entry was loaded");
    end
  endtask

  // words that leave on W after the flips were live at the flips; the skid is a queue, so the earlier entry's word
  // leaving shows that the later entry was live too
  task automatic stg_pay_skid_left(logic [63:0] words[2], int count);
    int cycles = 0;
    while (!(stg_beat_seen(words[0]) && (count < 2 || stg_beat_seen(words[1]))) && cycles < 10 * STG_TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    stg_beats_on = 0;
    stg_beats.delete();
    if (cycles >= 10 * STG_TIMEOUT) begin
      stg_failures++;
      check_fail($sformatf("staging: pay_skid word %h%s never left on W after the flips, so an entry was not live",
                           words[0], count < 2 ? "" : $sformatf(" or %h", words[1])));
    end
  endtask

  bit stg_overflow_expected = 0;

  // a check counted without a report of its own: it set OVERFLOW instead
  function automatic void stg_count_unlogged(bit uncorrectable);
    if (uncorrectable) stg_ue_expected++;
    else stg_ce_expected++;
    stg_overflow_expected = 1;
  endfunction

  // the capture's packer lanes 0 and 1 hold frames 4a and 4a + 1 of every channel from the start of frame 4a + 2
  // until the channel's ring write at the close of the group
  task automatic stg_pack_moment(output int group);
    longint base = (stg_capture_seq() / 4 + 2) * 4;
    stg_wait_capture(base + 2, 0);
    repeat (6) @(negedge clk);
    group = int'((base / 4) % 1024);
  endtask

  // one or two channels of the readout buffer, first below second, each just reloaded: lanes 2 and 3 are still to leave
  task automatic stg_buf_pair_moment(int event_index, int first, int second);
    logic [55:0] previous;
    bit loaded = 0;
    stg_wait_readout(event_index, 160);
    for (int side = 0; side < (first == second ? 1 : 2) && stg_failures == 0; side++) begin
      int channel = side == 0 ? first : second;
      loaded = 0;
      previous = `CRS_STG_READOUT.buf_data_reg[56*channel+:56];
      for (int cycles = 0; cycles < STG_TIMEOUT && !loaded; cycles++) begin
        @(negedge clk);
        loaded = `CRS_STG_READOUT.buf_data_reg[56*channel+:56] !== previous;
      end
      if (!loaded) begin
        stg_failures++;
        check_fail($sformatf("staging: readout buffer of channel %0d never reloaded", channel));
      end
    end
  endtask

  // feature word assembly: features 4i and 4i + 1 are both held two cycles after 4i + 1 leaves the feature unit
  task automatic stg_feature_moment(int event_index, output int word);
    int cycles = 0;
    word = $urandom_range(15);
    stg_wait_readout_done(event_index);
    do begin
      @(negedge clk);
      cycles++;
    end while (!(`CRS_STG_FEATURE.fv_valid && int'(`CRS_STG_FEATURE.fv_index) == 4 * word + 1) &&
               cycles < 10 * STG_TIMEOUT);
    if (cycles >= 10 * STG_TIMEOUT) begin
      stg_failures++;
      check_fail($sformatf("staging: feature %0d never sent", 4 * word + 1));
    end
    repeat (2) @(negedge clk);
  endtask

  // held tree result right after it is taken
  task automatic stg_result_moment(int event_index);
    logic [287:0] previous;
    bit loaded = 0;
    stg_wait_readout_done(event_index);
    previous = stg_result_state();
    for (int cycles = 0; cycles < 10 * STG_TIMEOUT && !loaded; cycles++) begin
      @(negedge clk);
      loaded = stg_result_state() !== previous;
    end
    if (!loaded) begin
      stg_failures++;
      check_fail("staging: no tree result was taken");
    end
  endtask

  // two distinct flag groups below the given count
  function automatic void stg_two_groups(int groups, output int first, output int second);
    first = $urandom_range(groups - 1);
    second = stg_other(0, groups - 1, first);
  endfunction

  task automatic stg_multi(int target, int event_index, ref int macros[$], output bit flagged, output int samples);
    int group;
    int first;
    int second;
    int lane;
    int word;
    int double_first;
    flagged = target inside {STG_PACK_MIXED, STG_BUF_MIXED, STG_CODER_MIXED, STG_FEATURE_MIXED, STG_RESULT_MIXED,
                             STG_PAY_SKID_MIXED, STG_INFO_MIXED};
    samples = 0;
    double_first = $urandom_range(1);
    $display("staging: event %0d, %s", event_index, stg_multi_name[target-STG_MULTI_FIRST]);
    case (target)
      // two lanes of one channel make one ring write: one check, counted once, in UE when a lane is uncorrectable
      STG_PACK_WORD2, STG_PACK_MIXED: begin
        int channel = macros[0] == 0 ? 1 : macros[0] == 7 ? 14 : 2 * macros[0] + $urandom_range(1);
        stg_pack_moment(group);
        if (target == STG_PACK_WORD2) begin
          stg_upset(STG_PACK, 4 * channel, STG_SINGLE);
          stg_upset(STG_PACK, 4 * channel + 1, STG_SINGLE);
        end else begin
          stg_upset(STG_PACK, 4 * channel + double_first, STG_DOUBLE);
          stg_upset(STG_PACK, 4 * channel + 1 - double_first, STG_SINGLE);
          // each poisoned ring word takes a macro of its own
          void'(macros.pop_front());
          samples = 4;
        end
        stg_expect(STG_MEM_CAPTURE, 1024 * channel + group, -1, target == STG_PACK_MIXED, "packer lanes 0 and 1");
        $display("staging: pack channel %0d lanes 0 and 1 of group %0d", channel, group);
      end

      // two channels at least four apart close their words in separate cycles: two checks, two reports
      STG_PACK_CHANNELS2: begin
        first = 1 + $urandom_range(5);
        second = first + 4 + $urandom_range(4);
        stg_pack_moment(group);
        lane = $urandom_range(1);
        stg_upset(STG_PACK, 4 * first + lane, STG_SINGLE);
        stg_upset(STG_PACK, 4 * second + 1 - lane, STG_SINGLE);
        stg_expect(STG_MEM_CAPTURE, 1024 * first + group, -1, 0, "packer, first channel");
        stg_expect(STG_MEM_CAPTURE, 1024 * second + group, -1, 0, "packer, second channel");
        $display("staging: pack channels %0d and %0d of group %0d", first, second, group);
      end

      // samples leave one per cycle, so each channel's sample is its own check
      STG_BUF2, STG_BUF_MIXED: begin
        int lanes[2];
        bit bad[2];
        first = $urandom_range(7);
        second = first + 4 + $urandom_range(11 - first);
        lanes = '{2 + $urandom_range(1), 2 + $urandom_range(1)};
        bad = '{target == STG_BUF_MIXED && double_first == 1, target == STG_BUF_MIXED && double_first == 0};
        stg_buf_pair_moment(event_index, first, second);
        stg_upset(STG_BUF, 4 * first + lanes[0], bad[0] ? STG_DOUBLE : STG_SINGLE);
        stg_upset(STG_BUF, 4 * second + lanes[1], bad[1] ? STG_DOUBLE : STG_SINGLE);
        stg_expect(STG_MEM_READOUT, 4 * first + lanes[0], -1, bad[0], "readout buffer, first channel");
        stg_expect(STG_MEM_READOUT, 4 * second + lanes[1], -1, bad[1], "readout buffer, second channel");
        if (target == STG_BUF_MIXED) samples = 4;
        $display("staging: buf channels %0d lane %0d and %0d lane %0d", first, lanes[0], second, lanes[1]);
      end

      // every flag group is checked with every coefficient, so both are found in one cycle: both counted, the
      // lowest uncorrectable group logged, or the lowest group when none is uncorrectable
      STG_CODER2, STG_CODER_MIXED: begin
        stg_two_groups(12, first, second);
        stg_wait_readout(event_index, 160);
        if (target == STG_CODER2) begin
          stg_upset(STG_CODER, first, STG_SINGLE);
          stg_upset(STG_CODER, second, STG_SINGLE);
          stg_expect(STG_MEM_CODER, first < second ? first : second, -1, 0, "coder flags, lower group");
          stg_count_unlogged(0);
        end else begin
          stg_upset(STG_CODER, first, STG_DOUBLE);
          stg_upset(STG_CODER, second, STG_SINGLE);
          stg_expect(STG_MEM_CODER, first, -1, 1, "coder flags, uncorrectable group");
          stg_count_unlogged(0);
          samples = -1;
        end
      end

      // both level-1 groups of the 5/3 flags, found in one slot
      STG_WRITTEN1_2: begin
        stg_wait_readout(event_index, 160);
        stg_upset(STG_WRITTEN1, 0, STG_SINGLE);
        stg_upset(STG_WRITTEN1, 1, STG_SINGLE);
        stg_expect(STG_MEM_DWT53, 0, -1, 0, "5/3 level-1 flags, group 0");
        stg_count_unlogged(0);
      end

      // features 4i and 4i + 1 reach one descriptor word: one check, counted once
      STG_FEATURE2, STG_FEATURE_MIXED: begin
        stg_feature_moment(event_index, word);
        if (target == STG_FEATURE2) begin
          stg_upset(STG_FEATURE, 0, STG_SINGLE);
          stg_upset(STG_FEATURE, 1, STG_SINGLE);
        end else begin
          stg_upset(STG_FEATURE, double_first, STG_DOUBLE);
          stg_upset(STG_FEATURE, 1 - double_first, STG_SINGLE);
        end
        stg_expect(STG_MEM_RECORD, 64 + 10 + word, -1, target == STG_FEATURE_MIXED, "feature word, two features");
      end

      // scores 2p and 2p + 1 are checked at one buffer write: each upset counted, one report
      STG_RESULT2, STG_RESULT_MIXED: begin
        int pair = $urandom_range(3);
        stg_result_moment(event_index);
        if (target == STG_RESULT2) begin
          stg_upset(STG_RESULT, 2 + 2 * pair, STG_SINGLE);
          stg_upset(STG_RESULT, 3 + 2 * pair, STG_SINGLE);
        end else begin
          stg_upset(STG_RESULT, 2 + 2 * pair + double_first, STG_DOUBLE);
          stg_upset(STG_RESULT, 3 + 2 * pair - double_first, STG_SINGLE);
        end
        stg_expect(STG_MEM_RECORD, 96 + 6 + pair, -1, target == STG_RESULT_MIXED, "tree result, two scores");
        stg_count_unlogged(0);
      end

      // one flip in each of two groups: both counted and both logged
      STG_BUF_CODER: begin
        int channel = $urandom_range(15);
        lane = 2 + $urandom_range(1);
        group = $urandom_range(11);
        stg_buf_pair_moment(event_index, channel, channel);
        stg_upset(STG_BUF, 4 * channel + lane, STG_SINGLE);
        stg_upset(STG_CODER, group, STG_SINGLE);
        stg_expect(STG_MEM_READOUT, 4 * channel + lane, -1, 0, "readout buffer beside the coder flags");
        stg_expect(STG_MEM_CODER, group, -1, 0, "coder flags beside the readout buffer");
      end
      STG_PACK_CODER: begin
        int channel = 1 + $urandom_range(13);
        int coder_group = $urandom_range(11);
        stg_wait_readout(event_index, 160);
        stg_pack_moment(group);
        stg_upset(STG_PACK, 4 * channel + $urandom_range(1), STG_SINGLE);
        stg_upset(STG_CODER, coder_group, STG_SINGLE);
        stg_expect(STG_MEM_CAPTURE, 1024 * channel + group, -1, 0, "packer beside the coder flags");
        stg_expect(STG_MEM_CODER, coder_group, -1, 0, "coder flags beside the packer");
      end
      STG_DWT_PACKER: begin
        int flags = 4 + $urandom_range(2);
        int groups = flags == STG_WRITTEN1 ? 2 : 4;
        int first_group = flags == STG_WRITTEN1 ? 0 : flags == STG_WRITTEN24 ? 2 : 6;
        group = $urandom_range(groups - 1);
        stg_wait_readout(event_index, 160);
        stg_upset(flags, group, STG_SINGLE);
        stg_upset(STG_PACKER, 0, STG_SINGLE);
        stg_expect(STG_MEM_DWT53, first_group + group, -1, 0, "5/3 flags beside the coder packer");
        stg_expect(STG_MEM_PACKER, 0, -1, 0, "coder packer beside the 5/3 flags");
      end
      // payload skid entries leave one per cycle: each is its own check, counted and logged
      STG_PAY_SKID2, STG_PAY_SKID_MIXED: begin
        logic [63:0] words[2];
        stg_pay_skid_pair(event_index, first, second);
        if (second < 0) return;
        words = '{`CRS_STG_REC.u_pay_fifo.skid_data[first], `CRS_STG_REC.u_pay_fifo.skid_data[second]};
        stg_beats.delete();
        stg_beats_on = 1;
        stg_upset(STG_PAY_SKID, first, STG_SINGLE);
        stg_upset(STG_PAY_SKID, second, target == STG_PAY_SKID_MIXED ? STG_DOUBLE : STG_SINGLE);
        stg_expect(STG_MEM_RECORD, 0, -1, 0, "payload skid, earlier entry");
        stg_expect(STG_MEM_RECORD, 0, -1, target == STG_PAY_SKID_MIXED, "payload skid, later entry");
        if (target == STG_PAY_SKID_MIXED) samples = -1;
        $display("staging: pay_skid entries %0d then %0d", first, second);
        // the double-flipped word may leave in any form, so only the corrected ones are looked for
        stg_pay_skid_left(words, target == STG_PAY_SKID2 ? 2 : 1);
      end

      // payload start and length are checked together when the descriptor buffer takes them: one check
      STG_INFO2, STG_INFO_MIXED: begin
        logic [63:0] previous;
        bit loaded = 0;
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
        // the length is formed a cycle after the end
        @(negedge clk);
        stg_upset(STG_INFO, 0, target == STG_INFO_MIXED ? STG_DOUBLE : STG_SINGLE);
        stg_upset(STG_INFO, 2, STG_SINGLE);
        stg_expect(STG_MEM_RECORD, 32 * 4 + 4, -1, target == STG_INFO_MIXED, "payload start and length");
        if (target == STG_INFO_MIXED) u0.pay_info_upset[event_index] = 1;
      end

      // 9/7 and band energy flags: every group is checked at once, as for the 5/3 flags
      STG_WRITTEN97_2, STG_ENERGY2: begin
        int flags = target == STG_WRITTEN97_2 ? STG_WRITTEN97 : STG_ENERGY;
        stg_two_groups(target == STG_WRITTEN97_2 ? 10 : 12, first, second);
        stg_wait_readout(event_index, 160);
        stg_upset(flags, first, STG_SINGLE);
        stg_upset(flags, second, STG_SINGLE);
        stg_expect(target == STG_WRITTEN97_2 ? STG_MEM_DWT97 : STG_MEM_ENERGY, first < second ? first : second, -1,
                   0, {stg_target_name[flags], ", lower group"});
        stg_count_unlogged(0);
      end
      STG_FLAGS97_ENERGY: begin
        first = $urandom_range(9);
        second = $urandom_range(11);
        stg_wait_readout(event_index, 160);
        stg_upset(STG_WRITTEN97, first, STG_SINGLE);
        stg_upset(STG_ENERGY, second, STG_SINGLE);
        stg_expect(STG_MEM_DWT97, first, -1, 0, "9/7 flags beside the energy flags");
        stg_expect(STG_MEM_ENERGY, second, -1, 0, "energy flags beside the 9/7 flags");
      end

      default: begin
        group = $urandom_range(11);
        stg_wait_readout(event_index, 160);
        stg_upset(STG_CODER, group, STG_SINGLE);
        stg_upset(STG_PACKER, 0, STG_SINGLE);
        stg_expect(STG_MEM_CODER, group, -1, 0, "coder flags beside the coder packer");
        stg_expect(STG_MEM_PACKER, 0, -1, 0, "coder packer beside the coder flags");
      end
    endcase
  endtask

  // CE, UE and the error log since the last look, against the reports listed from first_report on
  int stg_ce_seen = 0;
  int stg_ue_seen = 0;
  int stg_log_seen = 0;
  logic [31:0] stg_ce_base;
  logic [31:0] stg_ue_base;

  task automatic stg_read_counts(output int corrected, output int uncorrectable);
    logic [31:0] value;
    u0.read_ok(CNT_CE, value);
    corrected = int'(value - stg_ce_base);
    u0.read_ok(CNT_UE, value);
    uncorrectable = int'(value - stg_ue_base);
  endtask

  function automatic void stg_match_log(int first_report, int first_entry, string when);
    bit used[int];
    for (int r = first_report; r < stg_reports.size(); r++) begin
      bit found = 0;
      for (int i = first_entry; i < errlog_entries.size() && !found; i++)
        if (!used.exists(i) && stg_matches(stg_reports[r], errlog_entries[i])) begin
          used[i] = 1;
          found = 1;
        end
      check(found, $sformatf("staging: %s: %s flip never logged as memory %0d word %0d%s UE %0b", when,
                             stg_reports[r].what, stg_reports[r].memory, stg_reports[r].address[0],
                             stg_reports[r].address[1] >= 0 && stg_reports[r].address[1] != stg_reports[r].address[0] ?
                             $sformatf(" or %0d", stg_reports[r].address[1]) : "", stg_reports[r].uncorrectable));
    end
    for (int i = first_entry; i < errlog_entries.size(); i++)
      check(used.exists(i), $sformatf("staging: %s: log entry memory %0d word %0d UE %0b matches no flip", when,
                                      errlog_entries[i].memory, errlog_entries[i].address,
                                      errlog_entries[i].uncorrectable));
  endfunction

  // counts mode: the event's record is published and the pipeline idle, so every check of its flip has been made
  task automatic stg_settle(int event_index, int first_report, int ce_before, int ue_before);
    int corrected;
    int uncorrectable;
    stg_wait_idle(event_index + 1);
    stg_read_counts(corrected, uncorrectable);
    pop_errlog();
    $display("staging: event %0d settled, CE %0d (+%0d, %0d expected), UE %0d (+%0d, %0d expected), %0d log entries",
             event_index, corrected, corrected - stg_ce_seen, stg_ce_expected - ce_before, uncorrectable,
             uncorrectable - stg_ue_seen, stg_ue_expected - ue_before, errlog_entries.size() - stg_log_seen);
    check(corrected - stg_ce_seen == stg_ce_expected - ce_before,
          $sformatf("staging: event %0d: CE grew by %0d, expected %0d", event_index, corrected - stg_ce_seen,
                    stg_ce_expected - ce_before));
    check(uncorrectable - stg_ue_seen == stg_ue_expected - ue_before,
          $sformatf("staging: event %0d: UE grew by %0d, expected %0d", event_index, uncorrectable - stg_ue_seen,
                    stg_ue_expected - ue_before));
    stg_match_log(first_report, stg_log_seen, $sformatf("event %0d", event_index));
    check(errlog_overflow_seen == stg_overflow_expected,
          $sformatf("staging: event %0d: ERRLOG_STATUS.OVERFLOW %0b, expected %0b", event_index, errlog_overflow_seen,
                    stg_overflow_expected));
    stg_ce_seen = corrected;
    stg_ue_seen = uncorrectable;
    stg_log_seen = errlog_entries.size();
  endtask

  // back-to-back mode: a check may come after the next event's flip, so the counts may only lag the flips so far
  task automatic stg_glance(int event_index);
    int corrected;
    int uncorrectable;
    stg_read_counts(corrected, uncorrectable);
    check(corrected <= stg_ce_expected && uncorrectable <= stg_ue_expected,
          $sformatf("staging: after event %0d CE %0d and UE %0d, more than the %0d and %0d flips so far",
                    event_index, corrected, uncorrectable, stg_ce_expected, stg_ue_expected));
  endtask

  // one event and one flip; the event's record must carry WINDOW_UE exactly when the flip was uncorrectable
  task automatic stg_phase(int target, int kind, int event_index, bit counts, ref int macros[$]);
    longint unsigned onset;
    bit flagged = target != STG_NONE && target != STG_LENGTH_COPY && target < STG_MULTI_FIRST && kind == STG_DOUBLE;
    bit before_event = target == STG_PACKER_IDLE ||
                       (kind == STG_DEAD && target >= STG_BUF && target != STG_NONE && target < STG_MULTI_FIRST);
    int samples = 0;
    int first_report = stg_reports.size();
    int ce_before = stg_ce_expected;
    int ue_before = stg_ue_expected;

    if (target < STG_MULTI_FIRST)
      $display("staging: event %0d, %s %s", event_index, stg_target_name[target], stg_kind_name[kind]);
    if (before_event) begin
      stg_wait_idle(event_index);
      case (target)
        STG_BUF: stg_buf(kind, event_index, $urandom_range(15));
        STG_WRITTEN1, STG_WRITTEN24, STG_WRITTEN35, STG_WRITTEN97, STG_ENERGY, STG_CODER:
          stg_written(kind, target, event_index);
        STG_PACKER_IDLE: stg_packer(kind, target, event_index);
        STG_PAY_SKID: stg_skid(kind, event_index, 0);
        STG_DESC_SKID: stg_skid(kind, event_index, 1);
        STG_FEATURE: stg_feature(kind, event_index);
        STG_RESULT: stg_result(kind, event_index);
        STG_LENGTH_COPY: stg_length_copy(kind, event_index);
        default: stg_info(kind, event_index);
      endcase
    end

    onset = u0.u_adc.frame + 200;
    u0.u_adc.add_impact(onset, 2000.0 + 250.0 * (event_index % 8), 1 + (5 * event_index) % 14, 1 + event_index % 3,
                        40.0, 12.0);

    // the capture's registers are flipped 100 frames after onset, well inside the window; channels 0 and 15
    // carry the frame-boundary tags, so macros 0 and 7 give their inner channel
    if (target >= STG_MULTI_FIRST) begin
      // the packer pairs are flipped 100 frames after onset, inside the window, the others during its readout
      if (target inside {STG_PACK_WORD2, STG_PACK_CHANNELS2, STG_PACK_MIXED})
        while (u0.u_adc.frame < onset + 100) @(posedge clk);
      stg_multi(target, event_index, macros, flagged, samples);
    end else if (target <= STG_STAGE) begin
      int channel = macros[0] == 0 ? 1 : macros[0] == 7 ? 14 : 2 * macros[0] + $urandom_range(1);
      while (u0.u_adc.frame < onset + 100) @(posedge clk);
      case (target)
        STG_PACK: stg_pack(kind, channel);
        STG_LAST: stg_last(kind, channel);
        default: stg_stage(kind, macros[0]);
      endcase
      // each poisoned ring word takes a macro of its own
      if (kind == STG_DOUBLE) void'(macros.pop_front());
      samples = 4;
    end else if (!before_event) begin
      case (target)
        STG_BUF: begin
          stg_buf(kind, event_index, $urandom_range(15));
          samples = 4;
        end
        STG_WRITTEN1, STG_WRITTEN24, STG_WRITTEN35, STG_CODER: begin
          stg_written(kind, target, event_index);
          samples = -1;
        end
        STG_WRITTEN97, STG_ENERGY: stg_written(kind, target, event_index);
        STG_PACKER: begin
          stg_packer(kind, target, event_index);
          samples = -1;
        end
        STG_PAY_SKID: begin
          stg_skid(kind, event_index, 0);
          samples = -1;
        end
        STG_DESC_SKID: stg_skid(kind, event_index, 1);
        STG_FEATURE: stg_feature(kind, event_index);
        STG_RESULT: stg_result(kind, event_index);
        STG_INFO: stg_info(kind, event_index);
        STG_LENGTH_COPY: stg_length_copy(kind, event_index);
        STG_ROOM: stg_room(onset);
        default: ;
      endcase
    end else if (target == STG_PACKER_IDLE) begin
      samples = -1;
    end

    // onsets are at least 840 frames apart with W 512, so only this event's window holds the flipped data
    u0.window_ue_expected[event_index] = flagged;
    u0.ue_samples_by_event[event_index] = samples;
    if (target == STG_INFO && kind == STG_DOUBLE) u0.pay_info_upset[event_index] = 1;
    if (flagged) stg_flagged_expected++;
    while (u0.u_adc.frame < onset + STG_SPACING) @(posedge clk);
    if (counts) stg_settle(event_index, first_report, ce_before, ue_before);
    else stg_glance(event_index);
  endtask

  task automatic stg_plan(string group, output int targets[$], output int kinds[$]);
    case (group)
      "capture": begin
        targets = '{STG_STAGE, STG_STAGE, STG_STAGE, STG_STAGE, STG_PACK, STG_PACK, STG_PACK, STG_PACK, STG_LAST,
                    STG_LAST, STG_LAST, STG_LAST, STG_NONE};
        kinds = '{STG_SINGLE, STG_CHECK, STG_DEAD, STG_DOUBLE, STG_SINGLE, STG_CHECK, STG_DEAD, STG_DOUBLE, STG_SINGLE,
                  STG_CHECK, STG_DEAD, STG_DOUBLE, STG_DEAD};
      end
      "readout": begin
        targets = '{STG_BUF, STG_BUF, STG_BUF, STG_BUF, STG_WRITTEN1, STG_WRITTEN1, STG_WRITTEN1, STG_WRITTEN24,
                    STG_WRITTEN24, STG_WRITTEN35, STG_WRITTEN35, STG_WRITTEN35, STG_WRITTEN35, STG_NONE};
        kinds = '{STG_SINGLE, STG_CHECK, STG_DEAD, STG_DOUBLE, STG_SINGLE, STG_DEAD, STG_DOUBLE, STG_CHECK, STG_DOUBLE,
                  STG_SINGLE, STG_CHECK, STG_DEAD, STG_DOUBLE, STG_DEAD};
      end
      "coder": begin
        targets = '{STG_CODER, STG_CODER, STG_CODER, STG_CODER, STG_PACKER, STG_PACKER, STG_PACKER_IDLE,
                    STG_PACKER_IDLE, STG_PACKER, STG_PACKER_IDLE, STG_NONE};
        kinds = '{STG_SINGLE, STG_CHECK, STG_DEAD, STG_DOUBLE, STG_SINGLE, STG_CHECK, STG_SINGLE, STG_CHECK,
                  STG_DOUBLE, STG_DOUBLE, STG_DEAD};
      end
      "skid": begin
        targets = '{STG_PAY_SKID, STG_PAY_SKID, STG_PAY_SKID, STG_PAY_SKID, STG_DESC_SKID, STG_DESC_SKID,
                    STG_DESC_SKID, STG_DESC_SKID, STG_INFO, STG_INFO, STG_INFO, STG_INFO, STG_NONE};
        kinds = '{STG_SINGLE, STG_CHECK, STG_DEAD, STG_DOUBLE, STG_SINGLE, STG_CHECK, STG_DEAD, STG_DOUBLE, STG_SINGLE,
                  STG_CHECK, STG_DEAD, STG_DOUBLE, STG_DEAD};
      end
      "vote": begin
        targets = '{STG_LENGTH_COPY, STG_LENGTH_COPY, STG_LENGTH_COPY, STG_LENGTH_COPY, STG_LENGTH_COPY, STG_ROOM,
                    STG_ROOM, STG_NONE};
        kinds = '{STG_SINGLE, STG_DOUBLE, STG_DEAD, STG_CHECK, STG_SINGLE, STG_SINGLE, STG_SINGLE, STG_DEAD};
      end
      "flags": begin
        targets = '{STG_WRITTEN97, STG_WRITTEN97, STG_WRITTEN97, STG_WRITTEN97, STG_ENERGY, STG_ENERGY, STG_ENERGY,
                    STG_ENERGY, STG_NONE};
        kinds = '{STG_SINGLE, STG_CHECK, STG_DEAD, STG_DOUBLE, STG_SINGLE, STG_CHECK, STG_DEAD, STG_DOUBLE, STG_DEAD};
      end
      "multi_capture": begin
        targets = '{STG_PACK_WORD2, STG_PACK_CHANNELS2, STG_BUF2, STG_PACK_MIXED, STG_BUF_MIXED, STG_NONE};
        kinds = '{STG_SINGLE, STG_SINGLE, STG_SINGLE, STG_SINGLE, STG_SINGLE, STG_DEAD};
      end
      "multi_groups": begin
        targets = '{STG_BUF_CODER, STG_PACK_CODER, STG_DWT_PACKER, STG_CODER_PACKER, STG_WRITTEN1_2};
        kinds = '{STG_SINGLE, STG_SINGLE, STG_SINGLE, STG_SINGLE, STG_SINGLE};
      end
      "multi_coder": begin
        targets = '{STG_CODER_PACKER, STG_BUF2, STG_CODER2};
        kinds = '{STG_SINGLE, STG_SINGLE, STG_SINGLE};
      end
      "multi_coder_mixed": begin
        targets = '{STG_BUF_CODER, STG_BUF_MIXED, STG_CODER_MIXED};
        kinds = '{STG_SINGLE, STG_SINGLE, STG_SINGLE};
      end
      "multi_record": begin
        targets = '{STG_FEATURE2, STG_FEATURE_MIXED, STG_INFO2, STG_NONE};
        kinds = '{STG_SINGLE, STG_SINGLE, STG_SINGLE, STG_DEAD};
      end
      "multi_result": begin
        targets = '{STG_FEATURE2, STG_RESULT2};
        kinds = '{STG_SINGLE, STG_SINGLE};
      end
      "multi_result_mixed": begin
        targets = '{STG_FEATURE2, STG_RESULT_MIXED};
        kinds = '{STG_SINGLE, STG_SINGLE};
      end
      "multi_skid": begin
        targets = '{STG_PAY_SKID2, STG_INFO2, STG_FLAGS97_ENERGY, STG_PAY_SKID_MIXED, STG_INFO_MIXED, STG_NONE};
        kinds = '{STG_SINGLE, STG_SINGLE, STG_SINGLE, STG_SINGLE, STG_SINGLE, STG_DEAD};
      end
      "multi_flags97": begin
        targets = '{STG_FLAGS97_ENERGY, STG_PAY_SKID2, STG_WRITTEN97_2};
        kinds = '{STG_SINGLE, STG_SINGLE, STG_SINGLE};
      end
      "multi_energy": begin
        targets = '{STG_INFO2, STG_FLAGS97_ENERGY, STG_ENERGY2};
        kinds = '{STG_SINGLE, STG_SINGLE, STG_SINGLE};
      end
      default: begin
        targets = '{STG_FEATURE, STG_FEATURE, STG_FEATURE, STG_FEATURE, STG_RESULT, STG_RESULT, STG_RESULT, STG_RESULT,
                    STG_RESULT, STG_NONE};
        kinds = '{STG_SINGLE, STG_CHECK, STG_DEAD, STG_DOUBLE, STG_SINGLE, STG_CHECK, STG_SINGLE, STG_DEAD, STG_DOUBLE,
                  STG_DEAD};
      end
    endcase
  endtask

  // the layouts the flips assume: packed vectors with channel, macro or entry 0 in the lowest bits
  `define CRS_STG_LAYOUT(path, width) \
    check($unpacked_dimensions(path) == 0 && $bits(path) == (width), \
          $sformatf("staging: %s holds %0d bits in %0d unpacked dimensions, expected one packed vector of %0d", \
                    `"path`", $bits(path), $unpacked_dimensions(path), width));

  `define CRS_STG_ENTRIES(path, width) \
    check($unpacked_dimensions(path) == 1 && $size(path) == 4 && $bits(path) == 4 * (width), \
          $sformatf("staging: %s holds %0d bits in %0d unpacked dimensions, expected four entries of %0d", \
                    `"path`", $bits(path), $unpacked_dimensions(path), width));

  task automatic stg_check_layout(string group);
    case (group)
      "capture": begin
        `CRS_STG_LAYOUT(`CRS_STG_CAP.pack_reg, 16 * 4 * 14)
        `CRS_STG_LAYOUT(`CRS_STG_CAP.pack_check_reg, 16 * 4 * 6)
        `CRS_STG_LAYOUT(`CRS_STG_CAP.last_reg, 16 * 14)
        `CRS_STG_LAYOUT(`CRS_STG_CAP.last_check_reg, 16 * 6)
        `CRS_STG_LAYOUT(`CRS_STG_CAP.stage_word_reg, 8 * 56)
        `CRS_STG_LAYOUT(`CRS_STG_CAP.stage_check_reg, 8 * 4 * 6)
      end
      "readout": begin
        `CRS_STG_LAYOUT(`CRS_STG_READOUT.buf_data_reg, 16 * 56)
        `CRS_STG_LAYOUT(`CRS_STG_READOUT.buf_check_reg, 16 * 4 * 6)
        `CRS_STG_LAYOUT(`CRS_STG_DWT.written1_reg, 16)
        `CRS_STG_LAYOUT(`CRS_STG_DWT.written1_check_reg, 2 * 5)
        `CRS_STG_LAYOUT(`CRS_STG_DWT.written24_reg, 32)
        `CRS_STG_LAYOUT(`CRS_STG_DWT.written24_check_reg, 4 * 5)
        `CRS_STG_LAYOUT(`CRS_STG_DWT.written35_reg, 32)
        `CRS_STG_LAYOUT(`CRS_STG_DWT.written35_check_reg, 4 * 5)
      end
      "coder": begin
        `CRS_STG_LAYOUT(`CRS_STG_RICE.written_reg, 128)
        `CRS_STG_LAYOUT(`CRS_STG_RICE.written_check_reg, 16 * 5)
        `CRS_STG_LAYOUT(`CRS_STG_RICE.u_pack.buffer_reg, 64)
        `CRS_STG_LAYOUT(`CRS_STG_RICE.u_pack.fill_reg, 6)
        `CRS_STG_LAYOUT(`CRS_STG_RICE.u_pack.held_check_reg, 8)
      end
      "skid": begin
        `CRS_STG_ENTRIES(`CRS_STG_REC.u_pay_fifo.skid_data, 64)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_pay_fifo.skid_check, 4 * 8)
        `CRS_STG_ENTRIES(`CRS_STG_REC.u_desc_buf.skid_data, 64)
        `CRS_STG_ENTRIES(`CRS_STG_REC.u_desc_buf.skid_index, 5)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_desc_buf.skid_check, 4 * 8)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_plan.info_start_reg, 32)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_plan.info_end_reg, 32)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_plan.info_length_reg, 32)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_plan.info_check_reg, 3 * 7)
      end
      "vote": begin
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_plan.g_length_copy[0].u_copy.word_reg, 32)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_plan.g_length_copy[2].u_copy.word_reg, 32)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_desc_room.g_copy[0].u_copy.word_reg, 2)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_desc_room.g_copy[2].u_copy.word_reg, 2)
      end
      "flags": begin
        `CRS_STG_LAYOUT(`CRS_STG_DWT97.written_reg, 80)
        `CRS_STG_LAYOUT(`CRS_STG_DWT97.written_check_reg, 10 * 5)
        `CRS_STG_LAYOUT(`CRS_STG_ENERGY.written_reg, 96)
        `CRS_STG_LAYOUT(`CRS_STG_ENERGY.written_check_reg, 12 * 5)
      end
      default: begin
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_desc_buf.fv_word_reg, 3 * 16)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_desc_buf.fv_check_reg, 3 * 6)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_desc_buf.res_hold_class_reg, 4)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_desc_buf.res_hold_flags_reg, 8)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_desc_buf.res_hold_margin_reg, 24)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_desc_buf.res_hold_scores_reg, 8 * 24)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_desc_buf.res_hold_check_reg, 2 * 6)
        `CRS_STG_LAYOUT(`CRS_STG_REC.u_desc_buf.res_hold_score_check_reg, 8 * 6)
      end
    endcase
  endtask

  // +group names the registers: capture, readout, coder, skid, result, flags, vote, or a multi_ plan of flips in
  // two entries at once; +counts settles every event
  // before the next, so CE, UE and the log are compared event by event
  task automatic test_staging();
    string group = "capture";
    int targets[$];
    int kinds[$];
    int macros[$] = '{1, 2, 3, 4, 5, 6};
    bit counts = $test$plusargs("counts");
    int corrected;
    int uncorrectable;
    logic [31:0] status;
    int flagged = 0;

    void'($value$plusargs("group=%s", group));
    stg_plan(group, targets, kinds);
    // the staging word needs both channels of its macro away from the frame-boundary tags 0 and 15
    macros.shuffle();
    macros.push_back(0);
    macros.push_back(7);
    $display("staging: group %s, %0d events, counts %0b", group, targets.size(), counts);
    if (group.substr(0, 4) == "multi") begin
      stg_check_layout("capture");
      stg_check_layout("readout");
      stg_check_layout("coder");
      stg_check_layout("skid");
      stg_check_layout("flags");
      stg_check_layout("result");
    end else stg_check_layout(group);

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
    u0.read_ok(CNT_CE, stg_ce_base);
    u0.read_ok(CNT_UE, stg_ue_base);
    check(stg_ce_base == 0 && stg_ue_base == 0,
          $sformatf("staging: CE %0d and UE %0d before any flip", stg_ce_base, stg_ue_base));
    stg_readouts = 0;
    hwm_cycles = 0;

    foreach (targets[p]) stg_phase(targets[p], kinds[p], p + 1, counts, macros);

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
             flagged, u0.desc_prod_seen, stg_flagged_expected, hwm_cycles, u0.desc_rewrites);
    check(flagged == stg_flagged_expected, $sformatf("staging: %0d records flagged WINDOW_UE, expected %0d", flagged,
                                                     stg_flagged_expected));
    check(hwm_cycles > 0, "staging: the payload FIFO never passed its high-water mark, so no backpressure");
    check(stg_failures == 0, $sformatf("staging: %0d flips missed their moment", stg_failures));
    expect_counter(CNT_TRIGGERS, "TRIGGERS, one per event", targets.size());
    expect_counter(CNT_RECORDS, "RECORDS, one per event", targets.size());
    expect_counter(CNT_DROPS, "DROPS", 0);
    expect_counter(CNT_TMR_FIX, "TMR_FIX, one per cycle with a flipped room copy", stg_room_fixes);

    // every correctable flip counted once in CE, every uncorrectable one once in UE, each logged once
    stg_read_counts(corrected, uncorrectable);
    pop_errlog();
    $display("staging: CE %0d and UE %0d, %0d and %0d expected, %0d log entries for %0d flips, overflow %0b",
             corrected, uncorrectable, stg_ce_expected, stg_ue_expected, errlog_entries.size(), stg_reports.size(),
             errlog_overflow_seen);
    check(corrected == stg_ce_expected,
          $sformatf("staging: CE %0d, expected %0d, one per corrected flip", corrected, stg_ce_expected));
    check(uncorrectable == stg_ue_expected,
          $sformatf("staging: UE %0d, expected %0d, one per uncorrectable flip", uncorrectable, stg_ue_expected));
    check(errlog_overflow_seen == stg_overflow_expected,
          $sformatf("staging: ERRLOG_STATUS.OVERFLOW %0b, expected %0b", errlog_overflow_seen, stg_overflow_expected));
    if (counts) stg_match_log(stg_reports.size(), stg_log_seen, "after the drain");
    else stg_match_log(0, 0, "after the drain");
    u0.read_ok(REG_IRQ_STATUS, status);
    check(status[IRQ_CE] == (stg_ce_expected > 0) && status[IRQ_UE] == (stg_ue_expected > 0) &&
          status[IRQ_ERRLOG_OVERFLOW] == stg_overflow_expected,
          $sformatf("staging: IRQ_STATUS %08h, expected CE %0b, UE %0b and ERRLOG_OVERFLOW %0b", status,
                    stg_ce_expected > 0, stg_ue_expected > 0, stg_overflow_expected));
  endtask

  `define CRS_STAGING_TESTS `CRS_TEST(staging)

  `define CRS_STAGING_NAMES "staging"
