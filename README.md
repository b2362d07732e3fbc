# Goderich-DBF

Goderich-DBF is a 16-element return-link digital beamformer and channelizer
tile for a geostationary S-band payload, written in SystemVerilog for one
320 MHz clock on ASAP7. Sixteen 32 Msps element streams are split into 256
user sub-channels each, two beamformer pipes form 2,304 beamlet partial sums
per 4 us step, up to seven tiles add their sums along a cascade, and the last
tile multiplexes 2,048 feeder bins into a 256 Msps feeder stream.

```
 16 x AXIS 32 Msps                                             cascade in
      |                                                            |
 gdb_ingress -> gdb_pfb_a -> gdb_fft_a -> gdb_ctrn -> gdb_bfm -> gdb_csc -> cascade out
                                                                   |
                                        gdb_sw -> gdb_fft_s -> gdb_pfb_s -> feeder out
                                                                   |
                                                                gdb_mon -> result blocks
 gdb_cmd: AXI4-Lite registers, command ring, AXI4 fetch and write-back,
          commit scheduler, scrubber, counters
```

The specification is in `doc/`: `datasheet.rst` (design), `arithmetic.rst`
(fixed-point behaviour), `interface.rst` (ports, registers, commands, tags),
`design_review.rst` (review findings and the tests that cover them) and
`test_plan.rst` (tests, proofs and cover points). The register header is
`sw/include/gdb_regs.h`.

## Repository

| Folder | Content |
|---|---|
| `rtl/` | package, common cells, one folder per unit, `gdb_top.sv`, `.f` file lists |
| `dv/model/` | C reference model of the fixed-point specification, called through DPI-C |
| `dv/py/` | double-precision NumPy model, prototype design, target measurements |
| `dv/tb/` | top-level testbench, the chain testbench in `dv/tb/chain/`, the netlist testbench in `dv/tb/netlist/`, shared AXI models, tile harness and testbench libraries in `dv/tb/common/` |
| `dv/unit/` | unit testbenches |
| `dv/macros/` | simulation models of the ASAP7 memory macros |
| `dv/tests/cases/` | generated prototypes and scenarios |
| `dv/cov/` | cover modules bound into the units, the coverage configuration and report |
| `dv/lint/` | testbench lint waivers with their reasons |
| `dv/mutants/` | mutant table, its drawing script and runner |
| `formal/` | SymbiYosys proofs, their assertion twins and the mutant equivalence check |
| `syn/` | Yosys elaboration, synthesis and timing scripts, layout flow configuration and constraints |
| `sw/include/` | register header |
| `doc/` | datasheet, interface, arithmetic, design review and test plan |

## Running

The test command is

```
make venv && make -j$(nproc) test lint elab formal formal-sva mutants coverage
```

`make venv` puts NumPy and SciPy into `build/venv`. `make lint` runs Verilator
`-Wall` and slang on the shipped build and on every testbench, with the
testbench waivers and their reasons in `dv/lint/`, `make test` runs every unit and
top-level test and prints the measured figures, and `make elab` reads the
design into Yosys and fails on a latch, a combinational loop, or an undriven
or multiply driven net. `make formal` runs the SymbiYosys proofs in `formal/`
and `make formal-sva` their concurrent-assertion twins in Verilator, and
`make mutants` runs the 40 rows of `dv/mutants/mutants.tsv` (deliberate RTL
bugs applied to copies of the tree) against their tests. `make coverage`
runs the unit and top-level tests, merges the coverage file that each run
writes with verilator_coverage, and fails below 90% of lines or branches over
`rtl/`, or on a cover point of `doc/test_plan.rst` without a hit. Its report,
`build/cov/report.txt`, gives the figures per unit and the tests that hit each
point. Every simulation build carries `COV_FLAGS` (Makefile), so make test and
make coverage share one build and one run of each test. The 64-frame run, the
reduced configuration, the proof twins, the netlist testbench and the mutant
copies are built without it, and `make COV_FLAGS= test` builds everything
without it. The cascade progress
proof (`formal/gdb_csc_progress.sby`) closes by induction at depth 3 and takes
about seven minutes. The bank change proof (`formal/gdb_bank.sby`) closes by
induction at depth 3 in under a minute. The feeder bin ownership proof
(`formal/gdb_own.sby`) runs at the reduced configuration and closes by
induction at depth 2 with bitwuzla in two to four minutes. The proofs'
wall-clock limits (20 to 50 minutes) and the mutants' limit of an hour per
build and run are set far above these times, because CI can run on two busy
cores.
`make formal-eqy` proves the waived mutant equal to the original with eqy
and is not part of CI. `bash .ci/run` does all of it from a clean clone.
It runs the test command as `make -k -O`, so every target still runs after
one fails and the output of each job is kept together, and at the end it
prints each make error line of `build/ci.log` with the 25 lines before it.
The Verilator build of each testbench takes its compile jobs from the job
slots of the make that runs it, so `-j` bounds every compile at once.
`VSIM_JOBS` (Makefile) gives each build a job count of its own instead, and
is unset by default.
`make synth` and `make synth-<unit>` synthesize and time the design on ASAP7
outside CI.

`make pnr` lays out the reduced configuration (`GDB_REDUCED` in `gdb_pkg`)
with the stock OpenROAD flow on ASAP7 at 3.125 ns, from `syn/config.mk` and
`syn/gdb_top.sdc`, outside CI. Even reduced, gdb_top holds about a hundred
real multipliers and is far past the 40,000 cells the flow can route here, so
each unit is laid out whole as its own top, two at a time, in the order
gdb_cmd, gdb_csc, gdb_sw, gdb_mon, gdb_ctrn, gdb_ingress, gdb_fft_a,
gdb_pfb_a, gdb_pfb_s, gdb_bfm, gdb_fft_s. `make pnr-<unit>` runs one of them
into `build/pnr/<unit>`. A unit over 40,000 cells is synthesized and timed
before placement instead, and counts as a miss. The constraints give separate
minimum and maximum delays to every port of the laid-out top. A unit's reset
port is timed like its other inputs, buffered after placement and checked for
recovery and removal at both corners. Only the pre-placement runs of
`make synth` cut the synchronized reset, because there it is one unbuffered
net. `syn/pnr_check.py` reads the flow reports of each unit and fails on an
unrouted net, a router DRC violation, negative setup, hold, recovery or
removal slack at the slow (WC) or the fast (BC) corner, a writable array left
in flops past 4,096 bits, or a missing report or section.

