module crs_axi_writer_sva (
    input        clk,
    input        rst_n,
    input        req_valid,
    input        req_ready,
    input [ 1:0] req_kind,
    input [31:0] req_addr,
    input [ 4:0] req_beats,
    input        req_slot,
    input        b_desc,
    input        b_slot,
    input [31:0] b_addr,
    input        m_axi_awvalid,
    input        m_axi_awready,
    input [31:0] m_axi_awaddr,
    input [ 7:0] m_axi_awlen,
    input        m_axi_wvalid,
    input        m_axi_wready,
    input [63:0] m_axi_wdata,
    input        m_axi_wlast,
    input        m_axi_bvalid,
    input        m_axi_bready,
    input        idle,
    input        w_start,
    input        w_load,
    input        discard_pop,
    input        w_active_reg,
    input        w_source_valid,
    input        wvalid_reg,
    input        awvalid_reg,
    input [ 3:0] wq_count_reg
);

  localparam [1:0] KIND_DESC = 2'd1;
  localparam [1:0] KIND_DISCARD = 2'd2;
  localparam MAX_OUTSTANDING = 4;
  localparam DEPTH = 8;

  int checks = 0;
  int errors = 0;

  // accepted bursts in order, with one pointer for each channel
  reg [ 4:0] beats     [0:DEPTH-1];
  reg [31:0] addr      [0:DEPTH-1];
  reg        desc      [0:DEPTH-1];
  reg        slot      [0:DEPTH-1];
  reg [ 3:0] tail_reg;
  reg [ 3:0] aw_ptr_reg;
  reg [ 3:0] w_ptr_reg;
  reg [ 3:0] b_ptr_reg;
  reg [ 4:0] beat_reg;

  wire       accept = req_valid && req_ready && req_kind != KIND_DISCARD;
  wire       aw_done = m_axi_awvalid && m_axi_awready;
  wire       w_done = m_axi_wvalid && m_axi_wready;
  wire       b_done = m_axi_bvalid && m_axi_bready;
  wire [3:0] outstanding = tail_reg - b_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_reg   <= 4'd0;
      aw_ptr_reg <= 4'd0;
      w_ptr_reg  <= 4'd0;
      b_ptr_reg  <= 4'd0;
      beat_reg   <= 5'd0;
    end else begin
      if (accept) begin
        beats[tail_reg[2:0]] <= req_beats;
        addr[tail_reg[2:0]]  <= req_addr;
        desc[tail_reg[2:0]]  <= (req_kind == KIND_DESC);
        slot[tail_reg[2:0]]  <= req_slot;
        tail_reg             <= tail_reg + 4'd1;
      end
      if (aw_done) aw_ptr_reg <= aw_ptr_reg + 4'd1;
      if (w_done && m_axi_wlast) begin
        w_ptr_reg <= w_ptr_reg + 4'd1;
        beat_reg  <= 5'd0;
      end else if (w_done) begin
        beat_reg <= beat_reg + 5'd1;
      end
      if (b_done) b_ptr_reg <= b_ptr_reg + 4'd1;
    end
  end

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= MAX_OUTSTANDING) checks++;
  else begin
    errors++;
    $error("axi writer: %0d bursts outstanding", outstanding);
  end

  a_aw_order :
  assert property (@(posedge clk) disable iff (!rst_n) aw_done |->
    aw_ptr_reg != tail_reg && m_axi_awaddr == addr[aw_ptr_reg[2:0]] &&
    {3'd0, m_axi_awlen} + 11'd1 == {6'd0, beats[aw_ptr_reg[2:0]]}) checks++;
  else begin
    errors++;
    $error("axi writer: address %h length %0d out of order", m_axi_awaddr, m_axi_awlen);
  end

  a_w_burst :
  assert property (@(posedge clk) disable iff (!rst_n) w_done |-> w_ptr_reg != tail_reg) checks++;
  else begin
    errors++;
    $error("axi writer: data beat without an accepted burst");
  end

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) w_done |->
    m_axi_wlast == (beat_reg + 5'd1 == beats[w_ptr_reg[2:0]])) checks++;
  else begin
    errors++;
    $error("axi writer: wlast %b on beat %0d of %0d", m_axi_wlast, beat_reg,
           beats[w_ptr_reg[2:0]]);
  end

  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n) b_done |->
    b_addr == addr[b_ptr_reg[2:0]] && b_desc == desc[b_ptr_reg[2:0]] &&
    b_slot == slot[b_ptr_reg[2:0]]) checks++;
  else begin
    errors++;
    $error("axi writer: response for %h matched out of order", b_addr);
  end

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
    m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen)) checks++;
  else begin
    errors++;
    $error("axi writer: address dropped or changed before awready");
  end

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
    m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wlast)) checks++;
  else begin
    errors++;
    $error("axi writer: data beat dropped or changed before wready");
  end

  // A cycle without a step while work is held waits on the interconnect or on the data source,
  // which with bounded backpressure is the formal proof's gap.
  wire step = (m_axi_awvalid && m_axi_awready) || (m_axi_wvalid && m_axi_wready) ||
      (m_axi_bvalid && m_axi_bready) || w_start || w_load || discard_pop;
  wire waiting_b = !awvalid_reg && !w_active_reg && !wvalid_reg && wq_count_reg == 4'd0;

  a_no_self_stall :
  assert property (@(posedge clk) disable iff (!rst_n) !idle && !step |->
    (m_axi_awvalid && !m_axi_awready) || (m_axi_wvalid && !m_axi_wready) ||
      (w_active_reg && !w_source_valid) || waiting_b) checks++;
  else begin
    errors++;
    $error("axi writer: busy without a step and without a wait on the bus or the data");
  end

endmodule

bind crs_axi_writer crs_axi_writer_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_kind(req_kind),
    .req_addr(req_addr),
    .req_beats(req_beats),
    .req_slot(req_slot),
    .b_desc(b_desc),
    .b_slot(b_slot),
    .b_addr(b_addr),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .idle(idle),
    .w_start(w_start),
    .w_load(w_load),
    .discard_pop(discard_pop),
    .w_active_reg(w_active_reg),
    .w_source_valid(w_source_valid),
    .wvalid_reg(wvalid_reg),
    .awvalid_reg(awvalid_reg),
    .wq_count_reg(wq_count_reg)
);
