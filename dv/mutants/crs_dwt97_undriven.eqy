# these first lines end the gate script. Bits that the mutated side leaves without a driver are
# tied to 0, so the proof covers only a netlist that ties them low.
setundef -undriven -zero

# the queue and error report modules are built with other widths on each side, so both sides are
# flattened and matched as one module
[script]
flatten

# the written flags report on the error queue's input after the last memory, so their input
# index moves with the mutant. Only the error queue's registers are matched by name.
[match *]
gold-match *u_errq.*_reg
gate-match *u_errq.*_reg
gold-nomatch *u_errq.*
gate-nomatch *u_errq.*
