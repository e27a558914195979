# The data sub-arrays are exactly as wide as their macro, so the write data have no padding bits.
[gold]
read_slang @RTL@/pkg/coo_pkg.sv @RTL@/ram/models/fakeram_256x128.sv gold.sv --top coo_ram_1p -G DEPTH=256 -G WIDTH=128
hierarchy -top coo_ram_1p
blackbox fakeram_256x128
prep -top coo_ram_1p

[gate]
read_slang @RTL@/pkg/coo_pkg.sv @RTL@/ram/models/fakeram_256x128.sv gate.sv --top coo_ram_1p -G DEPTH=256 -G WIDTH=128
hierarchy -top coo_ram_1p
blackbox fakeram_256x128
prep -top coo_ram_1p

[strategy simple]
use sat
depth 2
