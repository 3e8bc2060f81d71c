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
    // a flop array's scrub and write-back ports do not wait for user accesses
    input               rd_valid,
    input               port_taken,
    // verilator lint_on UNUSEDSIGNAL
    input               wr_valid,
    input  [ADDR_W-1:0] wr_addr,
    output              scrub_read,
    output [ADDR_W-1:0] scrub_addr,
    output              scrub_wrap,
    input               fix_valid,
    input               fix_scrub,
    input  [ADDR_W-1:0] fix_addr,
    input  [DATA_W-1:0] fix_data,
    output              wb_write,
    output [ADDR_W-1:0] wb_addr,
    output [DATA_W-1:0] wb_data,
    output              tmr_fix
);

  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH[ADDR_W-1:0] - 1'b1;
  localparam [1:0] CREDIT_MAX = 2'd3;

  // control state, voted values of the TMR words below
  wire [       1:0] credit_reg;
  wire [ADDR_W-1:0] addr_reg;
  wire              wrap_reg;
  wire              revisit_reg;
  wire              wb_valid_reg;
  wire              wb_scrub_reg;
  wire [ADDR_W-1:0] wb_addr_reg;

  reg  [       1:0] credit_next;
  reg  [ADDR_W-1:0] addr_next;
  reg               wrap_next;
  reg               revisit_next;
  reg               wb_valid_next;
  reg               wb_scrub_next;
  reg  [ADDR_W-1:0] wb_addr_next;
  wire [       1:0] word_fix;

  wire [       1:0] credit_kept;
  reg  [DATA_W-1:0] wb_data_reg;

  wire              read_idle;
  wire              write_idle;
  wire              wb_cancel;
  wire              wb_free;
  wire              wb_evict;
  wire              wb_take;

  // port availability
  generate
    if (SINGLE_PORT != 0) begin : g_single
      // a held write-back goes before the next scrub read, or a tick every cycle would starve it
      assign write_idle = ~rd_valid & ~wr_valid & ~port_taken;
      assign read_idle  = ~rd_valid & ~wr_valid & ~port_taken & ~wb_write & read_ready;
    end else begin : g_dual
      // scrub reads and write-backs have ports of their own, a write-back waits only for its word
      assign read_idle  = read_ready;
      assign write_idle = ~wb_cancel;
    end
  endgenerate

  // Ticks are owed as credits, so a tick that finds the port busy is made up later. Three credits
  // cover a busy stretch of up to three tick intervals.
  assign scrub_read  = ((credit_reg != 2'd0) | revisit_reg) & scrub_en & ~init_busy & read_idle;
  assign credit_kept = credit_reg - {1'b0, scrub_read & ~revisit_reg};

  always @(*) begin
    if (scrub_tick && scrub_en && credit_kept != CREDIT_MAX) credit_next = credit_kept + 1'b1;
    else credit_next = credit_kept;

    wrap_next = scrub_read & ~revisit_reg & (addr_reg == LAST_ADDR);

    addr_next = addr_reg;
    if (wb_evict) addr_next = wb_addr_reg;
    else if (scrub_read) addr_next = (addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : addr_reg + 1'b1;

    revisit_next = revisit_reg;
    if (init_busy) revisit_next = 1'b0;
    else if (wb_evict) revisit_next = 1'b1;
    else if (scrub_read) revisit_next = 1'b0;
  end

  crs_tmr_word #(
      .WIDTH(ADDR_W + 4),
      .RESET({(ADDR_W + 4) {1'b0}})
  ) u_sweep_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({credit_next, addr_next, wrap_next, revisit_next}),
      .value({credit_reg, addr_reg, wrap_reg, revisit_reg}),
      .fix(word_fix[0])
  );

  assign scrub_addr = addr_reg;
  assign scrub_wrap = wrap_reg;

  // write-back of one corrected word
  assign wb_write  = wb_valid_reg & ~init_busy & write_idle;
  assign wb_addr   = wb_addr_reg;
  assign wb_data   = wb_data_reg;
  assign wb_cancel = wr_valid & (wr_addr == wb_addr_reg);
  assign wb_free   = ~wb_valid_reg | wb_write | wb_cancel;

  // On the macro a user read's correction reaches this register only when the user entry is
  // held. It evicts a held scrub correction of another word, whose word the scrubber reads again.
  // No scrub read issues while a scrub correction is held, so that word is the scrubber's last read
  // and the address steps back to it, and the read again costs no credit, so the rest of the sweep
  // keeps its schedule. Behind a held user read's correction of another word it is dropped and its
  // word is left to the sweep. A scrub correction never finds the register held, because the
  // caller issues a scrub read only when its correction will find it free, and a flop array's
  // register frees in every cycle.
  assign wb_evict  = (SINGLE_PORT != 0) & fix_valid & ~fix_scrub & ~init_busy & ~wb_free &
      wb_scrub_reg & (fix_addr != wb_addr_reg);
  assign wb_take   = fix_valid & (wb_free | wb_evict);

  always @(*) begin
    wb_valid_next = wb_valid_reg;
    if (init_busy) wb_valid_next = 1'b0;
    else if (wb_take) wb_valid_next = 1'b1;
    else if (wb_free) wb_valid_next = 1'b0;

    wb_scrub_next = wb_take ? fix_scrub : wb_scrub_reg;
    wb_addr_next  = wb_take ? fix_addr : wb_addr_reg;
  end

  // a flipped valid bit or address would write a stale word back with fresh check bits
  crs_tmr_word #(
      .WIDTH(ADDR_W + 2),
      .RESET({(ADDR_W + 2) {1'b0}})
  ) u_wb_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({wb_valid_next, wb_scrub_next, wb_addr_next}),
      .value({wb_valid_reg, wb_scrub_reg, wb_addr_reg}),
      .fix(word_fix[1])
  );

  always @(posedge clk) begin
    if (wb_take) wb_data_reg <= fix_data;
  end

  assign tmr_fix = |word_fix;

endmodule
