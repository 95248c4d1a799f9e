# Neenah-PAUT

Neenah-PAUT is a 64-channel phased-array ultrasonic receive beamformer and echo
processor for the acquisition ASIC of a portable 64:128 flaw detector. One
shot fires a transmit law and forms up to four receive beams with dynamic depth
focusing. Each beam is filtered, detected and gated, and leaves as a record on
one AXI4-Stream master and a gate result on another. Firmware drives the block
over AXI4-Lite. The reference flow is ASAP7 at 384 MHz, four clocks per
96 MSPS sample.

This is release 1.0. Two figures are missed and listed under Known issues:
the time of flight at the default build, and the setup slack of the
`npa_post` unit layout by 8.1 ps, on which `make pnr` fails that unit's check.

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
| Line and branch coverage of `rtl/` | 90% | 99.4% lines, 99.9% branches, 53 of 53 cover points | `make coverage` |
| Formal proofs (FIFO order, register port, streams, shot timing, record framing through the echo processing, gate descriptor queue) | proved or bounded, stated depth | 6 full proofs, 7 bounded at depths 28 to 128, 8 reach tasks | `make formal` |
| Mutants killed or proved equivalent | 30, at most 2 waived | 20 killed, 10 proved equivalent, none waived | `make mutants`, `make mutant-proofs` |
| Synthesis at 384 MHz, slow corner | no negative slack | +72.6 ps by the synthesis layout estimate (built for 97% of the period), 783,062 cells, 153,357 flops, 538 macros | `make synth` |
| Delay RAM macros at DLY_DEPTH 512 | no delay RAM in flops | 128 macros, two per lane, +85.5 ps | `make synth DLY_DEPTH=512` |
| Layout of the reduced block (NCH 16, NBEAM 1, DLY_DEPTH 256, NLAW 32), `npa_post` (NBEAM 4), `npa_dgen` (NCH 64, NBEAM 4) and `npa_sum` (NCH 64) at 2,600 ps | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | every net routed and no DRC violation in all four; the reduced block, `npa_dgen` and `npa_sum` meet timing (worst +168.8 ps setup, +12.5 ps hold); `npa_post` misses setup at WC by 8.1 ps, missed | `make pnr` |
| Routed netlists equal to their RTL | proved | all four proved; the reduced block through a copy whose reset synchronizer flip-flops store their true value | `make pnr` (pnr-equiv) |
| Synthesized netlist of the default build, from X through reset and one shot | passes, control outputs known | passes | `make gls` |

`doc/synthesis.rst`, `doc/layout.rst`, `doc/coverage.rst`, `doc/formal.rst`
and `doc/harness.rst` hold the details.

## Known issues

Checks that fail and are kept, missed targets and open weaknesses. The
machine-readable list that the test targets consult is `dv/known_issues.tsv`.
No test fails at the builds that CI runs, and we know of no data corruption or
hang.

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
  16-channel corner.
- The three-point fit is biased where its span is wide against the echo. On
  the sigma-4 envelope of `t_weak_echo` the reset span of 4 lands up to
  0.128 sample from the echo centre before any noise (11 seeds, 88 echoes:
  mean 0.052, 95th percentile 0.097). The test now sets a span of 2, as the
  specification advises firmware to do for such echoes.
- The fit span resets to 4, which is too short at 192 and 128 MSPS, where an
  echo spans twice as many samples. Firmware sets 8 there (the scenes do).
- Eight knots per law fitted by `model/laws.py` over a 16,384-sample record
  leave a worst aperture-weighted delay error of 0.157 sample at F-number 1
  (0.112 at 2, 0.086 at 3).
- CI runs the whole of `make test` at the default build and the 16-channel
  corner only. The other corners (NCH 24 with NBEAM 2, CLK_PER_SAMPLE 2,
  ADC_W 10, DLY_DEPTH 256 and NLAW 32; ADC_W 16 with DLY_DEPTH 4096; NCH 128
  with NBEAM 8 and CLK_PER_SAMPLE 8) run lint and the top-level suite, the last
  in the simulator only, because its Verilator build and run take about
  24 minutes. Their scenes and unit testbenches are not run. NLAW 32 with
  NBEAM 8 is not built by CI. There the tests that stopped on a 16-law bank
  (`t_knots`, `t_errors`, `t_decim_len`, `t_hilbert`, `t_fir_bandpass`,
  `t_fit_span`, `t_gates_edges`) now fit it and pass in the simulator, but the
  whole suite was last run there before those changes.
- Synthesis builds the whole block for 97% of the period, because with the
  aim at the full period its verdict swung between +15 ps and -120 ps across
  small RTL changes. The latest paths are single adder levels of the FIR and
  the Hilbert FIR. Before buffering, synthesis reports up to -351 ps, on the
  output FIFO's tag register that fans out to 64 macros, and about -300 ps on
  coefficient registers; layout buffers those nets.
- The layout of `npa_post` at its default widths misses setup at WC by
  8.1 ps, from the Hilbert coefficient input into a Hilbert product, after
  three attempts in this release (the others, with the coefficients
  registered at the head of the unit, missed by 69.8 and 129.9 ps elsewhere in
  the unit). The reduced block, which contains `npa_post` at NBEAM 1, meets
  timing with +177.8 ps. `doc/layout.rst` has the attempts.
- The equivalence checks take an x of the RTL as a value left open. The RTL
  gives x only where a case matches no item or a read can pass the end of an
  array that no operation reaches (`rtl/lib/npa_fifo.sv` at a depth that is
  not a power of two, `rtl/lib/npa_ram_1rw.sv` with one row of macros, and
  per-beam arrays at NBEAM 1). What a netlist does there is not checked.
- The output FIFO uses 64 register-file macros. The one-port macro with a
  staging buffer that the plan allows was not built. The RAM wrapper does not
  use fakeregfile_128x64, whose pins the router cannot reach cleanly, so RAMs
  take twice as many fakeregfile_64x64 macros.
- The echo processing uses 92 multipliers against about 50 in the plan,
  because the FIR gained 32 antisymmetric coefficients and the Hilbert FIR
  grew to 16 coefficients.
- With NBEAM 1, a strobe that comes too early puts one beam's slots on
  consecutive cycles, which the two-cycle accumulate of the delay generator
  does not support. The specification leaves the content of such a record
  open (ERR.STROBE is set and framing is kept).
- `ARREADY` depends on `AWVALID` and `WVALID` within the cycle, so that a
  write is served ahead of a read that waits with it. AXI4-Lite allows this
  and the specification states it, but an integrator sees a path from input
  to output ports.
- ERR.TX_CUT counts two cycles after the fire strobe and CNT_SHOTS one cycle
  after it, and STATUS.POSITION moves four cycles after the accepted trigger.
  The specification states these cycles. `t_event_timing` does not check
  `CNT_GATE_DROP`, whose cycle the specification gives only relative to the
  gate FIFO write.
- The formal proofs of the register port, the streams, the shot timing and
  record framing are bounded, on models with the datapath replaced by free
  outputs and, for the record framing, a two-entry output FIFO. The gate
  descriptor queue is proved for records of up to 16 samples and at the
  result buffers, not at the gate stream.
