`include "crs_defs.vh"

module crs_feature_energy_ratio (
    input                         clk,
    input                         rst_n,
    input                         event_clear,
    input                         pass_start,
    input                         pass_reading,
    input                         total_valid,
    input                         log_valid,
    input  [                 2:0] pass_index,
    input  [                 5:0] rd_valid,
    input  [            6*48-1:0] rsp_data,
    input  [                 5:0] rsp_ue,
    input                         timeout,
    input                         energy_ready,
    output                        pass_ue,
    output                        log_last,
    output                        check_bad,
    output [7*`CRS_FEATURE_W-1:0] entries
);

  localparam BANDS = 6;
  localparam ACC_W = 48;
  localparam BAND_SUM_W = ACC_W + 4;
  localparam TOTAL_W = 58;
  localparam LOG_IN_W = 64;
  localparam BAND_LOW_W = BAND_SUM_W / 2;
  localparam BAND_HIGH_W = BAND_SUM_W - BAND_LOW_W;
  localparam RSP_HIGH_W = ACC_W - BAND_LOW_W;
  localparam TOTAL_LOW_W = TOTAL_W / 2;
  localparam TOTAL_HIGH_W = TOTAL_W - TOTAL_LOW_W;
  localparam GROUPS = LOG_IN_W / 8;
  localparam LOG_W = `CRS_FEATURE_W;
  localparam ENTRIES = 7;
  localparam [2:0] LOG_LAST = 3'd6;

  // band sums and total
  reg     [            BANDS-1:0] q1_read_reg;
  reg     [            BANDS-1:0] q2_read_reg;
  reg     [            BANDS-1:0] p3_read_reg;
  reg     [      BANDS*ACC_W-1:0] p3_data_reg;
  reg     [            BANDS-1:0] p3_ue_reg;
  reg     [            BANDS-1:0] p4_read_reg;
  reg     [ BANDS*BAND_LOW_W-1:0] band_low_reg;
  reg     [            BANDS-1:0] band_carry_reg;
  reg     [ BANDS*RSP_HIGH_W-1:0] band_high_addend_reg;
  reg     [BANDS*BAND_HIGH_W-1:0] band_high_reg;
  reg                             t1_valid_reg;
  reg     [          TOTAL_W-1:0] t1_addend_reg;
  reg                             t2_valid_reg;
  reg     [     TOTAL_HIGH_W-1:0] t2_addend_high_reg;
  reg                             total_carry_reg;
  reg     [      TOTAL_LOW_W-1:0] total_low_reg;
  reg     [     TOTAL_HIGH_W-1:0] total_high_reg;

  // log pipeline
  reg                             g0_valid_reg;
  reg     [                  2:0] g0_index_reg;
  reg     [         LOG_IN_W-1:0] g0_value_reg;
  reg                             g1_valid_reg;
  reg     [                  2:0] g1_index_reg;
  reg     [         LOG_IN_W-1:0] g1_value_reg;
  reg     [           GROUPS-1:0] g1_any_reg;
  reg     [         3*GROUPS-1:0] g1_position_reg;
  reg                             g2_valid_reg;
  reg     [                  2:0] g2_index_reg;
  reg     [         LOG_IN_W-1:0] g2_value_reg;
  reg                             g2_zero_reg;
  reg     [                  5:0] g2_lead_reg;
  reg                             g3_valid_reg;
  reg     [                  2:0] g3_index_reg;
  reg                             g3_zero_reg;
  reg     [                  5:0] g3_lead_reg;
  reg     [                  7:0] g3_fraction_reg;
  reg                             g4_valid_reg;
  reg     [                  2:0] g4_index_reg;
  reg     [            LOG_W-1:0] g4_log_reg;
  reg     [    ENTRIES*LOG_W-1:0] entries_reg;

  wire    [ BANDS*BAND_SUM_W-1:0] band_sum;
  wire    [    BANDS*TOTAL_W-1:0] band_aligned;
  wire    [          TOTAL_W-1:0] total;
  wire    [         LOG_IN_W-1:0] log_operand;
  reg     [          TOTAL_W-1:0] log_band;
  reg     [          TOTAL_W-1:0] total_addend;
  reg     [           GROUPS-1:0] group_any;
  reg     [         3*GROUPS-1:0] group_position;
  reg     [                  2:0] lead_group;
  reg     [                  2:0] lead_position;
  reg                             lead_found;
  wire    [       LOG_IN_W+8-1:0] fraction_source;
  reg     [                  7:0] fraction;
  wire    [                  2:0] ratio_index;
  wire    [                  8:0] table_value;
  integer                         b;
  integer                         g;
  integer                         k;
  genvar band;

  // band sums over the sixteen channels, responses two cycles after the reads
  always @(posedge clk) begin
    if (!rst_n) begin
      q1_read_reg <= {BANDS{1'b0}};
      q2_read_reg <= {BANDS{1'b0}};
      p3_read_reg <= {BANDS{1'b0}};
      p4_read_reg <= {BANDS{1'b0}};
    end else begin
      q1_read_reg <= (pass_reading & ~event_clear) ? rd_valid : {BANDS{1'b0}};
      q2_read_reg <= q1_read_reg & ~{BANDS{event_clear}};
      p3_read_reg <= q2_read_reg & ~{BANDS{event_clear}};
      p4_read_reg <= p3_read_reg & ~{BANDS{event_clear}};
    end
  end

  // registered response
  always @(posedge clk) begin
    p3_data_reg <= rsp_data;
  end

  always @(posedge clk) begin
    if (!rst_n) p3_ue_reg <= {BANDS{1'b0}};
    else p3_ue_reg <= rsp_ue;
  end

  assign pass_ue = |(p3_read_reg & p3_ue_reg);

  // low half, then high half with the low carry
  generate
    for (band = 0; band < BANDS; band = band + 1) begin : g_sum
      wire [BAND_LOW_W:0] low_new = {1'b0, band_low_reg[band*BAND_LOW_W+:BAND_LOW_W]} +
          {1'b0, p3_data_reg[band*ACC_W+:BAND_LOW_W]};

      always @(posedge clk) begin
        if (pass_start) begin
          band_low_reg[band*BAND_LOW_W+:BAND_LOW_W] <= {BAND_LOW_W{1'b0}};
        end else if (p3_read_reg[band]) begin
          band_low_reg[band*BAND_LOW_W+:BAND_LOW_W] <= low_new[BAND_LOW_W-1:0];
        end
      end

      always @(posedge clk) begin
        band_carry_reg[band] <= low_new[BAND_LOW_W];
        band_high_addend_reg[band*RSP_HIGH_W+:RSP_HIGH_W] <=
            p3_data_reg[band*ACC_W+BAND_LOW_W+:RSP_HIGH_W];
      end

      always @(posedge clk) begin
        if (pass_start) begin
          band_high_reg[band*BAND_HIGH_W+:BAND_HIGH_W] <= {BAND_HIGH_W{1'b0}};
        end else if (p4_read_reg[band]) begin
          band_high_reg[band*BAND_HIGH_W+:BAND_HIGH_W] <=
              band_high_reg[band*BAND_HIGH_W+:BAND_HIGH_W] +
              {{(BAND_HIGH_W - RSP_HIGH_W) {1'b0}}, band_high_addend_reg[band*RSP_HIGH_W+:RSP_HIGH_W]} +
              {{(BAND_HIGH_W - 1) {1'b0}}, band_carry_reg[band]};
        end
      end

      assign band_sum[band*BAND_SUM_W+:BAND_SUM_W] = {
        band_high_reg[band*BAND_HIGH_W+:BAND_HIGH_W], band_low_reg[band*BAND_LOW_W+:BAND_LOW_W]
      };

      // every band to 14 fraction bits: shift 6 for D1, 4 for D2 and D3, 2 for D4 and D5
      localparam ALIGN = (band == 0) ? 6 : (band <= 2) ? 4 : (band <= 4) ? 2 : 0;

      assign band_aligned[band*TOTAL_W+:TOTAL_W] = {
        {(TOTAL_W - BAND_SUM_W) {1'b0}}, band_sum[band*BAND_SUM_W+:BAND_SUM_W]
      } << ALIGN;
    end
  endgenerate

  // total of the six bands: registered addend, low half, high half
  always @(*) begin
    total_addend = {TOTAL_W{1'b0}};
    for (b = 0; b < BANDS; b = b + 1) begin
      if (pass_index == b[2:0]) total_addend = band_aligned[b*TOTAL_W+:TOTAL_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_valid_reg <= 1'b0;
      t2_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= total_valid & ~event_clear;
      t2_valid_reg <= t1_valid_reg & ~event_clear;
    end
  end

  always @(posedge clk) begin
    t1_addend_reg <= total_addend;
  end

  always @(posedge clk) begin
    if (pass_start) begin
      total_carry_reg <= 1'b0;
      total_low_reg   <= {TOTAL_LOW_W{1'b0}};
    end else if (t1_valid_reg) begin
      {total_carry_reg, total_low_reg} <= {1'b0, total_low_reg} +
          {1'b0, t1_addend_reg[TOTAL_LOW_W-1:0]};
    end
  end

  always @(posedge clk) begin
    t2_addend_high_reg <= t1_addend_reg[TOTAL_LOW_W+:TOTAL_HIGH_W];
  end

  always @(posedge clk) begin
    if (pass_start) begin
      total_high_reg <= {TOTAL_HIGH_W{1'b0}};
    end else if (t2_valid_reg) begin
      total_high_reg <= total_high_reg + t2_addend_high_reg +
          {{(TOTAL_HIGH_W - 1) {1'b0}}, total_carry_reg};
    end
  end

  assign total = {total_high_reg, total_low_reg};

  // log stage 0, operand: the total first, then bands D1 to A5
  always @(*) begin
    case (pass_index)
      3'd1: log_band = band_aligned[0*TOTAL_W+:TOTAL_W];
      3'd2: log_band = band_aligned[1*TOTAL_W+:TOTAL_W];
      3'd3: log_band = band_aligned[2*TOTAL_W+:TOTAL_W];
      3'd4: log_band = band_aligned[3*TOTAL_W+:TOTAL_W];
      3'd5: log_band = band_aligned[4*TOTAL_W+:TOTAL_W];
      default: log_band = band_aligned[5*TOTAL_W+:TOTAL_W];
    endcase
  end

  assign log_operand = {{(LOG_IN_W - TOTAL_W) {1'b0}}, (pass_index == 3'd0) ? total : log_band};

  always @(posedge clk) begin
    if (!rst_n) g0_valid_reg <= 1'b0;
    else g0_valid_reg <= log_valid & ~event_clear;
  end

  always @(posedge clk) begin
    if (!rst_n) g0_index_reg <= 3'd0;
    else g0_index_reg <= pass_index;
  end

  always @(posedge clk) begin
    g0_value_reg <= log_operand;
  end

  // log stage 1, leading one inside each byte
  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_any[g] = |g0_value_reg[g*8+:8];
      group_position[g*3+:3] = 3'd0;
      for (k = 0; k < 8; k = k + 1) begin
        if (g0_value_reg[g*8+k]) group_position[g*3+:3] = k[2:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) g1_valid_reg <= 1'b0;
    else g1_valid_reg <= g0_valid_reg & ~event_clear;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      g1_index_reg <= 3'd0;
      g2_index_reg <= 3'd0;
      g3_index_reg <= 3'd0;
      g4_index_reg <= 3'd0;
    end else begin
      g1_index_reg <= g0_index_reg;
      g2_index_reg <= g1_index_reg;
      g3_index_reg <= g2_index_reg;
      g4_index_reg <= g3_index_reg;
    end
  end

  always @(posedge clk) begin
    g1_value_reg    <= g0_value_reg;
    g1_any_reg      <= group_any;
    g1_position_reg <= group_position;
  end

  // log stage 2, the highest byte that holds a one
  always @(*) begin
    lead_group = 3'd0;
    lead_position = 3'd0;
    lead_found = 1'b0;
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (g1_any_reg[g]) begin
        lead_group = g[2:0];
        lead_position = g1_position_reg[g*3+:3];
        lead_found = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) g2_valid_reg <= 1'b0;
    else g2_valid_reg <= g1_valid_reg & ~event_clear;
  end

  always @(posedge clk) begin
    g2_value_reg <= g1_value_reg;
    g2_zero_reg  <= ~lead_found;
    g2_lead_reg  <= {lead_group, lead_position};
  end

  // log stage 3, the eight bits below the leading one, zero-filled under bit 8
  assign fraction_source = {g2_value_reg, 8'd0};

  always @(*) begin
    fraction = 8'd0;
    for (k = 0; k < LOG_IN_W; k = k + 1) begin
      if (g2_lead_reg == k[5:0]) fraction = fraction_source[k+:8];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) g3_valid_reg <= 1'b0;
    else g3_valid_reg <= g2_valid_reg & ~event_clear;
  end

  always @(posedge clk) begin
    g3_zero_reg     <= g2_zero_reg;
    g3_lead_reg     <= g2_lead_reg;
    g3_fraction_reg <= fraction;
  end

  // log stage 4, table value on top of 256 times the position
  crs_log2_table u_table (
      .index(g3_fraction_reg),
      .value(table_value)
  );

  always @(posedge clk) begin
    if (!rst_n) g4_valid_reg <= 1'b0;
    else g4_valid_reg <= g3_valid_reg & ~event_clear;
  end

  always @(posedge clk) begin
    g4_log_reg <= g3_zero_reg ? {LOG_W{1'b0}} :
        {2'b00, g3_lead_reg, 8'd0} + {{(LOG_W - 9) {1'b0}}, table_value};
  end

  // entries: ratios of D1 to A5 in 0 to 5, the total in 6
  assign ratio_index = g4_index_reg - 3'd1;

  // an abandoned pass sends zero entries, and no late log result replaces them
  always @(posedge clk) begin
    if (timeout) begin
      entries_reg <= {ENTRIES * LOG_W{1'b0}};
    end else if (g4_valid_reg & ~energy_ready) begin
      if (g4_index_reg == 3'd0) entries_reg[6*LOG_W+:LOG_W] <= g4_log_reg;
      else entries_reg[ratio_index*LOG_W+:LOG_W] <= g4_log_reg - entries_reg[6*LOG_W+:LOG_W];
    end
  end

  assign log_last = g4_valid_reg & (g4_index_reg == LOG_LAST);

  // one parity bit over the read, valid and index bits of the pass, formed from their next values
  reg check_reg;

  always @(posedge clk) begin
    if (!rst_n) check_reg <= 1'b0;
    else
      check_reg <= ^{
        (pass_reading & ~event_clear) ? rd_valid : {BANDS{1'b0}},
        q1_read_reg & ~{BANDS{event_clear}},
        q2_read_reg & ~{BANDS{event_clear}},
        p3_read_reg & ~{BANDS{event_clear}},
        rsp_ue,
        total_valid & ~event_clear,
        t1_valid_reg & ~event_clear,
        log_valid & ~event_clear,
        g0_valid_reg & ~event_clear,
        g1_valid_reg & ~event_clear,
        g2_valid_reg & ~event_clear,
        g3_valid_reg & ~event_clear,
        pass_index,
        g0_index_reg,
        g1_index_reg,
        g2_index_reg,
        g3_index_reg
      };
  end

  assign check_bad = check_reg != ^{
    q1_read_reg,
    q2_read_reg,
    p3_read_reg,
    p4_read_reg,
    p3_ue_reg,
    t1_valid_reg,
    t2_valid_reg,
    g0_valid_reg,
    g1_valid_reg,
    g2_valid_reg,
    g3_valid_reg,
    g4_valid_reg,
    g0_index_reg,
    g1_index_reg,
    g2_index_reg,
    g3_index_reg,
    g4_index_reg
  };
  assign entries  = entries_reg;

endmodule
