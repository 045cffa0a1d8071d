# Cimbalom-PSK

Cimbalom-PSK is an eight-channel BPSK timecode receiver and time-discipline subsystem for
ASAP7 at 333.33 MHz. It takes one or two 14-bit real ADC streams, splits each into 32 bins
with a polyphase channelizer, demodulates up to eight timecode carriers on one time-shared
demodulator, decodes their frames, measures each epoch's time of arrival and disciplines a
fractional-N local time scale to the best carrier. PPS, 10 MHz and a programmable output
leave as cycle strobes with 16-bit sub-cycle codes for an external digital-to-time
converter. A transmitter sends the block's own timecode carrier on a 14-bit DAC bus, timed
by local time, so that two blocks joined by a cable can exchange time stamps and measure
the cable between them.

```
 adc 0 ──► channelizer 0 ──┐
 adc 1 ──► channelizer 1 ──┤
          (DC removal,     ▼
           512-tap window, channel ──► mixer ──► matched ──► timing ──► equalizer ──► soft symbols
           32-point FFT)   sequencer    + NCO     filter    recovery   (L symbols     │
                           (8 slots /    ▲                   │   ▲      later) │     ▼
                            16 cycles)   │                   ▼   └── Gardner ◄─┘  frame sync and
                                         └──────────────── carrier   detector     time of arrival
                                          corrections      recovery                  │
                                                                                     ▼
 APB4 ◄──► registers,     time NCO ◄── discipline loop ◄── reference ◄── epoch queue and
           counters, irq  (48 s, 30 ns,                    selector      shared arithmetic
                           48-bit fraction)                                  │
                              │                                              ▼
                              │                                  epoch and transmit records
                              │                                  (AXI4-Stream)
                              ├──► PPS, 10 MHz, programmable strobes and sub-cycle codes
                              ▼
                          framer ──► pulse shaper ──► x16 interpolator ──► carrier NCO ──► dac
                          (one epoch ahead)  (pulse table)                  and gain
```

## Features

- Two builds from one RTL: `cbm_top_large` (two inputs, eight channels) and
  `cbm_top_small` (one input, two channels).
- Channelizer per input: offset-binary input with valid and overrange counting, DC-offset
  removal, a 2x-oversampled 32-bin polyphase bank with a 512-tap, 18-bit prototype in a
  coefficient RAM written over APB, circular-shift correction and a pipelined 32-point
  FFT delivering two bins per cycle, with rounding and saturation flags at every stage.
- Channel sequencer: any channel on any input and bin, eight slots in 16 cycles, retune
  or reset of one channel without disturbing the others.
- Demodulator per channel, time-shared: 32-bit phase NCO with an interpolated sine table,
  33-tap symmetric RRC matched filter with saturation flags, cubic Farrow interpolator with
  a Gardner loop and a 20-bit fractional interval (4.17 to 16.67 samples per symbol),
  Costas loop with a frequency-locked aid and an optional third order, detectors
  normalized by a mantissa reciprocal of the signal power and rounded to nearest, soft
  symbols scaled to the signal level, carrier and symbol lock detectors that stay clear on
  noise alone, a carrier loop held at zero on noise and released from zero by a step of the
  channel's power or by a trial after 1,024 held symbols, M2M4 moments.
- Frame sync with a soft 64-symbol correlator on both polarities, a threshold relative to
  the measured signal level, frame lock on a candidate's passing CRC or on its confirming
  sync word one epoch later, flywheel, slip detection and CRC-16 check. No epoch marker is
  issued without a valid CRC.
- Time of arrival from a least-squares fit over the 64 sync strobes, reported in local
  time to 2^-16 ns after the channel's calibrated group delay, with the nominal delay
  from the ADC pins stated in the specification.
- Reference selection with outlier rejection, hysteresis, phase build-out, a per-channel
  reference-enable bit and the exclusion of the block's own carrier while it transmits, a
  type-2 discipline loop with stepped acquisition, time jam on first lock and holdover,
  and a time NCO with 2^-48 ns resolution whose epoch tick resumes within one epoch of a
  jam.
