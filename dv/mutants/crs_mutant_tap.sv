// a register value that counts only under a condition, bound into a proof view and compared in
// the miter while the condition holds
module crs_mutant_tap #(
    parameter WIDTH = 1
) (
    input              valid,
    input  [WIDTH-1:0] value,
    output [WIDTH-1:0] tap
);

  assign tap = valid ? value : {WIDTH{1'b0}};

endmodule
