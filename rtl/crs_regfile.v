`include "crs_defs.vh"

module crs_regfile #(
    parameter ERR_PORTS = 9,
    parameter FIX_PORTS = 8
) (
    input clk,
    input rst_n,
    input [1:0] instance_id,

    // axi4-lite slave
    input         s_axil_awvalid,
    output        s_axil_awready,
    input  [17:0] s_axil_awaddr,
    input  [ 2:0] s_axil_awprot,
    input         s_axil_wvalid,
    output        s_axil_wready,
    input  [31:0] s_axil_wdata,
    input  [ 3:0] s_axil_wstrb,
    output        s_axil_bvalid,
    input         s_axil_bready,
    output [ 1:0] s_axil_bresp,
    input         s_axil_arvalid,
    output        s_axil_arready,
    input  [17:0] s_axil_araddr,
    input  [ 2:0] s_axil_arprot,
    output        s_axil_rvalid,
    input         s_axil_rready,
    output [31:0] s_axil_rdata,
    output [ 1:0] s_axil_rresp,
    output        irq,

    // active configuration
    output [     11:0] cfg_w,
    output [     10:0] cfg_p,
    output [     15:0] cfg_holdoff,
    output [      4:0] cfg_coinc_count,
    output [     15:0] cfg_coinc_window,
    output [      3:0] cfg_hp_shift,
    output [      3:0] cfg_ms_shift,
    output [     31:0] cfg_ms_min,
    output [     23:0] cfg_watchdog,
    output             cfg_bank_sel,
    output [     23:0] cfg_lowconf,
    output [16*12-1:0] cfg_gain,
    output [ 16*8-1:0] cfg_thresh,
    output [      7:0] cfg_generation,
    output             cfg_apply,
    output             cfg_commit,
    input              boundary,
    output [      3:0] shadow_hp_shift,
    output [      3:0] shadow_ms_shift,
    output [     31:0] shadow_ms_min,
    output [16*12-1:0] shadow_gain,
    output             shadow_write,

    // control
    output ctrl_trig_en,
    output ctrl_ring_en,
    output scrub_en,
    output scrub_tick,

    // rings
    output [31:0] desc_base,
    output [ 3:0] desc_count,
    output [15:0] desc_cons,
    output [31:0] pay_base,
    output [15:0] pay_pages,
    output [31:0] pay_cons,
    input  [15:0] desc_prod,
    input  [31:0] pay_prod,
    input         ring_busy,
    input         axi_err_valid,
    input  [31:0] axi_err_addr,
    input  [ 2:0] axi_err_info,

    // time
    output [47:0] time_load,
    input  [47:0] time_now,
    input         time_late,

    // status
    input                     ring_init_busy,
    input                     rd_active,
    input [2*`CRS_SLOT_W-1:0] slot_info,

    // counters
    input         cnt_trigger,
    input         cnt_record,
    input         cnt_drop_slot,
    input         cnt_drop_desc,
    input         cnt_drop_desc_err,
    input         cnt_retrigger,
    input         cnt_frame_error,
    input         cnt_watchdog,
    input         cnt_truncated,
    input         cnt_payload_err,
    input         cnt_cand_expired,
    output [31:0] triggers_count,
    output        cnt_clear,

    // corrections of other units' tmr words
    input [FIX_PORTS-1:0] tmr_fix,

    // error reports
    input [   ERR_PORTS-1:0] err_valid,
    input [   ERR_PORTS-1:0] err_ue,
    input [ 6*ERR_PORTS-1:0] err_mem,
    input [16*ERR_PORTS-1:0] err_addr,
    input [ 3*ERR_PORTS-1:0] err_ce_count,
    input [ 3*ERR_PORTS-1:0] err_ue_count,
    input [   ERR_PORTS-1:0] err_lost,

    // banks
    output [31:0] bank_id,
    output [13:0] bank_trees,
    output [ 7:0] bank_classes,
    output [ 1:0] bank_bad,
    output [ 1:0] bank_clear,
    input  [ 1:0] bank_bad_set,
    input  [ 1:0] bank_init_busy,

    // bank window
    output        bank_req_valid,
    input         bank_req_ready,
    output        bank_req_write,
    output        bank_req_bank,
    output        bank_req_root,
    output [12:0] bank_req_addr,
    output [55:0] bank_req_data,
    input         bank_rsp_valid,
    input  [55:0] bank_rsp_data,
    input         bank_rsp_ue
);


  localparam SOURCE_COUNT_W = 7;

  // word indices of the written registers (byte address bits 8:2)
  localparam [6:0] REG_CTRL = 7'h02;
  localparam [6:0] REG_COMMIT = 7'h03;
  localparam [6:0] REG_CMD = 7'h04;
  localparam [6:0] REG_SCRUB_INTERVAL = 7'h06;
  localparam [6:0] REG_IRQ_STATUS = 7'h08;
  localparam [6:0] REG_IRQ_ENABLE = 7'h09;
  localparam [6:0] REG_TIME_LOAD_LO = 7'h0E;
  localparam [6:0] REG_TIME_LOAD_HI = 7'h0F;
  localparam [6:0] REG_SHADOW = 7'h10;
  localparam [6:0] REG_DESC_BASE = 7'h28;
  localparam [6:0] REG_DESC_COUNT = 7'h29;
  localparam [6:0] REG_DESC_CONS = 7'h2B;
  localparam [6:0] REG_PAY_BASE = 7'h2C;
  localparam [6:0] REG_PAY_PAGES = 7'h2D;
  localparam [6:0] REG_PAY_CONS = 7'h2F;
  localparam [6:0] REG_BANK0_ID = 7'h71;
  localparam [6:0] REG_BANK0_SIZE = 7'h72;
  localparam [6:0] REG_BANK1_ID = 7'h75;
  localparam [6:0] REG_BANK1_SIZE = 7'h76;

  // configuration set, one word per shadow address from 0x040, word 7 is a hole
  localparam CFG_WORDS = 20;
  localparam CFG_HOLE = 7;

  // counters from 0x0C0
  localparam COUNTERS = 15;

  // interrupt causes
  localparam IRQ_CAUSES = 14;

  // tmr words outside the configuration set and the counters
  localparam FIX_CTRL = 0;
  localparam FIX_COMMIT = 1;
  localparam FIX_SCRUB = 2;
  localparam FIX_TIME_LOAD_LO = 3;
  localparam FIX_TIME_LOAD_HI = 4;
  localparam FIX_GENERATION = 5;
  localparam FIX_DESC_BASE = 6;
  localparam FIX_AXI_ERR_INFO = 13;
  localparam FIX_BANK0_ID = 14;
  localparam FIX_BANK0_SIZE = 16;
  localparam FIX_BANK_BAD = 18;
  localparam FIX_INIT_DONE = 19;
  localparam FIX_AXIL = 20;
  localparam FIX_WINDOW = 27;
  localparam FIX_SCRUB_COUNT = 35;
  localparam FIX_LOG_WAIT = 36;
  localparam FIX_BANK_CHECK = 37;
  localparam FIX_SCRUB_TICK = 44;
  localparam FIX_AXIL_HELD = 45;
  localparam FIX_WORDS = 46;
  localparam FIX_TOTAL = FIX_WORDS + 2 * CFG_WORDS;

  // byte strobes to a bit mask
  function [31:0] strobe_mask;
    input [3:0] strobe;
    begin
      strobe_mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    end
  endfunction

  // axi side
  wire                      wr_valid;
  wire                      wr_first;
  wire [              17:0] wr_addr;
  wire [              31:0] wr_data;
  wire [               3:0] wr_strb;
  reg                       wr_done;
  reg                       wr_error;
  wire                      rd_valid;
  wire                      rd_first;
  wire [              17:0] rd_addr;
  wire                      rd_done;
  wire [              31:0] rd_data;
  wire                      rd_error;

  // tmr values
  wire [               2:0] ctrl_value;
  wire [               1:0] commit_value;
  wire [              15:0] scrub_value;
  wire [    IRQ_CAUSES-1:0] irq_status_value;
  wire [    IRQ_CAUSES-1:0] irq_enable_value;
  wire [              31:0] time_load_lo_value;
  wire [              15:0] time_load_hi_value;
  wire [               7:0] generation_value;
  wire [              31:0] axi_err_addr_value;
  wire [               2:0] axi_err_info_value;
  wire [              11:0] bank_size_value    [0:1];
  wire [               1:0] bad_value;
  wire                      init_done_value;
  wire [     FIX_TOTAL-1:0] fix_vector;
  wire                      log_fix;
  wire                      log_wait_fix;
  wire [         15*32-1:0] counter_flat;

  // write decode
  wire                      wr_reg_space;
  wire                      wr_root_space;
  wire                      wr_node_space;
  wire [               6:0] wr_word;
  wire                      wr_bank;
  wire [              31:0] wr_mask;
  wire                      wr_full_strobe;
  reg                       wr_known;
  reg                       wr_refuse;
  wire                      ring_refuse;
  wire                      wr_reg_ok;
  wire                      wr_bank_op;

  // read decode
  wire                      rd_root_space;
  wire                      rd_node_space;
  wire                      rd_bank;
  wire                      rd_bank_op;

  // commit
  wire                      commit_request;
  wire                      commit_apply;
  wire                      commit_refuse;
  wire [  32*CFG_WORDS-1:0] shadow_words;
  wire [  32*CFG_WORDS-1:0] active_words;

  // commands
  wire                      cmd_write;
  wire [               1:0] cmd_bank_clear;
  wire                      cmd_counters_clear;
  wire                      cmd_errlog_pop;

  // banks
  wire [               3:0] use_count;
  wire [               1:0] use_zero_reg;
  wire [               1:0] bank_free_reg;
  wire [              23:0] bank_size_flat;
  wire [               1:0] bank_held;

  // bank window and log reads in flight
  wire                      wr_bank_finish;
  wire                      rd_bank_finish;
  wire [              31:0] bank_rd_data;
  wire                      bank_rd_ue;

  // error log
  wire [               4:0] log_count;
  wire                      log_overflow;
  wire                      log_overflow_event;
  wire [SOURCE_COUNT_W-1:0] ce_count;
  wire [SOURCE_COUNT_W-1:0] ue_count;
  wire                      log_rd_valid;
  wire                      log_rsp_valid;
  wire [              31:0] log_rsp_data;
  wire                      log_rsp_ue;

  // slot state
  wire [               1:0] slot_valid;

  genvar i;

  crs_axil_slave u_axil (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .wr_valid(wr_valid),
      .wr_first(wr_first),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .wr_done(wr_done),
      .wr_error(wr_error),
      .rd_valid(rd_valid),
      .rd_first(rd_first),
      .rd_addr(rd_addr),
      .rd_done(rd_done),
      .rd_data(rd_data),
      .rd_error(rd_error),
      .fix(fix_vector[FIX_AXIL+:7]),
      .held_fix(fix_vector[FIX_AXIL_HELD])
  );

  // address spaces
  assign wr_reg_space = (wr_addr[17:9] == 9'd0);
  assign wr_root_space = (wr_addr[17:9] == 9'b000001000);
  assign wr_node_space = wr_addr[17];
  assign wr_word = wr_addr[8:2];
  assign wr_bank = wr_node_space ? wr_addr[16] : wr_addr[8];
  assign wr_mask = strobe_mask(wr_strb);
  assign wr_full_strobe = &wr_strb;

  assign rd_root_space = (rd_addr[17:9] == 9'b000001000);
  assign rd_node_space = rd_addr[17];
  assign rd_bank = rd_node_space ? rd_addr[16] : rd_addr[8];

  // write checks
  wire [11:0] bank_size_new = (bank_size_value[wr_word[2]] & ~wr_mask[11:0]) |
      (wr_data[11:0] & wr_mask[11:0] & 12'hF7F);
  wire size_ok = (bank_size_new[6:0] <= 7'd64) & (bank_size_new[11:8] >= 4'd2) &
      (bank_size_new[11:8] <= 4'd8);

  // a command that would clear a bank in use is refused whole
  wire cmd_refuse = wr_strb[0] & ((wr_data[0] & ~use_zero_reg[0]) | (wr_data[1] & ~use_zero_reg[1]));

  always @(*) begin
    wr_known  = 1'b1;
    wr_refuse = 1'b0;
    case (wr_word)
      REG_CTRL, REG_COMMIT, REG_SCRUB_INTERVAL, REG_IRQ_STATUS, REG_IRQ_ENABLE: ;
      REG_TIME_LOAD_LO, REG_TIME_LOAD_HI: ;
      REG_CMD: wr_refuse = cmd_refuse;
      REG_DESC_BASE, REG_PAY_BASE, REG_DESC_COUNT, REG_PAY_PAGES, REG_DESC_CONS, REG_PAY_CONS:
      wr_refuse = ring_refuse;
      REG_BANK0_ID, REG_BANK1_ID: wr_refuse = ~bank_free_reg[wr_word[2]];
      REG_BANK0_SIZE, REG_BANK1_SIZE: wr_refuse = ~bank_free_reg[wr_word[2]] | ~size_ok;
      default: begin
        wr_known = (wr_word >= REG_SHADOW) && (wr_word < REG_SHADOW + CFG_WORDS) &&
            (wr_word != REG_SHADOW + CFG_HOLE);
      end
    endcase
  end

  assign wr_reg_ok  = wr_reg_space & wr_known & ~wr_refuse;
  assign wr_bank_op = (wr_root_space | wr_node_space) & bank_free_reg[wr_bank] & wr_full_strobe;

  // register writes take effect in the first cycle, bank writes when the tree engine answers
  always @(*) begin
    wr_done  = wr_first & ~wr_bank_op;
    wr_error = ~wr_reg_ok;
    if (wr_bank_finish) begin
      wr_done  = 1'b1;
      wr_error = 1'b0;
    end
  end

  // Each word's enable carries only its own check, so that the other checks, the ring's among
  // them, are off its write path. The ring words apply their own checks.
  wire wr_reg_first = wr_first & wr_reg_space;
  wire wr_is_irq_status = wr_reg_first & (wr_word == REG_IRQ_STATUS);
  wire wr_is_irq_enable = wr_reg_first & (wr_word == REG_IRQ_ENABLE);
  wire [1:0] wr_is_bank_id = {
    wr_reg_first & (wr_word == REG_BANK1_ID) & bank_free_reg[1],
    wr_reg_first & (wr_word == REG_BANK0_ID) & bank_free_reg[0]
  };
  wire [1:0] wr_is_bank_size = {
    wr_reg_first & (wr_word == REG_BANK1_SIZE) & bank_free_reg[1] & size_ok,
    wr_reg_first & (wr_word == REG_BANK0_SIZE) & bank_free_reg[0] & size_ok
  };

  // decoded apart from the other registers' checks, which are off the counters' clear path
  assign cmd_write = wr_first & wr_reg_space & (wr_word == REG_CMD) & wr_strb[0] & ~cmd_refuse;
  assign cmd_bank_clear = {2{cmd_write}} & wr_data[1:0];
  assign cmd_counters_clear = cmd_write & wr_data[2];
  assign cmd_errlog_pop = cmd_write & wr_data[3];
  assign commit_request = wr_reg_first & (wr_word == REG_COMMIT) & wr_strb[0] & wr_data[0];

  // control words, init done and the scrub tick
  crs_reg_control u_control (
      .clk(clk),
      .rst_n(rst_n),
      .wr_do(wr_reg_first),
      .wr_word(wr_word),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .ring_init_busy(ring_init_busy),
      .bank_init_busy(bank_init_busy),
      .ctrl_value(ctrl_value),
      .scrub_value(scrub_value),
      .time_load_lo_value(time_load_lo_value),
      .time_load_hi_value(time_load_hi_value),
      .init_done_value(init_done_value),
      .scrub_tick(scrub_tick),
      .fix({
        fix_vector[FIX_SCRUB_TICK],
        fix_vector[FIX_SCRUB_COUNT],
        fix_vector[FIX_INIT_DONE],
        fix_vector[FIX_TIME_LOAD_HI],
        fix_vector[FIX_TIME_LOAD_LO],
        fix_vector[FIX_SCRUB],
        fix_vector[FIX_CTRL]
      })
  );

  // ring registers and the last AXI error
  crs_reg_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .wr_do(wr_reg_first),
      .wr_word(wr_word),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .wr_refuse(ring_refuse),
      .ring_en(ctrl_value[1]),
      .ring_busy(ring_busy),
      .desc_prod(desc_prod),
      .pay_prod(pay_prod[31:3]),
      .axi_err_valid(axi_err_valid),
      .axi_err_addr(axi_err_addr),
      .axi_err_info(axi_err_info),
      .desc_base(desc_base),
      .desc_count(desc_count),
      .desc_cons(desc_cons),
      .pay_base(pay_base),
      .pay_pages(pay_pages),
      .pay_cons(pay_cons),
      .axi_err_addr_value(axi_err_addr_value),
      .axi_err_info_value(axi_err_info_value),
      .fix(fix_vector[FIX_AXI_ERR_INFO:FIX_DESC_BASE])
  );

  // configuration set and commit
  crs_reg_config #(
      .CFG_WORDS(CFG_WORDS)
  ) u_config (
      .clk(clk),
      .rst_n(rst_n),
      .wr_do(wr_reg_first),
      .wr_word(wr_word),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .commit_request(commit_request),
      .boundary(boundary),
      .bank_bad(bad_value),
      .commit_value(commit_value),
      .commit_apply(commit_apply),
      .commit_refuse(commit_refuse),
      .generation_value(generation_value),
      .shadow_words(shadow_words),
      .active_words(active_words),
      .cfg_w(cfg_w),
      .cfg_p(cfg_p),
      .cfg_holdoff(cfg_holdoff),
      .cfg_coinc_count(cfg_coinc_count),
      .cfg_coinc_window(cfg_coinc_window),
      .cfg_hp_shift(cfg_hp_shift),
      .cfg_ms_shift(cfg_ms_shift),
      .cfg_ms_min(cfg_ms_min),
      .cfg_watchdog(cfg_watchdog),
      .cfg_bank_sel(cfg_bank_sel),
      .cfg_lowconf(cfg_lowconf),
      .cfg_gain(cfg_gain),
      .cfg_thresh(cfg_thresh),
      .shadow_hp_shift(shadow_hp_shift),
      .shadow_ms_shift(shadow_ms_shift),
      .shadow_ms_min(shadow_ms_min),
      .shadow_gain(shadow_gain),
      .shadow_write(shadow_write),
      .fix({fix_vector[FIX_GENERATION], fix_vector[FIX_COMMIT], fix_vector[FIX_TOTAL-1:FIX_WORDS]})
  );

  assign cfg_generation = generation_value;
  assign cfg_apply = commit_apply;
  assign cfg_commit = commit_request;

  assign slot_valid = {slot_info[`CRS_SLOT_W+`CRS_SLOT_VALID], slot_info[`CRS_SLOT_VALID]};

  // bank use, state, IDs and sizes
  crs_reg_banks u_banks (
      .clk(clk),
      .rst_n(rst_n),
      .active_holds(generation_value != 8'd0),
      .active_bank(cfg_bank_sel),
      .slot_valid(slot_valid),
      .slot_bank({slot_info[`CRS_SLOT_W+`CRS_SLOT_BANK], slot_info[`CRS_SLOT_BANK]}),
      .id_write(wr_is_bank_id),
      .size_write(wr_is_bank_size),
      .wr_data(wr_data[15:0]),
      .wr_mask(wr_mask[15:0]),
      .bank_size_new(bank_size_new),
      .cmd_bank_clear(cmd_bank_clear),
      .bank_bad_set(bank_bad_set),
      .bank_init_busy(bank_init_busy),
      .bank_clear(bank_clear),
      .bank_held(bank_held),
      .bank_bad(bad_value),
      .use_count(use_count),
      .use_zero(use_zero_reg),
      .bank_free(bank_free_reg),
      .bank_id(bank_id),
      .bank_size(bank_size_flat),
      .fix({
        fix_vector[FIX_BANK_CHECK+:7],
        fix_vector[FIX_BANK0_SIZE+1],
        fix_vector[FIX_BANK0_SIZE],
        fix_vector[FIX_BANK0_ID+1],
        fix_vector[FIX_BANK0_ID],
        fix_vector[FIX_BANK_BAD]
      })
  );

  assign bank_bad = bad_value;

  generate
    for (i = 0; i < 2; i = i + 1) begin : g_bank_value
      assign bank_size_value[i]   = bank_size_flat[12*i+:12];
      assign bank_trees[7*i+:7]   = bank_size_flat[12*i+:7];
      assign bank_classes[4*i+:4] = bank_size_flat[12*i+8+:4];
    end
  endgenerate

  // bank window
  crs_bank_window u_bank_window (
      .clk(clk),
      .rst_n(rst_n),
      .wr_start(wr_first & wr_bank_op),
      .wr_bank(wr_bank),
      .wr_root(wr_root_space),
      .wr_stage(wr_node_space & ~wr_addr[2]),
      .wr_index(wr_root_space ? {7'd0, wr_addr[7:2]} : wr_addr[15:3]),
      .wr_data(wr_data),
      .wr_finish(wr_bank_finish),
      .rd_start(rd_first & rd_bank_op),
      .rd_bank(rd_bank),
      .rd_root(rd_root_space),
      .rd_high(rd_addr[2]),
      .rd_index(rd_root_space ? {7'd0, rd_addr[7:2]} : rd_addr[15:3]),
      .rd_finish(rd_bank_finish),
      .rd_data(bank_rd_data),
      .rd_ue(bank_rd_ue),
      .bank_held(bank_held),
      .bank_req_valid(bank_req_valid),
      .bank_req_ready(bank_req_ready),
      .bank_req_write(bank_req_write),
      .bank_req_bank(bank_req_bank),
      .bank_req_root(bank_req_root),
      .bank_req_addr(bank_req_addr),
      .bank_req_data(bank_req_data),
      .bank_rsp_valid(bank_rsp_valid),
      .bank_rsp_data(bank_rsp_data),
      .bank_rsp_ue(bank_rsp_ue),
      .fix(fix_vector[FIX_WINDOW+:8])
  );

  // error log
  crs_err_log #(
      .PORTS  (ERR_PORTS),
      .COUNT_W(SOURCE_COUNT_W)
  ) u_err_log (
      .clk(clk),
      .rst_n(rst_n),
      .rep_valid(err_valid),
      .rep_ue(err_ue),
      .rep_mem(err_mem),
      .rep_addr(err_addr),
      .rep_ce_count(err_ce_count),
      .rep_ue_count(err_ue_count),
      .rep_lost(err_lost),
      .pop(cmd_errlog_pop),
      .clear_overflow(cmd_counters_clear),
      .scrub_en(ctrl_value[2]),
      .scrub_tick(scrub_tick),
      .entry_rd_valid(log_rd_valid),
      .entry_rsp_valid(log_rsp_valid),
      .entry_rsp_data(log_rsp_data),
      .entry_rsp_ue(log_rsp_ue),
      .count(log_count),
      .overflow(log_overflow),
      .overflow_event(log_overflow_event),
      .ce_count(ce_count),
      .ue_count(ue_count),
      .tmr_fix(log_fix)
  );

  // read decode and data
  crs_reg_read #(
      .CFG_WORDS (CFG_WORDS),
      .COUNTERS  (COUNTERS),
      .IRQ_CAUSES(IRQ_CAUSES)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .rd_first(rd_first),
      .rd_addr(rd_addr[17:2]),
      .rd_bank_op(rd_bank_op),
      .log_rd_valid(log_rd_valid),
      .rd_done(rd_done),
      .rd_error(rd_error),
      .rd_data(rd_data),
      .rd_bank_finish(rd_bank_finish),
      .bank_rd_data(bank_rd_data),
      .bank_rd_ue(bank_rd_ue),
      .log_rsp_valid(log_rsp_valid),
      .log_rsp_data(log_rsp_data),
      .log_rsp_ue(log_rsp_ue),
      .instance_id(instance_id),
      .ctrl_value(ctrl_value),
      .commit_value(commit_value),
      .generation_value(generation_value),
      .rd_active(rd_active),
      .slot_valid(slot_valid),
      .init_done_value(init_done_value),
      .scrub_value(scrub_value),
      .irq_status_value(irq_status_value),
      .irq_enable_value(irq_enable_value),
      .time_now(time_now),
      .time_load_lo_value(time_load_lo_value),
      .time_load_hi_value(time_load_hi_value),
      .desc_base(desc_base),
      .desc_count(desc_count),
      .desc_prod(desc_prod),
      .desc_cons(desc_cons),
      .pay_base(pay_base),
      .pay_pages(pay_pages),
      .pay_prod(pay_prod),
      .pay_cons(pay_cons),
      .log_count(log_count),
      .log_overflow(log_overflow),
      .axi_err_addr_value(axi_err_addr_value),
      .axi_err_info_value(axi_err_info_value),
      .bank_init_busy(bank_init_busy),
      .bad_value(bad_value),
      .use_count(use_count),
      .bank_id(bank_id),
      .bank_size(bank_size_flat),
      .shadow_words(shadow_words),
      .active_words(active_words),
      .counters(counter_flat),
      .fix(log_wait_fix)
  );

  // the log's memory corrections count with its read wait
  assign fix_vector[FIX_LOG_WAIT] = log_wait_fix | log_fix;

  assign rd_bank_op = (rd_root_space | rd_node_space) & bank_free_reg[rd_bank];

  assign time_load  = {time_load_hi_value, time_load_lo_value};

  // counters and interrupt
  crs_reg_events #(
      .FIX_INPUTS(FIX_TOTAL + FIX_PORTS),
      .SOURCE_COUNT_W(SOURCE_COUNT_W)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .cnt_trigger(cnt_trigger),
      .cnt_record(cnt_record),
      .cnt_drop_slot(cnt_drop_slot),
      .cnt_drop_desc(cnt_drop_desc),
      .cnt_drop_desc_err(cnt_drop_desc_err),
      .cnt_retrigger(cnt_retrigger),
      .cnt_frame_error(cnt_frame_error),
      .cnt_watchdog(cnt_watchdog),
      .cnt_truncated(cnt_truncated),
      .cnt_payload_err(cnt_payload_err),
      .cnt_cand_expired(cnt_cand_expired),
      .ce_count(ce_count),
      .ue_count(ue_count),
      .fix_in({tmr_fix, fix_vector}),
      .counters_clear(cmd_counters_clear),
      .bank_bad_set(|bank_bad_set),
      .time_late(time_late),
      .commit_done(commit_apply),
      .commit_refused(commit_refuse),
      .log_overflow(log_overflow_event),
      .status_write(wr_is_irq_status),
      .enable_write(wr_is_irq_enable),
      .write_data(wr_data[IRQ_CAUSES-1:0]),
      .write_mask(wr_mask[IRQ_CAUSES-1:0]),
      .counters(counter_flat),
      .irq_status(irq_status_value),
      .irq_enable(irq_enable_value),
      .irq(irq)
  );

  assign triggers_count = counter_flat[31:0];
  assign cnt_clear = cmd_counters_clear;

  assign ctrl_trig_en = ctrl_value[0];
  assign ctrl_ring_en = ctrl_value[1];
  assign scrub_en = ctrl_value[2];

  // protection bits are ignored, and the slave only ever holds one request per path
  wire unused_inputs = &{1'b0, s_axil_awprot, s_axil_arprot, wr_valid, rd_valid, wr_addr[1:0],
      rd_addr[1:0], slot_info};

endmodule
