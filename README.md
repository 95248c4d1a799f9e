# Neenah-PAUT

Neenah-PAUT holds three blocks for the acquisition ASIC of a portable 64:128
phased-array flaw detector, each with its own top level, specification, model
and tests. They share the clock, the reset rules, the ADC port format, the
AXI4-Lite slave and the support library.

- The receive beamformer (`npa_top`) is a 64-channel phased-array beamformer
  and echo processor. One shot fires a transmit law and forms up to four
  receive beams with dynamic depth focusing. Each beam is filtered, detected
  and gated, and leaves as a record on one AXI4-Stream master and a gate result
  on another.
- The TFM imaging engine (`npa_tfm_top`) fires the array one element at a time
  (full matrix capture) and forms a total-focusing image on a pixel grid, which
  leaves on an AXI4-Stream master (see TFM imaging engine below).
- The coded transmit beamformer (`npa_txc_top`) drives every element with its
  own arbitrary waveform, delayed to 1/16 of a clock and weighted by a focal
  law, so chirps, Barker codes, Golay pairs and Hadamard apertures fire as
  easily as a tone burst (see Coded transmit beamformer below).

Firmware drives each block over its own AXI4-Lite slave. The reference flow is
ASAP7 at 384 MHz, four clocks per 96 MSPS sample.

The beamformer and the TFM engine are at release 1.0. Two targets are missed
and listed under Known issues: the beamformer's gate A time of flight, with the
exact delay-and-sum reference's own figure beside it, and the TFM engine's
location figure at the default build, which the double-precision reference
misses on the same points. The coded transmit beamformer is complete in RTL and
tested at its top level, with coverage, proofs and mutants, but it has not been
laid out.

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
and in Verilator (`t_throughput` in Verilator alone when both run), every scene through `build/npa_sim` with the exact
delay-and-sum reference and its unit test, and the SciPy reference check. `make coverage`, `make formal`, `make mutants` and `make mutant-proofs`
run the sign-off checks, `make synth` synthesizes the block, and `make pnr`
lays out the reduced block and the units, proves the routed netlists equal to
the RTL and runs the gate-level test. `BLOCK=beamformer` is the default of every
make call. `.ci/run` installs what the tests need and runs all of these for the
three blocks but synthesis and layout. At the default build it takes the
Verilator results of `make test` from the coverage runs, so the testbench is
built and run in Verilator once. The tools behind each step, and their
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
references. `t_tfm_throughput` and `t_tfm_delay_extremes` run in Verilator
only, because their full-size shots are too slow in the simulator. `make lint`,
`elab`, `coverage`, `formal`, `mutants`, `mutant-proofs`, `synth`, `pnr`, `gls`
and `gls-rtl` take `BLOCK=tfm` too. `make pnr BLOCK=tfm` lays out the reduced
engine whole and five units at the default build (`syn/pnr/tfm_layouts.mk`).

## Coded transmit beamformer

`npa_txc_top` drives every element of the array with its own arbitrary
waveform, usable without the other two blocks. A sequence entry names a law and
a waveform select. The law gives each element a delay of 12.4 bits in clock
cycles, a signed 11-bit weight and a waveform index, and the select is XORed
into every index, so a Golay pair is one law fired by two entries. Each element
reads its own waveform memory row by row, interpolates it at the fixed phase of
its delay with the beamformer's 16-phase cubic table, weights, rounds and
saturates it, and sends one DAC word per clock with a transmit enable that
opens `EN_LEAD` cycles early and closes `EN_TAIL` cycles late. The next entry's
law is fetched while the current shot plays.

```
 AXI4-Lite -->+--------------+ sweep, settings +-----------+<-- trig_i, strobe_i
     irq_o <--| txc_regs     |---------------->| txc_seq   |--> trig_o
              | seq tables,  |                 | timer,    |
              | descriptors  |                 | shots     |
              +--------------+                 +-----------+
                 | law rows      | waveform rows     | fetch, fire, abort
                 v               |                   v
           +------------+  +-----------+      +------------------+
           | txc_lawmem |->| txc_fetch |----->| txc_chan x NCH   |--> tx_data_o
           | two banks  |  | select,   | next | wave RAM, cubic  |--> tx_en_o
           +------------+  | descriptor| shot | interp, weight   |
                           +-----------+      +------------------+
```