- Transmitter for two-way time transfer, in both builds: a framer one epoch ahead that
  names each frame by its tick, a pulse shaper with a 512-word pulse table written over
  APB, a x16 polyphase interpolator with a generated constant prototype, a 32-bit carrier
  NCO with gain, rounding and saturation, offset-binary output on `dac_data_o` with
  `tx_on_o`, and a transmit record of every frame's timecode and scheduled on-time point.
- Equalizer per channel for coax reflections, off at reset: a decision-aided canceller of
  one echo, whose taps at every half-symbol lag are the echo's complex gain times the
  channel's composite pulse (a 256-point pulse table written over APB) at the lag less the
  echo's delay. Gain, delay and the direct wave's amplitude adapt by block LMS every 32
  symbols on one shared engine of two multipliers after a search over 1 to 12.5 symbols
  with a presence threshold and a two-window rule, and a track that fades returns to the
  search. Outputs and errors are signed sums of taps without products. The equalizer has
  its own path to the timing loop, soft symbols and ToA while the carrier loop stays on
  the interpolants. A settle count gates the channel's use as reference, an equalizer
  change on the reference puts the loop into holdover, and the estimate is read and
  restored through an APB window.
- Record stream of three-beat records with a record type, carrying the whole timecode and
  the channel's equalizer and echo state.
- APB4 registers with shadow configuration committed at the epoch tick, per-channel
  counters, W1C interrupts and a C header (`sw/cbm_regs.h`).

## Using it

The specification is `doc/interface.rst`. The register map is in its registers section and
in `sw/cbm_regs.h`. `rtl/cbm_small.f` and `rtl/cbm_large.f` list the sources of each
build. The RAM wrapper maps arrays above 4,096 bits to the ASAP7 fakeram macros, and
`rtl/cbm_models.f` holds behavioral models of those macros for simulation and lint.

## State

Release 1.0 of the receiver and discipline subsystem is extended by the transmit path, by
the work on acquisition that followed the release and by the per-channel equalizer. Both
builds hold every feature above, with the specification, register map and C header, and the
checks and flows below. Every multiplier is exact or sized by a word-length sweep
(`doc/sizing.rst`, with the transmitter in `doc/sizing/transmit.rst` and the equalizer in
`doc/sizing/equalizer.rst`). Each figure in the table names the make target that measured
it, on the current RTL unless the row says otherwise.

The equalizer is rebuilt on a one-echo model, wired into both builds, off at reset and
followed by the reference model. It removes echoes of 0.1 from 1 to 12.5 symbols to the
echo-removal target in every case at both roll-offs, 0.25 and 0.35. It
misses no harm, because the timing loop's lock point moves with the equalized path's three
symbols of extra loop delay (about +0.6 ns at 2.5 MBd, in the block and the model alike
and with the echo gain at zero), and it misses convergence to 20 dB below the echo within
5,000 symbols, which the double-precision study shows out of reach at 6 dB. Several
top-level control tests compare the block's estimate with a model that runs on its own
receiver and fail on that comparison. With the equalizer off every channel runs exactly as
before. The two-way exchange between two blocks meets its RMS target at every point and
its mean target on the 5 ns cable, but not on the 500 ns cable, whose echo makes one
direction's time of arrival about 5.5 ns late without the equalizer, and whose means are
0.46 ns (offset) and 0.47 ns (delay) off at 20 dB with it. Timed with an ideal clock and
the sign-off uncertainty, some endpoints of both builds fail, although every unit laid out
meets timing after layout. The ports of paths between units with logic on both sides carry
budgets that add up to the cycle, so that each unit's sign-off times its part of such a
path. The block is laid out unit by unit and never assembled. These
and the other open items are listed with their causes in `doc/known_issues.rst`.

## Checks

`make ci` runs what CI runs: `lint` (Verilator -Wall and slang on both builds), `elab`
(the synthesis tool's elaboration check for latches, loops and undriven or multiply driven
nets), `test` (every registered test, in parallel, ending with a `N passed, N failed`
line), `formal` (the proofs and their simulation twins), `coverage` (lines, branches and
cover points per RTL file) and `mutants` (the deliberate one-line faults). `.ci/run` installs
NumPy and SciPy and runs `make ci`. `make test-NAME` runs one test, and `make list-tests`
names them all. Tests listed in `dv/known_failing.txt` are reported but do not fail the run.
Each is described in `doc/known_issues.rst`.

