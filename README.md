# Neenah-PAUT

Neenah-PAUT is a 64-channel phased-array ultrasonic receive beamformer and echo
processor for the acquisition ASIC of a portable 64:128 flaw detector. One
shot fires a transmit law and forms up to four receive beams with dynamic depth
focusing. Each beam is filtered, detected and gated, and leaves as a record on
one AXI4-Stream master and a gate result on another. Firmware drives the block
over AXI4-Lite. The reference flow is ASAP7 at 384 MHz, four clocks per
96 MSPS sample.

```
              +----------+   laws, settings, sweep   +-----------+
 AXI4-Lite -->| npa_regs |-------------------------->|  npa_seq  |<-- trig_i
     irq_o <--|  law mem |<--- knot reads ---+       | shots,    |--> trig_o
              +----------+                   |       | slots     |
                                             |       +-----------+
                                             |        |  |     | descriptors
                                       +-----------+  |  |     +---------------+
                              fire_o <-|  npa_tx   |<-+  |                     |
                                       +-----------+     v slots               |
 ADC strobe,  +-----------+  window +-----------+  +-----------+               |
 NCH words -->| npa_chan  |<--------| npa_dgen  |  |           |               |
 overrange    | DC, gain, | ------> | delays,   |->|  npa_sum  |               |
              | delay RAM |  taps   | aperture  |  | interp,   |               v
              +-----------+         +-----------+  | adder tree|        +-----------+
                                                   +-----------+------->| npa_post  |--> record stream
                                                                        | FIR, IQ,  |
                                                                        | |.|, TCG  |
                                                                        +-----------+
                                                                              |
                                                                        +-----------+
                                                                        | npa_gate  |--> gate stream
                                                                        +-----------+
```

## Features

- `NCH` channels (16 to 128) of DC removal, gain trim and a banked delay RAM
  that reads any four-sample window in one cycle.
- `NBEAM` receive beams per shot with second-order knot segments (eight knots
  per channel), 1/16-sample delays, a 4-tap cubic interpolator, apodization,
  and an aperture that grows from a programmed growth start with a tapered
  edge.
- An aperture-gain stage that divides each beam sample by its weight sum
  through a 129-entry reciprocal table with interpolation, so a growing
  aperture does not skew the echo.
- A 64-tap FIR with symmetric and antisymmetric coefficient pairs for band-pass
  or chirp compression, a Hilbert FIR of constant length in time (63 taps at
  96 MSPS, 127 at 192 MSPS, 31 at 48 MSPS), an exact integer magnitude,
  16-point TCG, RF or envelope output and peak-hold decimation by 1 to 16.
- Four gates per law with follow mode, peak, a three-point fit over a span of
  1, 2, 4 or 8 samples to 1/16 sample, first crossing to 1/16 sample, and gate
  A's four largest maxima in order.
- 256 laws in two banks with a double-buffered sweep configuration, shadowed
  settings applied at a sweep boundary, overrun counting, strobe watchdog and
  software abort.
- A 2,048-beat output FIFO with per-beam closing beats, so every record is
  delivered whole, delivered truncated or counted as lost.

The port and register specification is `doc/interface.rst`. The software
register header is `sw/npa_regs.h`.

## Running

```
make test NCH=64 NBEAM=4
make test NCH=16 NBEAM=1 CLK_PER_SAMPLE=2 ADC_W=14
make lint
make elab
```

`make test` runs the model's self-tests, the unit testbenches of the delay
generator and the aperture-gain stage, every top-level test in the simulator
and in Verilator, every scene through `build/npa_sim` and the SciPy reference
check. `make coverage`, `make formal`, `make mutants` and `make mutant-proofs`
run the sign-off checks, `make synth` synthesizes the block, and `make pnr`
lays out the reduced block and the units, proves the routed netlists equal to
the RTL and runs the gate-level test. `.ci/run` installs what the tests need
and runs all of these but synthesis and layout. The tools behind each step,
and their versions, are listed in `tools/README.rst`.

```
make npa-sim
build/npa_sim --scene sdh_block --laws sector --seed 3 --dump out/
python3 model/laws.py --elements 64 --pitch 0.6 --velocity 5900 --angles -70:70:1 --focus 30 --report
```

## Folders

