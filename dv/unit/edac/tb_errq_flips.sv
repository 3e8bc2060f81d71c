`timescale 1ns / 1ps

// Two instances of one error queue or of the error log take the same random reports, and one
// copy of a TMR word of the second is flipped every few cycles. Every output of the two must agree
// in every cycle, and the second must give one tmr_fix pulse more than the first for each flip.
// The unit is chosen by +unit=dwt97, dwt53, feature, record or log.
module tb_errq_flips;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int seed = 1;
  int cycles = 20000;
  longint cycle = 0;
  int checks = 0;
  int errors = 0;
  int flips = 0;
  int fixes_plain = 0;
  int fixes_flipped = 0;
  int reports = 0;
  int counted = 0;
  int lost = 0;
  int idle_flips = 0;
  string unit = "dwt97";

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: %s", cycle, what);
    end
  endtask

  `define CRS_TB_FLIP(word_path) \
    case (copy) \
      0: word_path.g_copy[0].u_copy.word_reg[bit_index] = ~word_path.g_copy[0].u_copy.word_reg[bit_index]; \
      1: word_path.g_copy[1].u_copy.word_reg[bit_index] = ~word_path.g_copy[1].u_copy.word_reg[bit_index]; \
      default: word_path.g_copy[2].u_copy.word_reg[bit_index] = ~word_path.g_copy[2].u_copy.word_reg[bit_index]; \
    endcase

  // 9/7 queue
  logic [ 13:0] d97_valid;
  logic [ 13:0] d97_ue;
  logic [ 83:0] d97_mem;
  logic [223:0] d97_addr;
  logic [  0:0] d97_unlogged;
  logic [ 13:0] d97_dropped;
  logic [ 13:0] d97_dropped_ue;
  wire  [ 30:0] d97_out        [0:1];
  wire  [  1:0] d97_fix;

  // 5/3 queue
  logic [  6:0] d53_valid;
  logic [  6:0] d53_ue;
  logic [ 34:0] d53_addr;
  wire  [ 24:0] d53_out        [0:1];
  wire  [  1:0] d53_fix;

  // feature queue
  logic [  6:0] feat_valid;
  logic [  6:0] feat_ue;
  logic [ 41:0] feat_mem;
  logic [ 27:0] feat_addr;
  wire  [ 24:0] feat_out       [0:1];
  wire  [  1:0] feat_fix;

  // record queue
  logic [  3:0] rec_new_valid;
  logic [  3:0] rec_new_ue;
  logic [ 19:0] rec_new_addr;
  logic [  3:0] rec_drop_valid;
  logic [  3:0] rec_drop_ue;
  logic [  5:0] rec_stage_found;
  logic [  5:0] rec_stage_ue;
  logic [  7:0] rec_stage_addr;
  logic         rec_guard_found;
  logic         rec_guard_slot;
  logic         rec_control_found;
  wire  [ 34:0] rec_out        [0:1];
  wire  [  1:0] rec_fix;

  // error log
  logic [  7:0] log_valid;
  logic [  7:0] log_ue;
  logic [ 47:0] log_mem;
  logic [127:0] log_addr;
  logic [ 23:0] log_ce_count;
  logic [ 23:0] log_ue_count;
  logic [  7:0] log_lost;
  logic         log_pop;
  logic         log_clear;
  logic         log_tick;
  logic         log_read;
  wire  [ 50:0] log_out        [0:1];
  wire  [  1:0] log_fix;

  genvar twin;
  generate
    for (twin = 0; twin < 2; twin = twin + 1) begin : g_twin
      crs_dwt97_errq #(
          .SOURCES (14),
          .UNLOGGED(1)
      ) u_dwt97 (
          .clk(clk),
          .rst_n(rst_n),
          .report_valid(d97_valid),
          .report_ue(d97_ue),
          .report_mem(d97_mem),
          .report_addr(d97_addr),
          .unlogged(d97_unlogged),
          .dropped(d97_dropped),
          .dropped_ue(d97_dropped_ue),
          .err_valid(d97_out[twin][0]),
          .err_ue(d97_out[twin][1]),
          .err_mem(d97_out[twin][7:2]),
          .err_addr(d97_out[twin][23:8]),
          .err_ce_count(d97_out[twin][26:24]),
          .err_ue_count(d97_out[twin][29:27]),
          .err_lost(d97_out[twin][30]),
          .tmr_fix(d97_fix[twin])
      );

      crs_dwt53_errq #(
          .MEM_BASE(6'd8)
      ) u_dwt53 (
          .clk(clk),
          .rst_n(rst_n),
          .report_valid(d53_valid),
          .report_ue(d53_ue),
          .report_addr(d53_addr),
          .err_valid(d53_out[twin][0]),
          .err_ue(d53_out[twin][1]),
          .err_mem(d53_out[twin][7:2]),
          .err_addr(d53_out[twin][23:8]),
          .err_lost(d53_out[twin][24]),
          .tmr_fix(d53_fix[twin])
      );

      crs_feature_errq #(
          .SOURCES(7),
          .ADDR_W (4)
      ) u_feature (
          .clk(clk),
          .rst_n(rst_n),
          .report_valid(feat_valid),
          .report_ue(feat_ue),
          .report_mem(feat_mem),
          .report_addr(feat_addr),
          .err_valid(feat_out[twin][0]),
          .err_ue(feat_out[twin][1]),
          .err_mem(feat_out[twin][7:2]),
          .err_addr(feat_out[twin][23:8]),
          .err_lost(feat_out[twin][24]),
          .tmr_fix(feat_fix[twin])
      );

      crs_record_errq u_record (
          .clk(clk),
          .rst_n(rst_n),
          .new_valid(rec_new_valid),
          .new_ue(rec_new_ue),
          .new_addr(rec_new_addr),
          .drop_valid(rec_drop_valid),
          .drop_ue(rec_drop_ue),
          .stage_found(rec_stage_found),
          .stage_ue(rec_stage_ue),
          .stage_addr(rec_stage_addr),
          .guard_found(rec_guard_found),
          .guard_slot(rec_guard_slot),
          .control_found(rec_control_found),
          .waiting(rec_out[twin][34:31]),
          .err_valid(rec_out[twin][0]),
          .err_ue(rec_out[twin][1]),
          .err_mem(rec_out[twin][7:2]),
          .err_addr(rec_out[twin][23:8]),
          .err_ce_count(rec_out[twin][26:24]),
          .err_ue_count(rec_out[twin][29:27]),
          .err_lost(rec_out[twin][30]),
          .tmr_fix(rec_fix[twin])
      );

      crs_err_log #(
          .PORTS  (8),
          .COUNT_W(5)
      ) u_log (
          .clk(clk),
          .rst_n(rst_n),
          .rep_valid(log_valid),
          .rep_ue(log_ue),
          .rep_mem(log_mem),
          .rep_addr(log_addr),
          .rep_ce_count(log_ce_count),
          .rep_ue_count(log_ue_count),
          .rep_lost(log_lost),
          .pop(log_pop),
          .clear_overflow(log_clear),
          .scrub_en(1'b1),
          .scrub_tick(log_tick),
          .entry_rd_valid(log_read),
          .entry_rsp_valid(log_out[twin][0]),
          .entry_rsp_data(log_out[twin][32:1]),
          .entry_rsp_ue(log_out[twin][33]),
          .count(log_out[twin][38:34]),
          .overflow(log_out[twin][39]),
          .overflow_event(log_out[twin][40]),
          .ce_count(log_out[twin][45:41]),
          .ue_count(log_out[twin][50:46]),
          .tmr_fix(log_fix[twin])
      );
    end
  endgenerate

  // random reports, busy and quiet stretches, so that valid bits are flipped while idle as well
  int busy = 0;

  function automatic bit chance(input int one_in);
    return ($urandom % one_in) == 0;
  endfunction

  task automatic drive();
    if (chance(64)) busy = $urandom % 4;
    foreach (d97_valid[i]) d97_valid[i] = busy != 0 && chance(24 / busy);
    d97_ue = 14'($urandom);
    foreach (d97_mem[i]) d97_mem[i] = $urandom % 2;
    foreach (d97_addr[i]) d97_addr[i] = $urandom % 2;
    d97_unlogged = busy != 0 && chance(30);
    foreach (d97_dropped[i]) d97_dropped[i] = busy != 0 && chance(200);
    d97_dropped_ue = 14'($urandom);

    foreach (d53_valid[i]) d53_valid[i] = busy != 0 && chance(16 / busy);
    d53_ue = 7'($urandom);
    d53_addr = {3'($urandom), $urandom};

    foreach (feat_valid[i]) feat_valid[i] = busy != 0 && chance(16 / busy);
    feat_ue = 7'($urandom);
    feat_mem = {10'($urandom), $urandom};
    feat_addr = 28'($urandom);

    foreach (rec_new_valid[i]) rec_new_valid[i] = busy != 0 && chance(12 / busy);
    rec_new_ue = 4'($urandom);
    rec_new_addr = 20'($urandom);
    foreach (rec_drop_valid[i]) rec_drop_valid[i] = busy != 0 && chance(150);
    rec_drop_ue = 4'($urandom);
    foreach (rec_stage_found[i]) rec_stage_found[i] = busy != 0 && chance(40);
    rec_stage_ue = rec_stage_found & 6'($urandom);
    rec_stage_addr = 8'($urandom);
    rec_guard_found = busy != 0 && chance(60);
    rec_guard_slot = $urandom % 2;
    rec_control_found = busy != 0 && chance(80);

    foreach (log_valid[i]) log_valid[i] = busy != 0 && chance(20 / busy);
    log_ue = 8'($urandom);
    foreach (log_mem[i]) log_mem[i] = $urandom % 2;
    foreach (log_addr[i]) log_addr[i] = $urandom % 2;
    foreach (log_ce_count[i]) log_ce_count[i] = busy != 0 && chance(6);
    foreach (log_ue_count[i]) log_ue_count[i] = busy != 0 && chance(12);
    foreach (log_lost[i]) log_lost[i] = busy != 0 && chance(300);
    // the log's array is cleared after reset and takes no access meanwhile
    log_pop = cycle > 100 && chance(3);
    log_clear = chance(500);
    log_tick = chance(4);
    log_read = cycle > 100 && chance(3);
  endtask

  // words of each unit, width with the parity bit
  function automatic int word_count();
    case (unit)
      "dwt97": return 6;
      "dwt53": return 10;
      "feature": return 4;
      "record": return 5;
      default: return 3 * 9 + 9;
    endcase
  endfunction

  function automatic int word_width(input int word);
    case (unit)
      "dwt97":
      case (word)
        0: return 11;
        1: return 17;
        2, 3: return 24;
        4: return 25;
        default: return 8;
      endcase
      "dwt53":
      case (word)
        8: return 5;
        9: return 12;
        default: return 10;
      endcase
      "feature":
      case (word)
        2: return 3;
        3: return 13;
        default: return 12;
      endcase
      "record":
      case (word)
        0: return 64;
        1: return 18;
        2: return 21;
        default: return 20;
      endcase
      default:
      case (word % 3)
        0: return word < 27 ? 7 : 5;
        1: return word < 27 ? 18 : 5;
        default: return word < 27 ? 24 : 5;
      endcase
    endcase
  endfunction

  // log entries of source (word / 3): first memory, first rest, second, then the log's own words
  task automatic flip_log(input int word, input int copy, input int bit_index);
    case (word)
      0: `CRS_TB_FLIP(g_twin[1].u_log.g_held[0].u_first_mem)
      1: `CRS_TB_FLIP(g_twin[1].u_log.g_held[0].u_first_rest)
      2: `CRS_TB_FLIP(g_twin[1].u_log.g_held[0].u_second)
      3: `CRS_TB_FLIP(g_twin[1].u_log.g_held[1].u_first_mem)
      4: `CRS_TB_FLIP(g_twin[1].u_log.g_held[1].u_first_rest)
      5: `CRS_TB_FLIP(g_twin[1].u_log.g_held[1].u_second)
      6: `CRS_TB_FLIP(g_twin[1].u_log.g_held[2].u_first_mem)
      7: `CRS_TB_FLIP(g_twin[1].u_log.g_held[2].u_first_rest)
      8: `CRS_TB_FLIP(g_twin[1].u_log.g_held[2].u_second)
      9: `CRS_TB_FLIP(g_twin[1].u_log.g_held[3].u_first_mem)
      10: `CRS_TB_FLIP(g_twin[1].u_log.g_held[3].u_first_rest)
      11: `CRS_TB_FLIP(g_twin[1].u_log.g_held[3].u_second)
      12: `CRS_TB_FLIP(g_twin[1].u_log.g_held[4].u_first_mem)
      13: `CRS_TB_FLIP(g_twin[1].u_log.g_held[4].u_first_rest)
      14: `CRS_TB_FLIP(g_twin[1].u_log.g_held[4].u_second)
      15: `CRS_TB_FLIP(g_twin[1].u_log.g_held[5].u_first_mem)
      16: `CRS_TB_FLIP(g_twin[1].u_log.g_held[5].u_first_rest)
      17: `CRS_TB_FLIP(g_twin[1].u_log.g_held[5].u_second)
      18: `CRS_TB_FLIP(g_twin[1].u_log.g_held[6].u_first_mem)
      19: `CRS_TB_FLIP(g_twin[1].u_log.g_held[6].u_first_rest)
      20: `CRS_TB_FLIP(g_twin[1].u_log.g_held[6].u_second)
      21: `CRS_TB_FLIP(g_twin[1].u_log.g_held[7].u_first_mem)
      22: `CRS_TB_FLIP(g_twin[1].u_log.g_held[7].u_first_rest)
      23: `CRS_TB_FLIP(g_twin[1].u_log.g_held[7].u_second)
      24: `CRS_TB_FLIP(g_twin[1].u_log.g_held[8].u_first_mem)
      25: `CRS_TB_FLIP(g_twin[1].u_log.g_held[8].u_first_rest)
      26: `CRS_TB_FLIP(g_twin[1].u_log.g_held[8].u_second)
      27: `CRS_TB_FLIP(g_twin[1].u_log.g_source[0].u_word)
      28: `CRS_TB_FLIP(g_twin[1].u_log.g_source[3].u_word)
      29: `CRS_TB_FLIP(g_twin[1].u_log.g_source[8].u_word)
      30: `CRS_TB_FLIP(g_twin[1].u_log.g_source[5].u_word)
      31: `CRS_TB_FLIP(g_twin[1].u_log.g_source[1].u_word)
      32: `CRS_TB_FLIP(g_twin[1].u_log.g_source[7].u_word)
      33: `CRS_TB_FLIP(g_twin[1].u_log.g_source[2].u_word)
      34: `CRS_TB_FLIP(g_twin[1].u_log.g_source[4].u_word)
      default: `CRS_TB_FLIP(g_twin[1].u_log.g_source[6].u_word)
    endcase
  endtask

  task automatic flip_word(input int word, input int copy, input int bit_index);
    case (unit)
      "dwt97":
      case (word)
        0: `CRS_TB_FLIP(g_twin[1].u_dwt97.u_count_word)
        1: `CRS_TB_FLIP(g_twin[1].u_dwt97.u_tally_word)
        2: `CRS_TB_FLIP(g_twin[1].u_dwt97.g_place[0].u_entry)
        3: `CRS_TB_FLIP(g_twin[1].u_dwt97.g_place[1].u_entry)
        4: `CRS_TB_FLIP(g_twin[1].u_dwt97.u_port)
        default: `CRS_TB_FLIP(g_twin[1].u_dwt97.u_out)
      endcase
      "dwt53":
      case (word)
        0: `CRS_TB_FLIP(g_twin[1].u_dwt53.g_place[0].u_entry)
        1: `CRS_TB_FLIP(g_twin[1].u_dwt53.g_place[1].u_entry)
        2: `CRS_TB_FLIP(g_twin[1].u_dwt53.g_place[2].u_entry)
        3: `CRS_TB_FLIP(g_twin[1].u_dwt53.g_place[3].u_entry)
        4: `CRS_TB_FLIP(g_twin[1].u_dwt53.g_place[4].u_entry)
        5: `CRS_TB_FLIP(g_twin[1].u_dwt53.g_place[5].u_entry)
        6: `CRS_TB_FLIP(g_twin[1].u_dwt53.g_place[6].u_entry)
        7: `CRS_TB_FLIP(g_twin[1].u_dwt53.g_place[7].u_entry)
        8: `CRS_TB_FLIP(g_twin[1].u_dwt53.u_count)
        default: `CRS_TB_FLIP(g_twin[1].u_dwt53.u_port)
      endcase
      "feature":
      case (word)
        0: `CRS_TB_FLIP(g_twin[1].u_feature.g_place[0].u_entry)
        1: `CRS_TB_FLIP(g_twin[1].u_feature.g_place[1].u_entry)
        2: `CRS_TB_FLIP(g_twin[1].u_feature.u_count)
        default: `CRS_TB_FLIP(g_twin[1].u_feature.u_port)
      endcase
      "record":
      case (word)
        0: `CRS_TB_FLIP(g_twin[1].u_record.u_wait_word)
        1: `CRS_TB_FLIP(g_twin[1].u_record.u_stage_word)
        2: `CRS_TB_FLIP(g_twin[1].u_record.u_last_word)
        default: `CRS_TB_FLIP(g_twin[1].u_record.u_port)
      endcase
      default: flip_log(word, copy, bit_index);
    endcase
  endtask

  // the port's valid bit of the unit, flipped on its own in idle cycles now and then
  task automatic flip_idle_valid(input int copy);
    int bit_index;
    case (unit)
      "dwt97": begin
        bit_index = 0;
        `CRS_TB_FLIP(g_twin[1].u_dwt97.u_port)
      end
      "dwt53": begin
        bit_index = 1;
        `CRS_TB_FLIP(g_twin[1].u_dwt53.u_port)
      end
      "feature": begin
        bit_index = 0;
        `CRS_TB_FLIP(g_twin[1].u_feature.u_port)
      end
      "record": begin
        bit_index = 18;
        `CRS_TB_FLIP(g_twin[1].u_record.u_port)
      end
      default: begin
        bit_index = 0;
        `CRS_TB_FLIP(g_twin[1].u_log.g_source[0].u_word)
      end
    endcase
  endtask

  function automatic bit idle();
    case (unit)
      "dwt97": return !d97_out[1][0];
      "dwt53": return !d53_out[1][0];
      "feature": return !feat_out[1][0];
      "record": return !rec_out[1][0];
      default: return log_out[1][38:34] == 5'd0;
    endcase
  endfunction

  task automatic maybe_flip();
    int word;
    if (!chance(6)) return;
    if (idle() && chance(4)) begin
      flip_idle_valid($urandom % 3);
      idle_flips++;
    end else begin
      word = $urandom % word_count();
      flip_word(word, $urandom % 3, $urandom % word_width(word));
    end
    flips++;
  endtask

  task automatic compare();
    case (unit)
      "dwt97": begin
        check(d97_out[0] == d97_out[1], $sformatf("9/7 port %h, unflipped %h", d97_out[1],
                                                  d97_out[0]));
        reports += d97_out[0][0];
        counted += d97_out[0][26:24] + d97_out[0][29:27];
        lost += d97_out[0][30];
      end
      "dwt53": begin
        check(d53_out[0] == d53_out[1], $sformatf("5/3 port %h, unflipped %h", d53_out[1],
                                                  d53_out[0]));
        reports += d53_out[0][0];
        lost += d53_out[0][24];
      end
      "feature": begin
        check(feat_out[0] == feat_out[1], $sformatf("feature port %h, unflipped %h", feat_out[1],
                                                    feat_out[0]));
        reports += feat_out[0][0];
        lost += feat_out[0][24];
      end
      "record": begin
        check(rec_out[0] == rec_out[1], $sformatf("record port %h, unflipped %h", rec_out[1],
                                                  rec_out[0]));
        reports += rec_out[0][0];
        counted += rec_out[0][26:24] + rec_out[0][29:27];
        lost += rec_out[0][30];
      end
      default: begin
        // the read data means something only with its valid
        check(log_out[0][50:34] == log_out[1][50:34] && log_out[0][0] == log_out[1][0] &&
                  (!log_out[0][0] || log_out[0][33:1] == log_out[1][33:1]), $sformatf(
              "log outputs %h, unflipped %h", log_out[1], log_out[0]));
        reports += log_out[0][0];
        counted += log_pop && log_out[0][38:34] != 5'd0;
        lost += log_out[0][40];
      end
    endcase
  endtask

  function automatic bit pick_fix(input int twin);
    case (unit)
      "dwt97": return d97_fix[twin];
      "dwt53": return d53_fix[twin];
      "feature": return feat_fix[twin];
      "record": return rec_fix[twin];
      default: return log_fix[twin];
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      fixes_plain   <= fixes_plain + int'(pick_fix(0));
      fixes_flipped <= fixes_flipped + int'(pick_fix(1));
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("unit=%s", unit)) unit = "dwt97";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    drive();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    // outputs are compared after the flip, as the next clock edge takes them
    for (cycle = 0; cycle < cycles; cycle++) begin
      drive();
      maybe_flip();
      #1;
      compare();
      @(negedge clk);
    end
    busy = 0;
    for (int i = 0; i < 200; i++) begin
      drive();
      #1;
      compare();
      @(negedge clk);
      cycle++;
    end
    check(fixes_plain == 0, $sformatf("unflipped instance gave %0d tmr_fix pulses", fixes_plain));
    check(fixes_flipped == flips, $sformatf("tmr_fix pulses %0d, expected %0d", fixes_flipped,
                                            flips));
    check(flips > 1000 && idle_flips > 50 && reports > 1000, $sformatf(
          "too little exercised: %0d flips, %0d while idle, %0d reports", flips, idle_flips,
          reports));
    check(unit == "dwt53" || unit == "feature" || counted > 1000, $sformatf(
          "too little counted: %0d", counted));
    $display("tb_errq_flips %s: %0d cycles, %0d reports, %0d counted, %0d lost, %0d flips (%0d while idle), %0d fix pulses",
             unit, cycle, reports, counted, lost, flips, idle_flips, fixes_flipped);
    if (errors == 0 && checks > 0) $display("RESULT tb_errq_flips PASS checks=%0d", checks);
    else $display("RESULT tb_errq_flips FAIL errors=%0d", errors);
    $finish;
  end

endmodule