`make netlist-test` checks the gate-level netlist of the whole reduced
gdb_top, in Icarus with the ASAP7 cell models of the platform and in Verilator
with the cells' Liberty functions, and in both with the macro models of
`dv/macros`. `make netlist-synth` writes the netlist with `syn/synth.tcl` at
`GDB_REDUCED`, module hierarchy kept, into `build/netlist/synth`, where a
synthesis of the full-size tile cannot overwrite it. The flow's own synthesis
reads the same RTL onto the same libraries but flattens the whole tile first,
and on the reduced tile it did not finish in the time of an earlier release,
so it is not used here.

`make netlist-x` starts the netlist from X in Icarus, holds reset for 8 cycles
and fails on an X or Z on any of the 15 control outputs (every TVALID and
TREADY, every AXI4 and AXI4-Lite valid and ready output, irq_o) from the last
reset cycle through the 400 cycles after it. A copy of that testbench that
never asserts reset failed with 231 unknown samples, so the check does see an
X on these outputs.

`make netlist-single` runs the single test of the top-level testbench at the
reduced configuration (test-top-reduced-single) against the C model in
Verilator, with the netlist in place of the RTL and without the stream
assertions and cover points, which bind to RTL internals. `NETLIST_TEST`
selects another test of the reduced configuration, and `make netlist-test`
runs netlist-x and then the single, commit and sched-driver tests, which need
no RTL probe (`NETLIST_TESTS`). Verilator takes the netlist after `make
netlist-flat`, where `syn/flatten.tcl` replaces every cell instance by the
cell's function from the ASAP7 Liberty files that synthesis mapped onto and
writes gates, flops and assigns inside the module hierarchy of the netlist
(`build/netlist/flat`). Nothing is synthesized again from the RTL, and the
memory macros remain black boxes for the models of `dv/macros`. The conversion
fails if a cell is left or an output is undriven because its Liberty function
is missing. Verilator has no X, so there every flop and RAM word starts from a
random value (`+verilator+rand+reset+2`), and the X check is left to Icarus.

The top-level tests drive the chip through its control and memory ports and
check every cascade beat, feeder sample and counter against the C model. A
step is 1,280 cycles.

| Target | What it runs |
|---|---|
| test-top-single | tail of one, all 2,304 slots mapped, 52 steps |
| test-top-mid | position 3 of 7 with three upstream tiles, upstream skew up to 32 beats both ways, cascade TREADY low one cycle in 64, 30 steps |
| test-top-accuracy | tail of seven with the scenario in `dv/tests/cases`, 64 steps, then the accuracy figure |
| test-top-jitter | tail of two, lane jitter and skew, feeder TREADY four cycles in five, upstream skew alternating +64 and -64 beats, 30 steps |
| test-top-onesub | all slots on sub-channel 255, a commit, a spread of slots on sub-channel 0, feeder bins 0, 1 and 2,047 |
| test-top-clip | full-scale input with worst-case weights, every saturation counter, 28 steps |
| test-top-reset | reset nine steps into a run, a write in the first cycle after it, a full restart, 30 steps |
| test-top-commit | 26 steps on each bank around a commit, then a wload ending in SLVERR with a commit queued behind it |
| test-top-lanes | four enabled lanes, then a lane that stops, is disabled and realigns |
| test-top-lanes-overflow | the same, with counter 18 against the model, given the cycle in which each lane's seventeenth sample after the stop is accepted |
| test-top-mapecc | a map word with a double-bit error, then re-maps to the same and to a free bin |
| test-top-mapzero | a bin written for 30 steps, its slot's active map word with a double-bit error for 30 steps (bin zero), then rewritten |
| test-top-casc-disable | head of two disabled in mid-step with cascade TREADY low and with it high, and enabled again while the held beat waits |
| test-top-sched-head, -mid, -tail | commit while enabled at positions 0, 3 and 6 of seven, swap at frame 42, 264 steps |
| test-top-sched-late | commit at the head during step 253 of frame 41, refused with LATE |
| test-top-sched-tagerr-mid, -tail | wrong frame tag on upstream beat 0 of step 252, the tile still swaps |
| test-top-sched-unannounced | position 3 armed with the chain silent, commit cancelled |
| test-top-sched-missed | tail not armed while the chain swaps, degraded until the chain returns to its bank, 520 steps |
| test-top-sched-stranded | disable, preset and a past frame end a commit, then a commit swaps |
| test-top-sched-busy | wload and map to sealed banks refused with BANK_BUSY until COMMIT_DONE |
| test-top-sched-driver | tail, full-bank wload, 64 maps and a commit while traffic runs |
| test-top-sched-edge-head | three commits around the head's late limit, one per frame |
| test-top-sched-edge-mid, -tail | commit in the last cycles before the decision point |
| test-top-sched-casc | upstream steps of another frame and past the skew FIFO, with and without an announcement in flight |
| test-top-sched-cycle-head-late | head, commit executed in the cycle step 252 of frame 41 starts, refused with LATE |
| test-top-sched-cycle-head-ontime | head, commit executed in the cycle before, swap at frame 42 |
| test-top-sched-cycle-mid, -tail | commit executed in the last cycle of frame 41 at positions 3 and 6, swap at frame 42 with the chain |
| test-top-sched-cycle-mid-late | position 3, commit executed at the decision point of frame 42, LATE, the chain swaps without it |
| test-top-sched-casc-lag | upstream steps 30 and 252 sent 236 cycles late, so two steps each lag past the local wait, and a step of an older frame, every beat and counter 31 after each of them against the model's pairing by beat timing |
| test-top-sched-casc-wait | position 3, one upstream step at each lag of 72 to 79 and 151 to 158 cycles, every beat and counter 31 after each against the model's pairing by beat timing |
| test-top-mon | beacon plane wave on a tail of one, sum and difference beams in slots 2,300 to 2,302 on sub-channel 12 over 4 frames, pointing estimate from `dv/py/mon_pointing.py` |
| test-top-mon7 | the same beacon on a tail of seven, with four upstream steps flagged degraded |
| test-top-mon-head, -mon-mid | the beacon of seven tiles at positions 0 and 3, mon result against the C model, 2 frames |
| test-top-mon-stall | the same at position 1 with cascade TREADY low on a monitored beat of every step and 3 cycles in 97 |
| test-top-monrules | mon field checks, mons refused while another is armed or integrating, a mon ended by the disable whose block write fails, a window across a swap with a slot on another sub-channel, frames 0xFFFE to 0x0002, and a commit right behind a mon in mid-frame, on time |
| test-top-stats | stats with and without clear while clip, saturation and weight error counters run, then a block write that fails |
| test-top-wgterr | double-bit weight errors in a live and a standby slot, then the scrubber on single-bit weight, map and shadow errors and double-bit errors |
| test-top-scrub-table | head of two with traffic on bank 0, a remap and a wload writing standby rows with single-bit errors 4 and 3 cycles after the scrubber read them, each write-back dropped, then bank 1 committed and checked against the new data |
| test-top-scrub-swap | head of two, row 0 of bank 1 with two single-bit errors read by the scrubber 3 cycles before bank 1 becomes active at frame 42, both write-backs dropped and each word corrected once at the next visit, 268 steps |
| test-top-ports | AXI4-Lite reads with RREADY low, memory reads answered out of ID order, feeder disable under backpressure, element FIFO overflow on fifteen lanes at once |
| test-top-buserr | control port SLVERR, then SLVERR and DECERR on descriptor fetches, table reads, status writes and stats blocks, DECERR and OKAY on mon blocks, each outcome against the model or the interface rule |
| test-top-chain | three real tiles as head, mid and tail, a commit that swaps all three at one step, a commit late at the head that mid and tail cancel |
| test-top-chain-cut | the head of three disabled in step 252 while its link to the mid is held, the mid's cut and silent steps, the head back at the next frame |
| test-top-hitless | tail of one at full load for 64 frames, a commit at every frame boundary after a full wload and 512 maps while traffic runs |
| test-top-reduced-single, -commit, -sched-driver | single, commit and sched-driver at the reduced layout configuration, with their own build in `build/top-reduced` |

