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

  reg                 awvalid_reg;
  reg  [        31:0] awaddr_reg;
  reg  [         3:0] awlen_reg;
  reg  [         2:0] outstanding_reg;

  reg  [         1:0] wq_kind         [0:WQ_DEPTH-1];
  reg  [         4:0] wq_beats        [0:WQ_DEPTH-1];
  reg  [WQ_DEPTH-1:0] wq_slot;
  reg  [WQ_PTR_W-1:0] wq_head_reg;
  reg  [WQ_PTR_W-1:0] wq_tail_reg;
  reg  [  WQ_PTR_W:0] wq_count_reg;

  reg  [BQ_DEPTH-1:0] bq_desc;
  reg  [BQ_DEPTH-1:0] bq_slot;
  reg  [        31:0] bq_addr         [0:BQ_DEPTH-1];
  reg  [BQ_PTR_W-1:0] bq_head_reg;
  reg  [BQ_PTR_W-1:0] bq_tail_reg;

  reg                 w_active_reg;
  reg  [         1:0] w_kind_reg;
  reg  [         4:0] w_left_reg;
  reg                 w_slot_reg;
  reg                 wvalid_reg;
  reg  [        63:0] wdata_reg;
  reg                 wlast_reg;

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
  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
    end else if (accept_burst) begin
      awvalid_reg <= 1'b1;
    end else if (aw_done) begin
      awvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (accept_burst) begin
      awaddr_reg <= req_addr;
      awlen_reg  <= req_beats[3:0] - 4'd1;
    end
  end

  // a burst counts as outstanding from its address to its response
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 3'd0;
    end else begin
      outstanding_reg <= outstanding_reg + {2'd0, accept_burst} - {2'd0, b_done};
    end
  end

  // data queue, discards included so that payload words leave in order
  always @(posedge clk) begin
    if (!rst_n) begin
      wq_head_reg  <= {WQ_PTR_W{1'b0}};
      wq_tail_reg  <= {WQ_PTR_W{1'b0}};
      wq_count_reg <= {(WQ_PTR_W + 1) {1'b0}};
    end else begin
      if (accept) wq_tail_reg <= wq_tail_reg + 1'b1;
      if (w_start) wq_head_reg <= wq_head_reg + 1'b1;
      wq_count_reg <= wq_count_reg + {{WQ_PTR_W{1'b0}}, accept} - {{WQ_PTR_W{1'b0}}, w_start};
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      wq_kind[wq_tail_reg]  <= req_kind;
      wq_beats[wq_tail_reg] <= req_beats;
      wq_slot[wq_tail_reg]  <= req_slot;
    end
  end

  // response queue
  always @(posedge clk) begin
    if (!rst_n) begin
      bq_head_reg <= {BQ_PTR_W{1'b0}};
      bq_tail_reg <= {BQ_PTR_W{1'b0}};
    end else begin
      if (accept_burst) bq_tail_reg <= bq_tail_reg + 1'b1;
      if (b_done) bq_head_reg <= bq_head_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (accept_burst) begin
      bq_desc[bq_tail_reg] <= (req_kind == KIND_DESC);
      bq_slot[bq_tail_reg] <= req_slot;
      bq_addr[bq_tail_reg] <= req_addr;
    end
  end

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

  always @(posedge clk) begin
    if (!rst_n) begin
      w_active_reg <= 1'b0;
      w_kind_reg   <= KIND_PAY;
      w_left_reg   <= 5'd0;
      w_slot_reg   <= 1'b0;
    end else if (w_start) begin
      w_active_reg <= 1'b1;
      w_kind_reg   <= wq_kind[wq_head_reg];
      w_left_reg   <= wq_beats[wq_head_reg];
      w_slot_reg   <= wq_slot[wq_head_reg];
    end else if (w_step) begin
      w_active_reg <= (w_left_reg != 5'd1);
      w_left_reg   <= w_left_reg - 5'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid_reg <= 1'b0;
    end else if (w_load) begin
      wvalid_reg <= 1'b1;
    end else if (m_axi_wready) begin
      wvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      wdata_reg <= w_source_data;
      wlast_reg <= (w_left_reg == 5'd1);
    end
  end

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
  assign m_axi_wdata = wdata_reg;
  assign m_axi_wstrb = 8'hFF;
  assign m_axi_wlast = wlast_reg;
  assign m_axi_bready = (outstanding_reg != 3'd0) && rst_n;

endmodule
