# Budgie-BDM

Budgie-BDM is a burst demodulator and LDPC decoder for deep-space ground
receivers, written in SystemVerilog. It takes 16-bit I/Q samples from a
digital downconverter on AXI4-Stream at up to 200 Msps, finds scheduled BPSK
and QPSK bursts by an FFT search over a known preamble, tracks symbol timing
and carrier, decodes accumulate-repeat-jagged-accumulate LDPC codewords with a
64-lane layered decoder, and writes frame and status records into two host
rings over AXI4. Everything runs on one 425 MHz clock.

This is release 1.0 with two features added since, each chosen per burst by
the receive profile: residual-carrier PCM/PM reception with subcarrier
tracking, and full-spectrum combining of two antennas on a second sample
port.
The results below come from runs of the present RTL. Each unit's layout ran
on the commit that the sign-off page names for it, whose RTL of that unit is
the present one, apart from the RAM wrappers' one-hot row select option,
which only the LLR unit turns on. `dv/known_issues.list` lists the open
faults, verification gaps and design notes, and the document Sign-off checks
says what was run for sign-off and what was not.

```
                +------------+        +------+        +----------+
s_axis_iq   --->| cmb input  |------->| fe_a |------->| cmb back |---> cap
s_axis_iq_b --->| side: lines|------->| fe_b |------->| end: sum |
                | Farrow,    |        +------+        | loops,   |---> out (combiner words)
                | rotator    |<-----------------------| lock     |
                +------------+    loop corrections    +----------+

            +----+   +-----+  replay  +-----+   +-----+   +-----+   +-----+   +-----+   +-----+   +-----+
two ports ->|cmb,|-->| cap |--------->| tim |-->| pll |-->| dmp |-->| llr |<->| ldp |-->| out |-->| dma |--> m_axi
            | fe |   +-----+          +-----+   +-----+   +-----+   +-----+   +-----+   +-----+   +-----+
            +----+    |  ^                        ^  |       |  |      three LLR banks
              |       v  |                        +--+       |  +-- burst done --> cap
              |      +-----+                   header result |
s_axil ---->+-----+  | acq |                                 +-- modcod lookup --> ctl
pps ------->| ctl |  +-----+
irq <-------+-----+  registers, schedule, time counter, modcod and code tables, combiner settings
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
  as the subcarrier loop, residual-carrier tracking on the carrier arm with
  its half turn decided from the carrier arm, and a chip-grouping search over
  the preamble and at every unique word
- Full-spectrum combining of two antennas: a second AXI4-Stream port with
  mark bits on both ports, 16,384-sample delay lines that absorb port skew
  and the geometric delay, cubic Farrow fractional delay and fringe rotation
  of antenna B ahead of a second front end, delay and fringe models from the
  time counter with correlating loops (frequency detector, second-order phase
  loop, normalized early-late delay loop), a lock test on magnitude and
  phase, and a per-window source of A, B or the weighted sum with fallback
  to A, reported in an 80-byte status record

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, file lists `*.f` (`rtl/bdg_top.f` is the design) |
| `dv/` | testbenches, reference model, test lists, `dv/tests/cases` and `dv/tests/fixtures` |
| `doc/` | the interface specification, architecture, codes, verification, design review |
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
make code-fer              # floating-point FER of the shipped r12_k16384 code
make test-targets-other    # the statistical targets under the simulator not used in CI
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
`loop_pm_jitter_target`, the four `pll_pm_search` points,
`top_pm_snr_target`, `top_pm_pre_snr_model` and the combining targets
(`cmb_gain_equal_target`, `cmb_gain_6db_target`, `cmb_jitter_target`,
`cmb_acq_target`, `cmb_low_rate_target`, `cmb_tracking_target`). `loop_pm_hold_target` and `loop_pm_snr_target` run under
Verilator in CI, because they reach lines of the timing loop that no other
test reaches. The two PM acquisition targets run their 200 trials as four
shards of 50, and a last run judges the target on the sums of the shards'
tallies. A step may fail only if it is named in `dv/known_issues.list`. A test
may fail only under the simulator that its line there names
(`top_cmb_two_rates[sim]`), or under both where the line names none.
`tools/README.rst` says which tool runs each step.

On a clean clone of `5e6d371` with an empty home folder, on eight cores with
nothing else running, `bash .ci/run` passed in 1,403 s (23.4 min) and used
178.4 CPU-minutes in its steps: test 1,369 s and 136.7 CPU-minutes (611 runs
passed, none failed, 4 failed as listed; 44.2 of the CPU-minutes in 27
Verilator builds), then coverage 21 s, in one lane; lint 26 s, elab 1 s,
formal 1,079 s (29.0 CPU-minutes) and mutants 294 s (11.8 CPU-minutes) in the
other. This is within 30 minutes but over the CI budget of 150 CPU-minutes
(known issue `ci_budget_combining`).
`make test-targets-other` on `c890d2d` ran the other simulator's 27 runs in
1,259 s and 54.5 CPU-minutes with three jobs, all passing. It was not run
for the combining targets.

## Results

Each figure was measured by the make target named with it, under the
simulator and Verilator where two figures are given. The requirements'
targets are unchanged, and a missed one is listed in `dv/known_issues.list`.
The section "Results in detail" of the document Sign-off checks gives the
conditions and history of each row.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Sustained throughput | 8 back-to-back two-codeword bursts, 50 Msym/s QPSK, rate 4/5, k = 16,384, no drop | every record in order, CRC and parity ok, no overrun | `make test` (`top_throughput`) |
| Throughput at the iteration cap | the same bursts, decoder at 25 iterations | every record in order, no overrun, last record 29,402 clocks after the last sample (margin 32,697) | `make test` (`top_throughput_cap`) |
| Acquisition detection | at least 95% at Es/N0 -10 dB, P = 1,024 | 200 and 200 of 200 | `make test`, `make test-targets-other` (`acq_detect_target`) |
| Acquisition frequency error | RMS under 0.25 bin | 0.107 and 0.104 bin | `make test`, `make test-targets-other` (`acq_detect_target`) |
| False alarms | at most 1% on noise-only windows | 0 and 1 of 200 | `make test`, `make test-targets-other` (`acq_false_alarm_target`) |
| Carrier loop jitter | within 20% of the prediction, Bn = 0.001, BPSK, 0 dB | 1.023 and 1.094 of the prediction | `make test`, `make test-targets-other` (`loop_jitter_target`) |
| Doppler ramp | 1e-7 cycles/symbol^2 over 1e6 symbols, no slip | no slip over 1,012,944 symbols | `make test`, `make test-targets-other` (`loop_ramp_target`) |
| Doppler ramp, whole block | the same burst through the block | no slip, locked, all 31 frames with parity and CRC ok at Es/N0 0 dB (seed 31, Verilator) | `make test-long` (`top_burst_1e6_symbols`) |
| PM acquisition | N = 4, P = 1,024, m = 1.2 rad, Es_f/N0 -10 dB: detection at least 95%, RMS error under 0.25 bin, false alarms at most 1% | 196 and 197 of 200, 0.109 and 0.102 bin, 0 and 0 of 200 | `make test`, `make test-targets-other` (`acq_pm_detect_target`, `acq_pm_false_alarm_target`) |
| PM residual-carrier loop | within 20% of 0.059 rad at Bn T = 0.001, Es/N0 0 dB, m = 1.0 rad, N = 8 | 0.938 and 1.120 of the prediction | `make test`, `make test-targets-other` (`loop_pm_jitter_target`) |
| PM subcarrier and carrier hold | 1e5 symbols, Es/N0 0 dB, N = 8, ramp 1e-7 cycles/symbol^2, no slip | no cycle or chip slip, lock held | `make test`, `make test-targets-other` (`loop_pm_hold_target`) |
| PM implementation loss | payload SNR within 0.5 dB of Es_f/N0 at Es/N0 3 dB, m = 1.2 rad, N = 8 | 0.02 and -0.31 dB, every codeword decoded | `make test`, `make test-targets-other` (`top_pm_snr_target`) |
| PM preamble estimate | mean bias within 0.5 dB at the same point; a 0.3-bin seed error decodes what the true phase decodes | -0.27 and -0.38 dB over 24 bursts (spread 0.37 and 0.41 dB); 12 of 12 codewords | `make test` (`loop_pm_pre_snr_target`, `loop_pm_seed_error`) |
| PM end to end | N = 1, 2, 8 and 16 with exact records, interleaved with PSK | ten `top_pm_*` tests and the PM truncation and window-rule tests pass | `make test` |
| Combining gain | two branches at Es/N0 -3 dB each, combiner locked: payload SNR within 0.5 dB of the sum; branches 6 dB apart with weights by the rule: within 0.5 dB of the optimum | worst -0.18 dB over 3 draws; worst -0.31 dB over 2 draws (SNR measured on the combined stream) | `make test` (`cmb_gain_equal_target`, `cmb_gain_6db_target`) |
| Combiner loop jitter | RMS phase error within 20% of the linear prediction (NumPy) | 1.014 of the prediction (0.0313 against 0.0309 cycles) | `make test` (`cmb_jitter_target`) |
| Acquisition on the sum | P = 1,024, -13 dB per branch: detection at least 95%, RMS error under 0.25 bin, false alarms at most 1%, 200 trials each | 200 of 200, 0.096 bin, 0 of 200 | `make test` (`cmb_acq_target`) |
| Combining at low rate | 10 ksym/s with a 2 Hz fringe-rate error: locks and meets the combining gain | locked after 25 blocks, -0.05 dB (same per-sample dynamics at a faster clock) | `make test` (`cmb_low_rate_target`) |
| Combiner tracking | tau crossing zero at the largest delay rate and a changing fringe rate over 1e5 symbols, no slip | worst 10% segment -0.37 dB, no slip | `make test` (`cmb_tracking_target`) |
| Combining end to end | A, B and combined bursts interleaved at two rates, PM included, exact records; enable and disable in a window; resets; alignment errors; noise-only B and relock; both ports at 200 Msps | the `top_cmb_*` tests pass, except the 50 to 1 Msym/s case on the bursts the simulator draws (known issue `top_cmb_two_rates`) | `make test` |
| Decoder | within 0.25 dB of the floating-point decoder at FER 1e-2, k = 1,024, rate 1/2 | 0.154 dB | `make test` (`theory_ldpc_fer`, `ldp_fer_target`) |
| Coverage | 90% of lines and branches, the test plan's cover points | 99.2% of lines, 98.8% of branches (the combiner 99.0% and 98.8%), 89 of 89 cover points | `make coverage` |
| Clock | 425 MHz at the slow corner | OpenSTA +364.3 ps; synthesis path report -85.4 ps on 38 endpoints, all but one in the combiner, -34.7 ps at best after two attempts (known issue `synth_full_path_report`) | `make synth` |
| Layout | every net routed, no violation, no negative setup or hold slack at WC and BC | under port budgets that add up to the period, every unit passes but two, each missed after two attempts: `cap` (setup at WC -3.1 ps and hold at BC -1.6 ps at best, known issues `pnr_cap_job_desc_setup` and `pnr_cap_hold_outputs`) and `llr` (setup at WC -285.2 ps on its bank read data, `pnr_llr_setup_outputs`); `cmb`, `ctl`, `acq` and `ldp` at reduced size; the top not laid out | `make pnr`, `make pnr-arrival` |
| Netlist checks | routed netlists equal to RTL; synthesized top passes a test and leaves reset from X | every unit's latest layout proved equal to its RTL; reset check (640 checks), `top_smoke` (81 checks) and the AGC and midpoint tests `top_fe_agc_floor`, `top_fe_agc_restart` and `top_tim_midpoint_three` on this RTL's synthesized netlist | `make equiv`, `make gates`, `make gates-sim` |
| Formal | the invariants proved at small sizes | proved, three unbounded and the rest bounded at 16 to 27 clocks, and the combiner's delay line (every A read and four-tap B read served from written words) unbounded at a 16-sample line; all 12 planted faults caught | `make formal` |
| Mutants | 30 one-line faults, each killed, proved equivalent or waived (at most two), about one row per 100 new lines of logic for each feature | 66 rows: 53 killed, 3 proved equivalent, 2 waived, 2 not building and 6 with their line gone, none surviving (rows 1 to 64 in 4.1 min with two jobs, rows 65 and 66 in 0.2 min each, on the RTL of `b261f42`) | `make mutants` |

The acquisition targets take Es/N0 as symbol energy over N0 at the block's
input, with root-raised-cosine pulses through the front end's matched filter
and halfband, as the document Unit testbenches for acquisition, the
decoder and the front end describes. The PM rows use
Es_f/N0 = (8/pi^2) sin^2(m) Es/N0.