The unit tests are listed in `doc/test_plan.rst`, and `make test-plan`, part
of make test, fails when a test target, formal task, assertion twin, check
or cover point has no line there, or when a test of TOP_KNOWN or a task of
FORMAL_KNOWN is not named in the known issues below. The top-level testbench
starts every test through `GDB_TB_TEST`, which runs it in a fork of its own,
because Verilator emits a fork branch as a function of its own and then
splits the generated C++ into files that compile in parallel. A test called
directly is inlined into the main block, and with every test inlined there
one 11 MB file compiled on one core for about 30 minutes. Now the largest
generated file holds 1.5 MB, and the whole build of `build/top/Vgdb_tb_top`
(the prerequisite of every `test-top-*` target)
takes about 9 minutes of CPU time with coverage, at `-O1` with its slow-path
code at `-O0`, where `-O1` throughout took about 14 (table below).
A new test is a
task in a `dv/tb/gdb_tests_*.svh` file, started through `GDB_TB_TEST` in the
dispatch of `dv/tb/gdb_tb_top.sv` and named in `TOP_NAMES` of `dv/tb/top.mk`.
The full-size top-level build and the chain builds fail when a generated C++
file is larger than `VSIM_CPP_LIMIT` (12 MB). The reduced top-level build is
not checked. With coverage, the coverage registration fills
slow-path files of 7.6 MB (top testbench) and 11 MB (three tiles).

The 64-frame run is the longest job of CI and sets its length on a small
machine, so `.ci/run` names `test` as the first goal, `test` names
test-top-hitless first, and test-top-hitless builds its testbench inside its
own recipe. make starts the recipe of a target whose prerequisite it has just
built only on its next pass over the goals, after it has started every other
job it can reach, so with the build as a prerequisite the 64-frame run
started last. Every simulation build compiles its slow-path code
(constructors and the coverage registration) at `-O0` (`VSIM_OPT_SLOW`) and
the rest at `-O1` (`VSIM_OPT`). The 64-frame build (`build/chain/chain1`) sets
`VSIM_OPT := -O2` for itself, because its run takes far longer than its
build. The top-level testbench stays at `-O1`, because `-O2` did not shorten
test-top-single. `make formal` runs at most one proof
file per core (`FORMAL_JOBS`) and `make mutants` one row per core
(`MUTANT_JOBS`, at most four). The command unit testbench builds at `-O0`
(`dv/unit/cmd/unit.mk`), because its model compiles for minutes and its
test runs for seconds, and its watchdog ends a hung mutant after 20 ms of
simulated time, ten times a passing run. A mutant row copies the runtime library objects of its
test's base build instead of compiling them again.

The CPU times of the parts of CI were measured one target at a time with
`/usr/bin/time` under `nice` on the shared eight-core machine, and are given
in the following table.

| Part | Target | CPU time |
|---|---|---|
| One-tile chain build, `-O2` and slow path `-O0` | `build/chain/chain1/Vchain1` | 280 s (236 s with `-O1` throughout) |
| 64-frame chain, first two frames (969,717 cycles) | test-top-hitless with `+frames=2` | 40.2 s (53.9 s with `-O1`) |
| 64-frame chain, whole run (21,285,877 cycles), passed | test-top-hitless | 884 s |
| One-tile chain, six frames (2,280,437 cycles) | test-top-hitless6 | 99 s |
| Top-level testbench build with coverage, `-O1` and slow path `-O0` | `build/top/Vgdb_tb_top` | 518 s (848 s with `-O1` throughout) |
| Its slow-path file with the coverage registration, one compile job | `build/top/Vgdb_tb_top` | 52 s (379 s at `-O1`) |
| test-top-single (238,582 cycles), coverage build | test-top-single | 19.4 s (9.6 s without coverage) |
| The 46 tests then in `TOP_NAMES` (before test-top-sched-casc-wait) with `make -j4`, three of them then known failures (test-top-scrub-table, -scrub-swap and -sched-casc-lag), and the Python environment. The current 47 were not timed together | `make venv` and every test-top-* of `TOP_NAMES` | 2,005 s |
| Lint of the shipped build and every testbench | `make lint` | 336 s |
| Elaboration in Yosys | `make elab` | 22 s |
| Switch unit build and run, without coverage, `-O1` | test-sw | 56 s, of which the runtime library is 20 s |
| Base run and the three mutant rows of test-sw, each row with its own runtime library | `make mutants MUTANT_TESTS=test-sw` | 192 s |
| Corner-turn and SECDED proofs | `make formal` with the other files in `FORMAL_EXCLUDE` | 61 s |

The whole 64-frame run took 15 minutes of CPU time at `-O2` on the loaded
machine, after a build of under 5 minutes. The two-frame figures and the
one-tile build were not measured again after the SECDED change below.

