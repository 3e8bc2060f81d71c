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
    input         event_clear,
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
    output        err_drop_ue,
    output        entry_bad,
    output        tmr_fix
);

  wire ram_fix;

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

  // queue control, voted
  localparam CONTROL_W = 4 * (ADDR_W + 1) + 14;

  wire [   ADDR_W:0] wr_ptr;
  wire [   ADDR_W:0] rd_ptr;
  wire               issue_d1;
  wire [   ADDR_W:0] first_ptr;
  wire               first_held;
  wire [   ADDR_W:0] last_ptr;
  wire               last_held;
  wire [        1:0] first_pipe;
  wire [        1:0] last_pipe;
  wire [        1:0] stage_count;
  wire               half;
  wire               drop;
  wire               coef_valid_voted;
  wire               coef_first_voted;
  wire               coef_last_voted;
  reg  [   ADDR_W:0] wr_ptr_next;
  reg  [   ADDR_W:0] rd_ptr_next;
  reg                issue_d1_next;
  reg  [   ADDR_W:0] first_ptr_next;
  reg                first_held_next;
  reg  [   ADDR_W:0] last_ptr_next;
  reg                last_held_next;
  reg  [        1:0] first_pipe_next;
  reg  [        1:0] last_pipe_next;
  reg  [        1:0] stage_count_next;
  reg                half_next;
  reg                drop_next;
  reg                coef_valid_next;
  reg                coef_first_next;
  reg                coef_last_next;

  reg  [ENTRY_W-1:0] stage0_reg;
  reg  [ENTRY_W-1:0] stage1_reg;
  reg  [ENTRY_W-1:0] stage2_reg;
  reg  [        2:0] stage_parity_reg;

  reg  [        3:0] coef_channel_reg;
  reg  [        2:0] coef_band_reg;
  reg  [       15:0] coef_data_reg;
  wire               coef_ue_voted;
  wire               control_fix;
  wire               ue_fix;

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
  wire               take;
  wire               rsp_parity;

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
      .rd_addr(rd_ptr[ADDR_W-1:0]),
      .wr_valid(push_valid),
      .wr_addr(wr_ptr[ADDR_W-1:0]),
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
      .err_drop_ue(err_drop_ue),
      .tmr_fix(ram_fix)
  );

  assign ram_data = {push_entry[UE_BIT], push_entry[FIRST_BIT-1:0]};

  // head of the staging registers, a level-5 entry gives D5 and then A5
  assign head_valid = (stage_count != 2'd0);
  assign head_double = (stage0_reg[BAND_LSB+:3] == `CRS_BAND_D5);
  assign pop = head_valid & (~head_double | half);

  // reads are issued only when the staging registers are sure to have room for the word
  assign ram_empty = (rd_ptr == wr_ptr);
  assign occupancy = stage_count - {1'b0, pop} + {1'b0, issue_d1} + {1'b0, rsp_valid};
  assign issue = ~event_clear & ~ram_empty & ~ram_init_busy & (occupancy < STAGE_DEPTH);

  // a response to a read issued before a clear is dropped
  assign take = rsp_valid & ~drop;
  assign fill_pos = stage_count - {1'b0, pop};
  assign issue_first = issue & first_held & (rd_ptr == first_ptr);
  assign issue_last = issue & last_held & (rd_ptr == last_ptr);
  assign rsp_word = {
    rsp_data[RAM_W-1] | rsp_ue, last_pipe[1], first_pipe[1], rsp_data[FIRST_BIT-1:0]
  };

  always @(*) begin
    wr_ptr_next = wr_ptr;
    rd_ptr_next = rd_ptr;
    first_ptr_next = first_ptr;
    first_held_next = first_held;
    last_ptr_next = last_ptr;
    last_held_next = last_held;
    half_next = half;
    if (push_valid) wr_ptr_next = wr_ptr + 1'b1;
    if (issue) rd_ptr_next = rd_ptr + 1'b1;
    issue_d1_next = issue;
    first_pipe_next = {first_pipe[0], issue_first};
    last_pipe_next = {last_pipe[0], issue_last};
    if (push_valid && push_entry[FIRST_BIT]) begin
      first_held_next = 1'b1;
      first_ptr_next  = wr_ptr;
    end else if (issue_first) begin
      first_held_next = 1'b0;
    end
    if (push_valid && push_entry[LAST_BIT]) begin
      last_held_next = 1'b1;
      last_ptr_next  = wr_ptr;
    end else if (issue_last) begin
      last_held_next = 1'b0;
    end
    stage_count_next = fill_pos + {1'b0, take};
    if (head_valid) half_next = head_double & ~half;
    drop_next = 1'b0;
    coef_valid_next = head_valid;
    if (head_double && half) begin
      coef_first_next = 1'b0;
      coef_last_next  = head_valid & stage0_reg[LAST_BIT];
    end else begin
      coef_first_next = head_valid & stage0_reg[FIRST_BIT];
      coef_last_next  = head_valid & stage0_reg[LAST_BIT] & ~head_double;
    end

    // a clear empties the queue, its array keeps the words
    if (event_clear) begin
      wr_ptr_next = {ADDR_W + 1{1'b0}};
      rd_ptr_next = {ADDR_W + 1{1'b0}};
      issue_d1_next = 1'b0;
      first_held_next = 1'b0;
      last_held_next = 1'b0;
      first_pipe_next = 2'b00;
      last_pipe_next = 2'b00;
      stage_count_next = 2'd0;
      half_next = 1'b0;
      drop_next = 1'b1;
      coef_valid_next = 1'b0;
      coef_first_next = 1'b0;
      coef_last_next = 1'b0;
    end
  end

  // The pointers and flags live from one event to the next, and a flip would lose the framing
  // of an event or replay old words, so they are voted.
  crs_tmr_word #(
      .WIDTH(CONTROL_W),
      .RESET({CONTROL_W{1'b0}})
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        coef_last_next,
        coef_first_next,
        coef_valid_next,
        drop_next,
        half_next,
        stage_count_next,
        last_pipe_next,
        first_pipe_next,
        last_held_next,
        last_ptr_next,
        first_held_next,
        first_ptr_next,
        issue_d1_next,
        rd_ptr_next,
        wr_ptr_next
      }),
      .value({
        coef_last_voted,
        coef_first_voted,
        coef_valid_voted,
        drop,
        half,
        stage_count,
        last_pipe,
        first_pipe,
        last_held,
        last_ptr,
        first_held,
        first_ptr,
        issue_d1,
        rd_ptr,
        wr_ptr
      }),
      .fix(control_fix)
  );

  // the UE flag of the coefficient that leaves is voted like its first and last bits
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_coef_ue (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(head_valid & stage0_reg[UE_BIT]),
      .value(coef_ue_voted),
      .fix(ue_fix)
  );

  // staging shift registers, each with a parity bit over the fields that steer or flag the output
  assign rsp_parity = ^{
    rsp_word[BAND_LSB+:3], rsp_word[FIRST_BIT], rsp_word[LAST_BIT], rsp_word[UE_BIT]
  };

  always @(posedge clk) begin
    if (take && fill_pos == 2'd0) begin
      stage0_reg <= rsp_word;
      stage_parity_reg[0] <= rsp_parity;
    end else if (pop) begin
      stage0_reg <= stage1_reg;
      stage_parity_reg[0] <= stage_parity_reg[1];
    end

    if (take && fill_pos == 2'd1) begin
      stage1_reg <= rsp_word;
      stage_parity_reg[1] <= rsp_parity;
    end else if (pop) begin
      stage1_reg <= stage2_reg;
      stage_parity_reg[1] <= stage_parity_reg[2];
    end

    if (take && fill_pos == 2'd2) begin
      stage2_reg <= rsp_word;
      stage_parity_reg[2] <= rsp_parity;
    end
  end

  // the head is checked in every cycle it is used
  assign entry_bad = head_valid & ~event_clear & (stage_parity_reg[0] ^ (^{
    stage0_reg[BAND_LSB+:3], stage0_reg[FIRST_BIT], stage0_reg[LAST_BIT], stage0_reg[UE_BIT]
  }));

  // coefficient output
  always @(posedge clk) begin
    coef_channel_reg <= stage0_reg[CHANNEL_LSB+:4];
    if (head_double && half) begin
      coef_band_reg <= `CRS_BAND_A5;
      coef_data_reg <= stage0_reg[LOW_LSB+:16];
    end else begin
      coef_band_reg <= stage0_reg[BAND_LSB+:3];
      coef_data_reg <= stage0_reg[DETAIL_LSB+:16];
    end
  end

  assign init_busy = ram_init_busy;
  assign coef_valid = coef_valid_voted;
  assign coef_channel = coef_channel_reg;
  assign coef_band = coef_band_reg;
  assign coef_data = coef_data_reg;
  assign coef_first = coef_first_voted;
  assign coef_last = coef_last_voted;
  assign coef_ue = coef_ue_voted;

  assign tmr_fix = control_fix | ue_fix | ram_fix;

endmodule
