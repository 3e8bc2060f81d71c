module crs_scrub #(
    parameter DATA_W      = 56,
    parameter DEPTH       = 2048,
    parameter ADDR_W      = 11,
    parameter SINGLE_PORT = 1
) (
    input               clk,
    input               rst_n,
    input               scrub_en,
    input               scrub_tick,
    input               init_busy,
    input               read_ready,
    // verilator lint_off UNUSEDSIGNAL
    // a flop array's scrub port does not wait for user reads
    input               rd_valid,
    // verilator lint_on UNUSEDSIGNAL
    input               wr_valid,
    input  [ADDR_W-1:0] wr_addr,
    output              scrub_read,
    output [ADDR_W-1:0] scrub_addr,
    output              scrub_wrap,
    input               fix_valid,
    input  [ADDR_W-1:0] fix_addr,
    input  [DATA_W-1:0] fix_data,
    output              wb_write,
    output [ADDR_W-1:0] wb_addr,
    output [DATA_W-1:0] wb_data
);

  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH[ADDR_W-1:0] - 1'b1;
  localparam [1:0] CREDIT_MAX = 2'd3;

  reg  [       1:0] credit_reg;
  wire [       1:0] credit_kept;
  reg  [ADDR_W-1:0] addr_reg;
  reg               wrap_reg;
  reg               wb_valid_reg;
  reg  [ADDR_W-1:0] wb_addr_reg;
  reg  [DATA_W-1:0] wb_data_reg;

  wire              read_idle;
  wire              write_idle;
  wire              wb_cancel;
  wire              wb_free;
  wire              wb_take;

  // port availability
  generate
    if (SINGLE_PORT != 0) begin : g_single
      // a held write-back goes before the next scrub read, otherwise a tick on every cycle would
      // starve it for good
      assign write_idle = ~rd_valid & ~wr_valid;
      assign read_idle  = ~rd_valid & ~wr_valid & ~wb_write & read_ready;
    end else begin : g_dual
      // Scrub reads and write-backs have ports of their own. A write-back only gives way to a
      // functional write of its own word.
      assign read_idle  = read_ready;
      assign write_idle = ~wb_cancel;
    end
  endgenerate

  // Ticks are owed as credits, so a tick that finds the port busy is made up later. Three credits
  // cover a busy stretch of up to three tick intervals.
  assign scrub_read  = (credit_reg != 2'd0) & scrub_en & ~init_busy & read_idle;
  assign credit_kept = credit_reg - {1'b0, scrub_read};
  assign scrub_addr  = addr_reg;
  assign scrub_wrap  = wrap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= 2'd0;
      addr_reg   <= {ADDR_W{1'b0}};
      wrap_reg   <= 1'b0;
    end else begin
      if (scrub_tick && scrub_en && credit_kept != CREDIT_MAX) credit_reg <= credit_kept + 1'b1;
      else credit_reg <= credit_kept;
      wrap_reg <= scrub_read & (addr_reg == LAST_ADDR);
      if (scrub_read) addr_reg <= (addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : addr_reg + 1'b1;
    end
  end

  // write-back of one corrected word
  assign wb_write  = wb_valid_reg & ~init_busy & write_idle;
  assign wb_addr   = wb_addr_reg;
  assign wb_data   = wb_data_reg;
  assign wb_cancel = wr_valid & (wr_addr == wb_addr_reg);
  assign wb_free   = ~wb_valid_reg | wb_write | wb_cancel;

  // A correction that finds the register held is dropped, and its word is left to the scrubber.
  // Only a user read's correction on the macro can meet this, because the caller keeps scrub
  // corrections out of a held register and a flop array's register frees in every cycle.
  assign wb_take   = fix_valid & wb_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= 1'b0;
    end else if (init_busy) begin
      wb_valid_reg <= 1'b0;
    end else if (wb_take) begin
      wb_valid_reg <= 1'b1;
    end else if (wb_free) begin
      wb_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wb_take) begin
      wb_addr_reg <= fix_addr;
      wb_data_reg <= fix_data;
    end
  end

endmodule
