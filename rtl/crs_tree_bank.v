`include "crs_defs.vh"

module crs_tree_bank #(
    parameter MACRO_ID = 8,
    parameter ROOT_ID  = 35
) (
    input         clk,
    input         rst_n,
    input         init_start,
    output        init_busy,
    input         node_rd_valid,
    input  [12:0] node_rd_addr,
    input         node_wr_valid,
    input  [12:0] node_wr_addr,
    input  [55:0] node_wr_data,
    output        node_rsp_valid,
    output [55:0] node_rsp_data,
    output        node_rsp_ue,
    input         root_rd_valid,
    input  [ 5:0] root_rd_addr,
    input         root_wr_valid,
    input  [ 5:0] root_wr_addr,
    input  [12:0] root_wr_data,
    output        root_rsp_valid,
    output [12:0] root_rsp_data,
    output        root_rsp_ue,
    input         scrub_en,
    input         scrub_tick,
    output [ 4:0] err_valid,
    output [ 4:0] err_ue,
    output [54:0] err_addr,
    output        root_drop_valid,
    output        root_drop_ue,
    output        tmr_fix
);

  localparam MACROS = 4;
  localparam MACRO_ADDR_W = 11;
  localparam NODE_W = `CRS_NODE_W;
  localparam ROOT_W = 13;

  wire    [       MACROS-1:0] macro_init_busy;
  wire    [       MACROS-1:0] macro_rsp_valid;
  wire    [MACROS*NODE_W-1:0] macro_rsp_data;
  wire    [       MACROS-1:0] macro_rsp_ue;
  wire                        root_init_busy;
  wire    [              5:0] root_err_addr;
  reg     [       NODE_W-1:0] node_data;
  integer                     m;

  // verilator lint_off UNUSEDSIGNAL
  // reads have a fixed latency and the sweep wrap is not used, corrections are reported on err_*
  wire    [       MACROS-1:0] macro_rsp_ce;
  wire    [       MACROS-1:0] macro_scrub_wrap;
  wire                        root_rsp_ce;
  wire                        root_scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // a macro reads one word a cycle and never drops a report
  wire    [       MACROS-1:0] macro_drop_valid;
  wire    [       MACROS-1:0] macro_drop_ue;
  wire    [       MACROS-1:0] macro_fix;
  wire                        root_fix;
  // verilator lint_on UNUSEDSIGNAL

  // node macros, index bits 12:11 pick the macro
  genvar g;
  generate
    for (g = 0; g < MACROS; g = g + 1) begin : g_macro
      crs_ram_secded #(
          .DATA_W (NODE_W),
          .DEPTH  (2048),
          .ADDR_W (MACRO_ADDR_W),
          .BACKEND(1),
          .MEM_ID (MACRO_ID + g)
      ) u_ram (
          .clk        (clk),
          .rst_n      (rst_n),
          .init_start (init_start),
          .init_busy  (macro_init_busy[g]),
          .rd_valid   (node_rd_valid & (node_rd_addr[12:11] == g)),
          .rd_addr    (node_rd_addr[10:0]),
          .wr_valid   (node_wr_valid & (node_wr_addr[12:11] == g)),
          .wr_addr    (node_wr_addr[10:0]),
          .wr_data    (node_wr_data),
          .rsp_valid  (macro_rsp_valid[g]),
          .rsp_data   (macro_rsp_data[g*NODE_W+:NODE_W]),
          .rsp_ce     (macro_rsp_ce[g]),
          .rsp_ue     (macro_rsp_ue[g]),
          .scrub_en   (scrub_en),
          .scrub_tick (scrub_tick),
          .scrub_wrap (macro_scrub_wrap[g]),
          .err_valid  (err_valid[g]),
          .err_ue     (err_ue[g]),
          .err_addr   (err_addr[g*MACRO_ADDR_W+:MACRO_ADDR_W]),
          .err_drop   (macro_drop_valid[g]),
          .err_drop_ue(macro_drop_ue[g]),
          .tmr_fix(macro_fix[g])
      );
    end
  endgenerate

  // at most one macro answers in a cycle
  always @(*) begin
    node_data = {NODE_W{1'b0}};
    for (m = 0; m < MACROS; m = m + 1) begin
      node_data = node_data | (macro_rsp_data[m*NODE_W+:NODE_W] & {NODE_W{macro_rsp_valid[m]}});
    end
  end

  assign node_rsp_valid = |macro_rsp_valid;
  assign node_rsp_data  = node_data;
  assign node_rsp_ue    = |macro_rsp_ue;

  // root table
  crs_ram_secded #(
      .DATA_W (ROOT_W),
      .DEPTH  (`CRS_TREES),
      .ADDR_W (6),
      .BACKEND(0),
      .MEM_ID (ROOT_ID)
  ) u_root (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_start (init_start),
      .init_busy  (root_init_busy),
      .rd_valid   (root_rd_valid),
      .rd_addr    (root_rd_addr),
      .wr_valid   (root_wr_valid),
      .wr_addr    (root_wr_addr),
      .wr_data    (root_wr_data),
      .rsp_valid  (root_rsp_valid),
      .rsp_data   (root_rsp_data),
      .rsp_ce     (root_rsp_ce),
      .rsp_ue     (root_rsp_ue),
      .scrub_en   (scrub_en),
      .scrub_tick (scrub_tick),
      .scrub_wrap (root_scrub_wrap),
      .err_valid  (err_valid[MACROS]),
      .err_ue     (err_ue[MACROS]),
      .err_addr   (root_err_addr),
      .err_drop   (root_drop_valid),
      .err_drop_ue(root_drop_ue),
      .tmr_fix(root_fix)
  );

  assign err_addr[MACROS*MACRO_ADDR_W+:MACRO_ADDR_W] = {{(MACRO_ADDR_W - 6) {1'b0}}, root_err_addr};
  assign init_busy = (|macro_init_busy) | root_init_busy;

  assign tmr_fix = |{macro_fix, root_fix};

endmodule
