[tasks]
prove two_flips
prove_bit
over_budget
reach two_flips

[options]
timeout 600
prove: mode prove
prove_bit: mode prove
over_budget: mode bmc
over_budget: depth 8
over_budget: expect fail
reach: mode cover
reach: depth 8

[engines]
prove: abc pdr
prove_bit: abc pdr
over_budget: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
two_flips: read_slang -G FLIP_LIMIT=2 crs_tmr_copy.v crs_tmr_word.v crs_tmr_word_formal.sv --top crs_tmr_word_formal
prove_bit: read_slang -G FLIP_LIMIT=2 -G WIDTH=1 crs_tmr_copy.v crs_tmr_word.v crs_tmr_word_formal.sv --top crs_tmr_word_formal
over_budget: read_slang -G FLIP_LIMIT=3 crs_tmr_copy.v crs_tmr_word.v crs_tmr_word_formal.sv --top crs_tmr_word_formal
abstract -state -enable upset_0 w:u_word.g_copy?0?.u_copy.word_reg
abstract -state -enable upset_1 w:u_word.g_copy?1?.u_copy.word_reg
abstract -state -enable upset_2 w:u_word.g_copy?2?.u_copy.word_reg
prep -top crs_tmr_word_formal

[files]
rtl/crs_tmr_copy.v
rtl/crs_tmr_word.v
dv/formal/crs_tmr_word_formal.sv