Features:

- `NCH` elements (16 to 128), `DAC_W` of 8 to 14 bits, a waveform memory of
  `WAVE_DEPTH` (256 to 4,096) samples per element, `NWAVE` (2 to 16)
  descriptors shared by all elements, and a broadcast region that loads a
  common waveform into every element at once.
- Each element sends words -1 to L + 1 of its waveform, so a fractional delay
  loses no tap of the cubic interpolator, with the coefficient-weight product
  folded once per shot and four multipliers per element.
- `NLAW` laws (32 to 256) in two banks, two sequence tables of 2 `NLAW` entries
  with a double-buffered sweep configuration, and writes only to the bank and
  table not in use.
- Internal timer or external trigger, fire on the sampling strobe or without
  alignment, single or continuous sweeps, overrun counting with the sweep
  position kept, a held trigger while the next law loads, a strobe watchdog,
  software abort, and shadowed settings committed at a sweep boundary after a
  descriptor check.
- Counters of shots, sweeps, overruns, skipped entries and clipped shots, and
  an interrupt with causes and enables.

The specification is `doc/txc_interface.rst` and the register header
`sw/npa_txc_regs.h`. `model/txc_laws.py` turns an array geometry and a code
(tone burst, windowed linear chirp, Barker 13, Golay pair, Hadamard rows) into
waveforms, laws, a sequence and the register writes that firmware makes.

```
make test BLOCK=txc
make test BLOCK=txc NCH=16 DAC_W=8 WAVE_DEPTH=256 NWAVE=2 NLAW=32 CLK_PER_SAMPLE=2
make txc-sim BLOCK=txc
python3 model/txc_laws.py --code golay --angles=-20:20:20 --out run.json --regs run.regs
build/npa_txc_sim --regs run.regs --dump run/
python3 dv/txc/scipy/npa_txc_ref.py --laws run.json --dump run/
```

`make test BLOCK=txc` runs the model's self-tests, the unit testbenches of the
element and of the law fetch, every top-level test in the simulator and in
Verilator (`t_txc_throughput` in Verilator only), and the sweep runs of
`dv/tests/cases/txc_*.run` through `build/npa_txc_sim` with the
double-precision reference. `make lint`, `elab`, `coverage`, `formal`,
`mutants`, `mutant-proofs` and `synth` take `BLOCK=txc` too.

## Folders

| Folder | Contents |
|---|---|
| `rtl/` | the beamformer, `rtl/npa.f` lists it; the TFM engine in `rtl/tfm/` and the transmit beamformer in `rtl/txc/`, which `rtl/npa_tfm.f` and `rtl/npa_txc.f` list with the shared modules of `rtl/lib/` |
| `model/` | transaction-level C++ models (the TFM engine's in `model/tfm/`, the transmit beamformer's in `model/txc/`), `laws.py`, `tfm_grid.py` and `txc_laws.py` |
| `dv/` | top-level testbenches, unit testbenches, scene and sweep harnesses, gate-level tests, mutants, test inputs (the TFM engine's in `dv/tfm/`, the transmit beamformer's in `dv/txc/`) |
| `formal/` | proofs and the equivalence miters of the mutants |
| `doc/` | specification, microarchitecture, design review, test plan, layout, and the same for the TFM engine (`tfm_*.rst`) and the transmit beamformer (`txc_*.rst`) |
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
| Line and branch coverage of `rtl/npa.f` | 90% | 99.3% lines, 99.4% branches, 58 of 59 cover points (`row_lost_c` listed under Known issues) | `make coverage` |
| Formal proofs (FIFO order, register port, streams, shot timing, record framing through the echo processing, record start at the TCG stage after a commit, gate descriptor queue) | proved or bounded, stated depth | 6 full proofs, 9 bounded at depths 28 to 128, 9 reach tasks | `make formal` |
| Mutants killed or proved equivalent | 30, at most 2 waived | 20 killed, 10 proved equivalent, none waived | `make mutants`, `make mutant-proofs` |
| Synthesis at 384 MHz, slow corner | no negative slack | +82.0 ps by the synthesis layout estimate (built for 97% of the period), 824,730 cells, 162,380 flops, 538 macros | `make synth` |
| Delay RAM macros at DLY_DEPTH 512 | no delay RAM in flops | 128 macros, two per lane, +116.7 ps by the estimate, 818,445 cells, 410 macros | `make synth DLY_DEPTH=512` |
| Layout of the reduced block (NCH 16, NBEAM 1, DLY_DEPTH 256, NLAW 32), `npa_post` (NBEAM 4), `npa_dgen` (NCH 64, NBEAM 4) and `npa_sum` (NCH 64) at 2,600 ps, `rst_ni` timed as an input in the units | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack at WC and BC | met in all four on this RTL; reduced block +107.0 ps setup (WC), +13.7 ps hold (BC); worst of the units +113.9 ps setup, +8.6 ps hold (both `npa_sum`); worst recovery +785.5 ps (`npa_dgen`, WC), worst removal +52.2 ps (`npa_sum`, BC) | `make pnr-check` |
| Routed netlists equal to their RTL, every x of the RTL required to agree | proved | all four proved on this RTL. The reduced block through the copy of its synthesized netlist with true synchronizer flip-flops (1,147 s), which is proved equal to the routed netlist register by register (37 s) | `make pnr-equiv` |
| Synthesized netlist of the default build, from X through reset and one shot | passes, control outputs known | passes on this RTL, 32,477 cycles, every control output known from the end of reset; `make gls-rtl` gives the same count | `make gls` |