`bash .ci/run` was run on a clean clone of this tree, before its last change
(below), confined to six of the machine's eight cores (taskset), beside a
synthesis run at low priority on the same cores and a second clone on the
other two. It passed in 60 minutes of wall time and 214 minutes of CPU time
(user and system, `/usr/bin/time`), and every target but `make mutants` had
passed after 36 minutes. The last 23 minutes went to one mutant row, m32 of
test-cmd, whose hung test ran in the `-O0` build toward the testbench's
watchdog at 400 ms of simulated time, about an hour away. The row was ended
by stopping its simulation, so that run's verdict on m32 does not count. The
watchdog now stops at 20 ms, and on a clean clone of the changed tree test-cmd
passed and `make mutants MUTANT_TESTS=test-cmd` killed every row of test-cmd
but the waived m38, m32 at its watchdog after 180 s of CPU time (753 s of wall
time for the nine builds on six cores). Without the hung row the whole run
takes about 194 minutes of CPU time. The clone on two cores had passed the
64-frame run, the proofs and 57 tests after 71 minutes, with half the mutant
rows still to come, so a run on two cores takes about 100 minutes. That
clone carried the old watchdog, so it was not run to its end.

Most of the CPU time of a top-level test goes to evaluating gdb_top, and two
constructs cost far more under Verilator than their logic. The control server
of the top testbench wakes the test that called it through one event
(`srv_done_event`). Verilator inlines the task `srv` 770 times, and a wait
on each caller's own request number gave every copy a trigger of its own,
which was evaluated and polled in every time step. The SECDED
encoders and decoders form each check bit as the parity of the data bits
under one row of the column table, where a conditional XOR over the data
bits became a chain of one select per data bit in each of the seventy
decoders. The C model computes its check bits the same way. The following
table gives the CPU time of the earlier and the current testbench and RTL,
each pair run side by side on the shared machine with coverage at `-O1`
(the chain at `-O2`), with the same output and verdict in both.

| Test | Earlier | Current |
|---|---|---|
| test-top-single | 56.4 s | 19.4 s |
| test-top-mid | 24.7 s | 9.5 s |
| test-top-sched-head | 86.9 s | 31.6 s |
| test-top-hitless6 | 108.8 s | 99.1 s |

Without coverage, the wait alone took test-top-single from 50.4 s to 14.5 s
and the parity form of the check bits from 14.5 s to 9.6 s (each run under
`perf record`). The one-tile chain has no such wait, so its gain comes from
the SECDED logic and the C model only. What remains is spread over the
units. The beamformer's weight tables and the scrubber, with their decoders,
are still the largest share, about 13% of test-top-single without coverage.

## Features

The features below are built at full size and checked at the top level
against the C reference model, bit for bit.

- Sixteen element lanes with per-lane FIFOs, frame-strobe alignment, a lane
  enable mask, per-element complex gain and delay, clip and saturation counts.
- Analysis bank of K = 256, M = 128 and 12 taps per branch, four groups in
  lockstep, four radix-2^2 SDF FFTs with the circular-shift correction.
- Ping-pong corner turn with two read copies, two beamformer pipes over 2,304
  slots, double-banked weights and maps with SECDED.
- Cascade adder with 80-beat skew FIFOs, tag, beat and bank checks, degraded
  beats and swap announcement latching.
- Channel switch onto 2,048 feeder bins with gain and parity sign, 2,048-point
  inverse FFT at two samples per cycle, synthesis commutator with 24 products
  per sample and a 512-entry feeder FIFO.
- Command ring with chain, pfb load, wload, map, commit, mon and stats,
  every refusal code, bus-error recovery, bank validity after a failed load,
  and feeder-bin ownership kept in a SECDED-protected slot shadow.
  Descriptors are prefetched in bursts and status words are posted.
- Frame-keyed commit scheduler: the head decides every swap and announces it
  in the cascade tag of the last four steps of the frame, every tile swaps at
  the same step or cancels, and late, cancelled and missed commits are
  counted.
- gdb_mon integrates the sum power and the sum-difference cross products of
  three monitor beamlets over up to 65,535 frames and writes a result block
  over the AXI4 manager.
- stats writes a one-cycle snapshot of every counter, with an optional clear
  that loses no event.
- SECDED scrubber over the weights, maps and slot shadow of both banks, in
  cycles the beamformer and the command engine leave free.
- Reset-time sweep of the weight and map banks, 46 saturating counters, ECC
  fault injection for test.

## Layout configuration

The whole tile synthesizes to about 1.1 million cells, far past the 40,000
cells of one layout, so `+define+GDB_REDUCED` selects a reduced configuration
of the same RTL for layout: four elements in one group, K = 64 and M = 32 (a
step of 320 cycles), a 512-bin feeder grid with 256 feeder samples per step,
576 slots of which 512 carry traffic, and four taps per branch in both filter
banks. Datasheet section 8 lists every dimension. The define selects the
dimensions in `rtl/gdb_pkg.sv`, the twiddle tables, the C model
(`dv/model/gdb_dims.h`, compiled with `-DGDB_REDUCED`) and the testbench, and
`make synth-gdb_top SYNTH_DEFINES=GDB_REDUCED` passes it to synthesis. The
prototypes of this configuration are in `dv/tests/cases/reduced`, written by
`dv/py/design_prototypes.py --reduced`.

The configuration keeps the time base in proportion: ten cycles per element
sample, 1.25 cycles per feeder sample, 256 steps per frame, the beamformer busy
for nine tenths of a step, traffic slots equal to feeder bins and one monitor
slot in nine. K is 64 rather than 32 because the analysis FFT is built from
radix-2^2 stage pairs and needs an even number of stages. Four taps per branch
is the smallest count the tap adder trees take, and every tap costs two real
multipliers in gdb_pfb_a and four in gdb_pfb_s. Arrays of more than 3,072
bits are put on macros in this configuration, so the ten analysis history
banks and the two ingress delay lines do not become 47,000 flops.

## Measured results

