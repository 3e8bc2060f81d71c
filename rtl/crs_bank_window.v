module crs_bank_window (
    input clk,
    input rst_n,

    // write path, stable from its start until it finishes
    input         wr_start,
    input         wr_bank,
    input         wr_root,
    input         wr_stage,
    input  [12:0] wr_index,
    input  [31:0] wr_data,
    output        wr_finish,

    // read path, stable from its start until it finishes
    input         rd_start,
    input         rd_bank,
    input         rd_root,
    input         rd_high,
    input  [12:0] rd_index,
    output        rd_finish,
    output [31:0] rd_data,
    output        rd_ue,

    // banks whose init sweep runs or is about to start
    input [1:0] bank_held,

    output        bank_req_valid,
    input         bank_req_ready,
    output        bank_req_write,
    output        bank_req_bank,
    output        bank_req_root,
    output [12:0] bank_req_addr,
    output [55:0] bank_req_data,
    input         bank_rsp_valid,
    input  [55:0] bank_rsp_data,
    input         bank_rsp_ue
);

  reg         wr_wait_reg;
  reg         rd_wait_reg;
  reg         req_busy_reg;
  reg         req_owner_read_reg;
  reg         req_lock_reg;
  reg         req_lock_read_reg;
  reg  [31:0] node_low_reg       [0:1];

  wire        wr_want;
  wire        rd_want;
  wire        grant_read;
  wire        req_take;

  // one request at a time, reads go first when both paths ask in one cycle, and a request
  // that waits for ready keeps its grant
  assign wr_want = wr_wait_reg & ~wr_stage & ~bank_held[wr_bank];
  assign rd_want = rd_wait_reg & ~bank_held[rd_bank];
  assign grant_read = req_lock_reg ? req_lock_read_reg : rd_want;
  assign bank_req_valid = ~req_busy_reg & (req_lock_reg | rd_want | wr_want);
  assign bank_req_write = ~grant_read;
  assign bank_req_bank = grant_read ? rd_bank : wr_bank;
  assign bank_req_root = grant_read ? rd_root : wr_root;
  assign bank_req_addr = grant_read ? rd_index : wr_index;
  assign bank_req_data = wr_root ? {43'd0, wr_data[12:0]} : {wr_data[23:0], node_low_reg[wr_bank]};
  assign req_take = bank_req_valid & bank_req_ready;

  // a node low word is only staged, but it waits for the sweep like every bank access
  assign wr_finish = wr_wait_reg & ((wr_stage & ~bank_held[wr_bank]) |
      (req_busy_reg & ~req_owner_read_reg & bank_rsp_valid));
  assign rd_finish = rd_wait_reg & req_busy_reg & req_owner_read_reg & bank_rsp_valid;
  assign rd_data = rd_root ? {19'd0, bank_rsp_data[12:0]} :
      rd_high ? {8'd0, bank_rsp_data[55:32]} : bank_rsp_data[31:0];
  assign rd_ue = bank_rsp_ue;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_wait_reg        <= 1'b0;
      rd_wait_reg        <= 1'b0;
      req_busy_reg       <= 1'b0;
      req_owner_read_reg <= 1'b0;
      req_lock_reg       <= 1'b0;
      req_lock_read_reg  <= 1'b0;
    end else begin
      wr_wait_reg <= (wr_wait_reg & ~wr_finish) | wr_start;
      rd_wait_reg <= (rd_wait_reg & ~rd_finish) | rd_start;
      if (req_take) begin
        req_busy_reg       <= 1'b1;
        req_owner_read_reg <= grant_read;
      end else if (bank_rsp_valid) begin
        req_busy_reg <= 1'b0;
      end
      req_lock_reg      <= bank_req_valid & ~bank_req_ready;
      req_lock_read_reg <= grant_read;
    end
  end

  // node low words
  always @(posedge clk) begin
    if (!rst_n) begin
      node_low_reg[0] <= 32'd0;
      node_low_reg[1] <= 32'd0;
    end else if (wr_finish && wr_stage) begin
      node_low_reg[wr_bank] <= wr_data;
    end
  end

endmodule