The six steps of `make ci` share one pool of `JOBS` slots, which is the number of cores
that `nproc` reports unless it is given. Coverage and the proofs start first, because their
longest builds and proofs are single jobs, and the tests, the linters and the mutant rows
fill the other slots. `make test` starts the tests longest first, in the order of the CPU
times in `dv/scripts/test_costs.txt`, and a test missing from that list starts before all
the listed ones. `make test-costs` writes the list again from the last full `make test`.
The simulator runs each test on one thread for the simulation and one for its builds,
which costs less CPU in a full pool than its default with the same logs. `make ci` writes
each step's wall time from its start, and the whole run's, to `build/logs/ci_steps.txt`.

A clean-clone run of `.ci/run` of commit 632104d on 8 cores (empty HOME, `CI=true`, `JOBS`
from `nproc`) passed in 2,115 s, which is 35 minutes against the aim of 30. Lint, elab, every
proof, `make mutants` (81 rows, 70 killed, 9 proved equivalent), the test step (384 passed,
the 25 that failed all listed) and the coverage step (every target met, below) passed. An
earlier run of this tree's RTL failed its test step on three unlisted tests, which the two
commits before 632104d mended or listed. Later commits change documents and the recorded test
order only. The whole run's CPU time was not counted. The tests' and the coverage step's own
counts come to 13,392 CPU seconds, so a run held to 2 cores needs at least 112 minutes, and
with the proofs and the mutant rows more, past the limit of 110 minutes. No whole run was
timed on 2 cores. Both figures are listed in `doc/known_issues.rst`.

| Step | Wall time from its start, 8 cores | CPU time | 2 cores |
|---|---|---|---|
| lint | 6 s | | not timed |
| elab | 0 s | | not timed |
| formal | 47 s | not counted | not timed |
| mutants | 378 s | not counted | not timed |
| test | 1,496 s | 9,878 s for 409 tests by their `.cpu` files, `sys_own_carrier` the longest at 506 s | not timed |
| coverage | 2,115 s | 3,514 s for its builds and 42 runs by its own report, `sys_tx_jam` the longest run at 586 s | not timed |
| whole run | 2,115 s | not counted | at least 6,696 s, estimated |

The wall times were read from `build/logs/ci_steps.txt` of that run. The steps overlap in the
pool, so their wall times do not add up.

