# Row 30, the FFT size clamp in bdg_acq, < changed to <=, on the unit's own
# logic with its submodules as black boxes
[gold]
read_slang --keep-hierarchy --allow-toplevel-iface-ports -f others.f gold.sv --top bdg_acq
blackbox bdg_acq_*
prep -top bdg_acq

[gate]
read_slang --keep-hierarchy --allow-toplevel-iface-ports -f others.f gate.sv --top bdg_acq
blackbox bdg_acq_*
prep -top bdg_acq

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
