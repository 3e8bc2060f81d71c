`timescale 1ns / 1ps

module tb_timebase;

  localparam WATCHDOG_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic frame_start = 1'b0;
  logic time_sync = 1'b0;
  logic [47:0] load_value = '0;
  wire [47:0] time_frame;
  wire [47:0] time_now;
  wire time_late;

  wire tmr_fix;

  crs_timebase dut (.*);

  always #5 clk = ~clk;

  int seed = 1;
  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  longint progress_cycle = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - progress_cycle > WATCHDOG_CYCLES)
      $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG_CYCLES);
  end

  task automatic step(input int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // reference: time counts frame starts, a rise of time_sync seen after two sampling edges
  // arms one load for the first frame that starts after the cycle it is seen in

  logic [2:0] sampled = '0;
  logic [47:0] model_time = '0;
  bit model_pending = 0;
  bit model_late_next = 0;
  int loads = 0;
  int late_pulses = 0;
  int model_loads = 0;
  int model_late = 0;
  bit model_started = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sampled = '0;
      model_time = '0;
      model_pending = 0;
      model_late_next = 0;
      model_started = 0;
    end else begin
      bit seen;
      bit load;
      logic [47:0] next_time;
      // check the cycle that just ended
      if (model_started) begin
        checks++;
        if (time_now !== model_time || time_late !== model_late_next) begin
          errors++;
          $error("cycle %0d: time %0d late %b, expected %0d late %b", cycle, time_now, time_late,
                 model_time, model_late_next);
        end
        if (frame_start) begin
          next_time = model_pending ? load_value : model_time + 1;
          checks++;
          if (time_frame !== next_time) begin
            errors++;
            $error("cycle %0d: time_frame %0d at a frame start, expected %0d", cycle, time_frame,
                   next_time);
          end
        end else begin
          checks++;
          if (time_frame !== model_time) begin
            errors++;
            $error("cycle %0d: time_frame %0d between frames, expected %0d", cycle, time_frame,
                   model_time);
          end
        end
      end
      model_started = 1;
      late_pulses += time_late;
      seen = sampled[1] & ~sampled[2];
      load = frame_start & model_pending;
      model_late_next = 0;
      if (frame_start) begin
        if (load) begin
          model_late_next = load_value < model_time + 1;
          model_time = load_value;
          model_loads++;
          model_late += model_late_next;
        end else begin
          model_time = model_time + 1;
        end
      end
      model_pending = (model_pending & ~load) | seen;
      sampled = {sampled[1:0], time_sync};
    end
  end

  always @(posedge clk)
    if (rst_n && dut.load_now) begin
      loads <= loads + 1;
      if ($test$plusargs("verbose")) $display("load at cycle %0d", cycle);
    end
  int fixes = 0;

  always @(posedge clk) if (rst_n && tmr_fix) fixes <= fixes + 1;

  always @(posedge clk)
    if ($test$plusargs("verbose") && dut.sync_edge)
      $display("edge seen at cycle %0d", cycle);


  task automatic frames(input int count, input int gap_max);
    repeat (count) begin
      frame_start = 1'b1;
      step();
      frame_start = 1'b0;
      if (gap_max > 0) step($urandom_range(0, gap_max));
      progress_cycle = cycle;
    end
  endtask

  // raises time_sync at a fraction of a cycle after the current edge for a given length in ns; callers keep
  // both changes off the clock edges, because a netlist and the RTL resolve an input that moves on an edge
  // differently
  task automatic sync_pulse(input int offset_ns, input int length_ns);
    #(offset_ns);
    time_sync = 1'b1;
    #(length_ns);
    time_sync = 1'b0;
  endtask

  task automatic test_count();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    check(time_now == 0, $sformatf("time after reset %0d", time_now));
    frame_start = 1'b1;
    #1;
    check(time_frame == 1, $sformatf("first frame after reset shows time %0d", time_frame));
    step();
    frame_start = 1'b0;
    check(time_now == 1, $sformatf("first frame after reset has time %0d", time_now));
    frames(200, 20);
    check(time_now == 201, $sformatf("time after 201 frames %0d", time_now));
  endtask

  // frame starts every cycle around a sync rise, the load lands two frames after the rise
  task automatic test_directed_load();
    logic [47:0] base;
    logic [47:0] seen_times[$];
    load_value = 48'h0000_1000_0000;
    step(5);
    base = time_now;
    fork
      sync_pulse(3, 40);
      begin
        step();
        repeat (6) begin
          frame_start = 1'b1;
          step();
          seen_times.push_back(time_now);
        end
        frame_start = 1'b0;
      end
    join
    // rise sampled at the first edge, seen in the next cycle, so frames 1 and 2 count normally
    check(
        seen_times[0] == base + 1 && seen_times[1] == base + 2 &&
              seen_times[2] == load_value && seen_times[3] == load_value + 1,
        $sformatf("frames around a sync load: %p from %0d", seen_times, base));
    step(4);
  endtask

  task automatic test_random(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      int kind;
      int before_loads;
      kind = $urandom_range(0, 5);
      if ($test$plusargs("verbose")) $display("round %0d kind %0d at cycle %0d", r, kind, cycle);
      before_loads = loads;
      // forward or backward loads, equal loads included
      case ($urandom_range(
          0, 3
      ))
        0: load_value = time_now + $urandom_range(0, 3);
        1: load_value = time_now - $urandom_range(0, 3);
        2: load_value = {$urandom(), $urandom()};
        default: load_value = time_now + 2;
      endcase
      fork
        begin
          case (kind)
            0: sync_pulse($urandom_range(1, 8), 10 * $urandom_range(2, 6));  // two cycles or more
            1: sync_pulse($urandom_range(1, 8), 10 * $urandom_range(50, 150));  // long
            2: sync_pulse($urandom_range(2, 4), $urandom_range(1, 4));  // inside one cycle
            3: begin  // across the next edge, the task starts 1 ns after an edge
              int offset;
              offset = $urandom_range(5, 7);
              sync_pulse(offset, 10 - (1 + offset) + 1 + $urandom_range(0, 3));
            end
            4: begin  // a second rise before the load, no frame starts in between
              sync_pulse($urandom_range(1, 8), 20);
              step(2);
              sync_pulse(3, 25);
            end
            default: ;
          endcase
        end
        if (kind != 4) frames($urandom_range(1, 6), 12);
      join
      if (kind == 4) step($urandom_range(3, 6));
      frames(3, 3);
      step(3);
      case (kind)
        0, 1, 3, 4:
        check(loads == before_loads + 1, $sformatf(
              "round %0d kind %0d: %0d loads, expected one", r, kind, loads - before_loads));
        default:
        check(loads == before_loads, $sformatf(
              "round %0d kind %0d: %0d loads, expected none", r, kind, loads - before_loads));
      endcase
    end
  endtask

  // a load that moves time backwards raises time_late once, an equal or later one does not
  task automatic test_late();
    int pulses_earlier;
    logic signed [47:0] offset;
    for (int delta = -3; delta <= 3; delta++) begin
      pulses_earlier = late_pulses;
      step(2);
      offset = 1 + delta;
      load_value = time_now + offset;
      sync_pulse(4, 30);
      step(3);
      frames(2, 2);
      step(2);
      check(late_pulses == pulses_earlier + (delta < 0 ? 1 : 0), $sformatf(
            "load %0d frames from the expected time: %0d TIME_LATE pulses",
            delta,
            late_pulses - pulses_earlier
            ));
    end
  endtask

  // reset with a load pending drops it, and the first frame after reset has time 1
  task automatic test_reset_pending();
    load_value = 48'hABCD;
    sync_pulse(3, 30);
    step(4);
    check(dut.load_pending == 1'b1, "load pending pulses_earlier the reset");
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    frames(1, 0);
    check(time_now == 1, $sformatf("first frame after a reset with a load pending: %0d", time_now));
  endtask

  // flip one bit of one copy of a TMR word
  task automatic flip_copy(input bit time_word, input int copy, input int index);
    if (time_word) begin
      case (copy)
        0: dut.u_time.g_copy[0].u_copy.word_reg[index] = ~dut.u_time.g_copy[0].u_copy.word_reg[index];
        1: dut.u_time.g_copy[1].u_copy.word_reg[index] = ~dut.u_time.g_copy[1].u_copy.word_reg[index];
        default:
        dut.u_time.g_copy[2].u_copy.word_reg[index] = ~dut.u_time.g_copy[2].u_copy.word_reg[index];
      endcase
    end else begin
      case (copy)
        0: dut.u_flags.g_copy[0].u_copy.word_reg[index] = ~dut.u_flags.g_copy[0].u_copy.word_reg[index];
        1: dut.u_flags.g_copy[1].u_copy.word_reg[index] = ~dut.u_flags.g_copy[1].u_copy.word_reg[index];
        default:
        dut.u_flags.g_copy[2].u_copy.word_reg[index] = ~dut.u_flags.g_copy[2].u_copy.word_reg[index];
      endcase
    end
  endtask

  // One flip, two flips in one copy or one flip in each of two copies, at a random point of a
  // stream with loads and late loads. The model above checks every output in every cycle, and
  // each case must count exactly one correction.
  task automatic test_upsets(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      bit time_word;
      int width;
      int copy;
      int other;
      int first;
      int second;
      int fixes_before;
      time_word = 1'($urandom_range(0, 1));
      width = time_word ? 52 : 4;
      copy = $urandom_range(0, 2);
      other = (copy + 1 + $urandom_range(0, 1)) % 3;
      first = $urandom_range(0, width - 1);
      second = (first + 1 + $urandom_range(0, width - 2)) % width;
      load_value = (r % 3 == 0) ? time_now - 1 : time_now + $urandom_range(0, 40);
      if (r % 2 == 0) fork
        sync_pulse($urandom_range(1, 8), 10 * $urandom_range(2, 20));
      join_none
      frames($urandom_range(0, 4), 3);
      step($urandom_range(0, 3));
      fixes_before = fixes;
      #2;
      flip_copy(time_word, copy, first);
      case (r % 3)
        1: flip_copy(time_word, copy, second);
        2: flip_copy(time_word, other, $urandom_range(0, width - 1));
        default: ;
      endcase
      step(1);
      frames($urandom_range(1, 5), 3);
      step(25);
      check(fixes == fixes_before + 1, $sformatf(
            "upset round %0d (%s word, case %0d): %0d corrections counted, expected one", r,
            time_word ? "time" : "flag", r % 3, fixes - fixes_before));
    end
  endtask

  // flip one register of one of the three time_sync synchronizers
  task automatic flip_sync(input int copy, input bit second);
    case (copy)
      0:
      if (second) dut.u_sync.g_sync[0].u_sync.sync_reg ^= 1'b1;
      else dut.u_sync.g_sync[0].u_sync.meta_reg ^= 1'b1;
      1:
      if (second) dut.u_sync.g_sync[1].u_sync.sync_reg ^= 1'b1;
      else dut.u_sync.g_sync[1].u_sync.meta_reg ^= 1'b1;
      default:
      if (second) dut.u_sync.g_sync[2].u_sync.sync_reg ^= 1'b1;
      else dut.u_sync.g_sync[2].u_sync.meta_reg ^= 1'b1;
    endcase
  endtask

  // One flip of a synchronizer register, between sync pulses and while one passes. The model,
  // which knows nothing of the flip, checks every output in every cycle, so a flip taken as an
  // edge would load TIME_LOAD unasked and fail. The flip is voted out and not counted.
  task automatic test_sync_upsets(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      int fixes_before;
      load_value = time_now + 1000 + $urandom_range(0, 40);
      if (r % 2 == 0) fork
        sync_pulse($urandom_range(1, 8), 10 * $urandom_range(2, 20));
      join_none
      frames($urandom_range(0, 3), 3);
      step($urandom_range(0, 3));
      fixes_before = fixes;
      #2;
      flip_sync($urandom_range(0, 2), 1'($urandom_range(0, 1)));
      step(1);
      frames($urandom_range(1, 5), 3);
      step(25);
      check(fixes == fixes_before, $sformatf(
            "sync upset round %0d: %0d corrections counted, expected none", r, fixes - fixes_before));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    test_count();
    test_directed_load();
    test_random(300);
    test_late();
    test_reset_pending();
    test_upsets(300);
    test_sync_upsets(300);
    check(model_loads == loads && model_late == late_pulses, $sformatf(
          "totals: %0d loads and %0d late pulses, model %0d and %0d",
          loads,
          late_pulses,
          model_loads,
          model_late
          ));
    if (errors == 0 && checks > 0) $display("RESULT tb_timebase PASS checks=%0d", checks);
    else $display("RESULT tb_timebase FAIL errors=%0d", errors);
    $finish;
  end

endmodule
