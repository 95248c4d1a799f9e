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
  per channel), 1/16-sample delays, a 4-tap cubic interpolator, a growing
  aperture with a tapered edge, and apodization.
- A 64-tap FIR with symmetric and antisymmetric coefficient pairs for band-pass
  or chirp compression, a 31-tap Hilbert FIR, an exact integer magnitude,
  16-point TCG, RF or envelope output and peak-hold decimation by 1 to 16.
- Four gates per law with follow mode, peak, three-point fit to 1/16 sample,
  first crossing to 1/16 sample, and gate A's four largest maxima in order.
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

`make test` runs the model's self-tests, the delay generator's unit
testbench, every top-level test in the simulator and in Verilator, every scene
through `build/npa_sim` and the SciPy reference check. `make coverage`,
`make formal`, `make mutants` and `make mutant-proofs` run the sign-off checks,
and `make synth` synthesizes the block. `.ci/run` installs what the tests need
and runs all of these but synthesis. The tools behind each step, and their
versions, are listed in `tools/README.rst`.

```
make npa-sim
build/npa_sim --scene sdh_block --laws sector --seed 3 --dump out/
python3 model/laws.py --elements 64 --pitch 0.6 --velocity 5900 --angles -70:70:1 --focus 30 --report
```

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, `rtl/npa.f` lists it |
| `model/` | transaction-level C++ model and `laws.py` |
| `dv/` | top-level testbench, unit testbench, mutants, test inputs |
| `doc/` | specification, microarchitecture, design review, test plan |
| `syn/` | constraints and macro models |
| `sw/` | register header |
| `util/` | generator of the interpolator coefficient table |
| `tools/` | tool-specific make include and scripts |

## Measured results

Default build (NCH 64, NBEAM 4, CLK_PER_SAMPLE 4, ADC_W 12, DLY_DEPTH 1024,
NLAW 256) unless the row says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Beamformed RF error against the double-precision model, worst beam | 66 dB below full scale RMS | 100.9 dB | `make test` (scene-test) |
| Gate A time of flight within 1/8 sample of the geometric round trip | 95% of point reflectors | 15 of 16 (93.8%), missed | `make test` (scene-test) |
| Worst aperture-weighted delay error of the fitted knots, 16,384-sample record, F-number 1, 2, 3 | none stated, reported for the design review | 0.166, 0.136, 0.112 samples | `python3 model/laws.py ... --report` |
| Sweep of 256 laws, four beams of 64 channels, two sweeps | no sample lost at T_PRF_MIN | 512 shots at 732 cycles, no loss or overrun | `make test` (t_throughput) |
| Gate result posted after the record's last sample | 256 cycles | 149 cycles worst | `make test` (t_gate_latency) |
| Output stall without data loss | 2,048 cycles | none lost | `make test` (t_stall) |
| Line and branch coverage of `rtl/` | 90% | 99.1% lines, 99.8% branches | `make coverage` |
| Formal proofs (FIFO order, register port, streams, shot timing) | proved or bounded, stated depth | 4 full proofs, 5 bounded at depth 40 or 128 | `make formal` |
| Mutants killed or proved equivalent | 30, at most 2 waived | 20 killed, 2 proved equivalent, 8 listed as known issues | `make mutants`, `make mutant-proofs` |
| Synthesis at 384 MHz, slow corner | no negative slack | +2.8 ps by the synthesis layout estimate, 757,706 cells, 144,084 flops, 374 macros | `make synth` |
| Delay RAM macros at DLY_DEPTH 512 | no delay RAM in flops | 128 macros, two per lane | `make synth DLY_DEPTH=512` |

`doc/synthesis.rst` and `doc/coverage.rst` hold the details. Place and
route, equivalence of the routed netlist and gate-level simulation have not
been run.

## Known issues

Checks that fail and are kept, missed targets and open weaknesses. The
machine-readable list that the test targets consult is `dv/known_issues.tsv`.

- The gate A time-of-flight target is missed: 15 of 16 point reflectors at
  the default build and 12 of 16 in the 16-channel corner. The dynamic
  aperture grows inside an echo and skews it, and near the surface the
  focusing curvature changes inside the pulse. In the corner, at 192 MSPS, the
  deep scene's 400 mm point also lies past the longest record.
- The 31-tap Hilbert FIR is too short for an accurate envelope below about
  8 MHz at 96 MSPS. Fits on 5 MHz Gaussian echoes land up to 1.46 samples off
  in the model and the design alike. A longer Hilbert FIR is the planned fix.
- Eight knots per law fitted by `model/laws.py` over a 16,384-sample record
  starting 100 samples after the fire leave a worst aperture-weighted delay
  error of 0.166 sample at F-number 1 (0.136 at 2, 0.112 at 3). The aperture
  grows from record sample 0, so a record that starts before the echo of the
  array origin cannot honour the F-number near the surface.
- Top-level tests at the corner NCH 24, NBEAM 2, CLK_PER_SAMPLE 2, ADC_W 10,
  DLY_DEPTH 256, NLAW 32 fail in five tests (`t_swap_trigger`, `t_errors`,
  `t_weak_echo`, `t_knots`, `t_taper`). The failures seen are law numbers at or
  above NLAW in the tests and a weak echo below the 10-bit ADC's noise, and
  none so far is a mismatch with the model. That corner is linted in CI but
  its tests are not run.
- `t_axi_corners` fails: it expects a law write whose address came before a
  swap boundary and whose data came after it to be checked against the old
  configuration. The specification now says a write is served once both have
  been taken, which is what the design does. The test and the model must follow.
- Eight mutants survive with no test or finished equivalence proof. They look
  equivalent by reading (reset values masked by other state, dead defaults, a
  clamp that gives the same value), but the miters of the units with large
  memories do not build or decide within four minutes. No waiver is used.
- Cover points not yet reached by any test are listed in `dv/known_issues.tsv`.
- Before buffering, synthesis reports up to -273 ps on coefficient and gain
  registers that fan out to 20 to 30 loads. The estimate with layout buffers
  meets the clock with 2.8 ps to spare.
- The output FIFO uses 32 register-file macros. The one-port macro with a
  staging buffer that the plan allows was not built.
- The echo processing uses about 80 multipliers against about 50 in the
  plan, because the FIR gained 32 antisymmetric coefficients.
- The parameter corners other than the default and the 16-channel corner are
  linted in CI but not simulated.
- The formal proofs of the register port, the streams and the shot timing
  are bounded (depth 40 and 128) on a top level with the datapath replaced by
  free outputs. Record framing inside the echo processing and the descriptor
  queues have no proof yet.
