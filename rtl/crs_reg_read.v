module crs_reg_read #(
    parameter CFG_WORDS  = 20,
    parameter COUNTERS   = 15,
    parameter IRQ_CAUSES = 14
) (
    input clk,
    input rst_n,

    // reads of the slave
    input             rd_first,
    input      [17:2] rd_addr,
    input             rd_bank_op,
    output            log_rd_valid,
    output reg        rd_done,
    output reg        rd_error,
    output reg [31:0] rd_data,

    // bank window and error log responses
    input        rd_bank_finish,
    input [31:0] bank_rd_data,
    input        bank_rd_ue,
    input        log_rsp_valid,
    input [31:0] log_rsp_data,
    input        log_rsp_ue,

    // register values
    input [           1:0] instance_id,
    input [           2:0] ctrl_value,
    input [           1:0] commit_value,
    input [           7:0] generation_value,
    input                  rd_active,
    input [           1:0] slot_valid,
    input                  init_done_value,
    input [          15:0] scrub_value,
    input [IRQ_CAUSES-1:0] irq_status_value,
    input [IRQ_CAUSES-1:0] irq_enable_value,
    input [          47:0] time_now,
    input [          31:0] time_load_lo_value,
    input [          15:0] time_load_hi_value,
    input [          31:0] desc_base,
    input [           3:0] desc_count,
    input [          15:0] desc_prod,
    input [          15:0] desc_cons,
    input [          31:0] pay_base,
    input [          15:0] pay_pages,
    input [          31:0] pay_prod,
    input [          31:0] pay_cons,
    input [           4:0] log_count,
    input                  log_overflow,
    input [          31:0] axi_err_addr_value,
    input [           2:0] axi_err_info_value,
    input [           1:0] bank_init_busy,
    input [           1:0] bad_value,
    input [           3:0] use_count,
    input [          31:0] bank_id,
    input [          23:0] bank_size,

    // configuration and counter windows
    input [32*CFG_WORDS-1:0] shadow_words,
    input [32*CFG_WORDS-1:0] active_words,
    input [ 32*COUNTERS-1:0] counters,

    // correction of the log read wait
    output fix
);

  // word indices of the register block (byte address bits 8:2)
  localparam [6:0] REG_ID = 7'h00;
  localparam [6:0] REG_INSTANCE = 7'h01;
  localparam [6:0] REG_CTRL = 7'h02;
  localparam [6:0] REG_COMMIT = 7'h03;
  localparam [6:0] REG_CMD = 7'h04;
  localparam [6:0] REG_STATUS = 7'h05;
  localparam [6:0] REG_SCRUB_INTERVAL = 7'h06;
  localparam [6:0] REG_IRQ_STATUS = 7'h08;
  localparam [6:0] REG_IRQ_ENABLE = 7'h09;
  localparam [6:0] REG_TIME_LO = 7'h0C;
  localparam [6:0] REG_TIME_HI = 7'h0D;
  localparam [6:0] REG_TIME_LOAD_LO = 7'h0E;
  localparam [6:0] REG_TIME_LOAD_HI = 7'h0F;
  localparam [6:0] REG_SHADOW = 7'h10;
  localparam [6:0] REG_DESC_BASE = 7'h28;
  localparam [6:0] REG_DESC_COUNT = 7'h29;
  localparam [6:0] REG_DESC_PROD = 7'h2A;
  localparam [6:0] REG_DESC_CONS = 7'h2B;
  localparam [6:0] REG_PAY_BASE = 7'h2C;
  localparam [6:0] REG_PAY_PAGES = 7'h2D;
  localparam [6:0] REG_PAY_PROD = 7'h2E;
  localparam [6:0] REG_PAY_CONS = 7'h2F;
  localparam [6:0] REG_COUNTER = 7'h30;
  localparam [6:0] REG_ERRLOG_STATUS = 7'h40;
  localparam [6:0] REG_ERRLOG_ENTRY = 7'h41;
  localparam [6:0] REG_AXI_ERR_ADDR = 7'h44;
  localparam [6:0] REG_AXI_ERR_INFO = 7'h45;
  localparam [6:0] REG_ACTIVE = 7'h50;
  localparam [6:0] REG_BANK0_STATE = 7'h70;
  localparam [6:0] REG_BANK0_ID = 7'h71;
  localparam [6:0] REG_BANK0_SIZE = 7'h72;
  localparam [6:0] REG_BANK1_STATE = 7'h74;
  localparam [6:0] REG_BANK1_ID = 7'h75;
  localparam [6:0] REG_BANK1_SIZE = 7'h76;

  localparam [31:0] BLOCK_ID = 32'h43525301;

  // configuration set from 0x040, word 7 is a hole
  localparam CFG_HOLE = 7;

  wire           rd_reg_space;
  wire    [ 6:0] rd_word;
  reg            rd_known;
  reg     [31:0] rd_reg_data;
  reg            window_known;
  reg     [31:0] window_data;
  wire           rd_log_wait;
  reg     [15:0] time_hi_reg;

  wire    [31:0] shadow_value   [0:CFG_WORDS-1];
  wire    [31:0] active_value   [0:CFG_WORDS-1];
  wire    [31:0] counter_value  [ 0:COUNTERS-1];
  wire    [15:0] bank_id_value  [          0:1];
  wire    [11:0] bank_size_value[          0:1];

  integer        k;
  genvar i;

  assign rd_reg_space = (rd_addr[17:9] == 9'd0);
  assign rd_word = rd_addr[8:2];

  generate
    for (i = 0; i < CFG_WORDS; i = i + 1) begin : g_cfg_value
      assign shadow_value[i] = shadow_words[32*i+:32];
      assign active_value[i] = active_words[32*i+:32];
    end

    for (i = 0; i < COUNTERS; i = i + 1) begin : g_counter_value
      assign counter_value[i] = counters[32*i+:32];
    end

    for (i = 0; i < 2; i = i + 1) begin : g_bank_value
      assign bank_id_value[i]   = bank_id[16*i+:16];
      assign bank_size_value[i] = bank_size[12*i+:12];
    end
  endgenerate

  // error log read in flight, a lost wait would hold the read path for good
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_log_wait (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data((rd_log_wait & ~log_rsp_valid) | log_rd_valid),
      .value(rd_log_wait),
      .fix(fix)
  );

  // read decode
  wire rd_is_log = rd_reg_space & (rd_word == REG_ERRLOG_ENTRY);
  assign log_rd_valid = rd_first & rd_is_log & (log_count != 5'd0);

  always @(*) begin
    rd_known = 1'b1;
    rd_reg_data = 32'd0;
    case (rd_word)
      REG_ID: rd_reg_data = BLOCK_ID;
      REG_INSTANCE: rd_reg_data = {30'd0, instance_id};
      REG_CTRL: rd_reg_data = {29'd0, ctrl_value};
      REG_COMMIT: rd_reg_data = {30'd0, commit_value};
      REG_CMD: rd_reg_data = 32'd0;
      REG_STATUS:
      rd_reg_data = {
        16'd0, generation_value, 3'd0, rd_active, slot_valid, commit_value[0], init_done_value
      };
      REG_SCRUB_INTERVAL: rd_reg_data = {16'd0, scrub_value};
      REG_IRQ_STATUS: rd_reg_data = {{(32 - IRQ_CAUSES) {1'b0}}, irq_status_value};
      REG_IRQ_ENABLE: rd_reg_data = {{(32 - IRQ_CAUSES) {1'b0}}, irq_enable_value};
      REG_TIME_LO: rd_reg_data = time_now[31:0];
      REG_TIME_HI: rd_reg_data = {16'd0, time_hi_reg};
      REG_TIME_LOAD_LO: rd_reg_data = time_load_lo_value;
      REG_TIME_LOAD_HI: rd_reg_data = {16'd0, time_load_hi_value};
      REG_DESC_BASE: rd_reg_data = desc_base;
      REG_DESC_COUNT: rd_reg_data = {28'd0, desc_count};
      REG_DESC_PROD: rd_reg_data = {16'd0, desc_prod};
      REG_DESC_CONS: rd_reg_data = {16'd0, desc_cons};
      REG_PAY_BASE: rd_reg_data = pay_base;
      REG_PAY_PAGES: rd_reg_data = {16'd0, pay_pages};
      REG_PAY_PROD: rd_reg_data = pay_prod;
      REG_PAY_CONS: rd_reg_data = pay_cons;
      REG_ERRLOG_STATUS: rd_reg_data = {23'd0, log_overflow, 3'd0, log_count};
      REG_ERRLOG_ENTRY: rd_reg_data = 32'd0;
      REG_AXI_ERR_ADDR: rd_reg_data = axi_err_addr_value;
      REG_AXI_ERR_INFO: rd_reg_data = {29'd0, axi_err_info_value};
      REG_BANK0_STATE, REG_BANK1_STATE:
      rd_reg_data = {
        22'd0, bank_init_busy[rd_word[2]], bad_value[rd_word[2]], 6'd0, use_count[2*rd_word[2]+:2]
      };
      REG_BANK0_ID, REG_BANK1_ID: rd_reg_data = {16'd0, bank_id_value[rd_word[2]]};
      REG_BANK0_SIZE, REG_BANK1_SIZE: rd_reg_data = {20'd0, bank_size_value[rd_word[2]]};
      default: begin
        rd_known = window_known;
        rd_reg_data = window_data;
      end
    endcase
  end

  // The configuration and counter windows are read through an OR of the exclusive word matches,
  // not through a chain of priorities. Every array is read at a constant index, so a hole never
  // reads past an array's end.
  always @(*) begin
    window_known = 1'b0;
    window_data  = 32'd0;
    for (k = 0; k < CFG_WORDS; k = k + 1) begin
      if (k != CFG_HOLE) begin
        window_known = window_known | (rd_word == REG_SHADOW + k[6:0]) |
            (rd_word == REG_ACTIVE + k[6:0]);
        window_data = window_data | (shadow_value[k] & {32{rd_word == REG_SHADOW + k[6:0]}}) |
            (active_value[k] & {32{rd_word == REG_ACTIVE + k[6:0]}});
      end
    end
    for (k = 0; k < COUNTERS; k = k + 1) begin
      window_known = window_known | (rd_word == REG_COUNTER + k[6:0]);
      window_data  = window_data | (counter_value[k] & {32{rd_word == REG_COUNTER + k[6:0]}});
    end
  end

  always @(*) begin
    rd_done  = rd_first & ~rd_bank_op & ~log_rd_valid;
    rd_error = ~(rd_reg_space & rd_known);
    rd_data  = rd_reg_data;
    if (rd_bank_finish) begin
      rd_done  = 1'b1;
      rd_error = bank_rd_ue;
      rd_data  = bank_rd_data;
    end
    if (rd_log_wait && log_rsp_valid) begin
      rd_done  = 1'b1;
      rd_error = log_rsp_ue;
      rd_data  = log_rsp_data;
    end
  end

  // time_hi latch
  always @(posedge clk) begin
    if (!rst_n) begin
      time_hi_reg <= 16'd0;
    end else if (rd_first && rd_reg_space && rd_word == REG_TIME_LO) begin
      time_hi_reg <= time_now[47:32];
    end
  end

endmodule