Every figure below was measured by the make target named beside it. The
targets are those of the requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Tail output error against the double-precision model, seven tiles, 112 elements, tones at -12 dBFS | at most -60 dB | -78.5 dB | `make test` (test-top-accuracy) |
| Flatness of a 1 MHz channel over 0.906 MHz, double-precision model | 0.5 dB p-p | 0.001 dB p-p | `make test` (test-py) |
| Flatness of a 4 MHz channel over 3.906 MHz, double-precision model | 0.5 dB p-p | 0.001 dB p-p | `make test` (test-py) |
| Isolation of sub-channel k in k +- 2 and beyond, double-precision model | at least 55 dB | 92.1 dB | `make test` (test-py) |
| Flatness and isolation, shorter sweep of the C model | as above | 0.002 dB p-p, 83.4 dB | `make test` (test-py) |
| Full-bank wload of 2,304 slots at 200 cycles of memory latency | within one frame (327,680 cycles) | 37,281 cycles | `make test` (test-cmd) |
| Full remap of 2,304 slots and a commit at 200 cycles of memory latency | within one frame (327,680 cycles) | 98,045 cycles | `make test` (test-cmd) |
| Scrubber sweep of both banks of weights, maps and slot shadow at its highest rate, beamformer reading 1,152 of every 1,280 cycles | within one frame (327,680 cycles) | 14,939 cycles | `make test` (test-scrub) |
| Worst setup slack per unit at 3.125 ns, slow corner, before placement | 0 ps or more | +798 ps (gdb_csc) to +1,743 ps | `make synth-<unit>` (not in CI) |
| Worst setup slack after the scheduler, scrubber and monitor, 3.125 ns, slow corner, before placement | 0 ps or more | gdb_bfm +405 ps, gdb_cmd +470 ps, gdb_csc +823 ps, gdb_mon +863 ps, gdb_sw +1,647 ps | `make synth-gdb_bfm`, `synth-gdb_cmd`, `synth-gdb_csc`, `synth-mon`, `synth-gdb_sw` (not in CI) |
| Worst setup slack of the whole gdb_top at 3.125 ns, slow corner, before placement, reset tree cut, with the scheduler, scrubber, monitor and switch written flags | 0 ps or more | -1,623 ps, total negative slack -1,790 ns, 1,257,880 cells, with the bin table write of gdb_sw registered (RTL before the upstream absent rule of gdb_csc and the parity form of the SECDED check bits); -1,996 ps before that register | `make synth` (not in CI, 57 minutes of synthesis and 4 of timing on a loaded machine) |
| Worst setup slack of the whole gdb_top (1,125,174 cells) at 3.125 ns, slow corner, before placement, reset tree cut, before the scheduler, scrubber and monitor | 0 ps or more | +171 ps, total negative slack 0 | `make synth` (not in CI, 57 minutes) |
| Synthesis of the whole reduced gdb_top for the netlist checks, hierarchical, on a loaded machine | none set | 645,091 cells with 113 macros, 140,380 um2, 57 minutes (28 minutes of CPU), 1.5 GB peak memory | `make netlist-synth` (not in CI) |
| Conversion of that netlist for Verilator, every cell replaced by its Liberty function | none set | 1,631,411 gates and flops (88,470 flops) and 113 macros in 90 MB of Verilog, 5.7 minutes (5.5 minutes of CPU), 6.3 GB peak memory | `make netlist-flat` (not in CI) |
| Verilator model of the converted netlist with the top-level testbench | none set | Verilator 13.1 minutes (13.1 minutes of CPU on two threads) to 410 MB of C++ in 480 files at 9.2 GB peak memory, then the C++ compile at -O0 in 5.3 minutes (10.5 minutes of CPU) at 2.9 GB. Figures of the build with the planted fault below, whose netlist differs by one assign. The build of the unchanged netlist took 13.5 minutes in Verilator (8.7 GB seen with ps) and 7.0 minutes (11.9 minutes of CPU) in the compile | `make netlist-single` (not in CI) |
| Reduced gdb_top netlist against the C model, tests single, commit and sched-driver | every feeder sample and counter as modelled | single passed, 38,512 cycles, 52 feeder steps and 13,312 samples, 5.2 minutes (4.7 minutes of CPU) in 53 MB. commit passed, 48,523 cycles, 52 feeder steps and 13,312 samples, 6.0 minutes (5.6 minutes of CPU) in 54 MB. sched-driver passed, 100,107 cycles, 264 feeder steps and 67,584 samples, 14.5 minutes (12.6 minutes of CPU) in 56 MB | `make netlist-test` (not in CI) |
| Planted fault in a copy of the converted netlist, bit 0 of feed_tdata_o stuck at 0, test single | the test fails | failed with 6,193 errors, the first at feeder step 2 sample 208 (seen (0,0), expected (1,0) from the model), make stopped with an error | `make netlist-single` with `NETLIST_TB_BLD` and `NETLIST_TB_SRC` on the copy (not in CI) |
| Control outputs of the reduced gdb_top netlist known after reset, Icarus from X | every control output known after reset | all 15 known from the last reset cycle on, 6,015 samples (15 outputs over 401 cycles). Compile 2.0 minutes (1.6 minutes of CPU) in 6.8 GB, run 4.3 minutes (3.6 minutes of CPU) in 2.6 GB | `make netlist-x` (not in CI) |
| Cells per unit at the reduced configuration, flow synthesis | at most 40,000 for a unit laid out whole | gdb_csc 8,076 with 8 macros, gdb_mon 9,508, gdb_sw 26,908 with 8 macros, gdb_cmd 78,950 (worst setup slack before placement -294 ps) | `make pnr-gdb_csc`, `pnr-gdb_mon`, `pnr-gdb_sw`, `pnr-gdb_cmd` (not in CI) |
| Layout of gdb_csc at the reduced configuration, 3.125 ns, WC and BC corners | every net routed, no router DRC violation, no negative setup or hold slack | 8,224 cells and 8 macros synthesized, 10,229 cells placed, 0 unrouted nets, 0 DRC violations; setup +755.7 ps (WC) and +912.9 ps (BC), hold +23.8 ps and +11.0 ps, reset recovery +1,960.3 ps and +2,022.4 ps, removal +52.6 ps and +86.1 ps; 2.3 hours of layout on a loaded machine | `make pnr-gdb_csc` (not in CI) |
| Layout of gdb_mon at the reduced configuration, 3.125 ns, WC and BC corners | as above | 9,508 cells synthesized, 9,884 placed, 0 unrouted nets, 0 DRC violations; setup +794.4 ps (WC) and +1,508.3 ps (BC), hold +29.0 ps and +37.9 ps, reset recovery +1,905.6 ps and +2,009.9 ps, removal +38.2 ps and +82.6 ps; 1.9 hours of layout on a loaded machine | `make pnr-gdb_mon` (not in CI) |
| Hitless commit over 64 frames at full load, 2,304 slots, 63 commits on alternating banks, each after a full wload and 512 maps | every commit sample-exact, no sample dropped | 18,881,280 switch beats and 16,783,360 feeder samples match the model, 63 swaps, no drop, every counter as modelled (21.3 M cycles, 23 minutes on a loaded machine with the earlier `-O1` build, 884 s of CPU time with the `-O2` build after the SECDED change) | `make test` (test-top-hitless) |
| Mutants killed of the 40 drawn | all, at most two waived | 39 of 40 killed, m38 survived and is waived as equivalent (proved with eqy). Rows m01 and m16 left the table when the package dimensions replaced their lines, and m44 and m45 were drawn in their places | `make mutants` in the CI run of section Running (2,795 s, with m32 run again after its watchdog change), `make formal-eqy` |
| SymbiYosys proofs (FIFO flop and RAM builds, SECDED, corner-turn halves, switch writes, cascade step integrity, cascade head-wait bound of 80 cycles, cascade local beats once and in order, exclusive feeder bin ownership, bank change only at the armed frame with one outcome per commit) | proved | 14 proof tasks of the 9 files passed, none listed as known: the preset task of the bank proof without a failure to depth 12 (bounded), cascade progress, cascade order and bank change by induction at depth 3, ownership at the reduced configuration by induction at depth 2 with bitwuzla | `make formal` in the CI run of section Running |
| Line and branch coverage of `rtl/`, every unit test and every top-level test not listed as known | 90% of lines, 90% of branches | 96.4% of lines (4,178 of 4,333), 93.9% of branches (20,680 of 22,034); lowest unit fft_a with 67.3% of lines, lowest branches fft_a with 85.7% and mon with 86.0% | `make coverage` in the CI run of section Running |
| Test-plan cover points hit, same runs | all 104 | 103 of 104; u_cov_bfm.cp_sum_sat cannot be hit (known issues) | `make coverage` in the CI run of section Running |
| Simulation time with coverage against without, CPU seconds | none set | test-scrub 10.7 s against 5.8 s, test-mon 27.5 s against 21.7 s, test-csc 0.66 s against 0.61 s | test-scrub, test-mon, test-csc built with and without `COV_FLAGS` |