| Folder | Contents |
|---|---|
| `rtl/` | the design, `rtl/npa.f` lists it |
| `model/` | transaction-level C++ model and `laws.py` |
| `dv/` | top-level testbench, unit testbenches, scene harness, gate-level test, mutants, test inputs |
| `formal/` | proofs and the equivalence miters of the mutants |
| `doc/` | specification, microarchitecture, design review, test plan, layout |
| `syn/` | constraints, macro models and the layout configuration |
| `sw/` | register header |
| `util/` | generators of the interpolator, Hilbert and reciprocal tables |
| `tools/` | tool-specific make include and scripts |

## Measured results

Default build (NCH 64, NBEAM 4, CLK_PER_SAMPLE 4, ADC_W 12, DLY_DEPTH 1024,
NLAW 256) unless the row says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Beamformed RF error against the double-precision model, worst beam | 66 dB below full scale RMS | 100.9 dB | `make test` (scene-test) |
| Gate A time of flight within 1/8 sample of the geometric round trip, 54 point reflectors of 8 to 240 mm and -60 to +60 degrees | 95% of point reflectors | 48 of 54 (88.9%), missed | `make test` (scene-test) |
| The same in the 16-channel corner (192 MSPS, fit span 8) | 95% of point reflectors | 52 of 54 (96.3%) | `make test NCH=16 NBEAM=1 CLK_PER_SAMPLE=2 ADC_W=14` (scene-test) |
| Gate A time of flight against echo level, 6 reflectors at 0, -10, -20, -30, -40 dB | none stated, reported for the design review | 5, 5, 6, 4 and 2 of 6 | `make test` (scene-test, echo_levels) |
| Aperture-gain reciprocal, worst abs(W r(W) - 1) over every W | at most 2^-14 (6.1e-5) | 3.2e-5 | `make test` (unit-norm) |
| Default Hilbert tables, magnitude from 3 MHz to 0.45 of the sample rate, CLK_PER_SAMPLE 2 to 8 | within 1% | within 0.27% | `make test` (scipy-test) |
| Worst aperture-weighted delay error of the fitted knots, 16,384-sample record, F-number 1, 2, 3 | none stated, reported for the design review | 0.157, 0.112, 0.086 samples | `python3 model/laws.py ... --report` |
| Sweep of 256 laws, four beams of 64 channels, two sweeps | no sample lost at T_PRF_MIN | 512 shots at 860 cycles, no loss or overrun | `make test` (t_throughput) |
| Gate result posted after the record's last sample, fit span 8 | 256 cycles | 164 cycles worst | `make test` (t_gate_latency) |
| Output stall without data loss | 2,048 cycles | none lost | `make test` (t_stall) |
| Line and branch coverage of `rtl/` | 90% | 99.5% lines, 99.7% branches, 50 of 53 cover points | `make coverage` |
| Formal proofs (FIFO order, register port, streams, shot timing, record framing through the echo processing) | proved or bounded, stated depth | 4 full proofs, 7 bounded at depths 28 to 128, 5 reach tasks | `make formal` |
| Mutants killed or proved equivalent | 30, at most 2 waived | 20 killed, 8 proved equivalent, 2 waived | `make mutants`, `make mutant-proofs` |
| Synthesis at 384 MHz, slow corner | no negative slack | +15.4 ps by the synthesis layout estimate, 782,342 cells, 153,332 flops, 538 macros | `make synth` |
| Delay RAM macros at DLY_DEPTH 512 | no delay RAM in flops | 128 macros, two per lane, +4.0 ps | `make synth DLY_DEPTH=512` |
| Layout of the reduced block (NCH 16, NBEAM 1, DLY_DEPTH 256, NLAW 32), `npa_post` (NBEAM 4), `npa_dgen` (NCH 64, NBEAM 4) and `npa_sum` (NCH 64) at 2,600 ps | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | all four met; worst +12.8 ps setup (`npa_post`, WC) and +13.8 ps hold (BC) | `make pnr` |
| Routed netlists equal to their RTL | proved | `npa_post`, `npa_dgen` and `npa_sum` proved; the reduced block not decided | `make pnr` (pnr-equiv) |
| Synthesized netlist of the default build, from X through reset and one shot | passes, control outputs known | passes | `make gls` |

