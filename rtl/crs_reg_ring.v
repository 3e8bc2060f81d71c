module crs_reg_ring (
    input clk,
    input rst_n,

    // register writes
    input             wr_do,
    input      [ 6:0] wr_word,
    input      [31:0] wr_data,
    input      [31:0] wr_mask,
    output reg        wr_refuse,

    // producers and the ring lock
    input        ring_en,
    input        ring_busy,
    input [15:0] desc_prod,
    input [28:0] pay_prod,

    // axi errors of the record writer
    input        axi_err_valid,
    input [31:0] axi_err_addr,
    input [ 2:0] axi_err_info,

    // whole register values
    output [31:0] desc_base,
    output [ 3:0] desc_count,
    output [15:0] desc_cons,
    output [31:0] pay_base,
    output [15:0] pay_pages,
    output [31:0] pay_cons,
    output [31:0] axi_err_addr_value,
    output [ 2:0] axi_err_info_value,

    // corrections, DESC_BASE to AXI_ERR_INFO in register order
    output [7:0] fix
);

  localparam [6:0] REG_DESC_BASE = 7'h28;
  localparam [6:0] REG_DESC_COUNT = 7'h29;
  localparam [6:0] REG_DESC_CONS = 7'h2B;
  localparam [6:0] REG_PAY_BASE = 7'h2C;
  localparam [6:0] REG_PAY_PAGES = 7'h2D;
  localparam [6:0] REG_PAY_CONS = 7'h2F;

  wire [23:0] desc_base_value;
  wire [3:0] desc_count_value;
  wire [15:0] desc_cons_value;
  wire [19:0] pay_base_value;
  wire [15:0] pay_pages_value;
  wire [28:0] pay_cons_value;

  // compares in quarters, so that no carry runs further than a quarter of the index
  function desc_less;
    input [15:0] a;
    input [15:0] b;
    begin
      desc_less = (a[15:12] < b[15:12]) ||
          ((a[15:12] == b[15:12]) && (a[11:8] < b[11:8])) ||
          ((a[15:8] == b[15:8]) && (a[7:4] < b[7:4])) ||
          ((a[15:4] == b[15:4]) && (a[3:0] < b[3:0]));
    end
  endfunction

  function pay_less;
    input [28:0] a;
    input [28:0] b;
    begin
      pay_less = (a[28:22] < b[28:22]) ||
          ((a[28:22] == b[28:22]) && (a[21:15] < b[21:15])) ||
          ((a[28:15] == b[28:15]) && (a[14:8] < b[14:8])) ||
          ((a[28:8] == b[28:8]) && (a[7:0] < b[7:0]));
    end
  endfunction

  // write checks
  wire [15:0] desc_cons_new = (desc_cons_value & ~wr_mask[15:0]) | (wr_data[15:0] & wr_mask[15:0]);
  wire [28:0] pay_cons_new = (pay_cons_value & ~wr_mask[31:3]) | (wr_data[31:3] & wr_mask[31:3]);

  // A consumer write may move the index forward by no more than the room up to the producer,
  // modulo the index range. Three compares replace the two subtractions and their compare. Where
  // the producer and the new index have both wrapped past the old index or neither has, the new
  // index must not pass the producer, and otherwise the write is refused exactly when only the
  // new index wrapped.
  wire desc_room_wrap = desc_less(desc_prod, desc_cons_value);
  wire desc_move_wrap = desc_less(desc_cons_new, desc_cons_value);
  wire desc_pass = desc_less(desc_prod, desc_cons_new);
  wire pay_room_wrap = pay_less(pay_prod, pay_cons_value);
  wire pay_move_wrap = pay_less(pay_cons_new, pay_cons_value);
  wire pay_pass = pay_less(pay_prod, pay_cons_new);

  wire ring_locked = ring_en | ring_busy;
  wire [3:0] desc_count_new = (desc_count_value & ~wr_mask[3:0]) | (wr_data[3:0] & wr_mask[3:0]);
  wire [15:0] pay_pages_new = (pay_pages_value & ~wr_mask[15:0]) | (wr_data[15:0] & wr_mask[15:0]);

  wire desc_count_refuse = ring_locked | (desc_count_new == 4'd0);
  wire pay_pages_refuse = ring_locked | (pay_pages_new == 16'd0);
  wire desc_cons_refuse = (desc_room_wrap == desc_move_wrap) ? desc_pass : desc_move_wrap;
  wire pay_cons_refuse = (pay_room_wrap == pay_move_wrap) ? pay_pass : pay_move_wrap;

  always @(*) begin
    case (wr_word)
      REG_DESC_BASE, REG_PAY_BASE: wr_refuse = ring_locked;
      REG_DESC_COUNT: wr_refuse = desc_count_refuse;
      REG_PAY_PAGES: wr_refuse = pay_pages_refuse;
      REG_DESC_CONS: wr_refuse = desc_cons_refuse;
      REG_PAY_CONS: wr_refuse = pay_cons_refuse;
      default: wr_refuse = 1'b0;
    endcase
  end

  // each word's enable carries its own check, so that no check waits for the word decode
  wire desc_base_write = wr_do & (wr_word == REG_DESC_BASE) & ~ring_locked;
  wire desc_count_write = wr_do & (wr_word == REG_DESC_COUNT) & ~desc_count_refuse;
  wire desc_cons_write = wr_do & (wr_word == REG_DESC_CONS) & ~desc_cons_refuse;
  wire pay_base_write = wr_do & (wr_word == REG_PAY_BASE) & ~ring_locked;
  wire pay_pages_write = wr_do & (wr_word == REG_PAY_PAGES) & ~pay_pages_refuse;
  wire pay_cons_write = wr_do & (wr_word == REG_PAY_CONS) & ~pay_cons_refuse;

  // ring words
  crs_tmr_word #(
      .WIDTH(24),
      .RESET(24'd0)
  ) u_desc_base (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(desc_base_write),
      .wr_data((desc_base_value & ~wr_mask[31:8]) | (wr_data[31:8] & wr_mask[31:8])),
      .value(desc_base_value),
      .fix(fix[0])
  );

  crs_tmr_word #(
      .WIDTH(4),
      .RESET(4'd4)
  ) u_desc_count (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(desc_count_write),
      .wr_data(desc_count_new),
      .value(desc_count_value),
      .fix(fix[1])
  );

  crs_tmr_word #(
      .WIDTH(16),
      .RESET(16'd0)
  ) u_desc_cons (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(desc_cons_write),
      .wr_data(desc_cons_new),
      .value(desc_cons_value),
      .fix(fix[2])
  );

  crs_tmr_word #(
      .WIDTH(20),
      .RESET(20'd0)
  ) u_pay_base (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(pay_base_write),
      .wr_data((pay_base_value & ~wr_mask[31:12]) | (wr_data[31:12] & wr_mask[31:12])),
      .value(pay_base_value),
      .fix(fix[3])
  );

  crs_tmr_word #(
      .WIDTH(16),
      .RESET(16'd1)
  ) u_pay_pages (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(pay_pages_write),
      .wr_data(pay_pages_new),
      .value(pay_pages_value),
      .fix(fix[4])
  );

  crs_tmr_word #(
      .WIDTH(29),
      .RESET(29'd0)
  ) u_pay_cons (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(pay_cons_write),
      .wr_data(pay_cons_new),
      .value(pay_cons_value),
      .fix(fix[5])
  );

  crs_tmr_word #(
      .WIDTH(32),
      .RESET(32'd0)
  ) u_axi_err_addr (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(axi_err_valid),
      .wr_data(axi_err_addr),
      .value(axi_err_addr_value),
      .fix(fix[6])
  );

  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'd0)
  ) u_axi_err_info (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(axi_err_valid),
      .wr_data(axi_err_info),
      .value(axi_err_info_value),
      .fix(fix[7])
  );

  assign desc_base  = {desc_base_value, 8'd0};
  assign desc_count = desc_count_value;
  assign desc_cons  = desc_cons_value;
  assign pay_base   = {pay_base_value, 12'd0};
  assign pay_pages  = pay_pages_value;
  assign pay_cons   = {pay_cons_value, 3'd0};

endmodule
