
import "DPI-C" function int ref_check_width(input int data_w);
import "DPI-C" function int ref_encode(
  input int data_w,
  input longint data
);
import "DPI-C" function void ref_decode(
  input int data_w,
  input longint data,
  input int check,
  output longint data_out,
  output int ce,
  output int ue,
  output int syndrome
);

package edac_tb_pkg;

  function automatic int binomial(int n, int k);
    int value = 1;
    if (k < 0 || k > n) return 0;
    for (int i = 1; i <= k; i++) value = value * (n - k + i) / i;
    return value;
  endfunction

  // code width of the testbench's own, checked against the C reference at run time
  function automatic int tb_check_width(int data_w);
    for (int r = 3; r <= 12; r++) if (binomial(r, 3) + binomial(r, 5) > data_w) return r;
    return 0;
  endfunction

  function automatic logic [63:0] width_mask(int width);
    return (width >= 64) ? '1 : ((64'd1 << width) - 1);
  endfunction

endpackage

module edac_codec_probe #(
    parameter int DATA_W = 56
);
  import edac_tb_pkg::*;

  localparam int CHECK_W = tb_check_width(DATA_W);
  localparam int CODE_W = DATA_W + CHECK_W;

  logic [DATA_W-1:0] data_in;
  logic [CODE_W-1:0] code_out;
  logic [CODE_W-1:0] code_in;
  logic [DATA_W-1:0] data_out;
  logic ce;
  logic ue;
  logic [CHECK_W-1:0] syndrome;

  int checks = 0;
  int errors = 0;

  crs_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data_in),
      .code(code_out)
  );

  crs_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code(code_in),
      .data(data_out),
      .ce(ce),
      .ue(ue),
      .syndrome(syndrome)
  );

  task automatic expect_decode(string what, logic [CODE_W-1:0] word, logic [DATA_W-1:0] good_data,
                               bit want_ce, bit want_ue);
    longint ref_data;
    int ref_ce;
    int ref_ue;
    int ref_syndrome;
    logic [DATA_W-1:0] want_data;

    code_in = word;
    #1;
    ref_decode(DATA_W, longint'(word[DATA_W-1:0]), int'(word[CODE_W-1:DATA_W]), ref_data, ref_ce,
               ref_ue, ref_syndrome);
    want_data = want_ue ? word[DATA_W-1:0] : good_data;
    checks++;
    if (ref_ce != int'(want_ce) || ref_ue != int'(want_ue) || DATA_W'(ref_data) != want_data) begin
      errors++;
      $error(
          "codec %0d %s: reference decode of %h gives data %h ce %0d ue %0d, rule wants %h %0d %0d",
          DATA_W, what, word, ref_data, ref_ce, ref_ue, want_data, want_ce, want_ue);
    end
    checks++;
    if (data_out !== want_data || ce !== want_ce || ue !== want_ue ||
        syndrome !== CHECK_W'(ref_syndrome)) begin
      errors++;
      $error(
          "codec %0d %s: decode of %h expected data %h ce %0d ue %0d syndrome %h, seen %h %0d %0d %h",
          DATA_W, what, word, want_data, want_ce, want_ue, CHECK_W'(ref_syndrome), data_out, ce,
          ue, syndrome);
    end
  endtask

  task automatic run(int words);
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] code;
    logic [CODE_W-1:0] flipped;

    checks++;
    if (ref_check_width(DATA_W) != CHECK_W || $bits(code_out) != CODE_W) begin
      errors++;
      $error("codec %0d: check width %0d in C, %0d in the testbench, code %0d bits in the RTL",
             DATA_W, ref_check_width(DATA_W), CHECK_W, $bits(code_out));
    end

    for (int n = 0; n < words; n++) begin
      if (n == 0) data = '0;
      else if (n == 1) data = '1;
      else data = DATA_W'({$urandom, $urandom});
      data_in = data;
      #1;
      code = {CHECK_W'(ref_encode(DATA_W, longint'(data))), data};
      checks++;
      if (code_out !== code) begin
        errors++;
        $error("codec %0d: encode of %h expected %h, seen %h", DATA_W, data, code, code_out);
      end

      expect_decode("clean", code, data, 0, 0);
      for (int p = 0; p < CODE_W; p++) begin
        flipped = code ^ (CODE_W'(1) << p);
        expect_decode($sformatf("flip %0d", p), flipped, data, 1, 0);
      end
      for (int p = 0; p < CODE_W; p++) begin
        for (int q = p + 1; q < CODE_W; q++) begin
          flipped = code ^ (CODE_W'(1) << p) ^ (CODE_W'(1) << q);
          expect_decode($sformatf("flips %0d %0d", p, q), flipped, data, 0, 1);
        end
      end
    end
  endtask

endmodule

`define EDAC_TB_FLIP_COPY(word_path) \
  case (copy) \
    0: word_path.g_copy[0].u_copy.word_reg[bit_index] ^= 1'b1; \
    1: word_path.g_copy[1].u_copy.word_reg[bit_index] ^= 1'b1; \
    default: word_path.g_copy[2].u_copy.word_reg[bit_index] ^= 1'b1; \
  endcase

module edac_mem_agent #(
    parameter int DATA_W  = 16,
    parameter int DEPTH   = 40,
    parameter int ADDR_W  = 6,
    parameter int BACKEND = 0,
    parameter int MEM_ID  = 0
) (
    input logic clk
);
  import edac_tb_pkg::*;

  localparam int CHECK_W = tb_check_width(DATA_W);
  localparam int CODE_W = DATA_W + CHECK_W;
  localparam int WAIT_LIMIT = 4 * DEPTH + 100;

  typedef logic [63:0] word_t;

  // dut ports
  logic rst_n = 1'b0;
  logic init_start = 1'b0;
  logic init_busy;
  logic rd_valid = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic wr_valid = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [DATA_W-1:0] wr_data = '0;
  logic rsp_valid;
  logic [DATA_W-1:0] rsp_data;
  logic rsp_ce;
  logic rsp_ue;
  logic scrub_en = 1'b0;
  logic scrub_tick = 1'b0;
  logic scrub_wrap;
  logic err_valid;
  logic err_ue;
  logic [ADDR_W-1:0] err_addr;
  logic err_drop;
  logic err_drop_ue;
  logic tmr_fix;

  crs_ram_secded #(
      .DATA_W (DATA_W),
      .DEPTH  (DEPTH),
      .ADDR_W (ADDR_W),
      .BACKEND(BACKEND),
      .MEM_ID (MEM_ID)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(init_start),
      .init_busy(init_busy),
      .rd_valid(rd_valid),
      .rd_addr(rd_addr),
      .wr_valid(wr_valid),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .rsp_ce(rsp_ce),
      .rsp_ue(rsp_ue),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .scrub_wrap(scrub_wrap),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_addr(err_addr),
      .err_drop(err_drop),
      .err_drop_ue(err_drop_ue),
      .tmr_fix(tmr_fix)
  );

  // storage port monitor and upset access, sampled through functions because continuous
  // assignments from hierarchical references were not re-evaluated in Verilator
  logic mon_rd_en;
  logic [ADDR_W-1:0] mon_rd_addr;
  logic mon_wr_en;
  logic [ADDR_W-1:0] mon_wr_addr;
  logic [71:0] mon_wr_code;
  logic mon_wb_en;
  logic [ADDR_W-1:0] mon_wb_addr;
  logic [71:0] mon_wb_code;
  logic mon_user_wb_en;
  logic [ADDR_W-1:0] mon_user_wb_addr;
  logic [71:0] mon_user_wb_code;
  logic mon_scrub_en;
  logic [ADDR_W-1:0] mon_scrub_addr;

  generate
    if (BACKEND == 0) begin : g_access
      function automatic void sample_port();
        mon_rd_en   = u_dut.g_flop.u_ram.rd_en;
        mon_rd_addr = u_dut.g_flop.u_ram.rd_addr;
        mon_wr_en   = u_dut.g_flop.u_ram.wr_en;
        mon_wr_addr = u_dut.g_flop.u_ram.wr_addr;
        mon_wr_code = 72'(u_dut.g_flop.u_ram.wr_data);
        mon_wb_en   = u_dut.g_flop.u_ram.wb_en;
        mon_wb_addr = u_dut.g_flop.u_ram.wb_addr;
        mon_wb_code = 72'(u_dut.g_flop.u_ram.wb_data);
        mon_user_wb_en   = u_dut.g_flop.u_ram.user_wb_en;
        mon_user_wb_addr = u_dut.g_flop.u_ram.user_wb_addr;
        mon_user_wb_code = 72'(u_dut.g_flop.u_ram.user_wb_data);
        mon_scrub_en = u_dut.g_flop.u_ram.scrub_rd_en;
        mon_scrub_addr = u_dut.g_flop.u_ram.scrub_rd_addr;
      endfunction

      task automatic flip(int addr, int bit_index);
        u_dut.g_flop.u_ram.u_upset.flip_bit(addr, bit_index);
      endtask

      // one bit of one copy of a TMR word: init, sweep, scrub write-back, user write-back
      task automatic flip_copy(int word, int copy, int bit_index);
        case ({word[1:0], copy[1:0]})
          4'd0: u_dut.u_init_word.g_copy[0].u_copy.word_reg[bit_index] ^= 1'b1;
          4'd1: u_dut.u_init_word.g_copy[1].u_copy.word_reg[bit_index] ^= 1'b1;
          4'd2: u_dut.u_init_word.g_copy[2].u_copy.word_reg[bit_index] ^= 1'b1;
          4'd4: u_dut.u_scrub.u_sweep_word.g_copy[0].u_copy.word_reg[bit_index] ^= 1'b1;
          4'd5: u_dut.u_scrub.u_sweep_word.g_copy[1].u_copy.word_reg[bit_index] ^= 1'b1;
          4'd6: u_dut.u_scrub.u_sweep_word.g_copy[2].u_copy.word_reg[bit_index] ^= 1'b1;
          4'd8: u_dut.u_scrub.u_wb_word.g_copy[0].u_copy.word_reg[bit_index] ^= 1'b1;
          4'd9: u_dut.u_scrub.u_wb_word.g_copy[1].u_copy.word_reg[bit_index] ^= 1'b1;
          4'd10: u_dut.u_scrub.u_wb_word.g_copy[2].u_copy.word_reg[bit_index] ^= 1'b1;
          4'd12: u_dut.g_flop.u_user_wb_word.g_copy[0].u_copy.word_reg[bit_index] ^= 1'b1;
          4'd13: u_dut.g_flop.u_user_wb_word.g_copy[1].u_copy.word_reg[bit_index] ^= 1'b1;
          4'd14: u_dut.g_flop.u_user_wb_word.g_copy[2].u_copy.word_reg[bit_index] ^= 1'b1;
          default: $fatal(1, "no TMR word %0d copy %0d", word, copy);
        endcase
      endtask


      // one bit of one copy of a read stage word: s1, s2, s2 CE, s2 UE, sc1, sc2, sc2 CE, sc2 UE
      task automatic flip_stage(int word, int copy, int bit_index);
        case (word)
          0: `EDAC_TB_FLIP_COPY(u_dut.u_s1_word)
          1: `EDAC_TB_FLIP_COPY(u_dut.u_s2_word)
          2: `EDAC_TB_FLIP_COPY(u_dut.u_s2_ce_word)
          3: `EDAC_TB_FLIP_COPY(u_dut.u_s2_ue_word)
          4: `EDAC_TB_FLIP_COPY(u_dut.g_flop.u_sc1_word)
          5: `EDAC_TB_FLIP_COPY(u_dut.g_flop.u_sc2_word)
          6: `EDAC_TB_FLIP_COPY(u_dut.g_flop.u_sc2_ce_word)
          7: `EDAC_TB_FLIP_COPY(u_dut.g_flop.u_sc2_ue_word)
          default: $fatal(1, "no read stage word %0d", word);
        endcase
      endtask

      function automatic bit scrub_stage_holds(int addr);
        return u_dut.g_flop.sc1_valid_reg && int'(u_dut.g_flop.sc1_addr_reg) == addr;
      endfunction

      function automatic logic [71:0] peek(int addr);
        return 72'(u_dut.g_flop.u_ram.u_upset.peek(addr));
      endfunction
    end else begin : g_access
      function automatic void sample_port();
        mon_rd_en   = u_dut.g_macro.u_ram.ce & ~u_dut.g_macro.u_ram.we;
        mon_rd_addr = ADDR_W'(u_dut.g_macro.u_ram.addr);
        mon_wr_en   = u_dut.g_macro.u_ram.ce & u_dut.g_macro.u_ram.we;
        mon_wr_addr = ADDR_W'(u_dut.g_macro.u_ram.addr);
        mon_wr_code = 72'(u_dut.g_macro.u_ram.wdata);
        // the one port carries write-backs too, told apart by the model
        mon_wb_en   = 0;
        mon_wb_addr = '0;
        mon_wb_code = '0;
        mon_user_wb_en   = 0;
        mon_user_wb_addr = '0;
        mon_user_wb_code = '0;
        mon_scrub_en = mon_rd_en && !rd_valid;
        mon_scrub_addr = mon_rd_addr;
      endfunction

      task automatic flip(int addr, int bit_index);
        u_dut.g_macro.u_ram.u_macro.flip_bit(addr, bit_index);
      endtask

      // one bit of one copy of a TMR word: init, sweep, scrub write-back, user write-back, rescan
      // marks, rescan position, mark on its way
      task automatic flip_copy(int word, int copy, int bit_index);
        case (word * 4 + copy)
          0: u_dut.u_init_word.g_copy[0].u_copy.word_reg[bit_index] ^= 1'b1;
          1: u_dut.u_init_word.g_copy[1].u_copy.word_reg[bit_index] ^= 1'b1;
          2: u_dut.u_init_word.g_copy[2].u_copy.word_reg[bit_index] ^= 1'b1;
          4: u_dut.u_scrub.u_sweep_word.g_copy[0].u_copy.word_reg[bit_index] ^= 1'b1;
          5: u_dut.u_scrub.u_sweep_word.g_copy[1].u_copy.word_reg[bit_index] ^= 1'b1;
          6: u_dut.u_scrub.u_sweep_word.g_copy[2].u_copy.word_reg[bit_index] ^= 1'b1;
          8: u_dut.u_scrub.u_wb_word.g_copy[0].u_copy.word_reg[bit_index] ^= 1'b1;
          9: u_dut.u_scrub.u_wb_word.g_copy[1].u_copy.word_reg[bit_index] ^= 1'b1;
          10: u_dut.u_scrub.u_wb_word.g_copy[2].u_copy.word_reg[bit_index] ^= 1'b1;
          12: u_dut.g_macro.u_user_wb_word.g_copy[0].u_copy.word_reg[bit_index] ^= 1'b1;
          13: u_dut.g_macro.u_user_wb_word.g_copy[1].u_copy.word_reg[bit_index] ^= 1'b1;
          14: u_dut.g_macro.u_user_wb_word.g_copy[2].u_copy.word_reg[bit_index] ^= 1'b1;
          16: u_dut.u_scrub.g_rescan.u_mark_word.g_copy[0].u_copy.word_reg[bit_index] ^= 1'b1;
          17: u_dut.u_scrub.g_rescan.u_mark_word.g_copy[1].u_copy.word_reg[bit_index] ^= 1'b1;
          18: u_dut.u_scrub.g_rescan.u_mark_word.g_copy[2].u_copy.word_reg[bit_index] ^= 1'b1;
          20: u_dut.u_scrub.g_rescan.u_rescan_word.g_copy[0].u_copy.word_reg[bit_index] ^= 1'b1;
          21: u_dut.u_scrub.g_rescan.u_rescan_word.g_copy[1].u_copy.word_reg[bit_index] ^= 1'b1;
          22: u_dut.u_scrub.g_rescan.u_rescan_word.g_copy[2].u_copy.word_reg[bit_index] ^= 1'b1;
          24: u_dut.u_scrub.g_rescan.u_pend_word.g_copy[0].u_copy.word_reg[bit_index] ^= 1'b1;
          25: u_dut.u_scrub.g_rescan.u_pend_word.g_copy[1].u_copy.word_reg[bit_index] ^= 1'b1;
          26: u_dut.u_scrub.g_rescan.u_pend_word.g_copy[2].u_copy.word_reg[bit_index] ^= 1'b1;
          default: $fatal(1, "no TMR word %0d copy %0d", word, copy);
        endcase
      endtask


      // one bit of one copy of a read stage word: s1, s2, s2 CE, s2 UE
      task automatic flip_stage(int word, int copy, int bit_index);
        case (word)
          0: `EDAC_TB_FLIP_COPY(u_dut.u_s1_word)
          1: `EDAC_TB_FLIP_COPY(u_dut.u_s2_word)
          2: `EDAC_TB_FLIP_COPY(u_dut.u_s2_ce_word)
          3: `EDAC_TB_FLIP_COPY(u_dut.u_s2_ue_word)
          default: $fatal(1, "no read stage word %0d", word);
        endcase
      endtask

      // scrub reads share the user read stages
      function automatic bit scrub_stage_holds(int addr);
        return 0;
      endfunction

      function automatic logic [71:0] peek(int addr);
        return 72'(u_dut.g_macro.u_ram.u_macro.peek(11'(addr)));
      endfunction
    end
  endgenerate

  int checks = 0;
  int errors = 0;
  bit fix_pair_only;
  bit fix_burst_only;
  bit control_only;
  bit stage_only;
  int fix_pulses = 0;

  initial fix_pair_only = $test$plusargs("fix_pair");
  initial fix_burst_only = $test$plusargs("fix_burst");
  initial control_only = $test$plusargs("control");
  initial stage_only = $test$plusargs("stage");

  always @(posedge clk) if (rst_n && tmr_fix) fix_pulses++;

  // model of the stored words
  word_t exp_data[DEPTH];
  word_t st_data[DEPTH];
  int st_check[DEPTH];
  bit candidate[DEPTH];
  longint last_write[DEPTH];
  longint cycle = 0;

  // reads in flight, index 1 reports in the current cycle
  bit p_valid[2];
  bit p_user[2];
  int p_addr[2];
  word_t p_data[2];
  bit p_ce[2];
  bit p_ue[2];
  longint p_issue[2];

  // flop backend: scrub reads in their own stages, index 1 reports in the current cycle
  bit q_valid[2];
  int q_addr[2];
  word_t q_data[2];
  bit q_ce[2];
  bit q_ue[2];
  longint q_issue[2];

  // scrub and init state as the rules give it
  int m_credit;
  int m_scrub_addr;
  bit m_wrap_next;
  int m_init_left;
  int m_init_addr;

  // write-back register of the scrubber and a second one for user reads, and on the macro the
  // scrubber's read again of a word whose correction a user read's correction evicted
  bit m_wb_valid;
  bit m_wb_scrub;
  int m_wb_addr;
  bit m_user_wb_valid;
  int m_user_wb_addr;
  bit m_revisit;

  // on the macro, a mark on its way, blocks of 64 words marked for a rescan, and the rescan in
  // progress
  localparam int BLOCK_SHIFT = ADDR_W - 5;
  bit m_pend;
  int m_pend_block;
  bit [31:0] m_mark;
  bit m_rescan;
  int m_rescan_block;
  int m_rescan_offset;

  // observations for the directed tests
  int rsp_count = 0;
  word_t last_rsp_data;
  bit last_rsp_ce;
  bit last_rsp_ue;
  int scrub_reads = 0;
  int rescan_reads = 0;
  int marked = 0;
  int writebacks = 0;
  int reports_ce = 0;
  int reports_ue = 0;
  int wraps = 0;
  int port_ops = 0;
  int dropped = 0;
  int lost_scrub = 0;
  int evictions = 0;
  int merged = 0;
  int fix_pairs = 0;
  int found_ce = 0;
  int found_ue = 0;
  int counted_ce = 0;
  int counted_ue = 0;
  int drops = 0;
  int word_writebacks[DEPTH];
  int word_scrub_ce[DEPTH];

  function automatic void fail(string text);
    errors++;
    $error("memory %0d (%0d x %0d, backend %0d): %s", MEM_ID, DEPTH, DATA_W, BACKEND, text);
  endfunction

  function automatic void expect_equal(string what, logic [71:0] seen, logic [71:0] want);
    checks++;
    if (seen != want) fail($sformatf("%s expected %h, seen %h", what, want, seen));
  endfunction

  function automatic int encode(word_t data);
    return ref_encode(DATA_W, longint'(data & width_mask(DATA_W)));
  endfunction

  function automatic logic [71:0] codeword(word_t data, int check);
    return (72'(check) << DATA_W) | 72'(data & width_mask(DATA_W));
  endfunction

  function automatic int distance(int addr);
    return $countones(st_data[addr] ^ exp_data[addr]) +
        $countones(st_check[addr] ^ encode(exp_data[addr]));
  endfunction

  initial begin
    for (int a = 0; a < DEPTH; a++) begin
      exp_data[a] = 0;
      st_data[a] = 0;
      st_check[a] = 0;
      candidate[a] = 0;
      last_write[a] = 0;
      word_writebacks[a] = 0;
      word_scrub_ce[a] = 0;
    end
  end

  function automatic void model_reset();
    for (int i = 0; i < 2; i++) p_valid[i] = 0;
    for (int i = 0; i < 2; i++) q_valid[i] = 0;
    for (int a = 0; a < DEPTH; a++) candidate[a] = 0;
    m_credit = 0;
    m_scrub_addr = 0;
    m_wrap_next = 0;
    m_init_left = DEPTH;
    m_init_addr = 0;
    m_wb_valid = 0;
    m_user_wb_valid = 0;
    m_revisit = 0;
    m_pend = 0;
    m_mark = 0;
    m_rescan = 0;
    m_rescan_block = 0;
    m_rescan_offset = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      bit scrub_seen;
      bit writeback_seen;
      bit read_idle;
      bit want_scrub;
      bit sweep_now;
      bit rescan_now;
      bit mark_now;
      int want_addr;
      bit read_report;
      bit scrub_sent;
      bit scrub_drop;
      bit scrub_found;
      int scrub_addr_now;
      int sent_addr;
      bit sent_ce;
      longint sent_issue;
      bit wb_write_now;
      bit wb_free_now;
      bit user_wb_write_now;
      bit user_wb_free_now;
      bit user_fix_now;
      bit user_take_now;
      bit evict_now;
      int read_fix_addr_now;
      bit user_writeback_seen;
      bit read_fix_now;
      bit scrub_fix_now;
      bit fix_now;
      bit fix_scrub_now;
      int fix_addr_now;
      longint decoded;
      int dec_ce;
      int dec_ue;
      int dec_syndrome;
      word_t wr_word;
      int wr_check;

      cycle++;
      g_access.sample_port();

      // outputs due now
      checks++;
      if (rsp_valid !== (p_valid[1] && p_user[1]))
        fail($sformatf("rsp_valid %0d, expected %0d", rsp_valid, p_valid[1] && p_user[1]));
      else if (rsp_valid) begin
        if (rsp_data !== DATA_W'(p_data[1]) || rsp_ce !== p_ce[1] || rsp_ue !== p_ue[1])
          fail($sformatf(
               "read of %0d expected data %h ce %0d ue %0d, seen %h %0d %0d",
               p_addr[1],
               p_data[1],
               p_ce[1],
               p_ue[1],
               rsp_data,
               rsp_ce,
               rsp_ue
               ));
        rsp_count++;
        last_rsp_data = word_t'(rsp_data);
        last_rsp_ce   = rsp_ce;
        last_rsp_ue   = rsp_ue;
      end
      // Write-back registers. A flop array writes back beside any functional write to another
      // word. The macro needs a cycle without any access and writes the user read entry first. A
      // functional write to the word cancels either.
      if (BACKEND == 0) begin
        user_wb_write_now = m_user_wb_valid && m_init_left == 0 &&
            !(wr_valid && int'(wr_addr) == m_user_wb_addr);
        wb_write_now = m_wb_valid && m_init_left == 0 && !(wr_valid && int'(wr_addr) == m_wb_addr);
      end else begin
        user_wb_write_now = m_user_wb_valid && m_init_left == 0 && !wr_valid && !rd_valid;
        wb_write_now = m_wb_valid && m_init_left == 0 && !wr_valid && !rd_valid &&
            !user_wb_write_now;
      end
      wb_free_now = !m_wb_valid || wb_write_now || (wr_valid && int'(wr_addr) == m_wb_addr);
      user_wb_free_now = !m_user_wb_valid || user_wb_write_now ||
          (wr_valid && int'(wr_addr) == m_user_wb_addr);

      // A read report goes first. A flop array's scrub report of the same cycle is dropped from
      // the log and given on err_drop. There each correction has a register of its own, and on
      // the macro only user reads correct through the read stages.
      read_report = p_valid[1] && (p_ce[1] || p_ue[1]);
      read_fix_now = p_valid[1] && p_ce[1] && last_write[p_addr[1]] < p_issue[1] &&
          !(wr_valid && int'(wr_addr) == p_addr[1]);
      scrub_fix_now = q_valid[1] && q_ce[1] && last_write[q_addr[1]] < q_issue[1] &&
          !(wr_valid && int'(wr_addr) == q_addr[1]);
      scrub_sent = (BACKEND == 0) && q_valid[1] && !read_report;
      scrub_drop = (BACKEND == 0) && q_valid[1] && read_report;
      // On the macro a user read's correction takes the user entry when it is free, is merged
      // with a held one of the same word, and goes on to the scrubber's register otherwise.
      user_fix_now = (BACKEND == 0) ? read_fix_now : read_fix_now && p_user[1];
      user_take_now = user_fix_now && user_wb_free_now;
      if (BACKEND == 0) fix_now = scrub_fix_now;
      else
        fix_now = read_fix_now && !user_take_now &&
            !(user_fix_now && m_user_wb_valid && p_addr[1] == m_user_wb_addr);
      if (BACKEND == 1 && m_init_left == 0 && user_fix_now && !user_take_now && !fix_now) merged++;
      fix_scrub_now = (BACKEND == 0) ? 1'b1 : !p_user[1];
      fix_addr_now = (BACKEND == 0) ? q_addr[1] : p_addr[1];
      // only a scrub correction of the word just behind the sweep's address is evicted
      evict_now = BACKEND == 1 && m_init_left == 0 && fix_now && !fix_scrub_now && !wb_free_now &&
          m_wb_scrub && fix_addr_now != m_wb_addr &&
          m_scrub_addr == ((m_wb_addr == DEPTH - 1) ? 0 : m_wb_addr + 1);
      read_fix_addr_now = p_addr[1];
      if (m_init_left == 0 && read_fix_now && scrub_fix_now) fix_pairs++;
      sent_addr = read_report ? p_addr[1] : q_addr[1];
      sent_ce = q_ce[1];
      sent_issue = q_issue[1];
      scrub_found = (BACKEND == 0) && q_valid[1];
      scrub_addr_now = q_addr[1];

      // every read that finds an error, counted from the model and from the ports
      if (read_report) begin
        if (p_ue[1]) found_ue++;
        else found_ce++;
      end
      if (BACKEND == 0 && q_valid[1]) begin
        if (q_ue[1]) found_ue++;
        else found_ce++;
        if (!q_ue[1]) word_scrub_ce[q_addr[1]]++;
      end
      if (err_valid) begin
        if (err_ue) counted_ue++;
        else counted_ce++;
      end
      if (err_drop) begin
        drops++;
        if (err_drop_ue) counted_ue++;
        else counted_ce++;
      end
      checks++;
      if (err_drop !== scrub_drop || err_drop_ue !== (scrub_drop && q_ue[1]))
        fail($sformatf(
             "err_drop %0d ue %0d, expected %0d ue %0d for word %0d",
             err_drop,
             err_drop_ue,
             scrub_drop,
             scrub_drop && q_ue[1],
             q_addr[1]
             ));
      checks++;
      if (err_valid !== (read_report || scrub_sent))
        fail($sformatf(
             "err_valid %0d, expected %0d for word %0d",
             err_valid,
             read_report || scrub_sent,
             sent_addr
             ));
      else if (err_valid) begin
        if (err_ue !== (read_report ? p_ue[1] : q_ue[1]) || int'(err_addr) != sent_addr)
          fail($sformatf(
               "error report expected word %0d ue %0d, seen %0d %0d",
               sent_addr,
               read_report ? p_ue[1] : q_ue[1],
               err_addr,
               err_ue
               ));
        if (err_ue) reports_ue++;
        else reports_ce++;
      end
      expect_equal("scrub_wrap", scrub_wrap, m_wrap_next);
      if (scrub_wrap) wraps++;
      expect_equal("init_busy", init_busy, m_init_left > 0);

      // port use in this cycle, a write on the macro's port that is neither init nor a user's is
      // its write-back
      if (mon_rd_en || mon_wr_en || mon_wb_en || mon_user_wb_en) port_ops++;
      // a write-back, taken as the entry that the model expects to write in this cycle
      if (BACKEND == 1 && mon_wr_en && !wr_valid && m_init_left == 0) begin
        if (user_wb_write_now) begin
          mon_user_wb_en   = 1;
          mon_user_wb_addr = mon_wr_addr;
          mon_user_wb_code = mon_wr_code;
        end else begin
          mon_wb_en   = 1;
          mon_wb_addr = mon_wr_addr;
          mon_wb_code = mon_wr_code;
        end
        mon_wr_en = 0;
      end
      scrub_seen = mon_scrub_en;
      writeback_seen = mon_wb_en;
      checks++;
      if (writeback_seen != wb_write_now || (wb_write_now && int'(mon_wb_addr) != m_wb_addr))
        fail($sformatf("write-back %0d to %0d, expected %0d to %0d", writeback_seen, mon_wb_addr,
                       wb_write_now, m_wb_addr));
      user_writeback_seen = mon_user_wb_en;
      checks++;
      if (user_writeback_seen != user_wb_write_now ||
          (user_wb_write_now && int'(mon_user_wb_addr) != m_user_wb_addr))
        fail($sformatf("user read write-back %0d to %0d, expected %0d to %0d", user_writeback_seen,
                       mon_user_wb_addr, user_wb_write_now, m_user_wb_addr));
      if (mon_wr_en && !wr_valid && m_init_left == 0) fail("storage write without a request");
      if (rd_valid && !(mon_rd_en && mon_rd_addr == rd_addr))
        fail($sformatf("read of %0d does not reach the storage", rd_addr));
      // the macro also waits for a cycle after one without a read, and for no correction in this one
      if (BACKEND == 1)
        read_idle = !rd_valid && !wr_valid && !writeback_seen && !user_writeback_seen &&
            !p_valid[0] && !(p_valid[1] && p_ce[1] && last_write[p_addr[1]] < p_issue[1]);
      else read_idle = 1;
      // a rescan read takes a cycle that the sweep does not want, scrub_en or not
      sweep_now = (m_credit > 0 || m_revisit) && scrub_en;
      want_scrub = (sweep_now || (BACKEND == 1 && m_rescan)) && m_init_left == 0 && read_idle;
      rescan_now = want_scrub && !sweep_now;
      want_addr = sweep_now ? m_scrub_addr : (m_rescan_block << BLOCK_SHIFT) + m_rescan_offset;
      checks++;
      if (scrub_seen != want_scrub)
        fail($sformatf(
             "scrub read %0d, expected %0d (credits %0d, rd %0d wr %0d)",
             scrub_seen,
             want_scrub,
             m_credit,
             rd_valid,
             wr_valid
             ));
      m_wrap_next = 0;
      if (scrub_seen) expect_equal("scrub address", longint'(mon_scrub_addr), want_addr);
      if (scrub_seen && sweep_now) begin
        m_wrap_next  = (m_scrub_addr == DEPTH - 1) && !m_revisit;
        m_scrub_addr = (m_scrub_addr == DEPTH - 1) ? 0 : m_scrub_addr + 1;
        scrub_reads++;
      end
      if (scrub_seen && rescan_now) rescan_reads++;

      // reads see the words before this cycle's writes
      p_valid[1] = p_valid[0];
      p_user[1] = p_user[0];
      p_addr[1] = p_addr[0];
      p_data[1] = p_data[0];
      p_ce[1] = p_ce[0];
      p_ue[1] = p_ue[0];
      p_issue[1] = p_issue[0];
      p_valid[0] = 0;
      if (BACKEND == 0) begin
        q_valid[1] = q_valid[0] && (q_ce[0] || q_ue[0]);
        q_addr[1] = q_addr[0];
        q_data[1] = q_data[0];
        q_ce[1] = q_ce[0];
        q_ue[1] = q_ue[0];
        q_issue[1] = q_issue[0];
        q_valid[0] = 0;
        if (scrub_seen) begin
          int addr;
          addr = int'(mon_scrub_addr);
          ref_decode(DATA_W, longint'(st_data[addr]), st_check[addr], decoded, dec_ce, dec_ue,
                     dec_syndrome);
          q_valid[0] = 1;
          q_addr[0]  = addr;
          q_data[0]  = word_t'(decoded);
          q_ce[0]    = dec_ce != 0;
          q_ue[0]    = dec_ue != 0;
          q_issue[0] = cycle;
        end
      end
      if (mon_rd_en) begin
        int addr;
        addr = int'(mon_rd_addr);
        ref_decode(DATA_W, longint'(st_data[addr]), st_check[addr], decoded, dec_ce, dec_ue,
                   dec_syndrome);
        p_valid[0] = 1;
        p_user[0]  = rd_valid;
        p_addr[0]  = addr;
        p_data[0]  = word_t'(decoded);
        p_ce[0]    = dec_ce != 0;
        p_ue[0]    = dec_ue != 0;
        p_issue[0] = cycle;
      end

      // writes, a write-back first, because a functional write to the same word would win
      if (mon_wb_en) begin
        int addr;
        addr = int'(mon_wb_addr);
        wr_word = mon_wb_code[63:0] & width_mask(DATA_W);
        wr_check = int'(mon_wb_code >> DATA_W);
        checks++;
        if (!candidate[addr] || wr_word != exp_data[addr] || wr_check != encode(exp_data[addr]))
          fail($sformatf(
               "write-back of %h:%h to %0d, candidate %0d, expected %h:%h",
               wr_check,
               wr_word,
               addr,
               candidate[addr],
               encode(
                   exp_data[addr]
               ),
               exp_data[addr]
               ));
        // a second report of the same word may write it back again with the same value
        writebacks++;
        word_writebacks[addr]++;
        st_data[addr]  = wr_word;
        st_check[addr] = wr_check;
      end
      if (mon_user_wb_en) begin
        int addr;
        addr = int'(mon_user_wb_addr);
        wr_word = mon_user_wb_code[63:0] & width_mask(DATA_W);
        wr_check = int'(mon_user_wb_code >> DATA_W);
        checks++;
        if (!candidate[addr] || wr_word != exp_data[addr] || wr_check != encode(exp_data[addr]))
          fail($sformatf(
               "user read write-back of %h:%h to %0d, candidate %0d, expected %h:%h",
               wr_check,
               wr_word,
               addr,
               candidate[addr],
               encode(
                   exp_data[addr]
               ),
               exp_data[addr]
               ));
        writebacks++;
        word_writebacks[addr]++;
        st_data[addr]  = wr_word;
        st_check[addr] = wr_check;
      end
      if (mon_wr_en) begin
        int addr;
        addr = int'(mon_wr_addr);
        wr_word = mon_wr_code[63:0] & width_mask(DATA_W);
        wr_check = int'(mon_wr_code >> DATA_W);
        if (m_init_left > 0) begin
          checks++;
          if (addr != m_init_addr || wr_word != 0 || wr_check != 0 || wr_valid)
            fail($sformatf(
                 "init write of word %0d with %h:%h, expected word %0d all zero",
                 addr,
                 wr_check,
                 wr_word,
                 m_init_addr
                 ));
        end else begin
          checks++;
          if (addr != int'(wr_addr) || wr_word != word_t'(wr_data) || wr_check != encode(
                  word_t'(wr_data)
              ))
            fail($sformatf(
                 "write of %h to %0d stored %h:%h at %0d", wr_data, wr_addr, wr_check, wr_word, addr
                 ));
        end
        exp_data[addr]   = (m_init_left > 0) ? 0 : word_t'(wr_data);
        last_write[addr] = cycle;
        candidate[addr]  = 0;
        st_data[addr]    = wr_word;
        st_check[addr]   = wr_check;
      end else if (wr_valid || m_init_left > 0) begin
        fail("write does not reach the storage");
      end

      // A user read's correction on the macro that finds the scrubber's register held evicts a
      // scrub correction of the word behind the sweep's address, which the sweep then reads again
      // without a credit, and behind any other correction of another word it marks its block for
      // a rescan. A held correction of the same word covers it. A scrub correction must never
      // meet a held register.
      mark_now = 0;
      if (m_init_left == 0 && fix_now && !wb_free_now && !evict_now) begin
        if (fix_scrub_now) lost_scrub++;
        else if (fix_addr_now == m_wb_addr) merged++;
        else if (BACKEND == 1) mark_now = 1;
        else dropped++;
      end
      if (scrub_seen && sweep_now && m_revisit) m_revisit = 0;
      else if (scrub_seen && sweep_now) m_credit--;
      if (BACKEND == 1) begin
        bit start_now;
        int first;
        start_now = !m_rescan && m_mark != 0;
        first = 0;
        for (int b = 31; b >= 0; b--) if (m_mark[b]) first = b;
        if (m_init_left > 0) begin
          m_mark   = 0;
          m_rescan = 0;
        end else if (start_now) begin
          m_mark[first] = 0;
          m_rescan = 1;
          m_rescan_block = first;
          m_rescan_offset = 0;
        end else if (scrub_seen && rescan_now) begin
          if (m_rescan_offset == (1 << BLOCK_SHIFT) - 1 || want_addr == DEPTH - 1) m_rescan = 0;
          m_rescan_offset = (m_rescan_offset + 1) % (1 << BLOCK_SHIFT);
        end
        // a new mark reaches the marks a cycle later
        if (m_pend && m_init_left == 0) m_mark[m_pend_block] = 1;
        m_pend = mark_now;
        m_pend_block = fix_addr_now >> BLOCK_SHIFT;
        if (mark_now) marked++;
      end
      if (evict_now) begin
        evictions++;
        m_scrub_addr = m_wb_addr;
        m_revisit = 1;
      end
      if (m_init_left > 0) begin
        m_wb_valid = 0;
        m_revisit  = 0;
      end else if (fix_now && (wb_free_now || evict_now)) begin
        m_wb_valid = 1;
        m_wb_scrub = fix_scrub_now;
        m_wb_addr  = fix_addr_now;
      end else if (wb_free_now) begin
        m_wb_valid = 0;
      end
      if (m_init_left > 0) begin
        m_user_wb_valid = 0;
      end else if (user_take_now) begin
        m_user_wb_valid = 1;
        m_user_wb_addr  = read_fix_addr_now;
      end else if (user_wb_free_now) begin
        m_user_wb_valid = 0;
      end

      // a corrected read may be written back unless a functional write reached the word since
      if (p_valid[1] && p_ce[1] && m_init_left == 0 && last_write[p_addr[1]] < p_issue[1])
        candidate[p_addr[1]] = 1;
      if (scrub_found && sent_ce && m_init_left == 0 && last_write[scrub_addr_now] < sent_issue)
        candidate[scrub_addr_now] = 1;

      // ticks are owed up to three at a time
      if (scrub_tick && scrub_en && m_credit < 3) m_credit++;
      if (init_start) begin
        m_init_left = DEPTH;
        m_init_addr = 0;
        for (int a = 0; a < DEPTH; a++) candidate[a] = 0;
      end else if (m_init_left > 0) begin
        m_init_left--;
        m_init_addr++;
      end
    end
  end

  // stimulus helpers, all driven on the falling edge
  task automatic idle_inputs();
    rd_valid   = 0;
    wr_valid   = 0;
    init_start = 0;
    scrub_tick = 0;
  endtask

  task automatic step();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic plant(int addr, int bit_index);
    g_access.flip(addr, bit_index);
    if (bit_index < DATA_W) st_data[addr][bit_index] = ~st_data[addr][bit_index];
    else st_check[addr] = st_check[addr] ^ (1 << (bit_index - DATA_W));
  endtask

  task automatic issue_write(int addr, word_t data);
    wr_valid = 1;
    wr_addr  = ADDR_W'(addr);
    wr_data  = DATA_W'(data);
  endtask

  task automatic issue_read(int addr);
    rd_valid = 1;
    rd_addr  = ADDR_W'(addr);
  endtask

  function automatic word_t random_word();
    return {$urandom, $urandom} & width_mask(DATA_W);
  endfunction

  task automatic wait_response(int count_before);
    for (int i = 0; i < 10 && rsp_count == count_before; i++) @(negedge clk);
    if (rsp_count == count_before) $fatal(1, "memory %0d: no response to a read", MEM_ID);
  endtask

  task automatic wait_init();
    int waited = 0;
    while (init_busy || !rst_n) begin
      step();
      waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "memory %0d: init sweep does not end", MEM_ID);
    end
  endtask

  task automatic check_storage(string when);
    for (int a = 0; a < DEPTH; a++) begin
      logic [71:0] seen = g_access.peek(a);
      logic [71:0] want = codeword(st_data[a], st_check[a]);
      checks++;
      if (seen != want) fail($sformatf("%s: word %0d holds %h, model %h", when, a, seen, want));
    end
  endtask

  task automatic check_all_zero(string when);
    for (int a = 0; a < DEPTH; a++) begin
      checks++;
      if (g_access.peek(a) != 0)
        fail($sformatf("%s: word %0d holds %h after the init sweep", when, a, g_access.peek(a)));
      st_data[a]  = 0;
      st_check[a] = 0;
    end
  endtask

  // reset or init_start with traffic in flight, then the sweep and the first access after it
  task automatic restart(bit by_init_start, int low_cycles, string when);
    int busy = 0;
    @(negedge clk);
    idle_inputs();
    if (rst_n && !init_busy) begin
      if (BACKEND == 0) issue_write($urandom_range(DEPTH - 1), random_word());
      issue_read($urandom_range(DEPTH - 1));
      scrub_tick = 1;
    end
    if (by_init_start) begin
      init_start = 1;
      step();
    end else begin
      @(negedge clk);
      idle_inputs();
      rst_n = 0;
      repeat (low_cycles) @(negedge clk);
      rst_n = 1;
    end
    while (init_busy) begin
      busy++;
      if (busy > WAIT_LIMIT) $fatal(1, "memory %0d: init sweep does not end", MEM_ID);
      @(negedge clk);
    end
    expect_equal({when, ": init_busy cycles"}, busy, DEPTH);
    check_all_zero(when);
    first_access(when);
  endtask

  task automatic first_access(string when);
    int responses = rsp_count;
    int addr = $urandom_range(DEPTH - 1);
    word_t data = random_word();
    issue_read(addr);
    if (BACKEND == 0) issue_write(addr, data);
    @(negedge clk);
    idle_inputs();
    wait_response(responses);
    expect_equal({when, ": first read after init"}, last_rsp_data, 0);
    if (BACKEND == 1) begin
      issue_write(addr, data);
      step();
    end
    responses = rsp_count;
    issue_read(addr);
    step();
    wait_response(responses);
    expect_equal({when, ": read back of the first write"}, last_rsp_data, data);
  endtask

  // every single flip is corrected, reported and written back
  task automatic single_flips();
    scrub_en = 0;
    for (int b = 0; b < CODE_W; b++) begin
      int addr = b % DEPTH;
      word_t data = random_word();
      int responses;
      step();
      issue_write(addr, data);
      step();
      plant(addr, b);
      responses = rsp_count;
      issue_read(addr);
      step();
      wait_response(responses);
      expect_equal($sformatf("single flip %0d data", b), last_rsp_data, data);
      expect_equal($sformatf("single flip %0d ce", b), last_rsp_ce, 1);
      expect_equal($sformatf("single flip %0d ue", b), last_rsp_ue, 0);
      repeat (3) step();
      expect_equal($sformatf("single flip %0d written back", b), g_access.peek(addr), codeword(
                   data, encode(data)));
    end
  endtask

  // every double flip is flagged and passed through uncorrected, never written back
  task automatic double_flips();
    int pairs = 0;
    scrub_en = 0;
    for (int p = 0; p < CODE_W; p++) begin
      for (int q = p + 1; q < CODE_W; q++) begin
        int addr = pairs % DEPTH;
        word_t data = random_word();
        logic [71:0] stored;
        int responses;
        pairs++;
        step();
        issue_write(addr, data);
        step();
        plant(addr, p);
        plant(addr, q);
        stored = g_access.peek(addr);
        responses = rsp_count;
        issue_read(addr);
        step();
        wait_response(responses);
        expect_equal($sformatf("double flip %0d %0d ue", p, q), last_rsp_ue, 1);
        expect_equal($sformatf("double flip %0d %0d ce", p, q), last_rsp_ce, 0);
        expect_equal($sformatf("double flip %0d %0d data passed through", p, q), last_rsp_data,
                     stored[63:0] & width_mask(DATA_W));
        repeat (3) step();
        expect_equal($sformatf("double flip %0d %0d left in place", p, q), g_access.peek(addr),
                     stored);
        // repair the word for the next pair
        issue_write(addr, data);
        step();
      end
    end
  endtask

  // flop backend: a read of the word being written returns the old word
  task automatic read_during_write(int count);
    for (int n = 0; n < count; n++) begin
      int addr = $urandom_range(DEPTH - 1);
      word_t old_data = exp_data[addr];
      word_t new_data = random_word();
      int responses = rsp_count;
      step();
      issue_read(addr);
      issue_write(addr, new_data);
      step();
      wait_response(responses);
      expect_equal("read during write returns the old word", last_rsp_data, old_data);
      responses = rsp_count;
      issue_read(addr);
      step();
      wait_response(responses);
      expect_equal("read after write returns the new word", last_rsp_data, new_data);
    end
  endtask

  // a functional write to a word with a pending write-back wins
  task automatic writeback_race(int delay, int hold);
    int addr = $urandom_range(DEPTH - 1);
    int other = (addr + 1 + $urandom_range(DEPTH - 2)) % DEPTH;
    word_t old_data = random_word();
    word_t new_data = random_word();
    int responses;
    scrub_en = 0;
    step();
    issue_write(addr, old_data);
    step();
    plant(addr, $urandom_range(CODE_W - 1));
    responses = rsp_count;
    issue_read(addr);
    if (delay == 0) issue_write(addr, new_data);
    for (int d = 1; d <= delay + hold; d++) begin
      step();
      if (d == delay) issue_write(addr, new_data);
      else if (d < delay) begin
        // keep the port busy so the write-back stays pending
        if (BACKEND == 0) issue_write(other, random_word());
        else issue_read(other);
      end
    end
    repeat (8) step();
    expect_equal($sformatf("race delay %0d: stored word", delay), g_access.peek(addr), codeword(
                 new_data, encode(new_data)));
    responses = rsp_count;
    issue_read(addr);
    step();
    wait_response(responses);
    expect_equal($sformatf("race delay %0d: read back", delay), last_rsp_data, new_data);
    expect_equal($sformatf("race delay %0d: clean", delay), last_rsp_ce | last_rsp_ue, 0);
  endtask

  // A scrub correction must not be lost behind a waiting write-back. First a user read's correction
  // meets a busy stretch while the scrubber corrects the next word, then two scrub corrections meet
  // the same busy stretch. A flop array writes every correction back beside the busy writes.
  task automatic scrub_behind_writeback();
    scrub_en = 0;
    for (int round = 0; round < 2; round++) begin
      int first = m_scrub_addr;
      int second = (first + 1) % DEPTH;
      int user = (first + 2) % DEPTH;
      int other = (first + 3) % DEPTH;
      step();
      plant(first, $urandom_range(CODE_W - 1));
      if (round == 0) plant(user, $urandom_range(CODE_W - 1));
      else plant(second, $urandom_range(CODE_W - 1));
      scrub_en = 1;
      step();
      scrub_tick = 1;
      if (round == 0) issue_read(user);
      for (int n = 0; n < 14; n++) begin
        step();
        scrub_tick = (round == 1 && n == 0);
        // the macro scrubs only in idle cycles, so its busy stretch starts one cycle later
        if (BACKEND == 0) issue_write(other, random_word());
        else if (n > 0 || round == 1) issue_read(other);
      end
      repeat (16) step();
      scrub_en = 0;
      expect_equal($sformatf("busy write-back %0d: first scrubbed word repaired", round), distance(first), 0);
      expect_equal($sformatf("busy write-back %0d: second scrubbed word repaired", round), distance(second), 0);
      if (round == 0) begin
        expect_equal("busy write-back: user word repaired", distance(user), 0);
        issue_write(user, exp_data[user]);
      end
    end
    step();
    expect_equal("busy write-back: scrub corrections lost", lost_scrub, 0);
    check_storage("after the busy write-backs");
  endtask

  // one scrub sweep repairs every single flip and leaves double flips reported
  task automatic scrub_sweep(int period);
    bit [3:0] planted[DEPTH];
    int singles = 0;
    int doubles = 0;
    int ce_before;
    int ue_before;
    int reads_before;
    int wraps_before;
    int cycles = 0;

    scrub_en = 0;
    for (int a = 0; a < DEPTH; a++) begin
      step();
      issue_write(a, random_word());
    end
    step();
    for (int a = 0; a < DEPTH; a++) begin
      int kind = $urandom_range(9);
      if (kind < 6) begin
        plant(a, $urandom_range(CODE_W - 1));
        planted[a] = 1;
        singles++;
      end else if (kind < 8) begin
        int p = $urandom_range(CODE_W - 1);
        int q = (p + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
        plant(a, p);
        plant(a, q);
        planted[a] = 2;
        doubles++;
      end else begin
        planted[a] = 0;
      end
    end

    for (int pass = 0; pass < 2; pass++) begin
      ce_before = reports_ce;
      ue_before = reports_ue;
      reads_before = scrub_reads;
      wraps_before = wraps;
      cycles = 0;
      scrub_en = 1;
      while (scrub_reads - reads_before < DEPTH) begin
        @(negedge clk);
        idle_inputs();
        scrub_tick = (cycles % period) == 0;
        cycles++;
        // a macro takes up to four cycles for a corrected word, read, two waits and its write-back
        if (cycles > DEPTH * (period + 3) + 100)
          $fatal(1, "memory %0d: scrub sweep does not progress", MEM_ID);
      end
      scrub_en = 0;
      idle_inputs();
      repeat (6) step();
      expect_equal($sformatf("sweep %0d: corrected reports", pass), reports_ce - ce_before,
                   pass == 0 ? singles : 0);
      expect_equal($sformatf("sweep %0d: uncorrectable reports", pass), reports_ue - ue_before,
                   doubles);
      expect_equal($sformatf("sweep %0d: wraps", pass), wraps - wraps_before, 1);
      for (int a = 0; a < DEPTH; a++) begin
        int want = (planted[a] == 2) ? 2 : 0;
        expect_equal($sformatf("sweep %0d: flips left in word %0d", pass, a), distance(a), want);
      end
      check_storage($sformatf("after sweep %0d", pass));
    end
    for (int a = 0; a < DEPTH; a++) begin
      step();
      issue_write(a, random_word());
    end
    step();
  endtask

  // flop backend: a user read on every cycle leaves the sweep its full rate, one word per tick
  task automatic busy_sweep(int period);
    int ce_before = reports_ce;
    int reads_before;
    int cycles = 0;
    scrub_en = 0;
    for (int a = 0; a < DEPTH; a++) begin
      step();
      issue_write(a, random_word());
    end
    step();
    for (int a = 1; a < DEPTH; a++) plant(a, $urandom_range(CODE_W - 1));
    ce_before = reports_ce;
    reads_before = scrub_reads;
    scrub_en = 1;
    while (scrub_reads - reads_before < DEPTH) begin
      @(negedge clk);
      idle_inputs();
      issue_read(0);
      scrub_tick = (cycles % period) == 0;
      cycles++;
      if (cycles > DEPTH * period + 100)
        $fatal(1, "memory %0d: scrub sweep starved by user reads", MEM_ID);
    end
    scrub_en = 0;
    repeat (6) step();
    expect_equal("busy sweep: cycles within DEPTH ticks", cycles <= (DEPTH - 1) * period + 3, 1);
    expect_equal("busy sweep: corrected reports", reports_ce - ce_before, DEPTH - 1);
    for (int a = 0; a < DEPTH; a++)
      expect_equal($sformatf("busy sweep: flips left in word %0d", a), distance(a), 0);
    check_storage("after the busy sweep");
  endtask

  // Flop backend: a functional write to another word in every cycle leaves the sweep and its
  // write-backs their full rate. Words that the writes never touch are flipped at random times,
  // and each must be written back within DEPTH ticks of its flip plus the three cycles from its
  // scrub read to its write-back. The test keeps its own copy of the quiet words.
  task automatic write_sweep();
    for (int round = 0; round < 2; round++) begin
      int period = (round == 0) ? 4 : 9;
      int bound = DEPTH * period + 3;
      int run = 4 * DEPTH * period;
      int last_flip = run - bound - 8;
      int busy_words[$];
      bit busy[DEPTH];
      bit missed[DEPTH];
      logic [71:0] clean[DEPTH];
      longint flipped_at[DEPTH];
      int ce_before[DEPTH];
      int wb_before[DEPTH];
      int flips = 0;
      int repaired = 0;
      int late = 0;
      longint worst = 0;
      int ticks = 0;
      int reads_before;
      int credit_before;
      int reports = 0;
      int rewrites = 0;

      scrub_en = 0;
      for (int a = 0; a < DEPTH; a++) begin
        word_t value = random_word();
        busy[a] = (a < 2) || ($urandom_range(3) == 0);
        missed[a] = 0;
        if (busy[a]) busy_words.push_back(a);
        clean[a] = codeword(value, ref_encode(DATA_W, longint'(value)));
        flipped_at[a] = -1;
        step();
        issue_write(a, value);
      end
      repeat (6) step();
      for (int a = 0; a < DEPTH; a++) begin
        ce_before[a] = word_scrub_ce[a];
        wb_before[a] = word_writebacks[a];
      end
      reads_before = scrub_reads;
      credit_before = m_credit;

      scrub_en = 1;
      for (int n = 0; n < run; n++) begin
        @(negedge clk);
        idle_inputs();
        scrub_tick = (n % period) == 0;
        if (scrub_tick) ticks++;
        issue_write(busy_words[$urandom_range(busy_words.size() - 1)], random_word());
        issue_read(busy_words[$urandom_range(busy_words.size() - 1)]);

        // repairs made by the last clock edge
        for (int a = 0; a < DEPTH; a++) begin
          if (flipped_at[a] < 0) continue;
          if (g_access.peek(a) == clean[a]) begin
            if (cycle - flipped_at[a] > worst) worst = cycle - flipped_at[a];
            repaired++;
            flipped_at[a] = -1;
          end else if (cycle - flipped_at[a] > bound) begin
            fail($sformatf("write sweep, period %0d: word %0d flipped at cycle %0d not repaired in %0d",
                           period, a, flipped_at[a], bound));
            late++;
            missed[a] = 1;
            flipped_at[a] = -1;
          end
        end

        // half the quiet words at the start, then one now and then
        if (n <= last_flip) begin
          for (int a = 0; a < DEPTH; a++) begin
            if (busy[a] || missed[a] || flipped_at[a] >= 0) continue;
            if ((n == 0) ? $urandom_range(1) == 0 : $urandom_range(4 * DEPTH) == 0) begin
              plant(a, $urandom_range(CODE_W - 1));
              flipped_at[a] = cycle;
              flips++;
            end
          end
        end
      end
      repeat (3) step();
      scrub_en = 0;
      repeat (6) step();

      for (int a = 0; a < DEPTH; a++) begin
        if (busy[a]) continue;
        reports += word_scrub_ce[a] - ce_before[a];
        rewrites += word_writebacks[a] - wb_before[a];
      end
      $display("memory %0d: write sweep at period %0d, %0d flips, worst repair %0d cycles, bound %0d",
               MEM_ID, period, flips, worst, bound);
      expect_equal($sformatf("write sweep %0d: flips made", period), flips > DEPTH / 4, 1);
      expect_equal($sformatf("write sweep %0d: repaired in time", period), repaired, flips);
      expect_equal($sformatf("write sweep %0d: late", period), late, 0);
      expect_equal($sformatf("write sweep %0d: scrub reports", period), reports, flips);
      expect_equal($sformatf("write sweep %0d: write-backs", period), rewrites, flips);
      expect_equal($sformatf("write sweep %0d: one read per tick", period),
                   scrub_reads - reads_before, ticks + credit_before);
      check_storage($sformatf("after the write sweep at period %0d", period));
    end
  endtask

  // Flop backend: a functional write to a word whose scrub correction is pending, from the cycle
  // of the scrub read to the cycle after the write-back, with writes to another word in the other
  // cycles. The write-back comes three cycles after the read, so a write in any of those cycles
  // drops the correction, and the word ends with the written data either way.
  task automatic scrub_write_race();
    for (int delay = 0; delay <= 4; delay++) begin
      int addr;
      int other;
      word_t new_data = random_word();
      int ce_before;
      int wb_before;

      // spend owed credits, so that the read follows the tick by one cycle
      scrub_en = 1;
      for (int n = 0; n < 8 && m_credit > 0; n++) step();
      repeat (4) step();
      addr = m_scrub_addr;
      other = (addr + 1 + $urandom_range(DEPTH - 2)) % DEPTH;
      issue_write(addr, random_word());
      step();
      plant(addr, $urandom_range(CODE_W - 1));
      ce_before = word_scrub_ce[addr];
      wb_before = word_writebacks[addr];
      scrub_tick = 1;
      for (int d = 0; d <= 6; d++) begin
        step();
        if (d == delay) issue_write(addr, new_data);
        else issue_write(other, random_word());
      end
      repeat (6) step();
      scrub_en = 0;
      expect_equal($sformatf("scrub race %0d: stored word", delay), g_access.peek(addr),
                   codeword(new_data, ref_encode(DATA_W, longint'(new_data))));
      expect_equal($sformatf("scrub race %0d: scrub reports", delay),
                   word_scrub_ce[addr] - ce_before, 1);
      expect_equal($sformatf("scrub race %0d: write-backs", delay), word_writebacks[addr] - wb_before,
                   (delay > 3) ? 1 : 0);
    end
    check_storage("after the scrub races");
  endtask

  // Flop backend: a user read and a scrub read find a correctable word in the same cycle, of two
  // words and in every fourth round of one word. Both corrections must be written back in the next
  // cycle and both words counted, the scrub report as a dropped one.
  task automatic fix_pair_writeback(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int scrubbed;
      int user;
      word_t scrub_data = random_word();
      word_t user_data = random_word();
      int pairs_before;
      int scrub_wb_before;
      int user_wb_before;
      int ce_before;
      int drops_before;
      int responses;

      // spend owed credits, so that the read follows the tick by one cycle
      scrub_en = 1;
      for (int n = 0; n < 8 && m_credit > 0; n++) step();
      repeat (4) step();
      scrubbed = m_scrub_addr;
      user = (round % 4 == 3) ? scrubbed : (scrubbed + 1 + $urandom_range(DEPTH - 2)) % DEPTH;
      issue_write(scrubbed, scrub_data);
      step();
      if (user != scrubbed) begin
        issue_write(user, user_data);
        step();
      end else begin
        user_data = scrub_data;
      end
      step();
      plant(scrubbed, $urandom_range(CODE_W - 1));
      if (user != scrubbed) plant(user, $urandom_range(CODE_W - 1));
      pairs_before = fix_pairs;
      scrub_wb_before = word_writebacks[scrubbed];
      user_wb_before = word_writebacks[user];
      ce_before = counted_ce;
      drops_before = drops;

      scrub_tick = 1;
      step();
      responses = rsp_count;
      issue_read(user);
      step();
      wait_response(responses);
      repeat (4) step();
      scrub_en = 0;

      expect_equal($sformatf("fix pair %0d: corrections in one cycle", round),
                   fix_pairs - pairs_before, 1);
      expect_equal($sformatf("fix pair %0d: user read data", round), last_rsp_data, user_data);
      expect_equal($sformatf("fix pair %0d: user read ce", round), last_rsp_ce, 1);
      expect_equal($sformatf("fix pair %0d: scrubbed word", round), g_access.peek(scrubbed),
                   codeword(scrub_data, encode(scrub_data)));
      expect_equal($sformatf("fix pair %0d: user word", round), g_access.peek(user),
                   codeword(user_data, encode(user_data)));
      if (user == scrubbed) begin
        expect_equal($sformatf("fix pair %0d: write-backs of the one word", round),
                     word_writebacks[user] - user_wb_before, 2);
      end else begin
        expect_equal($sformatf("fix pair %0d: scrubbed word write-backs", round),
                     word_writebacks[scrubbed] - scrub_wb_before, 1);
        expect_equal($sformatf("fix pair %0d: user word write-backs", round),
                     word_writebacks[user] - user_wb_before, 1);
      end
      expect_equal($sformatf("fix pair %0d: corrected words counted", round),
                   counted_ce - ce_before, 2);
      expect_equal($sformatf("fix pair %0d: scrub report dropped", round), drops - drops_before,
                   1);

      // both words read back clean
      responses = rsp_count;
      issue_read(scrubbed);
      step();
      wait_response(responses);
      expect_equal($sformatf("fix pair %0d: scrubbed word read back", round),
                   {last_rsp_ce, last_rsp_ue, last_rsp_data}, {2'b00, scrub_data});
      responses = rsp_count;
      issue_read(user);
      step();
      wait_response(responses);
      expect_equal($sformatf("fix pair %0d: user word read back", round),
                   {last_rsp_ce, last_rsp_ue, last_rsp_data}, {2'b00, user_data});
    end
    check_storage("after the fix pairs");
  endtask

  // Macro: user reads keep the port busy while the scrubber's correction of its word S waits.
  // Kind 0 reads one flipped word U1, which the user entry takes. Kind 1 also reads U2, whose
  // correction evicts the scrub correction, so S is read again. Kind 2 adds U3, which finds both
  // registers holding user read corrections and marks its block, whose rescan finds U3 again.
  // Kind 3 reads S itself as its second read, and that correction is covered by the held one.
  task automatic user_fix_behind_scrub(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int kind = round % 4;
      int scrubbed;
      int words[6];
      int reads[3];
      int dropped_before;
      int evictions_before;
      int merged_before;
      int marked_before;
      int scrub_reads_before;
      int rescan_reads_before;
      int ce_before;
      int wb_before[6];

      scrub_en = 1;
      for (int n = 0; n < 8 && (m_credit > 0 || m_revisit); n++) step();
      repeat (4) step();
      scrubbed = m_scrub_addr;
      // S, U1 to U3 and two clean words
      words[0] = scrubbed;
      for (int w = 1; w < 6; w++) begin
        bit taken;
        do begin
          words[w] = $urandom_range(DEPTH - 1);
          taken = 0;
          for (int v = 0; v < w; v++) if (words[v] == words[w]) taken = 1;
        end while (taken);
      end
      for (int w = 0; w < 6; w++) begin
        issue_write(words[w], random_word());
        step();
        wb_before[w] = word_writebacks[words[w]];
      end
      step();
      plant(words[0], $urandom_range(CODE_W - 1));
      for (int w = 1; w <= ((kind == 1 || kind == 2) ? kind + 1 : 1); w++)
        plant(words[w], $urandom_range(CODE_W - 1));
      reads[0] = words[1];
      reads[1] = (kind == 1 || kind == 2) ? words[2] : (kind == 3) ? words[0] : words[4];
      reads[2] = (kind == 2) ? words[3] : words[5];
      dropped_before = dropped;
      evictions_before = evictions;
      merged_before = merged;
      marked_before = marked;
      scrub_reads_before = scrub_reads;
      rescan_reads_before = rescan_reads;
      ce_before = counted_ce;

      // tick, the scrub read of S in the next cycle, then ten user reads back to back
      scrub_tick = 1;
      step();
      step();
      for (int n = 0; n < 10; n++) begin
        issue_read((n < 3) ? reads[n] : words[4 + n % 2]);
        step();
      end
      repeat (16) step();
      wait_quiet();
      scrub_en = 0;

      expect_equal($sformatf("user fix %0d: scrub reads", round), scrub_reads - scrub_reads_before,
                   (kind == 1 || kind == 2) ? 2 : 1);
      expect_equal($sformatf("user fix %0d: evictions", round), evictions - evictions_before,
                   (kind == 1 || kind == 2) ? 1 : 0);
      expect_equal($sformatf("user fix %0d: dropped", round), dropped - dropped_before, 0);
      expect_equal($sformatf("user fix %0d: marked", round), marked - marked_before,
                   (kind == 2) ? 1 : 0);
      expect_equal($sformatf("user fix %0d: rescan reads", round),
                   rescan_reads - rescan_reads_before, (kind == 2) ? 64 : 0);
      expect_equal($sformatf("user fix %0d: merged", round), merged - merged_before,
                   (kind == 3) ? 1 : 0);
      expect_equal($sformatf("user fix %0d: scrubbed word repaired", round), distance(words[0]), 0);
      expect_equal($sformatf("user fix %0d: scrubbed word written back", round),
                   word_writebacks[words[0]] - wb_before[0], 1);
      expect_equal($sformatf("user fix %0d: first user word repaired", round), distance(words[1]), 0);
      if (kind == 1 || kind == 2)
        expect_equal($sformatf("user fix %0d: second user word repaired", round), distance(words[2]),
                     0);
      if (kind == 2)
        expect_equal($sformatf("user fix %0d: third user word repaired", round), distance(words[3]),
                     0);
      expect_equal($sformatf("user fix %0d: corrected reads counted", round),
                   counted_ce - ce_before, (kind == 0) ? 2 : (kind == 3) ? 3 : (kind == 1) ? 4 : 6);
    end
    check_storage("after the user read corrections behind a scrub correction");
  endtask

  // until no write-back, read again or rescan is left on the macro
  task automatic wait_quiet();
    int waited = 0;
    while (m_wb_valid || m_user_wb_valid || m_revisit || m_pend || m_rescan || m_mark != 0) begin
      step();
      waited++;
      if (waited > 40 * DEPTH) $fatal(1, "memory %0d: corrections still waiting", MEM_ID);
    end
    repeat (4) step();
  endtask

  // Macro under its densest traffic, a user read in every cycle: 3 to 10 flipped words among
  // clean ones, all in one block of 64 words or spread over the memory, in every second round
  // behind a held scrub correction. The registers take the first two corrections, and every
  // later one marks its block. Every flipped word must be written back without another read by a
  // user, every corrected read counted, and no correction dropped.
  task automatic user_fix_burst(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int flips = 3 + round % 8;
      bit behind_scrub = (round % 2) == 1;
      bit one_block = (round % 3) != 2;
      int block = $urandom_range(DEPTH / 64 - 1);
      int scrubbed;
      int words[26];
      int order[$];
      int dropped_before;
      int marked_before;
      int ce_before;
      int found_before;
      int reads;

      scrub_en = behind_scrub;
      for (int n = 0; n < 8 && (m_credit > 0 || m_revisit); n++) step();
      repeat (4) step();
      wait_quiet();
      scrubbed = behind_scrub ? m_scrub_addr : -1;
      // flipped words first, then 16 clean ones, none of them the scrubbed word
      for (int w = 0; w < flips + 16; w++) begin
        bit taken;
        do begin
          words[w] = (one_block && w < flips) ? block * 64 + $urandom_range(63) :
              $urandom_range(DEPTH - 1);
          taken = words[w] == scrubbed;
          for (int v = 0; v < w; v++) if (words[v] == words[w]) taken = 1;
        end while (taken);
      end
      if (behind_scrub) begin
        issue_write(scrubbed, random_word());
        step();
      end
      for (int w = 0; w < flips + 16; w++) begin
        issue_write(words[w], random_word());
        step();
      end
      step();
      if (behind_scrub) plant(scrubbed, $urandom_range(CODE_W - 1));
      for (int w = 0; w < flips; w++) plant(words[w], $urandom_range(CODE_W - 1));
      // the flipped words back to back in a random order, then mixed with clean ones
      for (int w = 0; w < flips; w++) order.push_back(words[w]);
      order.shuffle();
      for (int n = 0; n < 48; n++) order.push_back(words[flips + $urandom_range(15)]);
      dropped_before = dropped;
      marked_before = marked;
      ce_before = counted_ce;
      found_before = found_ce;

      if (behind_scrub) begin
        scrub_tick = 1;
        step();
        step();
      end
      reads = order.size();
      for (int n = 0; n < reads; n++) begin
        issue_read(order[n]);
        step();
      end
      repeat (4) step();
      wait_quiet();
      scrub_en = 0;

      expect_equal($sformatf("burst %0d: dropped", round), dropped - dropped_before, 0);
      checks++;
      if (marked - marked_before < 1)
        fail($sformatf("burst %0d: %0d flipped words read back to back marked no block", round,
                       flips));
      for (int w = 0; w < flips; w++)
        expect_equal($sformatf("burst %0d: flipped word %0d repaired", round, words[w]),
                     distance(words[w]), 0);
      if (behind_scrub)
        expect_equal($sformatf("burst %0d: scrubbed word repaired", round), distance(scrubbed), 0);
      expect_equal($sformatf("burst %0d: corrected reads counted", round), counted_ce - ce_before,
                   found_ce - found_before);
      checks++;
      if (found_ce - found_before < flips + int'(behind_scrub))
        fail($sformatf("burst %0d: %0d corrected reads for %0d flipped words", round,
                       found_ce - found_before, flips + int'(behind_scrub)));
    end
    check_storage("after the bursts of flipped words");
  endtask

  // random traffic under upsets, scrubbing, init reruns and resets
  // Flop backend: a user read that finds an error in every cycle, of an uncorrectable word in the
  // first round and in turn of it and of a correctable word in the second, which is flipped again
  // after each write-back. Every scrub report then meets a read report and is dropped, and the
  // quiet words flipped at random times must still be written back in time.
  task automatic error_read_sweep();
    for (int round = 0; round < 2; round++) begin
      int period = (round == 0) ? 4 : 9;
      int bound = DEPTH * period + 3;
      int run = 4 * DEPTH * period;
      int last_flip = run - bound - 8;
      int bad_word = 0;
      int soft_word = 1;
      bit missed[DEPTH];
      logic [71:0] clean[DEPTH];
      longint flipped_at[DEPTH];
      int flips = 0;
      int repaired = 0;
      int late = 0;
      longint worst = 0;
      int ticks = 0;
      int error_reads = 0;
      int reads_before;
      int credit_before;
      int drops_before;
      int found_ce_before;
      int found_ue_before;
      int counted_ce_before;
      int counted_ue_before;

      scrub_en = 0;
      for (int a = 0; a < DEPTH; a++) begin
        word_t value = random_word();
        missed[a] = 0;
        clean[a] = codeword(value, ref_encode(DATA_W, longint'(value)));
        flipped_at[a] = -1;
        step();
        issue_write(a, value);
      end
      repeat (6) step();
      plant(bad_word, 0);
      plant(bad_word, CODE_W - 1);
      plant(soft_word, $urandom_range(CODE_W - 1));
      reads_before = scrub_reads;
      credit_before = m_credit;
      drops_before = drops;
      found_ce_before = found_ce;
      found_ue_before = found_ue;
      counted_ce_before = counted_ce;
      counted_ue_before = counted_ue;

      scrub_en = 1;
      for (int n = 0; n < run; n++) begin
        int target;
        @(negedge clk);
        idle_inputs();
        scrub_tick = (n % period) == 0;
        if (scrub_tick) ticks++;
        if (g_access.peek(soft_word) == clean[soft_word])
          plant(soft_word, $urandom_range(CODE_W - 1));
        target = (round == 0 || n % 2 == 0) ? bad_word : soft_word;
        if (distance(target) > 0) error_reads++;
        issue_read(target);

        // repairs made by the last clock edge
        for (int a = 2; a < DEPTH; a++) begin
          if (flipped_at[a] < 0) continue;
          if (g_access.peek(a) == clean[a]) begin
            if (cycle - flipped_at[a] > worst) worst = cycle - flipped_at[a];
            repaired++;
            flipped_at[a] = -1;
          end else if (cycle - flipped_at[a] > bound) begin
            fail($sformatf("error reads, period %0d: word %0d flipped at cycle %0d not repaired in %0d",
                           period, a, flipped_at[a], bound));
            late++;
            missed[a] = 1;
            flipped_at[a] = -1;
          end
        end

        // half the quiet words at the start, then one now and then
        if (n <= last_flip) begin
          for (int a = 2; a < DEPTH; a++) begin
            if (missed[a] || flipped_at[a] >= 0) continue;
            if ((n == 0) ? $urandom_range(1) == 0 : $urandom_range(4 * DEPTH) == 0) begin
              plant(a, $urandom_range(CODE_W - 1));
              flipped_at[a] = cycle;
              flips++;
            end
          end
        end
      end
      repeat (3) step();
      scrub_en = 0;
      repeat (6) step();

      $display("memory %0d: error reads at period %0d, %0d flips, worst repair %0d cycles, bound %0d, %0d reports dropped",
               MEM_ID, period, flips, worst, bound, drops - drops_before);
      expect_equal($sformatf("error reads %0d: flips made", period), flips > DEPTH / 4, 1);
      expect_equal($sformatf("error reads %0d: repaired in time", period), repaired, flips);
      expect_equal($sformatf("error reads %0d: late", period), late, 0);
      expect_equal($sformatf("error reads %0d: user reads that found an error", period),
                   error_reads, run);
      expect_equal($sformatf("error reads %0d: dropped reports seen", period),
                   drops - drops_before >= flips, 1);
      expect_equal($sformatf("error reads %0d: corrected words counted", period),
                   counted_ce - counted_ce_before, found_ce - found_ce_before);
      expect_equal($sformatf("error reads %0d: uncorrectable words counted", period),
                   counted_ue - counted_ue_before, found_ue - found_ue_before);
      expect_equal($sformatf("error reads %0d: one read per tick", period),
                   scrub_reads - reads_before, ticks + credit_before);

      // both read words get clean data again
      step();
      issue_write(bad_word, random_word());
      step();
      issue_write(soft_word, random_word());
      repeat (4) step();
      check_storage($sformatf("after the error reads at period %0d", period));
    end
  endtask

  task automatic random_traffic(int cycles, int span, bit allow_reset);
    int tick_period = 1 + $urandom_range(7);
    scrub_en = 1;
    for (int n = 0; n < cycles; n++) begin
      int roll;
      @(negedge clk);
      idle_inputs();
      if (!rst_n) begin
        if ($urandom_range(2) == 0) rst_n = 1;
        continue;
      end
      if (allow_reset && $urandom_range(1999) == 0) begin
        rst_n = 0;
        continue;
      end
      if ($urandom_range(199) == 0) scrub_en = !scrub_en;
      scrub_tick = (n % tick_period) == 0;
      if (init_busy) continue;
      if ($urandom_range(2999) == 0) begin
        init_start = 1;
      end
      roll = $urandom_range(99);
      if (BACKEND == 0) begin
        if (roll < 45) issue_read($urandom_range(span - 1));
        if ($urandom_range(99) < 35) issue_write($urandom_range(span - 1), random_word());
      end else begin
        if (roll < 40) issue_read($urandom_range(span - 1));
        else if (roll < 70) issue_write($urandom_range(span - 1), random_word());
      end
      if ($urandom_range(99) < 8) begin
        int addr = $urandom_range(span - 1);
        if (distance(addr) < 2) plant(addr, $urandom_range(CODE_W - 1));
      end
    end
    step();
    rst_n = 1;
    wait_init();
    repeat (4) step();
    check_storage("after random traffic");
  endtask

  // Flip one bit of one copy of the wrapper's TMR words under traffic with corrections, every
  // 16 cycles, half of them on the busy or valid bit. The port model must see no change, and
  // each flip must give exactly one fix.
  task automatic control_flips(int flips);
    int fixes_before = fix_pulses;
    int planted = 0;
    int words = (BACKEND == 1) ? 7 : 4;
    int widths[7] = '{ADDR_W + 2, ADDR_W + 5, ADDR_W + 3, ADDR_W + 2, 33, ADDR_W + 2, 7};
    int steer[7] = '{ADDR_W, ADDR_W + 3, ADDR_W + 1, ADDR_W, 0, ADDR_W, 5};
    scrub_en = 1;
    for (int n = 0; planted < flips; n++) begin
      int roll;
      @(negedge clk);
      idle_inputs();
      scrub_tick = (n % 3) == 0;
      roll = $urandom_range(99);
      if (BACKEND == 0) begin
        if (roll < 45) issue_read($urandom_range(DEPTH - 1));
        if ($urandom_range(99) < 35) issue_write($urandom_range(DEPTH - 1), random_word());
      end else begin
        if (roll < 40) issue_read($urandom_range(DEPTH - 1));
        else if (roll < 55) issue_write($urandom_range(DEPTH - 1), random_word());
      end
      if ($urandom_range(99) < 10) begin
        int addr = $urandom_range(DEPTH - 1);
        if (distance(addr) < 1) plant(addr, $urandom_range(CODE_W - 1));
      end
      if (n % 16 == 7) begin
        int word = planted % words;
        int copy = $urandom_range(2);
        int bit_index = (planted % 8 < 4) ? steer[word] : $urandom_range(widths[word] - 1);
        g_access.flip_copy(word, copy, bit_index);
        planted++;
      end
    end
    repeat (8) step();
    scrub_en = 0;
    expect_equal("control flips: fixes counted", fix_pulses - fixes_before, flips);
    expect_equal("control flips: init_busy", init_busy, 0);
    check_storage("after control flips");
  endtask

  // A flip in each control field of the read stages, in the cycle in which the stage holds a
  // read that finds an error. The port model must see no change, and each flip must give exactly
  // one fix. Fields are named by word and bit, with the address in the low bits.
  task automatic stage_flips();
    int fixes_before = fix_pulses;
    int flips = 0;
    int words = (BACKEND == 0) ? 8 : 4;
    scrub_en = 0;
    repeat (4) step();
    for (int word = 0; word < words; word++) begin
      int fields = (word == 0) ? ADDR_W + 3 : (word == 1 || word == 4) ? ADDR_W + 2 :
          (word == 5) ? ADDR_W + 1 : 1;
      bit scrub = word >= 4;
      bit late = (word % 4) != 0;
      for (int f = 0; f < fields; f++) begin
        int addr;
        int first;
        bit twice = (word % 4) == 3;
        int waited = 0;

        // only the address's lowest and highest bits, to keep the case short
        if (f > 0 && f < ADDR_W - 1) continue;
        if (scrub) begin
          scrub_en = 1;
          for (int n = 0; n < 8 && m_credit > 0; n++) step();
          repeat (4) step();
          addr = m_scrub_addr;
        end else begin
          addr = $urandom_range(DEPTH - 1);
          for (int n = 0; n < 4 * DEPTH && distance(addr) != 0; n++)
            addr = $urandom_range(DEPTH - 1);
          issue_read(addr);
        end
        if (distance(addr) != 0) begin
          fail($sformatf("no clean word for stage flip %0d of word %0d", f, word));
          continue;
        end
        first = $urandom_range(CODE_W - 1);
        plant(addr, first);
        if (twice) plant(addr, (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W);
        if (scrub) begin
          scrub_tick = 1;
          step();
          while (!g_access.scrub_stage_holds(addr)) begin
            step();
            waited++;
            if (waited > 8) $fatal(1, "memory %0d: no scrub read of word %0d", MEM_ID, addr);
          end
          scrub_en = 0;
        end else begin
          step();
        end
        if (late) step();
        g_access.flip_stage(word, $urandom_range(2), f);
        flips++;
        repeat (8) step();
        // a word flipped twice stays uncorrectable, so it is rewritten before the sweep or a
        // later case can take it for a clean word
        if (twice) begin
          issue_write(addr, random_word());
          step();
        end
      end
    end
    wait_quiet();
    expect_equal("stage flips: fixes counted", fix_pulses - fixes_before, flips);
    check_storage("after stage flips");
  endtask

  task automatic directed();
    single_flips();
    double_flips();
    if (BACKEND == 0) read_during_write(60);
    for (int n = (BACKEND == 0) ? 0 : 1; n <= 9; n++)
      writeback_race((n == 9) ? 3 : n, (n == 9) ? 6 : 0);
    scrub_behind_writeback();
    for (int period = 1; period <= 3; period += 2) scrub_sweep(period);
    if (BACKEND == 0) begin
      busy_sweep(2);
      write_sweep();
      scrub_write_race();
      error_read_sweep();
    end
  endtask

  // every task has a single call site, because Verilator copies a task into each caller and
  // the build time grows with the copies
  task automatic run_all(int long_cycles);
    for (int round = 0; round < 5; round++) begin
      if (round > 0)
        random_traffic((round < 3) ? 40 + $urandom_range(100) : long_cycles,
                       (round == 3 && DEPTH > 16) ? 16 : DEPTH, round >= 3);
      if (round < 3)
        restart(round == 1, (round == 0) ? 3 : 1 + $urandom_range(2),
                (round == 0) ? "reset" : (round == 1) ? "init rerun" : "reset in traffic");
      if (round == 0 && control_only) begin
        control_flips(400);
        break;
      end
      if (round == 0 && stage_only) begin
        stage_flips();
        break;
      end
      if (round == 0 && fix_burst_only) begin
        if (BACKEND == 1) user_fix_burst(48);
        break;
      end
      if (round == 0) begin
        if (!fix_pair_only) directed();
        if (BACKEND == 0) fix_pair_writeback(fix_pair_only ? 64 : 8);
        else begin
          user_fix_behind_scrub(fix_pair_only ? 32 : 8);
          user_fix_burst(fix_pair_only ? 16 : 8);
        end
      end
      if (fix_pair_only) break;
    end
    check_storage("end");
    $display("memory %0d: %0d user read and scrub corrections in one cycle", MEM_ID, fix_pairs);
    expect_equal("scrub corrections lost", lost_scrub, 0);
    expect_equal("user read corrections dropped", dropped, 0);
    expect_equal("corrected words counted", counted_ce, found_ce);
    expect_equal("uncorrectable words counted", counted_ue, found_ue);
    if (BACKEND == 1) expect_equal("reports dropped by the macro", drops, 0);
  endtask

endmodule

// a unit's count port: every corrected and uncorrectable word of the cycle, at most seven a cycle
// and the rest in later cycles, while one bit of one copy of its TMR words is flipped every few
// cycles, which must change no count and give one fix each
module edac_count_probe #(
    parameter int SOURCES = 11
) (
    input logic clk
);

  logic rst_n = 1'b0;
  logic [SOURCES-1:0] found_valid = '0;
  logic [SOURCES-1:0] found_ue = '0;
  logic [2:0] ce_count;
  logic [2:0] ue_count;
  logic tmr_fix;
  bit flipping = 0;
  int flips = 0;
  int fixes = 0;

  int checks = 0;
  int errors = 0;
  int rest_ce = 0;
  int rest_ue = 0;
  int due_ce = 0;
  int due_ue = 0;
  int found_total = 0;
  int counted_total = 0;
  int carried = 0;

  crs_err_tally #(
      .SOURCES(SOURCES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .found_valid(found_valid),
      .found_ue(found_ue),
      .ce_count(ce_count),
      .ue_count(ue_count),
      .tmr_fix(tmr_fix)
  );

  always @(posedge clk) if (rst_n && tmr_fix) fixes++;

  // one bit of copy c of word w: the CE and UE carries (6 bits with parity) and counts (4 bits)
  task automatic flip(input int w, input int c, input int b);
    case (w)
      0:
      case (c)
        0: u_dut.u_ce_rest.g_copy[0].u_copy.word_reg[b%6] ^= 1'b1;
        1: u_dut.u_ce_rest.g_copy[1].u_copy.word_reg[b%6] ^= 1'b1;
        default: u_dut.u_ce_rest.g_copy[2].u_copy.word_reg[b%6] ^= 1'b1;
      endcase
      1:
      case (c)
        0: u_dut.u_ue_rest.g_copy[0].u_copy.word_reg[b%6] ^= 1'b1;
        1: u_dut.u_ue_rest.g_copy[1].u_copy.word_reg[b%6] ^= 1'b1;
        default: u_dut.u_ue_rest.g_copy[2].u_copy.word_reg[b%6] ^= 1'b1;
      endcase
      2:
      case (c)
        0: u_dut.u_ce_count.g_copy[0].u_copy.word_reg[b%4] ^= 1'b1;
        1: u_dut.u_ce_count.g_copy[1].u_copy.word_reg[b%4] ^= 1'b1;
        default: u_dut.u_ce_count.g_copy[2].u_copy.word_reg[b%4] ^= 1'b1;
      endcase
      default:
      case (c)
        0: u_dut.u_ue_count.g_copy[0].u_copy.word_reg[b%4] ^= 1'b1;
        1: u_dut.u_ue_count.g_copy[1].u_copy.word_reg[b%4] ^= 1'b1;
        default: u_dut.u_ue_count.g_copy[2].u_copy.word_reg[b%4] ^= 1'b1;
      endcase
    endcase
  endtask

  // flips at a falling edge, never near the reset in the middle of the run
  initial begin
    forever begin
      repeat ($urandom_range(4, 12)) @(negedge clk);
      if (flipping && rst_n) begin
        #1 flip($urandom_range(0, 3), $urandom_range(0, 2), $urandom_range(0, 5));
        flips++;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rest_ce = 0;
      rest_ue = 0;
      due_ce  = 0;
      due_ue  = 0;
    end else begin
      checks++;
      if (int'(ce_count) != due_ce || int'(ue_count) != due_ue) begin
        errors++;
        $error("count probe: ce %0d ue %0d, expected %0d %0d", ce_count, ue_count, due_ce, due_ue);
      end
      counted_total += int'(ce_count) + int'(ue_count);
      for (int s = 0; s < SOURCES; s++) begin
        if (found_valid[s] && found_ue[s]) rest_ue++;
        else if (found_valid[s]) rest_ce++;
        if (found_valid[s]) found_total++;
      end
      if (rest_ce > 7 || rest_ue > 7) carried++;
      due_ce = (rest_ce > 7) ? 7 : rest_ce;
      due_ue = (rest_ue > 7) ? 7 : rest_ue;
      rest_ce -= due_ce;
      rest_ue -= due_ue;
    end
  end

  // bursts of every source at once, sparse reports, idle stretches and a reset in a burst
  task automatic run(int cycles);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    flipping = 1;
    for (int n = 0; n < cycles; n++) begin
      int mode;
      mode = (n / 64) % 4;
      @(negedge clk);
      if (n == cycles / 2 - 4) flipping = 0;
      if (n == cycles / 2) begin
        rst_n = 1'b0;
        found_valid = '0;
        @(negedge clk);
        rst_n = 1'b1;
        found_total = counted_total;
      end
      if (n == cycles / 2 + 4) flipping = 1;
      case (mode)
        0: found_valid = SOURCES'({$urandom, $urandom});
        1: found_valid = ($urandom_range(3) == 0) ? '1 : '0;
        2: found_valid = ($urandom_range(9) == 0) ? SOURCES'(1) << $urandom_range(SOURCES - 1) : '0;
        default: found_valid = '0;
      endcase
      found_ue = SOURCES'({$urandom, $urandom});
    end
    flipping = 0;
    found_valid = '0;
    repeat (20) @(negedge clk);
    checks++;
    if (fixes != flips || flips < 50) begin
      errors++;
      $error("count probe: %0d fixes for %0d flips of the TMR words", fixes, flips);
    end
    checks++;
    if (counted_total != found_total || carried == 0) begin
      errors++;
      $error("count probe: %0d words counted of %0d found, %0d cycles carried over", counted_total,
             found_total, carried);
    end
  endtask

endmodule

// Error queues of the 9/7 engine and the feature unit, each built twice on the same reports. The
// copies of the second one's voted words are flipped one bit at a time, and its outputs must
// stay those of the first one in every cycle, with one fix per flip.
module edac_errq_probe (
    input logic clk
);
  localparam int D97_SOURCES = 14;
  localparam int FEAT_SOURCES = 7;
  localparam int FEAT_ADDR_W = 4;
  // copy widths with parity: the 9/7 count and lost tally word, then its CE and UE tally word,
  // and the feature queue's count
  localparam int D97_COUNT_W = 2 + 8 + 1;
  localparam int D97_WORD_W = D97_COUNT_W + 2 * 8 + 1;
  localparam int FEAT_WORD_W = 2 + 1;

  logic rst_n = 1'b0;
  logic [D97_SOURCES-1:0] d97_valid = '0;
  logic [D97_SOURCES-1:0] d97_ue = '0;
  logic [6*D97_SOURCES-1:0] d97_mem = '0;
  logic [16*D97_SOURCES-1:0] d97_addr = '0;
  logic d97_unlogged = 1'b0;
  logic [D97_SOURCES-1:0] d97_dropped = '0;
  logic [D97_SOURCES-1:0] d97_dropped_ue = '0;
  logic [FEAT_SOURCES-1:0] feat_valid = '0;
  logic [FEAT_SOURCES-1:0] feat_ue = '0;
  logic [6*FEAT_SOURCES-1:0] feat_mem = '0;
  logic [FEAT_ADDR_W*FEAT_SOURCES-1:0] feat_addr = '0;

  logic [30:0] d97_out[2];
  logic [1:0] d97_fix;
  logic [23:0] feat_out[2];
  logic [1:0] feat_fix;

  int checks = 0;
  int errors = 0;
  int flips = 0;
  int fixes = 0;

  for (genvar k = 0; k < 2; k++) begin : g_twin
    crs_dwt97_errq u_d97 (
        .clk(clk),
        .rst_n(rst_n),
        .report_valid(d97_valid),
        .report_ue(d97_ue),
        .report_mem(d97_mem),
        .report_addr(d97_addr),
        .unlogged(d97_unlogged),
        .dropped(d97_dropped),
        .dropped_ue(d97_dropped_ue),
        .err_valid(d97_out[k][0]),
        .err_ue(d97_out[k][1]),
        .err_mem(d97_out[k][7:2]),
        .err_addr(d97_out[k][23:8]),
        .err_ce_count(d97_out[k][26:24]),
        .err_ue_count(d97_out[k][29:27]),
        .err_lost(d97_out[k][30]),
        .tmr_fix(d97_fix[k])
    );

    crs_feature_errq #(
        .SOURCES(FEAT_SOURCES),
        .ADDR_W (FEAT_ADDR_W)
    ) u_feat (
        .clk(clk),
        .rst_n(rst_n),
        .report_valid(feat_valid),
        .report_ue(feat_ue),
        .report_mem(feat_mem),
        .report_addr(feat_addr),
        .err_valid(feat_out[k][0]),
        .err_ue(feat_out[k][1]),
        .err_mem(feat_out[k][7:2]),
        .err_addr(feat_out[k][23:8]),
        .err_lost(),
        .tmr_fix(feat_fix[k])
    );
  end

  task automatic flip_copy(bit feature, int copy, int bit_index);
    if (feature) begin
      case (copy)
        0: g_twin[1].u_feat.u_count.g_copy[0].u_copy.word_reg[bit_index] ^= 1'b1;
        1: g_twin[1].u_feat.u_count.g_copy[1].u_copy.word_reg[bit_index] ^= 1'b1;
        default: g_twin[1].u_feat.u_count.g_copy[2].u_copy.word_reg[bit_index] ^= 1'b1;
      endcase
    end else if (bit_index < D97_COUNT_W) begin
      case (copy)
        0: g_twin[1].u_d97.u_count_word.g_copy[0].u_copy.word_reg[bit_index] ^= 1'b1;
        1: g_twin[1].u_d97.u_count_word.g_copy[1].u_copy.word_reg[bit_index] ^= 1'b1;
        default: g_twin[1].u_d97.u_count_word.g_copy[2].u_copy.word_reg[bit_index] ^= 1'b1;
      endcase
    end else begin
      int tally_bit = bit_index - D97_COUNT_W;
      case (copy)
        0: g_twin[1].u_d97.u_tally_word.g_copy[0].u_copy.word_reg[tally_bit] ^= 1'b1;
        1: g_twin[1].u_d97.u_tally_word.g_copy[1].u_copy.word_reg[tally_bit] ^= 1'b1;
        default: g_twin[1].u_d97.u_tally_word.g_copy[2].u_copy.word_reg[tally_bit] ^= 1'b1;
      endcase
    end
  endtask

  function automatic logic [30:0] shown(logic [30:0] out);
    return out[0] ? out : (out & 31'h7F00_0001);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      checks += 2;
      // report fields count only with their valid bit, because the queue entries are not reset
      if (shown(d97_out[1]) !== shown(d97_out[0])) begin
        errors++;
        $error("9/7 error queue: %h beside %h after a flip", d97_out[1], d97_out[0]);
      end
      if (shown(31'(feat_out[1])) !== shown(31'(feat_out[0]))) begin
        errors++;
        $error("feature error queue: %h beside %h after a flip", feat_out[1], feat_out[0]);
      end
      if (d97_fix[0] || feat_fix[0]) begin
        errors++;
        $error("fix from an error queue that was not flipped");
      end
      fixes += int'(d97_fix[1]) + int'(feat_fix[1]);
    end
  end

  // Bursts of reports keep the queues and the tallies filled, and a flip comes every 9 cycles
  // on a word that is then often nonzero.
  task automatic run(int cycles);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      bit burst;
      @(negedge clk);
      burst = (n % 40) < 12;
      for (int s = 0; s < D97_SOURCES; s++) begin
        d97_valid[s] = burst && ($urandom_range(99) < 40);
        d97_ue[s] = $urandom_range(1);
        d97_dropped[s] = burst && ($urandom_range(99) < 10);
        d97_dropped_ue[s] = $urandom_range(1);
      end
      d97_mem = {$urandom, $urandom, $urandom};
      d97_addr = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      d97_unlogged = burst && ($urandom_range(1) == 0);
      for (int s = 0; s < FEAT_SOURCES; s++) begin
        feat_valid[s] = burst && ($urandom_range(99) < 30);
        feat_ue[s] = $urandom_range(1);
      end
      feat_mem = {$urandom, $urandom};
      feat_addr = $urandom;
      if (n % 9 == 4) begin
        bit feature = (flips % 3) == 2;
        flip_copy(feature, $urandom_range(2),
                  $urandom_range((feature ? FEAT_WORD_W : D97_WORD_W) - 1));
        flips++;
      end
    end
    d97_valid = '0;
    d97_dropped = '0;
    d97_unlogged = 1'b0;
    feat_valid = '0;
    repeat (80) @(negedge clk);
    checks++;
    if (fixes != flips) begin
      errors++;
      $error("error queues: %0d fixes for %0d flips", fixes, flips);
    end
  endtask

endmodule

module tb_edac;
  logic clk = 1'b0;
  int seed = 1;
  longint cycle_count = 0;
  longint last_progress = 0;
  int stall_cycles = 0;
  int total_checks;
  int total_errors;

  always #5 clk = ~clk;

  edac_codec_probe #(.DATA_W(8)) u_codec8 ();
  edac_codec_probe #(.DATA_W(16)) u_codec16 ();
  edac_codec_probe #(.DATA_W(56)) u_codec56 ();
  edac_codec_probe #(.DATA_W(64)) u_codec64 ();

  edac_count_probe #(.SOURCES(11)) u_count11 (.clk(clk));

  edac_errq_probe u_errq (.clk(clk));

  edac_mem_agent #(
      .DATA_W (16),
      .DEPTH  (40),
      .ADDR_W (6),
      .BACKEND(0),
      .MEM_ID (1)
  ) u_flop_narrow (
      .clk(clk)
  );

  edac_mem_agent #(
      .DATA_W (56),
      .DEPTH  (64),
      .ADDR_W (6),
      .BACKEND(0),
      .MEM_ID (2)
  ) u_flop_wide (
      .clk(clk)
  );

  edac_mem_agent #(
      .DATA_W (56),
      .DEPTH  (2048),
      .ADDR_W (11),
      .BACKEND(1),
      .MEM_ID (3)
  ) u_macro (
      .clk(clk)
  );

  // cycle watchdog on storage activity and codec checks
  always @(posedge clk) begin
    longint progress;
    cycle_count++;
    progress = u_errq.checks + u_flop_narrow.port_ops + u_flop_wide.port_ops + u_macro.port_ops + u_count11.checks +
        u_codec8.checks + u_codec16.checks + u_codec56.checks + u_codec64.checks;
    if (progress != last_progress) begin
      last_progress = progress;
      stall_cycles  = 0;
    end else begin
      stall_cycles++;
      if (stall_cycles > 2000) $fatal(1, "no progress for 2000 cycles at cycle %0d", cycle_count);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    u_codec8.run(16);
    u_codec16.run(16);
    u_codec56.run(6);
    u_codec64.run(6);
    u_count11.run(4000);
    if ($test$plusargs("control")) u_errq.run(6000);

    fork
      u_flop_narrow.run_all(20000);
      u_flop_wide.run_all(20000);
      u_macro.run_all(30000);
    join

    total_checks = u_errq.checks + u_count11.checks + u_codec8.checks + u_codec16.checks + u_codec56.checks + u_codec64.checks +
        u_flop_narrow.checks + u_flop_wide.checks + u_macro.checks;
    total_errors = u_errq.errors + u_count11.errors + u_codec8.errors + u_codec16.errors + u_codec56.errors + u_codec64.errors +
        u_flop_narrow.errors + u_flop_wide.errors + u_macro.errors;
    if (total_errors == 0 && total_checks > 0)
      $display("RESULT tb_edac PASS checks=%0d", total_checks);
    else $display("RESULT tb_edac FAIL errors=%0d", total_errors);
    $finish;
  end

endmodule
