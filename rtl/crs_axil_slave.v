module crs_axil_slave (
    input clk,
    input rst_n,

    input         s_axil_awvalid,
    output        s_axil_awready,
    input  [17:0] s_axil_awaddr,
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
    output        s_axil_rvalid,
    input         s_axil_rready,
    output [31:0] s_axil_rdata,
    output [ 1:0] s_axil_rresp,

    // register side
    output        wr_valid,
    output        wr_first,
    output [17:0] wr_addr,
    output [31:0] wr_data,
    output [ 3:0] wr_strb,
    input         wr_done,
    input         wr_error,
    output        rd_valid,
    output        rd_first,
    output [17:0] rd_addr,
    input         rd_done,
    input  [31:0] rd_data,
    input         rd_error,

    // corrections of the write and read state, and of the held request and read data
    output [6:0] fix,
    output       held_fix
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam ADDR_W = 18;
  localparam ADDR_PART_W = 6;
  localparam ADDR_PARTS = ADDR_W / ADDR_PART_W;
  localparam LANES = 4;
  localparam BYTE_W = 8;
  localparam LANE_W = BYTE_W + 1;

  wire                  aw_valid;
  wire [          17:0] aw_addr;
  wire                  w_valid;
  wire [          31:0] w_data;
  wire [           3:0] w_strb;
  wire                  wr_started;
  wire                  b_valid;
  wire [           1:0] b_resp;
  reg                   aw_valid_next;
  reg                   w_valid_next;
  reg                   wr_started_next;
  reg                   b_valid_next;
  reg  [           1:0] b_resp_next;

  wire                  ar_valid;
  wire [          17:0] ar_addr;
  wire                  rd_started;
  wire                  r_valid;
  wire [          31:0] r_data;
  wire [          31:0] r_data_next;
  wire [           1:0] r_resp;
  reg                   ar_valid_next;
  reg                   rd_started_next;
  reg                   r_valid_next;
  reg  [           1:0] r_resp_next;

  wire                  aw_take;
  wire                  w_take;
  wire                  ar_take;
  wire                  wr_finish;
  wire                  rd_finish;

  wire [ADDR_PARTS-1:0] aw_addr_fix;
  wire [ADDR_PARTS-1:0] ar_addr_fix;
  wire [     LANES-1:0] w_lane_fix;
  wire [     LANES-1:0] r_lane_fix;

  // a request is taken only while its response slot is free, so every request executes in the
  // cycle after its last handshake and reads and writes of one cycle see the same state
  assign s_axil_awready = rst_n & ~aw_valid & ~b_valid;
  assign s_axil_wready = rst_n & ~w_valid & ~b_valid;
  assign s_axil_arready = rst_n & ~ar_valid & ~r_valid;
  assign s_axil_bvalid = rst_n & b_valid;
  assign s_axil_bresp = b_resp;
  assign s_axil_rvalid = rst_n & r_valid;
  assign s_axil_rdata = r_data;
  assign s_axil_rresp = r_resp;

  assign aw_take = s_axil_awvalid & s_axil_awready;
  assign w_take = s_axil_wvalid & s_axil_wready;
  assign ar_take = s_axil_arvalid & s_axil_arready;

  // write path
  assign wr_valid = aw_valid & w_valid;
  assign wr_first = wr_valid & ~wr_started;
  assign wr_addr = aw_addr;
  assign wr_data = w_data;
  assign wr_strb = w_strb;
  assign wr_finish = wr_valid & wr_done;

  always @(*) begin
    aw_valid_next   = (aw_valid & ~wr_finish) | aw_take;
    w_valid_next    = (w_valid & ~wr_finish) | w_take;
    wr_started_next = wr_valid & ~wr_finish;
    b_valid_next    = b_valid & ~s_axil_bready;
    b_resp_next     = b_resp;
    if (wr_finish) begin
      b_valid_next = 1'b1;
      b_resp_next  = wr_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // A flipped valid, started or response bit would answer a request that was never taken or
  // lose one that was, so they are TMR words written every cycle. The bits in front of the
  // register decode are one to a word, which keeps their votes one gate deep.
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_aw_valid (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(aw_valid_next),
      .value(aw_valid),
      .fix(fix[0])
  );

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_w_valid (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(w_valid_next),
      .value(w_valid),
      .fix(fix[1])
  );

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_wr_started (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(wr_started_next),
      .value(wr_started),
      .fix(fix[2])
  );

  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'd0)
  ) u_write_response (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({b_resp_next, b_valid_next}),
      .value({b_resp, b_valid}),
      .fix(fix[3])
  );

  // The held request lives from its handshake to its execution, so a flip would write another
  // register or value. The words are narrow to keep their votes short in front of the decode.
  genvar part;
  generate
    for (part = 0; part < ADDR_PARTS; part = part + 1) begin : g_aw_addr
      crs_tmr_word #(
          .WIDTH(ADDR_PART_W),
          .RESET({ADDR_PART_W{1'b0}})
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(aw_take),
          .wr_data(s_axil_awaddr[part*ADDR_PART_W+:ADDR_PART_W]),
          .value(aw_addr[part*ADDR_PART_W+:ADDR_PART_W]),
          .fix(aw_addr_fix[part])
      );
    end

    for (part = 0; part < LANES; part = part + 1) begin : g_w_lane
      crs_tmr_word #(
          .WIDTH(LANE_W),
          .RESET({LANE_W{1'b0}})
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(w_take),
          .wr_data({s_axil_wstrb[part], s_axil_wdata[part*8+:8]}),
          .value({w_strb[part], w_data[part*8+:8]}),
          .fix(w_lane_fix[part])
      );
    end
  endgenerate

  // read path
  assign rd_valid  = ar_valid;
  assign rd_first  = ar_valid & ~rd_started;
  assign rd_addr   = ar_addr;
  assign rd_finish = ar_valid & rd_done;

  always @(*) begin
    ar_valid_next   = (ar_valid & ~rd_finish) | ar_take;
    rd_started_next = ar_valid & ~rd_finish;
    r_valid_next    = r_valid & ~s_axil_rready;
    r_resp_next     = r_resp;
    if (rd_finish) begin
      r_valid_next = 1'b1;
      r_resp_next  = rd_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_ar_valid (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(ar_valid_next),
      .value(ar_valid),
      .fix(fix[4])
  );

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_rd_started (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(rd_started_next),
      .value(rd_started),
      .fix(fix[5])
  );

  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'd0)
  ) u_read_response (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({r_resp_next, r_valid_next}),
      .value({r_resp, r_valid}),
      .fix(fix[6])
  );

  generate
    for (part = 0; part < ADDR_PARTS; part = part + 1) begin : g_ar_addr
      crs_tmr_word #(
          .WIDTH(ADDR_PART_W),
          .RESET({ADDR_PART_W{1'b0}})
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(ar_take),
          .wr_data(s_axil_araddr[part*ADDR_PART_W+:ADDR_PART_W]),
          .value(ar_addr[part*ADDR_PART_W+:ADDR_PART_W]),
          .fix(ar_addr_fix[part])
      );
    end
  endgenerate

  // Software acts on the read data, and a flip while it waits for RREADY would give a wrong
  // DESC_PROD or status with an OKAY response. It is held in byte lanes to keep the votes short
  // in front of RDATA.
  assign r_data_next = rd_error ? 32'd0 : rd_data;

  generate
    for (part = 0; part < LANES; part = part + 1) begin : g_r_lane
      crs_tmr_word #(
          .WIDTH(BYTE_W),
          .RESET({BYTE_W{1'b0}})
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(rd_finish),
          .wr_data(r_data_next[part*BYTE_W+:BYTE_W]),
          .value(r_data[part*BYTE_W+:BYTE_W]),
          .fix(r_lane_fix[part])
      );
    end
  endgenerate

  assign held_fix = (|aw_addr_fix) | (|w_lane_fix) | (|ar_addr_fix) | (|r_lane_fix);

endmodule
