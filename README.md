# Musanze-EC

Musanze-EC is the DSP of a four-pair, full-duplex, long-reach copper
transceiver: trellis-coded 16- to 128-PAM at 2.0 Mbaud per pair, a
768-product NLMS echo canceller per pair, a T/2 equalizer, DFE and
Tomlinson-Harashima precoding, and a Viterbi decoder. It is written in
SystemVerilog for IHP SG13G2 at 96 MHz, so every symbol takes 48 clock
cycles (slots).

```
                 APB4, irq, PLL reference
                         |
                      mz_ctl   frame timer, APB slave, registers, commits, resets,
                         |     sequencers, monitors, snapshots
   +---------------------+-------------------------------------------------+
   | mz_pair (x NUM_PAIRS)                                                 |
   |                                                                       |
   |  tx payload --> mz_tx --x(n)--+--> mz_shp --> DAC FIFO --> DAC        |
   |   scrambler, trellis encoder, |                                       |
   |   mapper, 64-tap precoder,    +--> mz_ec (768 taps, 27 SRAM macros)   |
   |   training and export frames  +--> mz_nlms (P, reciprocal, delta)     |
   |                                        | delta        | echo          |
   |                                        v              v               |
   |  ADC --> ADC FIFO --> mz_rx: front end (DC, gain, echo subtraction),  |
   |                       32-tap T/2 FFE, filtered symbols, timing loop --> phase word
   |                          | z(n)                ^ y(n), a(n), e(n)     |
   |                          v                     |                      |
   |                       mz_tcs: 64-tap DFE, slicers, Viterbi decoder,   |
   |                       export receiver --> rx payload FIFO             |
   +-----------------------------------------------------------------------+
```

## Features

What is built and tested:

- Top level `mz_top` with its final ports: APB4 slave with PSLVERR, one
  interrupt, and per pair the DAC and ADC ports with their strobes, the
  phase word, the PLL reference outputs, and transmit and receive payload
  streams whose beats carry their bit count. `NUM_PAIRS` (default 4) and
  `LANES` (default 16) parameters.
- Transmitter: payload window with underrun count, self-synchronizing
  scramblers with master and slave polynomials, 16-state systematic feedback
  trellis encoder, set-partitioned mapper for 16- to 128-PAM, 64-tap
  Tomlinson-Harashima precoder with staging and active banks, 2-PAM training
  generator, export frames with CRC, acknowledge, marker and switch-over.
- Shaper: four-phase polyphase interpolator, 96 taps, two banks swapped only
  at a symbol boundary.
- Converter FIFOs with start rules, and zero substitution and discard counts
  that keep every sample at its place after an error.
- Echo canceller: 384 taps at each of two receive phases, one pass of 768
  products and 768 coefficient updates per symbol on 16 filter and 16 update
  lanes, delayed LMS with a one-symbol delay, residual-driven in echo
  training and decision-driven in the full-duplex states, 40-bit saturating
  accumulation, coefficients and delay lines in SRAM behind a RAM wrapper, a
  clearing pass after every reset, APB coefficient access riding on the
  pass, and work and saturation counters.
- NLMS step control: leaky power of the update's operand (x in echo
  training, the filtered symbols in the full-duplex states), a reciprocal
  from a seed table and two Newton-Raphson steps forming mu/(eps + P), four
  gears and a tracking step, freeze, and the hold for 384 symbols after the
  transmitter turns on.
- Receive unit: DC removal, gain, echo subtraction, a 32-tap T/2 equalizer
  with LMS and a fixed reference tap, the filtered symbols for the echo
  canceller, and a Mueller-Muller timing detector with a
  proportional-integral loop driving the phase word, whose integrator runs
  only on the timing reference pair.
- Decision unit: 64-tap DFE with zero-delay 2-PAM decisions and sign LMS,
  modulo slicer, 16-state Viterbi decoder with modular path metrics and a
  48-symbol traceback that carries each symbol's rate, descrambler, 16-beat
  receive payload FIFO with overrun count, and the export-frame receiver
  that loads the far end's coefficients into the precoder.
- Control unit: register file with staged configuration committed at a
  frame boundary or at a transmit or receive DATA symbol index, pair reset,
  counters, sticky interrupt flags, a sequencer per pair from IDLE to DATA
  in the master and slave orders with guards, ERLE and MSE checks, the
  export handshake, timeouts, loss of signal, and far-end checks that send
  a pair back to SILENCE, where the slave's guard keeps both ends in step,
  MSE, ERLE and path-metric monitors, coherent snapshots, and the timing
  reference hold and move. The
  C register header is `include/mz_regs.h`.
- Testbenches: the top-level testbench compares every DAC sample, echo
  estimate, residual, delta, z(n), decision, error, filtered symbol, phase
  word, beat, state and register with the bit-exact C model each symbol;
  a back-to-back testbench runs two chips through the test loops' echo,
  channel and NEXT responses with the sampling phase applied and the slave's
  clock offset through a model of its PLL; unit
  testbenches cover the echo canceller and the trellis decoder.