Further targets: `make chz-report` (channelizer accuracy per bin), `make dpll-report`
(discipline loop target), `make synth` (synthesis of both builds at 3.0 ns), `make pnr`
(place and route unit by unit), `make equivalence` (routed units against their RTL) and
`make gate` (the synthesized small build in simulation), `make rx-acq-study` (the
acquisition runs with a probe of the loops and frames), `make coverage-extra` (the
runs that add no coverage to the step's own, under Verilator), `make loops-acq-seeds`,
`make loops-lock-noise`, and `make eq-study` and `make eq-sweep` (the equalizer's
double-precision study and word-length sweep). These run outside CI. The tools
behind each step are named in `tools/README.rst`.

## Measured results

Each figure names the make target that measured it.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Channelizer added RMS error, worst used bin, below 14-bit quantization noise | 19.8 dB (full-scale tone), 19.0 dB (-40 dBFS tone), 22.0 dB (white noise), on the release 1.0 channelizer, which has not changed since | at least 12 dB | `make chz-report` |
| Sine and cosine SFDR | 120.2 dBc | 90 dBc or better | `make test-front_sfdr` |
| Epoch ToA RMS error about one calibration per channel, over the double-precision model's, small build | 0.999 at 10 dB, 1.001 at 20 dB Es/N0; change of mean from 10 to 20 dB within three standard errors of the model's on both channels | at most 1.25 | `make test-rx_toa_target` |
| The same, large build, eight channels | 0.999 at 10 dB, 0.998 at 20 dB; change of mean within three standard errors of the model's on all eight channels | at most 1.25 | `make test-rx_toa_large_ratio`, `make test-rx_toa_large_target` |
| Carrier, symbol and frame lock at 6 dB Es/N0, judged by the record's three lock flags | within four epochs on every channel at 1.25, 2.5 and 5 MBd on both builds, in the nine level runs, the sync threshold runs, after 20 epochs of noise with onset at +200 and -200 kHz at two input levels, and for 72 onsets within the first 1,100 symbols after a channel's enable and a slow fade-in (the latest in the last allowed epoch); at 5 MBd for 80 onsets 250 to 550 symbols after the enable, 150 to 200 kHz from the bin centre, without the echo, and for 63 of 64 with an echo of 0.1 at 2 to 4 symbols and the equalizer on (`rx_onset_5m_eq_s1124` locks one epoch late, known issue); in the loop testbench every one of 640 onsets at 5 MBd within 600 symbols | within four epochs | `make test-rx_acq_1m25 test-rx_acq_2m5 test-rx_acq_5m`, `test-rx_large_acq_*`, `test-rx_level_*`, `test-rx_noise_onset`, `test-rx_noise_onset_m20db`, `test-rx_onset_*`, `test-rx_fade_in`, `test-loops_onset_5m` |
| Lock detectors on noise alone, false-assert probability per decision | carrier lock 1.1e-12, symbol lock 1.4e-10 or less | at most 1e-9 | `make loops-lock-noise` |
| Discipline loop steady-state RMS time error over the double-precision loop's | 1.0000 at 0.1, 1 and 10 Hz, on the release 1.0 loop, which has not changed since | within 5% | `make dpll-report` |
| Local time step at a reference switch | 0.035 ns between the four epochs before the loss and the four after the switch, and 0.006 ns at the takeover after holdover with phase build-out | at most 2 ns | `make test-sys_switch`, `make test-sys_buildout_switch` |
| Transmitter's added RMS error in the occupied band, below a 14-bit DAC's quantization noise | 20.0 to 22.9 dB over both roll-offs at 1.25, 2.5 and 5 MBd | at least 12 dB | `make test-tx_unit_wave_1m25_a25` and the five other `tx_unit_wave_*` |
| Transmitter's images and spurs, worst channelizer bin other than the carrier's | -78.5 dB below the carrier's bin | at least 60 dB below | the same targets |
| Two-way exchange, RMS error of the clock offset and the cable delay over the double-precision models' | 0.95 to 1.06 at 5 ns and 500 ns, 10 and 20 dB | at most 1.25 | `make test-twoway_5ns_10db_ratio` and the three other `twoway_*_ratio` |
| Two-way exchange, means against the truth | 5 ns cable: offset 0.214 and -0.011 ns, delay -0.183 and -0.128 ns at 10 and 20 dB, within three standard errors; 500 ns cable with its echo: offset about -2.9 ns and delay +2.6 to +2.9 ns, in the block and the models alike (known issue) | within three standard errors | `make test-twoway_5ns_10db`, `test-twoway_5ns_20db` and the two 500 ns points |
| Discipline loop's frequency word steered in the two-way exchange | integrator at -3.87 ppm against -4.00 ppm of offset | at a steered value | `make test-twoway_steer` |
| Equalizer, echo removal after the settle count: mean ToA error against the truth, and ToA RMS over the model's | roll-off 0.25: 32 of 32 cases (1.5, 2.5 and 4 symbols at 2.5 MBd, 1 us at 5 MBd, four phases, 10 and 20 dB), worst mean 0.747 ns against its limit of 0.768 ns (4 symbols, 20 dB), RMS 0.895 to 1.105 of the model's; roll-off 0.35: 32 of 32, RMS 0.981 to 1.073 of the model's | within three standard errors or 50 ps; at most 1.25 | `make test-rx_eq_echo`, `make test-rx_eq_echo_wide` |
| Equalizer, no harm: ToA RMS adapting over off, and the mean's move, over 40,000 adapted symbols at 2.5 MBd | 0.983 and +0.672 ns (limit 0.128 ns) at 10 dB; 0.970 and +0.579 ns (limit 0.114 ns) at 20 dB, model alike, no track started (known issue) | at most 1.1; within three standard errors | `make test-rx_eq_harm` |
| Equalizer, convergence from a clear: echo residual after 5,000 adapted symbols | 6 of 48 channels; -30.7 to -18.4 dB at 20 dB, -22.6 to -13.9 dB at 10 dB, -16.5 to 0 dB at 6 dB, the block within 0.8 dB of the model (2.7 dB at 6 dB) (known issue) | at least 20 dB below | `make test-rx_eq_converge` |
| Equalizer, acquisition at 6 dB with the echo and the equalizer on | within four epochs on every channel; `eq_acq_1m25`, `eq_acq_2m5` and `eq_large_acq_2m5` match the model, and `eq_acq_5m`, `eq_large_acq_1m25` and `eq_large_acq_5m` fail their comparison of the equalizer's estimate with it (known issue) | within four epochs | `make test-eq_acq_1m25` and the five other `eq_acq_*`, `eq_large_acq_*` |
| Equalizer switched on for the reference after the jam, echo present | holdover at once, the same channel resumed without build-out once settled, 8.853 ns of echo bias removed from local time, the settled estimate 0.098 of the amplitude at 2.4935 symbols against 0.1 at 2.48 | | `make test-sys_eq_reference` |
| Two-way exchange on the 500 ns cable with the equalizer on, means against the truth | offset 0.460 ns (standard error 0.057 ns) and delay 0.471 ns (0.056 ns) at 20 dB, the models 0.335 and 0.537 ns (known issue); at 10 dB offset 0.078 ns and delay 0.481 ns (standard errors 0.213 ns), met | within three standard errors | `make test-twoway_500ns_eq_10db`, `make test-twoway_500ns_eq_20db` |
| Loopback, ToA less scheduled on-time point | 0.26 ns below the stated 1,818.5 ns of pin delays and cable, within its tolerance of 1.29 ns | the stated delays | `make test-twoway_loopback` |
| Line and branch coverage, worst RTL file | 99.3% of lines and 97.6% of branches over the block; at least 92.4% of lines (`cbm_eq_table.sv`) and 90.5% of branches (`cbm_tx_frame.sv`, the equalizer's worst 90.9% in `cbm_eq_estimate.sv`) per file; 131 of 133 cover points hit and two excluded with their reasons, in the clean-clone run (see Checks) | 90% per file | `make coverage` |
| Formal proofs (sequencer isolation, also with one input stopped in one copy; FIFO order) | all nine proved, unbounded, and their simulation twins pass | | `make formal` |
| Deliberate one-line faults killed or proved equivalent | 81 rows, the rebuilt equalizer's fifteen among them: 70 killed, 9 proved equivalent (four by eqy, five by sequential proofs), 2 waived with reasons, no survivor, in the clean-clone run | all, at most two waived | `make mutants` |
| Worst setup slack (slow corner) and hold slack (fast corner) after layout, every unit of both builds | +76.6 ps and +7.4 ps (the small build's timing unit, commit 56a63ec, and channelizer, commit 28d93e7) over the latest layout of every unit of both builds: the time NCO and both carrier units from commits f8efd8f and 61d5578, the ToA and epoch units of both builds, the channelizer's frame unit and the retimed units (the small build's channelizer, matched filter, mixer, frame sync and transmitter, the large build's matched filter and mixer) from commits 2f2c37d to 28d93e7, and the rest from earlier commits whose unit files have not changed since, as `doc/flow.rst` lists; all nets routed, no DRC error | no negative slack | `make pnr` |
| Routed units equal to their RTL | the latest layout of every unit, 28 in all, exit 0 from every step; the seven retimed units in four steps, the first from reset and guided by the synthesis stages, each step within 1,200 s (the small channelizer 247 s in all) | all | `make equivalence` |
| Synthesized small build in the simulator | system case `outputs` 127 checks passed over 22,643 cycles; from unknown registers every control output known in the 2,000 cycles after reset, on the RTL of commit 61d5578 | | `make gate` |

`make synth` meets 3.0 ns at ASAP7's slow corner by the synthesis step's layout estimate in
both builds, from the RTL of commit 61d5578 (small 411,112 cells and 82,454 um2 at +10.6 ps,
large 940,335 cells and 181,082 um2 at +1.6 ps). `make pnr` takes both builds unit by unit,
because each is far past 40,000 cells, from one `flow/config.mk` and one `flow/unit.sdc`,
which give setup and hold their own clock uncertainty. Every unit's latest layout is of its
current RTL. The assembled block has not been laid out. `doc/flow.rst` gives the figures per
unit and the paths that still fail when timed with an ideal clock.

Python checks use NumPy and SciPy from PyPI. Every other tool is preinstalled on the build
machine, as `tools/README.rst` describes.
