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
                      mz_ctl   frame timer, APB slave, registers, commits, resets
                         |     per-pair control and coefficient bus
   +---------------------+------------------------------------------------+
   | mz_pair (x NUM_PAIRS)                                                |
   |                                                                      |
   |  tx payload --> mz_tx --x(n)--+--> mz_shp --> DAC FIFO --> DAC       |
   |   scrambler, trellis encoder, |                                      |
   |   mapper, 64-tap precoder,    +--> mz_ec (768 taps, 27 SRAM macros)  |
   |   training and export frames  +--> mz_nlms (P, reciprocal, delta)    |
   |                                        | delta        | echo         |
   |                                        v              v              |
   |  ADC --> ADC FIFO --> mz_rx front end (DC, gain, echo subtraction)   |
   |                          residual --> mz_nlms                        |
   +----------------------------------------------------------------------+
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
  generator, export frames with CRC, marker and switch-over.
- Shaper: four-phase polyphase interpolator, 96 taps, two banks swapped only
  at a symbol boundary.
- Converter FIFOs with start rules, and zero substitution and discard counts
  that keep every sample at its place after an error.
- Echo canceller: 384 taps at each of two receive phases, one pass of 768
  products and 768 coefficient updates per symbol on 16 filter and 16 update
  lanes, delayed LMS with a one-symbol delay, 40-bit saturating accumulation,
  coefficients and delay lines in SRAM behind a RAM wrapper, a clearing pass
  after every reset, APB coefficient access riding on the pass, and work and
  saturation counters.
- NLMS step control: leaky transmit power, a reciprocal from a seed table and
  two Newton-Raphson steps forming mu/(eps + P), four gears and a tracking
  step, freeze, and the hold for 384 symbols after the transmitter turns on.
- Receiver front end: DC removal, gain and echo subtraction.
- Register file with staged configuration committed at a frame boundary or
  at a DATA symbol index, pair reset, counters, sticky interrupt flags, and
  the timing reference hold and move. The C register header is
  `include/mz_regs.h`.
- Trellis decoder (branch metrics, modular path metrics, 48-symbol
  traceback, descrambler), tested on its own and not yet part of the top
  level.
- Back-to-back testbench: two chips through the test loops' echo, channel
  and NEXT responses with the sampling phase applied, checked against the
  fixed-point and floating-point models. Its tests wait for the receive
  units and are listed as known failures.

The equalizer, timing loop, decision unit, sequencer, snapshots and monitors
are specified but not built, so pair states are set through `MODE.MANUAL`.
`doc/known_issues.rst` lists everything that is missing or weak.

## Using it

The test command is:

```
make ci
```

It runs `lint` (Verilator and slang on the full and the one-pair build),
`selftest` (the C model's known-answer checks), `test` (every test of every
testbench, once as listed and once from a random start state), `elab`
(synthesis lint: no latches, loops, undriven or multiply driven nets),
`formal` (SymbiYosys proofs) and `mutants` (deliberate one-line faults in
copies of the RTL). `make synth` synthesizes the full design. `make loops`
regenerates the test loop tables in `dv/tests/cases` and needs Python with
NumPy and SciPy. The tools that run each step, and their versions, are given
in `tools/README.rst`.

`make coverage` runs every test in Verilator and measures line and branch
coverage of the RTL. It fails when a run fails, leaves no coverage data or
the report lacks a line or branch figure. It is not part of `make ci` yet.
The equalizer, decision unit and sequencer are not built, so a figure that
CI enforced would leave them out, and the test plan's cover points are to be
written as covergroups once every unit runs at the top level. Its run time
is a second reason: the Verilator build of the top testbench alone took 53
minutes on a busy shared machine, and under that load `tx_long_jitter` ran
past the 600 s test limit.

The specification is in `doc/`: `interface.rst` (ports, registers,
resets), `datapath.rst`, `echo.rst`, `receiver.rst`, `startup.rst`,
`test_loops.rst`, `verification.rst` and `design_review.rst`.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| ERLE after 30,000 training symbols, short, medium and long loop, lowest pair | 57.34, 56.71, 57.85 dB | at least 55 dB | `make test` (`ec_erle_short`, `ec_erle_medium`, `ec_erle_long`) |
| Products and updates per pair and symbol | 768 and 768 | 768 and 768 | `make test` (`ec_counters`) |
| Bit-exact agreement with the C model | every DAC sample, residual, echo estimate, delta and pass count compared | exact | `make test` |
| Tests (33 top-level and 23 unit test lines, each run twice) | 112 passed, 0 failed | all pass | `make test` |
| Formal proofs (echo schedule, divisor bound, g hold, update hold) | 4 proved, unbounded | all proved | `make formal` |
| Mutants (22 of 30 rows drawn so far) | 18 killed, 4 proved equivalent, 0 waived | every row killed or proved, at most two waived | `make mutants` |
| Line and branch coverage of the RTL, all testbenches | 97.8 % line (831 of 850), 98.5 % branch (869 of 882), points as Verilator counts them | 90 % | `make coverage`, with `tx_long_jitter` completed by hand past its time limit |
| Cells, area, SRAM macros (full design) | 617,773 cells, 14.40 mm2, 108 macros | | `make synth` |
| Echo canceller per pair | 86,851 cells, 2.57 mm2, 27 macros | | `make synth` |
| Worst setup slack at 96 MHz, slow corner | -2.17 ns (missed) | 0 ns or more | `make synth` |

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | Design, file lists `mz_rtl.f`, `mz_sim_models.f` (simulation model of the RAM macro) and `mz_checkers.f` (bound checkers) |
| `dv/` | C reference model, top-level and unit testbenches, tests, loop generator, mutant table |
| `formal/` | SymbiYosys proofs |
| `syn/` | Synthesis constraints |
| `doc/` | Specification and verification documents |
| `include/` | Register header |
| `tools/` | Scripts and notes for the simulator and synthesis |
