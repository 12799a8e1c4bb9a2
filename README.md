# Budgie-BDM

Budgie-BDM is a burst demodulator and LDPC decoder for deep-space ground
receivers, written in SystemVerilog. It takes 16-bit I/Q samples from a
digital downconverter on AXI4-Stream at up to 200 Msps, finds scheduled BPSK
and QPSK bursts by an FFT search over a known preamble, tracks symbol timing
and carrier, decodes accumulate-repeat-jagged-accumulate LDPC codewords with a
64-lane layered decoder, and writes frame and status records into two host
rings over AXI4. Everything runs on one 425 MHz clock.

This is release 1.0 with one feature added since: residual-carrier PCM/PM
reception with subcarrier tracking, chosen per burst by the receive profile.
The results below come from the release's runs, apart from the PM rows and
the rows that name a later run. `dv/known_issues.list` lists the
verification gaps and design notes that remain, and `doc/signoff.rst` says what
was run for sign-off and what was not.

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
- 128K-sample capture ring with acquisition and replay readers, releasing
  each word once the replay has read it (bursts may be longer than the ring)
- 64-lane preamble correlator, radix-2^2 FFT of 64 to 1,024 points, CFAR
  detection and peak interpolation
- Farrow timing loop, third-order carrier loop, unique-word ambiguity
  resolution, SNR estimation, 6-bit LLRs, RM(32,6) header decoding
- Layered normalized min-sum LDPC decoder, 64 lanes, with early termination,
  and nine shipped ARJA-style codes (rates 1/2, 2/3, 4/5; 1,024, 4,096 and
  16,384 information bits)
- Derandomizer, CRC-32, frame and status records, 128-bit AXI4 write DMA over
  two rings with up to eight bursts outstanding
