`timescale 1ns / 1ps
`include "crs_defs.vh"

module tb_rice;

  import "DPI-C" function void rice_ref_begin(input int buffer);
  import "DPI-C" function int rice_ref_k(
    input int buffer,
    input int channel,
    input int band
  );
  import "DPI-C" function void rice_ref_code(
    input int buffer,
    input int channel,
    input int band,
    input int value
  );
  import "DPI-C" function int rice_ref_end(input int buffer);
  import "DPI-C" function int rice_ref_bits(input int buffer);
  import "DPI-C" function longint rice_ref_word(
    input int buffer,
    input int index
  );
  import "DPI-C" function void rice_seen_word(
    input int buffer,
    input longint word
  );
  import "DPI-C" function int rice_decode_errors(input int buffer);

  localparam int WATCHDOG_CYCLES = 5000;
  localparam int MAX_COEFS = 8192;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic coef_valid = 1'b0;
  logic [3:0] coef_channel = '0;
  logic [2:0] coef_band = '0;
  logic [15:0] coef_data = '0;
  logic coef_first = 1'b0;
  logic coef_last = 1'b0;
  logic sched_first = 1'b0;
  logic sched_last = 1'b0;
  logic guard_fix;
  logic event_clear = 1'b0;
  logic ctl_abort;
  logic coef_ue = 1'b0;

  logic init_busy;
  logic pay_valid;
  logic [63:0] pay_data;
  logic pay_last;
  logic pay_ue;
  logic rice_idle;
  logic err_valid;
  logic err_ue;
  logic [5:0] err_mem;
  logic [15:0] err_addr;
  logic [2:0] err_ce_count;
  logic [2:0] err_ue_count;
  logic err_lost;

  crs_rice u_rice (
      .clk(clk),
      .rst_n(rst_n),
      .coef_valid(coef_valid),
      .coef_channel(coef_channel),
      .coef_band(coef_band),
      .coef_data(coef_data),
      .coef_first(coef_first),
      .coef_last(coef_last),
      .coef_ue(coef_ue),
      .slot_first(sched_first),
      .slot_last(sched_last),
      .scrub_en(1'b1),
      .scrub_tick(1'b1),
      .event_clear(event_clear),
      .init_busy(init_busy),
      .pay_valid(pay_valid),
      .pay_data(pay_data),
      .pay_last(pay_last),
      .pay_ue(pay_ue),
      .rice_idle(rice_idle),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost),
      .ctl_abort(ctl_abort),
      .tmr_fix(guard_fix)
  );

  // the coder's end guard: the last coefficient of an event withheld, or stray bits left in the
  // packer between events, each to be ended within the guard's 255 cycles
  bit guard_mode = 1'b0;
  bit lose_last = 1'b0;
  int guard_expected_addr[$];
  int guard_reports = 0;
  int guard_closes = 0;
  int guard_strays = 0;
  int guard_fixes = 0;

  always @(posedge clk) if (rst_n && guard_fix) guard_fixes++;

  int seed = 1;
  int errors = 0;
  int checks = 0;
  int events_started = 0;
  int events_done = 0;
  int expected_words[2];
  bit expected_ue[2];
  string event_name[2];
  int check_buffer = 0;
  int check_index = 0;
  int idle_cycles = 0;

  // upsets: 0 none, 1 single-bit flips, 2 double-bit flips, 3 one staging register upset per event,
  // of one or two bits in one flag group or in the packer entry
  int upset_mode = 0;
  int upsets = 0;
  int ce_reports = 0;
  int ue_reports = 0;
  int event_mismatches = 0;
  int flagged_events = 0;
  bit running = 1'b0;

  // stimulus coverage
  int k_seen[16];
  int q15_count = 0;
  int q16_count = 0;
  int q_above_count = 0;
  int full_scale_count = 0;
  int zero_run_count = 0;
  int same_context_count = 0;

  // event under construction
  int event_channel[MAX_COEFS];
  int event_band[MAX_COEFS];
  int event_value[MAX_COEFS];
  int event_size;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return rand_range(0, 99) < percent;
  endfunction

  function automatic int unzigzag(int u);
    return (u % 2 != 0) ? -((u + 1) / 2) : u / 2;
  endfunction

  localparam int MODE_SCHEDULE = 0;
  localparam int MODE_EVERY_K = 1;
  localparam int MODE_ESCAPE = 2;
  localparam int MODE_ZEROS = 3;
  localparam int MODE_FULL_SCALE = 4;
  localparam int MODE_SAME_CONTEXT = 5;
  localparam int MODES = 6;

  function automatic string mode_name(int mode);
    case (mode)
      MODE_SCHEDULE: return "schedule";
      MODE_EVERY_K: return "every_k";
      MODE_ESCAPE: return "escape";
      MODE_ZEROS: return "zeros";
      MODE_FULL_SCALE: return "full_scale";
      default: return "same_context";
    endcase
  endfunction

  // one coefficient, coded by the reference as it is drawn so that k is known
  task automatic add_coef(int buffer, int channel, int band, int value);
    int k;
    int u;
    k = rice_ref_k(buffer, channel, band);
    k_seen[k]++;
    u = (value >= 0) ? 2 * value : -2 * value - 1;
    if ((u >> k) == 15) q15_count++;
    if ((u >> k) == 16) q16_count++;
    if ((u >> k) > 16) q_above_count++;
    if (value == 32767 || value == -32768) full_scale_count++;
    if (event_size > 0 && event_channel[event_size-1] == channel &&
        event_band[event_size-1] == band)
      same_context_count++;
    rice_ref_code(buffer, channel, band, value);
    event_channel[event_size] = channel;
    event_band[event_size] = band;
    event_value[event_size] = value;
    event_size++;
  endtask

  task automatic build_event(int buffer, int mode, int size);
    int channel;
    int band;
    int k;
    int q;
    int u;
    int scale;
    int run;
    event_size = 0;
    rice_ref_begin(buffer);
    while (event_size < size) begin
      case (mode)
        MODE_SCHEDULE: begin
          channel = event_size % 16;
          band = rand_range(0, 5);
          scale = rand_range(0, 15);
          add_coef(buffer, channel, band, rand_range(-(1 << scale), (1 << scale) - 1));
        end
        MODE_EVERY_K: begin
          // context i is driven towards k = i by values near 2^i
          channel = event_size % 16;
          band = (event_size / 1024) % 6;
          scale = channel;
          u = rand_range(1 << scale, (1 << (scale + 1)) - 1);
          if (u > 65535) u = 65535;
          add_coef(buffer, channel, band, unzigzag(u));
        end
        MODE_ESCAPE: begin
          channel = rand_range(0, 15);
          band = rand_range(0, 5);
          k = rice_ref_k(buffer, channel, band);
          case (rand_range(
              0, 4
          ))
            0: q = 15;
            1: q = 16;
            2: q = 17;
            3: q = rand_range(18, 40);
            default: q = rand_range(0, 14);
          endcase
          u = (q << k) | rand_range(0, (1 << k) - 1);
          if (u > 65535) u = 65535;
          add_coef(buffer, channel, band, unzigzag(u));
        end
        MODE_ZEROS: begin
          channel = rand_range(0, 15);
          band = rand_range(0, 5);
          run = rand_range(1, 80);
          zero_run_count++;
          for (int i = 0; i < run && event_size < size; i++) add_coef(buffer, channel, band, 0);
        end
        MODE_FULL_SCALE: begin
          channel = rand_range(0, 15);
          band = rand_range(0, 5);
          case (rand_range(
              0, 3
          ))
            0: add_coef(buffer, channel, band, 32767);
            1: add_coef(buffer, channel, band, -32768);
            2: add_coef(buffer, channel, band, rand_range(-32768, 32767));
            default: add_coef(buffer, channel, band, rand_range(-3, 3));
          endcase
        end
        default: begin
          channel = rand_range(0, 1);
          band = 5 * rand_range(0, 1);
          scale = rand_range(0, 15);
          add_coef(buffer, channel, band, rand_range(-(1 << scale), (1 << scale) - 1));
        end
      endcase
    end
  endtask

  // reset in mid-traffic: the events in flight are abandoned and the bookkeeping restarts
  int reset_index = -1;
  int resets = 0;
  bit reset_past = 1'b0;

  task automatic block_reset();
    sched_first <= 1'b0;
    sched_last <= 1'b0;
    coef_valid <= 1'b0;
    coef_first <= 1'b0;
    coef_last <= 1'b0;
    coef_ue <= 1'b0;
    rst_n <= 1'b0;
    repeat (rand_range(1, 6)) @(posedge clk);
    events_started = 0;
    events_done = 0;
    check_buffer = 0;
    check_index = 0;
    event_mismatches = 0;
    resets++;
    rst_n <= 1'b1;
    @(posedge clk);
    while (init_busy) @(posedge clk);
  endtask

  // Event clear in mid-event: the coefficient stream stops as the cleared 5/3 engine's would,
  // the event is dropped, and from the cycle after the clear the coder gives no payload word and
  // stays idle until the next event, which must be exact.
  int clear_index = -1;
  int clears = 0;
  int events_after_clear = 0;

  task automatic block_clear();
    sched_first <= 1'b0;
    sched_last <= 1'b0;
    coef_valid <= 1'b0;
    coef_first <= 1'b0;
    coef_last <= 1'b0;
    coef_ue <= 1'b0;
    event_clear <= 1'b1;
    @(posedge clk);
    event_clear <= 1'b0;
    @(negedge clk);
    events_done = events_started;
    check_buffer = events_started % 2;
    check_index = 0;
    event_mismatches = 0;
    clears++;
    repeat (32) begin
      checks++;
      if (pay_valid || !rice_idle || err_valid) begin
        $error("coder active after an event clear: pay %0d idle %0d err %0d", pay_valid, rice_idle,
               err_valid);
        errors++;
      end
      @(negedge clk);
    end
  endtask

  // no control check may fail without an upset of its registers
  always @(posedge clk) begin
    if (rst_n && ctl_abort) begin
      $error("ctl_abort without a control upset");
      errors++;
    end
  end

  // every output is quiet from the first cycle of a reset
  always @(posedge clk) begin
    reset_past <= !rst_n;
    if (!rst_n && reset_past) begin
      checks++;
      if (pay_valid || err_valid) begin
        $error("output active in reset: pay %0d err %0d", pay_valid, err_valid);
        errors++;
      end
    end
  end

  // Staging upsets. The design description corrects one flipped bit of a flag group or of the
  // packer entry and counts it once in CE, and counts two flipped bits once in UE and flags the
  // event. Both are logged with CRS_MEM_STG_RICE_FLAGS (address: the group of eight flags) or
  // CRS_MEM_STG_RICE_PACK (address 0) and the UE bit of the case.
  int stage_index = -1;
  int stage_kind = 0;
  bit stage_double = 1'b0;
  int stage_flips = 0;
  int ue_total = 0;
  int ce_total = 0;
  int lost_total = 0;
  int expected_ue_total = 0;
  int expected_ce_total = 0;
  int expected_mem[$];
  int expected_addr[$];
  bit expected_err_ue[$];
  bit exact[2] = '{1'b1, 1'b1};

  always @(posedge clk) begin
    if (rst_n) begin
      ue_total <= ue_total + int'(err_ue_count);
      ce_total <= ce_total + int'(err_ce_count);
      lost_total <= lost_total + int'(err_lost);
    end
  end

  // one bit of a flag group's code word: 8 flags, then 5 check bits
  task automatic flip_flag_code(int group, int position);
    if (position < 8) u_rice.written_reg[group*8+position] = ~u_rice.written_reg[group*8+position];
    else u_rice.written_check_reg[group*5+position-8] = ~u_rice.written_check_reg[group*5+position-8];
  endtask

  // one bit of the packer entry's code word: 64 buffer bits, 6 count bits, then 8 check bits
  task automatic flip_held_code(int position);
    if (position < 64) u_rice.u_pack.buffer_reg[position] = ~u_rice.u_pack.buffer_reg[position];
    else if (position < 70) u_rice.u_pack.fill_reg[position-64] = ~u_rice.u_pack.fill_reg[position-64];
    else u_rice.u_pack.held_check_reg[position-70] = ~u_rice.u_pack.held_check_reg[position-70];
  endtask

  // A flag group is flipped in one bit one cycle before the next coefficient, whose own flag is
  // the first bit in half of the cases, so that its context read depends on the correction. Two
  // bits take the group of the last coefficient's flag, which stage 3 sets before the next check.
  task automatic flip_stage(int kind, bit double, int flag = -1);
    int group;
    int first;
    int second;
    @(negedge clk);
    if (kind == 0) begin
      if (flag >= 0 && (double || chance(50))) begin
        group = flag / 8;
        first = flag % 8;
      end else begin
        group = rand_range(0, 15);
        first = rand_range(0, 12);
      end
      second = (first + rand_range(1, 12)) % 13;
      flip_flag_code(group, first);
      if (double) flip_flag_code(group, second);
      expected_mem.push_back(`CRS_MEM_STG_RICE_FLAGS);
      expected_addr.push_back(group);
    end else begin
      first  = rand_range(0, 77);
      second = (first + rand_range(1, 77)) % 78;
      flip_held_code(first);
      if (double) flip_held_code(second);
      expected_mem.push_back(`CRS_MEM_STG_RICE_PACK);
      expected_addr.push_back(0);
    end
    expected_err_ue.push_back(double);
    if (double) expected_ue_total++;
    else expected_ce_total++;
    stage_flips++;
  endtask

  task automatic run_event(int mode, int size, int gap_percent, bit inject_ue);
    int buffer;
    int ue_index;
    buffer = events_started % 2;
    while (events_done + 1 < events_started) @(posedge clk);
    build_event(buffer, mode, size);
    expected_words[buffer] = rice_ref_end(buffer);
    expected_ue[buffer] = inject_ue || (stage_index >= 0 && stage_double);
    exact[buffer] = (upset_mode < 2 || (upset_mode == 3 && !stage_double)) && !lose_last;
    if (lose_last) expected_ue[buffer] = 1'b1;
    event_name[buffer] = $sformatf(
        "event %0d mode=%s size=%0d gaps=%0d%% bits=%0d",
        events_started,
        mode_name(
            mode
        ),
        event_size,
        gap_percent,
        rice_ref_bits(
            buffer
        )
    );
    events_started++;
    ue_index = rand_range(0, event_size - 1);
    for (int i = 0; i < event_size; i++) begin
      if (i == reset_index) begin
        reset_index = -1;
        block_reset();
        return;
      end
      if (i == clear_index) begin
        clear_index = -1;
        block_clear();
        return;
      end
      // Fields other than valid are random in a gap. A flag group flipped in one bit is checked by
      // the next coefficient without a gap, before a flag write could overwrite it, and one flipped
      // in two bits waits four cycles, so that its flag is set first.
      if (stage_index >= 0 && i == stage_index + 1 && stage_kind == 0 && stage_double) begin
        coef_valid <= 1'b0;
        repeat (4) @(posedge clk);
      end
      while (!(stage_index >= 0 && i == stage_index + 1) && chance(
          gap_percent
      )) begin
        coef_valid <= 1'b0;
        sched_first <= 1'b0;
        sched_last <= 1'b0;
        coef_first <= 1'($urandom);
        coef_last <= 1'($urandom);
        coef_ue <= 1'($urandom);
        coef_data <= 16'($urandom);
        @(posedge clk);
      end
      coef_valid <= 1'b1;
      coef_channel <= 4'(event_channel[i]);
      coef_band <= 3'(event_band[i]);
      coef_data <= 16'(event_value[i]);
      coef_first <= (i == 0);
      coef_last <= (i == event_size - 1) && !lose_last;
      sched_first <= (i == 0);
      sched_last <= (i == event_size - 1);
      coef_ue <= inject_ue && i == ue_index;
      @(posedge clk);
      if (i == stage_index && stage_double)
        flip_stage(stage_kind, stage_double, 16 * event_band[i] + event_channel[i]);
      else if (i == stage_index)
        flip_stage(stage_kind, stage_double, 16 * event_band[i+1] + event_channel[i+1]);
    end
    stage_index = -1;
    lose_last = 1'b0;
    sched_first <= 1'b0;
    sched_last <= 1'b0;
    coef_valid <= 1'b0;
    coef_first <= 1'b0;
    coef_last  <= 1'b0;
    coef_ue    <= 1'b0;
    // the next event's first coefficient comes at least three cycles after this last one
    repeat (2) @(posedge clk);
  endtask

  // payload check
  always @(posedge clk) begin
    longint expected;
    int decode_errors;
    if (!rst_n) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= (pay_valid || coef_valid) ? 0 : idle_cycles + 1;
      if (pay_valid) begin
        if (events_done >= events_started) begin
          $error("payload word %h with no event pending", pay_data);
          errors++;
        end else begin
          expected = rice_ref_word(check_buffer, check_index);
          rice_seen_word(check_buffer, longint'(pay_data));
          checks++;
          if (check_index >= expected_words[check_buffer] || expected != longint'(pay_data) ||
              pay_last != (check_index == expected_words[check_buffer] - 1)) begin
            event_mismatches++;
            if (exact[check_buffer]) begin
              $error("%s word %0d of %0d: expected %h last %0d, seen %h last %0d",
                     event_name[check_buffer], check_index, expected_words[check_buffer], expected,
                     check_index == expected_words[check_buffer] - 1, pay_data, pay_last);
              errors++;
            end
          end
          if (!expected_ue[check_buffer] && pay_ue && exact[check_buffer]) begin
            $error("%s word %0d: pay_ue without an error", event_name[check_buffer], check_index);
            errors++;
          end
          if (pay_last) begin
            checks++;
            if (expected_ue[check_buffer] && !pay_ue) begin
              $error("%s: coef_ue was given but the last word has no pay_ue",
                     event_name[check_buffer]);
              errors++;
            end
            decode_errors = rice_decode_errors(check_buffer);
            checks++;
            if (decode_errors != 0 && exact[check_buffer]) begin
              $error("%s: decoder rebuilt the stream with %0d errors", event_name[check_buffer],
                     decode_errors);
              errors++;
            end
            // after a double flip a wrong payload must carry pay_ue on its last word
            if (upset_mode >= 2 && (event_mismatches != 0 || decode_errors != 0) && !pay_ue) begin
              $error("%s: %0d words differ and the last word has no pay_ue",
                     event_name[check_buffer], event_mismatches);
              errors++;
            end
            if (event_mismatches != 0 && pay_ue) flagged_events++;
            event_mismatches = 0;
            check_buffer = 1 - check_buffer;
            check_index = 0;
            events_done++;
            if (clears != 0) events_after_clear++;
          end else begin
            check_index++;
          end
        end
      end
      if (err_valid) begin
        checks++;
        if (guard_mode) begin
          guard_reports++;
          if (guard_expected_addr.size() == 0 || err_mem != `CRS_MEM_RICE_GUARD || !err_ue ||
              int'(err_addr) != guard_expected_addr[0]) begin
            $error("guard report memory %0d address %0d ue %0d, expected memory %0d address %0d",
                   err_mem, err_addr, err_ue, `CRS_MEM_RICE_GUARD,
                   guard_expected_addr.size() ? guard_expected_addr[0] : -1);
            errors++;
          end
          if (guard_expected_addr.size() != 0) void'(guard_expected_addr.pop_front());
        end else if (upset_mode == 0) begin
          $error("error report from memory %0d address %0d without an injected upset", err_mem,
                 err_addr);
          errors++;
        end else if (upset_mode == 3) begin
          if (expected_mem.size() == 0 || err_ue != expected_err_ue[0] ||
              int'(err_mem) != expected_mem[0] || int'(err_addr) != expected_addr[0]) begin
            $error("staging report memory %0d address %0d ue %0d, expected %0d address %0d ue %0d",
                   err_mem, err_addr, err_ue, expected_mem.size() ? expected_mem[0] : -1,
                   expected_addr.size() ? expected_addr[0] : -1,
                   expected_err_ue.size() ? int'(expected_err_ue[0]) : -1);
            errors++;
          end
          if (expected_mem.size() != 0) begin
            void'(expected_mem.pop_front());
            void'(expected_addr.pop_front());
            void'(expected_err_ue.pop_front());
          end
        end else if (err_mem != `CRS_MEM_RICE || err_addr > 16'd95 ||
                     (err_ue && upset_mode == 1)) begin
          $error("error report memory %0d address %0d ue %0d does not fit the upsets", err_mem,
                 err_addr, err_ue);
          errors++;
        end
        if (err_ue) ue_reports++;
        else ce_reports++;
      end
      if (idle_cycles > WATCHDOG_CYCLES && events_done < events_started) begin
        $fatal(1, "watchdog: no payload for %0d cycles, %0d of %0d events done (idle %0d, guard %b)",
               idle_cycles, events_done, events_started, rice_idle, u_rice.u_guard.value);
      end
    end
  end

  // a word flipped once is not flipped again until it has been rewritten, so single-bit
  // upsets never add up to a double
  bit [95:0] flipped = '0;
  always @(posedge clk) begin
    if (u_rice.u_context.ram_wr_en) flipped[u_rice.u_context.ram_wr_addr] <= 1'b0;
  end

  // bit flips in the context array while events run
  initial begin
    int word;
    int first_bit;
    int second_bit;
    wait (rst_n);
    forever begin
      repeat (rand_range(100, 1500)) @(posedge clk);
      word = rand_range(0, 95);
      if ((upset_mode == 1 || upset_mode == 2) && running && !flipped[word]) begin
        flipped[word] = 1'b1;
        first_bit = rand_range(0, 36);
        u_rice.u_context.g_flop.u_ram.u_upset.flip_bit(word, first_bit);
        if (upset_mode == 2) begin
          second_bit = (first_bit + rand_range(1, 36)) % 37;
          u_rice.u_context.g_flop.u_ram.u_upset.flip_bit(word, second_bit);
        end
        upsets++;
      end
    end
  end

  task automatic coverage_check(string name, int count);
    checks++;
    if (count == 0) begin
      $error("stimulus never reached %s", name);
      errors++;
    end
  endtask

  initial begin
    int events;
    int mode;
    int size;
    int gaps;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("events=%d", events)) events = 40;
    if (!$value$plusargs("upset=%d", upset_mode)) upset_mode = 0;
    guard_mode = $test$plusargs("guard");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (init_busy) @(posedge clk);
    running = 1'b1;

    // directed: each mode once at full rate
    for (int mode = 0; mode < MODES; mode++) run_event(mode, 3000, 0, 0);
    run_event(MODE_ZEROS, 1, 0, 0);
    run_event(MODE_FULL_SCALE, 2, 0, 1);

    for (int i = 0; i < events; i++) begin
      if ($test$plusargs("reset_mid") && i % 4 == 1) reset_index = rand_range(0, 400);
      if ($test$plusargs("clear_mid") && i % 2 == 1) clear_index = rand_range(0, 400);
      mode = rand_range(0, MODES - 1);
      size = rand_range(1, 4000);
      gaps = chance(50) ? 0 : rand_range(1, 60);
      // flags and packer flipped in the middle of an event, or the packer between events, where
      // two bits flag the next event
      if (upset_mode == 3) begin
        if (size < 4) size = 4;
        stage_kind = i % 3;
        stage_double = (i % 6) >= 3;
        if (stage_kind == 2) begin
          while (events_done < events_started || !rice_idle) @(posedge clk);
          flip_stage(1, stage_double);
          stage_index = size;
        end else begin
          stage_index = size / 2;
        end
      end
      if (guard_mode && i % 4 == 1) begin
        lose_last = 1'b1;
        guard_expected_addr.push_back(0);
        guard_closes++;
      end
      if (guard_mode && i % 4 == 3) begin
        // One code of five bits enters the packer with no event open. The control parity bits
        // are set to match, as for an upset of two bits that the control check cannot see.
        while (events_done < events_started || !rice_idle) @(posedge clk);
        @(negedge clk);
        u_rice.s4_code_valid_reg = 1'b1;
        u_rice.s4_length_reg = 6'd5;
        u_rice.s4_first_reg = 1'b0;
        u_rice.s4_last_reg = 1'b0;
        u_rice.valid_parity_reg = ~u_rice.valid_parity_reg;
        u_rice.s4_parity_reg = ^{u_rice.s4_addr_reg, u_rice.s4_epoch_reg};
        guard_expected_addr.push_back(1);
        guard_strays++;
        repeat (2) @(posedge clk);
        repeat (300) begin
          if (rice_idle) break;
          @(posedge clk);
        end
        checks++;
        if (!rice_idle) begin
          $error("stray packer bits not dropped within 300 cycles");
          errors++;
        end
      end
      run_event(mode, size, gaps, chance(12));
      // the readout starts an event only once the coder is idle, which a withheld end needs
      if (guard_mode) while (events_done < events_started || !rice_idle) @(posedge clk);
      if (rand_range(0, 3) == 0) repeat (rand_range(1, 30)) @(posedge clk);
    end

    while (events_done < events_started) @(posedge clk);
    repeat (20) @(posedge clk);
    checks++;
    if (!rice_idle) begin
      $error("rice_idle low after every event has been written");
      errors++;
    end

    running = 1'b0;
    if (guard_mode) begin
      $display("guard: %0d events without their last coefficient, %0d stray codes, %0d reports, UE count %0d, TMR fixes %0d",
               guard_closes, guard_strays, guard_reports, ue_total, guard_fixes);
      checks++;
      if (guard_closes == 0 || guard_strays == 0 || guard_reports != guard_closes + guard_strays ||
          guard_expected_addr.size() != 0 || ue_total != guard_closes + guard_strays ||
          ce_total != 0 || lost_total != 0 || guard_fixes != 0) begin
        $error("guard: reports or counts differ from one per withheld end or stray code");
        errors++;
      end
    end
    if ($test$plusargs("reset_mid")) begin
      $display("resets in mid-traffic %0d", resets);
      coverage_check("a reset in mid-traffic", resets);
    end
    if ($test$plusargs("clear_mid")) begin
      $display("clears in mid-event %0d, events written after a clear %0d", clears,
               events_after_clear);
      coverage_check("a clear in mid-event", clears);
      coverage_check("an event after a clear", events_after_clear);
    end
    if (upset_mode == 3) begin
      $display("staging upsets %0d, CE count %0d, expected %0d, UE count %0d, expected %0d, reports left %0d",
               stage_flips, ce_total, expected_ce_total, ue_total, expected_ue_total,
               expected_mem.size());
      checks++;
      if (stage_flips < 6 || ue_total != expected_ue_total || ce_total != expected_ce_total ||
          lost_total != 0 || expected_mem.size() != 0) begin
        $error("staging upsets: counts or reports differ from one per upset");
        errors++;
      end
      coverage_check("a corrected staging upset", expected_ce_total);
      coverage_check("an uncorrectable staging upset", expected_ue_total);
    end else if (upset_mode != 0) begin
      $display("upsets %0d, corrected reports %0d, uncorrectable reports %0d, flagged events %0d",
               upsets, ce_reports, ue_reports, flagged_events);
      coverage_check("an upset report", ce_reports + ue_reports);
      if (upset_mode == 2) coverage_check("an uncorrectable report", ue_reports);
    end

    for (int k = 0; k < 16; k++) coverage_check($sformatf("k=%0d", k), k_seen[k]);
    coverage_check("q=15", q15_count);
    coverage_check("q=16", q16_count);
    coverage_check("q>16", q_above_count);
    coverage_check("full scale", full_scale_count);
    coverage_check("zero runs", zero_run_count);
    coverage_check("same context back to back", same_context_count);

    // bound checker failures count as errors
    errors += u_rice.u_checker.failures + u_rice.u_pack.u_checker.failures;
    if (checks == 0) errors++;
    if (errors == 0) $display("RESULT tb_rice PASS checks=%0d", checks);
    else $display("RESULT tb_rice FAIL errors=%0d", errors);
    $finish;
  end

endmodule
