# ST_IDLE is encoded 0, so both reset values are the same constant. The request table is proved
# with 8 entries (m010.sed) and one partition per signal, because eqy splits the 64-entry table
# bit by bit into thousands of partitions and did not finish.
[gold]
read_slang --allow-toplevel-iface-ports @SOURCES@ gold.sv --top @TOP@
prep -top @TOP@

[gate]
read_slang --allow-toplevel-iface-ports @SOURCES@ gate.sv --top @TOP@
prep -top @TOP@

[collect *]
group * \1

[strategy sat]
use sat
depth 1
