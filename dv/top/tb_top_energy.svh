  // band energies and the 9/7 engine at the top level; memories are found by identifier through the
  // registry of crs_tb_mem_ids.sv

  import "DPI-C" function void et_begin(input int w);
  import "DPI-C" function void et_word(input longint word);
  import "DPI-C" function int et_finish();
  import "DPI-C" function int et_ratio(
    input int band,
    output real ratio
  );

  localparam int MEM_DWT97 = 24;
  localparam int MEM_ENERGY = 40;

  // log2 ratios (entries 56 to 61) of every published record against the float64 9/7 of its window,
  // rebuilt from the payload; prints the worst error
  task automatic energy_float_report();
    real worst = 0.0;
    string worst_at = "none";
    int records = 0;
    int ratios = 0;
    int skipped = 0;
    for (int position = 0; position < int'(u0.desc_prod_seen); position++) begin
      longint unsigned address = longint'(u0.desc_base) + 256 * (position % u0.desc_count());
      logic [63:0] word0 = memory_read(address);
      logic [63:0] word2 = memory_read(address + 16);
      logic [63:0] word4 = memory_read(address + 32);
      logic [15:0] flags = word0[31:16];
      int w = int'(word2[11:0]);
      logic [31:0] start = word4[31:0];
      int words = int'(word4[63:32]) / 8;
      if (position + int'(u0.desc_count()) < int'(u0.desc_prod_seen) ||
          longint'(32'(u0.pay_ptr_seen - start)) > longint'(u0.pay_size()) ||
          flags[FLAG_TRUNCATED] || flags[FLAG_WINDOW_UE] || flags[FLAG_FE_UE]) begin
        $display("energy report: record %0d (event %0d, flags %04h) skipped, payload overwritten or incomplete",
                 position, word0[63:32], flags);
        skipped++;
        continue;
      end
      et_begin(w);
      for (int k = 0; k < words; k++)
        et_word(longint'(memory_read(longint'(u0.pay_base) + (longint'(start) + 8 * k) % u0.pay_size())));
      if (et_finish() == 0) begin
        check_fail($sformatf("energy report: event %0d payload does not decode to %0d coefficients", word0[63:32],
                             16 * w));
        continue;
      end
      records++;
      for (int b = 0; b < 6; b++) begin
        real expected;
        real seen;
        real error;
        logic [63:0] word = memory_read(address + 8 * (10 + (56 + b) / 4));
        logic [15:0] entry = word[16*((56+b)%4)+:16];
        if (et_ratio(b, expected) == 0) continue;
        seen = $itor($signed(entry)) / 256.0;
        error = seen > expected ? seen - expected : expected - seen;
        ratios++;
        if (error > worst) begin
          worst = error;
          worst_at = $sformatf("event %0d entry %0d", word0[63:32], 56 + b);
        end
        check(error <= 1.0 / 64.0, $sformatf("event %0d entry %0d: %0.5f, float64 %0.5f, off by %0.5f (limit 1/64)",
                                             word0[63:32], 56 + b, seen, expected, error));
      end
    end
    check(records > 0, "energy report: no record could be rebuilt");
    $display("energy: log2 ratio worst error %0.5f against float64 (%s) over %0d ratios of %0d records, %0d skipped",
             worst, worst_at, ratios, records, skipped);
  endtask

`ifndef CRS_GATE
  // one stored bit of a memory by identifier, between clock edges
  task automatic flip_memory(int memory, int address, int bit_index, bit at_next_edge = 1);
    bit done;
    if (at_next_edge) @(negedge clk);
    crs_tb_mem_ids_pkg::flip(memory, address, bit_index, done);
    check(done, $sformatf("memory %0d word %0d bit %0d: no flop array found to flip", memory, address, bit_index));
  endtask

  // Bits of one word are flipped together right after a write to it. Its next access is then a read, which a
  // flip at a random time would miss when the word is rewritten first.
  task automatic flip_word(int memory, int address, int bits);
    int width = crs_tb_mem_ids_pkg::memory_width(memory);
    int first = $urandom_range(width - 1);
    longint unsigned start = u0.cycle;
    crs_tb_mem_ids_pkg::watch_address = address;
    crs_tb_mem_ids_pkg::watch_writes = 0;
    crs_tb_mem_ids_pkg::watch_memory = memory;
    do @(negedge clk); while (crs_tb_mem_ids_pkg::watch_writes == 0 && u0.cycle < start + 20000);
    crs_tb_mem_ids_pkg::watch_memory = -1;
    check(crs_tb_mem_ids_pkg::watch_writes != 0,
          $sformatf("memory %0d word %0d: no write within 20000 cycles to flip after", memory, address));
    flip_memory(memory, address, first, 0);
    if (bits == 2) flip_memory(memory, address, (first + 1 + $urandom_range(width - 2)) % width, 0);
    expect_logged(memory, address, bits == 2);
    $display("energy_upset: %0d flipped bit(s) in memory %0d word %0d at frame %0d, cycle %0d", bits, memory,
             address, u0.u_adc.frame, u0.cycle);
  endtask

  // double flips in an energy accumulator and a 9/7 context word, each during an event, then single flips
  task automatic test_energy_upset();
    int band = $urandom_range(5);
    int context_depth;
    int context_address;
    logic [15:0] expect_flagged[3] = '{1, 1, 0};

    crs_tb_mem_ids_pkg::list_memories();
    for (int b = 0; b < 6; b++)
      check(crs_tb_mem_ids_pkg::memory_depth(MEM_ENERGY + b) >= 16,
            $sformatf("energy memory %0d: no flop array of 16 words or more found", MEM_ENERGY + b));
    context_depth = crs_tb_mem_ids_pkg::memory_depth(MEM_DWT97);
    check(context_depth > 0, $sformatf("9/7 context memory %0d: no flop array found", MEM_DWT97));
    if (context_depth == 0) return;
    context_address = $urandom_range(context_depth - 1);

    bring_up(512, 128, 64);
    u0.observed_flags = CRS_UE_FLAGS;

    // the readout trails the trigger by P frames, so 350 frames after onset the event still accumulates
    impact_in(400);
    u0.wait_frames(400 + 350);
    flip_word(MEM_ENERGY + band, $urandom_range(15), 2);
    u0.wait_frames(1100);

    impact_in(300, 2500.0, 12, 1);
    u0.wait_frames(300 + 200);
    flip_word(MEM_DWT97, context_address, 2);
    u0.wait_frames(1100);

    impact_in(300, 3500.0, 6, 2);
    u0.wait_frames(300 + 350);
    flip_word(MEM_ENERGY + (band + 3) % 6, $urandom_range(15), 1);
    flip_word(MEM_DWT97, (context_address + 1) % context_depth, 1);
    u0.wait_frames(1100);
    finish();

    check(u0.desc_prod_seen == 3, $sformatf("energy_upset: %0d records, expected 3", u0.desc_prod_seen));
    for (int position = 0; position < 3 && position < int'(u0.desc_prod_seen); position++) begin
      logic [63:0] word0 = memory_read(longint'(DESC_RING) + 256 * position);
      logic [63:0] word3 = memory_read(longint'(DESC_RING) + 256 * position + 24);
      logic [15:0] flags = word0[31:16];
      if (expect_flagged[position][0])
        check(flags[FLAG_WINDOW_UE] && flags[FLAG_UNCLASSIFIED] && word3[19:16] == 4'hF,
              $sformatf("energy_upset: record %0d flags %04h class %0d, expected WINDOW_UE, UNCLASSIFIED and 15",
                        position, flags, word3[19:16]));
      else
        check(!flags[FLAG_WINDOW_UE], $sformatf("energy_upset: record %0d flags %04h after single flips only",
                                                position, flags));
    end
    check_flagged_records();
    expect_counter(CNT_UE, "UE after two double flips", 2, 4);
    expect_counter(CNT_CE, "CE after two single flips", 2, 4);
    check_errlog();
    begin
      logic [31:0] status;
      u0.read_ok(REG_IRQ_STATUS, status);
      check(status[IRQ_UE] && status[IRQ_CE],
            $sformatf("energy_upset: IRQ_STATUS %08h, expected UE and CE raised", status));
    end
  endtask

`endif

  // generated events at several window lengths and signal levels

  function automatic void split_list(string text, ref string items[$]);
    int from = 0;
    items.delete();
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > from) items.push_back(text.substr(from, i - 1));
        from = i + 1;
      end
    end
  endfunction

  // stimulus generator options of a signal level: impacts on channels 0 to 7 with 8 to 15 held at code 0 and no
  // noise, weak impacts and noise bursts over 3-LSB noise, or input clipped at the rails
  function automatic string scene_options(string scene);
    case (scene)
      "silent": return "--noise-lsb 0 --reference-lsb 3 --snr-min 40 --snr-max 50 --mix impact=1 --silent 0xFF00";
      "noise": return "--noise-lsb 3 --snr-min 20 --snr-max 30 --mix impact=0.5,noise=0.5";
      "clipped": return "--noise-lsb 3 --mix clipped=1";
      default: return "";
    endcase
  endfunction

  // Every record is compared with the model in all 64 entries and the class, and its entries 56 to 62 with the
  // float64 9/7 by direct convolution of the model's window. Scenes and lengths come from +scenes and +lengths.
  task automatic test_energy_lengths();
    string scene_text = "silent,clipped";
    string length_text = "256,1184,2048";
    string scenes[$];
    string lengths[$];
    string folder;
    string dump_path;
    string command;
    int status;
    int streams = 0;
    logic [31:0] triggers;
    logic [31:0] triggers_before;

    void'($value$plusargs("scenes=%s", scene_text));
    void'($value$plusargs("lengths=%s", length_text));
    split_list(scene_text, scenes);
    split_list(length_text, lengths);
    folder = $sformatf("build/toptb/energy/seed%0d", seed);
    foreach (scenes[i]) folder = {folder, "_", scenes[i]};
    void'($system($sformatf("mkdir -p %s", folder)));

    // two events per stream, the onsets far enough apart for the hold-off and the pipeline
    foreach (lengths[l]) begin
      foreach (scenes[k]) begin
        int w = lengths[l].atoi();
        check(scene_options(scenes[k]) != "", $sformatf("energy_lengths: unknown scene %s", scenes[k]));
        command = $sformatf({"python3 dv/gen/crs_gen.py --events 2 --seed %0d --out %s --name %s_%0d ",
                             "--spacing %0d --lead-in 800 --trees 64 --classes 6 --dc-lsb 0 %s > %s/%s_%0d.log 2>&1"},
                            1000 * seed + 10 * l + k, folder, scenes[k], w, w + 1600, scene_options(scenes[k]), folder,
                            scenes[k], w);
        if ($system(command) != 0) $fatal(1, "stimulus generator failed: %s", command);
      end
    end

    dump_path = {folder, "/records.txt"};
    u0.energy_dump = $fopen(dump_path, "w");
    if (u0.energy_dump == 0) $fatal(1, "energy_lengths: cannot write %s", dump_path);
    u0.u_adc.noise = 0;
    u0.reset_block(8);
    u0.start_consumer();
    u0.set_rings(DESC_RING, 4, PAY_RING, 16);
    u0.flush();
    u0.wait_init_done();
    u0.read_bank_file($sformatf("%s/%s_%0d_bank1.bank", folder, scenes[0], lengths[0].atoi()), 1);
    u0.load_bank(1, u0.file_trees, u0.file_classes, 16'(u0.file_id));
    u0.flush();
    u0.check_bank(1, 8);
    u0.set_coinc(2, 64);
    u0.set_classify(1, 100);
    u0.set_irq_enable(32'h3FFF);
    u0.u_adc.start();

    // Each scene runs at every length before the next scene starts. After clipped input the mean square needs
    // far longer than a stream to fall back to its floor, and no quiet event would trigger until then.
    foreach (scenes[k]) begin
      foreach (lengths[l]) begin
        int w = lengths[l].atoi();
        int p = w >= 2048 ? 512 : w >= 1024 ? 256 : 128;
        string path = $sformatf("%s/%s_%0d_000.adc", folder, scenes[k], w);
        u0.set_window(w, p);
        u0.set_holdoff(w);
        if (k == 0 && l == 0) begin
          u0.set_ctrl(1, 1, 1);
          u0.commit_ok();
        end else begin
          recommit();
        end
        u0.read_ok(CNT_TRIGGERS, triggers_before);
        $fdisplay(u0.energy_dump, "stream %s %0d %0d", scenes[k], w, triggers_before + 1);

        // the stream starts on a frame boundary of the zero-valued filler, so no frame error is made
        do @(negedge clk); while (u0.u_adc.channel != 0);
        if (!u0.u_adc.open_playback(path)) $fatal(1, "energy_lengths: cannot open %s", path);
        while (u0.u_adc.playback) u0.wait_cycles(16);
        u0.u_adc.start();
        u0.read_ok(CNT_TRIGGERS, triggers);
        $display("energy_lengths: %s at W %0d: %0d triggers", scenes[k], w, triggers - triggers_before);
        check(triggers != triggers_before, $sformatf("energy_lengths: no trigger from %s", path));
        streams++;
      end
    end
    finish();

    $fclose(u0.energy_dump);
    u0.energy_dump = 0;
    check(u0.records_loose == 0,
          $sformatf("energy_lengths: %0d records compared without their class or some entries", u0.records_loose));
    check(u0.latency_count >= u0.records_checked_since_reset(),
          $sformatf("energy_lengths: %0d latencies for %0d records", u0.latency_count,
                    u0.records_checked_since_reset()));
    command = $sformatf("python3 dv/gen/crs_energy_check.py %s", dump_path);
    $fflush();
    status = $system(command);
    check(status == 0, $sformatf("energy_lengths: %s returned %0d (1: an entry over 1/64, 2: no record read)",
                                 command, status));
    $display("energy_lengths: %0d streams, %0d records, decision latency max %0d cycles", streams,
             u0.records_checked_since_reset(), u0.latency_max);
  endtask

`ifndef CRS_GATE
  `define CRS_ENERGY_TESTS \
    `CRS_TEST(energy_upset) \
    `CRS_TEST(energy_lengths)

  `define CRS_ENERGY_NAMES "energy_upset energy_lengths"
`else
  `define CRS_ENERGY_TESTS `CRS_TEST(energy_lengths)

  `define CRS_ENERGY_NAMES "energy_lengths"
`endif
