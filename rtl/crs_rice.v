`include "crs_defs.vh"

module crs_rice (
    input         clk,
    input         rst_n,
    input         coef_valid,
    input  [ 3:0] coef_channel,
    input  [ 2:0] coef_band,
    input  [15:0] coef_data,
    input         coef_first,
    input         coef_last,
    input         coef_ue,
    input         slot_first,
    input         slot_last,
    input         scrub_en,
    input         scrub_tick,
    input         event_clear,
    output        init_busy,
    output        pay_valid,
    output [63:0] pay_data,
    output        pay_last,
    output        pay_ue,
    output        rice_idle,
    output        err_valid,
    output        err_ue,
    output [ 5:0] err_mem,
    output [15:0] err_addr,
    output [ 2:0] err_ce_count,
    output [ 2:0] err_ue_count,
    output        err_lost,
    output        ctl_abort,
    output        tmr_fix
);

  wire context_fix;
  wire count_fix;

  localparam CONTEXTS = 96;
  // the flag vector spans the whole address space, the flags above 95 stay zero
  localparam FLAGS = 128;
  localparam GROUPS = FLAGS / 8;
  localparam CHECK_W = GROUPS * 5;
  localparam ADDR_W = 7;
  localparam K_W = 4;
  localparam SUM_W = 21;
  localparam COUNT_W = 5;
  localparam CTX_W = K_W + SUM_W + COUNT_W;
  localparam K_LSB = 0;
  localparam SUM_LSB = K_W;
  localparam COUNT_LSB = K_W + SUM_W;
  localparam [K_W-1:0] K_INIT = `CRS_RICE_K_INIT;
  localparam [CTX_W-1:0] CTX_INIT = {{COUNT_W + SUM_W{1'b0}}, K_INIT};
  // a block is 32 coefficients, so it ends when the count is all ones
  localparam [COUNT_W-1:0] BLOCK_END = {COUNT_W{1'b1}};

  wire               epoch;
  reg  [  FLAGS-1:0] written_reg;
  reg  [CHECK_W-1:0] written_check_reg;
  wire [  FLAGS-1:0] written;
  wire               written_ue;

  // stage 1 and 2
  reg                s1_valid_reg;
  reg                s2_valid_reg;
  reg  [ ADDR_W-1:0] s1_addr_reg;
  reg  [ ADDR_W-1:0] s2_addr_reg;
  reg  [       15:0] s1_value_reg;
  reg  [       15:0] s2_value_reg;
  reg                s1_first_reg;
  reg                s2_first_reg;
  reg                s1_last_reg;
  reg                s2_last_reg;
  wire               s1_ue;
  wire               s2_ue;
  reg                s1_epoch_reg;
  reg                s1_ok_reg;
  reg                s2_ok_reg;
  reg                s1_read_reg;
  reg                s2_read_reg;
  reg                s3_ok_reg;
  reg                s2_epoch_reg;

  // stage 3 writes the context, stages 4 and 5 keep it for the bypass
  reg                s3_valid_reg;
  reg                s4_valid_reg;
  reg  [ ADDR_W-1:0] s3_addr_reg;
  reg  [ ADDR_W-1:0] s4_addr_reg;
  reg  [  CTX_W-1:0] s3_ctx_reg;
  reg  [  CTX_W-1:0] s4_ctx_reg;
  reg  [  CTX_W-1:0] s5_ctx_reg;
  reg                s3_epoch_reg;
  reg                s4_epoch_reg;
  reg                s3_first_reg;
  reg                s3_last_reg;
  wire               s3_ue;
  reg                s3_escape_reg;
  reg  [       15:0] s3_value_reg;
  reg  [        4:0] s3_quotient_reg;
  reg  [        5:0] s3_length_reg;

  // stage 4, the code
  reg                s4_code_valid_reg;
  reg  [       31:0] s4_code_reg;
  reg  [        5:0] s4_length_reg;
  reg                s4_first_reg;
  reg                s4_last_reg;
  wire               s4_ue;
  wire               ue_stage_fix;

  wire               epoch_next;
  wire [ ADDR_W-1:0] addr;
  wire               addr_ok;
  wire               s3_write;
  wire               read;
  wire [       15:0] zigzag;

  wire [  CTX_W-1:0] rsp_data;
  // verilator lint_off UNUSEDSIGNAL
  // corrections need no action here and a flop array's sweep is not reported, and the stage's own
  // read flag selects the response
  wire               rsp_valid;
  wire               rsp_ce;
  wire               scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL
  wire               rsp_ue;
  wire [ ADDR_W-1:0] report_addr;
  wire               context_err_valid;
  wire               context_err_ue;
  wire               context_drop_valid;
  wire               context_drop_ue;

  wire               hit3;
  wire               hit4;
  wire               hit5;
  reg                hit3_reg;
  reg                hit4_reg;
  reg                hit5_reg;
  wire [  CTX_W-1:0] ctx;
  wire               ctx_ue;
  wire [    K_W-1:0] k;
  wire [  SUM_W-1:0] sum;
  wire [COUNT_W-1:0] count;
  wire [       15:0] quotient;
  wire               escape;
  wire [       15:0] remainder;
  wire [  SUM_W-1:0] block_sum;
  wire               block_end;
  reg  [        4:0] block_msb;
  wire [    K_W-1:0] k_diff;
  wire [    K_W-1:0] k_next;
  wire [  CTX_W-1:0] ctx_next;

  wire               pack_idle;
  wire [       31:0] ones;
  wire [       31:0] code;

  assign epoch_next = epoch ^ (coef_valid & coef_first);
  assign addr = {coef_band, coef_channel};

  // a context not written since the event started reads as its initial value, without a read
  assign addr_ok = (coef_band <= `CRS_BAND_A5);
  assign read = coef_valid & addr_ok & ~coef_first & written[addr];
  assign zigzag = {coef_data[14:0], 1'b0} ^ {16{coef_data[15]}};

  // A group is written back clean after a check corrects it. A flag set elsewhere keeps the
  // syndrome, so that an upset is left to the next check instead of being encoded in the flags.
  // the shift is selected by the enable, because the address is not reset and a shift by an
  // unknown amount is unknown in every bit in four-state simulation
  wire [FLAGS-1:0] flag_set = (s3_write & (s3_epoch_reg == epoch_next)) ?
      {{FLAGS - 1{1'b0}}, 1'b1} << s3_addr_reg : {FLAGS{1'b0}};
  wire flags_checked = coef_valid & ~coef_first;
  wire [GROUPS-1:0] group_ce;
  wire [GROUPS-1:0] group_ue;
  wire [GROUPS-1:0] group_fix = group_ce & {GROUPS{flags_checked}};
  wire [FLAGS-1:0] flags_next;
  wire [CHECK_W-1:0] checks_next;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_written
      wire [ 7:0] stored = written_reg[group*8+:8];
      wire [ 4:0] stored_check = written_check_reg[group*5+:5];
      wire [ 7:0] set = flag_set[group*8+:8];
      wire [ 7:0] fixed;
      // verilator lint_off UNUSEDSIGNAL
      // only the check bits of the encoded words are used
      wire [ 4:0] syndrome;
      wire [12:0] fresh_code;
      wire [12:0] delta_code;
      // verilator lint_on UNUSEDSIGNAL

      crs_secded_dec #(
          .DATA_W(8)
      ) u_dec (
          .code({stored_check, stored}),
          .data(fixed),
          .ce(group_ce[group]),
          .ue(group_ue[group]),
          .syndrome(syndrome)
      );

      crs_secded_enc #(
          .DATA_W(8)
      ) u_fresh (
          .data(fixed | set),
          .code(fresh_code)
      );

      crs_secded_enc #(
          .DATA_W(8)
      ) u_delta (
          .data(set & ~fixed),
          .code(delta_code)
      );

      assign written[group*8+:8] = fixed;
      assign flags_next[group*8+:8] = group_fix[group] ? fixed | set : stored | set;
      assign checks_next[group*5+:5] = group_fix[group] ? fresh_code[12:8] :
          stored_check ^ delta_code[12:8];
    end
  endgenerate

  assign written_ue = |group_ue;

  always @(posedge clk) begin
    if (!rst_n || (coef_valid && coef_first) || event_clear) begin
      written_reg       <= {FLAGS{1'b0}};
      written_check_reg <= {CHECK_W{1'b0}};
    end else begin
      written_reg       <= flags_next;
      written_check_reg <= checks_next;
    end
  end

  crs_ram_secded #(
      .DATA_W (CTX_W),
      .DEPTH  (CONTEXTS),
      .ADDR_W (ADDR_W),
      .BACKEND(0),
      .MEM_ID (`CRS_MEM_RICE)
  ) u_context (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(1'b0),
      .init_busy(init_busy),
      .rd_valid(read),
      .rd_addr(addr),
      .wr_valid(s3_write),
      .wr_addr(s3_addr_reg),
      .wr_data(s3_ctx_reg),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .rsp_ce(rsp_ce),
      .rsp_ue(rsp_ue),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .scrub_wrap(scrub_wrap),
      .err_valid(context_err_valid),
      .err_ue(context_err_ue),
      .err_addr(report_addr),
      .err_drop(context_drop_valid),
      .err_drop_ue(context_drop_ue),
      .tmr_fix(context_fix)
  );

  // a band outside the six, possible only after an upset upstream, leaves the contexts alone
  assign s3_write = s3_valid_reg & s3_ok_reg;

  // Every corrected group is counted. An uncorrectable group is counted once per event, at the
  // first coefficient that finds it, because the flags stay wrong until the next event clears them.
  wire              stage_counted;
  wire              flags_found;
  wire              flags_ue;
  wire [GROUPS-1:0] flags_ce;
  wire              flags_extra;
  wire [       1:0] flags_fix;
  reg  [       4:0] flags_cases;
  wire              flags_new_ue = flags_checked & written_ue & ~stage_counted;

  always @(*) begin : case_count
    integer index;
    flags_cases = {4'd0, flags_new_ue};
    for (index = 0; index < GROUPS; index = index + 1) begin
      flags_cases = flags_cases + {4'd0, group_fix[index]};
    end
  end

  // Of several cases in one cycle one is logged, uncorrectable first, and the rest are lost.
  // The report and count flags are voted, because a flip would add or lose a count.
  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'd0)
  ) u_flags_report (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({flags_cases > 5'd1, flags_new_ue, flags_new_ue | (|group_fix)}),
      .value({flags_extra, flags_ue, flags_found}),
      .fix(flags_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(GROUPS),
      .RESET({GROUPS{1'b0}})
  ) u_flags_ce (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(group_fix),
      .value(flags_ce),
      .fix(flags_fix[1])
  );

  // The UE flags in flight are voted, because a flip would flag a sound event or lose the flag of
  // an event that read an uncorrectable word. Each is taken with its stage's valid, so that the
  // unreset data of an empty stage never reaches the vote.
  crs_tmr_word #(
      .WIDTH(4),
      .RESET(4'd0)
  ) u_ue_stages (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        s3_valid_reg & s3_ue,
        s2_valid_reg & (s2_ue | ctx_ue),
        s1_valid_reg & s1_ue,
        coef_valid & (coef_ue | (~coef_first & written_ue))
      }),
      .value({s4_ue, s3_ue, s2_ue, s1_ue}),
      .fix(ue_stage_fix)
  );

  // stages 1 and 2
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= coef_valid & ~event_clear;
      s2_valid_reg <= s1_valid_reg & ~event_clear;
    end
  end

  always @(posedge clk) begin
    s1_addr_reg  <= addr;
    s1_value_reg <= zigzag;
    s1_first_reg <= coef_first;
    s1_last_reg  <= coef_last;
    s1_epoch_reg <= epoch_next;
    s1_ok_reg <= addr_ok;
    s2_ok_reg <= s1_ok_reg;
    s1_read_reg <= read;
    s2_read_reg <= s1_read_reg;
    s2_addr_reg  <= s1_addr_reg;
    s2_value_reg <= s1_value_reg;
    s2_first_reg <= s1_first_reg;
    s2_last_reg  <= s1_last_reg;
    s2_epoch_reg <= s1_epoch_reg;
  end

  // The three contexts written after this one's read are newer than the read data. Each match is
  // found a cycle early, between stage 1 and the stage ahead of the writer, and registered, so
  // that no address compare lies on the context update.
  always @(posedge clk) begin
    if (!rst_n || event_clear) begin
      hit3_reg <= 1'b0;
      hit4_reg <= 1'b0;
      hit5_reg <= 1'b0;
    end else begin
      hit3_reg <= s1_valid_reg & s2_valid_reg & s2_ok_reg & (s2_addr_reg == s1_addr_reg) & (s2_epoch_reg == s1_epoch_reg);
      hit4_reg <= s1_valid_reg & s3_write & (s3_addr_reg == s1_addr_reg) & (s3_epoch_reg == s1_epoch_reg);
      hit5_reg <= s1_valid_reg & s4_valid_reg & (s4_addr_reg == s1_addr_reg) & (s4_epoch_reg == s1_epoch_reg);
    end
  end

  assign hit3 = hit3_reg;
  assign hit4 = hit4_reg;
  assign hit5 = hit5_reg;
  // The stage's read flag selects the response, not the array's voted response bit, because a
  // vote in front of the context update misses the clock.
  assign ctx = hit3 ? s3_ctx_reg : hit4 ? s4_ctx_reg : hit5 ? s5_ctx_reg :
      s2_read_reg ? rsp_data : CTX_INIT;
  assign ctx_ue = ~hit3 & ~hit4 & ~hit5 & rsp_ue;

  assign k = ctx[K_LSB+:K_W];
  assign sum = ctx[SUM_LSB+:SUM_W];
  assign count = ctx[COUNT_LSB+:COUNT_W];

  // quotient and remainder
  assign quotient = s2_value_reg >> k;
  assign escape = (quotient[15:4] != 12'd0);
  assign remainder = s2_value_reg & ~({16{1'b1}} << k);

  // block update, k from the leading one of the block sum
  assign block_sum = sum + {{SUM_W - 16{1'b0}}, s2_value_reg};
  assign block_end = (count == BLOCK_END);

  always @(*) begin : leading_one
    integer bit_index;
    block_msb = 5'd0;
    for (bit_index = 1; bit_index < SUM_W; bit_index = bit_index + 1) begin
      if (block_sum[bit_index]) block_msb = bit_index[4:0];
    end
  end

  assign k_diff   = block_msb[K_W-1:0] - 4'd5;
  assign k_next   = (block_msb >= 5'd5) ? k_diff : {K_W{1'b0}};
  assign ctx_next = block_end ? {{COUNT_W + SUM_W{1'b0}}, k_next} : {count + 1'b1, block_sum, k};

  // stage 3
  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg & ~event_clear;
      s4_valid_reg <= s3_write & ~event_clear;
    end
  end

  always @(posedge clk) begin
    s3_addr_reg <= s2_addr_reg;
    s3_ctx_reg <= ctx_next;
    s3_epoch_reg <= s2_epoch_reg;
    s3_ok_reg <= s2_ok_reg;
    s3_first_reg <= s2_first_reg;
    s3_last_reg <= s2_last_reg;
    s3_escape_reg <= escape;
    s3_value_reg <= escape ? s2_value_reg : remainder;
    s3_quotient_reg <= quotient[4:0];
    s3_length_reg <= escape ? 6'd32 : {2'b00, quotient[3:0]} + {2'b00, k} + 6'd1;
    s4_addr_reg <= s3_addr_reg;
    s4_ctx_reg <= s3_ctx_reg;
    s4_epoch_reg <= s3_epoch_reg;
    s5_ctx_reg <= s4_ctx_reg;
  end

  // code bits in stream order from bit 0: unary quotient, stop bit, remainder
  assign ones = ~({32{1'b1}} << s3_quotient_reg);
  assign code = s3_escape_reg ? {s3_value_reg, 16'hffff} :
      (ones | ({16'd0, s3_value_reg} << (s3_quotient_reg + 5'd1)));

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_code_valid_reg <= 1'b0;
    end else begin
      s4_code_valid_reg <= s3_valid_reg & ~event_clear;
    end
  end

  always @(posedge clk) begin
    s4_code_reg   <= code;
    s4_length_reg <= s3_length_reg;
    s4_first_reg  <= s3_first_reg;
    s4_last_reg   <= s3_last_reg;
  end

  wire held_ce;
  wire held_ue;
  wire pack_fix;
  wire state_fix;
  wire guard_fix;
  wire close;
  wire close_event;

  crs_rice_pack u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .code_valid(s4_code_valid_reg),
      .code(s4_code_reg),
      .code_length(s4_length_reg),
      .code_first(s4_first_reg),
      .code_last(s4_last_reg),
      .code_ue(s4_ue),
      .event_clear(event_clear),
      .close(close),
      .close_event(close_event),
      .pack_idle(pack_idle),
      .pay_valid(pay_valid),
      .pay_data(pay_data),
      .pay_last(pay_last),
      .pay_ue(pay_ue),
      .held_ce(held_ce),
      .held_ue(held_ue),
      .tmr_fix(pack_fix)
  );

  // the logged group, the lowest uncorrectable one or else the lowest corrected one
  reg [3:0] flags_group_reg;
  reg [3:0] ue_first;
  reg [3:0] ce_first;

  always @(*) begin : group_pick
    integer index;
    ue_first = 4'd0;
    ce_first = 4'd0;
    for (index = GROUPS - 1; index >= 0; index = index - 1) begin
      if (group_ue[index]) ue_first = index[3:0];
      if (group_ce[index]) ce_first = index[3:0];
    end
  end

  always @(posedge clk) begin
    flags_group_reg <= flags_new_ue ? ue_first : ce_first;
  end

  // packer checks, every cycle
  wire       pack_found;
  wire       pack_ue;

  // staging reports wait in a place per group and leave in cycles without a context report
  wire       flags_hold_valid;
  wire       flags_hold_ue;
  wire [3:0] flags_hold_group;
  wire       pack_hold_valid;
  wire       pack_hold_ue;
  wire       guard_found;
  reg        guard_addr_reg;
  wire       guard_hold_valid;
  wire       guard_hold_addr;
  wire       hold_addr_fix;
  wire       ctl_hold_valid;
  wire       ctl_failed;
  wire       abort_fix;
  wire       stage_lost;
  wire       report_fix;
  wire       send_flags = flags_hold_valid & ~context_err_valid;
  wire       send_pack = pack_hold_valid & ~context_err_valid & ~flags_hold_valid;
  wire       flags_accept = ~flags_hold_valid | send_flags;
  wire       pack_accept = ~pack_hold_valid | send_pack;
  wire       send_guard = guard_hold_valid & ~context_err_valid & ~flags_hold_valid &
      ~pack_hold_valid;
  wire       guard_accept = ~guard_hold_valid | send_guard;
  wire       send_ctl = ctl_hold_valid & ~context_err_valid & ~flags_hold_valid &
      ~pack_hold_valid & ~guard_hold_valid;
  wire       ctl_accept = ~ctl_hold_valid | send_ctl;

  always @(posedge clk) begin
    guard_addr_reg <= ~close_event;
  end

  // The waiting places and the counted flag are small and a flip would repeat, lose or invent a
  // report, and the epoch must outlive the event, so all are voted.
  reg flags_hold_next;
  reg pack_hold_next;
  reg guard_hold_next;
  reg ctl_hold_next;
  reg stage_counted_next;

  always @(*) begin
    flags_hold_next = flags_hold_valid;
    pack_hold_next = pack_hold_valid;
    guard_hold_next = guard_hold_valid;
    ctl_hold_next = ctl_hold_valid;
    stage_counted_next = stage_counted;
    if (flags_found && flags_accept) flags_hold_next = 1'b1;
    else if (send_flags) flags_hold_next = 1'b0;
    if (pack_found && pack_accept) pack_hold_next = 1'b1;
    else if (send_pack) pack_hold_next = 1'b0;
    if (guard_found && guard_accept) guard_hold_next = 1'b1;
    else if (send_guard) guard_hold_next = 1'b0;
    if (ctl_failed && ctl_accept) ctl_hold_next = 1'b1;
    else if (send_ctl) ctl_hold_next = 1'b0;
    if ((coef_valid && coef_first) || event_clear) stage_counted_next = 1'b0;
    else if (flags_new_ue) stage_counted_next = 1'b1;
  end

  crs_tmr_word #(
      .WIDTH(6),
      .RESET(6'd0)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        ctl_hold_next, guard_hold_next, pack_hold_next, flags_hold_next, stage_counted_next, epoch_next
      }),
      .value({ctl_hold_valid, guard_hold_valid, pack_hold_valid, flags_hold_valid, stage_counted, epoch}),
      .fix(state_fix)
  );

  // The found, lost and UE flags of the reports are voted, because a flip would add, lose or
  // reclassify a count or a report. The logged group and guard address stay plain.
  wire flags_hold_ue_next = (flags_found & flags_accept) ? flags_ue : flags_hold_ue;
  wire pack_hold_ue_next = (pack_found & pack_accept) ? pack_ue : pack_hold_ue;
  wire stage_lost_next = (flags_found & ~flags_accept) | (pack_found & ~pack_accept) |
      (guard_found & ~guard_accept) | (ctl_failed & ~ctl_accept) | flags_extra;

  crs_tmr_word #(
      .WIDTH(6),
      .RESET(6'd0)
  ) u_report (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        stage_lost_next, pack_hold_ue_next, flags_hold_ue_next, close, held_ue, held_ce | held_ue
      }),
      .value({stage_lost, pack_hold_ue, flags_hold_ue, guard_found, pack_ue, pack_found}),
      .fix(report_fix)
  );

  // a waiting report can outlive its event, so its address is voted as well
  crs_tmr_word #(
      .WIDTH(5),
      .RESET(5'd0)
  ) u_hold_addr (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        (guard_found & guard_accept) ? guard_addr_reg : guard_hold_addr,
        (flags_found & flags_accept) ? flags_group_reg : flags_hold_group
      }),
      .value({guard_hold_addr, flags_hold_group}),
      .fix(hold_addr_fix)
  );

  assign err_valid = context_err_valid | send_flags | send_pack | send_guard | send_ctl;
  assign err_ue = context_err_valid ? context_err_ue :
      send_flags ? flags_hold_ue : send_pack ? pack_hold_ue : 1'b1;
  assign err_mem = context_err_valid ? `CRS_MEM_RICE :
      send_flags ? `CRS_MEM_STG_RICE_FLAGS : send_pack ? `CRS_MEM_STG_RICE_PACK :
      send_guard ? `CRS_MEM_RICE_GUARD : `CRS_MEM_CTL_PAYLOAD;
  assign err_addr = context_err_valid ? {{16 - ADDR_W{1'b0}}, report_addr} :
      send_flags ? {12'd0, flags_hold_group} : send_pack ? 16'd0 :
      send_guard ? {15'd0, guard_hold_addr} : 16'd0;

  crs_err_tally #(
      .SOURCES(GROUPS + 6)
  ) u_err_count (
      .clk(clk),
      .rst_n(rst_n),
      .found_valid({
        ctl_failed,
        guard_found,
        context_drop_valid,
        pack_found,
        flags_ue,
        flags_ce,
        context_err_valid
      }),
      .found_ue({2'b11, context_drop_ue, pack_ue, 1'b1, {GROUPS{1'b0}}, context_err_ue}),
      .ce_count(err_ce_count),
      .ue_count(err_ue_count),
      .tmr_fix(count_fix)
  );

  assign err_lost = stage_lost | context_drop_valid;

  assign rice_idle = pack_idle & ~s1_valid_reg & ~s2_valid_reg & ~s3_valid_reg & ~s4_code_valid_reg;

  // Guard on the end of an event. Outside the schedule's slots of an event the coder must become
  // idle within a few dozen cycles. When it is still busy after GUARD_LIMIT cycles, because an
  // upset lost the event's last coefficient or left stray bits in the packer, the packer ends
  // the event flagged, or drops the bits when no event is open.
  localparam GUARD_W = 8;
  localparam [GUARD_W-1:0] GUARD_LIMIT = {GUARD_W{1'b1}};

  wire               running;
  wire               event_open;
  wire [GUARD_W-1:0] guard_count;
  wire               guard_wait = ~running & ~rice_idle;
  wire               running_next = ~event_clear & ~slot_last & (slot_first | running);
  wire               open_next = ~event_clear &
      (slot_first | (event_open & ~(pay_valid & pay_last) & ~close));
  wire [GUARD_W-1:0] guard_count_next = (guard_wait & ~event_clear) ?
      guard_count + {{(GUARD_W - 1) {1'b0}}, 1'b1} : {GUARD_W{1'b0}};

  assign close = guard_wait & (guard_count == GUARD_LIMIT);
  assign close_event = event_open;

  crs_tmr_word #(
      .WIDTH(GUARD_W + 2),
      .RESET({(GUARD_W + 2) {1'b0}})
  ) u_guard (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({open_next, running_next, guard_count_next}),
      .value({event_open, running, guard_count}),
      .fix(guard_fix)
  );

  // Control check. The valid bits of the stages have one parity bit, checked in every cycle,
  // and the control fields of each stage one more, checked while the stage is valid. All are
  // formed from the value that the registers take next. The event flags, the values, codes and
  // contexts in flight are not covered.
  reg  s1_parity_reg;
  reg  s2_parity_reg;
  reg  s3_parity_reg;
  reg  s4_parity_reg;
  reg  hit_parity_reg;
  reg  valid_parity_reg;
  wire s1_valid_next = coef_valid & ~event_clear;
  wire s2_valid_next = s1_valid_reg & ~event_clear;
  wire s3_valid_next = s2_valid_reg & ~event_clear;
  wire s4_valid_next = s3_write & ~event_clear;
  wire s4_code_valid_next = s3_valid_reg & ~event_clear;
  wire valid_bad = valid_parity_reg ^ s1_valid_reg ^ s2_valid_reg ^ s3_valid_reg ^ s4_valid_reg ^
      s4_code_valid_reg;
  wire s1_bad = s1_valid_reg & (s1_parity_reg ^ (^{
    s1_addr_reg, s1_first_reg, s1_last_reg, s1_ok_reg, s1_epoch_reg, s1_read_reg
  }));
  wire s2_bad = s2_valid_reg & (s2_parity_reg ^ (^{
    s2_addr_reg, s2_first_reg, s2_last_reg, s2_ok_reg, s2_epoch_reg, s2_read_reg
  }));
  wire s3_bad = s3_valid_reg & (s3_parity_reg ^ (^{
    s3_addr_reg, s3_first_reg, s3_last_reg, s3_ok_reg, s3_epoch_reg
  }));
  wire s4_bad = s4_code_valid_reg & (s4_parity_reg ^ (^{
    s4_addr_reg, s4_first_reg, s4_last_reg, s4_epoch_reg
  }));
  wire hit_bad = s2_valid_reg & (hit_parity_reg ^ hit3_reg ^ hit4_reg ^ hit5_reg);
  wire ctl_fail = ~event_clear & (valid_bad | s1_bad | s2_bad | s3_bad | s4_bad | hit_bad);

  // the bypass matches as registered above, parity taken from the same terms
  wire hit_parity_next = ~event_clear & (
      (s1_valid_reg & s2_valid_reg & s2_ok_reg & (s2_addr_reg == s1_addr_reg) &
       (s2_epoch_reg == s1_epoch_reg)) ^
      (s1_valid_reg & s3_write & (s3_addr_reg == s1_addr_reg) & (s3_epoch_reg == s1_epoch_reg)) ^
      (s1_valid_reg & s4_valid_reg & (s4_addr_reg == s1_addr_reg) & (s4_epoch_reg == s1_epoch_reg)));

  always @(posedge clk) begin
    s1_parity_reg  <= ^{addr, coef_first, coef_last, addr_ok, epoch_next, read};
    s2_parity_reg  <= ^{
      s1_addr_reg, s1_first_reg, s1_last_reg, s1_ok_reg, s1_epoch_reg, s1_read_reg
    };
    s3_parity_reg  <= ^{s2_addr_reg, s2_first_reg, s2_last_reg, s2_ok_reg, s2_epoch_reg};
    s4_parity_reg  <= ^{s3_addr_reg, s3_first_reg, s3_last_reg, s3_epoch_reg};
    hit_parity_reg <= hit_parity_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_parity_reg <= 1'b0;
    end else begin
      valid_parity_reg <= s1_valid_next ^ s2_valid_next ^ s3_valid_next ^ s4_valid_next ^
          s4_code_valid_next;
    end
  end

  // the abort is voted, and the report and the count take the same voted pulse
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_abort (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(ctl_fail),
      .value(ctl_failed),
      .fix(abort_fix)
  );

  assign ctl_abort = ctl_failed;
  assign tmr_fix = guard_fix | state_fix | pack_fix | abort_fix | report_fix | ue_stage_fix |
      hold_addr_fix | (|flags_fix) | context_fix | count_fix;

endmodule