### TFM engine

Default build (NCH 64, CLK_PER_SAMPLE 4, ADC_W 12, ASCAN_DEPTH 2048,
NPIX_MAX 65536) unless the row says otherwise. The corner is NCH 16,
CLK_PER_SAMPLE 2, ADC_W 14, ASCAN_DEPTH 512, NPIX_MAX 4096.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Image error against a double-precision TFM of the same algorithm, worst of 8 scenes | 66 dB below full scale RMS | 91.7 dB; 93.1 dB in the corner | `make test BLOCK=tfm` (tfm-scene-test) |
| Image error against a double-precision TFM with `scipy.signal.hilbert` | none stated, for information | 75.1 dB worst; 75.3 dB in the corner | `make test BLOCK=tfm` (tfm-scene-test) |
| Location: the largest pixel within two pixels of a point reflector is the one nearest to it on every frame, 66 point reflectors in 8 scenes placed at seeded offsets of up to 0.45 pixel from a pixel centre in both axes, 48 of them from 5 to 60 mm under and beside the array at 5,900 and 3,240 m/s | 95% of point reflectors | 58 of 66 (87.9%), missed; the double-precision reference misses the same 8; 18 of 18 in the corner | `make test BLOCK=tfm` (tfm-scene-test) |
| Image stream, `fire_o`, `trig_o` and `irq_o` against the C++ model every cycle, and every register read | bit for bit | equal in every test and scene at both builds, also while the output credit gate holds at its limit (`t_tfm_stall_last`, `t_tfm_abort_full`, `t_tfm_slow_stream`) | `make test BLOCK=tfm` |
| Read position of every pair against double-precision geometry | within 1/32 + 1/128 = 0.0391 sample | 0.0322 sample worst, 637,056 pairs at the default build, 566,656 on small grids | `make test BLOCK=tfm` (unit-tfm-dgen) |
| Frame of 64 transmits, 256 x 256 grid, M = 2, L = 2,048, S = 0 | 64 x (8,192 + 65,536 + 1,024) = 4,784,128 cycles | 4,734,976 cycles (73,984 a shot); frames of 1 and 3 transmits take 73,951 and 221,919 cycles | `make test BLOCK=tfm` (t_tfm_throughput) |
| Shots at the shortest shot period, narrow grid (NX < M(NCH - 1) + 1) and 256 x 256 | no trigger lost | none lost; shots of 944 and 66,084 cycles against T_SHOT_MIN of 947 and 66,086 | `make test BLOCK=tfm` (t_tfm_period_narrow, t_tfm_period_wide) |
| Output stall | no pixel lost at any length | none lost, stalls up to 40,000 cycles in a frame | `make test BLOCK=tfm` (t_tfm_stall_last, tfm_holes_wall) |
| Line and branch coverage of `rtl/npa_tfm.f` | 90% | 99.2% lines, 99.2% branches, 18 of 18 cover points | `make coverage BLOCK=tfm` |
| Formal proofs (image memory schedule, register slave, output framing) | proved or bounded, stated depth | 10 of 10: 5 full proofs, 5 reach tasks | `make formal BLOCK=tfm` |
| Mutants killed or proved equivalent | 30, at most 2 waived | 21 killed, 9 proved equivalent, none waived | `make mutants BLOCK=tfm`, `make mutant-proofs BLOCK=tfm` |
| Synthesis at 384 MHz, slow corner | no negative slack | +99.0 ps by the synthesis layout estimate (built for 97% of the period), 780,885 cells, 184,238 flops, 192 macros; worst unbuffered -54.2 ps (capture lane DC update) | `make synth BLOCK=tfm` |
| Layout of the reduced engine (NCH 16, CLK_PER_SAMPLE 2, ADC_W 14, ASCAN_DEPTH 512, NPIX_MAX 4096) and of `npa_tfm_dgen`, `npa_tfm_sum`, `npa_tfm_capture_lane`, `npa_tfm_accum` and `npa_tfm_out` at the default build, at 2,600 ps, `rst_ni` timed as an input in the units | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack at WC and BC | all six met; worst setup +143.1 ps (`npa_tfm_dgen`, WC), worst hold +8.9 ps (reduced engine, BC), worst recovery +1,085.6 ps (reduced engine, WC), worst removal +50.8 ps (`npa_tfm_capture_lane`, BC) | `make pnr-check BLOCK=tfm` |
| Routed netlists equal to their RTL, every x of the RTL required to agree | proved | all six proved: the five units in 6 to 124 s, the reduced engine in 595 s through the copy of its synthesized netlist with true synchronizer flip-flops, which is proved equal to the routed netlist register by register in 51 s | `make pnr-equiv BLOCK=tfm` |
| Synthesized reduced engine from X, one frame of two transmits with output backpressure, beats against the C++ model | passes, control outputs known | passes, 4,282 cycles, 16 beats, every control output known; the same on the RTL | `make gls BLOCK=tfm`, `make gls-rtl BLOCK=tfm` |

