  // one flipped bit of one control register per event, under back-to-back events and payload backpressure

  `define CRS_CTL u0.u_dut

  localparam int CTL_NONE = 0;
  localparam int CTL_TMR = 1;
  localparam int CTL_SECDED = 2;
  localparam int CTL_PARITY = 3;
  localparam int CTL_COMPARED = 4;
  localparam int CTL_KINDS = 5;
  string ctl_kind_name[CTL_KINDS] = '{"none", "tmr", "secded", "parity", "compared"};

  // rows drawn by default, and rows drawn only with +trigger
  localparam int CTL_MAIN = 0;
  localparam int CTL_TRIGGER = 1;

  // control state, drawn by the control test, and data registers, drawn by the data test
  localparam int CTL_CONTROL = 0;
  localparam int CTL_DATA = 1;

  // flags that count as a flagged record: the uncorrectable flags, and MALFORMED in the tree engine
  localparam int CTL_UE = (1 << FLAG_WINDOW_UE) | (1 << FLAG_FE_UE) | (1 << FLAG_BANK_UE);
  localparam int CTL_TREE = CTL_UE | (1 << FLAG_MALFORMED);

  localparam int CTL_SPACING = 340;
  localparam int CTL_LEAD = 120;
  // cycles without a new record, while impacts keep coming, that count as a hang
  localparam longint unsigned CTL_HANG = 100000;

  typedef struct {
    string name;
    int kind;
    int width;
    int flags;
    int scope;
    int group;
    int row;
  } ctl_register_t;

  // A row of the register table: its name below crs_top, protection, accepted flags and scope. With flip set,
  // the row's bit at position is inverted between clock edges.
  `define CTL_ROW(path, kind_value, flags_value, scope_value, group_value) \
    begin \
      name = `"path`"; \
      kind = kind_value; \
      flags = flags_value; \
      scope = scope_value; \
      group = group_value; \
      width = $bits(`CRS_CTL.path); \
      if (flip) `CRS_CTL.path = `CRS_CTL.path ^ (1024'd1 << position); \
    end

  // a field of a register, bits lsb upward, named with its bit range
  `define CTL_FIELD(path, lsb, bits, kind_value, flags_value, scope_value, group_value) \
    begin \
      name = $sformatf("%s[%0d:%0d]", `"path`", (lsb) + (bits) - 1, lsb); \
      kind = kind_value; \
      flags = flags_value; \
      scope = scope_value; \
      group = group_value; \
      width = bits; \
      if (flip) `CRS_CTL.path = `CRS_CTL.path ^ (1024'd1 << ((lsb) + position)); \
    end

  // the same for an unpacked array of equal entries, entry 0 first (only one unpacked dimension)
  `define CTL_ARRAY(path, kind_value, flags_value, scope_value, group_value) \
    begin \
      name = `"path`"; \
      kind = kind_value; \
      flags = flags_value; \
      scope = scope_value; \
      group = group_value; \
      width = $bits(`CRS_CTL.path); \
      if (flip) \
        `CRS_CTL.path[position / (width / $size(`CRS_CTL.path))] = \
            `CRS_CTL.path[position / (width / $size(`CRS_CTL.path))] ^ \
            (1024'd1 << (position % (width / $size(`CRS_CTL.path)))); \
    end

  // verilator lint_off WIDTHEXPAND
  // verilator lint_off WIDTHTRUNC

  // The register table, generated from the design description's register lists (scripts/gen_control_table.py,
  // run again whenever they change). TMR words are not listed there, because every copy registers itself at time 0
  // (crs_tb_tmr_copy) and is added as a row per word.
  function automatic bit ctl_table(int row, bit flip, int position, output string name, output int kind,
                                   output int width, output int flags, output int scope, output int group);
    name = "";
    kind = CTL_NONE;
    width = 0;
    flags = CTL_UE;
    scope = CTL_MAIN;
    group = CTL_CONTROL;
    case (row)
      `include "tb_top_control_table.svh"
      default: return 0;
    endcase
    return 1;
  endfunction

  // verilator lint_on WIDTHEXPAND
  // verilator lint_on WIDTHTRUNC

  ctl_register_t ctl_registers[$];
  int ctl_table_rows[$];
  // the correction pulses of the TMR words, drawn together as one row in CTL_PULSE_SHARE of the table's draws
  int ctl_pulse_rows[$];
  localparam int CTL_PULSE_SHARE = 20;
  int ctl_tmr_words[$];
  // the register of each TMR copy, by the copy's index in the registry
  int ctl_copy_word[$];

  string ctl_twin_names[12] = '{"track_parity", "field_bad", "ahead_bad", "late_start", "aged", "pushed", "pushed_late",
                                "pad_parity", "close_parity", "buf_ue_parity", "lane_s1_parity", "lane_s2_parity"};

  // the capture writer's and poison table's check bits, each kept with an inverted twin
  string ctl_capture_twins[8] = '{"u_capture.writer_parity_reg", "u_capture.writer_parity_inv_reg",
      "u_capture.u_poison.table_parity_reg", "u_capture.u_poison.table_parity_inv_reg",
      "u_capture.u_poison.write_parity_reg", "u_capture.u_poison.write_parity_inv_reg",
      "u_capture.u_poison.write_addr_parity_reg", "u_capture.u_poison.write_addr_parity_inv_reg"};

  function automatic bit ctl_is_pulse(string name);
    return name.len() > 8 && name.substr(name.len() - 8, name.len() - 1) == ".fix_reg";
  endfunction

  // registers whose flip can move TMR_FIX by one: the record writer's span stages and offset rebuild, whose failed
  // check is counted there, and the two copies of a ring write's check, whose disagreement is counted on a write
  function automatic bit ctl_counts_fix(string name);
    return name == "u_record.u_plan.span_pick_reg" || name == "u_record.u_plan.span_word_reg" ||
           name == "u_record.u_plan.offset_quotient_reg" || name == "u_record.u_plan.offset_rem_reg" ||
           name == "u_record.u_plan.offset_parity_reg" || name == "u_record.u_plan.span_pick_parity_reg" ||
           name == "u_record.u_plan.span_word_parity_reg" ||
           name == "u_capture.u_poison.write_poisoned_reg" || name == "u_capture.u_poison.write_clean_reg";
  endfunction

  // The readout's check results, push marks and check bits, each kept with an inverted twin, and the two inverted
  // copies of its registered comparisons: a flip of one register changes no record and counts once in TMR_FIX, as a
  // TMR copy does.
  function automatic bit ctl_twin(string name);
    string base;
    foreach (ctl_capture_twins[i]) if (name == ctl_capture_twins[i]) return 1;
    if (name.len() <= 20 || name.substr(0, 19) != "u_capture.u_readout.") return 0;
    base = name.substr(20, name.len() - 1);
    if (base == "ahead_inv_reg" || base == "u_ahead_copy.word_reg") return 1;
    foreach (ctl_twin_names[i])
      if (base == {ctl_twin_names[i], "_reg"} || base == {ctl_twin_names[i], "_inv_reg"}) return 1;
    return 0;
  endfunction

  // the table's rows, then one row per TMR word, its copies found by path
  function automatic void ctl_build(bit with_trigger, bit data);
    string name;
    int kind;
    int width;
    int flags;
    int scope;
    int group;
    int words[string];
    ctl_registers.delete();
    ctl_table_rows.delete();
    ctl_pulse_rows.delete();
    ctl_tmr_words.delete();
    ctl_copy_word.delete();
    for (int row = 0; ctl_table(row, 0, 0, name, kind, width, flags, scope, group); row++) begin
      ctl_register_t entry;
      if (scope == CTL_TRIGGER && !with_trigger) continue;
      if (group != (data ? CTL_DATA : CTL_CONTROL)) continue;
      entry.name = name;
      entry.kind = kind;
      entry.width = width;
      entry.flags = flags;
      entry.scope = scope;
      entry.group = group;
      entry.row = row;
      if (ctl_is_pulse(name)) ctl_pulse_rows.push_back(ctl_registers.size());
      else ctl_table_rows.push_back(ctl_registers.size());
      ctl_registers.push_back(entry);
    end
    if (data) return;
    foreach (crs_tb_arrays_pkg::copy_path[c]) begin
      string path = crs_tb_arrays_pkg::copy_path[c];
      string word = ctl_word_of(path);
      if (!words.exists(word)) begin
        ctl_register_t entry;
        entry.name = word;
        entry.kind = CTL_TMR;
        entry.width = crs_tb_arrays_pkg::copy_width[c];
        entry.flags = CTL_UE;
        entry.scope = CTL_MAIN;
        entry.group = CTL_CONTROL;
        entry.row = -1;
        words[word] = ctl_registers.size();
        ctl_tmr_words.push_back(ctl_registers.size());
        ctl_registers.push_back(entry);
      end
      ctl_copy_word.push_back(words[word]);
    end
  endfunction

  // a copy's path ends in .g_copy[k].u_copy.u_copy_access; the word is what comes before, below crs_top
  function automatic string ctl_word_of(string path);
    int dots = 0;
    int cut = path.len();
    int start = 0;
    for (int i = path.len() - 1; i >= 0 && dots < 3; i--)
      if (path[i] == ".") begin
        dots++;
        cut = i;
      end
    for (int i = 0; i + 6 <= cut; i++)
      if (path.substr(i, i + 5) == "u_dut.") begin
        start = i + 6;
        break;
      end
    return path.substr(start, cut - 1);
  endfunction

  // one flip: which register, bit and copy, when, and the trigger it fell in
  typedef struct {
    int register_index;
    int position;
    int copy;
    longint unsigned cycle;
    longint unsigned time_frame;
    int trigger;
    int event_index;
  } ctl_flip_t;
  ctl_flip_t ctl_flips[$];

  // +register names the one register that every event flips, to replay a case
  int ctl_forced = -1;

  localparam int CTL_HIT_LAG = 24;

  // registers whose flip fails the trigger's control check: its parity groups, its compared settings and the
  // check result itself
  // a register of one of three lanes that meet at a bitwise majority, outvoted without a check
  function automatic bit ctl_lane(string name);
    for (int i = 0; i + 8 <= name.len(); i++) if (name.substr(i, i + 7) == ".g_lane[") return 1;
    return 0;
  endfunction

  function automatic bit ctl_trigger_check(ctl_register_t entry);
    return entry.scope == CTL_TRIGGER && !ctl_lane(entry.name) &&
           (entry.kind == CTL_PARITY || entry.kind == CTL_COMPARED || entry.name == "u_trigger.check_fail_reg");
  endfunction

  // A checked flip in the feature unit ends the events in flight through an event clear, and the feature
  // checkers' sequence rules do not hold from the flip to the cycle after that clear.
  localparam int CTL_CLEAR_WITHIN = 16;

  task automatic ctl_feature_window(string name);
    bit cleared = 0;
    u0.u_dut.u_feature.u_checker.control_upset = 1'b1;
    u0.u_dut.u_feature.u_energy.u_checker.control_upset = 1'b1;
    for (int i = 0; i < CTL_CLEAR_WITHIN && !cleared; i++) begin
      @(posedge clk);
      cleared = u0.u_dut.u_record.event_clear;
    end
    @(posedge clk);
    u0.u_dut.u_feature.u_checker.control_upset = 1'b0;
    u0.u_dut.u_feature.u_energy.u_checker.control_upset = 1'b0;
    check(cleared, $sformatf("control: no event clear within %0d cycles of a flip of %s", CTL_CLEAR_WITHIN, name));
  endtask

  // A data flip can change a sample's channel or frame tag, or a coefficient, in the event being read, which
  // breaks the order that the feature checkers assume. They are suspended from the flip until the
  // vector of the next readout to end has been sent.
  int ctl_data_windows = 0;

  task automatic ctl_set_checkers(bit value);
    u0.u_dut.u_feature.u_checker.control_upset = value;
    u0.u_dut.u_feature.u_energy.u_checker.control_upset = value;
  endtask

  task automatic ctl_data_window();
    longint unsigned limit = u0.cycle + 16 * CTL_SPACING;
    ctl_data_windows++;
    ctl_set_checkers(1'b1);
    while (u0.cycle < limit && !(u0.u_dut.u_capture.rd_valid && u0.u_dut.u_capture.rd_last)) @(posedge clk);
    while (u0.cycle < limit && !(u0.u_dut.u_feature.fv_valid && u0.u_dut.u_feature.fv_last)) @(posedge clk);
    @(posedge clk);
    ctl_data_windows--;
    if (ctl_data_windows == 0) ctl_set_checkers(1'b0);
  endtask

  // A checked flip in the 9/7 engine can send a coefficient of the wrong channel or band to the band energy before
  // the abort ends the event, which breaks the update spacing that the energy checker asserts, so the feature
  // checkers are suspended as for a data flip.
  function automatic bit ctl_reaches_energy(ctl_register_t entry);
    return (entry.kind == CTL_PARITY || entry.kind == CTL_COMPARED) && entry.name.substr(0, 7) == "u_dwt97.";
  endfunction

  // +counter_trace prints, at each event's onset, how far RETRIGGERS and CAND_EXPIRED have moved from the model since
  // bring-up, which finds the event whose flip first changed them
  bit ctl_counts = 0;
  int ctl_retriggers = 0;
  int ctl_expired = 0;
  int ctl_counts_base[4];

  always @(posedge clk) begin
    if (u0.u_dut.cnt_retrigger) ctl_retriggers++;
    if (u0.u_dut.cnt_cand_expired) ctl_expired++;
  end

  function automatic void ctl_model_counts(output int retriggers, output int expired);
    void'(crs_model_reg_read(u0.model, int'(CNT_RETRIGGERS), retriggers));
    void'(crs_model_reg_read(u0.model, int'(CNT_CAND_EXPIRED), expired));
  endfunction

  function automatic void ctl_counts_start();
    ctl_model_counts(ctl_counts_base[2], ctl_counts_base[3]);
    ctl_counts_base[0] = ctl_retriggers;
    ctl_counts_base[1] = ctl_expired;
  endfunction

  function automatic void ctl_counts_show(int event_index);
    int retriggers;
    int expired;
    if (!ctl_counts) return;
    ctl_model_counts(retriggers, expired);
    $display("counts: event %0d, RETRIGGERS %0d, CAND_EXPIRED %0d, block minus model %0d and %0d", event_index,
             ctl_retriggers - ctl_counts_base[0], ctl_expired - ctl_counts_base[1],
             (ctl_retriggers - ctl_counts_base[0]) - (retriggers - ctl_counts_base[2]),
             (ctl_expired - ctl_counts_base[1]) - (expired - ctl_counts_base[3]));
  endfunction

  task automatic ctl_flip(int event_index);
    ctl_flip_t flip;
    ctl_register_t entry;
    string name;
    int kind;
    int width;
    int flags;
    int scope;
    int group;
    // a TMR word in one draw of three, a row of the table otherwise, because the TMR words outnumber the rows
    if (ctl_forced >= 0) flip.register_index = ctl_forced;
    else if ($urandom_range(2) == 0 && ctl_tmr_words.size() > 0) flip.register_index = ctl_tmr_words[$urandom_range(ctl_tmr_words.size() - 1)];
    else if (ctl_pulse_rows.size() > 0 && ($urandom_range(CTL_PULSE_SHARE - 1) == 0 || ctl_table_rows.size() == 0))
      flip.register_index = ctl_pulse_rows[$urandom_range(ctl_pulse_rows.size() - 1)];
    else flip.register_index = ctl_table_rows[$urandom_range(ctl_table_rows.size() - 1)];
    entry = ctl_registers[flip.register_index];
    flip.position = $urandom_range(entry.width - 1);
    flip.copy = -1;
    flip.event_index = event_index;
    // A flip there fails the trigger's check, which acts on the word in the hit stage, 25 cycles behind the
    // ADC port, from the cycle after the flip, so the model is told 24 cycles ahead of the flip. A compared
    // setting is found in the flip's own cycle, which turns away one word more, and the model is told a cycle
    // earlier.
    if (ctl_trigger_check(entry)) begin
      u0.note_trigger_check_fail(entry.kind == CTL_COMPARED ? 2 : 1);
      repeat (entry.kind == CTL_COMPARED ? CTL_HIT_LAG + 1 : CTL_HIT_LAG) @(posedge clk);
    end
    @(negedge clk);
    if (entry.kind == CTL_TMR) begin
      int copies[$];
      foreach (ctl_copy_word[c]) if (ctl_copy_word[c] == flip.register_index) copies.push_back(c);
      flip.copy = copies[$urandom_range(copies.size() - 1)];
      crs_tb_arrays_pkg::post_copy(1, flip.copy, flip.position);
    end else begin
      void'(ctl_table(entry.row, 1, flip.position, name, kind, width, flags, scope, group));
    end
    if (entry.kind == CTL_PARITY && entry.name.substr(0, 9) == "u_feature.") begin
      fork
        ctl_feature_window(entry.name);
      join_none
    end else if (entry.group == CTL_DATA || ctl_reaches_energy(entry)) begin
      fork
        ctl_data_window();
      join_none
    end
    flip.cycle = u0.cycle;
    flip.time_frame = u0.u_dut.u_timebase.time_frame;
    flip.trigger = crs_model_expected_count(u0.model) - 1;
    $display("control: event %0d, %s bit %0d%s (%s) at cycle %0d, trigger %0d", event_index, entry.name,
             flip.position, flip.copy >= 0 ? $sformatf(" of copy %0d", flip.copy) : "", ctl_kind_name[entry.kind],
             flip.cycle, flip.trigger);
    ctl_flips.push_back(flip);
  endtask

  function automatic string ctl_describe(int flip_index);
    ctl_flip_t flip;
    if (flip_index < 0 || flip_index >= ctl_flips.size()) return "no flip";
    flip = ctl_flips[flip_index];
    return $sformatf("%s bit %0d%s (%s) at cycle %0d (frame time %0d) in event %0d",
                     ctl_registers[flip.register_index].name, flip.position,
                     flip.copy >= 0 ? $sformatf(" of copy %0d", flip.copy) : "",
                     ctl_kind_name[ctl_registers[flip.register_index].kind], flip.cycle, flip.time_frame,
                     flip.event_index);
  endfunction

  // the data test, and +exact, which asks every record of it to equal the model
  bit ctl_data_mode = 0;
  bit ctl_data_exact = 0;
  int ctl_data_diffs = 0;
  bit ctl_running = 0;

  localparam int CTL_EQUAL = 0;
  localparam int CTL_FLAGGED = 1;
  localparam int CTL_SILENT = 2;
  localparam int CTL_DROPPED = 3;
  localparam int CTL_HUNG = 4;
  localparam int CTL_UNSEEN = 5;

  // what a flip may do to the records in its scope
  localparam int CTL_EXACT = 0;
  localparam int CTL_MAY_FLAG = 1;
  localparam int CTL_MAY_CHANGE = 2;
  string ctl_mode_name[3] = '{"no record", "a flag on", "a change of"};

  localparam int CTL_FRAME = 16;
  localparam int CTL_W = 256;
  localparam int CTL_P = 128;
  localparam int CTL_COINC = 64;
  // frames of slack between the model, which takes a trigger at the ADC port, and the block's own stages
  localparam int CTL_SLACK = 4;
  localparam int CTL_POISON_FRAMES = 4104;

  // the cycle at which the model took each trigger of the segment
  longint unsigned ctl_trigger_cycle[$];

  int ctl_taken;

  always @(posedge clk)
    if (ctl_running && u0.model != null) begin
      ctl_taken = crs_model_expected_count(u0.model);
      if (ctl_taken < ctl_trigger_cycle.size()) ctl_trigger_cycle.delete();
      while (ctl_trigger_cycle.size() < ctl_taken) ctl_trigger_cycle.push_back(u0.cycle);
    end

  // Registers that hold the samples of one frame on their way to the capture rings, or the hit of one frame: the
  // event that holds their data is the one whose window contains the flipped frame, which can be the next trigger
  // when the flip falls in its pretrigger.
  function automatic bit ctl_frame_data(string name);
    return name.substr(0, 11) == "u_front_end." || name.substr(0, 9) == "u_trigger." ||
           name == "u_capture.write_addr_reg";
  endfunction

  function automatic bit ctl_read_stage(string name);
    int n = name.len();
    return n >= 12 && name.substr(n - 12, n - 1) == ".s2_data_reg" && name.substr(0, 11) != "u_front_end.";
  endfunction

  function automatic bit ctl_capture_writer(string name);
    return name.substr(0, 9) == "u_capture." && name.substr(0, 19) != "u_capture.u_readout.";
  endfunction

  // Triggers taken before the flip whose record had not been checked by then, and those the model takes within the
  // slack after it. An unrecorded trigger older than the last record before the flip was dropped.
  function automatic void ctl_in_flight(ctl_flip_t flip, output int first, output int last);
    first = 0;
    last = -1;
    foreach (u0.verdicts[v]) if (u0.verdicts[v].cycle <= flip.cycle && u0.verdicts[v].index >= first)
      first = u0.verdicts[v].index + 1;
    foreach (ctl_trigger_cycle[i]) if (ctl_trigger_cycle[i] <= flip.cycle + CTL_SLACK * CTL_FRAME) last = i;
  endfunction

  // the model's timestamp of a trigger, the time of its first-hit frame; the window starts P frames before it
  localparam int CTL_FRAME_SLACK = 1;

  function automatic longint ctl_first_hit(int index);
    longint desc[32];
    longint care[32];
    int outcome;
    logic [63:0] word;
    void'(crs_model_get_expected(u0.model, index, desc, care, outcome));
    word = desc[1];
    return longint'(word[47:0]);
  endfunction

  function automatic int ctl_last_taken_by(longint unsigned cycle);
    int last = -1;
    foreach (ctl_trigger_cycle[i]) if (ctl_trigger_cycle[i] <= cycle) last = i;
    return last;
  endfunction

  // The records a flip may touch, triggers first to last, and how. TMR copies, corrected single flips, outvoted
  // lanes and control registers without a check leave every record exact. A data register may change the record of
  // the event that held it. A failed check bit may flag the events in flight and the next trigger, because a
  // register of an idle unit is checked when the next event uses it. The Errors table of the interface
  // specification widens that for the trigger check (windows that reach back to it) and the capture writer (reads in
  // the next 4,104 frames).
  function automatic void ctl_scope(int flip_index, output int mode, output int first, output int last);
    ctl_flip_t flip = ctl_flips[flip_index];
    ctl_register_t entry = ctl_registers[flip.register_index];
    first = 0;
    last = -1;
    mode = CTL_EXACT;
    if (entry.kind == CTL_TMR || ctl_twin(entry.name) ||
        (entry.kind == CTL_COMPARED && ctl_lane(entry.name))) return;
    // A memory wrapper's read stage holds the decoded word for its user, which takes it unchecked. The front end's
    // state arrays give their user a vote of three copies instead.
    if (entry.kind == CTL_SECDED && !(entry.group == CTL_DATA && ctl_read_stage(entry.name))) return;
    if (entry.group == CTL_DATA) begin
      if ((entry.kind != CTL_NONE && !ctl_read_stage(entry.name)) || ctl_data_exact) return;
      mode = CTL_MAY_CHANGE;
      if (ctl_frame_data(entry.name)) begin
        foreach (ctl_trigger_cycle[i]) begin
          longint first_hit = ctl_first_hit(i);
          if (last < 0 && longint'(flip.time_frame) + CTL_FRAME_SLACK >= first_hit - CTL_P &&
              longint'(flip.time_frame) < first_hit - CTL_P + CTL_W + CTL_FRAME_SLACK) begin
            first = i;
            last = i;
          end
        end
      end else ctl_in_flight(flip, first, last);
      return;
    end
    if (entry.kind == CTL_NONE) return;
    mode = CTL_MAY_FLAG;
    ctl_in_flight(flip, first, last);
    if (ctl_trigger_check(entry)) begin
      if (first > last) first = ctl_last_taken_by(flip.cycle) + 1;
      last = ctl_last_taken_by(flip.cycle + (2 * CTL_P + CTL_COINC + CTL_SLACK) * CTL_FRAME);
    end else if (ctl_capture_writer(entry.name)) begin
      if (first > last) first = ctl_last_taken_by(flip.cycle) + 1;
      last = ctl_last_taken_by(flip.cycle + (CTL_POISON_FRAMES + CTL_P + CTL_COINC + CTL_SLACK) * CTL_FRAME);
    end else begin
      if (first > last) first = ctl_last_taken_by(flip.cycle) + 1;
      last = ctl_last_taken_by(flip.cycle) + 1;
      if (last >= ctl_trigger_cycle.size()) last = ctl_trigger_cycle.size() - 1;
    end
  endfunction

  function automatic string ctl_scope_text(int flip_index);
    int mode;
    int first;
    int last;
    ctl_scope(flip_index, mode, first, last);
    if (mode == CTL_EXACT) return "may change no record";
    if (first > last) return $sformatf("may make %s no record (no event held it)", ctl_mode_name[mode]);
    if (first == last)
      return $sformatf("may make %s trigger %0d (taken at cycle %0d, first hit at frame time %0d)",
                       ctl_mode_name[mode], first, ctl_trigger_cycle[first], ctl_first_hit(first));
    return $sformatf("may make %s triggers %0d to %0d (taken at cycles %0d to %0d)", ctl_mode_name[mode], first, last,
                     ctl_trigger_cycle[first], ctl_trigger_cycle[last]);
  endfunction

  // flips made before a record was checked while its own trigger, the one before or the one after was the
  // latest, listed with a failed record so that its case can be replayed
  function automatic void ctl_candidates(verdict_t verdict, ref int found[$]);
    found.delete();
    foreach (ctl_flips[f])
      if (ctl_flips[f].cycle < verdict.cycle && ctl_flips[f].trigger >= verdict.index - 1 &&
          ctl_flips[f].trigger <= verdict.index + 1)
        found.push_back(f);
  endfunction

  // the latest unprotected candidate, else the latest parity-checked one, else the latest
  function automatic int ctl_blame(int found[$]);
    int pick = -1;
    for (int rank = 0; rank < 3 && pick < 0; rank++)
      foreach (found[i]) begin
        int kind = ctl_registers[ctl_flips[found[i]].register_index].kind;
        if (rank == 2 || (rank == 0 && kind == CTL_NONE) || (rank == 1 && kind == CTL_PARITY)) pick = found[i];
      end
    return pick;
  endfunction

  // outcomes per protection kind over every segment, and the records no flip may have changed
  int ctl_tally[CTL_KINDS][5];
  int ctl_hangs = 0;
  int ctl_silent = 0;
  int ctl_unexplained = 0;
  int ctl_records = 0;
  // Equal to the model in every field it cares about. The model leaves the UE flags free in this test, but a UE
  // flag it did not expect comes with UNCLASSIFIED and class 15, which it does compare. An ABORTED record skips that
  // comparison, so it is never equal.
  function automatic bit ctl_quiet(verdict_t verdict);
    return verdict.differences == 0 && verdict.word < 0 && !verdict.flags[FLAG_ABORTED];
  endfunction

  function automatic string ctl_difference(verdict_t verdict);
    return verdict.word >= 0 ? $sformatf("descriptor word %0d expected %016h seen %016h", verdict.word,
                                         verdict.expected, verdict.seen) : verdict.first;
  endfunction

  // Each record is equal to the model, flagged (an accepted flag of the flipped register, with class 15 and
  // UNCLASSIFIED) or silently different. A record that is not equal must lie in the scope of a flip that allows
  // it: a data flip for any difference, a failed check for a flag. A data flip changes one record at most.
  function automatic void ctl_judge(int hung = -1);
    int outcome[int];
    int changed[int];
    int mode[int];
    int first[int];
    int last[int];
    logic [31:0] last_event = 0;
    bit have_last = 0;
    foreach (ctl_flips[f]) begin
      outcome[f] = CTL_UNSEEN;
      changed[f] = 0;
      ctl_scope(f, mode[f], first[f], last[f]);
    end
    if (hung >= 0) outcome[hung] = CTL_HUNG;

    for (int v = 0; v < u0.verdicts.size(); v++) begin
      verdict_t verdict = u0.verdicts[v];
      int found[$];
      int flip_index = -1;
      int result;
      string listed = "";
      check(!have_last || verdict.event_number > last_event,
            $sformatf("control: record of event %0d after event %0d", verdict.event_number, last_event));
      last_event = verdict.event_number;
      have_last = 1;
      ctl_records++;
      if (ctl_quiet(verdict)) continue;

      // the latest flip whose scope allows this record's outcome
      foreach (ctl_flips[f]) begin
        int flags = ctl_registers[ctl_flips[f].register_index].flags;
        bit flagged = (int'(verdict.flags) & flags) != 0 && verdict.flags[FLAG_UNCLASSIFIED] &&
                      verdict.class_id == 4'hF;
        if (ctl_flips[f].cycle < verdict.cycle && verdict.index >= first[f] && verdict.index <= last[f] &&
            (mode[f] == CTL_MAY_CHANGE || (mode[f] == CTL_MAY_FLAG && flagged)))
          flip_index = f;
      end
      if (flip_index >= 0) begin
        int flags = ctl_registers[ctl_flips[flip_index].register_index].flags;
        result = (int'(verdict.flags) & flags) != 0 && verdict.flags[FLAG_UNCLASSIFIED] && verdict.class_id == 4'hF ?
                 CTL_FLAGGED : CTL_SILENT;
        changed[flip_index]++;
        if (mode[flip_index] == CTL_MAY_CHANGE) begin
          ctl_data_diffs++;
          $display("data: trigger %0d (event %0d) differs after %s, which %s: %s", verdict.index,
                   verdict.event_number, ctl_describe(flip_index), ctl_scope_text(flip_index), ctl_difference(verdict));
          check(changed[flip_index] == 1,
                $sformatf("data: %s changed a second record, trigger %0d (event %0d): %s", ctl_describe(flip_index),
                          verdict.index, verdict.event_number, ctl_difference(verdict)));
        end
      end else begin
        ctl_candidates(verdict, found);
        flip_index = ctl_blame(found);
        result = CTL_SILENT;
        if (verdict.flags[FLAG_UNCLASSIFIED] && verdict.class_id == 4'hF && (int'(verdict.flags) & CTL_TREE) != 0)
          result = CTL_FLAGGED;
        else ctl_silent++;
        ctl_unexplained++;
        foreach (found[i]) listed = {listed, $sformatf("; %s, which %s", ctl_describe(found[i]), ctl_scope_text(found[i]))};
        check_fail($sformatf({"control: %s record of trigger %0d (event %0d) in seed %0d, checked at cycle %0d, ",
                              "flags %04h class %0d: %s; no flip may change it%s"},
                             result == CTL_FLAGGED ? "flagged" : "changed", verdict.index, verdict.event_number, seed,
                             verdict.cycle, verdict.flags, verdict.class_id, ctl_difference(verdict),
                             found.size() > 0 ? listed : "; no flip near it"));
      end
      if (flip_index >= 0 && (outcome[flip_index] == CTL_UNSEEN || result > outcome[flip_index]))
        outcome[flip_index] = result;
    end

    // a flip whose trigger has no record ends in a counted drop, which check_counters reconciles
    foreach (ctl_flips[f]) begin
      if (outcome[f] == CTL_UNSEEN && ctl_flips[f].trigger >= 0 && !u0.recorded.exists(ctl_flips[f].trigger))
        outcome[f] = CTL_DROPPED;
      else if (outcome[f] == CTL_UNSEEN) outcome[f] = CTL_EQUAL;
      ctl_tally[ctl_registers[ctl_flips[f].register_index].kind][outcome[f]]++;
    end
  endfunction

  function automatic void ctl_summary();
    int flips = 0;
    foreach (ctl_tally[k, o]) flips += ctl_tally[k][o];
    $display("control: %0d flips judged, outcome per protection kind", flips);
    $display("control:       kind  flips  equal  flagged  silent  dropped  hung");
    for (int k = 0; k < CTL_KINDS; k++)
      $display("control:   %8s %6d %6d %8d %7d %8d %5d", ctl_kind_name[k],
               ctl_tally[k][CTL_EQUAL] + ctl_tally[k][CTL_FLAGGED] + ctl_tally[k][CTL_SILENT] + ctl_tally[k][CTL_DROPPED] +
               ctl_tally[k][CTL_HUNG], ctl_tally[k][CTL_EQUAL], ctl_tally[k][CTL_FLAGGED], ctl_tally[k][CTL_SILENT],
               ctl_tally[k][CTL_DROPPED], ctl_tally[k][CTL_HUNG]);
  endfunction

  // The unit's cycle watchdog ends the run with $fatal, so the flips since the last record and the summary so far
  // are printed just before it would fire.

  task automatic ctl_watch_stall();
    while (ctl_running) begin
      @(posedge clk);
      if (u0.watchdog_armed && u0.cycle + 2000 > u0.progress_cycle + u0.watchdog_limit) begin
        $display("control: no record for %0d cycles at cycle %0d, flips since the last one:",
                 u0.cycle - u0.progress_cycle, u0.cycle);
        foreach (ctl_flips[f])
          if (ctl_flips[f].cycle + 20000 >= u0.progress_cycle) $display("control:   %s", ctl_describe(f));
        ctl_judge();
        ctl_summary();
        return;
      end
    end
  endtask

  // the block as the test runs it: W 256, P 128, hold-off 264 frames, a 16-tree bank and payload backpressure
  task automatic ctl_bring_up();
    bring_up(CTL_W, CTL_P, 16);
    u0.set_holdoff(264);
    u0.commit_ok();
    u0.observed_flags = CTL_UE | CRS_ABORTED_FLAG;
    u0.aborted_payload_exact = 0;
    u0.ue_samples_allowed = -1;
    u0.keep_verdicts = 1;
    u0.verdicts.delete();
    ctl_flips.delete();
    u_mem.aw_stall_percent = 55;
    u_mem.w_stall_percent = 80;
    u_mem.b_latency_max = 50;
    ctl_counts_start();
  endtask

  // End a segment: drain, reconcile the counters, judge its records and check TMR_FIX against its TMR flips
  int ctl_tmr_flips = 0;
  int ctl_tmr_fix = 0;
  int ctl_segments = 0;
  int ctl_ce = 0;
  int ctl_ue = 0;

  task automatic ctl_close_segment();
    logic [31:0] value;
    int tmr_flips = 0;
    int pulses = 0;
    foreach (ctl_flips[f]) begin
      string name = ctl_registers[ctl_flips[f].register_index].name;
      if (ctl_registers[ctl_flips[f].register_index].kind == CTL_TMR || ctl_twin(name)) tmr_flips++;
      else if (ctl_is_pulse(name) || ctl_counts_fix(name)) pulses++;
    end
    u0.wait_frames(CTL_SPACING);
    finish();
    ctl_judge();
    // a flipped correction pulse adds or loses one count, and so can a failed check of a span stage or the offset
    u0.read_ok(CNT_TMR_FIX, value);
    check(int'(value) >= tmr_flips - pulses && int'(value) <= tmr_flips + pulses,
          $sformatf("control: segment %0d: TMR_FIX %0d, expected one per flipped TMR copy, %0d, give or take %0d flipped correction pulses",
                    ctl_segments, value, tmr_flips, pulses));
    ctl_tmr_flips += tmr_flips;
    ctl_tmr_fix += int'(value);
    u0.read_ok(CNT_CE, value);
    ctl_ce += int'(value);
    u0.read_ok(CNT_UE, value);
    ctl_ue += int'(value);
    ctl_segments++;
  endtask

  // a record checked since the last look that differs without a flag: the block and model are reset, because an
  // upset of an unprotected pointer can spoil every later record
  int ctl_scanned = 0;

  function automatic bit ctl_spoilt();
    bit found = 0;
    for (; ctl_scanned < u0.verdicts.size(); ctl_scanned++) begin
      verdict_t verdict = u0.verdicts[ctl_scanned];
      if (!ctl_quiet(verdict) && !(verdict.flags[FLAG_UNCLASSIFIED] && verdict.class_id == 4'hF &&
                                   (int'(verdict.flags) & CTL_TREE) != 0))
        found = 1;
    end
    return found;
  endfunction

  // A hang: no record for CTL_HANG cycles. The flips since two event spacings before the last record are listed,
  // the earliest unprotected one among them is blamed, and the segment is judged without a drain.
  longint unsigned ctl_segment_start = 0;

  function automatic longint unsigned ctl_last_record();
    return u0.verdicts.size() > 0 ? u0.verdicts[u0.verdicts.size() - 1].cycle : ctl_segment_start;
  endfunction

  function automatic void ctl_hang();
    longint unsigned since = ctl_last_record();
    int found[$];
    int blamed = -1;
    string listed = "";
    since = since > 32 * CTL_SPACING ? since - 32 * CTL_SPACING : 0;
    foreach (ctl_flips[f]) if (ctl_flips[f].cycle >= since) found.push_back(f);
    foreach (found[i])
      if (blamed < 0 && ctl_registers[ctl_flips[found[i]].register_index].kind == CTL_NONE) blamed = found[i];
    if (blamed < 0 && found.size() > 0) blamed = found[0];
    foreach (found[i]) if (found[i] != blamed) listed = {listed, "; also ", ctl_describe(found[i])};
    ctl_hangs++;
    check_fail($sformatf("control: hang, no record from cycle %0d to %0d: flip %s%s", ctl_last_record(), u0.cycle,
                         ctl_describe(blamed), listed));
    ctl_judge(blamed);
    ctl_segments++;
  endfunction

  // +events sets the number of events (200 by default), +trigger adds the trigger's registers to the draw and
  // +counter_trace prints the counter differences per event
  task automatic test_control();
    ctl_run(0);
  endtask

  // data registers, one flip per event: no hang, and every record but the one of the event that held the data equal
  // to the model
  task automatic test_control_data();
    ctl_run(1);
    $display("data: %0d records of flipped events differ from the model", ctl_data_diffs);
  endtask

  task automatic ctl_run(bit data);
    int events = 200;
    bit with_trigger = $test$plusargs("trigger");
    int counts[CTL_KINDS];
    longint unsigned onset;
    longint unsigned onset_cycle;
    longint unsigned spacing_cycles = 16 * CTL_SPACING;
    string forced;
    void'($value$plusargs("events=%d", events));
    ctl_counts = $test$plusargs("counter_trace");

    ctl_data_mode = data;
    ctl_data_exact = $test$plusargs("exact");
    ctl_build(with_trigger, data);
    foreach (ctl_registers[r]) counts[ctl_registers[r].kind]++;
    $display("control: %0d events, %0d registers drawn (%0d none, %0d TMR words, %0d with check bits, %0d parity, %0d compared)",
             events, ctl_registers.size(), counts[CTL_NONE], counts[CTL_TMR], counts[CTL_SECDED], counts[CTL_PARITY],
             counts[CTL_COMPARED]);
    check(data || counts[CTL_TMR] > 0, "control: no TMR copy registered itself");
    check(ctl_registers.size() > 0, "control: the table has no register to draw");
    if ($value$plusargs("register=%s", forced)) begin
      foreach (ctl_registers[r]) if (ctl_registers[r].name == forced) ctl_forced = r;
      check(ctl_forced >= 0, $sformatf("control: +register=%s names no register of the table", forced));
    end

    ctl_bring_up();
    ctl_segment_start = u0.cycle;
    hwm_cycles = 0;
    ctl_running = 1;
    fork
      ctl_watch_stall();
    join_none

    // one impact per event, the flip at a random cycle between its onset and the next
    onset = u0.u_adc.frame + CTL_LEAD;
    for (int e = 1; e <= events; e++) begin
      longint unsigned flip_cycle;
      u0.u_adc.add_impact(onset, 1500.0 + $urandom_range(3500), $urandom_range(15), 1 + $urandom_range(4),
                          8.0 + $urandom_range(12), 4.0 + $urandom_range(10));
      while (u0.u_adc.frame < onset) @(posedge clk);
      onset_cycle = u0.cycle;
      ctl_counts_show(e);
      flip_cycle = onset_cycle + $urandom_range(int'(spacing_cycles) - 2);
      while (u0.cycle < flip_cycle) @(posedge clk);
      ctl_flip(e);
      onset += longint'(CTL_SPACING);
      while (u0.u_adc.frame + 2 < onset) @(posedge clk);
      if (u0.cycle > ctl_last_record() + CTL_HANG) begin
        $display("control: no record for %0d cycles after event %0d, segment %0d ends and the block is reset",
                 CTL_HANG, e, ctl_segments);
        ctl_hang();
        ctl_bring_up();
        ctl_segment_start = u0.cycle;
        ctl_scanned = 0;
        onset = u0.u_adc.frame + CTL_LEAD;
      end else if (!data && ctl_spoilt() && e < events) begin
        $display("control: a record differs without a flag after event %0d, segment %0d ends and the block is reset",
                 e, ctl_segments);
        ctl_close_segment();
        ctl_bring_up();
        ctl_segment_start = u0.cycle;
        ctl_scanned = 0;
        onset = u0.u_adc.frame + CTL_LEAD;
      end
    end
    ctl_close_segment();
    ctl_running = 0;
    u0.keep_verdicts = 0;

    ctl_summary();
    $display("control: %0d segments, %0d records judged, %0d outside every flip's scope (%0d of them unflagged), %0d hangs",
             ctl_segments, ctl_records, ctl_unexplained, ctl_silent, ctl_hangs);
    $display("control: TMR_FIX %0d in all for %0d flipped TMR copies, CE %0d and UE %0d in all", ctl_tmr_fix,
             ctl_tmr_flips, ctl_ce, ctl_ue);
    $display("control: %0d cycles above the high-water mark, cycle watchdog of %0d cycles never fired", hwm_cycles,
             u0.watchdog_limit);
    check(ctl_records >= events / 2, $sformatf("control: %0d records for %0d events", ctl_records, events));
    check(ctl_ue >= ctl_tally[CTL_PARITY][CTL_FLAGGED],
          $sformatf("control: %0d parity flips gave a flagged record, UE counted only %0d", ctl_tally[CTL_PARITY][CTL_FLAGGED],
                    ctl_ue));
    check(hwm_cycles > 0, "control: the payload FIFO never passed its high-water mark, so no backpressure");
    check(`CTL_UNCOVERED == 0,
          $sformatf("control: %0d flops of the elaborated design are named by no row of the register table (listed at its end)",
                    `CTL_UNCOVERED));
  endtask

  // Compared trigger settings flipped at the lowest P a commit can apply, each in three trigger states: a first
  // candidate open, a retrigger candidate open in a hold-off, and a hold-off with no candidate, followed by a
  // second impact that would have been a retrigger. P = 0 is outside WINDOW's range and must be refused.
  localparam int TRIG_SPACING = 700;
  localparam int TRIG_QUIET = 90;
  string trig_case_name[3] = '{"candidate open", "retrigger candidate open", "hold-off without a candidate"};

  function automatic bit trig_case_met(int case_index, int state);
    case (case_index)
      0: return state[0] && !state[1] && !state[2];
      1: return state[1];
      default: return state[2] && !state[0];
    endcase
  endfunction

  // The model counts at the ADC port and the block about 27 cycles later, so a count that moved in the model
  // around the read may be seen either way.
  task automatic trig_counter_check(logic [17:0] address, string name, string where);
    int earlier;
    int later;
    logic [31:0] seen;
    void'(crs_model_reg_read(u0.model, int'(address), earlier));
    repeat (64) @(posedge clk);
    u0.read_ok(address, seen);
    void'(crs_model_reg_read(u0.model, int'(address), later));
    check(int'(seen) == earlier || (earlier != later && int'(seen) >= earlier && int'(seen) <= later),
          $sformatf("trig_pmin: %s after %s: expected %0d from the model%s, seen %0d", name, where, earlier,
                    earlier != later ? $sformatf(" (%0d by the read)", later) : "", seen));
  endtask

  task automatic test_control_trig_pmin();
    int compared[$];
    bit refused;
    logic [31:0] value;
    longint unsigned onset;
    int cases = 0;

    ctl_build(1, 0);
    foreach (ctl_registers[r])
      if (ctl_registers[r].scope == CTL_TRIGGER && ctl_registers[r].kind == CTL_COMPARED &&
          !ctl_lane(ctl_registers[r].name))
        compared.push_back(r);
    check(compared.size() == 6, $sformatf("trig_pmin: %0d compared settings in the table, expected 6", compared.size()));

    ctl_bring_up();
    u0.set_window(CTL_W, 0);
    u0.commit(refused);
    check(refused, "trig_pmin: a commit of P = 0 was applied, expected refused (P 128 to 1024)");
    u0.read_check(REG_COMMIT, "COMMIT");
    u0.set_window(CTL_W, CTL_P);
    u0.commit_ok();
    pop_errlog();
    errlog_entries.delete();

    ctl_segment_start = u0.cycle;
    hwm_cycles = 0;
    ctl_running = 1;
    fork
      ctl_watch_stall();
    join_none

    onset = u0.u_adc.frame + CTL_LEAD;
    foreach (compared[i]) begin
      ctl_forced = compared[i];
      for (int c = 0; c < 3; c++) begin
        string where = $sformatf("%s with %s", ctl_registers[compared[i]].name, trig_case_name[c]);
        int state = 0;
        bit met = 0;
        longint unsigned give_up = onset + (c == 2 ? 200 : 120);
        longint unsigned earliest = onset + (c == 2 ? TRIG_QUIET : 0);
        int ue_before;

        u0.read_ok(CNT_UE, value);
        ue_before = int'(value);
        u0.u_adc.add_impact(onset, 4000.0, $urandom_range(15), c == 0 ? 4 : 1, c == 1 ? 25.0 : 6.0, 6.0);
        while (u0.u_adc.frame < earliest) @(posedge clk);
        while (!met && u0.u_adc.frame < give_up) begin
          @(negedge clk);
          state = crs_model_trigger_state_now(u0.model);
          met = trig_case_met(c, state);
        end
        check(met, $sformatf("trig_pmin: %s never came about by frame %0d", where, give_up));
        if (met) begin
          longint unsigned flip_frame = u0.u_adc.frame;
          // the control test flips just after a rising edge, where the model's cycle count is that of the flip
          @(posedge clk);
          ctl_flip(cases);
          cases++;
          $display("trig_pmin: %s, model state %0h, frame %0d", where, state, flip_frame);
          // a candidate that opens after the P frames inside the ended hold-off
          if (c == 2) u0.u_adc.add_impact(flip_frame + CTL_P + 16, 3000.0, $urandom_range(15), 1, 6.0, 6.0);
        end

        onset += longint'(TRIG_SPACING);
        while (u0.u_adc.frame + 40 < onset) @(posedge clk);
        trig_counter_check(CNT_RETRIGGERS, "RETRIGGERS", where);
        trig_counter_check(CNT_CAND_EXPIRED, "CAND_EXPIRED", where);
        u0.read_ok(CNT_UE, value);
        check(int'(value) - ue_before == 1,
              $sformatf("trig_pmin: UE grew by %0d after %s, expected 1", int'(value) - ue_before, where));
        pop_errlog();
        check(errlog_entries.size() == 1 && errlog_entries[0].memory == 23 && errlog_entries[0].address == 0 &&
              errlog_entries[0].uncorrectable,
              $sformatf("trig_pmin: %0d log entries after %s, expected one uncorrectable entry of ID 23, address 0%s",
                        errlog_entries.size(), where,
                        errlog_entries.size() > 0 ? $sformatf(", first ID %0d address %0d UE %0d",
                                                              errlog_entries[0].memory, errlog_entries[0].address,
                                                              errlog_entries[0].uncorrectable) : ""));
        errlog_entries.delete();
      end
    end
    ctl_close_segment();
    ctl_running = 0;
    u0.keep_verdicts = 0;

    ctl_summary();
    $display("trig_pmin: %0d flips, %0d records judged, %0d outside every flip's scope (%0d of them unflagged)",
             cases, ctl_records, ctl_unexplained, ctl_silent);
    check(cases == 3 * compared.size(), $sformatf("trig_pmin: %0d of %0d cases run", cases, 3 * compared.size()));
    check(ctl_records >= compared.size(), $sformatf("trig_pmin: %0d records for %0d cases", ctl_records, cases));
  endtask

  `define CRS_CONTROL_TESTS `CRS_TEST(control) `CRS_TEST(control_data) `CRS_TEST(control_trig_pmin) `CRS_GUARD_TESTS

  `define CRS_CONTROL_NAMES {"control control_data control_trig_pmin ", `CRS_GUARD_NAMES}