Back to back, both chips train from IDLE through the export handshake to
DATA on the short loop in step with the model, also with a lost export
frame or marker and with one chip started late. A marker with 16 bit errors
is found, and with 17 bit errors the pair misses it, fails at the export
timeout and stays in FAIL until a pair reset, as in the model. A rate
change at one DATA index keeps every decoded beat equal to the model's,
and one pair can change rate, swap its shaper bank or be reset while the
others stay in DATA. With the slave's clock 100 ppm fast or slow, the
slave's PLL follows its reference pair and every pair carries data on the
short loop, also with the preferred reference pair started late, provided
segment 2 lets the PLL lock before the echo training, in runs where no
phase word settles at its wrap. A pair whose word does slips a symbol at
each crossing. On every loop the design equals the fixed-point model in
every compared value and the model's decoder in every beat. The link
carries data at 3 bits per symbol on the short loop only: the medium and
long loops do not keep a good sampling phase, and 5 and 6 bits need a more
accurate precoder than the receiver gives. `doc/known_issues.rst` lists
everything that is missing or weak.

## Using it

The test command is:

```
make ci
```

It runs `lint` (Verilator and slang on the full and the one-pair build),
`selftest` (the C model's known-answer checks), `test` (every line of every
testbench's test list from a random start state, and the first seed of each
top-level and unit test once more from unknown values; the back-to-back
tests, which take minutes each, run from a random start state only),
`coverage` (see below), `elab` (synthesis lint: no latches, loops,
undriven or multiply driven nets), `formal` (SymbiYosys proofs) and `mutants` (deliberate
one-line faults in copies of the RTL). `lint` and `selftest` run first, and
the other steps then run side by side, their runs sharing `JOBS` cores
(default: all). Each step prints its time and count at the end, followed by
the total. A test that fails for a known reason is listed in
`dv/tests/known_failures.list` with the checks that it fails, and its run
counts as a known failure only when those checks are its only errors
(Verification, section Known failures). `make link` runs the
back-to-back tests at full length, which
takes hours and is not part of `make ci`. `make synth` synthesizes the full
design. `make loops` regenerates the test loop tables in `dv/tests/cases`
and needs Python with NumPy and SciPy. The tools that run each step, and
their versions, are given in `tools/README.rst`.

`make coverage` runs the tests of `dv/tests/coverage.list` in Verilator,
merges their line, branch and cover-point coverage and fails when a run
fails, data is missing, the line or branch figure of the RTL is under 90 %
or a cover point is never hit (unless it is listed as known). `make ci` runs
it beside `test`. The test set, the exclusions and the cover points are given
in `doc/verification.rst`, section Coverage.

`make pnr` takes each block through synthesis, placement and routing in the
OpenROAD flow for IHP SG13G2 at the slow and fast corners, proves the routed
netlist equal to the RTL and checks the reports (every net routed, no router
violation, no negative setup or hold slack). The block is too large to lay
out whole, so the blocks are the units of one pair, the control unit for one
pair and the echo canceller at `LANES` 2, all from one configuration
(`syn/config.mk`) and one SDC (`syn/mz_pnr.sdc`). `make gls` synthesizes the
full build with each pair's units kept at their ports, checks that the
netlist leaves reset from unknown values with every control output known,
and runs top-level tests on it (`tx_underrun` and `ec_counters` by default)
with every comparison of the RTL runs. Both need `PDK_ROOT` and `FLOW_HOME`
and run outside `make ci`.

