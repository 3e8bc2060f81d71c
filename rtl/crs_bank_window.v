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
    input         bank_rsp_ue,

    // corrections of the request state and of the staged low words
    output [7:0] fix
);

  localparam STATE_W = 6;
  localparam WR_WAIT = 0;
  localparam RD_WAIT = 1;
  localparam REQ_BUSY = 2;
  localparam REQ_OWNER_READ = 3;
  localparam REQ_LOCK = 4;
  localparam REQ_LOCK_READ = 5;

  reg  [STATE_W-1:0] state_next;
  wire [STATE_W-1:0] state;
  wire [       31:0] node_low       [0:1];

  wire               wr_wait;
  wire               rd_wait;
  wire               req_busy;
  wire               req_owner_read;
  wire               req_lock;
  wire               req_lock_read;
  wire               wr_want;
  wire               rd_want;
  wire               grant_read;
  wire               req_take;

  genvar i;

  assign wr_wait = state[WR_WAIT];
  assign rd_wait = state[RD_WAIT];
  assign req_busy = state[REQ_BUSY];
  assign req_owner_read = state[REQ_OWNER_READ];
  assign req_lock = state[REQ_LOCK];
  assign req_lock_read = state[REQ_LOCK_READ];

  // one request at a time, reads go first when both paths ask in one cycle, and a request
  // that waits for ready keeps its grant
  assign wr_want = wr_wait & ~wr_stage & ~bank_held[wr_bank];
  assign rd_want = rd_wait & ~bank_held[rd_bank];
  assign grant_read = req_lock ? req_lock_read : rd_want;
  assign bank_req_valid = ~req_busy & (req_lock | rd_want | wr_want);
  assign bank_req_write = ~grant_read;
  assign bank_req_bank = grant_read ? rd_bank : wr_bank;
  assign bank_req_root = grant_read ? rd_root : wr_root;
  assign bank_req_addr = grant_read ? rd_index : wr_index;
  assign bank_req_data = wr_root ? {43'd0, wr_data[12:0]} : {wr_data[23:0], node_low[wr_bank]};
  assign req_take = bank_req_valid & bank_req_ready;

  // a node low word is only staged, but it waits for the sweep like every bank access
  assign wr_finish = wr_wait & ((wr_stage & ~bank_held[wr_bank]) |
      (req_busy & ~req_owner_read & bank_rsp_valid));
  assign rd_finish = rd_wait & req_busy & req_owner_read & bank_rsp_valid;
  assign rd_data = rd_root ? {19'd0, bank_rsp_data[12:0]} :
      rd_high ? {8'd0, bank_rsp_data[55:32]} : bank_rsp_data[31:0];
  assign rd_ue = bank_rsp_ue;

  always @(*) begin
    state_next[WR_WAIT] = (wr_wait & ~wr_finish) | wr_start;
    state_next[RD_WAIT] = (rd_wait & ~rd_finish) | rd_start;
    state_next[REQ_BUSY] = req_take | (req_busy & ~bank_rsp_valid);
    state_next[REQ_OWNER_READ] = req_take ? grant_read : req_owner_read;
    state_next[REQ_LOCK] = bank_req_valid & ~bank_req_ready;
    state_next[REQ_LOCK_READ] = grant_read;
  end

  // One bit to a word keeps each vote in front of the request a single gate deep. A flipped
  // wait or busy bit would issue a request nobody asked for or hold the window for good.
  generate
    for (i = 0; i < STATE_W; i = i + 1) begin : g_state
      crs_tmr_word #(
          .WIDTH(1),
          .RESET(1'b0)
      ) u_bit (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(state_next[i]),
          .value(state[i]),
          .fix(fix[i])
      );
    end
  endgenerate

  // staged node low words, held until the high word's write
  generate
    for (i = 0; i < 2; i = i + 1) begin : g_node_low
      crs_tmr_word #(
          .WIDTH(32),
          .RESET(32'd0)
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(wr_finish & wr_stage & (wr_bank == (i == 1))),
          .wr_data(wr_data),
          .value(node_low[i]),
          .fix(fix[STATE_W+i])
      );
    end
  endgenerate

endmodule