- Residual-carrier PCM/PSK/PM bursts, BPSK on a square-wave subcarrier of 1
  to 16 cycles per symbol with a modulation index of 0.2 to 1.4 rad: chip-pattern
  acquisition with pair-cell detection and arctangent chip timing, chip timing
  as the subcarrier loop, residual-carrier tracking on the carrier arm, and a
  chip-grouping search over the preamble and at every unique word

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
make lint      # Verilator -Wall and slang on each build, Verible formatting
make elab      # synthesis elaboration check
make test      # every test under the simulator and Verilator
make coverage  # line, branch and cover point coverage under Verilator
make formal    # SymbiYosys proofs of the correctness invariants
make mutants   # planted one-line faults against their tests
```

Outside CI:

```
make model                 # Murphi models of the ring, bank and decoder protocols
make model-faults          # deliberate test bugs in copies of the ring and bank model
make synth                 # synthesis and static timing of the full design
make pnr PNR_UNIT=dma      # layout of one unit (PNR_SMALL=1 for reduced sizes)
make pnr-arrival PNR_UNIT=dma  # early clock arrival and port hold at BC of its layout
make gates                 # synthesized top: one top-level test, reset from X
make gates-sim GATES_TEST=top_pm_n1  # another test on the last netlist
make equiv                 # routed units proved equal to their RTL
make test-long             # the 1e6-symbol burst at the top level, under Verilator
make test-targets-other    # the statistical targets under Verilator
```

CI runs `bash .ci/run`, which installs its packages and runs two lanes side by
side: `make test` and then `make coverage`, and `make lint`, `make elab`,
`make formal` and `make mutants`. The lanes share the machine's cores
(`nproc`). The checks get a quarter of them (at least one) at a lower priority
and the tests the rest (at least two), and a check that starts after the tests
are done takes every core. Each step prints its wall time and its CPU time.
`make test` runs every test under the simulator and under Verilator, whose
models carry coverage, so `make coverage` reruns only the tests whose data is
missing or stale.

The statistical target measurements are the exception. Each runs in CI under
one simulator, as tagged in its list, and `make test-targets-other` runs it
under the other. These run under the simulator in CI: the acquisition targets
(`acq_detect_target`, `acq_false_alarm_target`, `acq_pm_detect_target`,
`acq_pm_false_alarm_target` and the three `acq_pm_window` tests),
`ldp_fer_target`, `loop_jitter_target`, `loop_ramp_target`,
`loop_pm_jitter_target`, the four `pll_pm_search` points and
`top_pm_snr_target`. `loop_pm_hold_target` and `loop_pm_snr_target` run under
Verilator in CI, because they reach lines of the timing loop that no other
test reaches. The two PM acquisition targets run their 200 trials as four
shards of 50, and a last run judges the target on the sums of the shards'
tallies. A step may fail only if it is named in `dv/known_issues.list`.
`tools/README.rst` says which tool runs each step.

## Results

Each figure below was measured by the make target named with it. The
requirements' targets are unchanged; a missed one is listed in
`dv/known_issues.list`.

| Target | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Sustained throughput | 8 back-to-back two-codeword bursts, 50 Msym/s QPSK, rate 4/5, k = 16,384, no drop | 8 status and 16 frame records in order, all CRC and parity ok, no overrun; last record 5,357 clocks after the last sample | `make test` (`top_throughput`) |
| Sustained throughput at the iteration cap | the same bursts with the decoder at its cap of 25 iterations | payloads that are no codeword: 8 status and 16 frame records in order, every frame with parity and CRC failed after 25 iterations as the model predicts, no overrun; last record 29,402 clocks (69.2 us) after the last sample under the simulator, 29,407 under Verilator, within the 32,697-clock drain margin | `make test` (`top_throughput_cap`) |
| Acquisition detection | at least 95% at Es/N0 -10 dB, P = 1,024 | 200 of 200 under both simulators | `make test` (`acq_detect_target`) |
| Acquisition frequency error | RMS under 0.25 bin | 0.107 bin under the simulator, 0.104 bin under Verilator | `make test` (`acq_detect_target`) |
| False alarms | at most 1% on noise-only windows | 0 of 200 under the simulator, 1 of 200 under Verilator | `make test` (`acq_false_alarm_target`) |
| Carrier loop jitter | within 20% of the linearized prediction at Bn = 0.001, BPSK, 0 dB | 1.023 of the prediction under the simulator, 1.094 under Verilator (seed 11; earlier hand runs of seeds 12 and 13 gave 0.984 to 1.041) | `make test` (`loop_jitter_target`) |
| Doppler ramp | 1e-7 cycles/symbol^2 over 1e6 symbols, no slip | no slip over 1,012,944 measured symbols of a 1,018,944-symbol burst (31 codewords of r12_k16384, BPSK) in the carrier loop harness, under both simulators (RMS phase error 1.098 and 1.100 of the prediction); at the top level the same burst at Es/N0 2 dB, with the residual carrier ramping from 0.0014 to 0.103 cycles per symbol, crossed the whole block under Verilator with no slip, locked, all 31 frames with parity and CRC ok as the model predicts and no overrun, status record read at clock 17,373,961 after 26 minutes on a shared machine | `make test` (`loop_ramp_target`), `make test-long` (`top_burst_1e6_symbols`) |
| PM acquisition | N = 4, P = 1,024, m = 1.2 rad, Es_f/N0 -10 dB: detection at least 95% (a grouping still wrong after the carrier unit's search is a miss), RMS frequency error under 0.25 bin, false alarms at most 1%, 200 trials each | detection 198 of 200 under the simulator and 200 of 200 under Verilator, RMS frequency error 0.107 and 0.110 bin, false alarms 1 of 200 and 0 of 200 (Es_f/N0 = (8/pi^2) sin^2(m) Es/N0 throughout the PM rows) | `make test` (`acq_pm_detect_target`, `acq_pm_false_alarm_target`) |
| PM residual-carrier loop | RMS phase error within 20% of sqrt(Bn T / (cos^2(m) Es/N0)) = 0.059 rad at Bn T = 0.001, Es/N0 0 dB, m = 1.0 rad, N = 8 | 0.934 of the prediction under the simulator, 1.131 under Verilator, over 1,512,192 chips; the NumPy check confirms the prediction and the loop gains | `make test` (`loop_pm_jitter_target`, `theory_pm_loop`) |
| PM subcarrier and carrier hold | 1e5 symbols at Es/N0 0 dB, N = 8, m = 1.0 rad, Doppler ramp 1e-7 cycles/symbol^2, no cycle or chip slip | 100,512 symbols with no cycle or chip slip and lock held under both simulators (RMS phase error 1.062 and 1.068 of the prediction) | `make test` (`loop_pm_hold_target`) |
| PM implementation loss | demapper's payload SNR within 0.5 dB of Es_f/N0 at Es/N0 3 dB, m = 1.2 rad, N = 8 | the status records' payload SNR, averaged as linear ratios over two bursts of 16,384 payload symbols, each one M2M4 block: 1.49 dB under the simulator and 1.78 dB under Verilator against a realized Es_f/N0 of 1.51 and 1.47 dB (1.48 dB set), a loss of 0.02 dB and -0.31 dB; the test itself fails on the preamble SNR checks (and under Verilator on one codeword that neither the model nor the block decodes), because at this point the specified preamble estimate comes out 1.4 dB low on average from the carrier phase error over its window (known issue `top_pm_snr_target`) | `make test` (`top_pm_snr_target`) |
| PM end to end | PM bursts at N = 1, 2, 8 and 16 decode with exact records, interleaved with PSK bursts | top_pm_n1, top_pm_n2, top_pm_n8, top_pm_n16, top_pm_mixed (PM and PSK back to back), top_pm_off_grid, top_pm_chip_slip, top_pm_qpsk_header, top_pm_rx_reset and top_pm_random pass under both simulators, every frame and status record checked against the model | `make test` |
| Decoder | within 0.25 dB of the floating-point decoder at FER 1e-2 (k = 1,024, rate 1/2, 25 iterations) | 0.154 dB | `make test` (`theory_ldpc_fer`, `ldp_fer_target`) |
| Coverage | 90% of lines and branches, and the test plan's cover points | 98.9% of lines and 98.4% of branches with the PM mode; all 81 cover points hit, the PM cover points among them (release: 99.0%, 98.6%, 71 of 73) | `make coverage` |
| Clock | 425 MHz at the slow corner | met in OpenSTA after synthesis of the full design (+463.7 ps); the synthesis path report misses by 15.8 ps on a capture writer path that no change since the release touched, after two attempts (the timing unit's interpolator and loop gain pipelined, which removed its -27.8 ps miss; a capture writer change that moved the miss into the carrier unit, not taken; known issue `synth_cap_writer_path`); at the release's sign-off RTL +474 ps in OpenSTA and +60.7 ps in the path report | `make synth` |
| Layout | every net routed, no router violation, no negative setup or hold slack at WC and BC | with each unit's clock insertion delay in its port delays (`syn/bdg_top.sdc`), every net routed and no router violation in every unit laid out; with their own figures, fe, dma, llr and ldp (at reduced size, `PNR_SMALL=1`) pass with worst setup at WC +774.3, +473.5, +283.1 and +389.0 ps and worst hold at BC +15.5, +18.6, +3.0 and +11.0 ps, and so does cap (+257.7 ps, +20.3 ps); llr passes with its hold repair aimed at 5 ps, after a layout aimed at zero missed hold at BC by 0.2 ps at one pin of a RAM macro inside the unit; the figures are each unit's earliest flip-flop clock pin at its late arrival, and the early arrival at BC lies up to 15.3 ps lower (known issue `pnr_insertion_delay_drift`); with the PM mode, tim, pll, dmp and out pass with the default figure, and so do acq and ctl at reduced sizes (worst setup +354.2 ps at WC, worst hold +9.4 ps at BC); the top was not laid out | `make pnr`, `make pnr-arrival` |
| Netlist checks | routed netlists equal to RTL; synthesized top passes a top-level test and leaves reset from X with known control outputs | the routed llr, fe, cap, dma, ldp and, with the PM mode, tim, pll, dmp, out, acq and ctl of the layouts above proved equal to their RTL; at the release all eleven routed units were proved; with the PM mode the reset check, top_smoke, top_pm_n1, top_pm_qpsk_header and top_pm_mixed pass on the full-size synthesized netlist, the other top-level tests not run on it (release: the reset check and top_smoke) | `make equiv`, `make gates`, `make gates-sim` |
| Formal | the four invariants proved at small sizes | bank ownership and two DMA bus rules proved unbounded; ring replay (windows of two ring laps, release checked against the replay), record order and the tail pointer bounded at 18, 27 and 22 clocks, exact ring reads at 16; all 10 planted faults fail their proofs; 8.2 min in the last clean-clone CI run, alongside `make test` | `make formal` |
| Mutants | 30 one-line faults, each killed, proved equivalent or waived (at most two) | 46 rows, 14 of them drawn over the PM lines: 36 killed, 3 proved equivalent (two by eqy, one by a SymbiYosys miter whose last step to the unit's ports rests on checker assertions, known issue `m045_unit_ports`), 2 waived, 2 do not build, 3 lines gone, none surviving; 18.0 min with four jobs in a clean-clone CI run on a shared machine | `make mutants` |

The acquisition targets take Es/N0 as symbol energy over N0 at the block's
input. Their stimulus is shaped with root-raised-cosine pulses and passed
through the front end's matched filter and halfband, as
`doc/verification_units.rst` describes.
