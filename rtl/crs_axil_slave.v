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
    input         rd_error
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  reg         aw_valid_reg;
  reg  [17:0] aw_addr_reg;
  reg         w_valid_reg;
  reg  [31:0] w_data_reg;
  reg  [ 3:0] w_strb_reg;
  reg         wr_started_reg;
  reg         b_valid_reg;
  reg  [ 1:0] b_resp_reg;

  reg         ar_valid_reg;
  reg  [17:0] ar_addr_reg;
  reg         rd_started_reg;
  reg         r_valid_reg;
  reg  [31:0] r_data_reg;
  reg  [ 1:0] r_resp_reg;

  wire        aw_take;
  wire        w_take;
  wire        ar_take;
  wire        wr_finish;
  wire        rd_finish;

  // a request is taken only while its response slot is free, so every request executes in the
  // cycle after its last handshake and reads and writes of one cycle see the same state
  assign s_axil_awready = rst_n & ~aw_valid_reg & ~b_valid_reg;
  assign s_axil_wready = rst_n & ~w_valid_reg & ~b_valid_reg;
  assign s_axil_arready = rst_n & ~ar_valid_reg & ~r_valid_reg;
  assign s_axil_bvalid = rst_n & b_valid_reg;
  assign s_axil_bresp = b_resp_reg;
  assign s_axil_rvalid = rst_n & r_valid_reg;
  assign s_axil_rdata = r_data_reg;
  assign s_axil_rresp = r_resp_reg;

  assign aw_take = s_axil_awvalid & s_axil_awready;
  assign w_take = s_axil_wvalid & s_axil_wready;
  assign ar_take = s_axil_arvalid & s_axil_arready;

  // write path
  assign wr_valid = aw_valid_reg & w_valid_reg;
  assign wr_first = wr_valid & ~wr_started_reg;
  assign wr_addr = aw_addr_reg;
  assign wr_data = w_data_reg;
  assign wr_strb = w_strb_reg;
  assign wr_finish = wr_valid & wr_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg   <= 1'b0;
      w_valid_reg    <= 1'b0;
      wr_started_reg <= 1'b0;
      b_valid_reg    <= 1'b0;
      b_resp_reg     <= RESP_OKAY;
    end else begin
      aw_valid_reg   <= (aw_valid_reg & ~wr_finish) | aw_take;
      w_valid_reg    <= (w_valid_reg & ~wr_finish) | w_take;
      wr_started_reg <= wr_valid & ~wr_finish;
      if (wr_finish) begin
        b_valid_reg <= 1'b1;
        b_resp_reg  <= wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) aw_addr_reg <= s_axil_awaddr;
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // read path
  assign rd_valid  = ar_valid_reg;
  assign rd_first  = ar_valid_reg & ~rd_started_reg;
  assign rd_addr   = ar_addr_reg;
  assign rd_finish = ar_valid_reg & rd_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg   <= 1'b0;
      rd_started_reg <= 1'b0;
      r_valid_reg    <= 1'b0;
      r_resp_reg     <= RESP_OKAY;
    end else begin
      ar_valid_reg   <= (ar_valid_reg & ~rd_finish) | ar_take;
      rd_started_reg <= ar_valid_reg & ~rd_finish;
      if (rd_finish) begin
        r_valid_reg <= 1'b1;
        r_resp_reg  <= rd_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_rready) begin
        r_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_take) ar_addr_reg <= s_axil_araddr;
    if (rd_finish) r_data_reg <= rd_error ? 32'd0 : rd_data;
  end

endmodule
