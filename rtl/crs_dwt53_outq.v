`include "crs_defs.vh"

module crs_dwt53_outq #(
    parameter MEM_ID = 22
) (
    input         clk,
    input         rst_n,
    input         push_valid,
    input  [41:0] push_entry,
    input         scrub_en,
    input         scrub_tick,
    output        init_busy,
    output        coef_valid,
    output [ 3:0] coef_channel,
    output [ 2:0] coef_band,
    output [15:0] coef_data,
    output        coef_first,
    output        coef_last,
    output        coef_ue,
    output        err_valid,
    output        err_ue,
    output [ 4:0] err_addr,
    output        err_drop,
    output        err_drop_ue
);

  // entry fields
  localparam ENTRY_W = 42;
  localparam CHANNEL_LSB = 0;
  localparam BAND_LSB = 4;
  localparam DETAIL_LSB = 7;
  localparam LOW_LSB = 23;
  localparam FIRST_BIT = 39;
  localparam LAST_BIT = 40;
  localparam UE_BIT = 41;

  // first and last are kept beside the array, so an upset in a word cannot break the event framing
  localparam RAM_W = ENTRY_W - 2;

  localparam DEPTH = 32;
  localparam ADDR_W = 5;
  localparam [1:0] STAGE_DEPTH = 2'd3;

  reg  [   ADDR_W:0] wr_ptr_reg;
  reg  [   ADDR_W:0] rd_ptr_reg;
  reg                issue_d1_reg;
  reg  [   ADDR_W:0] first_ptr_reg;
  reg                first_held_reg;
  reg  [   ADDR_W:0] last_ptr_reg;
  reg                last_held_reg;
  reg  [        1:0] first_pipe_reg;
  reg  [        1:0] last_pipe_reg;
  reg  [        1:0] stage_count_reg;
  reg  [ENTRY_W-1:0] stage0_reg;
  reg  [ENTRY_W-1:0] stage1_reg;
  reg  [ENTRY_W-1:0] stage2_reg;
  reg                half_reg;

  reg                coef_valid_reg;
  reg  [        3:0] coef_channel_reg;
  reg  [        2:0] coef_band_reg;
  reg  [       15:0] coef_data_reg;
  reg                coef_first_reg;
  reg                coef_last_reg;
  reg                coef_ue_reg;

  wire               ram_init_busy;
  wire               rsp_valid;
  wire [  RAM_W-1:0] ram_data;
  wire [  RAM_W-1:0] rsp_data;
  wire               issue_first;
  wire               issue_last;
  // verilator lint_off UNUSEDSIGNAL
  // corrected words need no action here, the error port reports them
  wire               rsp_ce;
  // verilator lint_on UNUSEDSIGNAL
  wire               rsp_ue;
  // verilator lint_off UNUSEDSIGNAL
  // the sweep of a flop array is not reported
  wire               scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL

  wire               ram_empty;
  wire               head_valid;
  wire               head_double;
  wire               pop;
  wire               issue;
  wire [        1:0] occupancy;
  wire [        1:0] fill_pos;
  wire [ENTRY_W-1:0] rsp_word;

  crs_ram_secded #(
      .DATA_W (RAM_W),
      .DEPTH  (DEPTH),
      .ADDR_W (ADDR_W),
      .BACKEND(0),
      .MEM_ID (MEM_ID)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(1'b0),
      .init_busy(ram_init_busy),
      .rd_valid(issue),
      .rd_addr(rd_ptr_reg[ADDR_W-1:0]),
      .wr_valid(push_valid),
      .wr_addr(wr_ptr_reg[ADDR_W-1:0]),
      .wr_data(ram_data),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .rsp_ce(rsp_ce),
      .rsp_ue(rsp_ue),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .scrub_wrap(scrub_wrap),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_addr(err_addr),
      .err_drop(err_drop),
      .err_drop_ue(err_drop_ue)
  );

  assign ram_data = {push_entry[UE_BIT], push_entry[FIRST_BIT-1:0]};

  // head of the staging registers, a level-5 entry gives D5 and then A5
  assign head_valid = (stage_count_reg != 2'd0);
  assign head_double = (stage0_reg[BAND_LSB+:3] == `CRS_BAND_D5);
  assign pop = head_valid & (~head_double | half_reg);

  // reads are issued only when the staging registers are sure to have room for the word
  assign ram_empty = (rd_ptr_reg == wr_ptr_reg);
  assign occupancy = stage_count_reg - {1'b0, pop} + {1'b0, issue_d1_reg} + {1'b0, rsp_valid};
  assign issue = ~ram_empty & ~ram_init_busy & (occupancy < STAGE_DEPTH);

  assign fill_pos = stage_count_reg - {1'b0, pop};
  assign issue_first = issue & first_held_reg & (rd_ptr_reg == first_ptr_reg);
  assign issue_last = issue & last_held_reg & (rd_ptr_reg == last_ptr_reg);
  assign rsp_word = {
    rsp_data[RAM_W-1] | rsp_ue, last_pipe_reg[1], first_pipe_reg[1], rsp_data[FIRST_BIT-1:0]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {ADDR_W + 1{1'b0}};
      rd_ptr_reg <= {ADDR_W + 1{1'b0}};
      issue_d1_reg <= 1'b0;
      first_held_reg <= 1'b0;
      last_held_reg <= 1'b0;
      first_ptr_reg <= {ADDR_W + 1{1'b0}};
      last_ptr_reg <= {ADDR_W + 1{1'b0}};
      first_pipe_reg <= 2'b00;
      last_pipe_reg <= 2'b00;
      stage_count_reg <= 2'd0;
      half_reg <= 1'b0;
    end else begin
      if (push_valid) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (issue) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      issue_d1_reg   <= issue;
      first_pipe_reg <= {first_pipe_reg[0], issue_first};
      last_pipe_reg  <= {last_pipe_reg[0], issue_last};
      if (push_valid && push_entry[FIRST_BIT]) begin
        first_held_reg <= 1'b1;
        first_ptr_reg  <= wr_ptr_reg;
      end else if (issue_first) begin
        first_held_reg <= 1'b0;
      end
      if (push_valid && push_entry[LAST_BIT]) begin
        last_held_reg <= 1'b1;
        last_ptr_reg  <= wr_ptr_reg;
      end else if (issue_last) begin
        last_held_reg <= 1'b0;
      end
      stage_count_reg <= fill_pos + {1'b0, rsp_valid};
      if (head_valid) half_reg <= head_double & ~half_reg;
    end
  end

  // staging shift registers
  always @(posedge clk) begin
    if (rsp_valid && fill_pos == 2'd0) stage0_reg <= rsp_word;
    else if (pop) stage0_reg <= stage1_reg;

    if (rsp_valid && fill_pos == 2'd1) stage1_reg <= rsp_word;
    else if (pop) stage1_reg <= stage2_reg;

    if (rsp_valid && fill_pos == 2'd2) stage2_reg <= rsp_word;
  end

  // coefficient output
  always @(posedge clk) begin
    if (!rst_n) begin
      coef_valid_reg <= 1'b0;
    end else begin
      coef_valid_reg <= head_valid;
    end
  end

  always @(posedge clk) begin
    coef_channel_reg <= stage0_reg[CHANNEL_LSB+:4];
    coef_ue_reg <= stage0_reg[UE_BIT];
    if (head_double && half_reg) begin
      coef_band_reg  <= `CRS_BAND_A5;
      coef_data_reg  <= stage0_reg[LOW_LSB+:16];
      coef_first_reg <= 1'b0;
      coef_last_reg  <= head_valid & stage0_reg[LAST_BIT];
    end else begin
      coef_band_reg  <= stage0_reg[BAND_LSB+:3];
      coef_data_reg  <= stage0_reg[DETAIL_LSB+:16];
      coef_first_reg <= head_valid & stage0_reg[FIRST_BIT];
      coef_last_reg  <= head_valid & stage0_reg[LAST_BIT] & ~head_double;
    end
  end

  assign init_busy = ram_init_busy;
  assign coef_valid = coef_valid_reg;
  assign coef_channel = coef_channel_reg;
  assign coef_band = coef_band_reg;
  assign coef_data = coef_data_reg;
  assign coef_first = coef_first_reg;
  assign coef_last = coef_last_reg;
  assign coef_ue = coef_ue_reg;

endmodule