### Coded transmit beamformer

Default build (NCH 64, DAC_W 12, WAVE_DEPTH 1024, NWAVE 8, NLAW 256,
CLK_PER_SAMPLE 4) unless the row says otherwise. The corner is NCH 16, DAC_W 8,
WAVE_DEPTH 256, NWAVE 2, NLAW 32, CLK_PER_SAMPLE 2.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Every element's word and enable in every cycle, `trig_o`, `irq_o` and every register read against the C++ model | bit for bit | equal in all 40 top-level tests at both builds | `make test BLOCK=txc` |
| Output error against a double-precision model of the same algorithm, worst element of 10 sweeps (tone burst, chirp, Barker 13, Golay pair, Hadamard rows at 5,900 and 3,240 m/s) | 66 dB below full scale RMS at DAC_W 12 | 76.4 dB; 51.9 dB in the corner at DAC_W 8, where no target is set | `make test BLOCK=txc` (txc-sweep-test) |
| Delay of every element against its programmed delay, SciPy correlation 32 times upsampled | within 1/32 + 1/128 = 0.039 cycle | 0.0050 cycle worst; 0.056 cycle in the corner, missed (see Known issues) | `make test BLOCK=txc` (txc-sweep-test) |
| Focal peak of every law against its focal time | within 1/16 cycle | 0.0035 cycle worst; 0.011 cycle in the corner | `make test BLOCK=txc` (txc-sweep-test) |
| Sweep of 282 entries over 141 laws in both banks, a Golay pair per angle, 1,024-sample waveforms, delays up to 2,048 cycles | no shot skipped or late at the shortest shot period | 282 shots at 3,091 cycles, none skipped, late or overrun | `make test BLOCK=txc` (t_txc_throughput) |
| Every enable low and every word zero after an abort's action | within two cycles | proved at DAC_W 8 and WAVE_DEPTH 256; aborts in setup, strobe wait and play equal to the model | `make formal BLOCK=txc` (npa_txc_chan-dac8), `make test BLOCK=txc` (t_txc_abort_*) |
| Line and branch coverage of `rtl/npa_txc.f` at NCH 16, NLAW 32, WAVE_DEPTH 256, NWAVE 2, CLK_PER_SAMPLE 2 | 90% | 99.4% lines, 98.9% branches, 21 of 21 test-plan cover points, 8 of 9 RTL cover properties | `make coverage BLOCK=txc` |
| Formal proofs (sweep order, every entry used once, every trigger accepted once, counted or held, abort bound) | proved or bounded, stated depth | 4 of 4: 2 full proofs, 2 reach tasks at depths 30 and 24 | `make formal BLOCK=txc` |
| Mutants killed or proved equivalent | 30, at most 2 waived | 25 killed, 4 proved equivalent, 1 waived | `make mutants BLOCK=txc`, `make mutant-proofs BLOCK=txc` |
| Synthesis at 384 MHz, slow corner | no negative slack | +84.8 ps by the synthesis layout estimate (built for 97% of the period), 281,240 cells, 42,450 flops, 96 macros; worst unbuffered -227.7 ps in the element interpolators | `make synth BLOCK=txc` |

