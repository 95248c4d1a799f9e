# Neenah-PAUT

Neenah-PAUT holds two blocks for the acquisition ASIC of a portable 64:128
phased-array flaw detector, each with its own top level, specification, model
and tests. They share the clock, the reset rules, the ADC port format and the
support library.

- The receive beamformer (`npa_top`) is a 64-channel phased-array beamformer
  and echo processor. One shot fires a transmit law and forms up to four
  receive beams with dynamic depth focusing. Each beam is filtered, detected
  and gated, and leaves as a record on one AXI4-Stream master and a gate result
  on another.
- The TFM imaging engine (`npa_tfm_top`) fires the array one element at a time
  (full matrix capture) and forms a total-focusing image on a pixel grid, which
  leaves on an AXI4-Stream master (see TFM imaging engine below).

Firmware drives each block over its own AXI4-Lite slave. The reference flow is
ASAP7 at 384 MHz, four clocks per 96 MSPS sample.

The beamformer is at release 1.0. Its gate A time-of-flight target is missed
at both CI builds and listed under Known issues, with the exact delay-and-sum
reference's own figure beside it. The TFM engine is complete in RTL and tested
at its top level, but it has not been laid out.

## Beamformer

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

Features:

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

### Running the beamformer

```
make test NCH=64 NBEAM=4
make test NCH=16 NBEAM=1 CLK_PER_SAMPLE=2 ADC_W=14
make lint
make elab
```

`make test` runs the model's self-tests, the unit testbenches of the delay
generator and the aperture-gain stage, every top-level test in the simulator
and in Verilator, every scene through `build/npa_sim` with the exact
delay-and-sum reference and its unit test, and the SciPy reference check. `make coverage`, `make formal`, `make mutants` and `make mutant-proofs`
run the sign-off checks, `make synth` synthesizes the block, and `make pnr`
lays out the reduced block and the units, proves the routed netlists equal to
the RTL and runs the gate-level test. `BLOCK=beamformer` is the default of every
make call. `.ci/run` installs what the tests need and runs all of these for both
blocks but synthesis and layout. The tools behind each step, and their
versions, are listed in `tools/README.rst`.

```
make npa-sim
build/npa_sim --scene sdh_block --laws sector --seed 3 --dump out/
python3 model/laws.py --elements 64 --pitch 0.6 --velocity 5900 --angles -70:70:1 --focus 30 --report
```

## TFM imaging engine

`npa_tfm_top` is a full-matrix-capture, total-focusing imaging engine, usable
without the beamformer. A frame fires a list of elements one at a time. For
each transmit the engine captures the analytic A-scan of every channel, then
forms one pixel per cycle over a rectangular grid in the plane of the array,
each the weighted sum over the receive elements inside the aperture of the
interpolated analytic samples at the pixel's round-trip delay. The image
memory sums the transmits, and during the last transmit every finished pixel
goes on to an exact magnitude and leaves on a 64-bit AXI4-Stream, four 16-bit
pixels a beat. Firmware drives it over its own AXI4-Lite map.

```
 ADC strobe,  +--------------+  window  +-----------+     +-------------+     +-----------+
 NCH words -->| capture      |--------->| sum       |---->| accum       |---->| out       |--> image stream
 overrange    | DC, gain,    |          | interp,   |     | image RAM,  |     | |.|, shift|
              | Hilbert, RAM |<--+      | weights,  |     | read, add,  |     | FIFO,     |
              +--------------+   |      | two trees |     | write       |     | closing   |
                      ^          |      +-----------+     +-------------+     +-----------+
                      |          | k, zero flags  ^ phase, active                   | room
                      |       +--------------------+                               |
                      |       | dgen: recurrences, |<------------------------------+
                      |       | two sqrt pipes,    |
                      |       | delay banks        |
                      |       +--------------------+
 AXI4-Lite -->+--------------+   shots   +-----------+
     irq_o <--| tfm_regs     |---------->| tfm_seq   |--> fire_o, trig_o
              +--------------+           +-----------+<-- trig_i
```

Features:

- `NCH` channels (16 to 128) of the beamformer's DC removal and gain trim,
  a 63-tap Hilbert FIR of 16 programmable coefficients on
  ceil(16 / CLK_PER_SAMPLE) multipliers a lane, and an A-scan RAM of
  `ASCAN_DEPTH` (512 to 4,096) analytic samples in two parity banks.
