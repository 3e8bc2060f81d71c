module crs_scrub #(
    parameter CODE_W      = 64,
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
    output              scrub_rescan,
    output [ADDR_W-1:0] scrub_addr,
    output              scrub_wrap,
    input               fix_valid,
    input               fix_scrub,
    input  [ADDR_W-1:0] fix_addr,
    input  [CODE_W-1:0] fix_code,
    output              wb_write,
    output [ADDR_W-1:0] wb_addr,
    output [CODE_W-1:0] wb_code,
    output              mark_set,
    output              tmr_fix
);

  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH[ADDR_W-1:0] - 1'b1;
  localparam [1:0] CREDIT_MAX = 2'd3;
  localparam BLOCK_W = 5;
  localparam BLOCKS = 1 << BLOCK_W;
  localparam OFFSET_W = (ADDR_W > BLOCK_W) ? ADDR_W - BLOCK_W : 1;

  // control state, voted values of the TMR words below
  wire [         1:0] credit_reg;
  wire [  ADDR_W-1:0] addr_reg;
  wire                wrap_reg;
  wire                revisit_reg;
  wire                wb_valid_reg;
  wire                wb_scrub_reg;
  wire [  ADDR_W-1:0] wb_addr_reg;

  reg  [         1:0] credit_next;
  reg  [  ADDR_W-1:0] addr_next;
  reg                 wrap_next;
  reg                 revisit_next;
  reg                 wb_valid_next;
  reg                 wb_scrub_next;
  reg  [  ADDR_W-1:0] wb_addr_next;
  wire [         4:0] word_fix;

  // rescan state, voted, on the macro only
  // verilator lint_off UNUSEDSIGNAL
  // looked at by the bound checker only outside the rescan
  wire [  BLOCKS-1:0] mark_reg;
  wire                rescan_reg;
  wire [ BLOCK_W-1:0] rescan_block_reg;
  wire [OFFSET_W-1:0] rescan_offset_reg;
  // verilator lint_on UNUSEDSIGNAL

  wire [         1:0] credit_kept;
  reg  [  CODE_W-1:0] wb_code_reg;

  wire                sweep_want;
  wire                sweep_read;
  wire                rescan_want;
  wire [  ADDR_W-1:0] rescan_addr;
  wire                read_idle;
  wire                write_idle;
  wire                wb_cancel;
  wire                wb_free;
  wire                sweep_behind;
  wire                wb_evict;
  wire                wb_take;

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
  // cover a busy stretch of up to three tick intervals. A rescan read takes a cycle that the sweep
  // does not want, so the sweep keeps its schedule.
  assign sweep_want   = ((credit_reg != 2'd0) | revisit_reg) & scrub_en;
  assign scrub_read   = (sweep_want | rescan_want) & ~init_busy & read_idle;
  assign sweep_read   = scrub_read & sweep_want;
  assign scrub_rescan = scrub_read & ~sweep_want;
  assign credit_kept  = credit_reg - {1'b0, sweep_read & ~revisit_reg};

  always @(*) begin
    if (scrub_tick && scrub_en && credit_kept != CREDIT_MAX) credit_next = credit_kept + 1'b1;
    else credit_next = credit_kept;

    wrap_next = sweep_read & ~revisit_reg & (addr_reg == LAST_ADDR);

    addr_next = addr_reg;
    if (wb_evict) addr_next = wb_addr_reg;
    else if (sweep_read) addr_next = (addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : addr_reg + 1'b1;

    revisit_next = revisit_reg;
    if (init_busy) revisit_next = 1'b0;
    else if (wb_evict) revisit_next = 1'b1;
    else if (sweep_read) revisit_next = 1'b0;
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

  assign scrub_addr = sweep_want ? addr_reg : rescan_addr;
  assign scrub_wrap = wrap_reg;

  // write-back of one corrected word
  assign wb_write = wb_valid_reg & ~init_busy & write_idle;
  assign wb_addr = wb_addr_reg;
  assign wb_code = wb_code_reg;
  assign wb_cancel = wr_valid & (wr_addr == wb_addr_reg);
  assign wb_free = ~wb_valid_reg | wb_write | wb_cancel;

  // On the macro a user read's correction reaches this register only when the user entry is
  // held. It evicts a held scrub correction of the word just behind the sweep's address, which
  // the sweep then reads again. No scrub read issues while a correction is held, so a sweep
  // correction is always of that word, and the read again costs no credit, so the rest of the
  // sweep keeps its schedule. The test is on the address rather than on the kind of read, so a
  // rescan correction of that word is evicted too and no flag can step the sweep back past a
  // word. Behind any other held correction of another word the block is marked for a rescan. A
  // scrub correction never finds the register held, because the caller issues a scrub read only
  // when its correction will find it free, and a flop array's register frees in every cycle.
  assign sweep_behind = (wb_addr_reg == LAST_ADDR) ? (addr_reg == {ADDR_W{1'b0}}) :
      (addr_reg == wb_addr_reg + 1'b1);
  assign wb_evict  = (SINGLE_PORT != 0) & fix_valid & ~fix_scrub & ~init_busy & ~wb_free &
      wb_scrub_reg & sweep_behind & (fix_addr != wb_addr_reg);
  assign wb_take = fix_valid & (wb_free | wb_evict);
  assign mark_set  = (SINGLE_PORT != 0) & fix_valid & ~init_busy & ~wb_take &
      (fix_addr != wb_addr_reg);

  always @(*) begin
    wb_valid_next = wb_valid_reg;
    if (init_busy) wb_valid_next = 1'b0;
    else if (wb_take) wb_valid_next = 1'b1;
    else if (wb_free) wb_valid_next = 1'b0;

    wb_scrub_next = wb_take ? fix_scrub : wb_scrub_reg;
    wb_addr_next  = wb_take ? fix_addr : wb_addr_reg;
  end

  // a flipped valid bit or address would write a stale word back, or a word to the wrong address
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

  // the corrected codeword keeps its check bits, so a flip here is written as a correctable word
  always @(posedge clk) begin
    if (wb_take) wb_code_reg <= fix_code;
  end

  // rescan of marked blocks, macro only
  generate
    if (SINGLE_PORT != 0) begin : g_rescan
      wire                   pend_reg;
      wire    [ BLOCK_W-1:0] pend_block_reg;
      reg     [  BLOCKS-1:0] mark_next;
      reg                    rescan_next;
      reg     [ BLOCK_W-1:0] rescan_block_next;
      reg     [OFFSET_W-1:0] rescan_offset_next;
      reg     [ BLOCK_W-1:0] first_block;
      wire    [  BLOCKS-1:0] set_bit;
      wire    [  BLOCKS-1:0] start_bit;
      wire                   rescan_start;
      wire                   rescan_last;
      integer                b;

      if (ADDR_W <= BLOCK_W) begin : g_too_small
        crs_scrub_rescan_needs_more_than_32_words u_refused ();
      end

      // lowest marked block
      always @(*) begin
        first_block = {BLOCK_W{1'b0}};
        for (b = BLOCKS - 1; b >= 0; b = b - 1) begin
          if (mark_reg[b]) first_block = b[BLOCK_W-1:0];
        end
      end

      // The block of a new mark waits a cycle in a word of its own, so that the write cancel and
      // the decode of a correction stay off the marks and their parity.
      crs_tmr_word #(
          .WIDTH(BLOCK_W + 1),
          .RESET({(BLOCK_W + 1) {1'b0}})
      ) u_pend_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data({mark_set, fix_addr[ADDR_W-1:OFFSET_W]}),
          .value({pend_reg, pend_block_reg}),
          .fix(word_fix[4])
      );

      assign set_bit = pend_reg ? ({{(BLOCKS - 1) {1'b0}}, 1'b1} << pend_block_reg) :
          {BLOCKS{1'b0}};
      assign rescan_start = ~rescan_reg & (|mark_reg);
      assign start_bit = rescan_start ? ({{(BLOCKS - 1) {1'b0}}, 1'b1} << first_block) :
          {BLOCKS{1'b0}};
      assign rescan_addr = {rescan_block_reg, rescan_offset_reg};
      assign rescan_want = rescan_reg;
      assign rescan_last = (&rescan_offset_reg) | (rescan_addr == LAST_ADDR);

      // A mark that comes while its block's rescan starts or runs stays set, so the block is read
      // once more, because the rescan may already have passed the word.
      always @(*) begin
        mark_next = (mark_reg & ~start_bit) | set_bit;
        rescan_next = rescan_reg;
        rescan_block_next = rescan_block_reg;
        rescan_offset_next = rescan_offset_reg;
        if (init_busy) begin
          mark_next   = {BLOCKS{1'b0}};
          rescan_next = 1'b0;
        end else if (rescan_start) begin
          rescan_next = 1'b1;
          rescan_block_next = first_block;
          rescan_offset_next = {OFFSET_W{1'b0}};
        end else if (scrub_rescan) begin
          rescan_next = ~rescan_last;
          rescan_offset_next = rescan_offset_reg + 1'b1;
        end
      end

      // a lost mark would leave a word with its flip until the sweep comes
      crs_tmr_word #(
          .WIDTH(BLOCKS),
          .RESET({BLOCKS{1'b0}})
      ) u_mark_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(mark_next),
          .value(mark_reg),
          .fix(word_fix[2])
      );

      crs_tmr_word #(
          .WIDTH(ADDR_W + 1),
          .RESET({(ADDR_W + 1) {1'b0}})
      ) u_rescan_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data({rescan_next, rescan_block_next, rescan_offset_next}),
          .value({rescan_reg, rescan_block_reg, rescan_offset_reg}),
          .fix(word_fix[3])
      );
    end else begin : g_no_rescan
      assign rescan_want = 1'b0;
      assign rescan_addr = {ADDR_W{1'b0}};
      assign mark_reg = {BLOCKS{1'b0}};
      assign rescan_reg = 1'b0;
      assign rescan_block_reg = {BLOCK_W{1'b0}};
      assign rescan_offset_reg = {OFFSET_W{1'b0}};
      assign word_fix[4:2] = 3'b000;
    end
  endgenerate

  assign tmr_fix = |word_fix;

endmodule
