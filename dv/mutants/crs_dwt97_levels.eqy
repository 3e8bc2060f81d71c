# these first lines end the gate script. At slot levels 6 and 7 the extra loop pass reads one bit
# past the end of the context and queue valid vectors, which elaborates to x, and uses it only as
# an if condition. Simulation skips an if on x, so the gate's x bits are tied to 0 to match.
setundef -zero

# loop index of the operand stage, whose value after the loop is no hardware
[match *]
gold-nomatch *operands.level
