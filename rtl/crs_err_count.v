module crs_err_count #(
    parameter SOURCES = 1
) (
    input                clk,
    input                rst_n,
    input  [SOURCES-1:0] found_valid,
    input  [SOURCES-1:0] found_ue,
    output [        2:0] ce_count,
    output [        2:0] ue_count
);

  // Without a correction output the counter's flips are still voted out, but they are not counted
  // in TMR_FIX. The capture's error queue and the trigger count through this form.
  // verilator lint_off UNUSEDSIGNAL
  wire tally_fix;
  // verilator lint_on UNUSEDSIGNAL

  crs_err_tally #(
      .SOURCES(SOURCES)
  ) u_tally (
      .clk(clk),
      .rst_n(rst_n),
      .found_valid(found_valid),
      .found_ue(found_ue),
      .ce_count(ce_count),
      .ue_count(ue_count),
      .tmr_fix(tally_fix)
  );

endmodule