- Exact delays: lattice squares by integer recurrences, two exact square-root
  pipelines, delay banks tapped at M r for an element pitch of M = 1, 2 or 4
  columns, one rounding to 1/16 sample, an F-number aperture for transmit and
  receive, and per-sample zero flags at both ends of the capture.
- Linear interpolation of I and Q, 10-bit receive and transmit weights, image
  sums of 16 + 2 log2(NCH) bits that no setting can overflow, in one-port
  macros on a fixed read and write schedule.
- A 512-beat output FIFO with an issue credit, so a stall of any length loses
  no pixel, and a closing slot, so a frame cut short is closed with a
  truncated beat or dropped and counted.
- Internal timer or external trigger, single or continuous frames, a transmit
  list, overrun counting with the transmit position kept, a strobe watchdog
  from the accepted trigger to the end of capture, software abort, and
  shadowed settings committed between frames after a grid check.

The specification is `doc/tfm_interface.rst` and the register header
`sw/npa_tfm_regs.h`. `model/tfm_grid.py` turns a grid in millimetres into
register values.

```
make test BLOCK=tfm
make test BLOCK=tfm NCH=16 CLK_PER_SAMPLE=2 ADC_W=14 ASCAN_DEPTH=512 NPIX_MAX=4096
make tfm-sim BLOCK=tfm
build/npa_tfm_sim --scene tfm_long_under --seed 5 --dump out/
```

`make test BLOCK=tfm` runs the model's self-tests, the unit testbench of the
delay generator, every top-level test in the simulator and in Verilator, and
every TFM scene through `build/npa_tfm_sim` with the double-precision and SciPy
references. `make lint`, `elab`, `coverage`, `formal`, `mutants`,
`mutant-proofs` and `synth` take `BLOCK=tfm` too.

## Folders

