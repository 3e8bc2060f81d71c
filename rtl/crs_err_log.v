`include "crs_defs.vh"

module crs_err_log #(
    parameter PORTS   = 8,
    parameter COUNT_W = 5
) (
    input clk,
    input rst_n,

    input [   PORTS-1:0] rep_valid,
    input [   PORTS-1:0] rep_ue,
    input [ 6*PORTS-1:0] rep_mem,
    input [16*PORTS-1:0] rep_addr,
    input [ 3*PORTS-1:0] rep_ce_count,
    input [ 3*PORTS-1:0] rep_ue_count,
    input [   PORTS-1:0] rep_lost,

    input         pop,
    input         clear_overflow,
    input         scrub_en,
    input         scrub_tick,
    input         entry_rd_valid,
    output        entry_rsp_valid,
    output [31:0] entry_rsp_data,
    output        entry_rsp_ue,

    output [        4:0] count,
    output               overflow,
    output               overflow_event,
    output [COUNT_W-1:0] ce_count,
    output [COUNT_W-1:0] ue_count,
    output               tmr_fix
);

  localparam SOURCES = PORTS + 1;
  localparam DEPTH = 16;
  localparam PTR_W = 4;
  localparam MEM_W = 6;
  localparam ADDR_W = 16;
  localparam ENTRY_W = 1 + MEM_W + ADDR_W;

  // the log's own array reports as the last source
  wire    [        SOURCES-1:0] src_valid;
  wire    [        SOURCES-1:0] src_ue;
  wire    [  MEM_W*SOURCES-1:0] src_mem;
  wire    [ ADDR_W*SOURCES-1:0] src_addr;

  wire                          own_err_valid;
  wire                          own_err_ue;
  wire    [          PTR_W-1:0] own_err_addr;
  wire                          own_drop_valid;
  wire                          own_drop_ue;

  // two entries per source, the first of each source takes part in the pick
  reg     [        SOURCES-1:0] first_valid_reg;
  reg     [        SOURCES-1:0] first_old_reg;
  reg     [ENTRY_W*SOURCES-1:0] first_entry_reg;
  reg     [        SOURCES-1:0] second_valid_reg;
  reg     [ENTRY_W*SOURCES-1:0] second_entry_reg;

  wire    [        SOURCES-1:0] candidate;
  wire    [        SOURCES-1:0] pick;
  wire                          pick_any;
  reg     [        ENTRY_W-1:0] pick_entry;

  wire    [        SOURCES-1:0] taken;
  reg     [        SOURCES-1:0] kept_valid;
  reg     [        SOURCES-1:0] kept_old;
  reg     [        SOURCES-1:0] kept_second;
  wire                          kept_any;
  wire                          kept_any_old;
  wire    [        SOURCES-1:0] collide;
  wire    [ENTRY_W*SOURCES-1:0] src_entry;

  reg     [          PTR_W-1:0] head_reg;
  reg     [          PTR_W-1:0] tail_reg;
  reg     [                4:0] count_reg;
  reg                           overflow_reg;
  reg                           overflow_event_reg;
  reg     [        COUNT_W-1:0] ce_count_reg;
  reg     [        COUNT_W-1:0] ue_count_reg;
  reg     [        COUNT_W-1:0] ce_sum;
  reg     [        COUNT_W-1:0] ue_sum;

  wire                          ram_init_busy;
  wire                          log_full;
  wire                          push;
  wire                          drop;
  wire                          pop_take;
  wire    [        ENTRY_W-1:0] rsp_entry;
  wire                          rsp_valid;
  wire                          rsp_ue;

  // nobody waits for a scrub pass of the log, and a corrected entry needs no flag on read
  wire                          unused_scrub_wrap;
  wire                          unused_rsp_ce;

  integer                       s;

  assign src_valid = {own_err_valid, rep_valid};
  assign src_ue = {own_err_ue, rep_ue};
  assign src_mem = {`CRS_MEM_ERRLOG, rep_mem};
  assign src_addr = {{(ADDR_W - PTR_W) {1'b0}}, own_err_addr, rep_addr};

  // error counts of the cycle, from the units' counts and the log's own reports
  always @(*) begin
    ce_sum = {{(COUNT_W - 1) {1'b0}}, own_err_valid & ~own_err_ue} +
        {{(COUNT_W - 1) {1'b0}}, own_drop_valid & ~own_drop_ue};
    ue_sum = {{(COUNT_W - 1) {1'b0}}, own_err_valid & own_err_ue} +
        {{(COUNT_W - 1) {1'b0}}, own_drop_ue};
    for (s = 0; s < PORTS; s = s + 1) begin
      ce_sum = ce_sum + {{(COUNT_W - 3) {1'b0}}, rep_ce_count[3*s+:3]};
      ue_sum = ue_sum + {{(COUNT_W - 3) {1'b0}}, rep_ue_count[3*s+:3]};
    end
  end

  genvar g;
  genvar h;
  generate
    for (g = 0; g < SOURCES; g = g + 1) begin : g_entry
      assign src_entry[g*ENTRY_W+:ENTRY_W] = {
        src_ue[g], src_mem[g*MEM_W+:MEM_W], src_addr[g*ADDR_W+:ADDR_W]
      };
    end
  endgenerate

  // Oldest batch first, lowest memory id within it. Every pair of sources is compared at once,
  // so the pick is one compare deep rather than a chain over the sources.
  generate
    for (g = 0; g < SOURCES; g = g + 1) begin : g_pick
      wire [  MEM_W-1:0] own_mem = first_entry_reg[g*ENTRY_W+ADDR_W+:MEM_W];
      wire [SOURCES-1:0] beaten;
      for (h = 0; h < SOURCES; h = h + 1) begin : g_rival
        if (h == g) begin : g_self
          assign beaten[h] = 1'b0;
        end else begin : g_other
          wire [MEM_W-1:0] rival_mem = first_entry_reg[h*ENTRY_W+ADDR_W+:MEM_W];
          assign beaten[h] = candidate[h] &&
              ((h < g) ? (rival_mem <= own_mem) : (rival_mem < own_mem));
        end
      end
      assign candidate[g] = first_valid_reg[g] & first_old_reg[g];
      assign pick[g] = candidate[g] & ~|beaten;
    end
  endgenerate

  always @(*) begin
    pick_entry = {ENTRY_W{1'b0}};
    for (s = 0; s < SOURCES; s = s + 1) begin
      pick_entry = pick_entry | ({ENTRY_W{pick[s]}} & first_entry_reg[s*ENTRY_W+:ENTRY_W]);
    end
  end

  assign pick_any = |candidate;

  // the holding stage drains one entry per cycle once the array is swept
  assign pop_take = pop & (count_reg != 5'd0);
  assign log_full = (count_reg == DEPTH[4:0]) & ~pop_take;
  assign taken = ram_init_busy ? {SOURCES{1'b0}} : pick;
  assign push = pick_any & ~ram_init_busy & ~log_full;

  // what stays after the drain, a second entry moving up is younger than every first entry
  always @(*) begin
    for (s = 0; s < SOURCES; s = s + 1) begin
      kept_valid[s]  = taken[s] ? second_valid_reg[s] : first_valid_reg[s];
      kept_old[s]    = ~taken[s] & first_old_reg[s];
      kept_second[s] = ~taken[s] & second_valid_reg[s];
    end
  end

  assign kept_any = |kept_valid;
  assign kept_any_old = |(kept_valid & kept_old);
  assign collide = src_valid & kept_valid & kept_second;
  assign drop = (pick_any & ~ram_init_busy & log_full) | (|collide);

  // a new report joins the oldest batch only when nothing else is held
  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg  <= {SOURCES{1'b0}};
      first_old_reg    <= {SOURCES{1'b0}};
      second_valid_reg <= {SOURCES{1'b0}};
    end else begin
      first_valid_reg <= kept_valid | src_valid;
      first_old_reg    <= (kept_valid & (kept_old | {SOURCES{~kept_any_old}})) |
          (~kept_valid & src_valid & {SOURCES{~kept_any}});
      second_valid_reg <= kept_second | (src_valid & kept_valid);
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < SOURCES; s = s + 1) begin
      if (!kept_valid[s]) begin
        first_entry_reg[s*ENTRY_W+:ENTRY_W] <= src_entry[s*ENTRY_W+:ENTRY_W];
      end else if (taken[s]) begin
        first_entry_reg[s*ENTRY_W+:ENTRY_W] <= second_entry_reg[s*ENTRY_W+:ENTRY_W];
      end
      if (src_valid[s] && kept_valid[s] && !kept_second[s]) begin
        second_entry_reg[s*ENTRY_W+:ENTRY_W] <= src_entry[s*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // fifo pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg           <= {PTR_W{1'b0}};
      tail_reg           <= {PTR_W{1'b0}};
      count_reg          <= 5'd0;
      overflow_reg       <= 1'b0;
      overflow_event_reg <= 1'b0;
      ce_count_reg       <= {COUNT_W{1'b0}};
      ue_count_reg       <= {COUNT_W{1'b0}};
    end else begin
      if (push) tail_reg <= tail_reg + 1'b1;
      if (pop_take) head_reg <= head_reg + 1'b1;
      if (push && !pop_take) count_reg <= count_reg + 1'b1;
      else if (pop_take && !push) count_reg <= count_reg - 1'b1;
      overflow_reg       <= (overflow_reg & ~clear_overflow) | drop | (|rep_lost) | own_drop_valid;
      overflow_event_reg <= drop | (|rep_lost) | own_drop_valid;
      ce_count_reg       <= ce_sum;
      ue_count_reg       <= ue_sum;
    end
  end

  // entry array
  crs_ram_secded #(
      .DATA_W (ENTRY_W),
      .DEPTH  (DEPTH),
      .ADDR_W (PTR_W),
      .BACKEND(0),
      .MEM_ID (`CRS_MEM_ERRLOG)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(1'b0),
      .init_busy(ram_init_busy),
      .rd_valid(entry_rd_valid),
      .rd_addr(head_reg),
      .wr_valid(push),
      .wr_addr(tail_reg),
      .wr_data(pick_entry),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_entry),
      .rsp_ce(unused_rsp_ce),
      .rsp_ue(rsp_ue),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .scrub_wrap(unused_scrub_wrap),
      .err_valid(own_err_valid),
      .err_ue(own_err_ue),
      .err_addr(own_err_addr),
      .err_drop(own_drop_valid),
      .err_drop_ue(own_drop_ue),
      .tmr_fix(tmr_fix)
  );

  assign entry_rsp_valid = rsp_valid;
  assign entry_rsp_data = {1'b1, rsp_entry[ENTRY_W-1], 8'd0, rsp_entry[ENTRY_W-2:0]};
  assign entry_rsp_ue = rsp_ue;

  assign count = count_reg;
  assign overflow = overflow_reg;
  assign overflow_event = overflow_event_reg;
  assign ce_count = ce_count_reg;
  assign ue_count = ue_count_reg;

endmodule
