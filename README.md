# Budgie-BDM

Budgie-BDM is a burst demodulator and LDPC decoder for deep-space ground
receivers, written in SystemVerilog. It takes 16-bit I/Q samples from a
digital downconverter on AXI4-Stream at up to 200 Msps, finds scheduled BPSK
and QPSK bursts by an FFT search over a known preamble, tracks symbol timing
and carrier, decodes accumulate-repeat-jagged-accumulate LDPC codewords with a
64-lane layered decoder, and writes frame and status records into two host
rings over AXI4. Everything runs on one 425 MHz clock.

```
            +----+   +-----+  replay  +-----+   +-----+   +-----+   +-----+   +-----+   +-----+   +-----+
s_axis_iq ->| fe |-->| cap |--------->| tim |-->| pll |-->| dmp |-->| llr |<->| ldp |-->| out |-->| dma |--> m_axi
            +----+   +-----+          +-----+   +-----+   +-----+   +-----+   +-----+   +-----+   +-----+
              ^       |  ^                        ^  |       |  |      three LLR banks
              |       v  |                        +--+       |  +-- burst done --> cap
              |      +-----+                   header result |
s_axil ---->+-----+  | acq |                                 +-- modcod lookup --> ctl
pps ------->| ctl |  +-----+
irq <-------+-----+  registers, schedule, time counter, modcod and code tables
```

## Features

- AXI4-Stream sample input, 16-bit I/Q, valid-qualified, never stalled
- 16-entry burst schedule against a 64-bit time counter aligned by PPS
- Doppler pre-compensation NCO with rate, five-stage CIC (R up to 2,048),
  33-tap compensation and matched filter, halfband, AGC
- 128K-sample capture ring with acquisition and replay readers
- 64-lane preamble correlator, radix-2^2 FFT of 64 to 1,024 points, CFAR
  detection and peak interpolation
- Farrow timing loop, third-order carrier loop, unique-word ambiguity
  resolution, SNR estimation, 6-bit LLRs, RM(32,6) header decoding
- Layered normalized min-sum LDPC decoder, 64 lanes, with early termination,
  and nine shipped ARJA-style codes (rates 1/2, 2/3, 4/5; 1,024, 4,096 and
  16,384 information bits)
- Derandomizer, CRC-32, frame and status records, 128-bit AXI4 write DMA over
  two rings with up to eight bursts outstanding

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, file lists `*.f` (`rtl/bdg_top.f` is the design) |
| `dv/` | testbenches, reference model, test lists, `dv/tests/cases` and `dv/tests/fixtures` |
| `doc/` | specification (`doc/interface.rst`), architecture, codes, verification, design review |
| `model/` | Murphi models of the ring, bank and decoder-pipeline protocols |
| `syn/` | constraints and layout settings |
| `sw/` | C register header and code tables |
| `tools/` | the commands of the team's simulator, synthesis, router and equivalence checker |

## Running

```
make lint     # Verilator -Wall and slang on each build
make test     # every test under the simulator and Verilator
make elab     # synthesis elaboration check
make model    # protocol models (outside CI)
```

CI runs `bash .ci/run`, which installs its packages and calls `make lint`,
`make elab` and `make test`. `tools/README.rst` says which tool runs each step.

## Results

Measured results are listed here only once the make target that measures them
has run. See `doc/verification.rst` for the test plan and
`dv/known_issues.list` for the tests that fail today.
