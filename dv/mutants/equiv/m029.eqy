# The free way matters only when some way is free, so the two sides differ in free_way alone. It is
# left unmatched, and the proof compares the placement target and the plan that read it.
[gold]
read_slang @SOURCES@ gold.sv --top @TOP@
prep -top @TOP@

[gate]
read_slang @SOURCES@ gate.sv --top @TOP@
prep -top @TOP@

[match *]
gold-nomatch free_way
gate-nomatch free_way

[strategy pdr]
use sby
engine abc pdr
depth 1
xprop off
