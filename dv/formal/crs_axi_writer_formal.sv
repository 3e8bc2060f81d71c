module crs_axi_writer_formal (
    input        clk,
    input        rst_n,
    input        req_valid,
    input [ 1:0] req_kind,
    input [31:0] req_addr,
    input [ 4:0] req_beats,
    input        req_slot,
    input        pay_valid,
    input [63:0] pay_data,
    input        pay_ue,
    input        ds_valid,
    input [63:0] ds_data,
    input        m_axi_awready,
    input        m_axi_wready,
    input        m_axi_bvalid,
    input [ 1:0] m_axi_bresp
);

  localparam [1:0] KIND_DESC = 2'd1;
  localparam [1:0] KIND_DISCARD = 2'd2;
`ifdef PROGRESS
  localparam MAX_BEATS = 16;
`else
  localparam MAX_BEATS = 4;
`endif
  localparam MAX_OUTSTANDING = 4;
  localparam DEPTH = 8;
  localparam PTR_W = 4;

  wire        req_ready;
  wire        pay_ready;
  wire        pay_ue_valid;
  wire        pay_ue_slot;
  wire        ds_ready;
  wire        b_valid;
  wire        b_desc;
  wire        b_slot;
  wire [ 1:0] b_resp;
  wire [31:0] b_addr;
  wire        idle;
  wire        m_axi_awvalid;
  wire [31:0] m_axi_awaddr;
  wire [ 7:0] m_axi_awlen;
  wire [ 2:0] m_axi_awsize;
  wire [ 1:0] m_axi_awburst;
  wire [ 3:0] m_axi_awcache;
  wire [ 2:0] m_axi_awprot;
  wire        m_axi_wvalid;
  wire [63:0] m_axi_wdata;
  wire [ 7:0] m_axi_wstrb;
  wire        m_axi_wlast;
  wire        m_axi_bready;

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
      .pay_ue(pay_ue),
      .pay_ready(pay_ready),
      .pay_ue_valid(pay_ue_valid),
      .pay_ue_slot(pay_ue_slot),
      .w_check_ce(),
      .w_check_ue(),
      .w_check_desc(),
      .w_check_slot(),
      .ds_valid(ds_valid),
      .ds_data(ds_data),
      .ds_ready(ds_ready),
      .b_valid(b_valid),
      .b_desc(b_desc),
      .b_slot(b_slot),
      .b_resp(b_resp),
      .b_addr(b_addr),
      .idle(idle),
      .tmr_fix(),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bresp(m_axi_bresp)
  );

  // accepted bursts in order, with one pointer for each channel
  reg  [    5*DEPTH-1:0] beats_reg;
  reg  [   32*DEPTH-1:0] addr_reg;
  reg  [      DEPTH-1:0] desc_reg;
  reg  [      DEPTH-1:0] slot_reg;
  reg  [      PTR_W-1:0] tail_reg;
  reg  [      PTR_W-1:0] aw_ptr_reg;
  reg  [      PTR_W-1:0] w_ptr_reg;
  reg  [      PTR_W-1:0] b_ptr_reg;
  reg  [            4:0] beat_reg;
  reg                    first_reg = 1'b1;
  reg                    aw_wait_reg;
  reg  [           39:0] aw_held_reg;
  reg                    w_wait_reg;
  reg  [           64:0] w_held_reg;

  wire                   accept = req_valid && req_ready && req_kind != KIND_DISCARD;
  wire                   aw_done = m_axi_awvalid && m_axi_awready;
  wire                   w_done = m_axi_wvalid && m_axi_wready;
  wire                   b_done = m_axi_bvalid && m_axi_bready;
  wire [PTR_W-2:0]       aw_slot = aw_ptr_reg[PTR_W-2:0];
  wire [PTR_W-2:0]       w_slot = w_ptr_reg[PTR_W-2:0];
  wire [PTR_W-2:0]       b_slot_index = b_ptr_reg[PTR_W-2:0];
  wire [            4:0] w_beats = beats_reg[5*w_slot+:5];
  wire [      PTR_W-1:0] outstanding = tail_reg - b_ptr_reg;
  wire [      PTR_W-1:0] aw_ahead = aw_ptr_reg - b_ptr_reg;
  wire [      PTR_W-1:0] w_ahead = w_ptr_reg - b_ptr_reg;

  always @(posedge clk) begin
    first_reg   <= 1'b0;
    aw_wait_reg <= rst_n && m_axi_awvalid && !m_axi_awready;
    aw_held_reg <= {m_axi_awaddr, m_axi_awlen};
    w_wait_reg  <= rst_n && m_axi_wvalid && !m_axi_wready;
    w_held_reg  <= {m_axi_wdata, m_axi_wlast};
    if (!rst_n) begin
      tail_reg   <= {PTR_W{1'b0}};
      aw_ptr_reg <= {PTR_W{1'b0}};
      w_ptr_reg  <= {PTR_W{1'b0}};
      b_ptr_reg  <= {PTR_W{1'b0}};
      beat_reg   <= 5'd0;
    end else begin
      if (accept) begin
        beats_reg[5*tail_reg[PTR_W-2:0]+:5] <= req_beats;
        addr_reg[32*tail_reg[PTR_W-2:0]+:32] <= req_addr;
        desc_reg[tail_reg[PTR_W-2:0]] <= (req_kind == KIND_DESC);
        slot_reg[tail_reg[PTR_W-2:0]] <= req_slot;
        tail_reg <= tail_reg + 1'b1;
      end
      if (aw_done) aw_ptr_reg <= aw_ptr_reg + 1'b1;
      if (w_done && m_axi_wlast) begin
        w_ptr_reg <= w_ptr_reg + 1'b1;
        beat_reg  <= 5'd0;
      end else if (w_done) begin
        beat_reg <= beat_reg + 5'd1;
      end
      if (b_done) b_ptr_reg <= b_ptr_reg + 1'b1;
    end
  end

  // environment: short bursts, and a response only for a burst whose address and data are done
  always @(*) begin
    if (first_reg) assume (!rst_n);
    assume (req_kind != 2'd3);
    assume (req_beats != 5'd0 && req_beats <= MAX_BEATS);
    if (m_axi_bvalid) assume (aw_ahead != 0 && w_ahead != 0);
  end

  // Restrict addresses and data to a few bits to keep the solver fast. The properties compare
  // them only for equality, and three address bits tell eight bursts apart.
  always @(*) begin
    assume (req_addr[31:3] == 29'd0);
    assume (pay_data[63:1] == 63'd0 && ds_data[63:1] == 63'd0);
  end

`ifndef PROGRESS
  // properties
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      assert (outstanding <= MAX_OUTSTANDING);
      if (aw_done) assert (aw_ptr_reg != tail_reg);
      if (aw_done) assert (m_axi_awaddr == addr_reg[32*aw_slot+:32]);
      if (aw_done) assert ({3'd0, m_axi_awlen} + 11'd1 == {6'd0, beats_reg[5*aw_slot+:5]});
      if (w_done) assert (w_ptr_reg != tail_reg);
      if (w_done) assert (m_axi_wlast == (beat_reg + 5'd1 == w_beats));
      if (b_done) assert (b_addr == addr_reg[32*b_slot_index+:32]);
      if (b_done) assert (b_desc == desc_reg[b_slot_index] && b_slot == slot_reg[b_slot_index]);
      if (aw_wait_reg) assert (m_axi_awvalid && {m_axi_awaddr, m_axi_awlen} == aw_held_reg);
      if (w_wait_reg) assert (m_axi_wvalid && {m_axi_wdata, m_axi_wlast} == w_held_reg);
    end
  end

`else
  // Progress: while the writer holds work, it never goes more than GAP cycles without a step
  // (an address, a data beat or a response taken, a burst's data started, a discarded word),
  // with AWREADY and WREADY low at most READY_GAP cycles in a row, each response at most B_WAIT
  // cycles after its burst's address and last beat are in, and the payload and descriptor words
  // always ready. A burst is therefore answered within GAP times the steps ahead of it.
  localparam READY_GAP = 1;
  localparam B_WAIT = 2;
  localparam GAP = `PROGRESS;

  reg  [1:0] aw_low_reg;
  reg  [1:0] w_low_reg;
  reg  [1:0] b_wait_reg;
  reg  [3:0] stall_reg;

  wire       b_due = aw_ahead != 0 && w_ahead != 0;
  wire       busy = !idle;
  wire       step = aw_done || w_done || b_done || u_writer.w_start || u_writer.discard_pop ||
      u_writer.w_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_low_reg <= 2'd0;
      w_low_reg  <= 2'd0;
      b_wait_reg <= 2'd0;
      stall_reg  <= 4'd0;
    end else begin
      aw_low_reg <= m_axi_awready ? 2'd0 : aw_low_reg + 2'd1;
      w_low_reg  <= m_axi_wready ? 2'd0 : w_low_reg + 2'd1;
      b_wait_reg <= (b_due && !b_done) ? b_wait_reg + 2'd1 : 2'd0;
      stall_reg  <= (busy && !step) ? stall_reg + 4'd1 : 4'd0;
    end
  end

  always @(*) begin
    if (aw_low_reg == READY_GAP) assume (m_axi_awready);
    if (w_low_reg == READY_GAP) assume (m_axi_wready);
    if (b_wait_reg == B_WAIT) assume (m_axi_bvalid);
    assume (pay_valid && ds_valid);
  end

  // induction lemmas tying the model's pointers to the writer's queues
  wire [2:0] writer_out = u_writer.outstanding_reg;
  wire [2:0] wq_head = u_writer.wq_head_reg;
  wire [2:0] wq_tail = u_writer.wq_tail_reg;
  wire [3:0] wq_count = u_writer.wq_count_reg;
  reg  [3:0] data_due;

  always @(*) begin : count_data
    integer entry;
    data_due = {3'd0, u_writer.w_active_reg && u_writer.w_kind_reg != KIND_DISCARD} +
        {3'd0, u_writer.wvalid_reg && u_writer.wlast_reg};
    for (entry = 0; entry < 8; entry = entry + 1) begin
      if (entry < wq_count && u_writer.wq_kind[(wq_head+entry)%8] != KIND_DISCARD)
        data_due = data_due + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      assert (stall_reg < GAP);
      assert ({1'b0, writer_out} == outstanding && outstanding <= MAX_OUTSTANDING);
      assert (aw_ahead == outstanding - {3'd0, u_writer.awvalid_reg});
      assert (wq_count <= 4'd8 && wq_tail - wq_head == wq_count[2:0]);
      assert (w_ahead == outstanding - data_due);
    end
  end
`endif

endmodule
