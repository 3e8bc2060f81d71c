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
  wire    [        SOURCES-1:0] first_valid;
  wire    [        SOURCES-1:0] first_old;
  wire    [ENTRY_W*SOURCES-1:0] first_entry_reg;
  wire    [        SOURCES-1:0] second_valid;
  wire    [ENTRY_W*SOURCES-1:0] second_entry_reg;
  wire    [        SOURCES-1:0] first_valid_next;
  wire    [        SOURCES-1:0] first_old_next;
  wire    [        SOURCES-1:0] second_valid_next;
  wire    [        SOURCES-1:0] source_fix;
  wire    [      3*SOURCES-1:0] entry_fix;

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
  wire    [        SOURCES-1:0] collided;
  wire    [ENTRY_W*SOURCES-1:0] src_entry;

  wire    [          PTR_W-1:0] head;
  wire    [          PTR_W-1:0] tail;
  wire    [                4:0] count_value;
  wire                          full_drop;
  wire                          lost;
  wire                          full_dropped;
  wire                          lost_held;
  wire                          cause;
  wire                          overflow_held;
  wire    [                6:0] word_fix;
  wire                          ram_fix;
  wire    [                1:0] count_fix;
  reg     [        COUNT_W-1:0] ce_sum;
  reg     [        COUNT_W-1:0] ue_sum;

  wire                          ram_init_busy;
  wire                          log_full;
  wire                          push;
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
      assign candidate[g] = first_valid[g] & first_old[g];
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
  assign pop_take = pop & (count_value != 5'd0);
  assign log_full = (count_value == DEPTH[4:0]) & ~pop_take;
  assign taken = ram_init_busy ? {SOURCES{1'b0}} : pick;
  assign push = pick_any & ~ram_init_busy & ~log_full;

  // what stays after the drain, a second entry moving up is younger than every first entry
  always @(*) begin
    for (s = 0; s < SOURCES; s = s + 1) begin
      kept_valid[s]  = taken[s] ? second_valid[s] : first_valid[s];
      kept_old[s]    = ~taken[s] & first_old[s];
      kept_second[s] = ~taken[s] & second_valid[s];
    end
  end

  assign kept_any = |kept_valid;
  assign kept_any_old = |(kept_valid & kept_old);
  assign collide = src_valid & kept_valid & kept_second;
  assign full_drop = pick_any & ~ram_init_busy & log_full;
  assign lost = (|rep_lost) | own_drop_valid;

  // a new report joins the oldest batch only when nothing else is held
  assign first_valid_next = kept_valid | src_valid;
  assign first_old_next = (kept_valid & (kept_old | {SOURCES{~kept_any_old}})) |
      (~kept_valid & src_valid & {SOURCES{~kept_any}});
  assign second_valid_next = kept_second | (src_valid & kept_valid);

  // Each source's held entries steer the pick and the drain, so their flags are TMR words, one
  // per source to keep the votes in front of the pick short. A collision is registered with them,
  // and the overflow is formed from the registered causes, which takes the pick off its path.
  generate
    for (g = 0; g < SOURCES; g = g + 1) begin : g_source
      crs_tmr_word #(
          .WIDTH(4),
          .RESET(4'd0)
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data({collide[g], second_valid_next[g], first_old_next[g], first_valid_next[g]}),
          .value({collided[g], second_valid[g], first_old[g], first_valid[g]}),
          .fix(source_fix[g])
      );
    end
  endgenerate

  // Held entries are voted too, because a flip would misaddress a log entry, and the memory
  // field, which also sets the pick order, is a word of its own to keep its vote short.
  generate
    for (g = 0; g < SOURCES; g = g + 1) begin : g_held
      wire [ENTRY_W-1:0] first_next = kept_valid[g] ? second_entry_reg[g*ENTRY_W+:ENTRY_W] :
          src_entry[g*ENTRY_W+:ENTRY_W];
      wire first_load = !kept_valid[g] || taken[g];

      crs_tmr_word #(
          .WIDTH(MEM_W),
          .RESET({MEM_W{1'b0}})
      ) u_first_mem (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(first_load),
          .wr_data(first_next[ADDR_W+:MEM_W]),
          .value(first_entry_reg[g*ENTRY_W+ADDR_W+:MEM_W]),
          .fix(entry_fix[3*g])
      );

      crs_tmr_word #(
          .WIDTH(ADDR_W + 1),
          .RESET({(ADDR_W + 1) {1'b0}})
      ) u_first_rest (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(first_load),
          .wr_data({first_next[ENTRY_W-1], first_next[ADDR_W-1:0]}),
          .value({first_entry_reg[g*ENTRY_W+ENTRY_W-1], first_entry_reg[g*ENTRY_W+:ADDR_W]}),
          .fix(entry_fix[3*g+1])
      );

      crs_tmr_word #(
          .WIDTH(ENTRY_W),
          .RESET({ENTRY_W{1'b0}})
      ) u_second (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(src_valid[g] && kept_valid[g] && !kept_second[g]),
          .wr_data(src_entry[g*ENTRY_W+:ENTRY_W]),
          .value(second_entry_reg[g*ENTRY_W+:ENTRY_W]),
          .fix(entry_fix[3*g+2])
      );
    end
  endgenerate

  // fifo pointers
  crs_tmr_word #(
      .WIDTH(PTR_W),
      .RESET({PTR_W{1'b0}})
  ) u_head (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(pop_take),
      .wr_data(head + 1'b1),
      .value(head),
      .fix(word_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(PTR_W),
      .RESET({PTR_W{1'b0}})
  ) u_tail (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(push),
      .wr_data(tail + 1'b1),
      .value(tail),
      .fix(word_fix[1])
  );

  crs_tmr_word #(
      .WIDTH(5),
      .RESET(5'd0)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(push ^ pop_take),
      .wr_data(push ? count_value + 5'd1 : count_value - 5'd1),
      .value(count_value),
      .fix(word_fix[2])
  );

  // The causes of a cycle set OVERFLOW from the next cycle on. COUNTERS_CLEAR executes in the
  // cycle after its acceptance, when the held causes are those of the accepting cycle, so the
  // clear keeps them and drops only the older ones.
  crs_tmr_word #(
      .WIDTH(2),
      .RESET(2'd0)
  ) u_cause (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({lost, full_drop}),
      .value({lost_held, full_dropped}),
      .fix(word_fix[3])
  );

  assign cause = lost_held | full_dropped | (|collided);

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_overflow (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data((overflow_held & ~clear_overflow) | cause),
      .value(overflow_held),
      .fix(word_fix[4])
  );

  assign word_fix[5] = |source_fix;

  // a flipped count would add up to 31 CE or UE counts that no error made
  crs_tmr_word #(
      .WIDTH(COUNT_W),
      .RESET({COUNT_W{1'b0}})
  ) u_ce_count (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(ce_sum),
      .value(ce_count),
      .fix(count_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(COUNT_W),
      .RESET({COUNT_W{1'b0}})
  ) u_ue_count (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(ue_sum),
      .value(ue_count),
      .fix(count_fix[1])
  );

  assign word_fix[6] = |count_fix;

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
      .rd_addr(head),
      .wr_valid(push),
      .wr_addr(tail),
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
      .tmr_fix(ram_fix)
  );

  assign entry_rsp_valid = rsp_valid;
  assign entry_rsp_data = {1'b1, rsp_entry[ENTRY_W-1], 8'd0, rsp_entry[ENTRY_W-2:0]};
  assign entry_rsp_ue = rsp_ue;

  assign count = count_value;
  assign overflow = overflow_held | cause;
  assign overflow_event = cause;
  assign tmr_fix = ram_fix | (|word_fix) | (|entry_fix);

endmodule