The specification is in `doc/`: `interface.rst` (ports, registers,
resets), `datapath.rst`, `echo.rst`, `receiver.rst`, `startup.rst`,
`test_loops.rst`, `verification.rst`, `design_review.rst` and
`known_issues.rst`.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| ERLE after 30,000 training symbols, short, medium and long loop, lowest pair | 57.34, 56.71, 57.85 dB | at least 55 dB | `make test` (`ec_erle_short`, `ec_erle_medium`, `ec_erle_long`) |
| Products and updates per pair and symbol | 768 and 768 | 768 and 768 | `make test` (`ec_counters`) |
| Bit-exact agreement with the C model | every DAC sample, echo estimate, residual, delta, z(n), decision, error, filtered symbol, phase word, beat and pair state compared | exact | `make test` |
| Back-to-back startup, short loop | every pair of both chips from IDLE to DATA in step with the models | reaches DATA | `make test` (`b2b_startup`) |
| Back to back with the slave's clock at +100 and -100 ppm, short loop, 3 bits, segment 2 of 4,096 symbols | seed 1: no beat wrong on the 8 pairs (1,907 to 1,936 beats each), PLL error 6,679 and -6,701 words (locked 6,711), also none with pair 0 started late; with the slave's pair 0 held in reset and at seed 2 (+100 ppm) one pair slips at its phase word's wrap and never reaches DATA; seeds 2 and 3 otherwise pass | no beat wrong | `b2b_freq_*` of `make test`, run one by one from random start |
| Return to DATA after a pair reset at either end, restarted at once or 3,000 frames later, and after a one-way dropout of 1,000 frames, short loop, segment 2 of 4,096 symbols | both ends back in DATA with no FAIL, the other pairs in DATA throughout, every state and beat equal to the models | both ends back in DATA, the others undisturbed | `make test` (`b2b_los_*`, `b2b_dropout_*`) |
| Marker with 16 and 17 bit errors | 16 found, the pair enters DATA when due; 17 missed, FAIL at the export timeout with its interrupt | as specified | `make test` (`b2b_marker_errors_*`) |
| Data-mode slicer MSE against the floating-point model, decoded bits against the C decoder, short loop, 3 bits | model: within 0.02 dB, no beat wrong on 4 ends for seeds 1 to 8; design: within 0.01 dB and equal to the model's decoder on every compared pair, no payload beat wrong on any of the 8 pairs (3,404 beats each) | within 0.5 dB, equal, on every test loop | `make b2b-model`, `make test` (`b2b_data_short`) |
| Test runs (top level, echo canceller and decoder units, back to back) | 211 passed, 0 failed, 7 runs of the 7 listed known failures, each failing only in its listed checks | all pass | `make test` (in `.ci/run`) |
| Formal proofs (echo schedule, divisor bound, g hold, update hold, modular path-metric comparison, path-metric spread, receive schedule) | 7 proved, unbounded | all proved | `make formal` |
| Mutants (32 rows, 30 drawn at random and 2 faults that had passed every test) | 26 killed, 6 proved equivalent, 0 waived | every row killed or proved, at most two waived | `make mutants` |
| Line and branch coverage of the RTL, cover points of the test plan | 98.2 % line, 99.0 % branch, 103 of 103 cover points | 90 %, 90 %, every point | `make coverage` |
| Duration of `make ci` through `.ci/run`, 8 cores | 25 min (1,522 s); 24 min in CI's landing run of the previous revision and 51 to 57 min on earlier ones, so not met reliably | about half an hour | `.ci/run` |
| Cells, area, SRAM macros (full design) | 1,180,327 cells, 21.61 mm2, 108 macros | | `make synth` |
| Echo canceller per pair | 109,957 cells, 2.79 mm2, 27 macros | | `make synth` |
| Worst setup slack at 96 MHz, slow corner | -0.45 ns by the synthesis estimate, -2.09 ns by its netlist timing (missed) | 0 ns or more | `make synth` |

Layout of each block by `make pnr` at 96 MHz (target: every net routed, no
router violation, setup and hold slack of 0 ns or more at both corners; each
routed netlist is proved equal to its RTL):

| Block | Cells | Area (um2) | Setup slack, slow / fast (ns) | Hold slack, slow / fast (ns) | Router violations |
|---|---|---|---|---|---|
| DAC FIFO | 961 | 15,794 | 1.23 / 2.90 | 0.23 / 0.19 | 0 |
| ADC FIFO | 995 | 15,568 | 1.19 / 2.89 | 0.24 / 0.19 | 0 |
| NLMS step control | 16,213 | 190,334 | 1.97 / 5.00 | 0.35 / 0.19 | 0 |
| Transmitter | 34,065 | 494,310 | 0.91 / 2.81 | 0.35 / 0.19 | 0 |
| Shaper | 29,599 | 440,083 | 0.80 / 2.74 | 0.36 / 0.18 | 0 |
| Control unit, one pair | 31,247 | 426,634 | 1.70 / 3.16 | 0.40 / 0.18 | 0 |
| Decision unit | 51,079 | 720,589 | 1.23 / 2.92 | 0.37 / 0.15 | 0 |
| Echo canceller, `LANES` 2, 4 macros | 17,699 | 437,300 | 2.33 / 3.45 | 0.35 / 0.13 | 0 |
| Receive unit | 50,855 | 630,386 | 1.24 / 2.94 | 0.20 / 0.16 | 0 |

Each port has a maximum delay of 3.0 ns and a minimum of 0.3 ns (inputs)
or -0.3 ns (outputs). The control unit was laid out from the present
design. The RTL of the other blocks has not changed since their layout.
Each routed netlist was proved equal to its RTL.
`make gls` passed its reset check and the two tests on the full netlist
of the present design (1,169,262 cells), without timing.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | Design, file lists `mz_rtl.f`, `mz_sim_models.f` (simulation model of the RAM macro) and `mz_checkers.f` (bound checkers) |
| `dv/` | C reference model, top-level, back-to-back and unit testbenches, gate-level top, tests, loop generator, model harnesses, mutant table |
| `formal/` | SymbiYosys proofs |
| `syn/` | Synthesis constraints, the layout configuration, SDC and power grid, and the layout report check |
| `doc/` | Specification and verification documents |
| `include/` | Register header |
| `tools/` | Scripts and notes for the simulator, synthesis, layout and equivalence checking |