`doc/synthesis.rst`, `doc/layout.rst`, `doc/coverage.rst`, `doc/formal.rst`
and `doc/harness.rst` hold the details.

## Known issues

Checks that fail and are kept, missed targets and open weaknesses. The
machine-readable list that the test targets consult is `dv/known_issues.tsv`.

- The gate A time-of-flight target is missed at the default build after two
  attempts: 48 of 54 point reflectors (88.9%). Four points 0.24 to 0.30 mm
  beside the 0 and -30 degree beam axes are 0.13 to 0.33 sample early, which
  is the bias of a delay-and-sum beam off its axis. The points on the -60 and
  +60 degree axes at 15 and 43 mm are 0.16 sample late and 0.15 early, from
  element directivity and the eight-knot delay fit, and a -46 dB point is
  0.13 sample early in noise. The 16-channel corner meets the target
  (52 of 54).
- The time-of-flight figure falls with the echo level: 4 of 6 at -30 dB and
  2 of 6 at -40 dB at the default build, and 2 of 6 at -20 dB in the
  16-channel corner. `t_weak_echo` lands 0.108 to 0.151 sample from its echo
  centre depending on the noise draw, against a limit of 0.125, so the test
  passes on its fixed seed but sits near its limit.
- The fit span resets to 4, which is too short at 192 and 128 MSPS, where an
  echo spans twice as many samples. Firmware sets 8 there (the scenes do).
- Eight knots per law fitted by `model/laws.py` over a 16,384-sample record
  leave a worst aperture-weighted delay error of 0.157 sample at F-number 1
  (0.112 at 2, 0.086 at 3).
- Two mutants are waived: m01 and m19 change a reset value that no output
  shows, and their equivalence proofs do not finish within the limit.
- `t_cover_corners` fails at every build and is listed. It expects a pending
  swap to wait until a held BREADY or RREADY takes the response of a law
  access, while the specification has the swap wait only until the response
  is presented, so the test must follow the specification. Its other parts, a
  strobe burst inside a record and an aperture gain past full scale, pass, but
  a listed failing test adds no coverage data, so `early_strobe_c` and
  `norm_saturate_c` count as unreached. `swap_waits_access_c` is reached by no
  test, because the swap waits only a few cycles for a presented response.
- `t_reg_races` fails in Verilator at the NCH 24 corner, where the shot's echo
  stays below the gate A threshold and the test's own activity check fails.
  Its records and gate results match the model, and the simulator passes.
- CI runs the whole of `make test` at the default build and the 16-channel
  corner only. The other corners (NCH 24 with NBEAM 2, CLK_PER_SAMPLE 2,
  ADC_W 10, DLY_DEPTH 256 and NLAW 32; ADC_W 16 with DLY_DEPTH 4096; NCH 128
  with NBEAM 8 and CLK_PER_SAMPLE 8) run lint and the top-level suite, the last
  in the simulator only, because its Verilator build and run take about
  24 minutes. Their scenes and unit testbenches are not run. At NLAW 32 with
  NBEAM 8, which CI does not build, `t_knots`, `t_taper` and `t_errors` stop
  because their laws do not fit a 16-law bank.
- Before buffering, synthesis reports up to -596 ps, on the output FIFO's tag
  register that fans out to 64 macros, and up to -311 ps on coefficient
  registers. The estimate with layout buffers meets the clock by 15.4 ps. The
  latest path is the DC estimate update, where one shift select fans out to
  every channel lane.
- The output FIFO uses 64 register-file macros. The one-port macro with a
  staging buffer that the plan allows was not built. The RAM wrapper does not
  use fakeregfile_128x64, whose pins the router cannot reach cleanly, so RAMs
  take twice as many fakeregfile_64x64 macros.
- The echo processing uses 92 multipliers against about 50 in the plan,
  because the FIR gained 32 antisymmetric coefficients and the Hilbert FIR
  grew to 16 coefficients.
- With NBEAM 1, a strobe that comes too early puts one beam's slots on
  consecutive cycles, which the two-cycle accumulate of the delay generator
  does not support. The content of such a record is not specified.
- The formal proofs of the register port, the streams, the shot timing and
  record framing are bounded, on models with the datapath replaced by free
  outputs and, for the record framing, a two-entry output FIFO. The gate
  descriptor queue is checked in simulation only.