| Folder | Contents |
|---|---|
| `rtl/` | the beamformer, `rtl/npa.f` lists it; the TFM engine in `rtl/tfm/`, `rtl/npa_tfm.f` lists it with the shared modules |
| `model/` | transaction-level C++ models (the TFM engine's in `model/tfm/`), `laws.py` and `tfm_grid.py` |
| `dv/` | top-level testbench, unit testbenches, scene harness, gate-level test, mutants, test inputs |
| `formal/` | proofs and the equivalence miters of the mutants |
| `doc/` | specification, microarchitecture, design review, test plan, layout, and the same for the TFM engine (`tfm_*.rst`) |
| `syn/` | constraints, macro models and the layout configuration |
| `sw/` | register headers |
| `util/` | generators of the interpolator, Hilbert and reciprocal tables |
| `tools/` | tool-specific make include and scripts |

## Measured results

### Beamformer

Default build (NCH 64, NBEAM 4, CLK_PER_SAMPLE 4, ADC_W 12, DLY_DEPTH 1024,
NLAW 256) unless the row says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Beamformed RF error against the double-precision model, worst beam | 66 dB below full scale RMS | 100.9 dB | `make test` (scene-test) |
| Gate A time of flight within 1/8 sample of the geometric round trip, 54 point reflectors of 8 to 240 mm and -60 to +60 degrees | 95% of point reflectors | 50 of 54 (92.6%), missed; the exact delay-and-sum reference also 50 of 54 | `make test` (scene-test) |
| The same in the 16-channel corner (192 MSPS, fit span 8) | 95% of point reflectors | 51 of 54 (94.4%), missed; the exact delay-and-sum reference also 51 of 54 | `make test NCH=16 NBEAM=1 CLK_PER_SAMPLE=2 ADC_W=14` (scene-test) |
| Exact delay-and-sum reference, one point on the axis at the transmit focus, against the geometric round trip | within 1/64 sample | within 0.0066 sample | `make test` (das-test) |
| Gate A time of flight against echo level, 6 reflectors at 0, -10, -20, -30, -40 dB | none stated, reported for the design review | 5, 5, 3, 2 and 2 of 6; 6, 6, 2, 1 and 0 of 6 in the 16-channel corner | `make test` (scene-test, echo_levels) |
| Aperture-gain reciprocal, worst abs(W r(W) - 1) over every W | at most 2^-14 (6.1e-5) | 3.2e-5 | `make test` (unit-norm) |
| Default Hilbert tables, magnitude from 3 MHz to 0.45 of the sample rate, CLK_PER_SAMPLE 2 to 8 | within 1% | within 0.27% | `make test` (scipy-test) |
| Worst aperture-weighted delay error of the fitted knots, 16,384-sample record, F-number 1, 2, 3 | none stated, reported for the design review | 0.157, 0.112, 0.086 samples | `python3 model/laws.py ... --report` |
| Sweep of 256 laws, four beams of 64 channels, two sweeps | no sample lost at T_PRF_MIN | 512 shots at 860 cycles, no loss or overrun | `make test` (t_throughput) |
| Gate result posted after the record's last sample, fit span 8 | 256 cycles | 166 cycles worst | `make test` (t_gate_latency) |
| Output stall without data loss | 2,048 cycles | none lost | `make test` (t_stall) |
| Line and branch coverage of `rtl/npa.f` | 90% | 99.4% lines, 99.6% branches, 55 of 55 cover points | `make coverage` |
| Formal proofs (FIFO order, register port, streams, shot timing, record framing through the echo processing, gate descriptor queue) | proved or bounded, stated depth | 6 full proofs, 7 bounded at depths 28 to 128, 8 reach tasks | `make formal` |
| Mutants killed or proved equivalent | 30, at most 2 waived | 20 killed, 10 proved equivalent, none waived | `make mutants`, `make mutant-proofs` |
| Synthesis at 384 MHz, slow corner | no negative slack | +78.8 ps by the synthesis layout estimate (built for 97% of the period), 810,263 cells, 159,748 flops, 538 macros | `make synth` |
| Delay RAM macros at DLY_DEPTH 512 | no delay RAM in flops | 128 macros, two per lane, +85.5 ps (measured before the filter products were split) | `make synth DLY_DEPTH=512` |
| Layout of the reduced block (NCH 16, NBEAM 1, DLY_DEPTH 256, NLAW 32), `npa_post` (NBEAM 4), `npa_dgen` (NCH 64, NBEAM 4) and `npa_sum` (NCH 64) at 2,600 ps | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | every net routed, no DRC violation, setup and hold met at WC and BC in all four; worst +168.8 ps setup (`npa_dgen`), +13.8 ps hold (`npa_sum`, BC); `npa_post` +190.7 ps | `make pnr` |
| Routed netlists equal to their RTL | proved | `npa_post`, `npa_dgen` and `npa_sum` proved with every x required to agree; the reduced block on this RTL not proved (stopped after 1,560 s without an answer) | `make pnr` (pnr-equiv) |
| Synthesized netlist of the default build, from X through reset and one shot | passes, control outputs known | passed before the filter products were split, not run since; the same test on the RTL passes (32,477 cycles) | `make gls`, `make gls-rtl` |

### TFM engine

Default build (NCH 64, CLK_PER_SAMPLE 4, ADC_W 12, ASCAN_DEPTH 2048,
NPIX_MAX 65536) unless the row says otherwise. The corner is NCH 16,
CLK_PER_SAMPLE 2, ADC_W 14, ASCAN_DEPTH 512, NPIX_MAX 4096.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Image error against a double-precision TFM of the same algorithm, worst of 8 scenes | 66 dB below full scale RMS | 91.7 dB; 93.0 dB in the corner | `make test BLOCK=tfm` (tfm-scene-test) |
| Image error against a double-precision TFM with `scipy.signal.hilbert` | none stated, for information | 76.4 dB worst | `make test BLOCK=tfm` (tfm-scene-test) |
| Location: the largest pixel within two pixels of a point reflector is the one nearest to it, 66 point reflectors in 8 scenes, 48 of them from 5 to 60 mm under and beside the array at 5,900 and 3,240 m/s | 95% of point reflectors | 65 of 66 (98.5%); 18 of 18 in the corner | `make test BLOCK=tfm` (tfm-scene-test) |
| Image stream against the C++ model, every beat of every frame | bit for bit | equal in every test and scene at both builds | `make test BLOCK=tfm` |
| Read position of every pair against double-precision geometry | within 1/32 + 1/128 = 0.0391 sample | 0.0322 sample worst, 637,056 pairs at the default build, 566,656 on small grids | `make test BLOCK=tfm` (unit-tfm-dgen) |
| Frame of 64 transmits, 256 x 256 grid, M = 2, L = 2,048, S = 0 | 64 x (8,192 + 65,536 + 1,024) = 4,784,128 cycles | 4,734,976 cycles (73,984 a shot); frames of 1 and 3 transmits take 73,951 and 221,919 cycles | `make test BLOCK=tfm` (t_tfm_throughput) |
| Shots at the shortest shot period, narrow grid (NX < M(NCH - 1) + 1) and 256 x 256 | no trigger lost | none lost; shots of 944 and 66,084 cycles against T_SHOT_MIN of 947 and 66,086 | `make test BLOCK=tfm` (t_tfm_period_narrow, t_tfm_period_wide) |
| Output stall | no pixel lost at any length | none lost, stalls up to 40,000 cycles in a frame | `make test BLOCK=tfm` (t_tfm_stall_last, tfm_holes_wall) |
| Line and branch coverage of `rtl/npa_tfm.f` | 90% | 99.1% lines, 99.2% branches, 17 of 18 cover points | `make coverage BLOCK=tfm` |
| Formal proofs (image memory schedule, register slave, output framing) | proved or bounded, stated depth | 10 of 10: 5 full proofs, 5 reach tasks | `make formal BLOCK=tfm` |
| Mutants killed or proved equivalent | 30, at most 2 waived | 21 killed, 7 proved equivalent, 2 waived | `make mutants BLOCK=tfm`, `make mutant-proofs BLOCK=tfm` |
| Synthesis at 384 MHz, slow corner | no negative slack | +92.5 ps by the synthesis layout estimate (built for 97% of the period), 777,121 cells, 181,806 flops, 192 macros | `make synth BLOCK=tfm` |

`doc/synthesis.rst`, `doc/layout.rst`, `doc/coverage.rst`, `doc/formal.rst`,
`doc/harness.rst` and `doc/tfm_harness.rst` hold the details.

## Known issues

Checks that fail and are kept, missed targets and open weaknesses. The
machine-readable list that the test targets consult is `dv/known_issues.tsv`.
No test fails at the builds that CI runs, and we know of no data corruption or
hang.

### Beamformer

- The gate A time-of-flight target is missed at both CI builds after two
  attempts: 50 of 54 point reflectors (92.6%) at the default build and 51 of
  54 (94.4%) in the 16-channel corner, against the geometric round trip. The
  exact delay-and-sum reference of the harness reaches the same counts over the
  same reflectors, so no delay-and-sum beam of these laws meets the target.
  At the default build two misses (e6 of `echo_levels`, m5 of
  `sector_long_f2`) follow the reference's own bias for a point beside a
  steered axis, one (l1 of `sector_long_f1`, -0.45 sample) is the share of the
  1/16-sample delays with the cubic interpolator, and one (l6, -0.15) adds the
  knot fit and the delay rounding to a reference error of -0.11. The reference
  misses two more points itself at each build, from the aperture growing across
  the echo at +-60 degrees and, in the corner, element directivity. The
  transmit-rounding correction in `model/laws.py` was kept, and a knot fit
  weighted at the transmit focus was tried and not kept. `doc/harness.rst`
  has the per-reflector budgets.
- The time-of-flight figure falls with the echo level: 3, 2 and 2 of 6 at
  -20, -30 and -40 dB at the default build, and 2, 1 and 0 of 6 in the
  16-channel corner.
- The three-point fit is biased where its span is wide against the echo. On
  the sigma-4 envelope of `t_weak_echo` the reset span of 4 lands up to
  0.128 sample from the echo centre before any noise (11 seeds, 88 echoes:
  mean 0.052, 95th percentile 0.097). The test sets a span of 2, as the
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
  NBEAM 8 passes the whole top-level suite in the simulator (48 of 48,
  `make tb-test NLAW=32 NBEAM=8 CLK_PER_SAMPLE=8 TB_SIMS=sim`); CI does not
  build it and Verilator was not run there.
- Synthesis builds the whole block for 97% of the period, because with the
  aim at the full period its verdict swung between +15 ps and -120 ps across
  small RTL changes. The latest paths are adder-tree levels of the FIR. Before
  buffering, synthesis reports up to -350 ps on the output FIFO's tag register
  that fans out to 64 macros and -269 ps on the law memory address, and -137
  and -117 ps inside the FIR and Hilbert adder trees. Layout buffers those
  nets. The DLY_DEPTH 512 figures date from before the filter products were
  split.
- The routed netlist of the reduced block is not proved equal to this RTL: the
  proof was stopped after 1,560 s without an answer. That layout also predates
  the move of the channel DC and gain stage into the shared `npa_chan_trim`
  (same logic, other register names). The netlist of the
  previous release was proved with an x of the RTL taken as a value left open
  (`PNR_X_OPEN`), because the proof with every x required to agree gave no
  answer in 2,400 s. The units' routed netlists are proved with every x
  required to agree, and no array read of the RTL can pass the end of its
  array at any CI build.
- `make gls` last ran before the FIR and Hilbert products were split. The same
  test passes on the current RTL (`make gls-rtl`).
- The output FIFO uses 64 register-file macros. The one-port macro with a
  staging buffer that the plan allows was not built. The RAM wrapper does not
  use fakeregfile_128x64, whose pins the router cannot reach cleanly, so RAMs
  take twice as many fakeregfile_64x64 macros.
- The echo processing uses 92 multipliers against about 50 in the plan,
  because the FIR gained 32 antisymmetric coefficients and the Hilbert FIR
  grew to 16 coefficients. Each product is now formed from two partial
  products, which added about 27,000 cells to the default build.
- With NBEAM 1, a strobe that comes too early puts one beam's slots on
  consecutive cycles, which the two-cycle accumulate of the delay generator
  does not support. The specification leaves the content of such a record
  open (ERR.STROBE is set and framing is kept).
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

### Both blocks

- The DC stage that both blocks share reads its estimate before the previous
  strobe has updated it when a strobe comes one cycle after the last (possible
  at CLK_PER_SAMPLE 2), so the estimate leaves its formula, and with a large
  DC_SHIFT a difference can stay in later frames and records. Both
  specifications leave the DC estimate unspecified after such a strobe until
  a reset, and no test covers it.

### TFM engine

- The engine has not been placed and routed, so it has no layout figures, no
  routed netlist proved equal to its RTL and no gate-level test. Synthesis of
  the whole engine meets the clock by its layout estimate.
- Before buffering, synthesis reports -341 ps on the receive-weight product of
  the sum lanes and -279 ps from the sequencer's abort flop into the clock
  enables of the 48 image memory macros. Layout is expected to buffer them and
  has not been run.
- The cover point `clear_meets_event_c` (a clearing write to ERR in the cycle
  of an event of the same bit) is not reached by any test. The outcome is
  specified and asserted. Six line and branch points are not reached either,
  each listed in `doc/coverage.rst`, and the coverage run leaves out
  `t_tfm_throughput`, whose full-size shots are too slow with the counters on.
- The C++ model does not see triggers. It takes a fire that comes within
  T_SETUP + CLK_PER_SAMPLE cycles of a disarm between frames as a frame
  triggered before the disarm, and it applies a commit written during a frame
  at the end of the last capture rather than at the frame's last beat, so no
  test changes trims or Hilbert coefficients during a frame. Status, error and
  counter registers are compared at quiet points only, and `CNT_OVERRUN` only
  in `t_tfm_overrun`.
- Extreme delay settings (S = 65535, the most negative T0, a deep grid) are
  tested in the delay generator's unit testbench only, not at the top level.
- The scene harness measures location on the first frame of each scene, with
  every point reflector 0.15 pixel from a pixel centre. A point midway between
  two pixels has no nearest pixel. The output shifts of the scenes (2 to 6
  bits) hide most of the rounding inside the sum from the image error figure.
  The harness uses the internal timer only, and the top-level tests cover the
  external trigger, abort, the watchdog and the counters.
- `t_tfm_throughput` runs in Verilator only, because the simulator is too slow
  for full-size shots.
- Mutants m18 and m28 are waived (`dv/mutants/tfm_waivers.tsv`). The output
  unit's proofs shrink the FIFO to two beats and replace the square root with a
  two-stage stand-in, and two of their properties (no READY that depends on a
  VALID of the same cycle, the exact beat count of a frame) run only in the
  proofs.
- The delay banks (about 15,700 flops at NCH 64) and the 63-sample Hilbert delay
  lines of the capture lanes (about 64,000 flops) hold about 80,000 of the
  engine's 181,806 flops.
