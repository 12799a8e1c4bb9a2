# Row 19, the rail clamp of the FFT stage, > changed to >=, on all ten stages
[gold]
read_slang -f others.f gold.sv m019_stages.sv --top bdg_acq_fft_stages_eq
prep -top bdg_acq_fft_stages_eq

[gate]
read_slang -f others.f gate.sv m019_stages.sv --top bdg_acq_fft_stages_eq
prep -top bdg_acq_fft_stages_eq

# The SAT solver stalls on a few wide partitions of identical logic (the
# lanes' segment select), so those fall back to ABC's PDR after 20 seconds
[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
