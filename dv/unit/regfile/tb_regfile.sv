`timescale 1ns / 1ps
`include "crs_defs.vh"

module tb_regfile;

  import "DPI-C" function int crs_reg_count();
  import "DPI-C" function void crs_reg_entry(
    input int index,
    output string name,
    output int offset,
    output int access,
    output int reset_kind,
    output int reset,
    output int mask
  );
  import "DPI-C" function int crs_reg_offset(input string name);

  localparam ERR_PORTS = 3;
  localparam INIT_CYCLES = 300;
  localparam WATCHDOG_CYCLES = 20000;

  localparam ACCESS_RO = 0;
  localparam ACCESS_RW = 1;
  localparam ACCESS_WO = 2;
  localparam ACCESS_RW1C = 3;
  localparam RESET_NONE = 0;
  localparam RESET_FIXED = 1;
  localparam RESET_STRAP = 2;

  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  // orders of the two write channels
  localparam ORDER_SAME = 0;
  localparam ORDER_AW_FIRST = 1;
  localparam ORDER_W_FIRST = 2;
  localparam ORDER_RANDOM = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1:0] instance_id = 2'd2;

  logic s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  logic [17:0] s_axil_awaddr = '0;
  logic s_axil_wvalid = 1'b0;
  wire s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  wire s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  wire [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  logic [17:0] s_axil_araddr = '0;
  wire s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire irq;

  wire [11:0] cfg_w;
  wire [10:0] cfg_p;
  wire [15:0] cfg_holdoff;
  wire [4:0] cfg_coinc_count;
  wire [15:0] cfg_coinc_window;
  wire [3:0] cfg_hp_shift;
  wire [3:0] cfg_ms_shift;
  wire [31:0] cfg_ms_min;
  wire [23:0] cfg_watchdog;
  wire cfg_bank_sel;
  wire [23:0] cfg_lowconf;
  wire [16*12-1:0] cfg_gain;
  wire [16*8-1:0] cfg_thresh;
  wire [7:0] cfg_generation;
  wire cfg_apply;
  wire cfg_commit;
  logic boundary = 1'b0;
  wire [3:0] shadow_hp_shift;
  wire [3:0] shadow_ms_shift;
  wire [31:0] shadow_ms_min;
  wire [16*12-1:0] shadow_gain;
  wire shadow_write;

  wire ctrl_trig_en;
  wire ctrl_ring_en;
  wire scrub_en;
  wire scrub_tick;

  wire [31:0] desc_base;
  wire [3:0] desc_count;
  wire [15:0] desc_cons;
  wire [31:0] pay_base;
  wire [15:0] pay_pages;
  wire [31:0] pay_cons;
  logic [15:0] desc_prod = '0;
  logic [31:0] pay_prod = '0;
  logic ring_busy = 1'b0;
  logic axi_err_valid = 1'b0;
  logic [31:0] axi_err_addr = '0;
  logic [2:0] axi_err_info = '0;

  wire [47:0] time_load;
  logic [47:0] time_now = 48'h1234_89AB_CDEF;
  logic time_late = 1'b0;

  logic ring_init_busy = 1'b1;
  logic rd_active = 1'b0;
  logic [2*`CRS_SLOT_W-1:0] slot_info = '0;

  logic cnt_trigger = 1'b0;
  logic cnt_record = 1'b0;
  logic cnt_drop_slot = 1'b0;
  logic cnt_drop_desc = 1'b0;
  logic cnt_drop_desc_err = 1'b0;
  logic cnt_retrigger = 1'b0;
  logic cnt_frame_error = 1'b0;
  logic cnt_watchdog = 1'b0;
  logic cnt_truncated = 1'b0;
  logic cnt_payload_err = 1'b0;
  logic cnt_cand_expired = 1'b0;
  wire [31:0] triggers_count;
  wire cnt_clear;
  logic [1:0] tmr_fix = '0;

  logic [ERR_PORTS-1:0] err_valid = '0;
  logic [ERR_PORTS-1:0] err_ue = '0;
  logic [6*ERR_PORTS-1:0] err_mem = '0;
  logic [16*ERR_PORTS-1:0] err_addr = '0;
  logic [3*ERR_PORTS-1:0] err_ce_count;
  logic [3*ERR_PORTS-1:0] err_ue_count;
  logic [ERR_PORTS-1:0] err_lost = '0;
  // words a unit counts beyond its reports, as when its queue is full
  logic [3*ERR_PORTS-1:0] extra_ce_count = '0;
  logic [3*ERR_PORTS-1:0] extra_ue_count = '0;

  // each report is also one counted word, as a unit without a queue gives it
  always_comb begin
    for (int p = 0; p < ERR_PORTS; p++) begin
      err_ce_count[3*p+:3] = 3'(err_valid[p] & ~err_ue[p]) + extra_ce_count[3*p+:3];
      err_ue_count[3*p+:3] = 3'(err_valid[p] & err_ue[p]) + extra_ue_count[3*p+:3];
    end
  end

  wire [31:0] bank_id;
  wire [13:0] bank_trees;
  wire [7:0] bank_classes;
  wire [1:0] bank_bad;
  wire [1:0] bank_clear;
  logic [1:0] bank_bad_set = '0;
  logic [1:0] bank_init_busy;

  wire bank_req_valid;
  logic bank_req_ready;
  wire bank_req_write;
  wire bank_req_bank;
  wire bank_req_root;
  wire [12:0] bank_req_addr;
  wire [55:0] bank_req_data;
  logic bank_rsp_valid = 1'b0;
  logic [55:0] bank_rsp_data = '0;
  logic bank_rsp_ue = 1'b0;

  crs_regfile #(
      .ERR_PORTS(ERR_PORTS),
      .FIX_PORTS(2)
  ) dut (
      .s_axil_awprot(3'd0),
      .s_axil_arprot(3'd0),
      .*
  );

  always #5 clk = ~clk;

  // bookkeeping
  int seed = 1;
  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  longint progress_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - progress_cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress for %0d cycles at cycle %0d", WATCHDOG_CYCLES, cycle);
    end
  end

  task automatic note_progress();
    progress_cycle = cycle;
  endtask

  bit verbose = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (verbose) $display("[%0d] check %s: %s", cycle, ok ? "ok" : "FAILED", what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  task automatic step(input int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // tree engine model: bank memories, init sweeps, a random ready and response latency

  logic [55:0] node_mem[2][8192];
  logic [12:0] root_mem[2][64];
  bit node_ue[2][int];
  int init_left[2];
  int bank_ready_percent = 70;
  int requests_in_init = 0;
  typedef struct {
    longint due;
    logic [55:0] data;
    logic ue;
  } bank_response_t;
  bank_response_t bank_queue[$];

  task automatic clear_bank(input int b);
    for (int n = 0; n < 8192; n++) node_mem[b][n] = '0;
    for (int t = 0; t < 64; t++) root_mem[b][t] = '0;
    node_ue[b].delete();
  endtask

  assign bank_init_busy = {init_left[1] > 0, init_left[0] > 0};

  always @(posedge clk) begin
    if (!rst_n) begin
      init_left[0] <= INIT_CYCLES;
      init_left[1] <= INIT_CYCLES;
      bank_queue.delete();
      bank_rsp_valid <= 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_clear[b]) init_left[b] <= INIT_CYCLES;
        else if (init_left[b] == 1) begin
          clear_bank(b);
          init_left[b] <= 0;
        end else if (init_left[b] > 0) init_left[b] <= init_left[b] - 1;
      end

      if (bank_req_valid && bank_req_ready) begin
        bank_response_t response;
        if (bank_init_busy[bank_req_bank]) requests_in_init++;
        response.due  = cycle + 1 + $urandom_range(0, 3);
        response.data = '0;
        response.ue   = 1'b0;
        if (bank_req_write) begin
          if (bank_req_root) root_mem[bank_req_bank][bank_req_addr[5:0]] = bank_req_data[12:0];
          else begin
            node_mem[bank_req_bank][bank_req_addr] = bank_req_data;
            node_ue[bank_req_bank].delete(bank_req_addr);
          end
        end else if (bank_req_root) begin
          response.data = {43'd0, root_mem[bank_req_bank][bank_req_addr[5:0]]};
        end else begin
          response.data = node_mem[bank_req_bank][bank_req_addr];
          response.ue   = node_ue[bank_req_bank].exists(bank_req_addr);
        end
        bank_queue.push_back(response);
      end

      bank_rsp_valid <= 1'b0;
      if (bank_queue.size() > 0 && bank_queue[0].due <= cycle) begin
        bank_rsp_valid <= 1'b1;
        bank_rsp_data  <= bank_queue[0].data;
        bank_rsp_ue    <= bank_queue[0].ue;
        void'(bank_queue.pop_front());
      end
    end
  end

  // one request outstanding at a time is the register file's own rule
  always @(posedge clk) begin
    #2 bank_req_ready = ($urandom_range(0, 99) < bank_ready_percent) && bank_queue.size() == 0;
  end

  // axi4-lite master with independent channels

  int b_ready_percent = 100;
  int r_ready_percent = 100;
  int valid_delay_max = 0;
  bit long_stalls = 0;
  logic [1:0] b_seen[$];
  longint b_seen_cycle[$];
  logic [1:0] r_seen_resp[$];
  logic [31:0] r_seen_data[$];
  longint r_seen_cycle[$];
  longint aw_cycle;
  longint w_cycle;
  longint ar_cycle;

  // ready generators, occasionally holding a response for a long time
  initial begin
    forever begin
      @(posedge clk);
      #1;
      if (long_stalls && $urandom_range(0, 199) == 0) begin
        s_axil_bready = 1'b0;
        repeat ($urandom_range(20, 120)) @(posedge clk);
        #1;
      end
      s_axil_bready = ($urandom_range(0, 99) < b_ready_percent);
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      #1;
      if (long_stalls && $urandom_range(0, 199) == 0) begin
        s_axil_rready = 1'b0;
        repeat ($urandom_range(20, 120)) @(posedge clk);
        #1;
      end
      s_axil_rready = ($urandom_range(0, 99) < r_ready_percent);
    end
  end

  // response monitors, a handshake is seen at the falling edge before the rising edge that takes it
  always @(negedge clk) begin
    if (rst_n && s_axil_bvalid && s_axil_bready) begin
      b_seen.push_back(s_axil_bresp);
      b_seen_cycle.push_back(cycle);
    end
    if (rst_n && s_axil_rvalid && s_axil_rready) begin
      r_seen_resp.push_back(s_axil_rresp);
      r_seen_data.push_back(s_axil_rdata);
      r_seen_cycle.push_back(cycle);
    end
  end

  task automatic wait_ready(ref logic ready, input string channel);
    int waited = 0;
    forever begin
      @(negedge clk);
      if (ready) break;
      waited++;
      if (waited > 5000) $fatal(1, "watchdog: %s never ready", channel);
    end
    @(posedge clk);
    #1;
  endtask

  task automatic send_aw(input logic [17:0] addr, input int delay);
    repeat (delay) step();
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    @(negedge clk);
    while (!s_axil_awready) @(negedge clk);
    aw_cycle = cycle;
    @(posedge clk);
    #1 s_axil_awvalid = 1'b0;
    s_axil_awaddr = $urandom();
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, input int delay);
    repeat (delay) step();
    s_axil_wvalid = 1'b1;
    s_axil_wdata  = data;
    s_axil_wstrb  = strb;
    @(negedge clk);
    while (!s_axil_wready) @(negedge clk);
    w_cycle = cycle;
    @(posedge clk);
    #1 s_axil_wvalid = 1'b0;
    s_axil_wdata = $urandom();
  endtask

  task automatic send_ar(input logic [17:0] addr, input int delay);
    repeat (delay) step();
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    @(negedge clk);
    while (!s_axil_arready) @(negedge clk);
    ar_cycle = cycle;
    @(posedge clk);
    #1 s_axil_arvalid = 1'b0;
    s_axil_araddr = $urandom();
  endtask

  task automatic wait_b(output logic [1:0] resp);
    int waited = 0;
    while (b_seen.size() == 0) begin
      step();
      waited++;
      if (waited > 8000) $fatal(1, "watchdog: no write response");
    end
    resp = b_seen.pop_front();
    void'(b_seen_cycle.pop_front());
    note_progress();
  endtask

  task automatic wait_r(output logic [1:0] resp, output logic [31:0] data);
    int waited = 0;
    while (r_seen_resp.size() == 0) begin
      step();
      waited++;
      if (waited > 8000) $fatal(1, "watchdog: no read response");
    end
    resp = r_seen_resp.pop_front();
    data = r_seen_data.pop_front();
    void'(r_seen_cycle.pop_front());
    note_progress();
  endtask

  task automatic axi_write_full(input logic [17:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, input int order, output logic [1:0] resp);
    int aw_delay;
    int w_delay;
    int mode;
    check(b_seen.size() == 0, $sformatf(
          "write %h starts with %0d stale responses", addr, b_seen.size()));
    mode = (order == ORDER_RANDOM) ? $urandom_range(0, 2) : order;
    aw_delay = 0;
    w_delay = 0;
    if (valid_delay_max > 0) begin
      aw_delay = $urandom_range(0, valid_delay_max);
      w_delay  = $urandom_range(0, valid_delay_max);
    end
    if (mode == ORDER_AW_FIRST) w_delay = aw_delay + 1 + $urandom_range(0, 3);
    if (mode == ORDER_W_FIRST) aw_delay = w_delay + 1 + $urandom_range(0, 3);
    if (mode == ORDER_SAME) aw_delay = w_delay;
    fork
      send_aw(addr, aw_delay);
      send_w(data, strb, w_delay);
    join
    if (mode == ORDER_AW_FIRST)
      check(aw_cycle < w_cycle, $sformatf("write %h: AW was meant to go before W", addr));
    if (mode == ORDER_W_FIRST)
      check(w_cycle < aw_cycle, $sformatf("write %h: W was meant to go before AW", addr));
    wait_b(resp);
  endtask

  task automatic axi_write(input logic [17:0] addr, input logic [31:0] data,
                           output logic [1:0] resp);
    axi_write_full(addr, data, 4'hF, ORDER_RANDOM, resp);
  endtask

  task automatic axi_read(input logic [17:0] addr, output logic [1:0] resp,
                          output logic [31:0] data);
    int delay;
    delay = (valid_delay_max > 0) ? $urandom_range(0, valid_delay_max) : 0;
    check(r_seen_resp.size() == 0, $sformatf(
          "read %h starts with %0d stale responses", addr, r_seen_resp.size()));
    send_ar(addr, delay);
    wait_r(resp, data);
  endtask

  task automatic expect_write(input logic [17:0] addr, input logic [31:0] data,
                              input logic [1:0] expected, input string what);
    logic [1:0] resp;
    axi_write(addr, data, resp);
    check(resp == expected, $sformatf(
          "%s: write %h <- %h, bresp expected %0d, seen %0d", what, addr, data, expected, resp));
  endtask

  task automatic expect_read(input logic [17:0] addr, input logic [31:0] expected,
                             input string what);
    logic [ 1:0] resp;
    logic [31:0] data;
    axi_read(addr, resp, data);
    check(resp == OKAY && data == expected, $sformatf(
          "%s: read %h expected %h OKAY, seen %h resp %0d", what, addr, expected, data, resp));
  endtask

  task automatic expect_read_error(input logic [17:0] addr, input string what);
    logic [ 1:0] resp;
    logic [31:0] data;
    axi_read(addr, resp, data);
    check(resp == SLVERR && data == 32'd0, $sformatf(
          "%s: read %h expected SLVERR and 0, seen %h resp %0d", what, addr, data, resp));
  endtask

  task automatic read_reg(input logic [17:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, resp, data);
    check(resp == OKAY, $sformatf("read %h: expected OKAY, seen %0d", addr, resp));
  endtask

  task automatic write_reg(input logic [17:0] addr, input logic [31:0] data);
    expect_write(addr, data, OKAY, "setup write");
  endtask

  // register addresses, from the software header through the table

  int A_ID, A_INSTANCE, A_CTRL, A_COMMIT, A_CMD, A_STATUS, A_SCRUB, A_IRQ_STATUS, A_IRQ_ENABLE;
  int A_TIME_LO, A_TIME_HI, A_TIME_LOAD_LO, A_TIME_LOAD_HI, A_WINDOW, A_HOLDOFF, A_COINC;
  int A_FILTER, A_MS_MIN, A_WATCHDOG, A_CLASSIFY, A_GAIN0, A_THRESH0, A_DESC_BASE, A_DESC_COUNT;
  int A_DESC_PROD, A_DESC_CONS, A_PAY_BASE, A_PAY_PAGES, A_PAY_PROD, A_PAY_CONS, A_TRIGGERS;
  int A_DROPS, A_CE, A_UE, A_TMR_FIX, A_ERRLOG_STATUS, A_ERRLOG_ENTRY, A_AXI_ERR_ADDR;
  int A_AXI_ERR_INFO, A_BANK_STATE[2], A_BANK_ID[2], A_BANK_SIZE[2];

  function automatic int offset_of(input string name);
    int offset;
    offset = crs_reg_offset(name);
    if (offset < 0) $fatal(1, "register %s is not in the header table", name);
    return offset;
  endfunction

  // node and root addresses as the register map gives them
  function automatic logic [17:0] node_addr(input int b, input int n, input bit high);
    return 18'h20000 + 18'h10000 * b + 8 * n + (high ? 4 : 0);
  endfunction

  function automatic logic [17:0] root_addr(input int b, input int t);
    return 18'h01000 + 18'h100 * b + 4 * t;
  endfunction

  task automatic load_addresses();
    A_ID = offset_of("ID");
    A_INSTANCE = offset_of("INSTANCE");
    A_CTRL = offset_of("CTRL");
    A_COMMIT = offset_of("COMMIT");
    A_CMD = offset_of("CMD");
    A_STATUS = offset_of("STATUS");
    A_SCRUB = offset_of("SCRUB_INTERVAL");
    A_IRQ_STATUS = offset_of("IRQ_STATUS");
    A_IRQ_ENABLE = offset_of("IRQ_ENABLE");
    A_TIME_LO = offset_of("TIME_LO");
    A_TIME_HI = offset_of("TIME_HI");
    A_TIME_LOAD_LO = offset_of("TIME_LOAD_LO");
    A_TIME_LOAD_HI = offset_of("TIME_LOAD_HI");
    A_WINDOW = offset_of("WINDOW");
    A_HOLDOFF = offset_of("HOLDOFF");
    A_COINC = offset_of("COINC");
    A_FILTER = offset_of("FILTER");
    A_MS_MIN = offset_of("MS_MIN");
    A_WATCHDOG = offset_of("WATCHDOG");
    A_CLASSIFY = offset_of("CLASSIFY");
    A_GAIN0 = offset_of("GAIN_0");
    A_THRESH0 = offset_of("THRESH_0");
    A_DESC_BASE = offset_of("DESC_BASE");
    A_DESC_COUNT = offset_of("DESC_COUNT");
    A_DESC_PROD = offset_of("DESC_PROD");
    A_DESC_CONS = offset_of("DESC_CONS");
    A_PAY_BASE = offset_of("PAY_BASE");
    A_PAY_PAGES = offset_of("PAY_PAGES");
    A_PAY_PROD = offset_of("PAY_PROD");
    A_PAY_CONS = offset_of("PAY_CONS");
    A_TRIGGERS = offset_of("TRIGGERS");
    A_DROPS = offset_of("DROPS");
    A_CE = offset_of("CE_COUNT");
    A_UE = offset_of("UE_COUNT");
    A_TMR_FIX = offset_of("TMR_FIX");
    A_ERRLOG_STATUS = offset_of("ERRLOG_STATUS");
    A_ERRLOG_ENTRY = offset_of("ERRLOG_ENTRY");
    A_AXI_ERR_ADDR = offset_of("AXI_ERR_ADDR");
    A_AXI_ERR_INFO = offset_of("AXI_ERR_INFO");
    for (int b = 0; b < 2; b++) begin
      A_BANK_STATE[b] = offset_of($sformatf("BANK%0d_STATE", b));
      A_BANK_ID[b] = offset_of($sformatf("BANK%0d_ID", b));
      A_BANK_SIZE[b] = offset_of($sformatf("BANK%0d_SIZE", b));
    end
  endtask

  // stimulus helpers


  task automatic set_slot(input int slot, input bit valid, input bit bank);
    slot_info[slot*`CRS_SLOT_W+`CRS_SLOT_VALID] = valid;
    slot_info[slot*`CRS_SLOT_W+`CRS_SLOT_BANK]  = bank;
  endtask

  task automatic wait_init();
    while (bank_init_busy != 2'b00) step();
    ring_init_busy = 1'b0;
    step(2);
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    ring_init_busy = 1'b1;
    step(cycles);
    rst_n = 1'b1;
  endtask

  // reset values and access types from the header table

  logic [31:0] reset_value[int];
  int reset_access[int];
  int reset_mask[int];

  function automatic logic [31:0] valid_pattern(input string name, input logic [31:0] mask);
    logic [31:0] pattern;
    pattern = $urandom() & mask;
    case (name)
      "DESC_COUNT": if (pattern == 0) pattern = 1;
      "PAY_PAGES": if (pattern == 0) pattern = 7;
      "BANK1_SIZE", "BANK0_SIZE": pattern = ($urandom_range(0, 64)) | ($urandom_range(2, 8) << 8);
      "DESC_CONS": pattern = desc_prod - $urandom_range(0, 3);
      "PAY_CONS": pattern = (pay_prod - 8 * $urandom_range(0, 3)) & mask;
      default: ;
    endcase
    return pattern;
  endfunction

  task automatic test_reset_and_access();
    string name;
    int offset, access, reset_kind, reset, mask;
    logic [31:0] data;
    logic [31:0] pattern;
    logic [1:0] resp;
    int count;

    count = crs_reg_count();
    check(count >= 80, $sformatf("header table holds %0d registers", count));

    // TIME_HI holds what the last TIME_LO read latched, so it is read first
    expect_read(A_TIME_HI, 32'h0, "TIME_HI after reset");

    // first pass reads every register right after the sweeps
    for (int i = 0; i < count; i++) begin
      crs_reg_entry(i, name, offset, access, reset_kind, reset, mask);
      reset_value[offset]  = reset;
      reset_access[offset] = access;
      reset_mask[offset]   = mask;
      if (name == "TIME_HI") continue;
      // generation 0 holds no bank, so both windows read
      axi_read(offset[17:0], resp, data);
      check(resp == OKAY, $sformatf("reset read of %s (%h): resp %0d", name, offset, resp));
      if (reset_kind == RESET_FIXED)
        check(data == reset, $sformatf(
              "reset value of %s (%h): expected %h, seen %h", name, offset, reset, data));
      if (reset_kind == RESET_STRAP)
        check(data == {30'd0, instance_id}, $sformatf(
              "reset value of %s: expected strap %h, seen %h", name, instance_id, data));
      if (access == ACCESS_WO)
        check(data == 32'd0, $sformatf("write-only %s reads %h, expected 0", name, data));
    end

    // bank state after reset, generation 0 holds no bank; the COMMIT of the second pass makes bank 0
    // the active bank
    expect_read(A_BANK_STATE[0], 32'h0, "BANK0_STATE after the sweep");
    expect_read(A_BANK_STATE[1], 32'h0, "BANK1_STATE after the sweep");
    read_reg(A_STATUS, data);
    check(data == 32'h1, $sformatf("STATUS after the sweeps: expected 00000001, seen %h", data));

    // second pass writes and reads back
    desc_prod = 16'h0123;
    pay_prod  = 32'h0000_4560;
    for (int i = 0; i < count; i++) begin
      crs_reg_entry(i, name, offset, access, reset_kind, reset, mask);
      case (access)
        ACCESS_RO: begin
          axi_read(offset[17:0], resp, pattern);
          axi_write(offset[17:0], ~pattern, resp);
          check(resp == SLVERR, $sformatf("write to read-only %s: bresp %0d", name, resp));
          axi_read(offset[17:0], resp, data);
          check(resp == OKAY && data == pattern, $sformatf(
                "read-only %s changed by a write: %h -> %h", name, pattern, data));
        end
        ACCESS_WO: begin
          axi_write(offset[17:0], 32'd0, resp);
          check(resp == OKAY, $sformatf("write of 0 to %s: bresp %0d", name, resp));
          axi_read(offset[17:0], resp, data);
          check(resp == OKAY && data == 0, $sformatf("%s reads %h after a write", name, data));
        end
        ACCESS_RW1C: begin
          axi_write(offset[17:0], 32'hFFFF_FFFF, resp);
          check(resp == OKAY, $sformatf("write of ones to %s: bresp %0d", name, resp));
          axi_read(offset[17:0], resp, data);
          check(data == 0, $sformatf("writing ones set %s to %h", name, data));
        end
        default: begin
          if (name == "COMMIT") begin
            boundary = 1'b0;
            axi_write(offset[17:0], 32'h0, resp);
            check(resp == OKAY, "COMMIT write of 0");
            expect_read(offset[17:0], 32'h0, "COMMIT after writing 0");
            axi_write(offset[17:0], 32'h1, resp);
            check(resp == OKAY, "COMMIT write of 1");
            expect_read(offset[17:0], 32'h1, "COMMIT pending without a boundary");
            boundary = 1'b1;
            step(2);
            boundary = 1'b0;
            expect_read(offset[17:0], 32'h0, "COMMIT after a boundary");
          end else if (name.substr(0, 4) == "BANK0") begin
            axi_write(offset[17:0], valid_pattern(name, mask), resp);
            check(resp == SLVERR, $sformatf(
                  "%s written while bank 0 is in use: bresp %0d", name, resp));
            expect_read(offset[17:0], reset, {name, " after a refused write"});
          end else if (name.substr(0, 4) == "NODE0" || name.substr(0, 4) == "ROOT0") begin
            axi_write(offset[17:0], $urandom(), resp);
            check(resp == SLVERR, $sformatf(
                  "%s written while bank 0 is in use: bresp %0d", name, resp));
            expect_read_error(offset[17:0], {name, " read while bank 0 is in use"});
          end else begin
            logic [17:0] partner;
            pattern = valid_pattern(name, mask);
            // a node low word is held until its high word is written
            partner = offset[17:0] ^ 18'h4;
            if (name.substr(0, 3) == "NODE" && offset[2] == 1'b0) begin
              axi_write(offset[17:0], pattern, resp);
              check(resp == OKAY, $sformatf("write %s: bresp %0d", name, resp));
              expect_read(offset[17:0], 32'h0, {name, " before its high word"});
              axi_write(partner, 32'h0, resp);
              check(resp == OKAY, $sformatf("write high of %s: bresp %0d", name, resp));
            end else begin
              axi_write(offset[17:0], pattern, resp);
              check(resp == OKAY, $sformatf("write %s <- %h: bresp %0d", name, pattern, resp));
            end
            axi_read(offset[17:0], resp, data);
            check(resp == OKAY && data == (pattern & mask), $sformatf(
                  "read back %s: wrote %h mask %h, expected %h, seen %h resp %0d",
                  name,
                  pattern,
                  mask,
                  pattern & mask,
                  data,
                  resp
                  ));
            if (name != "DESC_CONS" && name != "PAY_CONS") begin
              axi_write(offset[17:0], reset, resp);
              check(resp == OKAY, $sformatf("restore %s: bresp %0d", name, resp));
            end
          end
        end
      endcase
    end
  endtask

  // write channel orders and a read and a write of one register in one cycle

  task automatic test_write_orders();
    logic [ 1:0] resp;
    logic [31:0] value;
    for (int order = ORDER_SAME; order <= ORDER_W_FIRST; order++) begin
      for (int strobe = 1; strobe < 16; strobe++) begin
        logic [31:0] old_value;
        logic [31:0] expected;
        read_reg(A_TIME_LOAD_LO, old_value);
        value = $urandom();
        axi_write_full(A_TIME_LOAD_LO, value, strobe[3:0], order, resp);
        check(resp == OKAY, $sformatf("order %0d strobe %h: bresp %0d", order, strobe, resp));
        for (int byte_index = 0; byte_index < 4; byte_index++)
        expected[8*byte_index+:8] = strobe[byte_index] ? value[8*byte_index+:8] :
              old_value[8*byte_index+:8];
        expect_read(A_TIME_LOAD_LO, expected, $sformatf("order %0d strobe %h", order, strobe));
      end
    end
    check(time_load[31:0] == value, "time_load follows TIME_LOAD_LO");
  endtask

  task automatic test_same_cycle();
    logic [1:0] b_resp, r_resp;
    logic [31:0] old_value, new_value, data;
    int saved_delay;
    saved_delay = valid_delay_max;
    valid_delay_max = 0;
    for (int i = 0; i < 8; i++) begin
      read_reg(A_HOLDOFF, old_value);
      new_value = $urandom() & 32'hFFFF;
      step();
      fork
        axi_write_full(A_HOLDOFF, new_value, 4'hF, ORDER_SAME, b_resp);
        axi_read(A_HOLDOFF, r_resp, data);
      join
      check(aw_cycle == ar_cycle && w_cycle == ar_cycle, $sformatf(
            "same-cycle case did not meet: AW %0d W %0d AR %0d", aw_cycle, w_cycle, ar_cycle));
      check(b_resp == OKAY && r_resp == OKAY && data == old_value, $sformatf(
            "read and write of HOLDOFF in one cycle: expected old %h, seen %h", old_value, data));
      expect_read(A_HOLDOFF, new_value, "HOLDOFF after the same-cycle write");
    end
    valid_delay_max = saved_delay;
  endtask

  // random traffic with backpressure on all five channels against a model of plain registers

  logic [17:0] plain_addr[$];
  logic [31:0] plain_mask[$];

  logic [17:0] window_addr;
  bit window_open = 0;
  logic [31:0] window_values[$];

  task automatic test_random_traffic(input int operations);
    logic [31:0] model[int];
    bit busy[int];
    logic [31:0] earlier[int];
    logic [1:0] resp;
    logic [31:0] data;

    plain_addr = {
      A_TIME_LOAD_LO, A_TIME_LOAD_HI, A_HOLDOFF, A_MS_MIN, A_WATCHDOG, A_SCRUB, A_IRQ_ENABLE
    };
    plain_mask = {32'hFFFFFFFF, 32'hFFFF, 32'hFFFF, 32'hFFFFFFFF, 32'hFFFFFF, 32'hFFFF, 32'h3FFF};
    for (int i = 0; i < 8; i++) begin
      plain_addr.push_back(A_GAIN0 + 4 * i);
      plain_mask.push_back(32'h0FFF0FFF);
    end
    for (int i = 0; i < 4; i++) begin
      plain_addr.push_back(A_THRESH0 + 4 * i);
      plain_mask.push_back(32'hFFFFFFFF);
    end
    foreach (plain_addr[i]) begin
      read_reg(plain_addr[i], data);
      model[plain_addr[i]] = data;
    end

    valid_delay_max = 4;
    b_ready_percent = 40;
    r_ready_percent = 40;
    long_stalls = 1;
    fork
      begin
        for (int n = 0; n < operations; n++) begin
          int pick;
          logic [31:0] value;
          logic [3:0] strobe;
          logic [31:0] bits;
          pick = $urandom_range(0, plain_addr.size() - 1);
          value = $urandom();
          strobe = $urandom_range(1, 15);
          bits = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
          earlier[plain_addr[pick]] = model[plain_addr[pick]];
          busy[plain_addr[pick]] = 1;
          model[plain_addr[pick]] = ((model[plain_addr[pick]] & ~bits) | (value & bits)) &
              plain_mask[pick];
          if (window_open && window_addr == plain_addr[pick])
            window_values.push_back(model[plain_addr[pick]]);
          axi_write_full(plain_addr[pick], value, strobe, ORDER_RANDOM, resp);
          busy[plain_addr[pick]] = 0;
          check(resp == OKAY, $sformatf("random write %h: bresp %0d", plain_addr[pick], resp));
        end
      end
      begin
        for (int n = 0; n < operations; n++) begin
          int pick;
          logic [31:0] expected_now;
          bit was_busy;
          pick = $urandom_range(0, plain_addr.size());
          if (pick == plain_addr.size()) begin
            expect_read(A_ID, 32'h43525301, "ID under random traffic");
          end else begin
            was_busy = busy[plain_addr[pick]];
            expected_now = model[plain_addr[pick]];
            // every value the register may have held while the read was open
            window_values = {expected_now};
            if (was_busy) window_values.push_back(earlier[plain_addr[pick]]);
            window_addr = plain_addr[pick];
            window_open = 1;
            axi_read(plain_addr[pick], resp, data);
            window_open = 0;
            check(resp == OKAY && (data inside {window_values}), $sformatf(
                  "random read %h: %h is none of %p", plain_addr[pick], data, window_values));
          end
        end
      end
    join
    long_stalls = 0;
    b_ready_percent = 100;
    r_ready_percent = 100;
    foreach (plain_addr[i])
      expect_read(plain_addr[i], model[plain_addr[i]], "after random traffic");
    valid_delay_max = 0;
    foreach (plain_addr[i]) write_reg(plain_addr[i], reset_value[plain_addr[i]]);
  endtask

  // slave errors

  // Every word that the register map does not list, in the register block and between the
  // windows, is read and written. The listed words of the block come from the header table, the
  // root and node windows from the map's address rules. The readable registers must not change.
  // A write to FILTER, MS_MIN or a GAIN register tells the front end that the shadow set changed
  // only when it did. The valid values are the ones the register map allows.
  int shadow_writes = 0;

  always @(posedge clk) if (rst_n && shadow_write) shadow_writes <= shadow_writes + 1;

  task automatic shadow_write_case(input logic [17:0] addr, input logic [31:0] value,
                                   input int expected, input string what);
    int count_before;
    count_before = shadow_writes;
    write_reg(addr, value);
    step(3);
    check(shadow_writes - count_before == expected, $sformatf(
          "%s: %0d shadow write pulses, expected %0d", what, shadow_writes - count_before, expected));
  endtask

  task automatic test_shadow_write();
    logic [31:0] value;
    logic [31:0] other;
    read_reg(A_FILTER, value);
    shadow_write_case(A_FILTER, value, 0, "FILTER written with its value");
    other = {value[31:12], value[11:8] == 4'd12 ? 4'd13 : 4'd12, value[7:4],
             value[3:0] == 4'd6 ? 4'd7 : 4'd6};
    shadow_write_case(A_FILTER, other, 1, "FILTER changed");
    shadow_write_case(A_FILTER, other, 0, "FILTER written again with the new value");
    read_reg(A_MS_MIN, value);
    shadow_write_case(A_MS_MIN, value, 0, "MS_MIN written with its value");
    shadow_write_case(A_MS_MIN, value ^ 32'h0000_0100, 1, "MS_MIN changed");
    for (int i = 0; i < 8; i++) begin
      read_reg(A_GAIN0 + 4 * i, value);
      shadow_write_case(A_GAIN0 + 4 * i, value, 0, $sformatf("GAIN_%0d written with its value", i));
      shadow_write_case(A_GAIN0 + 4 * i, value ^ 32'h0001_0001, 1, $sformatf("GAIN_%0d changed", i));
    end
    // another configuration register never counts
    read_reg(A_HOLDOFF, value);
    shadow_write_case(A_HOLDOFF, value ^ 32'h1, 0, "HOLDOFF changed");
  endtask

  task automatic test_holes();
    string name;
    int offset, access, reset_kind, reset, mask;
    bit listed[int];
    logic [31:0] saved[int];
    logic [31:0] data;
    logic [1:0] resp;
    int holes = 0;

    for (int i = 0; i < crs_reg_count(); i++) begin
      crs_reg_entry(i, name, offset, access, reset_kind, reset, mask);
      listed[offset] = 1'b1;
      if (offset < 18'h200 && reset_kind == RESET_FIXED && access != ACCESS_WO &&
          name != "TIME_HI") begin
        read_reg(offset[17:0], data);
        saved[offset] = data;
      end
    end

    for (int address = 0; address < 18'h20000; address += 4) begin
      if (listed.exists(address)) continue;
      if (address >= int'(root_addr(0, 0)) && address <= int'(root_addr(1, 63))) continue;
      expect_read_error(address[17:0], "hole");
      expect_write(address[17:0], $urandom(), SLVERR, "hole");
      holes++;
    end

    foreach (saved[address]) begin
      read_reg(address[17:0], data);
      check(data == saved[address], $sformatf(
            "register %h changed from %h to %h by writes to holes", address, saved[address], data));
    end
    check(holes > 32000, $sformatf("only %0d holes found", holes));
    $display("holes: %0d words read and written", holes);
  endtask

  task automatic test_slverr();
    logic [17:0] holes[$];
    logic [31:0] data;
    holes = {
      18'h01C,
      18'h028,
      18'h02C,
      18'h05C,
      18'h090,
      18'h094,
      18'h098,
      18'h09C,
      18'h0FC,
      18'h108,
      18'h10C,
      18'h118,
      18'h13C,
      18'h15C,
      18'h190,
      18'h19C,
      18'h1BC,
      18'h1CC,
      18'h1DC,
      18'h1E0,
      18'h1FC,
      18'h200,
      18'h0FFC,
      18'h1200,
      18'h1FFC,
      18'h2000,
      18'h10000,
      18'h1FFFC
    };
    for (int i = 0; i < 40; i++) holes.push_back(18'h02000 + ($urandom_range(0, 18'h1DFFF) & ~3));
    foreach (holes[i]) begin
      expect_read_error(holes[i], "undefined address");
      expect_write(holes[i], $urandom(), SLVERR, "undefined address");
    end

    // address bits 1:0 are ignored
    expect_read(A_ID + 3, 32'h43525301, "ID with address bits 1:0 set");

    // ring registers while RING_EN is set, then while a descriptor is reserved
    write_reg(A_CTRL, 32'h6);
    expect_write(A_DESC_BASE, 32'h1000, SLVERR, "DESC_BASE with RING_EN");
    expect_write(A_DESC_COUNT, 32'h5, SLVERR, "DESC_COUNT with RING_EN");
    expect_write(A_PAY_BASE, 32'h2000, SLVERR, "PAY_BASE with RING_EN");
    expect_write(A_PAY_PAGES, 32'h3, SLVERR, "PAY_PAGES with RING_EN");
    check(ctrl_ring_en == 1'b1, "ctrl_ring_en follows CTRL.RING_EN");
    write_reg(A_CTRL, 32'h4);
    ring_busy = 1'b1;
    expect_write(A_DESC_BASE, 32'h1000, SLVERR, "DESC_BASE with a reserved descriptor");
    expect_write(A_PAY_PAGES, 32'h3, SLVERR, "PAY_PAGES with a reserved descriptor");
    ring_busy = 1'b0;
    expect_write(A_DESC_BASE, 32'h1234_56FF, OKAY, "DESC_BASE with the ring stopped");
    expect_read(A_DESC_BASE, 32'h1234_5600, "DESC_BASE low bits");
    check(desc_base == 32'h1234_5600, "desc_base output");
    expect_write(A_PAY_BASE, 32'hABCD_EFFF, OKAY, "PAY_BASE with the ring stopped");
    check(pay_base == 32'hABCD_E000, "pay_base output");
    expect_write(A_DESC_COUNT, 32'h0, SLVERR, "DESC_COUNT of 0");
    expect_write(A_PAY_PAGES, 32'h0, SLVERR, "PAY_PAGES of 0");
    expect_write(A_DESC_COUNT, 32'h9, OKAY, "DESC_COUNT of 9");
    check(desc_count == 4'd9, "desc_count output");

    // consumer moves, forward by at most the published records
    desc_prod = 16'h0005;
    write_reg(A_DESC_CONS, 32'h0003);
    expect_write(A_DESC_CONS, 32'h0006, SLVERR, "DESC_CONS past DESC_PROD");
    expect_write(A_DESC_CONS, 32'h0002, SLVERR, "DESC_CONS backwards");
    expect_read(A_DESC_CONS, 32'h0003, "DESC_CONS after refused moves");
    expect_write(A_DESC_CONS, 32'h0005, OKAY, "DESC_CONS up to DESC_PROD");
    desc_prod = 16'h0002;
    expect_write(A_DESC_CONS, 32'h0001, OKAY, "DESC_CONS wrapping forward");
    check(desc_cons == 16'h0001, "desc_cons output");
    expect_write(A_DESC_CONS, 32'h0003, SLVERR, "DESC_CONS past a wrapped DESC_PROD");
    read_reg(A_PAY_CONS, data);
    pay_prod = data + 32'h100;
    expect_write(A_PAY_CONS, data - 32'h8, SLVERR, "PAY_CONS backwards");
    expect_write(A_PAY_CONS, data + 32'h107, OKAY, "PAY_CONS low bits ignored");
    expect_read(A_PAY_CONS, data + 32'h100, "PAY_CONS");
    check(pay_cons == data + 32'h100, "pay_cons output");
    expect_write(A_PAY_CONS, data + 32'h108, SLVERR, "PAY_CONS past PAY_PROD");
    pay_prod = 32'hFFFF_FFF0;
    expect_write(A_PAY_CONS, 32'hFFFF_FFF0, OKAY, "PAY_CONS up to PAY_PROD");
    pay_prod = 32'h0000_0040;
    expect_write(A_PAY_CONS, 32'h0000_0010, OKAY, "PAY_CONS wrapping forward");
    expect_write(A_PAY_CONS, 32'h0000_0048, SLVERR, "PAY_CONS past a wrapped PAY_PROD");
    read_reg(A_DESC_CONS, data);

    // bank size range
    expect_write(A_BANK_SIZE[1], 32'h0000_0241, SLVERR, "BANK1_SIZE tree count 65");
    expect_write(A_BANK_SIZE[1], 32'h0000_0140, SLVERR, "BANK1_SIZE class count 1");
    expect_write(A_BANK_SIZE[1], 32'h0000_0940, SLVERR, "BANK1_SIZE class count 9");
    expect_write(A_BANK_SIZE[1], 32'h0000_0840, OKAY, "BANK1_SIZE 64 trees 8 classes");
    check(bank_trees[13:7] == 7'd64 && bank_classes[7:4] == 4'd8, "bank size outputs");
    write_reg(A_BANK_SIZE[1], 32'h200);
  endtask

  // interrupt status, enable, set wins over clear, and the irq level

  logic [13:0] irq_expected = '0;

  task automatic cause_pulse(input int cause);
    case (cause)
      0: begin
        cnt_record = 1'b1;
        step();
        cnt_record = 1'b0;
      end
      1: begin
        cnt_drop_slot = 1'b1;
        step();
        cnt_drop_slot = 1'b0;
      end
      2: begin
        cnt_drop_desc_err = 1'b1;
        step();
        cnt_drop_desc_err = 1'b0;
      end
      3: begin
        cnt_payload_err = 1'b1;
        step();
        cnt_payload_err = 1'b0;
      end
      4: begin
        err_valid[0] = 1'b1;
        err_ue[0] = 1'b1;
        err_mem[5:0] = 6'd2;
        err_addr[15:0] = 16'h0042;
        step();
        err_valid[0] = 1'b0;
        err_ue[0] = 1'b0;
      end
      5: begin
        bank_bad_set[1] = 1'b1;
        step();
        bank_bad_set[1] = 1'b0;
      end
      6: begin
        time_late = 1'b1;
        step();
        time_late = 1'b0;
      end
      7: begin
        cnt_watchdog = 1'b1;
        step();
        cnt_watchdog = 1'b0;
      end
      8: begin
        cnt_frame_error = 1'b1;
        step();
        cnt_frame_error = 1'b0;
      end
      11: begin
        err_valid[1] = 1'b1;
        err_mem[11:6] = 6'd17;
        err_addr[31:16] = 16'h0007;
        step();
        err_valid[1] = 1'b0;
      end
      default: ;
    endcase
  endtask

  task automatic test_irq();
    logic [31:0] data;
    logic [1:0] resp;
    int causes[$];
    causes = {0, 1, 2, 3, 4, 5, 6, 7, 8, 11};
    write_reg(A_IRQ_STATUS, 32'h3FFF);
    read_reg(A_IRQ_STATUS, data);
    check(irq == 1'b0, "irq low with nothing enabled");
    foreach (causes[i]) begin
      write_reg(A_IRQ_ENABLE, 32'h0);
      write_reg(A_IRQ_STATUS, 32'h3FFF);
      cause_pulse(causes[i]);
      step(3);
      read_reg(A_IRQ_STATUS, data);
      check(data[causes[i]] == 1'b1, $sformatf("cause %0d not set: status %h", causes[i], data));
      check(irq == 1'b0, $sformatf("irq high for cause %0d while disabled", causes[i]));
      write_reg(A_IRQ_ENABLE, 32'h1 << causes[i]);
      step(2);
      check(irq == 1'b1, $sformatf("irq low for enabled cause %0d", causes[i]));
      write_reg(A_IRQ_STATUS, 32'h1 << causes[i]);
      step(2);
      read_reg(A_IRQ_STATUS, data);
      check(data[causes[i]] == 1'b0, $sformatf("cause %0d not cleared: %h", causes[i], data));
      check(irq == 1'b0, $sformatf("irq still high after clearing cause %0d", causes[i]));
      if (causes[i] == 5) begin
        write_reg(A_CMD, 32'h2);
        wait_init();
      end
    end

    // irq rises in the cycle after the cause, together with the status bit, and falls with it
    write_reg(A_IRQ_STATUS, 32'h3FFF);
    write_reg(A_IRQ_ENABLE, 32'h1 << 8);
    step(2);
    check(irq == 1'b0, "irq low before the cause");
    cnt_frame_error = 1'b1;
    #1;
    check(irq == 1'b0, "irq low in the cycle of the cause");
    step();
    cnt_frame_error = 1'b0;
    check(dut.irq_status_value[8] == 1'b1 && irq == 1'b1,
          "status and irq set one cycle after the cause");
    begin
      logic [1:0] resp;
      bit done;
      done = 0;
      fork
        begin
          axi_write(A_IRQ_STATUS, 32'h1 << 8, resp);
          done = 1;
        end
        begin
          while (!done) begin
            @(negedge clk);
            check(irq == dut.irq_status_value[8], "irq follows the status while it is cleared");
            @(posedge clk);
            #1;
          end
        end
      join
    end
    check(irq == 1'b0, "irq low after the clear");

    // set wins: the cause is held high across the whole clearing write
    for (int i = 0; i < 6; i++) begin
      int cause;
      cause = causes[$urandom_range(0, 3)];
      write_reg(A_IRQ_STATUS, 32'h3FFF);
      write_reg(A_IRQ_ENABLE, 32'h0);
      case (cause)
        0: cnt_record = 1'b1;
        1: cnt_drop_slot = 1'b1;
        2: cnt_drop_desc_err = 1'b1;
        default: cnt_payload_err = 1'b1;
      endcase
      axi_write(A_IRQ_STATUS, 32'h1 << cause, resp);
      cnt_record = 1'b0;
      cnt_drop_slot = 1'b0;
      cnt_drop_desc_err = 1'b0;
      cnt_payload_err = 1'b0;
      read_reg(A_IRQ_STATUS, data);
      check(data[cause] == 1'b1, $sformatf("set lost to a same-cycle clear of cause %0d", cause));
    end

    // the cause rises at the accepting cycle or later and stays up until the response
    for (int delay = 0; delay < 4; delay++) begin
      bit done;
      done = 0;
      write_reg(A_IRQ_STATUS, 32'h3FFF);
      fork
        begin
          axi_write_full(A_IRQ_STATUS, 32'h1, 4'hF, ORDER_SAME, resp);
          done = 1;
        end
        begin
          @(negedge clk);
          while (!(s_axil_awvalid && s_axil_awready)) @(negedge clk);
          repeat (delay) @(posedge clk);
          #1 cnt_record = 1'b1;
          while (!done) step();
          cnt_record = 1'b0;
        end
      join
      read_reg(A_IRQ_STATUS, data);
      check(data[0] == 1'b1, $sformatf(
            "RECORD raised from %0d cycles after the accepting cycle lost", delay));
    end
    write_reg(A_IRQ_STATUS, 32'h3FFF);
    write_reg(A_IRQ_ENABLE, 32'h0);
  endtask

  // counters

  task automatic clear_counters();
    write_reg(A_CMD, 32'h4);
  endtask

  task automatic test_counters();
    int expected[15];
    logic [31:0] data;
    clear_counters();
    for (int i = 0; i < 15; i++) expected[i] = 0;
    for (int n = 0; n < 300; n++) begin
      logic [10:0] pulses;
      pulses = $urandom();
      {cnt_trigger, cnt_record, cnt_drop_slot, cnt_drop_desc, cnt_drop_desc_err, cnt_retrigger,
       cnt_frame_error, cnt_watchdog, cnt_truncated, cnt_payload_err, cnt_cand_expired} = pulses;
      expected[0] += pulses[10];
      expected[1] += pulses[9];
      expected[2] += pulses[8] + pulses[7] + pulses[6];
      expected[3] += pulses[8];
      expected[4] += pulses[7];
      expected[5] += pulses[6];
      expected[6] += pulses[5];
      expected[7] += pulses[4];
      expected[8] += pulses[3];
      expected[12] += pulses[2];
      expected[13] += pulses[1];
      expected[14] += pulses[0];
      step();
    end
    {cnt_trigger, cnt_record, cnt_drop_slot, cnt_drop_desc, cnt_drop_desc_err, cnt_retrigger,
     cnt_frame_error, cnt_watchdog, cnt_truncated, cnt_payload_err, cnt_cand_expired} = '0;
    step();
    for (int i = 0; i < 15; i++) begin
      if (i == 9 || i == 10 || i == 11) continue;
      expect_read(A_TRIGGERS + 4 * i, expected[i], $sformatf("counter %0d", i));
    end
    check(triggers_count == expected[0], "triggers_count output");

    // clear racing increments: the counter holds the increments from the clear cycle on
    for (int i = 0; i < 4; i++) begin
      int after_clear;
      bit cleared;
      bit done;
      logic [1:0] resp;
      after_clear = 0;
      cleared = 0;
      done = 0;
      fork
        begin
          axi_write(A_CMD, 32'h4, resp);
          done = 1;
        end
        begin
          while (!done) begin
            cnt_trigger = $urandom_range(0, 1);
            @(negedge clk);
            if (cnt_clear) cleared = 1;
            if (cleared) after_clear += cnt_trigger;
            @(posedge clk);
            #1;
          end
          cnt_trigger = 1'b0;
        end
      join
      check(cleared, "cnt_clear pulse seen");
      step();
      expect_read(A_TRIGGERS, after_clear, "TRIGGERS after a clear racing increments");
    end

    // increments in exactly the clear cycle, two drops at once
    begin
      logic [1:0] resp;
      clear_counters();
      repeat (3) begin
        cnt_drop_slot = 1'b1;
        step();
        cnt_drop_slot = 1'b0;
      end
      fork
        axi_write(A_CMD, 32'h4, resp);
        begin
          @(negedge clk);
          while (!cnt_clear) @(negedge clk);
          cnt_drop_slot = 1'b1;
          cnt_drop_desc = 1'b1;
          @(posedge clk);
          #1 cnt_drop_slot = 1'b0;
          cnt_drop_desc = 1'b0;
        end
      join
      step();
      expect_read(A_DROPS + 4, 1, "DROP_SLOT incremented in the clear cycle");
      expect_read(A_DROPS, 2, "DROPS with two drops in the clear cycle");
    end
    clear_counters();
  endtask

  // commit

  int apply_pulses = 0;
  always @(posedge clk) if (rst_n && cfg_apply) apply_pulses <= apply_pulses + 1;

  task automatic expect_active(input logic [31:0] window, input logic [31:0] holdoff,
                               input string what);
    expect_read(A_WINDOW + 32'h100, window, {what, ": active WINDOW"});
    expect_read(A_HOLDOFF + 32'h100, holdoff, {what, ": active HOLDOFF"});
    check(cfg_w == window[11:0] && cfg_p == window[26:16] && cfg_holdoff == holdoff[15:0],
          $sformatf("%s: cfg outputs %0d %0d %0d", what, cfg_w, cfg_p, cfg_holdoff));
  endtask

  task automatic commit_and_apply(output bit applied);
    int earlier;
    logic [31:0] data;
    earlier = apply_pulses;
    write_reg(A_COMMIT, 32'h1);
    boundary = 1'b1;
    step(2);
    boundary = 1'b0;
    read_reg(A_COMMIT, data);
    applied = (apply_pulses == earlier + 1);
    check(data[0] == 1'b0, "commit still pending after a boundary");
  endtask

  task automatic test_commit();
    logic [31:0] data;
    logic [31:0] window;
    logic [31:0] generation;
    bit applied;
    int earlier;
    logic [1:0] resp;

    write_reg(A_IRQ_STATUS, 32'h3FFF);
    read_reg(A_STATUS, data);
    generation = data[15:8];

    // held until a boundary
    boundary = 1'b0;
    window = 32'h0200_0800;
    write_reg(A_WINDOW, window);
    write_reg(A_HOLDOFF, 32'h77);
    earlier = apply_pulses;
    write_reg(A_COMMIT, 32'h1);
    step(50);
    expect_read(A_COMMIT, 32'h1, "COMMIT pending");
    read_reg(A_STATUS, data);
    check(data[1] == 1'b1, "STATUS.COMMIT_PENDING");
    expect_active(32'h0100_0400, 32'h400, "before the boundary");
    check(apply_pulses == earlier, "cfg_apply before a boundary");
    boundary = 1'b1;
    step();
    boundary = 1'b0;
    step();
    check(apply_pulses == earlier + 1, "one cfg_apply at the boundary");
    expect_active(window, 32'h77, "after the boundary");
    read_reg(A_STATUS, data);
    check(data[15:8] == generation[7:0] + 1 && cfg_generation == data[15:8], $sformatf(
          "generation after apply: %0d, was %0d", data[15:8], generation));
    read_reg(A_IRQ_STATUS, data);
    check(data[9] == 1'b1, "COMMIT_DONE raised");

    // a boundary in the accepting cycle does not apply, the one after it does
    for (int after = 0; after < 2; after++) begin
      earlier = apply_pulses;
      fork
        axi_write_full(A_COMMIT, 32'h1, 4'hF, ORDER_SAME, resp);
        begin
          @(negedge clk);
          while (!(s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready))
          @(negedge clk);
          if (after == 0) begin
            boundary = 1'b1;
            @(posedge clk);
            #1 boundary = 1'b0;
          end else begin
            @(posedge clk);
            #1 boundary = 1'b1;
            @(posedge clk);
            #1 boundary = 1'b0;
          end
        end
      join
      step(3);
      check(apply_pulses == earlier + after, $sformatf(
            "boundary %0d cycles after the accepting cycle: %0d applies",
            after,
            apply_pulses - earlier
            ));
      if (after == 0) commit_and_apply(applied);
    end

    // refused values, one rule each
    begin
      logic [31:0] bad_values[$];
      logic [17:0] bad_addr  [$];
      bad_addr = {
        A_WINDOW,
        A_WINDOW,
        A_WINDOW,
        A_WINDOW,
        A_WINDOW,
        A_WINDOW,
        A_WINDOW,
        A_COINC,
        A_COINC,
        A_COINC,
        A_FILTER,
        A_FILTER
      };
      bad_values = {
        32'h0080_00E0,  // W 224
        32'h0080_0820,  // W 2080
        32'h0080_0410,  // W not a multiple of 32
        32'h007F_0400,  // P 127
        32'h0408_0800,  // P 1032
        32'h0200_0200,  // P equal to W
        32'h0300_0200,  // P above W
        32'h0040_0000,  // COINC_COUNT 0
        32'h0040_0011,  // COINC_COUNT 17
        32'h0000_0002,  // COINC_WINDOW 0
        32'h0000_0C01,  // HP_SHIFT 1
        32'h0000_030A  // MS_SHIFT 3
      };
      foreach (bad_addr[i]) begin
        logic [31:0] good;
        read_reg(bad_addr[i], good);
        read_reg(A_STATUS, generation);
        write_reg(A_IRQ_STATUS, 32'h3FFF);
        write_reg(bad_addr[i], bad_values[i]);
        earlier = apply_pulses;
        commit_and_apply(applied);
        check(!applied, $sformatf("commit with %h at %h applied", bad_values[i], bad_addr[i]));
        expect_read(A_COMMIT, 32'h2, "COMMIT.REFUSED");
        read_reg(A_STATUS, data);
        check(data[15:8] == generation[15:8], "generation moved on a refused commit");
        read_reg(A_IRQ_STATUS, data);
        check(data[10] == 1'b1 && data[9] == 1'b0, $sformatf("refusal interrupts %h", data));
        read_reg(bad_addr[i] + 32'h100, data);
        check(data != bad_values[i], "refused value reached the active copy");
        write_reg(bad_addr[i], good);
        commit_and_apply(applied);
        check(applied, "commit after a refusal");
        expect_read(A_COMMIT, 32'h0, "REFUSED cleared by the next request");
      end
      // boundaries of the legal ranges are accepted
      write_reg(A_WINDOW, 32'h0080_0100);
      write_reg(A_COINC, 32'h0001_0010);
      write_reg(A_FILTER, 32'h0000_0402);
      commit_and_apply(applied);
      check(applied, "smallest legal window and shifts");
      write_reg(A_WINDOW, 32'h0400_0800);
      write_reg(A_COINC, 32'hFFFF_0001);
      write_reg(A_FILTER, 32'h0000_0F0F);
      commit_and_apply(applied);
      check(applied, "largest legal window and shifts");
      check(
          cfg_coinc_window == 16'hFFFF && cfg_coinc_count == 5'd1 && cfg_hp_shift == 4'hF &&
                cfg_ms_shift == 4'hF,
          "cfg coincidence and filter outputs");
    end

    // every configuration output follows its active copy
    begin
      logic [31:0] gains[8];
      logic [31:0] thresholds[4];
      for (int i = 0; i < 8; i++) begin
        gains[i] = $urandom() & 32'h0FFF0FFF;
        write_reg(A_GAIN0 + 4 * i, gains[i]);
      end
      for (int i = 0; i < 4; i++) begin
        thresholds[i] = $urandom();
        write_reg(A_THRESH0 + 4 * i, thresholds[i]);
      end
      write_reg(A_MS_MIN, 32'hDEAD_BEEF);
      write_reg(A_WATCHDOG, 32'h00AB_CDEF);
      write_reg(A_CLASSIFY, 32'h1234_5600);
      commit_and_apply(applied);
      check(applied, "commit of gains and thresholds");
      for (int c = 0; c < 16; c++) begin
        check(cfg_gain[12*c+:12] == (c[0] ? gains[c/2][27:16] : gains[c/2][11:0]), $sformatf(
              "cfg_gain channel %0d", c));
        check(cfg_thresh[8*c+:8] == thresholds[c/4][8*(c%4)+:8], $sformatf(
              "cfg_thresh channel %0d", c));
      end
      check(
          cfg_ms_min == 32'hDEAD_BEEF && cfg_watchdog == 24'hABCDEF &&
                cfg_lowconf == 24'h123456 && cfg_bank_sel == 1'b0,
          "cfg misc outputs");
    end
    write_reg(A_WINDOW, 32'h0100_0400);
    write_reg(A_HOLDOFF, 32'h400);
    write_reg(A_COINC, 32'h0040_0002);
    write_reg(A_FILTER, 32'h0000_0C0A);
    commit_and_apply(applied);
  endtask

  // banks

  task automatic commit_bank(input int bank, output bit applied);
    logic [31:0] data;
    read_reg(A_CLASSIFY, data);
    write_reg(A_CLASSIFY, {data[31:1], bank[0]});
    commit_and_apply(applied);
  endtask

  task automatic write_node(input int b, input int n, input logic [55:0] word,
                            input logic [1:0] expected, input string what);
    expect_write(node_addr(b, n, 0), word[31:0], expected, {what, " low"});
    expect_write(node_addr(b, n, 1), {8'd0, word[55:32]}, expected, {what, " high"});
  endtask

  task automatic test_banks();
    bit applied;
    logic [31:0] data;
    logic [55:0] word;
    logic [1:0] resp;

    // bank 1 is free after reset, load and read back nodes and roots
    expect_read(A_BANK_STATE[1], 32'h0, "BANK1_STATE free");
    for (int i = 0; i < 30; i++) begin
      int n;
      n = (i < 2) ? i * 8191 : $urandom_range(0, 8191);
      word = {$urandom(), $urandom()};
      write_node(1, n, word, OKAY, "node write to a free bank");
      check(node_mem[1][n] == word, $sformatf(
            "node %0d stored %h, expected %h", n, node_mem[1][n], word));
      expect_read(node_addr(1, n, 0), word[31:0], "node low");
      expect_read(node_addr(1, n, 1), {8'd0, word[55:32]}, "node high");
    end
    for (int t = 0; t < 64; t += 7) begin
      data = $urandom();
      expect_write(root_addr(1, t), data, OKAY, "root write");
      expect_read(root_addr(1, t), data & 32'h1FFF, "root read");
    end
    axi_write_full(node_addr(1, 5, 0), 32'h1, 4'hE, ORDER_SAME, resp);
    check(resp == SLVERR, "node low write without all strobes");
    axi_write_full(node_addr(1, 5, 1), 32'h1, 4'h7, ORDER_SAME, resp);
    check(resp == SLVERR, "node high write without all strobes");
    axi_write_full(root_addr(1, 5), 32'h1, 4'h1, ORDER_SAME, resp);
    check(resp == SLVERR, "root write without all strobes");
    expect_write(A_BANK_ID[1], 32'hBEEF, OKAY, "BANK1_ID");
    expect_write(A_BANK_SIZE[1], 32'h0000_0305, OKAY, "BANK1_SIZE");
    check(bank_id[31:16] == 16'hBEEF && bank_trees[13:7] == 7'd5 && bank_classes[7:4] == 4'd3,
          "bank outputs");

    // use counts from the active selection and the slots
    for (int i = 0; i < 12; i++) begin
      bit v0, v1, b0, b1;
      int use0, use1;
      {v0, v1, b0, b1} = $urandom();
      set_slot(0, v0, b0);
      set_slot(1, v1, b1);
      step(2);
      use0 = (cfg_bank_sel == 0) + (v0 && !b0) + (v1 && !b1);
      use1 = (cfg_bank_sel == 1) + (v0 && b0) + (v1 && b1);
      expect_read(A_BANK_STATE[0], use0, "BANK0_STATE use count");
      expect_read(A_BANK_STATE[1], use1, "BANK1_STATE use count");
      read_reg(A_STATUS, data);
      check(data[3:2] == {v1, v0}, $sformatf("STATUS.SLOT_BUSY %b", data[3:2]));
      expect_write(node_addr(1, 9, 0), 32'h5, use1 == 0 ? OKAY : SLVERR, "node low vs use");
      expect_write(A_BANK_ID[1], 32'h5, use1 == 0 ? OKAY : SLVERR, "BANK1_ID vs use");
      if (use1 != 0) expect_read_error(node_addr(1, 9, 1), "node read of a bank in use");
      expect_write(A_CMD, 32'h2, use1 == 0 ? OKAY : SLVERR, "BANK1_CLEAR vs use");
      if (use1 == 0) wait_init();
    end
    set_slot(0, 0, 0);
    set_slot(1, 0, 0);
    write_reg(A_BANK_ID[1], 32'hBEEF);
    step(2);

    // a clear empties the bank, resets its size and holds accesses until the sweep ends
    write_node(1, 77, 56'h12_3456_789A_BCDE, OKAY, "node before clear");
    write_reg(A_BANK_SIZE[1], 32'h0000_0305);
    expect_write(A_CMD, 32'h2, OKAY, "BANK1_CLEAR");
    read_reg(A_BANK_STATE[1], data);
    check(data[9] == 1'b1, $sformatf("INIT_BUSY during the sweep: %h", data));
    expect_read(A_BANK_SIZE[1], 32'h200, "BANK1_SIZE after a clear");
    expect_read(A_BANK_ID[1], 32'hBEEF, "BANK1_ID kept by a clear");
    begin
      longint started;
      started = cycle;
      expect_read(node_addr(1, 77, 0), 32'h0, "node read held by the sweep");
      check(bank_init_busy[1] == 1'b0 && cycle - started > INIT_CYCLES / 2, $sformatf(
            "read during the sweep answered after %0d cycles", cycle - started));
    end
    check(requests_in_init == 0, $sformatf("%0d bank requests during a sweep", requests_in_init));

    // BAD: set by the tree engine, refuses writes and commits, cleared by BANK_CLEAR
    write_reg(A_IRQ_STATUS, 32'h3FFF);
    begin
      bank_bad_set[1] = 1'b1;
      step();
      bank_bad_set[1] = 1'b0;
    end
    step();
    expect_read(A_BANK_STATE[1], 32'h100, "BANK1_STATE BAD");
    check(bank_bad == 2'b10, "bank_bad output");
    read_reg(A_IRQ_STATUS, data);
    check(data[5] == 1'b1, "BANK_BAD raised");
    write_node(1, 3, 56'h1, SLVERR, "node write to a BAD bank");
    expect_read_error(node_addr(1, 3, 0), "node read of a BAD bank");
    expect_write(A_BANK_ID[1], 32'h1, SLVERR, "BANK1_ID of a BAD bank");
    commit_bank(1, applied);
    check(!applied, "commit selecting a BAD bank applied");
    expect_read(A_COMMIT, 32'h2, "commit of a BAD bank refused");
    // the commit is checked against BAD before a clear of the same cycle
    write_reg(A_COMMIT, 32'h0);
    begin
      int earlier;
      earlier  = apply_pulses;
      boundary = 1'b0;
      write_reg(A_COMMIT, 32'h1);
      fork
        begin
          logic [1:0] clear_resp;
          axi_write_full(A_CMD, 32'h2, 4'hF, ORDER_SAME, clear_resp);
          check(clear_resp == OKAY, "BANK1_CLEAR of a BAD bank");
        end
        begin
          @(negedge clk);
          while (!(s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready))
          @(negedge clk);
          @(posedge clk);
          #1 boundary = 1'b1;
          @(posedge clk);
          #1 boundary = 1'b0;
        end
      join
      check(apply_pulses == earlier, "commit applied in the cycle of the clear of its BAD bank");
      expect_read(A_COMMIT, 32'h2, "commit refused in the cycle of the clear");
    end
    wait_init();
    expect_read(A_BANK_STATE[1], 32'h0, "BANK1_STATE after clearing BAD");
    write_node(1, 3, 56'h00AB_CDEF_0123_4567, OKAY, "node write after the clear");

    // uncorrectable node read
    node_ue[1][3] = 1;
    expect_read_error(node_addr(1, 3, 1), "node with an uncorrectable error");
    node_ue[1].delete();

    // switch to bank 1, bank 0 becomes free and bank 1 is in use
    commit_bank(1, applied);
    check(applied && cfg_bank_sel == 1'b1, "commit selecting bank 1");
    expect_read(A_BANK_STATE[0], 32'h0, "BANK0_STATE after switching");
    expect_read(A_BANK_STATE[1], 32'h1, "BANK1_STATE after switching");
    write_node(1, 4, 56'h1, SLVERR, "node write to the active bank");
    write_node(0, 4, 56'h55_AAAA_5555_AAAA, OKAY, "node write to the freed bank");
    expect_write(A_CMD, 32'h2, SLVERR, "BANK1_CLEAR of the active bank");
    expect_write(A_CMD, 32'h3, SLVERR, "BANK0 and BANK1_CLEAR with bank 1 active");
    check(init_left[0] == 0, "a refused clear started a sweep");

    // reselecting the same bank keeps it in use
    write_reg(A_HOLDOFF, 32'h123);
    commit_and_apply(applied);
    check(applied, "commit keeping bank 1");
    write_node(1, 4, 56'h1, SLVERR, "node write to a reselected bank");

    // a write accepted in the cycle a commit applies that selects the bank completes
    begin
      int earlier;
      boundary = 1'b0;
      read_reg(A_CLASSIFY, data);
      write_reg(A_CLASSIFY, {data[31:1], 1'b0});
      write_reg(A_COMMIT, 32'h1);
      earlier = apply_pulses;
      fork
        begin
          axi_write_full(node_addr(0, 6, 1), 32'h00_1234, 4'hF, ORDER_SAME, resp);
          check(resp == OKAY, "bank write accepted in the cycle of the commit selecting it");
        end
        begin
          @(negedge clk);
          while (!(s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready))
          @(negedge clk);
          boundary = 1'b1;
          @(posedge clk);
          #1 boundary = 1'b0;
        end
      join
      check(apply_pulses == earlier + 1 && cfg_bank_sel == 1'b0, "commit to bank 0 applied");
      write_node(0, 6, 56'h1, SLVERR, "node write to bank 0 after the commit");
    end

    // both banks of the active selection and slots restored to bank 0
    commit_bank(0, applied);
  endtask

  // error log

  task automatic report(input int port, input bit ue, input int mem, input int addr);
    err_valid[port] = 1'b1;
    err_ue[port] = ue;
    err_mem[6*port+:6] = mem;
    err_addr[16*port+:16] = addr;
  endtask

  task automatic test_errlog();
    logic [ 3:0] flipped_word;
    logic [31:0] expected_log [$];
    logic [31:0] data;
    int ce, ue;
    // empty what earlier tests logged
    read_reg(A_ERRLOG_STATUS, data);
    repeat (data[4:0]) write_reg(A_CMD, 32'h8);
    clear_counters();
    expect_read(A_ERRLOG_STATUS, 32'h0, "log emptied before the test");
    write_reg(A_IRQ_STATUS, 32'h3FFF);
    ce = 0;
    ue = 0;

    // three ports in one cycle, logged in memory id order
    report(0, 0, 30, 16'h0101);
    report(1, 1, 8, 16'h0202);
    report(2, 0, 19, 16'h0303);
    step();
    err_valid = '0;
    expected_log = {32'hC008_0202, 32'h8013_0303, 32'h801E_0101};
    ce += 2;
    ue += 1;
    // two more cycles, second batch logged after the first
    report(0, 0, 5, 16'h0404);
    report(2, 1, 4, 16'h0505);
    step();
    err_valid = '0;
    expected_log.push_back(32'hC004_0505);
    expected_log.push_back(32'h8005_0404);
    ce += 1;
    ue += 1;
    step(8);
    expect_read(A_ERRLOG_STATUS, 5, "ERRLOG_STATUS entries");
    expect_read(A_CE, ce, "CE count");
    expect_read(A_UE, ue, "UE count");
    read_reg(A_IRQ_STATUS, data);
    check(data[4] && data[11], $sformatf("UE and CE raised: %h", data));
    foreach (expected_log[i]) begin
      expect_read(A_ERRLOG_ENTRY, expected_log[i], $sformatf("log entry %0d", i));
      write_reg(A_CMD, 32'h8);
    end
    expect_read(A_ERRLOG_ENTRY, 32'h0, "empty log");
    expect_read(A_ERRLOG_STATUS, 0, "empty log status");
    write_reg(A_CMD, 32'h8);
    expect_read(A_ERRLOG_STATUS, 0, "pop of an empty log");

    // overflow after 16 entries, counted all the same
    expected_log.delete();
    for (int i = 0; i < 20; i++) begin
      report(i % 3, i % 2, i, i * 3);
      step();
      err_valid = '0;
      step();
      if (i < 16) expected_log.push_back({1'b1, 1'(i % 2), 8'd0, 6'(i), 16'(i * 3)});
    end
    step(4);
    expect_read(A_ERRLOG_STATUS, 32'h110, "full log with OVERFLOW");
    expect_read(A_CE, ce + 10, "CE count past the full log");
    expect_read(A_UE, ue + 10, "UE count past the full log");
    read_reg(A_IRQ_STATUS, data);
    check(data[13], "ERRLOG_OVERFLOW raised");
    foreach (expected_log[i]) begin
      expect_read(A_ERRLOG_ENTRY, expected_log[i], $sformatf("full log entry %0d", i));
      write_reg(A_CMD, 32'h8);
    end
    expect_read(A_ERRLOG_STATUS, 32'h100, "OVERFLOW kept after the log emptied");
    clear_counters();
    expect_read(A_ERRLOG_STATUS, 32'h0, "OVERFLOW cleared by COUNTERS_CLEAR");
    expect_read(A_CE, 0, "CE cleared");

    // a flipped bit in the log array is corrected on read and logged itself
    report(0, 0, 33, 16'h0ABC);
    step();
    err_valid = '0;
    step(4);
    flipped_word = dut.u_err_log.head;
    dut.u_err_log.u_ram.g_flop.u_ram.mem_array[flipped_word][3] ^= 1'b1;
    expect_read(A_ERRLOG_ENTRY, 32'h8021_0ABC, "log entry read through a corrected bit");
    step(4);
    expect_read(A_ERRLOG_STATUS, 2, "the log's own correction is logged");
    write_reg(A_CMD, 32'h8);
    expect_read(A_ERRLOG_ENTRY, {1'b1, 1'b0, 8'd0, 6'd46, 12'h0, flipped_word}, "log's own entry");
    write_reg(A_CMD, 32'h8);
    clear_counters();

    // the largest counts of every port in one cycle, with no report
    write_reg(A_IRQ_STATUS, 32'h3FFF);
    extra_ce_count = {ERR_PORTS{3'd7}};
    extra_ue_count = {ERR_PORTS{3'd6}};
    step();
    extra_ce_count = '0;
    extra_ue_count = {ERR_PORTS{3'd1}};
    step();
    extra_ue_count = '0;
    step(4);
    expect_read(A_CE, 7 * ERR_PORTS, "CE from the counts of every port");
    expect_read(A_UE, 7 * ERR_PORTS, "UE from the counts of every port");
    expect_read(A_ERRLOG_STATUS, 32'h0, "counts alone log nothing");
    read_reg(A_IRQ_STATUS, data);
    check(data[4] && data[11] && !data[13], $sformatf("UE and CE raised by counts: %h", data));

    // a report that a unit's queue could not hold sets OVERFLOW
    write_reg(A_IRQ_STATUS, 32'h3FFF);
    err_lost[ERR_PORTS-1] = 1'b1;
    step();
    err_lost = '0;
    step(4);
    expect_read(A_ERRLOG_STATUS, 32'h100, "OVERFLOW from a lost unit report");
    expect_read(A_CE, 7 * ERR_PORTS, "a lost report adds no count");
    read_reg(A_IRQ_STATUS, data);
    check(data[13] && !data[4] && !data[11], $sformatf("ERRLOG_OVERFLOW alone raised: %h", data));
    clear_counters();
    expect_read(A_ERRLOG_STATUS, 32'h0, "OVERFLOW cleared by COUNTERS_CLEAR");
  endtask

  // scrub tick, time, record writer errors

  task automatic measure_tick(input int interval);
    longint last;
    int gaps[$];
    write_reg(A_SCRUB, interval);
    step(2);
    @(negedge clk);
    while (!scrub_tick) @(negedge clk);
    last = cycle;
    repeat (4) begin
      @(negedge clk);
      while (!scrub_tick) @(negedge clk);
      gaps.push_back(cycle - last);
      last = cycle;
    end
    #1;
    step();
    foreach (gaps[i])
      check(gaps[i] == ((interval == 0) ? 1 : interval), $sformatf(
            "scrub tick interval %0d: gap %0d", interval, gaps[i]));
  endtask

  task automatic test_misc();
    logic [31:0] data;
    measure_tick(0);
    measure_tick(1);
    measure_tick(2);
    measure_tick(37);
    measure_tick(256);
    write_reg(A_SCRUB, 32'h100);
    check(scrub_en == 1'b1, "scrub_en from CTRL reset value");

    // TIME_HI holds the value latched by the last TIME_LO read
    time_now = 48'hAAAA_1111_2222;
    expect_read(A_TIME_LO, 32'h1111_2222, "TIME_LO");
    time_now = 48'hBBBB_3333_4444;
    expect_read(A_TIME_HI, 32'hAAAA, "TIME_HI latched");
    expect_read(A_TIME_LO, 32'h3333_4444, "TIME_LO again");
    expect_read(A_TIME_HI, 32'hBBBB, "TIME_HI latched again");
    write_reg(A_TIME_LOAD_LO, 32'h8765_4321);
    write_reg(A_TIME_LOAD_HI, 32'hFFFF_0FED);
    check(time_load == 48'h0FED_8765_4321, $sformatf("time_load output %h", time_load));

    axi_err_addr = 32'hCAFE_0100;
    axi_err_info = 3'b110;
    begin
      axi_err_valid = 1'b1;
      step();
      axi_err_valid = 1'b0;
    end
    expect_read(A_AXI_ERR_ADDR, 32'hCAFE_0100, "AXI_ERR_ADDR");
    expect_read(A_AXI_ERR_INFO, 32'h6, "AXI_ERR_INFO");

    // status inputs
    rd_active = 1'b1;
    step();
    read_reg(A_STATUS, data);
    check(data[4] == 1'b1, "STATUS.READOUT_ACTIVE");
    rd_active = 1'b0;
    desc_prod = 16'h4321;
    pay_prod  = 32'h0001_0008;
    expect_read(A_DESC_PROD, 32'h4321, "DESC_PROD follows the record writer");
    expect_read(A_PAY_PROD, 32'h0001_0008, "PAY_PROD follows the record writer");
    check(ctrl_trig_en == 1'b0, "ctrl_trig_en reset");
    write_reg(A_CTRL, 32'h5);
    check(ctrl_trig_en == 1'b1 && scrub_en == 1'b1 && ctrl_ring_en == 1'b0, "CTRL outputs");
    write_reg(A_CTRL, 32'h4);
  endtask

  // tmr upsets through the bound copies

  typedef struct {
    int copy[3];
    int width;
    string path;
    bit counts_fixes;
    bit follows_input;
  } tmr_word_t;
  tmr_word_t words[$];

  function automatic bit has_text(input string text, input string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  task automatic collect_words();
    int by_path[string];
    foreach (crs_tmr_upset_pkg::copy_path[i]) begin
      string path;
      string word_path;
      int copy_index;
      path = crs_tmr_upset_pkg::copy_path[i];
      // ".g_copy[N].u_copy.u_upset" ends every path
      word_path = path.substr(0, path.len() - 26);
      copy_index = path.substr(path.len() - 17, path.len() - 17).atoi();
      if (!by_path.exists(word_path)) begin
        tmr_word_t word;
        word.path = word_path;
        word.width = crs_tmr_upset_pkg::copy_width[i];
        // the TMR_FIX counter and the words that carry a correction to it change with every fix,
        // and the scrub count, the scrub tick and the error log memory's scrubber and read stage
        // words with time
        word.counts_fixes = has_text(word_path, "u_events.g_counter[11].") ||
            has_text(word_path, "u_err_log.u_ram.") ||
            has_text(word_path, "u_events.u_fix_count") || has_text(word_path, "u_events.u_set_held") ||
            has_text(word_path, "u_control.u_scrub_count") || has_text(word_path, "u_control.u_scrub_tick");
        // the error log's held entries load the sources' report ports while nothing is kept
        word.follows_input = has_text(word_path, "u_err_log.g_held[");
        by_path[word_path] = words.size();
        words.push_back(word);
      end
      words[by_path[word_path]].copy[copy_index] = i;
    end
  endtask

  function automatic logic [64:0] copy_now(input int index);
    return crs_tmr_upset_pkg::copy_word[index];
  endfunction

  int flips_done = 0;

  // flips up to four bits at one falling edge and checks the word two cycles later
  task automatic upset(input int word, input int copies[$], input int bits[$]);
    logic [64:0] earlier[3];
    logic [64:0] after  [3];
    step();
    @(negedge clk);
    #1;
    for (int c = 0; c < 3; c++) earlier[c] = copy_now(words[word].copy[c]);
    foreach (copies[i]) begin
      crs_tmr_upset_pkg::request_copy.push_back(words[word].copy[copies[i]]);
      crs_tmr_upset_pkg::request_bit.push_back(bits[i]);
    end
    @(negedge clk);
    #1;
    crs_tmr_upset_pkg::request_copy.delete();
    crs_tmr_upset_pkg::request_bit.delete();
    flips_done++;
    step(2);
    @(negedge clk);
    #1;
    for (int c = 0; c < 3; c++) after[c] = copy_now(words[word].copy[c]);
    if (words[word].follows_input) begin
      check(after[0] == after[1] && after[1] == after[2], $sformatf(
            "%s: copies after the flip %h %h %h", words[word].path, after[0], after[1], after[2]));
    end else if (words[word].counts_fixes) begin
      // a one-bit word keeps odd parity
      check(after[0] == after[1] && after[1] == after[2] && ^after[0] == (words[word].width == 2), $sformatf(
            "%s: copies after the fix %h %h %h", words[word].path, after[0], after[1], after[2]));
    end else begin
      check(after[0] == earlier[0] && after[1] == earlier[0] && after[2] == earlier[0], $sformatf(
            "%s flips %p/%p: copies %h %h %h, before %h",
            words[word].path,
            copies,
            bits,
            after[0],
            after[1],
            after[2],
            earlier[0]
            ));
    end
    note_progress();
  endtask

  logic [17:0] stable_addr [$];
  logic [31:0] stable_value[$];

  task automatic test_tmr();
    logic [31:0] fixes;
    int expected_fixes;
    collect_words();
    check(words.size() >= 70, $sformatf("%0d TMR words found", words.size()));
    $display("tmr: %0d words, %0d copies", words.size(), crs_tmr_upset_pkg::copy_path.size());
    foreach (words[w]) begin
      check(words[w].copy[0] != words[w].copy[1] && words[w].copy[1] != words[w].copy[2], $sformatf(
            "%s: copies not found", words[w].path));
    end

    // make every register hold a mixed pattern so flips of ones and zeros both happen
    write_reg(A_IRQ_ENABLE, 32'h2AAA);
    write_reg(A_TIME_LOAD_LO, 32'hA5A5_5A5A);
    write_reg(A_IRQ_STATUS, 32'h3FFF);
    clear_counters();
    // registers whose value the upsets must leave alone
    stable_addr.delete();
    stable_value.delete();
    for (int i = 0; i < crs_reg_count(); i++) begin
      string name;
      int offset, access, reset_kind, reset, mask;
      logic [31:0] data;
      crs_reg_entry(i, name, offset, access, reset_kind, reset, mask);
      if (name inside {"TIME_LO", "TIME_HI", "IRQ_STATUS", "TMR_FIX", "CE_COUNT", "UE_COUNT",
                       "ERRLOG_ENTRY", "ERRLOG_STATUS"} || offset >= 32'h1000)
        continue;
      read_reg(offset[17:0], data);
      stable_addr.push_back(offset[17:0]);
      stable_value.push_back(data);
    end
    // the first correction sets TMR_FIX in IRQ_STATUS, so that word is then stable
    upset(0, {0}, {0});
    expected_fixes = 1;

    // every single bit of every copy of every word
    foreach (words[w]) begin
      for (int c = 0; c < 3; c++) begin
        for (int b = 0; b < words[w].width; b++) begin
          upset(w, {c}, {b});
          expected_fixes++;
        end
      end
    end
    step(4);
    read_reg(A_TMR_FIX, fixes);
    check(fixes == expected_fixes, $sformatf(
          "TMR_FIX after single flips: %0d, expected %0d", fixes, expected_fixes));

    // the same bit in two copies, and two bits in one copy
    foreach (words[w]) begin
      for (int b = 0; b < words[w].width; b++) begin
        int pair;
        pair = $urandom_range(0, 2);
        upset(w, {pair, (pair + 1) % 3}, {b, b});
        expected_fixes++;
      end
      // every pair of bits in one copy for words up to 16 bits, a random sample above that
      for (int c = 0; c < 3; c++) begin
        if (words[w].width <= 17) begin
          for (int b0 = 0; b0 < words[w].width; b0++) begin
            for (int b1 = b0 + 1; b1 < words[w].width; b1++) begin
              upset(w, {c, c}, {b0, b1});
              expected_fixes++;
            end
          end
        end else begin
          for (int n = 0; n < 12; n++) begin
            int b0, b1;
            b0 = $urandom_range(0, words[w].width - 1);
            b1 = (b0 + 1 + $urandom_range(0, words[w].width - 2)) % words[w].width;
            upset(w, {c, c}, {b0, b1});
            expected_fixes++;
          end
        end
      end
      // different bits in two copies
      for (int n = 0; n < 4; n++) begin
        int b0, b1, c0;
        b0 = $urandom_range(0, words[w].width - 1);
        b1 = $urandom_range(0, words[w].width - 1);
        c0 = $urandom_range(0, 2);
        upset(w, {c0, (c0 + 1 + $urandom_range(0, 1)) % 3}, {b0, b1});
        expected_fixes++;
      end
    end
    // corrections reported by other units, one count per port and cycle
    for (int n = 0; n < 20; n++) begin
      tmr_fix = 2'($urandom_range(0, 3));
      expected_fixes += tmr_fix[0] + tmr_fix[1];
      step();
    end
    tmr_fix = '0;
    step(4);
    read_reg(A_TMR_FIX, fixes);
    check(fixes == expected_fixes, $sformatf(
          "TMR_FIX after double flips: %0d, expected %0d", fixes, expected_fixes));
    // every register reads what it read before the upsets
    foreach (stable_addr[i]) begin
      expect_read(stable_addr[i], stable_value[i], "register after the upsets");
    end
    clear_counters();
  endtask


  // front-end settings held by a pending commit

  typedef struct {
    logic [31:0] filter;
    logic [31:0] ms_min;
    logic [31:0] gain[8];
  } fe_set_t;

  longint shadow_write_cycles[$];
  longint apply_cycles[$];
  longint refuse_cycles[$];
  longint fe_write_cycles[$];

  always @(posedge clk) begin
    if (rst_n && shadow_write) shadow_write_cycles.push_back(cycle);
    if (rst_n && cfg_apply) apply_cycles.push_back(cycle);
    if (rst_n && dut.commit_refuse) refuse_cycles.push_back(cycle);
    // execution cycles of FILTER, MS_MIN and GAIN writes, to confirm that a same-cycle case met
    if (rst_n && dut.wr_reg_first && (dut.wr_word == 7'h13 || dut.wr_word == 7'h14 ||
                                      dut.wr_word[6:3] == 4'h3))
      fe_write_cycles.push_back(cycle);
  end

  function automatic fe_set_t random_fe_set();
    fe_set_t set;
    set.filter = {20'd0, 4'($urandom_range(4, 15)), 4'd0, 4'($urandom_range(2, 15))};
    set.ms_min = $urandom();
    for (int i = 0; i < 8; i++) set.gain[i] = $urandom() & 32'h0FFF0FFF;
    return set;
  endfunction

  function automatic fe_set_t reset_fe_set();
    fe_set_t set;
    set.filter = `CRS_FILTER_RESET;
    set.ms_min = `CRS_MS_MIN_RESET;
    for (int i = 0; i < 8; i++) set.gain[i] = `CRS_GAIN_RESET;
    return set;
  endfunction

  task automatic write_fe_set(input fe_set_t set);
    write_reg(A_FILTER, set.filter);
    write_reg(A_MS_MIN, set.ms_min);
    for (int i = 0; i < 8; i++) write_reg(A_GAIN0 + 4 * i, set.gain[i]);
  endtask

  task automatic expect_written(input fe_set_t set, input string what);
    expect_read(A_FILTER, set.filter, {what, ": FILTER"});
    expect_read(A_MS_MIN, set.ms_min, {what, ": MS_MIN"});
    for (int i = 0; i < 8; i++)
      expect_read(A_GAIN0 + 4 * i, set.gain[i], $sformatf("%s: GAIN_%0d", what, i));
  endtask

  function automatic bit gains_match(input logic [16*12-1:0] gains, input fe_set_t set);
    for (int c = 0; c < 16; c++)
      if (gains[12*c+:12] != (c[0] ? set.gain[c/2][27:16] : set.gain[c/2][11:0])) return 0;
    return 1;
  endfunction

  function automatic void check_shadow(input fe_set_t set, input string what);
    check(shadow_hp_shift == set.filter[3:0] && shadow_ms_shift == set.filter[11:8] &&
          shadow_ms_min == set.ms_min && gains_match(shadow_gain, set), $sformatf(
          "%s: shadow outputs HP %0d MS %0d MS_MIN %h, expected %0d %0d %h, gains %s",
          what, shadow_hp_shift, shadow_ms_shift, shadow_ms_min, set.filter[3:0],
          set.filter[11:8], set.ms_min, gains_match(shadow_gain, set) ? "match" : "differ"));
  endfunction

  function automatic void check_applied(input fe_set_t set, input string what);
    check(cfg_hp_shift == set.filter[3:0] && cfg_ms_shift == set.filter[11:8] &&
          cfg_ms_min == set.ms_min && gains_match(cfg_gain, set), $sformatf(
          "%s: active HP %0d MS %0d MS_MIN %h, expected %0d %0d %h, gains %s",
          what, cfg_hp_shift, cfg_ms_shift, cfg_ms_min, set.filter[3:0], set.filter[11:8],
          set.ms_min, gains_match(cfg_gain, set) ? "match" : "differ"));
  endfunction

  task automatic pulse_boundary();
    boundary = 1'b1;
    step();
    boundary = 1'b0;
    step(2);
  endtask

  // a write whose execution cycle carries a boundary, the cycle after its handshake
  task automatic write_in_boundary(input logic [17:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    fork
      axi_write_full(addr, data, 4'hF, ORDER_SAME, resp);
      begin
        @(negedge clk);
        while (!(s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready))
        @(negedge clk);
        @(posedge clk);
        #1 boundary = 1'b1;
        @(posedge clk);
        #1 boundary = 1'b0;
      end
    join
    check(resp == OKAY, $sformatf("write %h in a boundary cycle: response %0d", addr, resp));
    step(2);
  endtask

  function automatic void clear_marks();
    shadow_write_cycles.delete();
    apply_cycles.delete();
    refuse_cycles.delete();
    fe_write_cycles.delete();
  endfunction

  task automatic expect_commit(input logic [31:0] value, input string what);
    expect_read(A_COMMIT, value, {what, ": COMMIT"});
  endtask

  task automatic test_commit_hold();
    fe_set_t first;
    fe_set_t second;
    fe_set_t third;
    logic [31:0] window;
    logic [31:0] fixes;
    int held_words[$];
    int flips;

    valid_delay_max = 0;
    boundary = 1'b0;
    write_reg(A_IRQ_STATUS, 32'h3FFF);
    read_reg(A_WINDOW, window);

    // writes while no commit is pending reach the front end at once
    first = random_fe_set();
    clear_marks();
    write_fe_set(first);
    step(2);
    check_shadow(first, "no commit pending");
    begin
      fe_set_t earlier_set;
      int changed;
      earlier_set = reset_fe_set();
      changed = (first.filter != earlier_set.filter) + (first.ms_min != earlier_set.ms_min);
      for (int i = 0; i < 8; i++) changed += (first.gain[i] != earlier_set.gain[i]);
      check(shadow_write_cycles.size() == changed, $sformatf(
            "%0d shadow write pulses for %0d changed words", shadow_write_cycles.size(), changed));
    end

    // writes after the COMMIT are held until it is applied
    clear_marks();
    write_reg(A_COMMIT, 32'h1);
    second = random_fe_set();
    write_fe_set(second);
    write_reg(A_WINDOW, 32'h0200_0800);
    step(20);
    expect_commit(32'h1, "writes while pending");
    expect_written(second, "read back while pending");
    check_shadow(first, "while pending");
    check(shadow_write_cycles.size() == 0, $sformatf(
          "%0d shadow write pulses while pending", shadow_write_cycles.size()));
    pulse_boundary();
    check(apply_cycles.size() == 1, $sformatf("%0d applies", apply_cycles.size()));
    check_applied(first, "apply of the held set");
    check(cfg_w == 12'h800 && cfg_p == 11'h200, "WINDOW written while pending is applied with it");
    check_shadow(second, "after the apply");
    check(shadow_write_cycles.size() == 1 && apply_cycles.size() == 1 &&
          shadow_write_cycles[0] == apply_cycles[0], $sformatf(
          "shadow write pulses %p, apply %p", shadow_write_cycles, apply_cycles));
    expect_written(second, "read back after the apply");

    // the next commit applies them
    clear_marks();
    write_reg(A_COMMIT, 32'h1);
    pulse_boundary();
    check_applied(second, "second commit");
    check(shadow_write_cycles.size() == 0, "shadow write pulse at an apply with nothing held");
    write_reg(A_WINDOW, window);

    // a write in the cycle right after the COMMIT's is held, one right before it is applied
    clear_marks();
    third = random_fe_set();
    write_reg(A_GAIN0 + 12, third.gain[3]);
    write_reg(A_COMMIT, 32'h1);
    write_reg(A_GAIN0 + 20, third.gain[5]);
    first = second;
    first.gain[3] = third.gain[3];
    second = first;
    second.gain[5] = third.gain[5];
    step(5);
    check_shadow(first, "GAIN_3 before the COMMIT, GAIN_5 after it");
    pulse_boundary();
    check_applied(first, "GAIN_3 before the COMMIT, GAIN_5 after it");
    check_shadow(second, "GAIN_5 after the apply");
    check(shadow_write_cycles.size() == 2, $sformatf(
          "%0d shadow write pulses for a free and a held write", shadow_write_cycles.size()));

    // a boundary in the COMMIT's own cycle applies at once and holds nothing after it
    clear_marks();
    third = random_fe_set();
    write_in_boundary(A_COMMIT, 32'h1);
    check(apply_cycles.size() == 1, "apply in the COMMIT's cycle");
    check_applied(second, "apply in the COMMIT's cycle");
    write_reg(A_MS_MIN, third.ms_min);
    step(2);
    second.ms_min = third.ms_min;
    check_shadow(second, "write after an immediate apply");
    check(shadow_write_cycles.size() == 1, "write after an immediate apply passed on");

    // a write in the cycle of the apply waits for the next commit
    clear_marks();
    first = second;
    write_reg(A_COMMIT, 32'h1);
    write_reg(A_FILTER, third.filter);
    second.filter = third.filter;
    step(3);
    check_shadow(first, "FILTER held");
    write_in_boundary(A_MS_MIN, ~third.ms_min);
    second.ms_min = ~third.ms_min;
    check(apply_cycles.size() == 1 && fe_write_cycles.size() == 2 &&
          fe_write_cycles[1] == apply_cycles[0], $sformatf(
          "write in the apply cycle did not meet: writes %p, apply %p", fe_write_cycles,
          apply_cycles));
    check_applied(first, "write in the apply cycle");
    check_shadow(second, "after a write in the apply cycle");
    check(shadow_write_cycles.size() == 1 && shadow_write_cycles[0] == apply_cycles[0],
          $sformatf("shadow write pulses %p for a write in the apply cycle", shadow_write_cycles));
    write_reg(A_COMMIT, 32'h1);
    pulse_boundary();
    check_applied(second, "commit after a write in the apply cycle");

    // a refused commit passes the held writes on and applies nothing
    clear_marks();
    first = second;
    third = random_fe_set();
    write_reg(A_WINDOW, 32'h0200_0200);
    write_reg(A_COMMIT, 32'h1);
    write_fe_set(third);
    step(3);
    check_shadow(first, "held by a commit that will be refused");
    write_in_boundary(A_GAIN0, third.gain[0] ^ 32'h0001_0000);
    third.gain[0] ^= 32'h0001_0000;
    check(apply_cycles.size() == 0 && refuse_cycles.size() == 1, "one refusal");
    check(refuse_cycles.size() == 1 && fe_write_cycles.size() == 11 &&
          fe_write_cycles[10] == refuse_cycles[0], "write in the refusal cycle did not meet");
    expect_commit(32'h2, "refused");
    check_applied(second, "refused commit");
    check_shadow(third, "after the refusal");
    check(shadow_write_cycles.size() == 1 && refuse_cycles.size() == 1 &&
          shadow_write_cycles[0] == refuse_cycles[0], $sformatf(
          "shadow write pulses %p at the refusal", shadow_write_cycles));
    write_reg(A_WINDOW, window);
    write_reg(A_COMMIT, 32'h1);
    pulse_boundary();
    check_applied(third, "commit after a refusal");
    second = third;

    // the shift limits are checked in the held set
    clear_marks();
    write_reg(A_FILTER, 32'h0000_0C01);
    write_reg(A_COMMIT, 32'h1);
    write_reg(A_FILTER, 32'h0000_0C06);
    pulse_boundary();
    expect_commit(32'h2, "held HP_SHIFT 1 with a legal FILTER written after the COMMIT");
    check_applied(second, "held HP_SHIFT 1");
    write_reg(A_COMMIT, 32'h1);
    write_reg(A_FILTER, 32'h0000_0301);
    pulse_boundary();
    second.filter = 32'h0000_0C06;
    expect_commit(32'h0, "legal held FILTER with HP_SHIFT 1 and MS_SHIFT 3 written after the COMMIT");
    check_applied(second, "legal held FILTER");
    write_reg(A_COMMIT, 32'h1);
    pulse_boundary();
    expect_commit(32'h2, "FILTER with HP_SHIFT 1 and MS_SHIFT 3 once free");
    write_reg(A_FILTER, second.filter);

    // a COMMIT while one is pending adds nothing
    clear_marks();
    first = second;
    third = random_fe_set();
    write_reg(A_COMMIT, 32'h1);
    write_reg(A_GAIN0 + 28, third.gain[7]);
    second.gain[7] = third.gain[7];
    write_reg(A_COMMIT, 32'h1);
    write_reg(A_MS_MIN, third.ms_min);
    second.ms_min = third.ms_min;
    step(3);
    check_shadow(first, "second COMMIT while pending");
    pulse_boundary();
    check(apply_cycles.size() == 1, "one apply for two COMMIT writes");
    check_applied(first, "second COMMIT while pending");
    check_shadow(second, "after two COMMIT writes");
    expect_commit(32'h0, "after two COMMIT writes");
    pulse_boundary();
    check(apply_cycles.size() == 1, "no second apply for two COMMIT writes");

    // flips of every copy of the held words while they differ from the written values
    write_reg(A_COMMIT, 32'h1);
    pulse_boundary();
    first = second;
    third = random_fe_set();
    write_reg(A_COMMIT, 32'h1);
    write_fe_set(third);
    clear_counters();
    write_reg(A_IRQ_STATUS, 32'h3FFF);
    clear_marks();
    words.delete();
    collect_words();
    foreach (words[w]) if (has_text(words[w].path, "u_config.g_cfg[") &&
                           has_text(words[w].path, ".u_held")) held_words.push_back(w);
    check(held_words.size() == 10, $sformatf("%0d held front-end words found, expected 10",
                                             held_words.size()));
    flips = 0;
    foreach (held_words[n]) begin
      for (int c = 0; c < 3; c++) begin
        for (int b = 0; b < words[held_words[n]].width; b++) begin
          upset(held_words[n], {c}, {b});
          flips++;
          check_shadow(first, $sformatf("%s copy %0d bit %0d flipped", words[held_words[n]].path,
                                        c, b));
        end
      end
    end
    step(4);
    read_reg(A_TMR_FIX, fixes);
    check(fixes == flips && flips > 0, $sformatf(
          "TMR_FIX after %0d flips of the held words: %0d", flips, fixes));
    check(shadow_write_cycles.size() == 0 && apply_cycles.size() == 0,
          "flips of the held words passed something on");
    pulse_boundary();
    check_applied(first, "held set after the flips");
    check_shadow(third, "written set after the flips");
    write_reg(A_COMMIT, 32'h1);
    pulse_boundary();
    check_applied(third, "written set applied after the flips");

    // reset while a commit is pending
    write_reg(A_COMMIT, 32'h1);
    write_fe_set(random_fe_set());
    do_reset(5);
    wait_init();
    clear_marks();
    check_shadow(reset_fe_set(), "reset while pending");
    check_applied(reset_fe_set(), "reset while pending");
    expect_commit(32'h0, "after reset");
    third = reset_fe_set();
    third.gain[2] = 32'h0123_0456;
    write_reg(A_GAIN0 + 8, third.gain[2]);
    step(2);
    check_shadow(third, "write after reset");
    check(shadow_write_cycles.size() == 1, "write after reset passed on");
    clear_counters();
  endtask

  // clears accepted in the cycle of an event

  // drives the stimulus that makes one event for one cycle
  task automatic drive_event(input string kind, input bit on);
    case (kind)
      "trigger": cnt_trigger = on;
      "record": cnt_record = on;
      "drop_slot": cnt_drop_slot = on;
      "drop_desc": cnt_drop_desc = on;
      "drop_desc_err": cnt_drop_desc_err = on;
      "retrigger": cnt_retrigger = on;
      "frame_error": cnt_frame_error = on;
      "watchdog": cnt_watchdog = on;
      "truncated": cnt_truncated = on;
      "payload_err": cnt_payload_err = on;
      "cand_expired": cnt_cand_expired = on;
      "time_late": time_late = on;
      "bank_bad": bank_bad_set[1] = on;
      "boundary": boundary = on;
      "tmr_fix": tmr_fix[0] = on;
      "lost": err_lost[2] = on;
      "ce": begin
        err_valid[1] = on;
        err_ue[1] = 1'b0;
        err_mem[11:6] = 6'd17;
        err_addr[31:16] = 16'h0007;
      end
      "ue": begin
        err_valid[0] = on;
        err_ue[0] = on;
        err_mem[5:0] = 6'd2;
        err_addr[15:0] = 16'h0042;
      end
      default: $fatal(1, "no stimulus named %s", kind);
    endcase
  endtask

  // whether the event reaches the counters and causes in this cycle, to find each stimulus' delay
  function automatic bit event_seen(input bit is_irq, input int index);
    if (is_irq) return dut.u_events.irq_set[index];
    return dut.u_events.counter_inc[index] != 0;
  endfunction

  // the cycles from a stimulus to its event at the counters and causes
  task automatic event_delay(input string kind, input bit is_irq, input int index, output int delay);
    longint start;
    delay = -1;
    step(2);
    start = cycle;
    drive_event(kind, 1'b1);
    for (int n = 0; n < 8 && delay < 0; n++) begin
      @(negedge clk);
      if (event_seen(is_irq, index)) delay = int'(cycle - start);
      if (n == 0) begin
        @(posedge clk);
        #1 drive_event(kind, 1'b0);
      end else step();
    end
    drive_event(kind, 1'b0);
    check(delay >= 0 && delay <= 3, $sformatf("%s reaches %s %0d after %0d cycles", kind,
                                              is_irq ? "cause" : "counter", index, delay));
    step(6);
  endtask

  // One write accepted in cycle b, with AW and W in that cycle, and the event in cycle b + offset.
  task automatic write_with_event(input logic [17:0] addr, input logic [31:0] data,
                                  input string kind, input int delay, input int offset,
                                  output bit irq_after);
    longint accept;
    logic [1:0] resp;
    step();
    accept = cycle + 6;
    fork
      begin
        while (cycle < accept) step();
        s_axil_awvalid = 1'b1;
        s_axil_awaddr = addr;
        s_axil_wvalid = 1'b1;
        s_axil_wdata = data;
        s_axil_wstrb = 4'hF;
        @(negedge clk);
        check(s_axil_awready && s_axil_wready && cycle == accept, $sformatf(
              "write %h not accepted in its planned cycle", addr));
        @(posedge clk);
        #1 s_axil_awvalid = 1'b0;
        s_axil_wvalid = 1'b0;
      end
      begin
        while (cycle < accept + offset - delay) step();
        drive_event(kind, 1'b1);
        step();
        drive_event(kind, 1'b0);
      end
    join
    // irq two cycles after the acceptance, once the clear has executed
    while (cycle < accept + 2) step();
    @(negedge clk);
    irq_after = irq;
    wait_b(resp);
    check(resp == OKAY, $sformatf("write %h: bresp %0d", addr, resp));
    step(6);
  endtask

  task automatic test_clear_race();
    string irq_kind[14];
    string counter_kind[15];
    logic [31:0] data;
    bit irq_after;
    int delay;

    irq_kind = '{"record", "drop_slot", "drop_desc_err", "payload_err", "ue", "bank_bad", "time_late",
                 "watchdog", "frame_error", "boundary", "boundary", "ce", "tmr_fix", "lost"};
    counter_kind = '{"trigger", "record", "drop_desc", "drop_slot", "drop_desc", "drop_desc_err",
                     "retrigger", "frame_error", "watchdog", "ce", "ue", "tmr_fix", "truncated",
                     "payload_err", "cand_expired"};
    do_reset(5);
    wait_init();
    valid_delay_max = 0;
    b_ready_percent = 100;

    // every cause against an RW1C write of its bit: an event in the accepting cycle or later
    // stays set and keeps irq high, one a cycle earlier is cleared
    for (int cause = 0; cause < 14; cause++) begin
      if (cause == 9 || cause == 10) write_reg(A_COMMIT, 32'h1);
      if (cause == 10) write_reg(A_WINDOW, 32'h0);
      event_delay(irq_kind[cause], 1, cause, delay);
      for (int offset = -1; offset <= 1; offset++) begin
        if (cause == 9 || cause == 10) write_reg(A_COMMIT, 32'h1);
        write_reg(A_IRQ_STATUS, 32'h3FFF);
        write_reg(A_IRQ_ENABLE, 32'h1 << cause);
        write_with_event(A_IRQ_STATUS, 32'h1 << cause, irq_kind[cause], delay, offset, irq_after);
        read_reg(A_IRQ_STATUS, data);
        check(data[cause] == (offset >= 0), $sformatf(
              "IRQ_STATUS bit %0d with its clear accepted %0d cycles after the event: %b", cause,
              -offset, data[cause]));
        check(irq_after == (offset >= 0), $sformatf(
              "irq after a clear of bit %0d accepted %0d cycles after the event: %b", cause, -offset,
              irq_after));
      end
      if (cause == 10) write_reg(A_WINDOW, 32'h01000400);
      if (cause == 5) begin
        write_reg(A_CMD, 32'h2);
        wait_init();
      end
    end
    write_reg(A_IRQ_STATUS, 32'h3FFF);
    write_reg(A_IRQ_ENABLE, 32'h0);

    // OVERFLOW against COUNTERS_CLEAR: a lost report at the error port in the accepting cycle or
    // later keeps it set, one a cycle earlier is cleared
    for (int offset = -1; offset <= 2; offset++) begin
      write_reg(A_CMD, 32'h4);
      read_reg(A_ERRLOG_STATUS, data);
      check(!data[8], "OVERFLOW clear before the race");
      write_with_event(A_CMD, 32'h4, "lost", 0, offset, irq_after);
      read_reg(A_ERRLOG_STATUS, data);
      check(data[8] == (offset >= 0), $sformatf(
            "OVERFLOW with COUNTERS_CLEAR accepted %0d cycles after a lost report: %b", -offset,
            data[8]));
    end
    write_reg(A_CMD, 32'h4);

    // every counter against COUNTERS_CLEAR: the count of the accepting cycle is kept. TRIGGERS
    // counts a trigger a cycle after the trigger unit takes it, so its pulse is kept from one
    // cycle later.
    for (int counter = 0; counter < 15; counter++) begin
      int first_kept;
      first_kept = (counter == 0) ? 1 : 0;
      event_delay(counter_kind[counter], 0, counter, delay);
      for (int offset = -1; offset <= 2; offset++) begin
        write_with_event(A_CMD, 32'h4, counter_kind[counter], delay, offset, irq_after);
        read_reg(A_TRIGGERS + 4 * counter, data);
        check(data == ((offset >= first_kept) ? 1 : 0), $sformatf(
              "counter %0d with the clear accepted %0d cycles after its event: %0d", counter, -offset,
              data));
      end
    end
    do_reset(5);
    wait_init();
  endtask

  // single flips of the state words of the slave, the bank window, the counters and the causes
  // while traffic runs: every response and count as without them, one TMR_FIX per flip

  int traffic_flips = 0;
  bit flipping = 0;

  task automatic flip_words(input int targets[$]);
    while (flipping) begin
      int word;
      int copy_index;
      repeat ($urandom_range(3, 20)) step();
      if (!flipping) break;
      word = targets[$urandom_range(0, targets.size() - 1)];
      copy_index = words[word].copy[$urandom_range(0, 2)];
      @(negedge clk);
      #1;
      crs_tmr_upset_pkg::request_copy.push_back(copy_index);
      crs_tmr_upset_pkg::request_bit.push_back(
          $urandom_range(0, crs_tmr_upset_pkg::copy_width[copy_index] - 1));
      @(negedge clk);
      #1;
      crs_tmr_upset_pkg::request_copy.delete();
      crs_tmr_upset_pkg::request_bit.delete();
      traffic_flips++;
    end
  endtask

  task automatic test_upsets_in_traffic();
    string names[$];
    int targets[$];
    int records;
    int irq_errors;
    bit monitor;
    logic [31:0] data;
    logic [55:0] node_word[int];

    names = {"u_axil.u_aw_valid", "u_axil.u_w_valid", "u_axil.u_wr_started", "u_axil.u_write_response",
             "u_axil.u_ar_valid", "u_axil.u_rd_started", "u_axil.u_read_response", "u_bank_window.g_state",
             "u_bank_window.g_node_low", "g_registered.u_inc", "u_counter.u_pending", "u_set_held",
             "u_fix_count", "u_events.u_irq", "u_scrub_count", "u_scrub_tick", "u_read.u_log_wait", "u_banks.g_check",
             "u_bank_clear", "u_clear_hold", "u_axil.g_aw_addr", "u_axil.g_w_lane", "u_axil.g_ar_addr",
             "u_axil.g_r_lane", "u_err_log.g_source", "u_err_log.u_head", "u_err_log.u_tail", "u_err_log.u_count",
             "u_err_log.u_cause", "u_err_log.u_overflow"};
    do_reset(5);
    wait_init();
    words.delete();
    collect_words();
    foreach (names[n]) begin
      int found;
      found = 0;
      foreach (words[w]) begin
        if (has_text(words[w].path, names[n])) begin
          targets.push_back(w);
          found++;
        end
      end
      check(found > 0, $sformatf("no TMR word %s to flip", names[n]));
    end
    if (targets.size() == 0) return;
    clear_counters();
    write_reg(A_IRQ_STATUS, 32'h3FFF);

    // irq follows the voted status and enable in every cycle
    irq_errors = 0;
    monitor = 1;
    fork
      while (monitor) begin
        @(negedge clk);
        if (irq !== |(dut.irq_status_value & dut.irq_enable_value)) irq_errors++;
      end
    join_none

    records = 0;
    traffic_flips = 0;
    flipping = 1;
    fork
      flip_words(targets);
      begin
        // register traffic with backpressure, then bank words written and read back
        test_random_traffic(150);
        for (int i = 0; i < 40; i++) begin
          int n;
          n = $urandom_range(0, 8191);
          node_word[n] = {$urandom(), $urandom()};
          write_node(1, n, node_word[n], OKAY, "node write under flips");
          if ($urandom_range(0, 1)) expect_read(node_addr(1, n, 0), node_word[n][31:0], "node low under flips");
        end
        foreach (node_word[n]) begin
          check(node_mem[1][n] == node_word[n], $sformatf(
                "node %0d stored %h under flips, expected %h", n, node_mem[1][n], node_word[n]));
          expect_read(node_addr(1, n, 1), {8'd0, node_word[n][55:32]}, "node high under flips");
        end
        flipping = 0;
      end
      begin
        // records counted all along
        while (flipping) begin
          cnt_record = ($urandom_range(0, 4) == 0);
          step();
          records += cnt_record;
        end
        cnt_record = 1'b0;
      end
    join
    step(8);
    monitor = 0;
    check(irq_errors == 0, $sformatf("irq differed from the voted causes in %0d cycles", irq_errors));
    check(traffic_flips > 50, $sformatf("only %0d flips under traffic", traffic_flips));
    expect_read(A_TRIGGERS + 4, records, "RECORDS under flips");
    expect_read(A_TMR_FIX, traffic_flips, "TMR_FIX, one per flip under traffic");
    clear_counters();
    write_reg(A_IRQ_STATUS, 32'h3FFF);
  endtask

  // upsets of the read data while a read waits for RREADY

  bit watch_rdata = 0;
  logic [31:0] rdata_expected;
  int rdata_errors = 0;

  // the master samples RDATA at the rising edge, so it is checked there
  always @(posedge clk) begin
    if (watch_rdata && s_axil_rvalid) begin
      checks++;
      if (s_axil_rdata !== rdata_expected) begin
        rdata_errors++;
        errors++;
        $error("RDATA %h while the read waits, expected %h", s_axil_rdata, rdata_expected);
      end
    end
  end

  task automatic test_read_data_upsets();
    int lanes[$];
    logic [17:0] addr[2];
    logic [31:0] value[2];
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] fixes;
    int flips;
    logic [15:0] desc_prod_before;

    words.delete();
    collect_words();
    foreach (words[w]) begin
      if (has_text(words[w].path, "u_axil.g_r_lane")) lanes.push_back(w);
    end
    check(lanes.size() == 4, $sformatf("%0d TMR words of the read data, expected 4", lanes.size()));
    if (lanes.size() == 0) return;

    // a DESC_PROD of 91, whose bit 5 flipped would read 123, and a mixed pattern in every byte
    desc_prod_before = desc_prod;
    desc_prod = 16'd91;
    write_reg(A_TIME_LOAD_LO, 32'hC35A_A53C);
    addr[0]  = A_DESC_PROD;
    value[0] = 32'd91;
    addr[1]  = A_TIME_LOAD_LO;
    value[1] = 32'hC35A_A53C;
    clear_counters();
    flips = 0;
    rdata_errors = 0;

    for (int r = 0; r < 2; r++) begin
      foreach (lanes[l]) begin
        for (int c = 0; c < 3; c++) begin
          int copy_index;
          copy_index = words[lanes[l]].copy[c];
          check(r_seen_resp.size() == 0, "read data upsets start with a stale response");
          r_ready_percent = 0;
          step();
          send_ar(addr[r], 0);
          while (!s_axil_rvalid) step();
          rdata_expected = value[r];
          watch_rdata = 1;

          // every bit of the copy in turn, each corrected before the next
          for (int b = 0; b < words[lanes[l]].width; b++) begin
            @(negedge clk);
            #1;
            crs_tmr_upset_pkg::request_copy.push_back(copy_index);
            crs_tmr_upset_pkg::request_bit.push_back(b);
            @(negedge clk);
            #1;
            crs_tmr_upset_pkg::request_copy.delete();
            crs_tmr_upset_pkg::request_bit.delete();
            flips++;
            step(2);
          end
          step(2);
          check(s_axil_rvalid, "the read waits through the upsets");

          r_ready_percent = 100;
          wait_r(resp, data);
          watch_rdata = 0;
          check(resp == OKAY && data == value[r], $sformatf(
                "read %h with lane %0d copy %0d flipped: %h resp %0d, expected %h OKAY",
                addr[r], l, c, data, resp, value[r]));
        end
      end
    end

    check(rdata_errors == 0, $sformatf("RDATA changed in %0d cycles under upsets", rdata_errors));
    step(4);
    read_reg(A_TMR_FIX, fixes);
    check(fixes == flips, $sformatf("TMR_FIX after %0d read data flips: %0d", flips, fixes));
    clear_counters();
    desc_prod = desc_prod_before;
  endtask

  // reset in mid-transfer and an access in the first cycle after reset

  bit in_reset_check = 0;

  // while reset is low no port accepts a transfer
  always @(negedge clk) begin
    if (!rst_n) begin
      checks++;
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid ||
          irq) begin
        errors++;
        $error("a ready or valid is high in reset: aw %b w %b ar %b b %b r %b irq %b",
               s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, irq);
      end
    end
  end

  task automatic test_reset_mid_transfer();
    logic [31:0] data;
    logic [ 1:0] resp;

    // a pending interrupt, a write waiting on B and a read waiting on R
    write_reg(A_IRQ_ENABLE, 32'h1);
    begin
      cnt_record = 1'b1;
      step();
      cnt_record = 1'b0;
    end
    step(3);
    check(irq == 1'b1, "irq before the reset");
    b_ready_percent = 0;
    r_ready_percent = 0;
    step();
    fork
      begin
        send_aw(A_HOLDOFF, 0);
      end
      begin
        send_w(32'h5555, 4'hF, 0);
      end
      begin
        send_ar(A_ID, 0);
      end
    join
    step(3);
    check(s_axil_bvalid && s_axil_rvalid, "B and R held by the master before the reset");
    // reset lands while B and R are held and a new AW is presented
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = A_TIME_LOAD_LO;
    @(negedge clk);
    rst_n = 1'b0;
    ring_init_busy = 1'b1;
    @(negedge clk);
    check(!s_axil_awready && !s_axil_bvalid && !s_axil_rvalid && !irq,
          "outputs in the first reset cycle");
    step(4);
    s_axil_awvalid  = 1'b0;
    b_ready_percent = 100;
    r_ready_percent = 100;
    b_seen.delete();
    r_seen_resp.delete();
    r_seen_data.delete();
    b_seen_cycle.delete();
    r_seen_cycle.delete();

    // the access is presented so that its handshake falls in the first cycle after reset
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = A_TIME_LOAD_LO;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = 32'h1357_9BDF;
    s_axil_wstrb = 4'hF;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = A_HOLDOFF;
    rst_n = 1'b1;
    @(negedge clk);
    check(s_axil_awready && s_axil_wready && s_axil_arready,
          "AW, W and AR accepted in the first cycle after reset");
    @(posedge clk);
    #1;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    wait_b(resp);
    check(resp == OKAY, "write in the first cycle after reset");
    wait_r(resp, data);
    check(resp == OKAY && data == 32'h400, $sformatf(
          "read in the first cycle after reset: HOLDOFF %h, expected the reset value 400", data));
    expect_read(A_TIME_LOAD_LO, 32'h1357_9BDF, "write taken in the first cycle after reset");
    expect_read(A_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
    expect_read(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    check(irq == 1'b0, "irq after reset");

    // a bank access in the first cycle after reset is held until the sweep ends
    do_reset(3);
    begin
      longint started;
      started = cycle;
      expect_read(node_addr(1, 1, 0), 32'h0, "bank read right after reset");
      check(cycle - started >= INIT_CYCLES - 5, $sformatf(
            "bank read right after reset answered after %0d cycles", cycle - started));
    end
    wait_init();
  endtask


  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    $display("tb_regfile seed %0d", seed);
    load_addresses();
    for (int b = 0; b < 2; b++) clear_bank(b);
    init_left[0] = INIT_CYCLES;
    init_left[1] = INIT_CYCLES;
    do_reset(5);
    wait_init();

    if ($test$plusargs("shadow_write")) begin
      test_shadow_write();
      if (errors == 0 && checks > 0) $display("RESULT tb_regfile PASS checks=%0d", checks);
      else $display("RESULT tb_regfile FAIL errors=%0d", errors);
      $finish;
    end

    if ($test$plusargs("commit_hold")) begin
      test_commit_hold();
      if (errors == 0 && checks > 0) $display("RESULT tb_regfile PASS checks=%0d", checks);
      else $display("RESULT tb_regfile FAIL errors=%0d", errors);
      $finish;
    end

    if ($test$plusargs("holes")) begin
      test_holes();
      if (errors == 0 && checks > 0) $display("RESULT tb_regfile PASS checks=%0d", checks);
      else $display("RESULT tb_regfile FAIL errors=%0d", errors);
      $finish;
    end

    if ($test$plusargs("read_upsets")) begin
      test_read_data_upsets();
      if (errors == 0 && checks > 0) $display("RESULT tb_regfile PASS checks=%0d", checks);
      else $display("RESULT tb_regfile FAIL errors=%0d", errors);
      $finish;
    end

    test_reset_and_access();
    $display("reset and access done, checks %0d errors %0d", checks, errors);
    test_write_orders();
    test_same_cycle();
    test_random_traffic(400);
    $display("axi done, checks %0d errors %0d", checks, errors);
    test_slverr();
    test_irq();
    test_counters();
    $display("slverr, irq, counters done, checks %0d errors %0d", checks, errors);
    test_commit();
    $display("commit done at cycle %0d checks %0d errors %0d", cycle, checks, errors);
    test_banks();
    $display("commit and banks done, checks %0d errors %0d", checks, errors);
    test_errlog();
    test_misc();
    test_tmr();
    test_read_data_upsets();
    $display("errlog, misc, tmr done, checks %0d errors %0d", checks, errors);
    test_reset_mid_transfer();
    test_clear_race();
    $display("clear race done, checks %0d errors %0d", checks, errors);
    test_upsets_in_traffic();
    $display("upsets in traffic done, checks %0d errors %0d", checks, errors);

    if (errors == 0 && checks > 0) $display("RESULT tb_regfile PASS checks=%0d", checks);
    else $display("RESULT tb_regfile FAIL errors=%0d", errors);
    $finish;
  end

endmodule
