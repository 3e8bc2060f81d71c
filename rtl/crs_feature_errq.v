module crs_feature_errq #(
    parameter SOURCES = 7,
    parameter ADDR_W  = 4
) (
    input                       clk,
    input                       rst_n,
    input  [       SOURCES-1:0] report_valid,
    input  [       SOURCES-1:0] report_ue,
    input  [     6*SOURCES-1:0] report_mem,
    input  [SOURCES*ADDR_W-1:0] report_addr,
    output                      err_valid,
    output                      err_ue,
    output [               5:0] err_mem,
    output [              15:0] err_addr,
    output                      err_lost,
    output                      tmr_fix
);

  localparam DEPTH = 2;
  localparam COUNT_W = 2;
  localparam ARRIVED_W = 4;
  localparam [COUNT_W-1:0] FULL = DEPTH;
  localparam [ARRIVED_W-1:0] ARRIVED_FULL = DEPTH;

  // entry: address, memory, ue
  localparam ENTRY_W = ADDR_W + 7;

  // voted values of the TMR words below
  wire [  DEPTH*ENTRY_W-1:0] queue_reg;
  wire [        COUNT_W-1:0] count_reg;
  wire                       err_valid_reg;
  wire [        ENTRY_W-1:0] err_entry_reg;
  wire [          DEPTH+1:0] word_fix;

  reg  [  DEPTH*ENTRY_W-1:0] queue_next;
  reg  [        COUNT_W-1:0] fill;
  reg  [      ARRIVED_W-1:0] arrived;
  reg                        first_valid;
  reg                        second_valid;
  reg  [        ENTRY_W-1:0] first_entry;
  reg  [        ENTRY_W-1:0] second_entry;
  reg                        lost;
  wire                       pop;
  wire                       queue_full;
  wire [        ENTRY_W-1:0] kept_entry;

  // Reports of one cycle take the free places in source order, which is memory order. Nothing
  // before the free places depends on the voted count, so the two lowest reports and their
  // number are found from the reports alone, and the count only selects among them at the end.
  always @(*) begin : arrivals
    integer source;
    first_valid  = 1'b0;
    second_valid = 1'b0;
    first_entry  = {ENTRY_W{1'b0}};
    second_entry = {ENTRY_W{1'b0}};
    arrived      = {ARRIVED_W{1'b0}};
    for (source = SOURCES - 1; source >= 0; source = source - 1) begin
      if (report_valid[source]) begin
        second_valid = first_valid | second_valid;
        second_entry = first_valid ? first_entry : second_entry;
        first_valid  = 1'b1;
        first_entry  = {
          report_addr[source*ADDR_W+:ADDR_W], report_mem[source*6+:6], report_ue[source]
        };
      end
    end
    for (source = 0; source < SOURCES; source = source + 1) begin
      arrived = arrived + {{ARRIVED_W - 1{1'b0}}, report_valid[source]};
    end
  end

  // the oldest entry leaves every cycle, and a full queue keeps one
  assign pop = (count_reg != {COUNT_W{1'b0}});
  assign queue_full = (count_reg == FULL);
  assign kept_entry = queue_reg[ENTRY_W+:ENTRY_W];

  always @(*) begin : place
    if (queue_full) begin
      fill = (arrived == {ARRIVED_W{1'b0}}) ? FULL - 1'b1 : FULL;
      lost = (arrived > {{ARRIVED_W - 1{1'b0}}, 1'b1});
      queue_next[0+:ENTRY_W] = kept_entry;
      queue_next[ENTRY_W+:ENTRY_W] = first_valid ? first_entry : kept_entry;
    end else begin
      fill = (arrived > ARRIVED_FULL) ? FULL : arrived[COUNT_W-1:0];
      lost = (arrived > ARRIVED_FULL);
      queue_next[0+:ENTRY_W] = first_valid ? first_entry :
          (pop ? kept_entry : queue_reg[0+:ENTRY_W]);
      queue_next[ENTRY_W+:ENTRY_W] = second_valid ? second_entry : kept_entry;
    end
  end

  // a flipped count would send stale entries or hold real ones, so it is voted
  crs_tmr_word #(
      .WIDTH(COUNT_W),
      .RESET({COUNT_W{1'b0}})
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(fill),
      .value(count_reg),
      .fix(word_fix[DEPTH])
  );

  // entries and port
  genvar held;
  generate
    for (held = 0; held < DEPTH; held = held + 1) begin : g_place
      crs_tmr_word #(
          .WIDTH(ENTRY_W),
          .RESET({ENTRY_W{1'b0}})
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(queue_next[held*ENTRY_W+:ENTRY_W]),
          .value(queue_reg[held*ENTRY_W+:ENTRY_W]),
          .fix(word_fix[held])
      );
    end
  endgenerate

  crs_tmr_word #(
      .WIDTH(ENTRY_W + 1),
      .RESET({(ENTRY_W + 1) {1'b0}})
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({queue_reg[ENTRY_W-1:0], pop}),
      .value({err_entry_reg, err_valid_reg}),
      .fix(word_fix[DEPTH+1])
  );

  assign tmr_fix = |word_fix;

  assign err_valid = err_valid_reg;
  assign err_ue    = err_entry_reg[0];
  assign err_mem   = err_entry_reg[6:1];
  assign err_addr  = {{16 - ADDR_W{1'b0}}, err_entry_reg[ENTRY_W-1:7]};
  assign err_lost  = lost;

endmodule
