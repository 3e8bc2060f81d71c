[tasks]
prove two_flips
over_budget

[options]
timeout 600
mode bmc
depth 1
over_budget: expect fail

[engines]
smtbmc yices

[script]
two_flips: read_slang -G FLIP_LIMIT=2 crs_secded_enc.v crs_secded_dec.v crs_secded_formal.sv --top crs_secded_formal
over_budget: read_slang -G FLIP_LIMIT=3 crs_secded_enc.v crs_secded_dec.v crs_secded_formal.sv --top crs_secded_formal
prep -top crs_secded_formal

[files]
rtl/crs_secded_enc.v
rtl/crs_secded_dec.v
dv/formal/crs_secded_formal.sv
