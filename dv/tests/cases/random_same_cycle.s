# random_mixed with the fetch model spending a credit in the cycle it is returned whenever
# that cycle would otherwise carry no instruction
.include random_mixed.s
.knob fetch_same_cycle 1
