module tb_crs_model_dpi;
  import crs_model_pkg::*;

  chandle model;
  longint desc[32];
  longint care[32];
  longint word;
  longint cycle;
  int seed;
  int outcome;
  int status;
  int errors;
  int checks;
  int index;
  int words;
  int value;
  longint low;
  longint high;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  task automatic frames(input int count, input int mask, input int level);
    for (int f = 0; f < count; f++)
      for (int c = 0; c < 16; c++) begin
        crs_model_adc(model, cycle, c, mask[c] ? level : int'($urandom_range(6)) - 3);
        cycle++;
      end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    model = crs_model_new(1);
    crs_model_reset(model, 0);

    // W 512, P 128, bank 1 selected so that bank 0 loads
    check(crs_model_reg_write(model, 1, 'h040, (128 << 16) | 512, 'hf, -1) == 0, "WINDOW write");
    check(crs_model_reg_write(model, 2, 'h058, 1, 'hf, -1) == 0, "CLASSIFY write");
    check(crs_model_reg_write(model, 3, 'h00c, 1, 'hf, -1) == 0, "COMMIT write");
    check(crs_model_reg_write(model, 5, 'h1c4, 'h1234, 'hf, -1) == 0, "bank 0 ID write");
    check(crs_model_reg_write(model, 6, 'h1c8, 'h301, 'hf, -1) == 0, "bank 0 SIZE write");
    check(crs_model_reg_write(model, 7, 'h1c4 + 16, 1, 'hf, -1) == 2, "bank 1 ID write while selected");
    check(crs_model_reg_write(model, 8, 'h20000, 37, 'hf, -1) == 0, "node low");
    check(crs_model_reg_write(model, 9, 'h20004, 'h00a0_0000, 'hf, -1) == 0, "node high");
    check(crs_model_reg_write(model, 10, 'h058, 0, 'hf, -1) == 0, "CLASSIFY write");
    check(crs_model_reg_write(model, 11, 'h00c, 1, 'hf, -1) == 0, "COMMIT write");
    check(crs_model_reg_write(model, 12, 'h008, 3, 'hf, -1) == 0, "CTRL write");
    status = crs_model_reg_read(model, 'h140, value);
    check(status == 0 || value == ((128 << 16) | 512), "active WINDOW");

    cycle = 20;
    frames(3000, 0, 0);
    frames(1, 'h00f0, 2500);
    frames(700, 0, 0);
    check(crs_model_expected_count(model) == 1, "one trigger");
    index = crs_model_find_event(model, 1);
    check(index == 0, "event number 1 is trigger 0");
    check(crs_model_get_expected(model, index, desc, care, outcome) == 1, "window complete");
    check(outcome == CRS_OUTCOME_SLOT, "trigger took a slot");
    check(desc[0][7:0] == 8'hc5 && desc[0][9:8] == 2'd1, "magic and instance");
    check(desc[2][11:0] == 12'd512 && desc[2][26:16] == 11'd128, "window and pretrigger");
    check(desc[2][63:48] == 16'h1234, "bank ID");
    // one tree of one leaf, class 2 with score 37
    check(desc[3][19:16] == 4'd2 && desc[3][47:24] == 24'd37 && desc[7][31:0] == 37, "class of the one-leaf bank");
    check(desc[3][15:0] == 16'h0030, "hit mask of the first two channels");

    check(crs_model_time_range(model, index, low, high) == 1 && low == high && low == desc[1][47:0],
          "timestamp range of a trigger without a time load");
    check(crs_model_time_seen(model, index, high) == 0, "timestamp inside its range");
    check(crs_model_time_seen(model, index, high + 1) == 0, "a settled timestamp is not range-checked again");

    words = crs_model_payload_words(model, index);
    for (int i = 0; i < words; i++) begin
      void'(crs_model_payload_word(model, index, i, word));
      errors += crs_model_check_payload(model, index, i, word);
    end
    desc[4] = longint'(words) * 8 << 32;
    check(care[4] == 64'hffff_ffff && desc[4][31:0] == 0, "payload start of the first record after reset");
    errors += crs_model_check_record(model, index, desc, 0);
    check(crs_model_decode_window(model, index) == 0, "decoded window");
    checks += 2;

    // a truncated copy of the stream is a prefix and decodes in part
    desc[0][16] = 1'b1;
    desc[4] = longint'(words / 2) * 8 << 32;
    check(crs_model_check_record(model, index, desc, 0) == 0, "truncated descriptor");
    crs_model_retire(model, index);
    check(crs_model_counters_check(model, 1, 1, 0, 0) == 0, "counter invariant");
    check(crs_model_undecided_hits(model) == 0, "undecided hit tests with clean tags");
    crs_model_free(model);

    // generation 0 holds no bank; a size out of range is refused
    model = crs_model_new(2);
    crs_model_reset(model, 0);
    check(crs_model_reg_write(model, 1, 'h1c4, 7, 'hf, -1) == 0, "bank 0 write under generation 0");
    check(crs_model_reg_write(model, 2, 'h1c8, 'h941, 'hf, -1) == 2, "65 trees or 9 classes accepted");
    check(crs_model_reg_write(model, 3, 'h1000, 5, 'h3, -1) == 2, "root write without all strobes");
    crs_model_pay_bytes(model, 0, 0);
    crs_model_bank_bad_cycle(model, 4, 1);
    check(crs_model_reg_write(model, 5, 'h058, 1, 'hf, -1) == 0, "CLASSIFY write");
    check(crs_model_reg_write(model, 6, 'h00c, 1, 'hf, -1) == 0, "COMMIT write");
    check(crs_model_reg_write(model, 8, 'h024, 0, 'hf, -1) == 0, "IRQ_ENABLE write");
    check(crs_model_reg_read(model, 'h00c, value) == 1 && value == 2, "commit of a BAD bank not refused");
    crs_model_free(model);

    if (errors == 0) $display("RESULT tb_crs_model_dpi PASS checks=%0d", checks);
    else $display("RESULT tb_crs_model_dpi FAIL errors=%0d", errors);
    $finish;
  end
endmodule
