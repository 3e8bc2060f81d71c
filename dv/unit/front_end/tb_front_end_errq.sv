`timescale 1ns / 1ps
`include "crs_defs.vh"

module tb_front_end_errq;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        filter_err_valid = 1'b0;
  logic        filter_err_ue = 1'b0;
  logic [ 3:0] filter_err_addr = 4'd0;
  logic        filter_drop_valid = 1'b0;
  logic        filter_drop_ue = 1'b0;
  logic        ms_err_valid = 1'b0;
  logic        ms_err_ue = 1'b0;
  logic [ 3:0] ms_err_addr = 4'd0;
  logic        ms_drop_valid = 1'b0;
  logic        ms_drop_ue = 1'b0;
  wire         err_valid;
  wire         err_ue;
  wire  [ 5:0] err_mem;
  wire  [15:0] err_addr;
  wire  [ 2:0] err_ce_count;
  wire  [ 2:0] err_ue_count;
  wire         err_lost;
  wire         tmr_fix;

  always #5 clk = ~clk;

  crs_front_end_errq u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .filter_err_valid(filter_err_valid),
      .filter_err_ue(filter_err_ue),
      .filter_err_addr(filter_err_addr),
      .filter_drop_valid(filter_drop_valid),
      .filter_drop_ue(filter_drop_ue),
      .ms_err_valid(ms_err_valid),
      .ms_err_ue(ms_err_ue),
      .ms_err_addr(ms_err_addr),
      .ms_drop_valid(ms_drop_valid),
      .ms_drop_ue(ms_drop_ue),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost),
      .tmr_fix(tmr_fix)
  );

  int seed = 1;
  int cycles = 20000;
  longint cycle = 0;
  int checks = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // reference queue: waiting reports leave first, then the filter's, then the mean square's, one a
  // cycle, and a report that finds three ahead of it is lost
  typedef struct {
    bit ue;
    bit ms;
    bit [3:0] addr;
  } report_t;

  report_t queue[$];
  bit expect_valid = 0;
  bit expect_lost = 0;
  report_t expect_port;
  int ce_expected = 0;
  int ue_expected = 0;
  int ce_counted = 0;
  int ue_counted = 0;
  int reports = 0;
  int lost = 0;

  task automatic model_step();
    report_t found[$];
    found = queue;
    if (filter_err_valid) found.push_back('{filter_err_ue, 1'b0, filter_err_addr});
    if (ms_err_valid) found.push_back('{ms_err_ue, 1'b1, ms_err_addr});
    expect_lost = found.size() > 3 || filter_drop_valid || ms_drop_valid;
    expect_valid = found.size() > 0;
    if (expect_valid) expect_port = found.pop_front();
    while (found.size() > 2) void'(found.pop_back());
    queue = found;
    ce_expected += (filter_err_valid && !filter_err_ue) + (ms_err_valid && !ms_err_ue) +
        (filter_drop_valid && !filter_drop_ue) + (ms_drop_valid && !ms_drop_ue);
    ue_expected += (filter_err_valid && filter_err_ue) + (ms_err_valid && ms_err_ue) +
        (filter_drop_valid && filter_drop_ue) + (ms_drop_valid && ms_drop_ue);
  endtask

  task automatic compare();
    check(err_valid == expect_valid, $sformatf("cycle %0d: err_valid %0b, expected %0b", cycle,
                                               err_valid, expect_valid));
    check(err_lost == expect_lost, $sformatf("cycle %0d: err_lost %0b, expected %0b", cycle,
                                             err_lost, expect_lost));
    if (expect_valid) begin
      check(err_ue == expect_port.ue &&
                err_mem == (expect_port.ms ? `CRS_MEM_FE_MS : `CRS_MEM_FE_FILTER) &&
                err_addr == {12'd0, expect_port.addr}, $sformatf(
            "cycle %0d: report ue %0b memory %0d address %0d, expected ue %0b memory %0d address %0d",
            cycle, err_ue, err_mem, err_addr, expect_port.ue,
            expect_port.ms ? `CRS_MEM_FE_MS : `CRS_MEM_FE_FILTER, expect_port.addr));
      reports++;
    end
    lost += expect_lost;
  endtask

  // A flip of one copy of the port word, which holds the two waiting entries (bits 19 to 8), the
  // port's entry (7 to 2), valid (1) and lost (0). It is made in a cycle in which the bit is read:
  // an entry while it waits, the port's entry while it is valid, or the valid or lost bit.
  int flips = 0;
  int fixes = 0;

  `define CRS_TB_FLIP_PORT(copy, bit_index) \
    case (copy) \
      0: u_dut.u_port.g_copy[0].u_copy.word_reg[bit_index] = ~u_dut.u_port.g_copy[0].u_copy.word_reg[bit_index]; \
      1: u_dut.u_port.g_copy[1].u_copy.word_reg[bit_index] = ~u_dut.u_port.g_copy[1].u_copy.word_reg[bit_index]; \
      default: u_dut.u_port.g_copy[2].u_copy.word_reg[bit_index] = ~u_dut.u_port.g_copy[2].u_copy.word_reg[bit_index]; \
    endcase

  task automatic maybe_flip();
    int bit_index;
    if ($urandom % 8 != 0) return;
    if (queue.size() > 0 && $urandom % 2 == 0) bit_index = 8 + $urandom % (6 * queue.size());
    else if (err_valid && $urandom % 2 == 0) bit_index = 2 + $urandom % 6;
    else bit_index = $urandom % 2;
    `CRS_TB_FLIP_PORT($urandom % 3, bit_index)
    flips++;
  endtask

  // random reports, both memories in one cycle only while the queue has room for both, as the
  // front end's checker requires
  task automatic drive();
    int busy = $urandom % 4;
    filter_err_valid = busy != 0 && $urandom % 3 == 0;
    ms_err_valid = busy != 0 && $urandom % 3 == 0 && !(filter_err_valid && queue.size() > 1);
    filter_err_ue = $urandom % 4 == 0;
    ms_err_ue = $urandom % 4 == 0;
    filter_err_addr = 4'($urandom);
    ms_err_addr = 4'($urandom);
    filter_drop_valid = $urandom % 40 == 0;
    ms_drop_valid = $urandom % 40 == 0;
    filter_drop_ue = $urandom % 2;
    ms_drop_ue = $urandom % 2;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      ce_counted <= ce_counted + int'(err_ce_count);
      ue_counted <= ue_counted + int'(err_ue_count);
      fixes <= fixes + int'(tmr_fix);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (cycle = 0; cycle < cycles; cycle++) begin
      compare();
      drive();
      model_step();
      maybe_flip();
      @(negedge clk);
    end
    filter_err_valid = 1'b0;
    ms_err_valid = 1'b0;
    filter_drop_valid = 1'b0;
    ms_drop_valid = 1'b0;
    for (int i = 0; i < 8; i++) begin
      compare();
      model_step();
      @(negedge clk);
      cycle++;
    end
    check(ce_counted == ce_expected && ue_counted == ue_expected, $sformatf(
          "counts: CE %0d expected %0d, UE %0d expected %0d", ce_counted, ce_expected, ue_counted,
          ue_expected));
    check(fixes == flips, $sformatf("tmr_fix pulses %0d, expected %0d", fixes, flips));
    check(flips > 1000 && reports > 1000 && lost > 100, $sformatf(
          "too little exercised: %0d flips, %0d reports, %0d lost", flips, reports, lost));
    $display("tb_front_end_errq: %0d cycles, %0d reports, %0d lost, %0d flips, %0d fix pulses",
             cycle, reports, lost, flips, fixes);
    if (errors == 0 && checks > 0) $display("RESULT tb_front_end_errq PASS checks=%0d", checks);
    else $display("RESULT tb_front_end_errq FAIL errors=%0d", errors);
    $finish;
  end

endmodule
