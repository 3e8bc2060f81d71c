module crs_ram_secded #(
    parameter DATA_W  = 56,
    parameter DEPTH   = 2048,
    parameter ADDR_W  = 11,
    parameter BACKEND = 1,
    // 1 for a memory whose user writes back what it reads, which needs a checked response
    parameter RECHECK = 0,
    // verilator lint_off UNUSEDPARAM
    // names the memory to the bound checker and the testbench, the error port does not carry it
    parameter MEM_ID  = 0
    // verilator lint_on UNUSEDPARAM
) (
    input               clk,
    input               rst_n,
    input               init_start,
    output              init_busy,
    input               rd_valid,
    input  [ADDR_W-1:0] rd_addr,
    input               wr_valid,
    input  [ADDR_W-1:0] wr_addr,
    input  [DATA_W-1:0] wr_data,
    output              rsp_valid,
    output [DATA_W-1:0] rsp_data,
    output              rsp_ce,
    output              rsp_ue,
    input               scrub_en,
    input               scrub_tick,
    output              scrub_wrap,
    output              err_valid,
    output              err_ue,
    output [ADDR_W-1:0] err_addr,
    output              err_drop,
    output              err_drop_ue,
    output              tmr_fix
);

  // same width rule as crs_secded_enc
  function integer check_width;
    input integer data_width;
    integer r;
    integer value;
    integer bit_index;
    integer weight;
    integer count;
    begin
      check_width = 0;
      for (r = 3; r <= 12; r = r + 1) begin
        if (check_width == 0) begin
          count = 0;
          for (value = 0; value < (1 << r); value = value + 1) begin
            weight = 0;
            for (bit_index = 0; bit_index < r; bit_index = bit_index + 1) begin
              weight = weight + ((value >> bit_index) & 1);
            end
            if (weight == 3 || weight == 5) count = count + 1;
          end
          if (count > data_width) check_width = r;
        end
      end
    end
  endfunction

  localparam CHECK_W = check_width(DATA_W);
  localparam CODE_W = DATA_W + CHECK_W;

  // A syndrome of weight one names a flipped check bit, which is put right. Any other syndrome
  // leaves the stored check bits, which hold for the corrected data.
  function [CHECK_W-1:0] corrected_check;
    input [CHECK_W-1:0] stored;
    input [CHECK_W-1:0] syndrome;
    begin
      if (syndrome != {CHECK_W{1'b0}} && (syndrome & (syndrome - 1'b1)) == {CHECK_W{1'b0}})
        corrected_check = stored ^ syndrome;
      else corrected_check = stored;
    end
  endfunction

  localparam FLOP_BITS_MAX = 4096;
  localparam MACRO_WORDS = 2048;
  localparam MACRO_ADDR_W = 11;
  localparam MACRO_W = 64;
  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH[ADDR_W-1:0] - 1'b1;

  // Verilog-2005 has no elaboration error, so an illegal size instantiates a module that does not
  // exist and stops every tool at elaboration
  generate
    if (BACKEND == 0 && DEPTH * CODE_W > FLOP_BITS_MAX) begin : g_flop_too_large
      crs_ram_secded_flop_array_over_4096_bits u_refused ();
    end
    if (BACKEND == 1 && (DATA_W != 56 || DEPTH > MACRO_WORDS)) begin : g_macro_misfit
      crs_ram_secded_macro_takes_56_bit_data_and_2048_words u_refused ();
    end
  endgenerate

  // control state, voted values of the TMR words below
  wire               init_busy_reg;
  wire [ ADDR_W-1:0] init_addr_reg;
  reg                init_busy_next;
  reg  [ ADDR_W-1:0] init_addr_next;
  wire               init_fix;
  wire               scrub_fix;
  wire               user_wb_fix;

  // read stages, control fields voted
  wire               s1_valid_reg;
  wire               s1_user_reg;
  wire               s1_fresh_reg;
  wire [ ADDR_W-1:0] s1_addr_reg;
  wire               s1_fix;

  wire               s2_user_reg;
  wire               s2_fresh_reg;
  wire               s2_ce_reg;
  wire               s2_ue_reg;
  wire [ ADDR_W-1:0] s2_addr_reg;
  reg  [ DATA_W-1:0] s2_data_reg;
  reg  [CHECK_W-1:0] s2_check_reg;
  wire               s2_fix;
  wire               s2_ce_fix;
  wire               s2_ue_fix;
  wire               scrub_stage_fix;

  wire               scrub_read;
  // verilator lint_off UNUSEDSIGNAL
  // looked at by the bound checker only
  wire               scrub_rescan;
  // verilator lint_on UNUSEDSIGNAL
  wire [ ADDR_W-1:0] scrub_addr;
  wire               wb_write;
  wire [ ADDR_W-1:0] wb_addr;
  wire [ CODE_W-1:0] wb_code;
  wire               scrub_ready;
  // corrections for the scrubber's register
  wire               fix_valid;
  wire               fix_scrub;
  wire [ ADDR_W-1:0] fix_addr;
  wire [ CODE_W-1:0] fix_code;
  // verilator lint_off UNUSEDSIGNAL
  // looked at by the bound checker only
  wire               mark_set;
  // verilator lint_on UNUSEDSIGNAL
  wire               read_report;
  wire               read_fix;

  // write-back register for user read corrections
  wire               user_wb_write;
  // verilator lint_off UNUSEDSIGNAL
  // looked at by the bound checker only
  wire [ ADDR_W-1:0] user_wb_addr;
  wire               user_wb_free;
  // verilator lint_on UNUSEDSIGNAL

  wire               ram_rd_en;
  wire [ ADDR_W-1:0] ram_rd_addr;
  wire               ram_wr_en;
  wire [ ADDR_W-1:0] ram_wr_addr;
  wire [ DATA_W-1:0] ram_wr_data;
  wire [ CODE_W-1:0] ram_wr_code;
  wire [ CODE_W-1:0] ram_rd_code;

  wire [ DATA_W-1:0] dec_data;
  wire [CHECK_W-1:0] dec_check;
  wire               dec_ce;
  wire               dec_ue;
  wire [CHECK_W-1:0] dec_syndrome;

  // init sweep
  always @(*) begin
    init_busy_next = init_busy_reg;
    init_addr_next = init_addr_reg;
    if (init_start) begin
      init_busy_next = 1'b1;
      init_addr_next = {ADDR_W{1'b0}};
    end else if (init_busy_reg) begin
      init_busy_next = (init_addr_reg != LAST_ADDR);
      init_addr_next = (init_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : init_addr_reg + 1'b1;
    end
  end

  // a flipped busy bit would write the all-zero codeword over the memory and drop user writes
  crs_tmr_word #(
      .WIDTH(ADDR_W + 1),
      .RESET({1'b1, {ADDR_W{1'b0}}})
  ) u_init_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({init_busy_next, init_addr_next}),
      .value({init_busy_reg, init_addr_reg}),
      .fix(init_fix)
  );

  assign init_busy = init_busy_reg;

  // scrub engine
  crs_scrub #(
      .CODE_W(CODE_W),
      .DEPTH(DEPTH),
      .ADDR_W(ADDR_W),
      .SINGLE_PORT(BACKEND == 1)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .init_busy(init_busy_reg),
      .read_ready(scrub_ready),
      .rd_valid(rd_valid),
      .port_taken(user_wb_write),
      .wr_valid(wr_valid),
      .wr_addr(wr_addr),
      .scrub_read(scrub_read),
      .scrub_rescan(scrub_rescan),
      .scrub_addr(scrub_addr),
      .scrub_wrap(scrub_wrap),
      .fix_valid(fix_valid),
      .fix_scrub(fix_scrub),
      .fix_addr(fix_addr),
      .fix_code(fix_code),
      .wb_write(wb_write),
      .wb_addr(wb_addr),
      .wb_code(wb_code),
      .mark_set(mark_set),
      .tmr_fix(scrub_fix)
  );

  crs_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(ram_wr_data),
      .code(ram_wr_code)
  );

  // storage
  generate
    if (BACKEND == 0) begin : g_flop
      wire [ CODE_W-1:0] scrub_code;
      wire [ DATA_W-1:0] scrub_dec_data;
      wire [CHECK_W-1:0] scrub_dec_check;
      wire               scrub_dec_ce;
      wire               scrub_dec_ue;
      wire [CHECK_W-1:0] scrub_dec_syndrome;
      wire               sc1_valid_reg;
      wire               sc1_fresh_reg;
      wire [ ADDR_W-1:0] sc1_addr_reg;
      wire               sc1_word_fix;
      wire               sc2_ce_reg;
      wire               sc2_ue_reg;
      wire               sc2_fresh_reg;
      wire [ ADDR_W-1:0] sc2_addr_reg;
      reg  [ DATA_W-1:0] sc2_data_reg;
      reg  [CHECK_W-1:0] sc2_check_reg;
      wire               sc2_word_fix;
      wire               sc2_ce_fix;
      wire               sc2_ue_fix;
      wire               sc2_report;
      wire               sc2_fix;
      wire               user_wb_valid_reg;
      wire [ ADDR_W-1:0] user_wb_addr_reg;
      reg  [ CODE_W-1:0] user_wb_code_reg;
      wire               user_wb_cancel;

      // port selection, init and users never overlap, and write-backs have a port of their own
      assign ram_wr_en   = init_busy_reg | wr_valid;
      assign ram_wr_addr = init_busy_reg ? init_addr_reg : wr_addr;
      assign ram_wr_data = init_busy_reg ? {DATA_W{1'b0}} : wr_data;
      assign ram_rd_en   = rd_valid;
      assign ram_rd_addr = rd_addr;

      crs_ram_flop #(
          .WIDTH (CODE_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk(clk),
          .rd_en(ram_rd_en),
          .rd_addr(ram_rd_addr),
          .rd_data(ram_rd_code),
          .scrub_rd_en(scrub_read),
          .scrub_rd_addr(scrub_addr),
          .scrub_rd_data(scrub_code),
          .wr_en(ram_wr_en),
          .wr_addr(ram_wr_addr),
          .wr_data(ram_wr_code),
          .wb_en(wb_write),
          .wb_addr(wb_addr),
          .wb_data(wb_code),
          .user_wb_en(user_wb_write),
          .user_wb_addr(user_wb_addr_reg),
          .user_wb_data(user_wb_code_reg)
      );

      crs_secded_dec #(
          .DATA_W(DATA_W)
      ) u_scrub_dec (
          .code(scrub_code),
          .data(scrub_dec_data),
          .ce(scrub_dec_ce),
          .ue(scrub_dec_ue),
          .syndrome(scrub_dec_syndrome)
      );

      assign scrub_dec_check = corrected_check(scrub_code[CODE_W-1:DATA_W], scrub_dec_syndrome);

      // Scrub reads run beside the users and never wait. A scrub report that meets a read report
      // is dropped from the log and given on err_drop instead, so the unit still counts it.
      assign sc2_fix = sc2_ce_reg & sc2_fresh_reg & ~(wr_valid & (wr_addr == sc2_addr_reg));
      assign scrub_ready = 1'b1;

      // scrub read stages
      crs_tmr_word #(
          .WIDTH(ADDR_W + 2),
          .RESET({(ADDR_W + 2) {1'b0}})
      ) u_sc1_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data({scrub_read, ~(wr_valid & (wr_addr == scrub_addr)), scrub_addr}),
          .value({sc1_valid_reg, sc1_fresh_reg, sc1_addr_reg}),
          .fix(sc1_word_fix)
      );

      crs_tmr_word #(
          .WIDTH(ADDR_W + 1),
          .RESET({(ADDR_W + 1) {1'b0}})
      ) u_sc2_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data({sc1_fresh_reg & ~(wr_valid & (wr_addr == sc1_addr_reg)), sc1_addr_reg}),
          .value({sc2_fresh_reg, sc2_addr_reg}),
          .fix(sc2_word_fix)
      );

      // flags in words of their own, as in the read stages
      crs_tmr_word #(
          .WIDTH(1),
          .RESET(1'b0)
      ) u_sc2_ce_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(sc1_valid_reg & scrub_dec_ce),
          .value(sc2_ce_reg),
          .fix(sc2_ce_fix)
      );

      crs_tmr_word #(
          .WIDTH(1),
          .RESET(1'b0)
      ) u_sc2_ue_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(sc1_valid_reg & scrub_dec_ue),
          .value(sc2_ue_reg),
          .fix(sc2_ue_fix)
      );

      always @(posedge clk) begin
        sc2_data_reg  <= scrub_dec_data;
        sc2_check_reg <= scrub_dec_check;
      end

      assign sc2_report = sc2_ce_reg | sc2_ue_reg;
      assign scrub_stage_fix = sc1_word_fix | sc2_word_fix | sc2_ce_fix | sc2_ue_fix;

      // scrub corrections go to the scrubber's entry
      assign fix_valid = sc2_fix;
      assign fix_scrub = 1'b1;
      assign fix_addr = sc2_addr_reg;
      assign fix_code = {sc2_check_reg, sc2_data_reg};

      // User read corrections have an entry and a write-back port of their own, so that one that
      // comes beside a scrub correction is kept. Each entry is written in the next cycle.
      assign user_wb_cancel = wr_valid & (wr_addr == user_wb_addr_reg);
      assign user_wb_write = user_wb_valid_reg & ~init_busy_reg & ~user_wb_cancel;
      assign user_wb_addr = user_wb_addr_reg;
      assign user_wb_free = ~user_wb_valid_reg | user_wb_write | user_wb_cancel;

      crs_tmr_word #(
          .WIDTH(ADDR_W + 1),
          .RESET({(ADDR_W + 1) {1'b0}})
      ) u_user_wb_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data({read_fix & ~init_busy_reg, read_fix ? s2_addr_reg : user_wb_addr_reg}),
          .value({user_wb_valid_reg, user_wb_addr_reg}),
          .fix(user_wb_fix)
      );

      always @(posedge clk) begin
        if (read_fix) user_wb_code_reg <= {s2_check_reg, s2_data_reg};
      end

      assign err_valid = read_report | sc2_report;
      assign err_ue = read_report ? s2_ue_reg : sc2_ue_reg;
      assign err_addr = read_report ? s2_addr_reg : sc2_addr_reg;
      assign err_drop = read_report & sc2_report;
      assign err_drop_ue = read_report & sc2_ue_reg;
    end else begin : g_macro
      wire [      ADDR_W-1:0] port_addr = ram_wr_en ? ram_wr_addr : ram_rd_addr;
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [     MACRO_W-1:0] macro_rdata;
      wire                    user_wb_valid_reg;
      wire [      ADDR_W-1:0] user_wb_addr_reg;
      reg                     user_wb_valid_next;
      reg  [      CODE_W-1:0] user_wb_code_reg;
      wire [      CODE_W-1:0] port_code;
      wire                    user_fix;
      wire                    user_wb_cancel;
      wire                    user_wb_take;

      // port selection, init and users never overlap, and a user read's correction goes back first
      assign ram_wr_en = init_busy_reg | wr_valid | user_wb_write | wb_write;
      assign ram_wr_addr = init_busy_reg ? init_addr_reg :
          wr_valid ? wr_addr : user_wb_write ? user_wb_addr_reg : wb_addr;
      assign ram_wr_data = wr_data;
      assign port_code = init_busy_reg ? {CODE_W{1'b0}} :
          wr_valid ? ram_wr_code : user_wb_write ? user_wb_code_reg : wb_code;

      if (ADDR_W < MACRO_ADDR_W) begin : g_pad
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, port_addr};
      end else begin : g_full
        assign macro_addr = port_addr[MACRO_ADDR_W-1:0];
      end

      crs_ram_sp u_ram (
          .clk(clk),
          .ce(ram_rd_en | ram_wr_en),
          .we(ram_wr_en),
          .addr(macro_addr),
          .wdata(port_code),
          .rdata(macro_rdata)
      );

      assign ram_rd_en = rd_valid | scrub_read;
      assign ram_rd_addr = rd_valid ? rd_addr : scrub_addr;
      assign ram_rd_code = macro_rdata[CODE_W-1:0];

      // Scrub reads share the port and the read stages. A scrub read waits for a cycle after one
      // without a read and without a correction, so that no correction can take the scrubber's
      // register before its own arrives two cycles later. The registered terms keep the decoder out
      // of the port's address path.
      assign scrub_ready = ~s1_valid_reg & ~read_fix;

      // User read corrections have an entry of their own, written back in a cycle without a user
      // access. One that finds it held by another word goes on to the scrubber's register.
      assign user_fix = read_fix & s2_user_reg;
      assign user_wb_cancel = wr_valid & (wr_addr == user_wb_addr_reg);
      assign user_wb_write = user_wb_valid_reg & ~init_busy_reg & ~rd_valid & ~wr_valid;
      assign user_wb_addr = user_wb_addr_reg;
      assign user_wb_free = ~user_wb_valid_reg | user_wb_write | user_wb_cancel;
      assign user_wb_take = user_fix & user_wb_free;

      always @(*) begin
        user_wb_valid_next = user_wb_valid_reg;
        if (init_busy_reg) user_wb_valid_next = 1'b0;
        else if (user_wb_take) user_wb_valid_next = 1'b1;
        else if (user_wb_free) user_wb_valid_next = 1'b0;
      end

      crs_tmr_word #(
          .WIDTH(ADDR_W + 1),
          .RESET({(ADDR_W + 1) {1'b0}})
      ) u_user_wb_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data({user_wb_valid_next, user_wb_take ? s2_addr_reg : user_wb_addr_reg}),
          .value({user_wb_valid_reg, user_wb_addr_reg}),
          .fix(user_wb_fix)
      );

      // the held codeword keeps its check bits, so a flip here is written as a correctable word
      always @(posedge clk) begin
        if (user_wb_take) user_wb_code_reg <= {s2_check_reg, s2_data_reg};
      end

      assign fix_valid = read_fix & ~user_wb_take & ~(user_fix & (s2_addr_reg == user_wb_addr_reg));
      assign fix_scrub = ~s2_user_reg;
      assign fix_addr = s2_addr_reg;
      assign fix_code = {s2_check_reg, s2_data_reg};
      assign err_valid = read_report;
      assign err_ue = s2_ue_reg;
      assign err_addr = s2_addr_reg;
      // one read a cycle, so one report a cycle
      assign err_drop = 1'b0;
      assign err_drop_ue = 1'b0;
      assign scrub_stage_fix = 1'b0;
    end
  endgenerate

  // read pipeline, raw word in stage 1 and decoded word in stage 2
  crs_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code(ram_rd_code),
      .data(dec_data),
      .ce(dec_ce),
      .ue(dec_ue),
      .syndrome(dec_syndrome)
  );

  assign dec_check = corrected_check(ram_rd_code[CODE_W-1:DATA_W], dec_syndrome);

  // A flipped stage field would lose or add a response or a report, or write a correction to
  // another word, so the fields are TMR words written every cycle. An idle cycle writes zeros,
  // because the address of an idle port can come from registers without reset.
  crs_tmr_word #(
      .WIDTH(ADDR_W + 3),
      .RESET({(ADDR_W + 3) {1'b0}})
  ) u_s1_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({ADDR_W + 3{ram_rd_en}} & {1'b1, rd_valid, ~(wr_valid & (wr_addr == ram_rd_addr)), ram_rd_addr}),
      .value({s1_valid_reg, s1_user_reg, s1_fresh_reg, s1_addr_reg}),
      .fix(s1_fix)
  );

  crs_tmr_word #(
      .WIDTH(ADDR_W + 2),
      .RESET({(ADDR_W + 2) {1'b0}})
  ) u_s2_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        s1_valid_reg & s1_user_reg,
        s1_fresh_reg & ~(wr_valid & (wr_addr == s1_addr_reg)),
        s1_addr_reg
      }),
      .value({s2_user_reg, s2_fresh_reg, s2_addr_reg}),
      .fix(s2_fix)
  );

  // the flags have words of their own, so that no parity tree follows the decoder
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_s2_ce_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(s1_valid_reg & dec_ce),
      .value(s2_ce_reg),
      .fix(s2_ce_fix)
  );

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_s2_ue_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(s1_valid_reg & dec_ue),
      .value(s2_ue_reg),
      .fix(s2_ue_fix)
  );

  always @(posedge clk) begin
    s2_data_reg  <= dec_data;
    s2_check_reg <= dec_check;
  end

  // A correction goes back only if no functional write reached the word since it was read. The
  // CE flag is set only for a read in the stage, so it stands for the stage's valid bit.
  assign read_report = s2_ce_reg | s2_ue_reg;
  assign read_fix = s2_ce_reg & s2_fresh_reg & ~(wr_valid & (wr_addr == s2_addr_reg));

  assign tmr_fix = init_fix | scrub_fix | user_wb_fix | s1_fix | s2_fix | s2_ce_fix | s2_ue_fix |
      scrub_stage_fix;

  assign rsp_valid = s2_user_reg;

  // A state array's user writes back what it reads, so a flip of the stage would live on with good
  // check bits. Such an array holds the decoded word in three kept copies and gives their vote, which
  // keeps a second decoder off the response path. An outvoted copy is not counted.
  generate
    if (RECHECK != 0) begin : g_recheck
      localparam COPIES = 3;

      wire [DATA_W-1:0] copy_word[0:COPIES-1];
      genvar copy;

      for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_rsp_copy
        crs_copy_reg #(
            .WIDTH(DATA_W)
        ) u_word (
            .clk(clk),
            .load_word(dec_data),
            .word(copy_word[copy])
        );
      end

      assign rsp_data = (copy_word[0] & copy_word[1]) | (copy_word[0] & copy_word[2]) |
          (copy_word[1] & copy_word[2]);
    end else begin : g_plain
      assign rsp_data = s2_data_reg;
    end
  endgenerate

  assign rsp_ce = s2_user_reg & s2_ce_reg;
  assign rsp_ue = s2_user_reg & s2_ue_reg;

endmodule
