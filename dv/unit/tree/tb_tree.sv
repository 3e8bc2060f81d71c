`include "crs_defs.vh"

module tb_tree;

  import "DPI-C" function void tm_clear_bank(input int bank);
  import "DPI-C" function void tm_build(
    input int bank,
    input int seed,
    input int trees,
    input int max_depth,
    input int classes,
    input int mode
  );
  import "DPI-C" function int tm_random(
    input int low,
    input int high
  );
  import "DPI-C" function longint tm_node(
    input int bank,
    input int n
  );
  import "DPI-C" function int tm_used(
    input int bank,
    input int n
  );
  import "DPI-C" function int tm_root(
    input int bank,
    input int t
  );
  import "DPI-C" function void tm_set_root(
    input int bank,
    input int t,
    input int n
  );
  import "DPI-C" function void tm_set_feature(
    input int index,
    input int value
  );
  import "DPI-C" function void tm_set_node_ue(
    input int bank,
    input int n
  );
  import "DPI-C" function void tm_set_root_ue(
    input int bank,
    input int t
  );
  import "DPI-C" function int tm_path_node(
    input int bank,
    input int t,
    input int step
  );
  import "DPI-C" function void tm_run(
    input int bank,
    input int trees,
    input int classes,
    input int lowconf,
    input int fv_ue,
    input int fe_ue,
    input int bad
  );
  import "DPI-C" function int tm_class();
  import "DPI-C" function int tm_margin();
  import "DPI-C" function int tm_flags();
  import "DPI-C" function int tm_score(input int c);

  localparam SLOT_W = `CRS_SLOT_W;
  localparam TIMEOUT = 20000;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  fv_valid = 1'b0;
  logic   [         5:0] fv_index = '0;
  logic   [        15:0] fv_data = '0;
  logic                  fv_slot = 1'b0;
  logic                  fv_last = 1'b0;
  logic                  fv_ue = 1'b0;
  logic                  tree_ready;
  logic   [2*SLOT_W-1:0] slot_info = '0;
  logic   [         1:0] bank_bad = 2'b00;
  logic   [         1:0] bank_clear = 2'b00;
  logic                  bank_req_valid = 1'b0;
  logic                  bank_req_ready;
  logic                  bank_req_write = 1'b0;
  logic                  bank_req_bank = 1'b0;
  logic                  bank_req_root = 1'b0;
  logic   [        12:0] bank_req_addr = '0;
  logic   [        55:0] bank_req_data = '0;
  logic                  bank_rsp_valid;
  logic   [        55:0] bank_rsp_data;
  logic                  bank_rsp_ue;
  logic                  res_valid;
  logic                  res_slot;
  logic   [         3:0] res_class;
  logic   [        23:0] res_margin;
  logic   [       191:0] res_scores;
  logic   [         7:0] res_flags;
  logic   [         1:0] bank_bad_set;
  logic   [         1:0] bank_init_busy;
  logic                  scrub_en = 1'b0;
  logic                  scrub_tick = 1'b0;
  logic                  err_valid;
  logic                  err_ue;
  logic   [         5:0] err_mem;
  logic   [        15:0] err_addr;
  logic [2:0] err_ce_count;
  logic [2:0] err_ue_count;
  logic err_lost;
  logic tmr_fix;
  logic event_clear = 1'b0;
  logic ctl_abort;

  int                    seed = 1;
  int                    checks = 0;
  int                    errors = 0;
  longint                cycle = 0;
  longint                progress_cycle = 0;
  int                    bad_set_seen          [2] = '{0, 0};
  int                    err_seen_count = 0;
  int                    err_seen_mem = 0;
  int                    err_seen_addr = 0;
  int                    err_seen_ue = 0;
  int                    rsp_pending = 0;
  logic   [        55:0] rsp_expect_q          [$];
  logic                  rsp_check_q           [$];
  logic                  rsp_ue_q              [$];
  int                    worst_latency = 0;
  int                    loaded                [2] = '{0, 0};

  crs_tree dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fv_valid      (fv_valid),
      .fv_index      (fv_index),
      .fv_data       (fv_data),
      .fv_slot       (fv_slot),
      .fv_last       (fv_last),
      .fv_ue         (fv_ue),
      .tree_ready    (tree_ready),
      .slot_info     (slot_info),
      .bank_bad      (bank_bad),
      .bank_clear    (bank_clear),
      .bank_req_valid(bank_req_valid),
      .bank_req_ready(bank_req_ready),
      .bank_req_write(bank_req_write),
      .bank_req_bank (bank_req_bank),
      .bank_req_root (bank_req_root),
      .bank_req_addr (bank_req_addr),
      .bank_req_data (bank_req_data),
      .bank_rsp_valid(bank_rsp_valid),
      .bank_rsp_data (bank_rsp_data),
      .bank_rsp_ue   (bank_rsp_ue),
      .res_valid     (res_valid),
      .res_slot      (res_slot),
      .res_class     (res_class),
      .res_margin    (res_margin),
      .res_scores    (res_scores),
      .res_flags     (res_flags),
      .bank_bad_set  (bank_bad_set),
      .bank_init_busy(bank_init_busy),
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
    if (res_valid || bank_rsp_valid || fv_valid) progress_cycle <= cycle;
    if (cycle - progress_cycle > TIMEOUT) begin
      $display("RESULT tb_tree FAIL errors=%0d", errors + 1);
      $fatal(1, "watchdog: no progress for %0d cycles at cycle %0d", TIMEOUT, cycle);
    end
  end

  // Control upsets: with +tmr_upset=1 one bit, with +tmr_upset=2 two bits, of one TMR word of the
  // event control are flipped in every event, in the phase that reads the word. Results are
  // checked against the model as in every event, and every flip must give exactly one tmr_fix
  // pulse, also when two bits were flipped, because the vote corrects any two bits of one word.
  localparam TMR_TARGETS = 7;
  int tmr_upset = 0;
  int tmr_events = 0;
  int tmr_flips = 0;
  int tmr_fixes = 0;
  int tmr_target_flips[32] = '{default: 0};
  // With +wrapper_upset, one bit of one copy of a memory wrapper's TMR word is flipped in every
  // event instead: init, sweep, scrub write-back and user write-back of bank 0's node macro 0
  // (targets 11 to 14) and of the feature vector store (15 to 18).
  localparam WRAPPER_FIRST = 11;
  localparam WRAPPER_TARGETS = 8;
  bit wrapper_upset = 1'b0;

  `define CRS_TB_FLIP_COPY(word_path) \
    case (copy) \
      0: word_path.g_copy[0].u_copy.word_reg[bit_index] = ~word_path.g_copy[0].u_copy.word_reg[bit_index]; \
      1: word_path.g_copy[1].u_copy.word_reg[bit_index] = ~word_path.g_copy[1].u_copy.word_reg[bit_index]; \
      default: word_path.g_copy[2].u_copy.word_reg[bit_index] = ~word_path.g_copy[2].u_copy.word_reg[bit_index]; \
    endcase

  // copy width with its parity bit: state, rank index, slot fields, tree count, run flag, root
  // index, control check failures, then the two window stages and the bad-bank pulses
  function automatic int tmr_width(input int target);
    case (target)
      0: return 4;
      1: return 4;
      2: return 7;
      3: return 8;
      4: return 2;
      5: return 8;
      6: return 3;
      7: return 5;
      8: return 5;
      9: return 3;
      11, 14: return 13;
      12: return 16;
      13: return 14;
      15, 18: return 8;
      16: return 11;
      17: return 9;
      19: return 21;
      default: return 13;
    endcase
  endfunction

  task automatic flip_copy(input int target, input int copy, input int bit_index);
    case (target)
      0: `CRS_TB_FLIP_COPY(dut.u_state)
      1: `CRS_TB_FLIP_COPY(dut.u_rank_index)
      2: `CRS_TB_FLIP_COPY(dut.u_slot_fields)
      3: `CRS_TB_FLIP_COPY(dut.u_trees)
      4: `CRS_TB_FLIP_COPY(dut.u_walker.u_active)
      5: `CRS_TB_FLIP_COPY(dut.u_walker.u_root_index)
      6: `CRS_TB_FLIP_COPY(dut.u_fail)
      7: `CRS_TB_FLIP_COPY(dut.u_window_first)
      8: `CRS_TB_FLIP_COPY(dut.u_window_second)
      9: `CRS_TB_FLIP_COPY(dut.u_bad_set)
      11: `CRS_TB_FLIP_COPY(dut.g_bank[0].u_bank.g_macro[0].u_ram.u_init_word)
      12: `CRS_TB_FLIP_COPY(dut.g_bank[0].u_bank.g_macro[0].u_ram.u_scrub.u_sweep_word)
      13: `CRS_TB_FLIP_COPY(dut.g_bank[0].u_bank.g_macro[0].u_ram.u_scrub.u_wb_word)
      14: `CRS_TB_FLIP_COPY(dut.g_bank[0].u_bank.g_macro[0].u_ram.g_macro.u_user_wb_word)
      15: `CRS_TB_FLIP_COPY(dut.u_store.u_init_word)
      16: `CRS_TB_FLIP_COPY(dut.u_store.u_scrub.u_sweep_word)
      17: `CRS_TB_FLIP_COPY(dut.u_store.u_scrub.u_wb_word)
      18: `CRS_TB_FLIP_COPY(dut.u_store.g_flop.u_user_wb_word)
      19: `CRS_TB_FLIP_COPY(dut.u_port)
      20: `CRS_TB_FLIP_COPY(dut.g_hold[0].u_report)
      21: `CRS_TB_FLIP_COPY(dut.g_hold[1].u_report)
      22: `CRS_TB_FLIP_COPY(dut.g_hold[2].u_report)
      23: `CRS_TB_FLIP_COPY(dut.g_hold[3].u_report)
      24: `CRS_TB_FLIP_COPY(dut.g_hold[4].u_report)
      25: `CRS_TB_FLIP_COPY(dut.g_hold[5].u_report)
      26: `CRS_TB_FLIP_COPY(dut.g_hold[6].u_report)
      27: `CRS_TB_FLIP_COPY(dut.g_hold[7].u_report)
      28: `CRS_TB_FLIP_COPY(dut.g_hold[8].u_report)
      29: `CRS_TB_FLIP_COPY(dut.g_hold[9].u_report)
      30: `CRS_TB_FLIP_COPY(dut.g_hold[10].u_report)
      31: `CRS_TB_FLIP_COPY(dut.g_hold[11].u_report)
      default: `CRS_TB_FLIP_COPY(dut.u_report_wait)
    endcase
  endtask

  // one or two bits, the second in the same copy, in the same place of another copy or anywhere
  // in another copy
  task automatic flip_word(input int target, input int bits);
    int width = tmr_width(target);
    int copy = tm_random(0, 2);
    int bit_index = tm_random(0, width - 1);
    int other_copy = (copy + tm_random(1, 2)) % 3;
    int other_bit = (bit_index + tm_random(1, width - 1)) % width;
    flip_copy(target, copy, bit_index);
    if (bits == 2) begin
      case (tm_random(0, 2))
        0: flip_copy(target, copy, other_bit);
        1: flip_copy(target, other_copy, bit_index);
        default: flip_copy(target, other_copy, tm_random(0, width - 1));
      endcase
    end
    tmr_flips++;
    tmr_target_flips[target]++;
  endtask

  always @(posedge clk) if (rst_n && tmr_fix) tmr_fixes <= tmr_fixes + 1;

  localparam [2:0] ST_WALK = 3'd3;
  localparam [2:0] ST_RANK = 3'd4;

  initial begin
    int target;
    int waited;
    if (!$value$plusargs("tmr_upset=%d", tmr_upset)) tmr_upset = 0;
    wrapper_upset = $test$plusargs("wrapper_upset");
    if (wrapper_upset) begin
      forever begin
        @(posedge clk);
        if (rst_n && fv_valid && fv_last) begin
          @(negedge clk);
          repeat (tm_random(0, 60)) @(negedge clk);
          flip_word(WRAPPER_FIRST + tmr_events % WRAPPER_TARGETS, 1);
          tmr_events++;
        end
      end
    end
    if (tmr_upset != 0) begin
      forever begin
        @(posedge clk);
        if (rst_n && fv_valid && fv_last) begin
          @(negedge clk);
          target = tmr_events % TMR_TARGETS;
          tmr_events++;
          waited = 0;
          // the walk and the ranking words are flipped while they are in use
          if (target == 1) begin
            while (dut.state != ST_RANK && waited < TIMEOUT) begin
              @(negedge clk);
              waited++;
            end
          end else if (target >= 3) begin
            while (dut.state != ST_WALK && waited < TIMEOUT) begin
              @(negedge clk);
              waited++;
            end
            repeat (tm_random(0, 40)) @(negedge clk);
          end else begin
            repeat (tm_random(0, 60)) @(negedge clk);
          end
          if (target == 1 || target >= 3) begin
            if (dut.state == (target == 1 ? ST_RANK : ST_WALK)) flip_word(target, tmr_upset);
          end else if (!res_valid) begin
            flip_word(target, tmr_upset);
          end
        end
      end
    end
  end

  // Window upsets: with +window_upset=1 one bit, with +window_upset=2 two bits, of the window
  // stages, the report waits or the bad-bank word are flipped every few cycles through the whole
  // run, half of those of the stages while a request is in them, the bad-bank word in every cycle
  // that sends a pulse and the report waits in every cycle that holds a report. Every window
  // response is checked against the model in request order, a bank may turn BAD only where the
  // sequence planted an uncorrectable word, every planted error must be logged, and each flip must
  // give one tmr_fix.
  int window_upset = 0;
  int window_flips = 0;
  int window_busy_flips = 0;
  int window_pulse_flips = 0;
  int window_target_flips[4] = '{default: 0};
  int window_wait_flips = 0;
  bit planted_bad[2] = '{0, 0};
  bit window_flips_on = 1'b1;

  initial begin
    int target;
    if (!$value$plusargs("window_upset=%d", window_upset)) window_upset = 0;
    if (window_upset != 0) begin
      @(posedge rst_n);
      forever begin
        @(negedge clk);
        if (window_flips_on && bank_bad_set != 2'b00) begin
          flip_word(9, window_upset);
          window_pulse_flips++;
          window_flips++;
          window_target_flips[2]++;
          @(negedge clk);
        end else if (window_flips_on && dut.hold_valid != '0) begin
          // the wait word, the port or the place of a waiting report
          case (tm_random(0, 2))
            0: flip_word(10, window_upset);
            1: flip_word(19, window_upset);
            default: begin
              for (int k = 0; k < 12; k++) begin
                if (dut.hold_valid[k]) begin
                  flip_word(20 + k, window_upset);
                  break;
                end
              end
            end
          endcase
          window_wait_flips++;
          window_flips++;
          window_target_flips[3]++;
          @(negedge clk);
        end else if (window_flips_on && tm_random(0, 5) == 0) begin
          target = 7 + tm_random(0, 2);
          if (target != 9 && tm_random(0, 1) == 0) begin
            // wait for a request in the stage
            for (int k = 0; k < 8; k++) begin
              if (target == 7 ? dut.w1_valid : dut.w2_valid) break;
              @(negedge clk);
            end
          end
          if ((target == 7 && dut.w1_valid) || (target == 8 && dut.w2_valid)) window_busy_flips++;
          flip_word(target, window_upset);
          window_flips++;
          window_target_flips[target-7]++;
          @(negedge clk);
        end
      end
    end
  end

  // register file side: sticky BAD, pulses and reports
  always @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (rst_n && bank_bad_set[b]) begin
        bank_bad[b] <= 1'b1;
        bad_set_seen[b] <= bad_set_seen[b] + 1;
      end
      if (bank_clear[b]) bank_bad[b] <= 1'b0;
    end
    if (rst_n && err_valid) begin
      err_seen_count <= err_seen_count + 1;
      err_seen_mem   <= int'(err_mem);
      err_seen_addr  <= int'(err_addr);
      err_seen_ue    <= int'(err_ue);
    end
  end

  // window responses, in request order
  always @(posedge clk) begin
    if (rst_n && bank_rsp_valid) begin
      if (rsp_expect_q.size() == 0) begin
        errors++;
        $error("window: response with no request outstanding");
      end else begin
        logic [55:0] expect_data;
        logic        expect_check;
        logic        expect_ue;
        expect_data  = rsp_expect_q.pop_front();
        expect_check = rsp_check_q.pop_front();
        expect_ue    = rsp_ue_q.pop_front();
        checks++;
        if (expect_check && (bank_rsp_data !== expect_data || bank_rsp_ue !== expect_ue)) begin
          errors++;
          $error("window: read expected %014h ue %0d, seen %014h ue %0d", expect_data, expect_ue,
                 bank_rsp_data, bank_rsp_ue);
        end
      end
    end
  end

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // one window request; a read compares its data unless check is 0
  task automatic window(input bit write, input bit bank, input bit root, input int addr,
                        input logic [55:0] data, input logic [55:0] expect_data, input bit check,
                        input bit expect_ue = 1'b0);
    int waited = 0;
    bank_req_valid = 1'b1;
    bank_req_write = write;
    bank_req_bank  = bank;
    bank_req_root  = root;
    bank_req_addr  = addr[12:0];
    bank_req_data  = data;
    #1;
    while (!bank_req_ready) begin
      @(negedge clk);
      #1;
      waited++;
      if (waited > TIMEOUT) begin
        $display("RESULT tb_tree FAIL errors=%0d", errors + 1);
        $fatal(1, "window: request to bank %0d never accepted", bank);
      end
    end
    @(negedge clk);
    rsp_expect_q.push_back(write ? 56'd0 : expect_data);
    rsp_check_q.push_back(check);
    rsp_ue_q.push_back(write ? 1'b0 : expect_ue);
    bank_req_valid = 1'b0;
    if (tm_random(0, 3) == 0) wait_cycles(tm_random(1, 3));
  endtask

  task automatic drain_window();
    int waited = 0;
    while (rsp_expect_q.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > 100) begin
        $display("RESULT tb_tree FAIL errors=%0d", errors + 1);
        $fatal(1, "window: %0d responses missing", rsp_expect_q.size());
      end
    end
  endtask

  task automatic load_bank(input int bank);
    for (int n = 0; n < 8192; n++) begin
      if (tm_used(bank, n) != 0) window(1'b1, bank[0], 1'b0, n, tm_node(bank, n), 56'd0, 1'b0);
    end
    for (int t = 0; t < 64; t++) window(1'b1, bank[0], 1'b1, t, 56'(tm_root(bank, t)), 56'd0, 1'b0);
    // read back a sample, unwritten nodes included
    for (int k = 0; k < 24; k++) begin
      automatic int n = tm_random(0, 8191);
      window(1'b0, bank[0], 1'b0, n, 56'd0, tm_node(bank, n), 1'b1);
    end
    for (int k = 0; k < 8; k++) begin
      int t = tm_random(0, 63);
      window(1'b0, bank[0], 1'b1, t, 56'd0, 56'(tm_root(bank, t)), 1'b1);
    end
    drain_window();
    loaded[bank] = 1;
  endtask

  // feature values are kept in the model and replayed from there
  int feature_copy[64];

  task automatic set_features();
    for (int i = 0; i < 64; i++) begin
      int v = tm_random(-45, 45);
      if (tm_random(0, 5) == 0) v = tm_random(-32768, 32767);
      feature_copy[i] = v;
      tm_set_feature(i, v);
    end
  endtask

  task automatic set_slot(input bit slot, input bit bank, input int trees, input int classes,
                          input int lowconf, input bit fe_ue);
    logic [SLOT_W-1:0] fields;
    for (int k = 0; k < SLOT_W; k++) fields[k] = tm_random(0, 1) != 0;
    fields[`CRS_SLOT_BANK] = bank;
    fields[`CRS_SLOT_TREES_MSB:`CRS_SLOT_TREES_LSB] = trees[6:0];
    fields[`CRS_SLOT_CLASSES_MSB:`CRS_SLOT_CLASSES_LSB] = classes[3:0];
    fields[`CRS_SLOT_LOWCONF_MSB:`CRS_SLOT_LOWCONF_LSB] = lowconf[23:0];
    fields[`CRS_SLOT_FLAGS_LSB+`CRS_SFLAG_FE_UE] = fe_ue;
    slot_info[slot*SLOT_W+:SLOT_W] = fields;
    for (int k = 0; k < SLOT_W; k++) slot_info[(1-slot)*SLOT_W+k] = tm_random(0, 1) != 0;
  endtask

  // one event: vector in, result checked against the model
  task automatic run_event(input bit bank, input int trees, input int classes, input int lowconf,
                           input bit vector_ue, input bit fe_ue, input string label,
                           output int latency);
    bit slot;
    int waited;
    longint start_cycle;
    int expect_bad;
    slot   = tm_random(0, 1) != 0;
    waited = 0;
    #1;
    while (!tree_ready) begin
      @(negedge clk);
      #1;
      waited++;
      if (waited > TIMEOUT) begin
        $display("RESULT tb_tree FAIL errors=%0d", errors + 1);
        $fatal(1, "%s: tree_ready never rose", label);
      end
    end
    if (window_upset != 0) begin
      checks++;
      if (bank_bad[bank] != planted_bad[bank])
        fail($sformatf("%s: bank %0d BAD is %0d, the sequence planted %0d", label, bank,
                       bank_bad[bank], planted_bad[bank]));
    end
    set_slot(slot, bank, trees, classes, lowconf, fe_ue);
    for (int i = 0; i < 64; i++) begin
      fv_valid = 1'b1;
      fv_index = i[5:0];
      fv_data  = feature_copy[i][15:0];
      fv_slot  = slot;
      fv_last  = (i == 63);
      fv_ue    = (i == 63) && vector_ue;
      @(negedge clk);
      #1;
      if (i == 0 && tree_ready) fail($sformatf("%s: tree_ready high after the first entry", label));
    end
    fv_valid = 1'b0;
    fv_last  = 1'b0;
    fv_ue    = 1'b0;
    expect_bad = bank_bad[bank];
    start_cycle = cycle;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT) begin
        $display("RESULT tb_tree FAIL errors=%0d", errors + 1);
        $fatal(1, "%s: no result", label);
      end
    end while (!res_valid);
    latency = int'(cycle - start_cycle);
    tm_run(bank, trees, classes, lowconf, vector_ue, fe_ue, expect_bad);
    checks++;
    if (res_class !== tm_class()[3:0] || res_margin !== tm_margin()[23:0] ||
        res_flags !== tm_flags()[7:0] || res_slot !== slot) begin
      fail($sformatf(
           "%s: bank %0d trees %0d classes %0d lowconf %0d: expected class %0d margin %0d flags %02h slot %0d, seen class %0d margin %0d flags %02h slot %0d",
           label,
           bank,
           trees,
           classes,
           lowconf,
           tm_class(),
           tm_margin(),
           tm_flags(),
           slot,
           res_class,
           res_margin,
           res_flags,
           res_slot
           ));
    end
    for (int c = 0; c < 8; c++) begin
      checks++;
      if (res_scores[c*24+:24] !== tm_score(c) [23:0]) begin
        fail($sformatf(
             "%s: class %0d score expected %0d, seen %0d",
             label,
             c,
             tm_score(
                 c
             ),
             $signed(
                 res_scores[c*24+:24]
             )
             ));
      end
    end
  endtask

  // macro upsets, the model's flip_bit needs a constant path
  task automatic flip_node(input int bank, input int n, input int bit_index);
    int m = n >> 11;
    int a = n & 2047;
    case (bank * 4 + m)
      0: dut.g_bank[0].u_bank.g_macro[0].u_ram.g_macro.u_ram.u_macro.flip_bit(a, bit_index);
      1: dut.g_bank[0].u_bank.g_macro[1].u_ram.g_macro.u_ram.u_macro.flip_bit(a, bit_index);
      2: dut.g_bank[0].u_bank.g_macro[2].u_ram.g_macro.u_ram.u_macro.flip_bit(a, bit_index);
      3: dut.g_bank[0].u_bank.g_macro[3].u_ram.g_macro.u_ram.u_macro.flip_bit(a, bit_index);
      4: dut.g_bank[1].u_bank.g_macro[0].u_ram.g_macro.u_ram.u_macro.flip_bit(a, bit_index);
      5: dut.g_bank[1].u_bank.g_macro[1].u_ram.g_macro.u_ram.u_macro.flip_bit(a, bit_index);
      6: dut.g_bank[1].u_bank.g_macro[2].u_ram.g_macro.u_ram.u_macro.flip_bit(a, bit_index);
      default: dut.g_bank[1].u_bank.g_macro[3].u_ram.g_macro.u_ram.u_macro.flip_bit(a, bit_index);
    endcase
  endtask

  task automatic flip_root(input int bank, input int t, input int bit_index);
    if (bank == 0) dut.g_bank[0].u_bank.u_root.g_flop.u_ram.u_upset.flip_bit(t, bit_index);
    else dut.g_bank[1].u_bank.u_root.g_flop.u_ram.u_upset.flip_bit(t, bit_index);
  endtask

  function automatic logic [63:0] peek_node(input int bank, input int n);
    int m = n >> 11;
    logic [10:0] a = 11'(n & 2047);
    case (bank * 4 + m)
      0: return dut.g_bank[0].u_bank.g_macro[0].u_ram.g_macro.u_ram.u_macro.peek(a);
      1: return dut.g_bank[0].u_bank.g_macro[1].u_ram.g_macro.u_ram.u_macro.peek(a);
      2: return dut.g_bank[0].u_bank.g_macro[2].u_ram.g_macro.u_ram.u_macro.peek(a);
      3: return dut.g_bank[0].u_bank.g_macro[3].u_ram.g_macro.u_ram.u_macro.peek(a);
      4: return dut.g_bank[1].u_bank.g_macro[0].u_ram.g_macro.u_ram.u_macro.peek(a);
      5: return dut.g_bank[1].u_bank.g_macro[1].u_ram.g_macro.u_ram.u_macro.peek(a);
      6: return dut.g_bank[1].u_bank.g_macro[2].u_ram.g_macro.u_ram.u_macro.peek(a);
      default: return dut.g_bank[1].u_bank.g_macro[3].u_ram.g_macro.u_ram.u_macro.peek(a);
    endcase
  endfunction

  // a node on the walk of some tree, or -1
  function automatic int path_node(input int bank, input int trees, output int tree);
    for (int k = 0; k < 50; k++) begin
      int t = tm_random(0, trees - 1);
      int step = tm_random(0, 7);
      int n = tm_path_node(bank, t, step);
      if (n >= 0) begin
        tree = t;
        return n;
      end
    end
    tree = 0;
    return tm_path_node(bank, 0, 0);
  endfunction

  // a directed case must reach its own flag
  task automatic expect_flag(input int flag, input string label);
    checks++;
    if (!res_flags[flag]) fail($sformatf("%s: flag bit %0d not set", label, flag));
  endtask

  task automatic clear_bank(input int bank);
    int busy_cycles = 0;
    bank_clear[bank] = 1'b1;
    @(negedge clk);
    bank_clear[bank] = 1'b0;
    @(negedge clk);
    while (bank_init_busy[bank]) begin
      @(negedge clk);
      busy_cycles++;
      if (busy_cycles > 5000) begin
        $display("RESULT tb_tree FAIL errors=%0d", errors + 1);
        $fatal(1, "bank_clear: sweep of bank %0d never ended", bank);
      end
    end
    checks++;
    if (busy_cycles < 2000)
      fail($sformatf("bank_clear: sweep of bank %0d took %0d cycles", bank, busy_cycles));
    tm_clear_bank(bank);
    loaded[bank] = 0;
    planted_bad[bank] = 1'b0;
  endtask

  int latency;
  int trees;
  int classes;
  int depth;
  int lowconf;
  int bank;
  int tree;
  int node;
  int margin;
  int reports_before;
  int built_trees[2];
  int built_classes[2];


  // Control checks: with +ctl_upset one bit of a register under a check bit is flipped in an
  // event, at a random time of the walk or the ranking. The engine must report it once as an
  // uncorrectable word of memory CRS_MEM_CTL_TREE (address 0 for the engine, 1 for the walkers)
  // and raise ctl_abort once. The testbench then clears the event as the record writer does, two
  // cycles after ctl_abort, and the next event must give the model's result. With +clear_mid the
  // clear comes at a random time without a flip, and nothing may be reported.
  localparam CTL_TARGETS = 31;
  int ctl_flips = 0;
  int ctl_found = 0;
  int ctl_aborts = 0;
  int ctl_clears = 0;
  int ctl_target_flips[CTL_TARGETS] = '{default: 0};
  int ue_total = 0;

  always @(posedge clk) begin
    if (rst_n && ctl_abort) ctl_aborts <= ctl_aborts + 1;
    if (rst_n) ue_total <= ue_total + int'(err_ue_count);
  end

  // Flips one bit of register target and returns the expected report address, or -1 when the
  // register is not under a check at this moment (a walker context whose walker has stopped).
  function automatic int flip_control(input int target);
    int w;
    int idx;
    case (target)
      0: begin
        idx = tm_random(0, 23);
        dut.lowconf_reg[idx] = ~dut.lowconf_reg[idx];
        return 0;
      end
      1: begin
        dut.fe_ue_reg ^= 1'b1;
        return 0;
      end
      2: begin
        dut.no_bank_reg ^= 1'b1;
        return 0;
      end
      3: begin
        dut.malformed_reg ^= 1'b1;
        return 0;
      end
      4: begin
        dut.bank_ue_reg ^= 1'b1;
        return 0;
      end
      5: begin
        dut.window_ue_reg ^= 1'b1;
        return 0;
      end
      6: begin
        idx = tm_random(0, 23);
        dut.best_reg[idx] = ~dut.best_reg[idx];
        return 0;
      end
      7: begin
        idx = tm_random(0, 23);
        dut.second_reg[idx] = ~dut.second_reg[idx];
        return 0;
      end
      8: begin
        idx = tm_random(0, 2);
        dut.best_class_reg[idx] = ~dut.best_class_reg[idx];
        return 0;
      end
      9: begin
        dut.res_valid_reg ^= 1'b1;
        return 0;
      end
      10: begin
        idx = tm_random(0, 3);
        dut.res_class_reg[idx] = ~dut.res_class_reg[idx];
        return 0;
      end
      11: begin
        idx = tm_random(0, 23);
        dut.res_margin_reg[idx] = ~dut.res_margin_reg[idx];
        return 0;
      end
      12: begin
        idx = tm_random(0, 7);
        dut.res_flags_reg[idx] = ~dut.res_flags_reg[idx];
        return 0;
      end
      13: begin
        idx = tm_random(0, 1);
        dut.u_walker.phase_reg[idx] = ~dut.u_walker.phase_reg[idx];
        return 1;
      end
      14: begin
        idx = tm_random(0, 3);
        dut.u_walker.cont_reg[idx] = ~dut.u_walker.cont_reg[idx];
        return 1;
      end
      15: begin
        dut.u_walker.r1_valid_reg ^= 1'b1;
        return 1;
      end
      16: begin
        dut.u_walker.r2_valid_reg ^= 1'b1;
        return 1;
      end
      17: begin
        if (tm_random(0, 1) == 0) begin
          idx = tm_random(0, 1);
          dut.u_walker.root_head_reg[idx] = ~dut.u_walker.root_head_reg[idx];
        end
        else begin
          idx = tm_random(0, 1);
          dut.u_walker.root_tail_reg[idx] = ~dut.u_walker.root_tail_reg[idx];
        end
        return 1;
      end
      18: begin
        idx = tm_random(0, 2);
        dut.u_walker.root_count_reg[idx] = ~dut.u_walker.root_count_reg[idx];
        return 1;
      end
      19: begin
        idx = tm_random(0, 55);
        dut.u_walker.root_fifo_reg[idx] = ~dut.u_walker.root_fifo_reg[idx];
        return 1;
      end
      20: begin
        dut.u_walker.a1_valid_reg ^= 1'b1;
        return 1;
      end
      21: begin
        dut.u_walker.a2_valid_reg ^= 1'b1;
        return 1;
      end
      22: begin
        if (tm_random(0, 1) == 0) begin
          idx = tm_random(0, 1);
          dut.u_walker.a1_walker_reg[idx] = ~dut.u_walker.a1_walker_reg[idx];
        end
        else begin
          idx = tm_random(0, 1);
          dut.u_walker.a2_walker_reg[idx] = ~dut.u_walker.a2_walker_reg[idx];
        end
        return 1;
      end
      23: begin
        if (tm_random(0, 1) == 0) begin
          idx = tm_random(0, 3);
          dut.u_walker.a1_depth_reg[idx] = ~dut.u_walker.a1_depth_reg[idx];
        end
        else begin
          idx = tm_random(0, 3);
          dut.u_walker.a2_depth_reg[idx] = ~dut.u_walker.a2_depth_reg[idx];
        end
        return 1;
      end
      24: begin
        dut.u_walker.leaf_valid_reg ^= 1'b1;
        return 1;
      end
      25: begin
        case (tm_random(0, 2))
          0: dut.u_walker.malformed_reg ^= 1'b1;
          1: dut.u_walker.bank_ue_reg ^= 1'b1;
          default: dut.u_walker.window_ue_reg ^= 1'b1;
        endcase
        return 1;
      end
      26: begin
        idx = tm_random(0, 2);
        dut.u_walker.leaf_class_reg[idx] = ~dut.u_walker.leaf_class_reg[idx];
        return 1;
      end
      default: begin
        // walker contexts: depth, threshold, left and right child
        for (int k = 0; k < 4; k++) begin
          w = (k + tm_random(0, 3)) % 4;
          if (dut.u_walker.cont_reg[w]) begin
            case (target)
              27: begin
                idx = w*4+tm_random(0, 3);
                dut.u_walker.depth_reg[idx] = ~dut.u_walker.depth_reg[idx];
              end
              28: begin
                idx = w*16+tm_random(0, 15);
                dut.u_walker.threshold_reg[idx] = ~dut.u_walker.threshold_reg[idx];
              end
              29: begin
                idx = w*13+tm_random(0, 12);
                dut.u_walker.left_reg[idx] = ~dut.u_walker.left_reg[idx];
              end
              default: begin
                idx = w*13+tm_random(0, 12);
                dut.u_walker.right_reg[idx] = ~dut.u_walker.right_reg[idx];
              end
            endcase
            return 1;
          end
        end
        return -1;
      end
    endcase
  endfunction

  // one event that ends in a clear, with a flip first when flip_target is 0 or more
  task automatic run_cleared_event(input bit bank, input int trees, input int classes,
                                   input int flip_target, input int delay, input string label);
    bit slot;
    int waited;
    int expect_addr;
    int reports_before;
    int ue_before;
    int aborts_before;
    longint flip_cycle;
    slot = tm_random(0, 1) != 0;
    waited = 0;
    #1;
    while (!tree_ready) begin
      @(negedge clk);
      #1;
      if (++waited > TIMEOUT) begin
        $display("RESULT tb_tree FAIL errors=%0d", errors + 1);
        $fatal(1, "%s: tree_ready never rose", label);
      end
    end
    set_slot(slot, bank, trees, classes, 100, 1'b0);
    for (int i = 0; i < 64; i++) begin
      fv_valid = 1'b1;
      fv_index = i[5:0];
      fv_data  = feature_copy[i][15:0];
      fv_slot  = slot;
      fv_last  = (i == 63);
      fv_ue    = 1'b0;
      @(negedge clk);
    end
    fv_valid = 1'b0;
    fv_last  = 1'b0;
    repeat (delay) @(negedge clk);
    reports_before = err_seen_count;
    ue_before = ue_total;
    aborts_before = ctl_aborts;
    dut.u_checker.control_upset = 1'b1;
    dut.u_walker.u_checker.control_upset = 1'b1;
    expect_addr = -1;
    if (flip_target >= 0) begin
      expect_addr = flip_control(flip_target);
      if (expect_addr < 0) expect_addr = flip_control(tm_random(13, 26));
      ctl_flips++;
      ctl_target_flips[flip_target]++;
      flip_cycle = cycle;
      // the check is registered, so ctl_abort rises at the first edge after the flip, and the
      // pulse count shows it one edge later
      waited = 0;
      while (ctl_aborts == aborts_before && waited < 8) begin
        @(negedge clk);
        waited++;
      end
      checks++;
      if (ctl_aborts == aborts_before) begin
        fail($sformatf("%s: flip of control register %0d gave no ctl_abort", label, flip_target));
      end else begin
        ctl_found++;
        if (cycle - flip_cycle != 2)
          fail($sformatf("%s: ctl_abort %0d cycles after the flip of register %0d", label,
                         cycle - flip_cycle, flip_target));
      end
    end
    event_clear = 1'b1;
    @(negedge clk);
    event_clear = 1'b0;
    ctl_clears++;
    wait_cycles(12);
    checks += 3;
    if (flip_target >= 0) begin
      if (ctl_aborts != aborts_before + 1)
        fail($sformatf("%s: %0d ctl_abort pulses for one flip of register %0d", label,
                       ctl_aborts - aborts_before, flip_target));
      if (err_seen_count != reports_before + 1 || err_seen_mem != `CRS_MEM_CTL_TREE ||
          err_seen_addr != expect_addr || err_seen_ue != 1)
        fail($sformatf(
             "%s: flip of register %0d: %0d reports, last memory %0d address %0d ue %0d, expected one of memory %0d address %0d",
             label, flip_target, err_seen_count - reports_before, err_seen_mem, err_seen_addr,
             err_seen_ue, `CRS_MEM_CTL_TREE, expect_addr));
      if (ue_total != ue_before + 1)
        fail($sformatf("%s: flip of register %0d counted %0d uncorrectable", label, flip_target,
                       ue_total - ue_before));
    end else begin
      if (ctl_aborts != aborts_before || err_seen_count != reports_before || ue_total != ue_before)
        fail($sformatf("%s: a clear without a flip gave %0d aborts and %0d reports", label,
                       ctl_aborts - aborts_before, err_seen_count - reports_before));
    end
    checks++;
    if (!tree_ready) fail($sformatf("%s: engine not idle after the clear", label));
    dut.u_checker.control_upset = 1'b0;
    dut.u_walker.u_checker.control_upset = 1'b0;
  endtask

  // Result upsets: with +result_upset one bit of the result registers is flipped in the cycle
  // that gives the result. The record writer would take that result before the abort's clear, so
  // the engine must hold it back, raise ctl_abort once and report it once with address 0. The
  // testbench then clears the event as the record writer does, and the next event must give the
  // model's result.
  int result_flips = 0;
  int result_given = 0;

  task automatic run_result_upset(input bit bank, input int trees, input int classes,
                                  input int target, input string label);
    bit slot;
    int waited;
    int reports_before;
    int ue_before;
    int aborts_before;
    int idx;
    slot = tm_random(0, 1) != 0;
    waited = 0;
    #1;
    while (!tree_ready) begin
      @(negedge clk);
      #1;
      if (++waited > TIMEOUT) begin
        $display("RESULT tb_tree FAIL errors=%0d", errors + 1);
        $fatal(1, "%s: tree_ready never rose", label);
      end
    end
    set_slot(slot, bank, trees, classes, 100, 1'b0);
    for (int i = 0; i < 64; i++) begin
      fv_valid = 1'b1;
      fv_index = i[5:0];
      fv_data  = feature_copy[i][15:0];
      fv_slot  = slot;
      fv_last  = (i == 63);
      fv_ue    = 1'b0;
      @(negedge clk);
    end
    fv_valid = 1'b0;
    fv_last  = 1'b0;
    waited = 0;
    while (!dut.res_valid_reg) begin
      @(negedge clk);
      if (++waited > TIMEOUT) begin
        $display("RESULT tb_tree FAIL errors=%0d", errors + 1);
        $fatal(1, "%s: no result", label);
      end
    end
    reports_before = err_seen_count;
    ue_before = ue_total;
    aborts_before = ctl_aborts;
    dut.u_checker.control_upset = 1'b1;
    dut.u_walker.u_checker.control_upset = 1'b1;
    case (target)
      0: begin
        idx = tm_random(0, 3);
        dut.res_class_reg[idx] = ~dut.res_class_reg[idx];
      end
      1: begin
        idx = tm_random(0, 23);
        dut.res_margin_reg[idx] = ~dut.res_margin_reg[idx];
      end
      default: begin
        idx = tm_random(0, 7);
        dut.res_flags_reg[idx] = ~dut.res_flags_reg[idx];
      end
    endcase
    result_flips++;
    // the result is due at the next edge, and nothing of it may leave from now on
    for (int c = 0; c < 4; c++) begin
      #1;
      checks++;
      if (res_valid) begin
        result_given++;
        fail($sformatf("%s: result given with a flipped register %0d (class %0d)", label, target,
                       res_class));
      end
      @(negedge clk);
    end
    checks++;
    if (ctl_aborts != aborts_before + 1)
      fail($sformatf("%s: %0d ctl_abort pulses for one flip of result register %0d", label,
                     ctl_aborts - aborts_before, target));
    event_clear = 1'b1;
    @(negedge clk);
    event_clear = 1'b0;
    wait_cycles(12);
    checks += 3;
    if (ctl_aborts != aborts_before + 1)
      fail($sformatf("%s: %0d ctl_abort pulses after the clear", label, ctl_aborts - aborts_before));
    if (err_seen_count != reports_before + 1 || err_seen_mem != `CRS_MEM_CTL_TREE ||
        err_seen_addr != 0 || err_seen_ue != 1)
      fail($sformatf("%s: %0d reports, last memory %0d address %0d ue %0d, expected one of memory %0d address 0",
                     label, err_seen_count - reports_before, err_seen_mem, err_seen_addr, err_seen_ue,
                     `CRS_MEM_CTL_TREE));
    if (ue_total != ue_before + 1)
      fail($sformatf("%s: %0d uncorrectable counted, expected one", label, ue_total - ue_before));
    if (!tree_ready) fail($sformatf("%s: engine not idle after the clear", label));
    dut.u_checker.control_upset = 1'b0;
    dut.u_walker.u_checker.control_upset = 1'b0;
  endtask

  task automatic result_checks();
    for (int e = 0; e < 24; e++) begin
      bank = e % 2;
      if (e % 8 == 0 || !loaded[bank]) begin
        trees = tm_random(1, 32);
        classes = tm_random(2, 8);
        tm_build(bank, seed * 12000 + e, trees, tm_random(1, 6), classes, 0);
        load_bank(bank);
        built_trees[bank] = trees;
        built_classes[bank] = classes;
      end
      set_features();
      run_result_upset(bank[0], built_trees[bank], built_classes[bank], e % 3,
                       $sformatf("result flip e%0d", e));
      set_features();
      run_event(bank[0], built_trees[bank], built_classes[bank], tm_random(0, 3000), 1'b0, 1'b0,
                $sformatf("after result flip e%0d", e), latency);
    end
    $display("tb_tree: %0d result flips, %0d results given", result_flips, result_given);
  endtask

  task automatic control_checks(input bit flips);
    for (int e = 0; e < (flips ? 4 * CTL_TARGETS : 40); e++) begin
      bank = e % 2;
      if (e % 8 == 0 || !loaded[bank]) begin
        trees = tm_random(8, 64);
        classes = tm_random(2, 8);
        tm_build(bank, seed * 11000 + e, trees, tm_random(3, 8), classes, 0);
        load_bank(bank);
        built_trees[bank] = trees;
        built_classes[bank] = classes;
      end
      set_features();
      run_cleared_event(bank[0], built_trees[bank], built_classes[bank],
                        flips ? e % CTL_TARGETS : -1, tm_random(0, 200),
                        $sformatf("%s e%0d", flips ? "control flip" : "clear", e));
      set_features();
      run_event(bank[0], built_trees[bank], built_classes[bank], tm_random(0, 3000), 1'b0, 1'b0,
                $sformatf("after clear e%0d", e), latency);
    end
    $display("tb_tree: %0d control flips, %0d found, %0d ctl_abort pulses, %0d clears, by register %p",
             ctl_flips, ctl_found, ctl_aborts, ctl_clears, ctl_target_flips);
    if (flips) begin
      for (int t = 0; t < CTL_TARGETS; t++) begin
        checks++;
        if (ctl_target_flips[t] == 0) fail($sformatf("control checks: register %0d never flipped", t));
      end
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'(tm_random(0, 1));
    tm_build(0, seed, 1, 1, 2, 0);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // a write in the first cycle after reset is held until the sweep ends
    begin
      automatic longint issued = cycle;
      window(1'b1, 1'b0, 1'b1, 5, 56'd77, 56'd0, 1'b0);
      checks++;
      if (cycle - issued < 2000) fail("window: write accepted during the init sweep");
      window(1'b0, 1'b0, 1'b1, 5, 56'd0, 56'd77, 1'b1);
      drain_window();
    end

    if ($test$plusargs("result_upset")) begin
      result_checks();
      if (errors == 0 && checks > 0) $display("RESULT tb_tree PASS checks=%0d", checks);
      else $display("RESULT tb_tree FAIL errors=%0d", errors);
      $finish;
    end

    if ($test$plusargs("ctl_upset") || $test$plusargs("clear_mid")) begin
      control_checks($test$plusargs("ctl_upset"));
      if (errors == 0 && checks > 0) $display("RESULT tb_tree PASS checks=%0d", checks);
      else $display("RESULT tb_tree FAIL errors=%0d", errors);
      $finish;
    end

    // random ensembles on both banks
    for (int e = 0; e < 24; e++) begin
      bank = e % 2;
      trees = tm_random(1, 64);
      depth = tm_random(1, 8);
      classes = tm_random(2, 8);
      tm_build(bank, seed * 1000 + e, trees, depth, classes, 0);
      load_bank(bank);
      for (int v = 0; v < 3; v++) begin
        set_features();
        lowconf = tm_random(0, 3000);
        run_event(bank[0], trees, classes, lowconf, 1'b0, 1'b0, $sformatf("random e%0d v%0d", e, v),
                  latency);
      end
    end

    // class counts 2 to 8 with small scores, so classes tie
    for (classes = 2; classes <= 8; classes++) begin
      bank  = classes % 2;
      trees = tm_random(1, 64);
      tm_build(bank, seed * 2000 + classes, trees, tm_random(1, 8), classes, 1);
      load_bank(bank);
      for (int v = 0; v < 4; v++) begin
        set_features();
        run_event(bank[0], trees, classes, tm_random(0, 2), 1'b0, 1'b0, $sformatf(
                  "ties classes %0d", classes), latency);
      end
    end

    // margin at the low-confidence threshold
    bank  = 1;
    trees = 40;
    tm_build(bank, seed * 3000, trees, 6, 5, 0);
    load_bank(bank);
    for (int v = 0; v < 4; v++) begin
      set_features();
      tm_run(bank, trees, 5, 0, 0, 0, 0);
      margin = tm_margin();
      run_event(bank[0], trees, 5, margin, 1'b0, 1'b0, "margin equal", latency);
      run_event(bank[0], trees, 5, margin + 1, 1'b0, 1'b0, "margin below", latency);
      if (margin > 0) run_event(bank[0], trees, 5, margin - 1, 1'b0, 1'b0, "margin above", latency);
    end

    // window reads of the other bank while a walk runs
    bank  = 0;
    trees = 64;
    tm_build(0, seed * 3500, trees, 8, 8, 0);
    load_bank(0);
    set_features();
    fork
      run_event(1'b0, trees, 8, 100, 1'b0, 1'b0, "walk with window traffic", latency);
      begin
        wait_cycles(70);
        for (int k = 0; k < 40; k++) begin
          automatic int n = tm_random(0, 8191);
          window(1'b0, 1'b1, 1'b0, n, 56'd0, tm_node(1, n), 1'b1);
        end
        // the walked bank itself is held until the walk is over
        window(1'b0, 1'b0, 1'b0, tm_root(0, 3), 56'd0, tm_node(0, tm_root(0, 3)), 1'b1);
        drain_window();
      end
    join

    // malformed trees
    for (int e = 0; e < 4; e++) begin
      bank  = e % 2;
      trees = tm_random(1, 64);
      tm_build(bank, seed * 4000 + e, trees, tm_random(1, 8), 4, 2);
      load_bank(bank);
      set_features();
      run_event(bank[0], trees, 4, 10, 1'b0, 1'b0, "malformed", latency);
      expect_flag(`CRS_DFLAG_MALFORMED, "malformed");
    end

    // no trees, window and front-end errors
    set_features();
    run_event(1'b0, 0, 3, 5, 1'b0, 1'b0, "tree count 0", latency);
    expect_flag(`CRS_DFLAG_NO_BANK, "tree count 0");
    tm_build(0, seed * 5000, 20, 5, 6, 0);
    load_bank(0);
    set_features();
    run_event(1'b0, 20, 6, 50, 1'b1, 1'b0, "vector ue", latency);
    expect_flag(`CRS_DFLAG_WINDOW_UE, "vector ue");
    run_event(1'b0, 20, 6, 50, 1'b0, 1'b1, "front-end ue", latency);
    expect_flag(`CRS_DFLAG_UNCLASSIFIED, "front-end ue");

    // 64 trees whose walks read 8 nodes each
    tm_build(1, seed * 6000, 64, 8, 8, 3);
    load_bank(1);
    set_features();
    run_event(1'b1, 64, 8, 0, 1'b0, 1'b0, "full depth", latency);
    $display("tb_tree: 64 trees of depth 8 took %0d cycles from the last feature to the result",
             latency);
    checks++;
    if (latency > 600) fail($sformatf("full depth: %0d cycles, target 600", latency));

    // corrected node word: same result, one report
    tm_build(0, seed * 7000, 30, 8, 7, 0);
    load_bank(0);
    set_features();
    node = path_node(0, 30, tree);
    flip_node(0, node, tm_random(0, 55));
    reports_before = err_seen_count;
    run_event(1'b0, 30, 7, 20, 1'b0, 1'b0, "node ce", latency);
    wait_cycles(20);
    checks++;
    if (err_seen_count == reports_before || err_seen_ue != 0 ||
        err_seen_mem != `CRS_MEM_BANK0 + (node >> 11) || err_seen_addr != (node & 2047))
      fail($sformatf(
           "node ce: expected a report of memory %0d word %0d", 8 + (node >> 11), node & 2047));
    checks++;
    if (bad_set_seen[0] != 0) fail("node ce: bank marked bad");

    // uncorrectable node word: bank marked bad, then no bank, then clear and reload
    node = path_node(0, 30, tree);
    flip_node(0, node, 3);
    flip_node(0, node, 40);
    tm_set_node_ue(0, node);
    run_event(1'b0, 30, 7, 20, 1'b0, 1'b0, "node ue", latency);
    planted_bad[0] = 1'b1;
    expect_flag(`CRS_DFLAG_BANK_UE, "node ue");
    wait_cycles(4);
    checks++;
    if (bad_set_seen[0] == 0 || !bank_bad[0]) fail("node ue: bank_bad_set never pulsed");
    run_event(1'b0, 30, 7, 20, 1'b0, 1'b0, "bad bank", latency);
    expect_flag(`CRS_DFLAG_NO_BANK, "bad bank");
    clear_bank(0);
    checks++;
    if (bank_bad[0]) fail("bank_clear: bad flag still set");
    for (int k = 0; k < 16; k++) begin
      automatic int n = tm_random(0, 8191);
      window(1'b0, 1'b0, 1'b0, n, 56'd0, 56'd0, 1'b1);
    end
    window(1'b0, 1'b0, 1'b1, tm_random(0, 63), 56'd0, 56'd0, 1'b1);
    drain_window();
    tm_build(0, seed * 8000, 30, 8, 7, 0);
    load_bank(0);
    set_features();
    run_event(1'b0, 30, 7, 20, 1'b0, 1'b0, "after clear", latency);

    // uncorrectable root entry
    tree = tm_random(0, 29);
    flip_root(0, tree, 1);
    flip_root(0, tree, 7);
    tm_set_root_ue(0, tree);
    run_event(1'b0, 30, 7, 20, 1'b0, 1'b0, "root ue", latency);
    planted_bad[0] = 1'b1;
    expect_flag(`CRS_DFLAG_BANK_UE, "root ue");
    window(1'b0, 1'b0, 1'b1, tree, 56'd0, 56'd0, 1'b0, 1'b1);
    drain_window();
    clear_bank(0);

    // scrubber finds and fixes a corrected word in an idle bank
    tm_build(1, seed * 9000, 10, 4, 3, 0);
    load_bank(1);
    node = tm_root(1, 0);
    flip_node(1, node, 17);
    scrub_en = 1'b1;
    // with a tick every cycle a clean macro word takes two cycles
    for (int k = 0; k < 4400; k++) begin
      scrub_tick = 1'b1;
      @(negedge clk);
      progress_cycle = cycle;
    end
    scrub_tick = 1'b0;
    scrub_en   = 1'b0;
    wait_cycles(10);
    checks++;
    if (peek_node(
            1, node
        ) [55:0] !== tm_node(
            1, node
        ) [55:0] || peek_node(
            1, node
        ) [17] !== tm_node(
            1, node
        ) [17])
      fail($sformatf("scrub: word %0d of bank 1 not written back", node));

    window_flips_on = 1'b0;
    wait_cycles(10);
    checks++;
    if (tmr_fixes != tmr_flips) begin
      fail($sformatf("control upsets: %0d flips gave %0d tmr_fix pulses", tmr_flips, tmr_fixes));
    end
    if (window_upset != 0) begin
      $display("tb_tree: %0d window flips of %0d bits, %0d with a request in the stage, %0d in a bad-bank pulse, %0d with a report waiting, by word %p",
               window_flips, window_upset, window_busy_flips, window_pulse_flips,
               window_wait_flips, window_target_flips);
      checks += 2;
      if (window_busy_flips == 0 || window_pulse_flips == 0 || window_wait_flips == 0)
        fail("window upsets: no flip with a request in a stage, in a bad-bank pulse or with a report waiting");
      for (int t = 0; t < 4; t++)
        if (window_target_flips[t] == 0) fail($sformatf("window upsets: word %0d never flipped", t));
    end
    if (wrapper_upset) begin
      $display("tb_tree: %0d wrapper flips, %0d tmr_fix pulses", tmr_flips, tmr_fixes);
      for (int t = WRAPPER_FIRST; t < WRAPPER_FIRST + WRAPPER_TARGETS; t++) begin
        checks++;
        if (tmr_target_flips[t] == 0) fail($sformatf("wrapper upsets: word %0d never flipped", t));
      end
    end
    if (tmr_upset != 0) begin
      $display("tb_tree: %0d control flips of %0d bits, %0d tmr_fix pulses, by word %p", tmr_flips,
               tmr_upset, tmr_fixes, tmr_target_flips);
      for (int t = 0; t < TMR_TARGETS; t++) begin
        checks++;
        if (tmr_target_flips[t] == 0) fail($sformatf("control upsets: word %0d never flipped", t));
      end
    end
    if (errors == 0 && checks > 0) $display("RESULT tb_tree PASS checks=%0d", checks);
    else $display("RESULT tb_tree FAIL errors=%0d", errors);
    $finish;
  end

endmodule