`doc/synthesis.rst`, `doc/layout.rst`, `doc/coverage.rst`, `doc/formal.rst`,
`doc/harness.rst`, `doc/tfm_harness.rst` and `doc/txc_harness.rst` hold the
details.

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
  NBEAM 8 passed the 48 top-level tests that the suite had before
  `t_tx_overlap` and `t_abort_trunc_gate` in both the simulator and Verilator
  (`make tb-test NLAW=32 NBEAM=8 CLK_PER_SAMPLE=8` with `TB_SIMS=sim` and
  `TB_SIMS=verilator`, the Verilator build taking 91 minutes), and those two
  pass there in the simulator; CI does not build it.
- Synthesis builds the whole block for 97% of the period, because with the
  aim at the full period its verdict swung between +15 ps and -120 ps across
  small RTL changes. The latest paths are adder-tree levels of the FIR and the
  DC update of the channel trims. Before buffering, synthesis reports up to
  -227 ps on the output FIFO's staging buffer, whose count register fans out
  to 64 macros, and -151 and -122 ps inside the Hilbert and FIR adder trees.
  Layout buffers those nets. At DLY_DEPTH 512 the estimate is +116.7 ps and
  the worst unbuffered path -315.5 ps.
- The output FIFO uses 64 register-file macros. The one-port macro with a
  staging buffer that the plan allows was not built. The RAM wrapper does not
  use fakeregfile_128x64, whose pins the router cannot reach cleanly, so RAMs
  take twice as many fakeregfile_64x64 macros.
- The echo processing uses 92 multipliers against about 50 in the plan,
  because the FIR gained 32 antisymmetric coefficients and the Hilbert FIR
  grew to 16 coefficients. Each product is now formed from two partial
  products, which added about 27,000 cells to the default build.
- Strobes that come early (ERR.STROBE) are the one way left for shots to fire
  closer than the shortest spacing that `npa_tx` sizes its shot rows for, and
  a fire that finds every row open ends the pulses of the oldest shot. The
  specification leaves the pulses of open shots unspecified after such a
  strobe, no test makes it happen, and the cover point `row_lost_c` is not
  reached.
- No test runs early strobes at a build where they queue samples in the slot
  issue for longer than a shot's tail (`NBEAM` 8 with a strobe every 7
  cycles), so the fix that keeps the sequencer busy until the record's last
  slot (design review TR9) was shown only with a throwaway testbench.
- After strobes that came early, samples of a shot can wait in the slot issue
  for longer than TX_WINDOW, because each takes `NBEAM` cycles. An abort ends
  the shot at once, so an arm that takes effect before they have issued lets
  the next shot's setup meet them. The delay generator's knot-source assertion
  would flag it. Record content is unspecified after ERR.STROBE, and no test
  covers this.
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

### All blocks

- `.ci/run` is aimed at about 100 minutes on two cores (CI stops a run at
  120). Before the tests of overlapping shots, the arm wait and the slow TFM
  stream were added, it passed all 25 steps in 108 minutes under
  `taskset -c 0,1`, over that aim. On this tree it passed all 25 steps in 26
  minutes on eight cores with little else running. The two-core time was not
  measured again, and since then the top-level suites, the miter checks and
  the TCG framing proofs have grown.
- The beamformer keeps its own AXI4-Lite slave (`npa_regs_axi`), close to the
  one that the TFM engine and the transmit beamformer share, and the
  testbench make rules of the two companion blocks repeat each other.

### Beamformer and TFM engine

