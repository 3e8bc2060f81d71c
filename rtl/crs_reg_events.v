module crs_reg_events #(
    parameter FIX_INPUTS = 64,
    parameter SOURCE_COUNT_W = 5
) (
    input clk,
    input rst_n,

    // count pulses
    input                      cnt_trigger,
    input                      cnt_record,
    input                      cnt_drop_slot,
    input                      cnt_drop_desc,
    input                      cnt_drop_desc_err,
    input                      cnt_retrigger,
    input                      cnt_frame_error,
    input                      cnt_watchdog,
    input                      cnt_truncated,
    input                      cnt_payload_err,
    input                      cnt_cand_expired,
    input [SOURCE_COUNT_W-1:0] ce_count,
    input [SOURCE_COUNT_W-1:0] ue_count,
    input [    FIX_INPUTS-1:0] fix_in,
    input                      counters_clear,

    // other interrupt causes
    input bank_bad_set,
    input time_late,
    input commit_done,
    input commit_refused,
    input log_overflow,

    // register writes
    input        status_write,
    input        enable_write,
    input [13:0] write_data,
    input [13:0] write_mask,

    output [15*32-1:0] counters,
    output [     13:0] irq_status,
    output [     13:0] irq_enable,
    output             irq
);

  localparam COUNTERS = 15;
  localparam CNT_TRIGGERS = 0;
  localparam CNT_RECORDS = 1;
  localparam CNT_DROPS = 2;
  localparam CNT_DROP_SLOT = 3;
  localparam CNT_DROP_DESC = 4;
  localparam CNT_DROP_DESC_ERR = 5;
  localparam CNT_RETRIGGERS = 6;
  localparam CNT_FRAME_ERRORS = 7;
  localparam CNT_WATCHDOG = 8;
  localparam CNT_CE = 9;
  localparam CNT_UE = 10;
  localparam CNT_TMR_FIX = 11;
  localparam CNT_TRUNCATED = 12;
  localparam CNT_PAYLOAD_ERR = 13;
  localparam CNT_CAND_EXPIRED = 14;

  localparam IRQ_CAUSES = 14;
  localparam IRQ_RECORD = 0;
  localparam IRQ_DROP = 1;
  localparam IRQ_DESC_ERR = 2;
  localparam IRQ_PAYLOAD_ERR = 3;
  localparam IRQ_UE = 4;
  localparam IRQ_BANK_BAD = 5;
  localparam IRQ_TIME_LATE = 6;
  localparam IRQ_WATCHDOG = 7;
  localparam IRQ_FRAME_ERR = 8;
  localparam IRQ_COMMIT_DONE = 9;
  localparam IRQ_COMMIT_REFUSED = 10;
  localparam IRQ_CE = 11;
  localparam IRQ_TMR_FIX = 12;
  localparam IRQ_ERRLOG_OVERFLOW = 13;

  // fixes of this module's own words follow the inputs: counters, status, enable, the counters'
  // held increments, the registered increments, the held causes, the fix count and irq
  localparam FIX_COUNTERS = FIX_INPUTS;
  localparam FIX_STATUS = FIX_INPUTS + COUNTERS;
  localparam FIX_ENABLE = FIX_STATUS + 1;
  localparam FIX_HELD_INC = FIX_ENABLE + 1;
  localparam FIX_INC = FIX_HELD_INC + COUNTERS;
  localparam FIX_HELD = FIX_INC + COUNTERS;
  localparam FIX_FIX_COUNT = FIX_HELD + 1;
  localparam FIX_IRQ = FIX_FIX_COUNT + 1;
  localparam FIX_TOTAL = FIX_IRQ + 1;
  localparam FIX_COUNT_W = 8;
  localparam INC_W = FIX_COUNT_W;

  wire    [           31:0] counter_value  [0:COUNTERS-1];
  reg     [      INC_W-1:0] counter_inc    [0:COUNTERS-1];
  wire    [  FIX_TOTAL-1:0] fix_vector;
  reg     [FIX_COUNT_W-1:0] fix_sum;
  wire    [FIX_COUNT_W-1:0] fix_count;
  wire    [ IRQ_CAUSES-1:0] irq_set;
  wire    [ IRQ_CAUSES-1:0] irq_clear;
  wire    [ IRQ_CAUSES-1:0] irq_clear_kept;
  wire    [ IRQ_CAUSES-1:0] set_held;
  wire    [ IRQ_CAUSES-1:0] status_value;
  wire    [ IRQ_CAUSES-1:0] enable_value;
  wire    [ IRQ_CAUSES-1:0] status_next;
  wire    [ IRQ_CAUSES-1:0] enable_next;
  wire                      irq_value;

  integer                   k;
  genvar i;

  assign fix_vector[FIX_INPUTS-1:0] = fix_in;

  // corrections are summed a cycle after they happen
  always @(*) begin
    fix_sum = {FIX_COUNT_W{1'b0}};
    for (k = 0; k < FIX_TOTAL; k = k + 1) begin
      fix_sum = fix_sum + {{(FIX_COUNT_W - 1) {1'b0}}, fix_vector[k]};
    end
  end

  crs_tmr_word #(
      .WIDTH(FIX_COUNT_W),
      .RESET({FIX_COUNT_W{1'b0}})
  ) u_fix_count (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(fix_sum),
      .value(fix_count),
      .fix(fix_vector[FIX_FIX_COUNT])
  );

  // counters, clear first and then the increment of the same cycle
  always @(*) begin
    for (k = 0; k < COUNTERS; k = k + 1) counter_inc[k] = {INC_W{1'b0}};
    counter_inc[CNT_TRIGGERS] = {7'd0, cnt_trigger};
    counter_inc[CNT_RECORDS] = {7'd0, cnt_record};
    counter_inc[CNT_DROPS] = {7'd0, cnt_drop_slot} + {7'd0, cnt_drop_desc} +
        {7'd0, cnt_drop_desc_err};
    counter_inc[CNT_DROP_SLOT] = {7'd0, cnt_drop_slot};
    counter_inc[CNT_DROP_DESC] = {7'd0, cnt_drop_desc};
    counter_inc[CNT_DROP_DESC_ERR] = {7'd0, cnt_drop_desc_err};
    counter_inc[CNT_RETRIGGERS] = {7'd0, cnt_retrigger};
    counter_inc[CNT_FRAME_ERRORS] = {7'd0, cnt_frame_error};
    counter_inc[CNT_WATCHDOG] = {7'd0, cnt_watchdog};
    counter_inc[CNT_CE] = {{(INC_W - SOURCE_COUNT_W) {1'b0}}, ce_count};
    counter_inc[CNT_UE] = {{(INC_W - SOURCE_COUNT_W) {1'b0}}, ue_count};
    counter_inc[CNT_TMR_FIX] = fix_count;
    counter_inc[CNT_TRUNCATED] = {7'd0, cnt_truncated};
    counter_inc[CNT_PAYLOAD_ERR] = {7'd0, cnt_payload_err};
    counter_inc[CNT_CAND_EXPIRED] = {7'd0, cnt_cand_expired};
  end

  generate
    for (i = 0; i < COUNTERS; i = i + 1) begin : g_counter
      wire [INC_W-1:0] inc;

      // TRIGGERS counts in the cycle of the pulse, because the trigger numbers its events from it
      // and its pulse already comes a cycle after the trigger. The other counts are registered
      // first, so that a late pulse is not on a counter's carry chain. A write executes in the
      // cycle after it is accepted, so the registered count holds the events of the accepting
      // cycle, and a clear keeps it.
      if (i == CNT_TRIGGERS) begin : g_direct
        assign inc = counter_inc[i];
        assign fix_vector[FIX_INC+i] = 1'b0;
      end else begin : g_registered
        // each word as wide as its count, so that no copy bit is constant
        localparam COUNT_W = (i == CNT_DROPS) ? 2 : ((i == CNT_CE) || (i == CNT_UE)) ? SOURCE_COUNT_W :
            (i == CNT_TMR_FIX) ? FIX_COUNT_W : 1;

        crs_tmr_word #(
            .WIDTH(COUNT_W),
            .RESET({COUNT_W{1'b0}})
        ) u_inc (
            .clk(clk),
            .rst_n(rst_n),
            .wr_en(1'b1),
            .wr_data(counter_inc[i][COUNT_W-1:0]),
            .value(inc[COUNT_W-1:0]),
            .fix(fix_vector[FIX_INC+i])
        );

        if (COUNT_W < INC_W) begin : g_pad
          assign inc[INC_W-1:COUNT_W] = {(INC_W - COUNT_W) {1'b0}};
        end
      end

      crs_tmr_counter #(
          .WIDTH(32),
          .INC_W(INC_W)
      ) u_counter (
          .clk(clk),
          .rst_n(rst_n),
          .clear(counters_clear),
          .inc(inc),
          .value(counter_value[i]),
          .fix(fix_vector[FIX_COUNTERS+i]),
          .fix_held(fix_vector[FIX_HELD_INC+i])
      );

      assign counters[32*i+:32] = counter_value[i];
    end
  endgenerate

  // interrupt causes, a cause set in the cycle a clear is accepted or later stays set
  assign irq_set[IRQ_RECORD] = cnt_record;
  assign irq_set[IRQ_DROP] = cnt_drop_slot | cnt_drop_desc | cnt_drop_desc_err;
  assign irq_set[IRQ_DESC_ERR] = cnt_drop_desc_err;
  assign irq_set[IRQ_PAYLOAD_ERR] = cnt_payload_err;
  assign irq_set[IRQ_UE] = (ue_count != {SOURCE_COUNT_W{1'b0}});
  assign irq_set[IRQ_BANK_BAD] = bank_bad_set;
  assign irq_set[IRQ_TIME_LATE] = time_late;
  assign irq_set[IRQ_WATCHDOG] = cnt_watchdog;
  assign irq_set[IRQ_FRAME_ERR] = cnt_frame_error;
  assign irq_set[IRQ_COMMIT_DONE] = commit_done;
  assign irq_set[IRQ_COMMIT_REFUSED] = commit_refused;
  assign irq_set[IRQ_CE] = (ce_count != {SOURCE_COUNT_W{1'b0}});
  assign irq_set[IRQ_TMR_FIX] = (fix_count != {FIX_COUNT_W{1'b0}});
  assign irq_set[IRQ_ERRLOG_OVERFLOW] = log_overflow;
  assign irq_clear = {IRQ_CAUSES{status_write}} & write_data & write_mask;

  // The clear executes in the cycle after its acceptance, so it spares the causes of that cycle.
  crs_tmr_word #(
      .WIDTH(IRQ_CAUSES),
      .RESET({IRQ_CAUSES{1'b0}})
  ) u_set_held (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(irq_set),
      .value(set_held),
      .fix(fix_vector[FIX_HELD])
  );

  assign irq_clear_kept = irq_clear & ~set_held;

  crs_tmr_word #(
      .WIDTH(IRQ_CAUSES),
      .RESET({IRQ_CAUSES{1'b0}})
  ) u_irq_status (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en((|irq_set) | (|irq_clear)),
      .wr_data(status_next),
      .value(status_value),
      .fix(fix_vector[FIX_STATUS])
  );

  crs_tmr_word #(
      .WIDTH(IRQ_CAUSES),
      .RESET({IRQ_CAUSES{1'b0}})
  ) u_irq_enable (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(enable_write),
      .wr_data(enable_next),
      .value(enable_value),
      .fix(fix_vector[FIX_ENABLE])
  );

  // irq is taken from the values the words take at this edge, so it is high exactly while an
  // enabled cause reads as set
  assign status_next = ((|irq_set) | (|irq_clear)) ? ((status_value & ~irq_clear_kept) | irq_set) :
      status_value;
  assign enable_next = enable_write ? ((enable_value & ~write_mask) | (write_data & write_mask)) :
      enable_value;

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(|(status_next & enable_next)),
      .value(irq_value),
      .fix(fix_vector[FIX_IRQ])
  );

  assign irq = rst_n & irq_value;
  assign irq_status = status_value;
  assign irq_enable = enable_value;

endmodule
