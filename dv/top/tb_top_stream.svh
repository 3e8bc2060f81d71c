  // one shard of the full run: a generated stream under one window length and bank, every record logged
  task automatic test_stream();
    string adc_path;
    string bank_path[2];
    string log_path;
    string event_path;
    int w = 1024;
    int p = 256;
    int holdoff = 1024;
    int bank = 0;
    if (!$value$plusargs("adc=%s", adc_path) || !$value$plusargs("bank0=%s", bank_path[0]) ||
        !$value$plusargs("bank1=%s", bank_path[1]) || !$value$plusargs("record_log=%s", log_path) ||
        !$value$plusargs("event_log=%s", event_path))
      $fatal(1, "stream: +adc, +bank0, +bank1, +record_log and +event_log are required");
    void'($value$plusargs("w=%d", w));
    void'($value$plusargs("p=%d", p));
    void'($value$plusargs("holdoff=%d", holdoff));
    void'($value$plusargs("bank=%d", bank));
    u0.record_log = $fopen(log_path, "w");
    if (u0.record_log == 0) $fatal(1, "stream: cannot write %s", log_path);
    u0.event_dump = crs_tb_events_open(event_path);
    if (u0.event_dump == null) $fatal(1, "stream: cannot write %s", event_path);

    u0.reset_block(8);
    u0.start_consumer();
    u0.set_rings(DESC_RING, 4, PAY_RING, 16);
    u0.flush();
    u0.wait_init_done();
    for (int b = 0; b < 2; b++) begin
      u0.read_bank_file(bank_path[b], b);
      u0.load_bank(b, u0.file_trees, u0.file_classes, 16'(u0.file_id));
      u0.flush();
    end
    u0.set_window(w, p);
    u0.set_holdoff(holdoff);
    u0.set_classify(bank, 0);
    u0.set_irq_enable(32'h3FFF);
    u0.set_ctrl(1, 1, 1);
    u0.commit_ok();

    if (!u0.u_adc.open_playback(adc_path)) $fatal(1, "stream: cannot open %s", adc_path);
    u0.u_adc.start();
    while (u0.u_adc.playback) u0.wait_cycles(1024);
    u0.u_adc.start();
    finish();
    begin
      logic [31:0] triggers;
      u0.read_ok(CNT_TRIGGERS, triggers);
      $fdisplay(u0.record_log, "triggers %0d", triggers);
    end
    $fdisplay(u0.record_log, "end %0d", u0.cycle);
    $fclose(u0.record_log);
    u0.record_log = 0;
    crs_tb_events_close(u0.event_dump);
    u0.event_dump = null;
  endtask