- The DC stage that both blocks share reads its estimate before the previous
  strobe has updated it when a strobe comes one cycle after the last (possible
  at CLK_PER_SAMPLE 2), so the estimate leaves its formula, and with a large
  DC_SHIFT a difference can stay in later frames and records. Both
  specifications leave the DC estimate unspecified after such a strobe until
  a reset, and no test covers it.

### TFM engine

- The location target is missed at the default build after two attempts: 58
  of 66 point reflectors (87.9%) peak at their nearest pixel on every frame,
  with each reflector placed at a seeded random offset of up to 0.45 pixel
  from a pixel centre. The double-precision reference misses the same eight.
  Two (l3, s4) fall where the F-number admits a different set of elements to
  neighbouring pixels, so the image steps between them. Six (s8, s12, u3, u8,
  u12, u4) lie beside the array or under its edge, where the peak is tilted and
  a neighbour of a point near a pixel corner comes out larger. An open aperture
  (55 of 66) and square pixels (57 of 66) were tried and not kept. A soft
  aperture edge would remove the first kind. The corner build places 18 of 18.
  `doc/tfm_harness.rst` lists each miss.
- Six line and branch points are not reached, each listed in
  `doc/coverage.rst`, and the coverage run leaves out `t_tfm_throughput`, whose
  full-size shots are too slow with the counters on.
- The output shifts of the scenes (2 to 6 bits) hide most of the rounding
  inside the sum from the image error figure. The harness uses the internal
  timer only, and the top-level tests cover the external trigger, abort, the
  watchdog and the counters.
- `t_tfm_throughput` and `t_tfm_delay_extremes` run in Verilator only, because
  the simulator is too slow for their full-size shots. At the corner build the
  first frame of `t_tfm_delay_extremes` (S = 65,535) cannot reach the capture
  window, so it checks an all-zero image; its second frame lights pixels.
- The output unit's proofs shrink the FIFO to two beats and replace the square root with a
  two-stage stand-in, and two of their properties (no READY that depends on a
  VALID of the same cycle, the exact beat count of a frame) run only in the
  proofs.
- The delay banks (about 15,700 flops at NCH 64) and the 63-sample Hilbert delay
  lines of the capture lanes (about 64,000 flops) hold about 80,000 of the
  engine's 184,238 flops. Splitting the receive-weight product added 38 flops
  per lane, more than the two weight copies it let us drop.

### Coded transmit beamformer

- The block has not been placed and routed, so it has no layout figures, no
  routed netlist proved equal to its RTL and no gate-level test. Synthesis of
  the default build meets the clock by its layout estimate, with -227.7 ps
  unbuffered in the element interpolators. `NCH` 128 was not synthesized.
- One flop each drives the output blank, the fire and the element abort into
  every element, and the waveform write request reaches every element's macro
  from the register decode, so these nets have thousands of loads at `NCH`
  128. The sequencer's span maximum chains three 14-bit comparisons in one
  stage. Synthesis of the default build meets the clock with them, and no
  layout has checked them (design review TX7 and TX8).
- The delay target is missed in the corner build: 0.056 cycle against 0.039.
  The elements that miss carry Hamming weights of 83 and 124, so their 8-bit
  words span only 10 to 14 codes, and the rounding of each word moves the
  correlation peak. The same runs at DAC_W 12 reach 0.0065 cycle. The sweep
  runs use Hamming rather than Hann weights, whose edge weights round to 2 and
  gave 0.033 cycle even at DAC_W 12. No run uses a plane-wave law, because the
  focus check needs a focal point.
- At the default build one 1,024-sample waveform fills an element's memory, so
  the two descriptors of the throughput test's Golay pair point at the same
  samples. The sweep keeps the entries, selects and timing of a Golay pair,
  and the sweep harness runs real Golay pairs of shorter codes.
- After a reset, a read of `LAW_DATA` before any access to `LAW_ADDR` or
  `LAW_DATA` returns 0, the reset value of the port's copy, while the C++ model
  returns the law memory's entry. The interface leaves the memories undefined
  after a reset and does not say what the copy holds until its first refresh,
  so no test reads the port there. By reading the RTL, `SEQ_DATA` and
  `WAVE_DATA` behave the same way. This difference is what keeps mutant m18
  waived (`dv/mutants/txc_waivers.tsv`).
- The cover property `wave_write_waits_c` is not reached and may not be
  reachable from the ports.
