module crs_axi_writer (
    input clk,
    input rst_n,

    // burst requests in the order their data leaves the sources
    input         req_valid,
    output        req_ready,
    input  [ 1:0] req_kind,
    input  [31:0] req_addr,
    input  [ 4:0] req_beats,
    input         req_slot,

    // payload words
    input         pay_valid,
    input  [63:0] pay_data,
    input         pay_ue,
    output        pay_ready,
    output        pay_ue_valid,
    output        pay_ue_slot,

    // check of the W data register as its beat is taken, a cycle late
    output        w_check_ce,
    output        w_check_ue,
    output        w_check_desc,
    output        w_check_slot,

    // descriptor words
    input         ds_valid,
    input  [63:0] ds_data,
    output        ds_ready,

    // write responses
    output        b_valid,
    output        b_desc,
    output        b_slot,
    output [ 1:0] b_resp,
    output [31:0] b_addr,
    output        idle,
    output        tmr_fix,

    // axi4 write master
    output        m_axi_awvalid,
    input         m_axi_awready,
    output [31:0] m_axi_awaddr,
    output [ 7:0] m_axi_awlen,
    output [ 2:0] m_axi_awsize,
    output [ 1:0] m_axi_awburst,
    output [ 3:0] m_axi_awcache,
    output [ 2:0] m_axi_awprot,
    output        m_axi_wvalid,
    input         m_axi_wready,
    output [63:0] m_axi_wdata,
    output [ 7:0] m_axi_wstrb,
    output        m_axi_wlast,
    input         m_axi_bvalid,
    output        m_axi_bready,
    input  [ 1:0] m_axi_bresp
);

  localparam [1:0] KIND_PAY = 2'd0;
  localparam [1:0] KIND_DESC = 2'd1;
  localparam [1:0] KIND_DISCARD = 2'd2;
  localparam [2:0] MAX_OUTSTANDING = 3'd4;
  localparam WQ_DEPTH = 8;
  localparam WQ_PTR_W = 3;
  localparam BQ_DEPTH = 4;
  localparam BQ_PTR_W = 2;
  localparam [2:0] SIZE_8_BYTES = 3'd3;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;
  localparam W_ENTRY_W = 66;
  localparam W_CHECK_W = 8;

  // control state, voted values of the TMR words below
  wire                awvalid_reg;
  wire [        31:0] awaddr_reg;
  wire [         3:0] awlen_reg;
  wire [         2:0] outstanding_reg;
  wire [WQ_PTR_W-1:0] wq_head_reg;
  wire [WQ_PTR_W-1:0] wq_tail_reg;
  wire [  WQ_PTR_W:0] wq_count_reg;
  wire [BQ_PTR_W-1:0] bq_head_reg;
  wire [BQ_PTR_W-1:0] bq_tail_reg;
  wire                w_active_reg;
  wire [         1:0] w_kind_reg;
  wire [         4:0] w_left_reg;
  wire                w_slot_reg;
  wire                wvalid_reg;
  wire                wlast_reg;

  reg                 awvalid_next;
  reg  [        31:0] awaddr_next;
  reg  [         3:0] awlen_next;
  reg                 w_active_next;
  reg  [         1:0] w_kind_next;
  reg  [         4:0] w_left_next;
  reg                 w_slot_next;
  reg                 wvalid_next;
  reg                 wlast_next;
  wire [         2:0] outstanding_next;
  wire [WQ_PTR_W-1:0] wq_head_next;
  wire [WQ_PTR_W-1:0] wq_tail_next;
  wire [  WQ_PTR_W:0] wq_count_next;
  wire [BQ_PTR_W-1:0] bq_head_next;
  wire [BQ_PTR_W-1:0] bq_tail_next;

  // queue entries, each a TMR word written when the request is taken
  wire [         1:0] wq_kind         [0:WQ_DEPTH-1];
  wire [         4:0] wq_beats        [0:WQ_DEPTH-1];
  wire [WQ_DEPTH-1:0] wq_slot;
  wire [BQ_DEPTH-1:0] bq_desc;
  wire [BQ_DEPTH-1:0] bq_slot;
  wire [        31:0] bq_addr         [0:BQ_DEPTH-1];
  reg  [        63:0] wdata_reg;
  reg                 wdata_desc_reg;
  reg                 wdata_slot_reg;
  reg  [W_CHECK_W-1:0] wdata_check_reg;
  // verilator lint_off UNUSEDSIGNAL
  // only the check bits of the encoded entry are stored
  wire [W_ENTRY_W+W_CHECK_W-1:0] w_entry_code;
  // verilator lint_on UNUSEDSIGNAL
  wire [W_ENTRY_W-1:0] w_entry;
  wire                w_entry_ce;
  wire                w_entry_ue;
  wire                w_check_ce_word;
  wire                w_check_ue_word;
  wire                w_check_desc_word;
  wire                w_check_slot_word;
  wire                w_check_fix;
  // verilator lint_off UNUSEDSIGNAL
  // the corrected entry and the flags carry all that the writer needs
  wire [W_CHECK_W-1:0] w_entry_syndrome;
  // verilator lint_on UNUSEDSIGNAL

  wire [         3:0] word_fix;
  wire [WQ_DEPTH-1:0] wq_fix;
  wire [BQ_DEPTH-1:0] bq_fix;
  wire [BQ_DEPTH-1:0] bq_addr_fix;

  wire                accept;
  wire                accept_burst;
  wire                aw_done;
  wire                b_done;
  wire                w_start;
  wire                w_room;
  wire                w_source_valid;
  wire [        63:0] w_source_data;
  wire                w_load;
  wire                discard_pop;
  wire                w_step;

  // requests
  assign req_ready = !awvalid_reg && (outstanding_reg != MAX_OUTSTANDING) &&
      (wq_count_reg != WQ_DEPTH[WQ_PTR_W:0]);
  assign accept = req_valid && req_ready;
  assign accept_burst = accept && (req_kind != KIND_DISCARD);
  assign aw_done = m_axi_awvalid && m_axi_awready;
  assign b_done = m_axi_bvalid && m_axi_bready;

  // address channel
  always @(*) begin
    awvalid_next = awvalid_reg;
    awaddr_next  = awaddr_reg;
    awlen_next   = awlen_reg;
    if (accept_burst) begin
      awvalid_next = 1'b1;
      awaddr_next  = req_addr;
      awlen_next   = req_beats[3:0] - 4'd1;
    end else if (aw_done) begin
      awvalid_next = 1'b0;
    end
  end

  // The address is voted with the valid bit, because a flipped address or length while the
  // interconnect holds AWREADY low would write outside the rings or break the burst's beat count.
  crs_tmr_word #(
      .WIDTH(37),
      .RESET(37'd0)
  ) u_aw_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({awvalid_next, awaddr_next, awlen_next}),
      .value({awvalid_reg, awaddr_reg, awlen_reg}),
      .fix(word_fix[0])
  );

  // a burst counts as outstanding from its address to its response
  assign outstanding_next = outstanding_reg + {2'd0, accept_burst} - {2'd0, b_done};

  // data queue, discards included so that payload words leave in order
  assign wq_tail_next = wq_tail_reg + {{(WQ_PTR_W - 1) {1'b0}}, accept};
  assign wq_head_next = wq_head_reg + {{(WQ_PTR_W - 1) {1'b0}}, w_start};
  assign wq_count_next = wq_count_reg + {{WQ_PTR_W{1'b0}}, accept} - {{WQ_PTR_W{1'b0}}, w_start};

  // response queue
  assign bq_tail_next = bq_tail_reg + {{(BQ_PTR_W - 1) {1'b0}}, accept_burst};
  assign bq_head_next = bq_head_reg + {{(BQ_PTR_W - 1) {1'b0}}, b_done};

  crs_tmr_word #(
      .WIDTH(3 + 3 * WQ_PTR_W + 1 + 2 * BQ_PTR_W),
      .RESET({(3 + 3 * WQ_PTR_W + 1 + 2 * BQ_PTR_W) {1'b0}})
  ) u_queue_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        outstanding_next, wq_head_next, wq_tail_next, wq_count_next, bq_head_next, bq_tail_next
      }),
      .value({outstanding_reg, wq_head_reg, wq_tail_reg, wq_count_reg, bq_head_reg, bq_tail_reg}),
      .fix(word_fix[1])
  );

  genvar entry;
  generate
    for (entry = 0; entry < WQ_DEPTH; entry = entry + 1) begin : g_wq
      crs_tmr_word #(
          .WIDTH(8),
          .RESET(8'd0)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(accept && (wq_tail_reg == entry)),
          .wr_data({req_kind, req_beats, req_slot}),
          .value({wq_kind[entry], wq_beats[entry], wq_slot[entry]}),
          .fix(wq_fix[entry])
      );
    end

    for (entry = 0; entry < BQ_DEPTH; entry = entry + 1) begin : g_bq
      crs_tmr_word #(
          .WIDTH(2),
          .RESET(2'd0)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(accept_burst && (bq_tail_reg == entry)),
          .wr_data({req_kind == KIND_DESC, req_slot}),
          .value({bq_desc[entry], bq_slot[entry]}),
          .fix(bq_fix[entry])
      );

      // a flip here would report a wrong AXI_ERR_ADDR, and the address stays out of the vote
      // above to keep that one short
      crs_tmr_word #(
          .WIDTH(32),
          .RESET(32'd0)
      ) u_addr (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(accept_burst && (bq_tail_reg == entry)),
          .wr_data(req_addr),
          .value(bq_addr[entry]),
          .fix(bq_addr_fix[entry])
      );
    end
  endgenerate

  // Data beats of a burst may go out as soon as its address is valid, before the address is
  // accepted. An interconnect that takes the address first still sees it first, and one that
  // waits for data before the address is not blocked.
  assign w_start = !w_active_reg && (wq_count_reg != {(WQ_PTR_W + 1) {1'b0}});
  assign w_room = !wvalid_reg || m_axi_wready;
  assign w_source_valid = (w_kind_reg == KIND_DESC) ? ds_valid : pay_valid;
  assign w_source_data = (w_kind_reg == KIND_DESC) ? ds_data : pay_data;
  assign w_load = w_active_reg && (w_kind_reg != KIND_DISCARD) && w_room && w_source_valid;
  assign discard_pop = w_active_reg && (w_kind_reg == KIND_DISCARD) && pay_valid;
  assign w_step = w_load || discard_pop;

  assign pay_ready = w_active_reg && (w_kind_reg != KIND_DESC) &&
      ((w_kind_reg == KIND_DISCARD) || w_room);
  assign ds_ready = w_active_reg && (w_kind_reg == KIND_DESC) && w_room;

  always @(*) begin
    w_active_next = w_active_reg;
    w_kind_next   = w_kind_reg;
    w_left_next   = w_left_reg;
    w_slot_next   = w_slot_reg;
    if (w_start) begin
      w_active_next = 1'b1;
      w_kind_next   = wq_kind[wq_head_reg];
      w_left_next   = wq_beats[wq_head_reg];
      w_slot_next   = wq_slot[wq_head_reg];
    end else if (w_step) begin
      w_active_next = (w_left_reg != 5'd1);
      w_left_next   = w_left_reg - 5'd1;
    end

    wvalid_next = wvalid_reg;
    wlast_next  = wlast_reg;
    if (w_load) begin
      wvalid_next = 1'b1;
      wlast_next  = (w_left_reg == 5'd1);
    end else if (m_axi_wready) begin
      wvalid_next = 1'b0;
    end
  end

  crs_tmr_word #(
      .WIDTH(11),
      .RESET({1'b0, KIND_PAY, 8'd0})
  ) u_w_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({w_active_next, w_kind_next, w_left_next, w_slot_next, wvalid_next, wlast_next}),
      .value({w_active_reg, w_kind_reg, w_left_reg, w_slot_reg, wvalid_reg, wlast_reg}),
      .fix(word_fix[2])
  );

  // The W data register carries check bits over the word, its kind and its slot, and WDATA is
  // taken from the corrected word, so a flip while WREADY is low leaves WDATA as it was.
  crs_secded_enc #(
      .DATA_W(W_ENTRY_W)
  ) u_w_enc (
      .data({w_kind_reg == KIND_DESC, w_slot_reg, w_source_data}),
      .code(w_entry_code)
  );

  always @(posedge clk) begin
    if (w_load) begin
      wdata_reg       <= w_source_data;
      wdata_desc_reg  <= w_kind_reg == KIND_DESC;
      wdata_slot_reg  <= w_slot_reg;
      wdata_check_reg <= w_entry_code[W_ENTRY_W+:W_CHECK_W];
    end
  end

  crs_secded_dec #(
      .DATA_W(W_ENTRY_W)
  ) u_w_dec (
      .code({wdata_check_reg, wdata_desc_reg, wdata_slot_reg, wdata_reg}),
      .data(w_entry),
      .ce(w_entry_ce),
      .ue(w_entry_ue),
      .syndrome(w_entry_syndrome)
  );

  // One check per beat, counted when the beat is taken. The result is voted, because a flip would
  // flag a good record. Its slot and kind are cleared between beats, where the entry means nothing.
  wire w_beat = m_axi_wvalid && m_axi_wready;

  crs_tmr_word #(
      .WIDTH(4),
      .RESET(4'd0)
  ) u_w_check (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({w_beat && w_entry_ce, w_beat && w_entry_ue, w_beat && w_entry[65], w_beat && w_entry[64]}),
      .value({w_check_ce_word, w_check_ue_word, w_check_desc_word, w_check_slot_word}),
      .fix(w_check_fix)
  );

  assign w_check_ce   = w_check_ce_word;
  assign w_check_ue   = w_check_ue_word;
  assign w_check_desc = w_check_desc_word;
  assign w_check_slot = w_check_slot_word;

  assign word_fix[3] = |{wq_fix, bq_fix, bq_addr_fix};

  assign tmr_fix = |word_fix | w_check_fix;

  assign pay_ue_valid = w_load && (w_kind_reg == KIND_PAY) && pay_ue;
  assign pay_ue_slot = w_slot_reg;

  // responses
  assign b_valid = b_done;
  assign b_desc = bq_desc[bq_head_reg];
  assign b_slot = bq_slot[bq_head_reg];
  assign b_resp = m_axi_bresp;
  assign b_addr = bq_addr[bq_head_reg];
  assign idle = (outstanding_reg == 3'd0) && !w_active_reg && !wvalid_reg &&
      (wq_count_reg == {(WQ_PTR_W + 1) {1'b0}});

  // nothing is offered or taken while reset is low
  assign m_axi_awvalid = awvalid_reg && rst_n;
  assign m_axi_awaddr = awaddr_reg;
  assign m_axi_awlen = {4'd0, awlen_reg};
  assign m_axi_awsize = SIZE_8_BYTES;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = CACHE_MODIFIABLE_BUFFERABLE;
  assign m_axi_awprot = 3'b000;
  assign m_axi_wvalid = wvalid_reg && rst_n;
  assign m_axi_wdata = w_entry[63:0];
  assign m_axi_wstrb = 8'hFF;
  assign m_axi_wlast = wlast_reg;
  assign m_axi_bready = (outstanding_reg != 3'd0) && rst_n;

endmodule
