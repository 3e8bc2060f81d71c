module crs_top_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [17:0] s_axil_awaddr,
    input logic [ 2:0] s_axil_awprot,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [17:0] s_axil_araddr,
    input logic [ 2:0] s_axil_arprot,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [31:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic [ 2:0] m_axi_awsize,
    input logic [ 1:0] m_axi_awburst,
    input logic [ 3:0] m_axi_awcache,
    input logic [ 2:0] m_axi_awprot,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic [63:0] m_axi_wdata,
    input logic [ 7:0] m_axi_wstrb,
    input logic        m_axi_wlast,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic [ 1:0] m_axi_bresp,
    input logic        irq
);

  localparam int MAX_OUTSTANDING = 4;
  localparam logic [17:0] IRQ_STATUS = 18'h020;
  localparam logic [17:0] IRQ_ENABLE = 18'h024;

  // outstanding AXI4 bursts and the beat count of the burst being written
  logic [7:0] aw_count_reg;
  logic [7:0] b_count_reg;
  logic [8:0] beats_reg;
  logic [7:0] len_fifo_reg[16];
  logic [4:0] len_head_reg;
  logic [4:0] len_tail_reg;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire len_known = len_head_reg != len_tail_reg;
  wire [7:0] len_head = len_fifo_reg[len_head_reg[3:0]];
  wire [7:0] outstanding = aw_count_reg - b_count_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count_reg <= 0;
      b_count_reg <= 0;
      beats_reg <= 0;
      len_head_reg <= 0;
      len_tail_reg <= 0;
    end else begin
      if (aw_fire) begin
        aw_count_reg <= aw_count_reg + 1;
        len_fifo_reg[len_tail_reg[3:0]] <= m_axi_awlen;
        len_tail_reg <= len_tail_reg + 1;
      end
      if (b_fire) b_count_reg <= b_count_reg + 1;
      if (w_fire) begin
        if (m_axi_wlast) begin
          beats_reg <= 0;
          len_head_reg <= len_head_reg + 1;
        end else begin
          beats_reg <= beats_reg + 1;
        end
      end
    end
  end

  // irq may fall only around a write to IRQ_STATUS or IRQ_ENABLE
  logic irq_write_reg;
  logic [2:0] irq_write_tail_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_write_reg <= 0;
      irq_write_tail_reg <= 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready &&
          ({s_axil_awaddr[17:2], 2'b00} == IRQ_STATUS || {s_axil_awaddr[17:2], 2'b00} == IRQ_ENABLE))
        irq_write_reg <= 1;
      else if (s_axil_bvalid && s_axil_bready) irq_write_reg <= 0;
      if (s_axil_bvalid && s_axil_bready && irq_write_reg) irq_write_tail_reg <= 3'd3;
      else if (irq_write_tail_reg != 0) irq_write_tail_reg <= irq_write_tail_reg - 1;
    end
  end

  // quiet ports while reset is held, from the second cycle of reset on
  reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !irq);

  // AXI4-Lite slave outputs
  axil_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  axil_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));
  axil_b_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);
  axil_r_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10);
  axil_r_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp != 2'b00 |-> s_axil_rdata == 0);
  axil_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, irq}));

  // AXI4-Lite master inputs, which the testbench drives
  axil_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));
  axil_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(s_axil_wdata) && $stable(s_axil_wstrb));
  axil_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  // AXI4 master outputs
  axi_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen));
  axi_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wlast));
  axi_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd3 && m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 &&
      m_axi_awprot == 3'b000 && m_axi_awaddr[2:0] == 0 && m_axi_awlen < 16);
  axi_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> 13'(m_axi_awaddr[11:0]) + 13'((m_axi_awlen + 1) * 8) <= 13'd4096);
  axi_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == 8'hFF);
  axi_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && len_known |-> m_axi_wlast == (beats_reg == 9'(len_head)));
  axi_w_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !len_known |-> beats_reg < 16);
  axi_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= MAX_OUTSTANDING);
  axi_no_stray_b :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> outstanding != 0 || aw_fire);
  axi_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({m_axi_awvalid, m_axi_wvalid, m_axi_bready}) &&
      !(m_axi_awvalid && $isunknown({m_axi_awaddr, m_axi_awlen})) && !(m_axi_wvalid && $isunknown(m_axi_wlast)));

  // irq is a level: it drops only after its status or enable is written
  irq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $fell(irq) |-> irq_write_reg || irq_write_tail_reg != 0);

endmodule

bind crs_top crs_top_checker u_checker (.*);
