module crs_reg_banks (
    input clk,
    input rst_n,

    // users of the banks
    input       active_holds,
    input       active_bank,
    input [1:0] slot_valid,
    input [1:0] slot_bank,

    // register writes and commands
    input [ 1:0] id_write,
    input [ 1:0] size_write,
    input [15:0] wr_data,
    input [15:0] wr_mask,
    input [11:0] bank_size_new,
    input [ 1:0] cmd_bank_clear,

    // tree engine
    input  [1:0] bank_bad_set,
    input  [1:0] bank_init_busy,
    output [1:0] bank_clear,
    output [1:0] bank_held,

    // state, bank 0 in the lowest bits
    output [ 1:0] bank_bad,
    output [ 3:0] use_count,
    output [ 1:0] use_zero,
    output [ 1:0] bank_free,
    output [31:0] bank_id,
    output [23:0] bank_size,

    // corrections of BAD, the IDs, the sizes, the use checks, the clear pulses and the clear holds
    output [11:0] fix
);

  wire [ 1:0] bad_value;
  wire [15:0] bank_id_value   [0:1];
  wire [11:0] bank_size_value [0:1];
  reg  [ 1:0] use_count_value [0:1];
  reg  [ 1:0] use_zero_next;
  reg  [ 1:0] bank_free_next;
  wire [ 1:0] use_zero_value;
  wire [ 1:0] bank_free_value;
  wire [ 1:0] bank_clear_value;
  wire [ 1:0] clear_hold_value[0:1];

  integer k;
  genvar i;

  // use counts

  always @(*) begin
    for (k = 0; k < 2; k = k + 1) begin
      use_count_value[k] = {1'b0, active_holds & (active_bank == k[0])} +
          {1'b0, slot_valid[0] & (slot_bank[0] == k[0])} +
          {1'b0, slot_valid[1] & (slot_bank[1] == k[0])};
    end
  end

  // bank checks use the state of the cycle before, which is the cycle a request was accepted in,
  // and the reset configuration (generation 0) holds no bank
  always @(*) begin
    for (k = 0; k < 2; k = k + 1) begin
      use_zero_next[k]  = (use_count_value[k] == 2'd0);
      bank_free_next[k] = (use_count_value[k] == 2'd0) & ~bad_value[k];
    end
  end

  // A flipped check would let a write or a clear reach a bank in use. One bit to a word keeps
  // the vote in front of the write enables a single gate deep.
  generate
    for (i = 0; i < 2; i = i + 1) begin : g_check
      crs_tmr_word #(
          .WIDTH(1),
          .RESET(1'b1)
      ) u_use_zero (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(use_zero_next[i]),
          .value(use_zero_value[i]),
          .fix(fix[5+i])
      );

      crs_tmr_word #(
          .WIDTH(1),
          .RESET(1'b1)
      ) u_bank_free (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(bank_free_next[i]),
          .value(bank_free_value[i]),
          .fix(fix[7+i])
      );
    end
  endgenerate

  // clear wins over a bad report of the same cycle, because the sweep rewrites every word
  crs_tmr_word #(
      .WIDTH(2),
      .RESET(2'd0)
  ) u_bank_bad (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en((|bank_bad_set) | (|cmd_bank_clear)),
      .wr_data((bad_value | bank_bad_set) & ~cmd_bank_clear),
      .value(bad_value),
      .fix(fix[0])
  );

  generate
    for (i = 0; i < 2; i = i + 1) begin : g_bank
      crs_tmr_word #(
          .WIDTH(16),
          .RESET(16'd0)
      ) u_id (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(id_write[i]),
          .wr_data((bank_id_value[i] & ~wr_mask[15:0]) | (wr_data[15:0] & wr_mask[15:0])),
          .value(bank_id_value[i]),
          .fix(fix[1+i])
      );

      // a cleared bank holds no trees until software sizes it again
      crs_tmr_word #(
          .WIDTH(12),
          .RESET(12'h200)
      ) u_size (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(size_write[i] | cmd_bank_clear[i]),
          .wr_data(cmd_bank_clear[i] ? 12'h200 : bank_size_new),
          .value(bank_size_value[i]),
          .fix(fix[3+i])
      );

      assign bank_id[16*i+:16]   = bank_id_value[i];
      assign bank_size[12*i+:12] = bank_size_value[i];
      assign use_count[2*i+:2]   = use_count_value[i];

      // cycles until the tree engine shows the sweep of a cleared bank
      crs_tmr_word #(
          .WIDTH(2),
          .RESET(2'd0)
      ) u_clear_hold (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(cmd_bank_clear[i] ? 2'd3 :
                   (clear_hold_value[i] != 2'd0) ? clear_hold_value[i] - 2'd1 : 2'd0),
          .value(clear_hold_value[i]),
          .fix(fix[10+i])
      );

      assign bank_held[i] = bank_init_busy[i] | cmd_bank_clear[i] | (clear_hold_value[i] != 2'd0);
    end
  endgenerate

  // a flipped pulse would sweep a bank in use
  crs_tmr_word #(
      .WIDTH(2),
      .RESET(2'd0)
  ) u_bank_clear (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(cmd_bank_clear),
      .value(bank_clear_value),
      .fix(fix[9])
  );

  assign bank_clear = bank_clear_value;
  assign bank_bad   = bad_value;
  assign use_zero   = use_zero_value;
  assign bank_free  = bank_free_value;

endmodule
