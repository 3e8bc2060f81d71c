# the view and the engine are proved as one module, so that the view's slot level reaches the
# engine's operand stage
[script]
flatten

# the slot level, the step index, the two index registers after it and the inputs of the delay
# lines that carry the index on stay unmatched, so every partition that reads them carries the
# level range of the view through them, instead of taking any index as a free input. The delay
# lines are read whole for the same reason, because a black box input would be a cut point.
[match *]
gold-nomatch *slot_level
gold-nomatch *step_index
gold-nomatch *window_index
gold-nomatch *lowest_index
gold-nomatch *s1_index_reg
gold-nomatch *s2_index_reg
gold-nomatch *u_to_write.value
gold-nomatch *u_to_out.value
# loop index of the operand stage, whose value after the loop is no hardware
gold-nomatch *operands.level