## Known issues

Each line names a feature not yet built, a missed target, or a weakness found
by tests or review.

| Item | Kind | Detail |
|---|---|---|
| Cover point at zero | not hit | `u_cov_bfm.cp_sum_sat` (beamformer sum saturation) is listed in COV_KNOWN of `dv/cov/cov.mk`, which make coverage reports without failing. No stimulus can hit it: each part of a product of an 18-bit sample and a 16-bit weight is at most 2^33, so the sum of 16 shifted by 15 is at most 2^22 and never reaches the 24-bit limit (datasheet, section 3.4), and counter 21 reads zero by construction. The other twelve points that were at zero are now hit: the memory port and control port responses by test-top-buserr, the mon block write with SLVERR by test-top-monrules, and `u_cov_csc.cp_local_discarded` by test-csc, where all 827 hits fall in the case that sets the enable again while a beat is held and the local beats of a step begun while disabled are dropped (the test checks that the step carries no beat). These hits were read by `dv/cov/cov_report.py` from the coverage files of test-top-buserr, test-top-monrules and test-csc alone, and make coverage was not run after them. |
| Coverage gaps | weakness | gdb_fft_a_twiddle.sv holds 130 table entries that no twiddle exponent of the 256-point transform reaches, so fft_a lines stay near 67% without an exclusion. Branches of cmd (88.7%), csc (89.0%), fft_a (85.7%) and mon (86.0%) are below 90% in make coverage, although the design as a whole is at 93.9%. |
| CI length | missed target | The requirements aim at half an hour for CI with coverage, proofs and mutants, and CI must end well inside 120 minutes on two cores. On six cores `bash .ci/run` passed in 60 minutes, 36 minutes for every target but the mutants, and 214 minutes of CPU time, of which about 20 were a hung mutant that now stops at its watchdog (section Running). On two cores a run takes about 100 minutes, estimated from the CPU time and from a clone on two cores that had passed the 64-frame run, the proofs and 57 tests after 71 minutes. Most of the time goes to the mutant builds (51 of them, the command unit's nine at about two minutes of CPU each), the top-level testbench build and tests, the proofs and the 64-frame run (15 minutes of CPU). The top-level tests now take about a third of their earlier CPU time (section Running), the scrubber race tests pass in 33 s and 83 s, and the simulation builds share the job slots of make. Half an hour is not reached on six cores, and about 100 minutes on two cores is inside the limit but not well inside it. |
| Coverage registration file | weakness | With coverage, Verilator puts the registration of every coverage point of the three-tile testbench into one slow-path file of 11 MB, which compiled for about 9 minutes on one core at `-O1`, so the three-tile build took 704 s. The top testbench has one such file of 7.6 MB. Slow-path files now compile at `-O0`, and the three-tile build was not timed again. |
| make pnr | missed target | Two units have a finished layout at the reduced configuration, both passing every check of `syn/pnr_check.py` (gdb_csc and gdb_mon, figures above). gdb_csc took three attempts: the first stopped at clock-tree hold repair (buffer limit, hold -82 ps into its FIFO macros, because the minimum input delay left out the partner's clock tree), the second was stopped in routing, the third finished. gdb_sw (26,908 cells, 8 macros) was stopped in macro placement and not run again, gdb_cmd (78,950 cells) is over the cell limit (row below), and gdb_ctrn, gdb_ingress, gdb_fft_a, gdb_pfb_a, gdb_pfb_s, gdb_bfm and gdb_fft_s were not run, because one layout took about two hours on the shared machine. The recovery and removal figures of the first gdb_mon report read 0.0, because the report script printed path slack in seconds; it now prints ps, and the reports above were written by the corrected script. |
| gdb_cmd layout size | missed target | At the reduced configuration gdb_cmd synthesizes to 78,950 cells (make pnr-gdb_cmd), over the 40,000-cell limit for layout, so it is not laid out. Before placement its worst setup slack at the slow corner is -294 ps (total -364 ns), from input port bfm_pos_i[11] to counter flop u_cnt.count_q[1026], through 11 logic levels and a chain of 34 buffers that spreads one decoded event to the counters. |
| Unit boundary hold | weakness | The minimum input delay of a unit (150 ps) assumes the partner flop sits behind a clock tree of about 100 ps insertion delay, as in these layouts. Hold across unit boundaries is only as good as that assumption until the units are placed together. |
| Macro timing views | weakness | The fakeram and fakeregfile macros have one timing view, which both the slow and the fast corner use. |
| make netlist-test | limitation | The netlist of the whole reduced gdb_top runs against the C model in three tests only, the single, commit and sched-driver tests that the RTL also runs at the reduced configuration (figures above). Verilator could not take the netlist with the ASAP7 cell models of the platform (one module instance per cell, still converting after 40 minutes at 6.7 GB), so `syn/flatten.tcl` first replaces every cell by its function from the slow-corner Liberty files. That those functions agree with the cell Verilog models that netlist-x uses was not checked cell by cell. One planted fault was run on the netlist (a stuck output bit, figures above), and the power of these tests to find subtler faults rests on the RTL mutants. A full run takes about an hour and a half on a loaded machine before the first test (synthesis, conversion, Verilator and compile) and about 26 minutes more for the three tests, and the model is compiled at -O0. Before the whole tile, the hierarchical gdb_csc and gdb_ctrn netlists were converted on their own with the whole unit flattened, and each passed the single test with the other units as RTL (`NETLIST_TB_SRC`). These netlist runs were made on the RTL before the upstream absent rule of gdb_csc, the shared FFT input stage (gdb_fft_in) and the parity form of the SECDED check bits, and were not repeated after them. |
| Netlist tests that probe the RTL | limitation | In a netlist build (`GDB_NETLIST`) the probes of the beamformer, the enable and the scrubber row are left out. test-top-casc-disable, -scrub-table and -scrub-swap then fail as soon as they need a probe, the edge and cycle tests find no step timing, and the beamformer timing print stays zero. |
| Unwritten RAM words in the X check | weakness | The macro models fill every word with random values at time zero, so netlist-x cannot see an X read from a word that was never written. Its 15 outputs are checked with every input idle, for 400 cycles after reset. |
| Lane enabled in mid-run | weakness | The lane joins alignment only at the next realignment. |
| Cascade stalls | weakness | Downstream TREADY stalls use the same FIFO room as the skew, so stalls and skew together must stay within about 64 cycles per step. |
| Weight error log | limitation | WGT_ERR_LOG and MAP_ERR_LOG keep the first error of a cycle only, maps before weights. Counters count every error, and the WGT_DED and MAP_DED interrupts are raised from the counter increments, so both are raised when both kinds of error are read in one cycle. |
| Switch written flags | weakness | The flags that make an unwritten feeder bin read zero are 8,192 flops with their decoders and read multiplexers. They take gdb_sw from 65,224 to 105,572 cells and from 30,612 to 36,617 um2 (make synth-gdb_sw), and add 8,192 loads to the reset net. |
| Memory macro use | weakness | The ingress delay RAMs use 28 of 64 bits of their register-file macros, and the 12 analysis coefficient RAMs take one macro each. Neither is packed. The two ingress multipliers read their delay lines at independent delays, so a shared macro would need a second read port, and the coefficients arrive one word per cycle on a table port without backpressure, while a packed row on a macro without write masks would need a read-modify-write per word. |
| Scrubber in the C model | weakness | The C model has no scrubber. Top-level tests that inject ECC faults turn the scrubber off, except test-top-wgterr, test-top-scrub-table and test-top-scrub-swap, which check the scrubber's own counters, log and interrupt against the fault list they injected. Counter 44 is exact in test-top-wgterr and test-top-scrub-swap. In test-top-scrub-table it is only bounded by the 3 injected words, because the commands rewrite every injected word and whether a write-back went out first depends on the cycle. The model counts a corrected read at every step, so test-top-scrub-swap bounds the chip's corrected-read counters by the model's. |
| Disable on the tail | weakness | A disable drops the step in flight in every unit (datasheet, section 2.2). On the synthesis side the flush of gdb_fft_s is checked by test-fft_s only. No top-level test re-enables a tail after a disable in mid-step and compares the feeder output that follows against the model. |
| Cascade cut step late | weakness | After an upstream cut, the first local beat past the cut waits out the 79-cycle limit, so the rest of the cut step leaves the downstream tile up to 79 cycles late, beyond the 64-beat skew budget of the next tile. A cut less than 256 cycles before the first local beat of the next step makes that step late as well. The silent steps after it leave on time by the upstream absent rule (datasheet section 3.5), and the step in which the upstream returns pairs whole when its beats lead the local ones. test-top-chain-cut passes at its hop latency of 48 and, run by hand, at the default of 16, where the tail still paired every beat of the late cut step. |
| Upstream back behind the local stream | weakness | When an absent upstream returns behind the local stream, the local beats that reach the FIFO head before its first beat is taken leave alone. The C model pairs the whole returning step, so a chain test with the upstream behind at its return would differ from it. test-csc runs the case and allows either outcome for the first 48 beats, and in test-top-chain-cut the head's beats lead the mid's. |
| Cascade proofs | limitation | The progress proof assumes the downstream always ready and a local stream of whole steps in order, with frame and step fixed. Stalls are covered by simulation only. |
| Port flops | weakness | No assertion can show that a port comes from a flop. The rule for elem_tready_o, m_axi_rready_o and s_axil_arready_o is kept by the direct connections, and the assertions compare each port with its flop. |
| AXI4-Lite reads | weakness | A read address is taken only while no read data waits, so reads run at one per two cycles. |
| Scrubber uncorrectable count | weakness | Counter 45 counts an uncorrectable word at every sweep that visits it, so one word left in place is counted about once per sweep. SCRUB_ERR_LOG keeps the first word logged. |
| Late limit cycle | weakness | The edge tests bracket the late limit in a window of five cycles. The cycle tests (test-top-sched-cycle-*) hit it exactly, on one seed, by timing the doorbell from two hierarchical probes of the beamformer instance (u_bfm.pos_o and u_bfm.sched_i in gdb_top), whose names come from the unit testbenches and are not given in the interface document. |
| Cascade beat timing | weakness | The C model pairs cascade beats by their cycles in test-top-sched-casc-lag and test-top-sched-casc-wait only (test plan, section 6). The other tests pair by the untimed rules, counter 31 is not compared in test-top-sched-casc, and no lag is run with an upstream break, an overflow or backpressure. |
| test-top-sched-casc-lag | failing test | Every beat of the run matches the model's pairing by beat timing, the 1,074 beats of steps 31 and 253 sent alone and the 78 paired after them included. Counter 31 reads 1,128 after step 10 where the model counts 1,075 (5,580 against 5,527 at the end). Step 10 carries an older frame tag on every upstream beat, so all its local beats leave alone. The model counts beats 0 to 1,074, which leave on the full local FIFO and, for beat 1,074, on the wait, and sends the other 77 uncounted from the cycle in which beat 0 of upstream step 11 is taken, on time. Before the upstream absent rule of gdb_csc (datasheet section 3.5) the chip counted six more of them, as the model does when every upstream beat is taken six cycles later (next row), and read 1,081. Under that rule the beats left queued after the wait marks the upstream absent leave counted in the step gap, 47 more, and the model's timed pairing does not apply the rule yet. |
| test-top-sched-casc-wait | failing test | The chip pairs as the model does with every upstream beat taken six cycles later, in all 16 steps, and did so in test-top-sched-casc-lag before the upstream absent rule. At a lag of 72 cycles both pair every beat and at 79 both send beats 0 to 1,073 alone and pair the rest. At 73 to 78 the chip sends beats 0 to 1,073 alone and counts them, where the model pairs every beat. At 151 both pair from beat 1,074 and at 158 both from beat 1,075, and at 152 to 157 the chip sends beat 1,074 alone where the model pairs it. Counter 31 reads 16,117 against the model's 9,667. The model takes the cycle in which an upstream beat is taken at the cascade input and the local beat's nominal output time (interface section 5) and lets the two meet in the same cycle, because the specification gives no latency from either to the heads of the FIFOs. The testbench's timing print puts the beamformer's beat 0 four cycles before its nominal time, which interface section 5 allows, and which would account for four of the six cycles if the local FIFO counts beats from then. Either the datasheet gives both latencies and the model takes them, or the chip pairs by the nominal cycles. |
| 64-frame run time | weakness | test-top-hitless simulates 21 M cycles of the full gdb_top. Built at `-O1`, before the SECDED change (section Running), it took 16 to 23 minutes of one core, depending on the load of the machine. Its build is now at `-O2`, where the first two frames took 40.2 s of CPU time against 53.9 s at `-O1`, and the whole run took 884 s of CPU time on a loaded machine. A build with two Verilator threads (CHAIN1_THREADS=2) did not shorten test-top-hitless6 on a loaded machine: it had not finished after 30 minutes, where the one-thread build took 12.4 minutes, and it had used four times the CPU time. No run on an idle machine was made. |
| Waived mutant | weakness | Row m38 of the mutant table survives its test and is waived as equivalent. eqy proves the mutated gdb_cmd_fetch equal to the original from reset (`make formal-eqy`, not in CI). |
| Ownership proof size | limitation | gdb_own proves ownership at the reduced configuration (512 traffic slots, 512 bins) only. At full size (2,048 slots and bins) the same induction with bitwuzla had not finished after 25 minutes on a loaded machine, and with yices after 10. The reduced build has 9-bit bins in 11-bit map and shadow fields, where the full build has none to spare. |
| Ownership and bank proofs | limitation | The ownership proof runs with the scrubber and ECC injection off, and with every RAM replaced by the harness's copies of two watched slots. A shadow read of any other slot is assumed to return a word whose bin neither watched slot holds, which is the property itself for that pair of slots. The bank proof proves the preset in the cycle of a decision point to depth 12 only, models the ENABLE register, and checks a wload while the command engine waits for its fetch, without the fetch itself. |
| Scrubber races at the top level | weakness | test-top-scrub-table and test-top-scrub-swap time each race from probes of gdb_cmd_scrub, gdb_bfm_tables and the command's table port (test plan, section 2), so they run on the RTL only and fail at their setup on a netlist. Each drop is hit at one timing, in the middle of its window of 4 to 7 cycles (interface document, section 2.4), on seeds 1 to 3. test-top-scrub-table runs its memory without backpressure, because the race is timed from a calibration of the same commands on other rows. Both run as the head of two: with wb_drop tied low in gdb_cmd_scrub the scrubber wrote a stale map word and a stale weight back after the commands, which a tail's feeder output did not show and the head's cascade output did (beats 400 and 600 from step 4 on). |
| One bin at a tail's feeder output | weakness | A fault confined to one feeder bin can vanish in the synthesis bank. In a copy of the scrubber with its table-write drop tied low, run as a tail in test-top-scrub-table, a stale map word and weight written back after the commands left every feeder sample equal to the model, because the synthesis rounds most of one small bin away, so the scrubber race tests run as the head of two and compare every slot at the cascade output. test-top-mapzero (with a feeder RMS floor of 2 LSB) and test-top-mapecc judge one bin at a tail's feeder output, and whether every one-bin fault of their size shows there was not checked. |
| Unit testbench checks | weakness | The testbench lint found outputs that no check reads: the cascade unit testbench never checks its upstream TREADY, and the scrubber unit testbench never checks the owned flag. Both are waived with that reason in `dv/lint/gdb_tb_lint.vlt`. |
| Whole-tile synthesis | missed target | make synth of the whole gdb_top gives a worst setup slack of -1,623 ps before placement (1,257,880 cells, 57 minutes, on the RTL before the upstream absent rule of gdb_csc and the parity form of the SECDED check bits). The failing endpoints are the write registers of the gdb_sw bin table and the table flops of gdb_bfm. The path starts at the reset sweep of gdb_cmd and crosses the table arbiter to one AO21x1 at gdb_cmd's table-port output, which drives 110 loads in other units with a slew of 7.6 ns, because the hierarchical synthesis maps each module apart and builds no buffer tree across the unit boundary. Registering the bin table write inside gdb_sw_tbl moved the worst slack from -1,996 ps to -1,623 ps but left that net. The fix is a flop on the table port at gdb_cmd's output, which adds a cycle to every table write and moves the scrubber's write-back timing (interface section 2.4), and was not made. The units close at 3.125 ns on their own (make synth-gdb_bfm, synth-gdb_cmd, synth-gdb_csc, synth-gdb_sw, synth-mon, synth-gdb_fft_a). |
| Reduced layout size | missed target | The reduced gdb_top is not under the 40,000 cells of one layout. Before technology mapping it holds 524,155 generic gates (make synth-gdb_top SYNTH_DEFINES=GDB_REDUCED, design hierarchy in synth.log), because 109 real multipliers remain: 32 in gdb_bfm, 32 in gdb_fft_s, 16 in gdb_pfb_s, 8 each in gdb_pfb_a, gdb_fft_a and gdb_ingress, 4 in gdb_sw and 1 in gdb_mon. The inverse FFT alone needs four per stage after the first, so no set of dimensions that keeps every unit gets there, and the layout has to go unit by unit. Mapped onto ASAP7 it is 634,076 cells and 138,596 um2 (same target, stat.txt). Its slack was not measured, because the timing run had not finished when this release was cut. |
