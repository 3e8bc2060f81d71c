module tb_formal_sva;

  localparam CYCLES = 20000;
  localparam RESET_AT = 9000;
  localparam TMR_W = 8;
  localparam [TMR_W-1:0] TMR_RESET = 8'h5a;

  bit clk = 1'b0;
  logic rst_n = 1'b0;
  int seed = 1;

  always #5 clk = ~clk;

  // tmr word
  logic             tmr_wr_en = 1'b0;
  logic [TMR_W-1:0] tmr_wr_data = '0;
  wire  [TMR_W-1:0] tmr_value;
  wire              tmr_fix;
  int               flips_left = 2;
  int               tmr_flips = 0;

  crs_tmr_word #(
      .WIDTH(TMR_W),
      .RESET(TMR_RESET)
  ) u_tmr (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(tmr_wr_en),
      .wr_data(tmr_wr_data),
      .value(tmr_value),
      .fix(tmr_fix)
  );

  task automatic flip_copy(input int copy, input int position);
    case (copy)
      0: u_tmr.g_copy[0].u_copy.word_reg[position] = ~u_tmr.g_copy[0].u_copy.word_reg[position];
      1: u_tmr.g_copy[1].u_copy.word_reg[position] = ~u_tmr.g_copy[1].u_copy.word_reg[position];
      default:
      u_tmr.g_copy[2].u_copy.word_reg[position] = ~u_tmr.g_copy[2].u_copy.word_reg[position];
    endcase
  endtask

  // secded pair
  logic [55:0] sec_data = '0;
  logic [63:0] sec_error = '0;
  logic [ 1:0] sec_flips = '0;
  wire  [63:0] sec_code;
  wire  [55:0] sec_decoded;
  wire         sec_ce;
  wire         sec_ue;
  wire  [ 7:0] sec_syndrome;

  crs_secded_enc #(
      .DATA_W(56)
  ) u_enc (
      .data(sec_data),
      .code(sec_code)
  );

  crs_secded_dec #(
      .DATA_W(56)
  ) u_dec (
      .code(sec_code ^ sec_error),
      .data(sec_decoded),
      .ce(sec_ce),
      .ue(sec_ue),
      .syndrome(sec_syndrome)
  );

  crs_secded_sva #(
      .DATA_W(56)
  ) u_secded_sva (
      .clk(clk),
      .data(sec_data),
      .flips(sec_flips),
      .decoded(sec_decoded),
      .ce(sec_ce),
      .ue(sec_ue)
  );

  // record writer with a random memory
  logic        req_valid = 1'b0;
  wire         req_ready;
  logic [ 1:0] req_kind = '0;
  logic [31:0] req_addr = '0;
  logic [ 4:0] req_beats = 5'd1;
  logic        req_slot = 1'b0;
  logic        pay_valid = 1'b0;
  logic [63:0] pay_data = '0;
  logic        ds_valid = 1'b0;
  logic [63:0] ds_data = '0;
  logic        awready = 1'b0;
  logic        wready = 1'b0;
  logic        bvalid = 1'b0;
  logic [ 1:0] bresp = 2'b00;
  wire         awvalid;
  wire         wvalid;
  wire         wlast;
  wire         bready;
  int          aw_count = 0;
  int          wlast_count = 0;
  int          b_count = 0;
  int          bursts = 0;

  crs_axi_writer u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_kind(req_kind),
      .req_addr(req_addr),
      .req_beats(req_beats),
      .req_slot(req_slot),
      .pay_valid(pay_valid),
      .pay_data(pay_data),
      .pay_ue(1'b0),
      .pay_ready(),
      .pay_ue_valid(),
      .pay_ue_slot(),
      .w_check_ce(),
      .w_check_ue(),
      .w_check_desc(),
      .w_check_slot(),
      .ds_valid(ds_valid),
      .ds_data(ds_data),
      .ds_ready(),
      .b_valid(),
      .b_desc(),
      .b_slot(),
      .b_resp(),
      .b_addr(),
      .idle(),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awaddr(),
      .m_axi_awlen(),
      .m_axi_awsize(),
      .m_axi_awburst(),
      .m_axi_awcache(),
      .m_axi_awprot(),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_wdata(),
      .m_axi_wstrb(),
      .m_axi_wlast(wlast),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_bresp(bresp)
  );

  // the memory answers each burst once its address and last beat are in
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count    <= 0;
      wlast_count <= 0;
      b_count     <= 0;
    end else begin
      if (awvalid && awready) aw_count <= aw_count + 1;
      if (wvalid && wready && wlast) wlast_count <= wlast_count + 1;
      if (bvalid && bready) b_count <= b_count + 1;
      if (bvalid && bready) bursts <= bursts + 1;
    end
  end

  // stimulus on the falling edge
  always @(negedge clk) begin
    int copy;
    int position;

    // flips within one cycle meet before the refresh can mend the first
    if (flips_left > 0 && $urandom_range(3) == 0) begin
      repeat ($urandom_range(flips_left, 1)) begin
        copy = $urandom_range(2);
        position = $urandom_range(TMR_W);
        flip_copy(copy, position);
        flips_left--;
        tmr_flips++;
      end
    end
    tmr_wr_en   = ($urandom_range(7) == 0);
    tmr_wr_data = TMR_W'($urandom);
    if (tmr_wr_en || !rst_n) flips_left = 2;

    sec_data  = {$urandom, $urandom};
    sec_flips = 2'($urandom_range(2));
    sec_error = '0;
    while ($countones(sec_error) < sec_flips) sec_error[$urandom_range(63)] = 1'b1;

    if (!req_valid || req_ready) begin
      req_valid = ($urandom_range(3) == 0);
      req_kind  = 2'($urandom_range(2));
      req_addr  = $urandom & 32'hFFFF_FFF8;
      req_beats = 5'($urandom_range(16, 1));
      req_slot  = 1'($urandom);
    end
    pay_valid = ($urandom_range(3) != 0);
    pay_data  = {$urandom, $urandom};
    ds_valid  = ($urandom_range(3) != 0);
    ds_data   = {$urandom, $urandom};
    awready   = ($urandom_range(2) != 0);
    wready    = ($urandom_range(3) != 0);
    if (!bvalid || bready) begin
      bvalid = rst_n && b_count < aw_count && b_count < wlast_count && $urandom_range(1) == 0;
      bresp  = $urandom_range(1) ? 2'b00 : 2'b10;
    end
  end

  // reset at the start and once under traffic
  initial begin
    int checks;
    int errors;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (RESET_AT) @(posedge clk);
    @(negedge clk) rst_n = 1'b0;
    bvalid = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (CYCLES - RESET_AT) @(posedge clk);

    checks = u_tmr.u_sva.checks + u_secded_sva.checks + u_writer.u_sva.checks;
    errors = u_tmr.u_sva.errors + u_secded_sva.errors + u_writer.u_sva.errors;
    $display("tmr flips %0d, bursts answered %0d", tmr_flips, bursts);
    if (errors == 0 && tmr_flips > 0 && bursts > 0 && u_tmr.u_sva.checks > 0 &&
        u_secded_sva.checks > 0 && u_writer.u_sva.checks > 0)
      $display("RESULT tb_formal_sva PASS checks=%0d", checks);
    else
      $display("RESULT tb_formal_sva FAIL errors=%0d checks=%0d flips=%0d bursts=%0d", errors,
               checks, tmr_flips, bursts);
    $finish;
  end

endmodule
