module crs_tb_axi_mux (
    input  logic        clk,
    input  logic        rst_n,
    // master side, one lane per block
    input  logic [ 1:0] s_awvalid,
    output logic [ 1:0] s_awready,
    input  logic [31:0] s_awaddr [2],
    input  logic [ 7:0] s_awlen  [2],
    input  logic [ 2:0] s_awsize [2],
    input  logic [ 1:0] s_awburst[2],
    input  logic [ 3:0] s_awcache[2],
    input  logic [ 2:0] s_awprot [2],
    input  logic [ 1:0] s_wvalid,
    output logic [ 1:0] s_wready,
    input  logic [63:0] s_wdata  [2],
    input  logic [ 7:0] s_wstrb  [2],
    input  logic [ 1:0] s_wlast,
    output logic [ 1:0] s_bvalid,
    input  logic [ 1:0] s_bready,
    output logic [ 1:0] s_bresp  [2],
    // memory side
    output logic        m_awvalid,
    input  logic        m_awready,
    output logic [31:0] m_awaddr,
    output logic [ 7:0] m_awlen,
    output logic [ 2:0] m_awsize,
    output logic [ 1:0] m_awburst,
    output logic [ 3:0] m_awcache,
    output logic [ 2:0] m_awprot,
    output logic        m_wvalid,
    input  logic        m_wready,
    output logic [63:0] m_wdata,
    output logic [ 7:0] m_wstrb,
    output logic        m_wlast,
    input  logic        m_bvalid,
    output logic        m_bready,
    input  logic [ 1:0] m_bresp
);

  localparam int DEPTH = 16;

  // owners of accepted addresses, once for the data order and once for the responses
  logic w_owner_reg[DEPTH];
  logic b_owner_reg[DEPTH];
  logic [4:0] w_head_reg;
  logic [4:0] w_tail_reg;
  logic [4:0] b_head_reg;
  logic [4:0] b_tail_reg;

  // address arbitration, held while an offered address waits
  logic aw_lock_reg;
  logic aw_sel_reg;
  logic last_grant_reg;
  logic aw_sel;

  always_comb begin
    if (aw_lock_reg) aw_sel = aw_sel_reg;
    else if (s_awvalid[0] && s_awvalid[1]) aw_sel = !last_grant_reg;
    else aw_sel = s_awvalid[1];
  end

  wire aw_room = 5'(w_tail_reg - w_head_reg) < DEPTH && 5'(b_tail_reg - b_head_reg) < DEPTH;

  assign m_awvalid = s_awvalid[aw_sel] && aw_room;
  assign m_awaddr = s_awaddr[aw_sel];
  assign m_awlen = s_awlen[aw_sel];
  assign m_awsize = s_awsize[aw_sel];
  assign m_awburst = s_awburst[aw_sel];
  assign m_awcache = s_awcache[aw_sel];
  assign m_awprot = s_awprot[aw_sel];
  assign s_awready[0] = !aw_sel && m_awready && aw_room;
  assign s_awready[1] = aw_sel && m_awready && aw_room;

  wire w_known = w_head_reg != w_tail_reg;
  wire w_sel = w_owner_reg[w_head_reg[3:0]];
  assign m_wvalid = w_known && s_wvalid[w_sel];
  assign m_wdata = s_wdata[w_sel];
  assign m_wstrb = s_wstrb[w_sel];
  assign m_wlast = s_wlast[w_sel];
  assign s_wready[0] = w_known && !w_sel && m_wready;
  assign s_wready[1] = w_known && w_sel && m_wready;

  wire b_known = b_head_reg != b_tail_reg;
  wire b_sel = b_owner_reg[b_head_reg[3:0]];
  assign s_bvalid[0] = b_known && !b_sel && m_bvalid;
  assign s_bvalid[1] = b_known && b_sel && m_bvalid;
  assign s_bresp[0] = m_bresp;
  assign s_bresp[1] = m_bresp;
  assign m_bready = b_known && s_bready[b_sel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_head_reg <= 0;
      w_tail_reg <= 0;
      b_head_reg <= 0;
      b_tail_reg <= 0;
      aw_lock_reg <= 0;
      aw_sel_reg <= 0;
      last_grant_reg <= 1;
    end else begin
      if (m_awvalid && m_awready) begin
        w_owner_reg[w_tail_reg[3:0]] <= aw_sel;
        b_owner_reg[b_tail_reg[3:0]] <= aw_sel;
        w_tail_reg <= w_tail_reg + 1;
        b_tail_reg <= b_tail_reg + 1;
        last_grant_reg <= aw_sel;
        aw_lock_reg <= 0;
      end else begin
        aw_lock_reg <= m_awvalid;
        aw_sel_reg <= aw_sel;
      end
      if (m_wvalid && m_wready && m_wlast) w_head_reg <= w_head_reg + 1;
      if (m_bvalid && m_bready) b_head_reg <= b_head_reg + 1;
    end
  end

  // the memory never answers a burst that has no owner
  no_stray_response :
  assert property (@(posedge clk) disable iff (!rst_n) m_bvalid |-> b_known);

endmodule
