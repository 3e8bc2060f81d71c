`include "crs_defs.vh"

module crs_dwt97_queues #(
    parameter LEVELS   = 5,
    parameter CHANNELS = 16,
    parameter VAL_W    = 26,
    parameter SAMPLE_W = 14,
    parameter QADDR_W  = 6,
    parameter QUEUES   = 2 * (LEVELS - 1),
    parameter SOURCES  = QUEUES + 1
) (
    input clk,
    input rst_n,
    input scrub_en,
    input scrub_tick,

    // level-1 samples
    input                 sample_read,
    input                 sample_write,
    input  [         3:0] sample_channel,
    input  [SAMPLE_W-1:0] sample_wr_data,
    output                sample_rsp_valid,
    output [SAMPLE_W-1:0] sample_rsp_data,

    // level queues
    input  [      LEVELS-1:1] queue_read,
    input  [     QADDR_W-1:0] queue_rd_addr,
    input  [      QUEUES-1:0] queue_write,
    input  [     QADDR_W-1:0] queue_wr_addr,
    input  [       VAL_W-1:0] low,
    output [      QUEUES-1:0] queue_rsp_valid,
    output [QUEUES*VAL_W-1:0] queue_rsp_data,

    // sources of the error queue, the sample array first
    output [   SOURCES-1:0] init_busy,
    output [   SOURCES-1:0] rsp_ue,
    output [   SOURCES-1:0] report_valid,
    output [   SOURCES-1:0] report_ue,
    output [16*SOURCES-1:0] report_addr,
    output [ 6*SOURCES-1:0] report_mem,
    output [   SOURCES-1:0] drop_valid,
    output [   SOURCES-1:0] drop_ue,
    output                  tmr_fix
);

  localparam [5:0] MEM_QUEUE = `CRS_MEM_DWT97 + 6'd5;

  wire                    sample_fix;
  wire [2*(LEVELS-1)-1:0] queue_fix;

  // pair slots of each level queue, from the step rule's deepest queue (4 values at level 2,
  // 6 at levels 3 to 5)
  function integer queue_slots;
    input integer level;
    begin
      queue_slots = (level == 1) ? 2 : 3;
    end
  endfunction

  // level-1 samples waiting for their odd partner
  // verilator lint_off UNUSEDSIGNAL
  // corrections need no action here, the error port reports them, and the sweep is not reported
  wire       sample_rsp_ce;
  wire       sample_scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL
  wire [3:0] sample_err_word;

  crs_ram_secded #(
      .DATA_W (SAMPLE_W),
      .DEPTH  (CHANNELS),
      .ADDR_W (4),
      .BACKEND(0),
      .MEM_ID (MEM_QUEUE)
  ) u_samples (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(1'b0),
      .init_busy(init_busy[0]),
      .rd_valid(sample_read),
      .rd_addr(sample_channel),
      .wr_valid(sample_write),
      .wr_addr(sample_channel),
      .wr_data(sample_wr_data),
      .rsp_valid(sample_rsp_valid),
      .rsp_data(sample_rsp_data),
      .rsp_ce(sample_rsp_ce),
      .rsp_ue(rsp_ue[0]),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .scrub_wrap(sample_scrub_wrap),
      .err_valid(report_valid[0]),
      .err_ue(report_ue[0]),
      .err_addr(sample_err_word),
      .err_drop(drop_valid[0]),
      .err_drop_ue(drop_ue[0]),
      .tmr_fix(sample_fix)
  );

  assign report_addr[0+:16] = {12'd0, sample_err_word};
  assign report_mem[0+:6]   = MEM_QUEUE;

  // lows of levels 2 to 5, an even and an odd bank per level so that a pair is read at once
  genvar level_gen;
  genvar bank_gen;
  generate
    for (level_gen = 1; level_gen < LEVELS; level_gen = level_gen + 1) begin : g_queue
      for (bank_gen = 0; bank_gen < 2; bank_gen = bank_gen + 1) begin : g_bank
        localparam INDEX = 2 * (level_gen - 1) + bank_gen;
        localparam SOURCE = 1 + INDEX;
        localparam WORD_ADDR_W = (level_gen == 1) ? QADDR_W - 1 : QADDR_W;
        // verilator lint_off UNUSEDSIGNAL
        // corrections need no action here, the error port reports them, and the sweep is not reported
        wire rsp_ce;
        wire scrub_wrap;
        // verilator lint_on UNUSEDSIGNAL
        wire [WORD_ADDR_W-1:0] err_word;
        // a slot field flipped past the last slot is dropped here, its check aborts the event next
        localparam integer WORDS = queue_slots(level_gen) * CHANNELS;
        localparam [WORD_ADDR_W:0] WORD_END = WORDS[WORD_ADDR_W:0];
        wire write_in_range = {1'b0, queue_wr_addr[WORD_ADDR_W-1:0]} < WORD_END;

        crs_ram_secded #(
            .DATA_W (VAL_W),
            .DEPTH  (queue_slots(level_gen) * CHANNELS),
            .ADDR_W (WORD_ADDR_W),
            .BACKEND(0),
            .MEM_ID (MEM_QUEUE)
        ) u_ram (
            .clk(clk),
            .rst_n(rst_n),
            .init_start(1'b0),
            .init_busy(init_busy[SOURCE]),
            .rd_valid(queue_read[level_gen]),
            .rd_addr(queue_rd_addr[WORD_ADDR_W-1:0]),
            .wr_valid(queue_write[INDEX] & write_in_range),
            .wr_addr(queue_wr_addr[WORD_ADDR_W-1:0]),
            .wr_data(low),
            .rsp_valid(queue_rsp_valid[INDEX]),
            .rsp_data(queue_rsp_data[INDEX*VAL_W+:VAL_W]),
            .rsp_ce(rsp_ce),
            .rsp_ue(rsp_ue[SOURCE]),
            .scrub_en(scrub_en),
            .scrub_tick(scrub_tick),
            .scrub_wrap(scrub_wrap),
            .err_valid(report_valid[SOURCE]),
            .err_ue(report_ue[SOURCE]),
            .err_addr(err_word),
            .err_drop(drop_valid[SOURCE]),
            .err_drop_ue(drop_ue[SOURCE]),
            .tmr_fix(queue_fix[2*(level_gen-1)+bank_gen])
        );

        // queue words are logged as level, bank and word
        assign report_addr[SOURCE*16+:16] = {
          6'd0, level_gen[2:0] + 3'd1, bank_gen[0], {QADDR_W - WORD_ADDR_W{1'b0}}, err_word
        };
        assign report_mem[SOURCE*6+:6] = MEM_QUEUE;
      end
    end
  endgenerate

  assign tmr_fix = sample_fix | (|queue_fix);

endmodule
