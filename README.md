# Goderich-DBF 1.0

Goderich-DBF is a 16-element return-link digital beamformer and channelizer
tile for a geostationary S-band payload, written in SystemVerilog for one
320 MHz clock on ASAP7. Sixteen 32 Msps element streams are split into 256
user sub-channels each, two beamformer pipes form 2,304 beamlet partial sums
per 4 us step, up to seven tiles add their sums along a cascade, and the last
tile multiplexes 2,048 feeder bins into a 256 Msps feeder stream.
Per-element fine delay calibrates path delay differences between elements to
1/256 of a sample across the whole band.

This is release 1.0 with the first item of the later work, per-element fine
delay, added. Every feature of the requirements is built at full size,
wired into gdb_top and tested there against the C reference model, except the
scrubber, which the model lacks and whose counters, log and interrupt are
checked against the faults a test injects. The known issues below hold no
data corruption or hang.

```
 16 x AXIS 32 Msps                                             cascade in
      |                                                             |
 gdb_ingress -> gdb_pfb_a -> gdb_fft_a -> gdb_fdly -> gdb_ctrn -> gdb_bfm -> gdb_csc -> cascade out
                                                                                 |
                                                                                 +-> gdb_mon -> result blocks
                                                                                 |
                                                                               gdb_sw -> gdb_fft_s -> gdb_pfb_s -> feeder out

 gdb_cmd: AXI4-Lite registers, command ring, AXI4 fetch and write-back,
          commit scheduler, scrubber, counters
```

The specification is in `doc/`, in six documents: Goderich-DBF datasheet
(design), Goderich-DBF fixed-point datapath (fixed-point behaviour),
Goderich-DBF interface (ports, registers, commands, tags), Goderich-DBF design
review findings (review findings and the tests that cover them), Goderich-DBF
test plan (tests, proofs and cover points) and Goderich-DBF build and run
(make targets, CI, build times, layout and netlist flows). The register header
is `sw/include/gdb_regs.h`.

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
| `dv/cov/` | cover modules bound into the units, the coverage configuration and the report script |
| `dv/lint/` | testbench lint waivers with their reasons |
| `dv/mutants/` | mutant table, its drawing script and runner |
| `formal/` | SymbiYosys proofs, their assertion twins and the mutant equivalence check |
| `syn/` | Yosys elaboration, synthesis and timing scripts, layout flow configuration and constraints |
| `sw/include/` | register header |
| `doc/` | datasheet, interface, arithmetic, design review, test plan, build and run |

## Running

The test command is

```
make venv && make -j$(nproc) test lint elab formal formal-sva mutants coverage
```

It lints and elaborates the design, runs every unit and top-level test (with
coverage, except the 64-frame run and the reduced configuration), the
SymbiYosys proofs and their assertion twins and the 42 mutants, and each test
prints its own figures. `bash .ci/run` runs it from a clean clone.
On six of the eight cores of the machine, beside a two-core run on the other
two, that run passed on a clean clone of the release in 33 minutes of wall
time and 174 minutes of CPU time. On two cores a clean clone of the tree seven
commits before the release (before the last register resets and the unit
testbench watchdogs) passed in 88 minutes. The run of this tree before landing
is given in Goderich-DBF build and run, section 3.1.

The following targets are not part of CI.

| Target | What it runs |
|---|---|
| `make synth` | Yosys synthesis and OpenSTA timing of the whole tile on ASAP7 at the slow corner, before placement, as synthesized and again after OpenROAD's pre-placement repair (`make synth-<unit>` for one unit) |
| `make pnr` | layout of each unit of the reduced configuration with the OpenROAD flow, or of its sub-modules for a unit over 40,000 cells, and the checks of `syn/pnr_check.py` (`make pnr-<name>` for one unit or piece, `make pnr-synth-<name>` for its synthesis alone) |
| `make netlist-test` | gate-level netlist of the reduced gdb_top, the X check in Icarus and three top-level tests against the C model in Verilator |
| `make formal-eqy` | the waived mutant proved equal to the original with eqy |

The document Goderich-DBF build and run describes every target and its
variables, the CI script and its measured run (section 3), the simulation
builds and their CPU time and speed (sections 4, 9 and 10), and the
synthesis, layout and netlist flows.

## Features

The features below are built at full size and checked at the top level
against the C reference model, bit for bit. The scrubber is the exception,
because the model has none (known issues).

- Sixteen element lanes with per-lane FIFOs, frame-strobe alignment, a lane
  enable mask, per-element complex gain and delay, clip and saturation counts.
- Per-element fine delay from -1 to just under +1 sample in steps of 1/256,
  applied as a phase per sub-channel by four rotators between the analysis
  FFT and the corner turn. Gain, delay and fine delay form a calibration set
  with an active and a standby copy. A CAL_ADOPT write adopts the standby set
  at a named frame or the next frame start, a calibration set bit travels in
  every tag to the cascade, and gdb_csc counts and flags a chain split
  between two sets.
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
- Reset-time sweep of the weight and map banks, 48 saturating counters, ECC
  fault injection for test.

## Layout configuration

The whole tile synthesizes to about 1.26 million cells, far past the 40,000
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
banks and the two ingress delay lines do not become 47,000 flops. The 16
corner-turn RAMs (64 x 36 bits) and the four analysis coefficient RAMs (64 x
18 bits) are smaller, but go on macros in both configurations, because in
flops they took gdb_ctrn to 156,615 cells and gdb_pfb_a to 41,047.

Units of more than 40,000 cells are laid out by their sub-modules, each
instance as a top of its own named `<unit>.<instance>` (Goderich-DBF build
and run, section 7.1). gdb_cmd.wr is the instance of gdb_cmd_wr inside
gdb_cmd_axi. The following table gives the cell count of every unit
and piece after the flow's synthesis at the reduced configuration, measured
with `make pnr-synth-<name>` (the synthesis step of `make pnr-<name>`) on the
commit named. Macros are counted apart from the cells.

| Unit or piece | Cells | Macros | Layout | Commit |
|---|---|---|---|---|
| gdb_cmd | 78,040 | 4 | by sub-module | af6655c |
| gdb_cmd.regs | 4,299 | none | piece | c8ccc54 |
| gdb_cmd.cnt | 33,849 | none | piece | b4c502f |
| gdb_cmd.scrub | 6,244 | none | piece | 1919f09 |
| gdb_cmd.sweep | 123 | none | piece | 1919f09 |
| gdb_cmd.shadow | 7,522 | 4 | piece | 1919f09 |
| gdb_cmd.ring | 16,741 | none | piece | 1919f09 |
| gdb_cmd.wr | 5,126 | none | piece | 1919f09 |
| gdb_cmd.exec | 3,033 | none | piece | 1919f09 |
| gdb_cmd.sched | 604 | none | piece | 1919f09 |
| gdb_cmd.fetch | 6,663 | none | piece | 1919f09 |
| gdb_csc | 8,128 | 8 | whole | fb04266 |
| gdb_sw | 38,629 | 8 | whole | 1919f09 |
| gdb_mon | 9,519 | none | whole | 1919f09 |
| gdb_ctrn | 1,373 | 32 | whole | 4979b10 |
| gdb_ingress | 27,579 | 2 | whole | af6655c |
| gdb_fft_a | 33,746 | none | whole | 1919f09 |
| gdb_pfb_a | 21,051 | 14 | whole | 1a16e40 |
| gdb_pfb_s | 45,514 | 19 | by sub-module | af6655c |
| gdb_pfb_s.core | 3,307 | 19 | piece | af6655c |
| gdb_pfb_s.rot | 3,391 | none | piece | 418bcc0 |
| gdb_pfb_s.sum_re | 19,458 | none | piece | 418bcc0 |
| gdb_pfb_s.sum_im | 19,458 | none | piece | 418bcc0 |
| gdb_bfm | 76,980 | 60 | by sub-module | af6655c |
| gdb_bfm.tables | 7,329 | 60 | piece | af6655c |
| gdb_bfm.dot | 33,437 | none | piece, both dot products | 1919f09 |
| gdb_fft_s | 86,475 | 2 | by sub-module | 1919f09 |
| gdb_fft_s.in | 875 | none | piece | 1919f09 |
| gdb_fft_s.bf0 | 1,627 | none | piece | 1919f09 |
| gdb_fft_s.bf1 | 2,232 | none | piece | 1919f09 |
| gdb_fft_s.bf2 | 8,691 | none | piece | 1919f09 |
| gdb_fft_s.bf3 | 10,027 | none | piece | 1919f09 |
| gdb_fft_s.bf4 | 10,624 | none | piece | 1919f09 |
| gdb_fft_s.bf5 | 10,586 | none | piece | 1919f09 |
| gdb_fft_s.bf6 | 10,749 | none | piece | 1919f09 |
| gdb_fft_s.bf7 | 11,188 | none | piece | 1919f09 |
| gdb_fft_s.bf8 | 11,477 | none | piece | 1919f09 |
| gdb_fft_s.comm0 | 355 | none | piece | 1919f09 |
| gdb_fft_s.comm1 | 448 | none | piece | 1919f09 |
| gdb_fft_s.comm2 | 601 | none | piece | 1919f09 |
| gdb_fft_s.comm3 | 897 | none | piece | 1919f09 |
| gdb_fft_s.comm4 | 1,485 | none | piece | 1919f09 |
| gdb_fft_s.comm5 | 2,652 | none | piece | 1919f09 |
| gdb_fft_s.comm6 | 4,961 | none | piece | 1919f09 |
| gdb_fft_s.comm7 | 412 | 2 | piece | 1919f09 |
| gdb_fdly | 16,009 | none | whole | d0c65bc |

## Measured results

Every figure below was measured by the make target named beside it. The
targets are those of the requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Tail output error against the double-precision model, seven tiles, 112 elements, tones at -12 dBFS | at most -60 dB | -78.5 dB | `make test` (test-top-accuracy) |
| The same with a link delay of up to one sample on every element and the fine delays that cancel it, adopted on every tile | at most -60 dB | -78.6 dB | `make test` (test-top-accuracy-fdly) |
| Phase and amplitude of 15 elements against element 0 at eight sub-channel centres, fractional link delays cancelled by adopted fine delays, measured on single-element beamlets of the chip | within 0.5 degrees and 0.05 dB | 0.186 degrees and 0.0076 dB (159 degrees without the fine delays) | `make test` (test-top-fdly-align) |
| Steps after the frame start of an adoption in a running acquisition until every output equals a model that ran on the new calibration set from the start (datasheet section 3.8) | 24 at the cascade output, about 48 at the feeder (the test holds 48) | 23 at the cascade output, 44 at the feeder (43 on seed 2) | `make test` (test-top-fdly-settle) |
| The same for a change of fine delay alone, gain and integer delay unchanged | as above (the datasheet gives no separate figure) | 0 at the cascade output, 22 at the feeder, on seeds 1 and 2. The rotation follows the analysis transform, so the cascade output takes the new set from the adoption on, and only the synthesis bank at the feeder settles | `make test` (test-top-fdly-settle-fine) |
| Flatness of a 1 MHz channel over 0.906 MHz, double-precision model | 0.5 dB p-p | 0.001 dB p-p | `make test` (test-py) |
| Flatness of a 4 MHz channel over 3.906 MHz, double-precision model | 0.5 dB p-p | 0.001 dB p-p | `make test` (test-py) |
| Isolation of sub-channel k in k +- 2 and beyond, double-precision model | at least 55 dB | 92.1 dB | `make test` (test-py) |
| Flatness and isolation, shorter sweep of the C model | as above | 0.002 dB p-p, 83.4 dB | `make test` (test-py) |
| Full-bank wload of 2,304 slots at 200 cycles of memory latency | within one frame (327,680 cycles) | 37,281 cycles | `make test` (test-cmd) |
| Full remap of 2,304 slots and a commit at 200 cycles of memory latency | within one frame (327,680 cycles) | 98,045 cycles | `make test` (test-cmd) |
| Scrubber sweep of both banks of weights, maps and slot shadow at its highest rate, beamformer reading 1,152 of every 1,280 cycles | within one frame (327,680 cycles) | 14,939 cycles | `make test` (test-scrub) |
| Worst setup slack per unit at 3.125 ns, slow corner, before placement, as synthesized, before the scheduler, scrubber and monitor were added | 0 ps or more | +798 ps (gdb_csc) to +1,743 ps | `make synth-<unit>` (not in CI) |
| Worst setup slack of gdb_bfm, gdb_cmd, gdb_csc, gdb_mon and gdb_sw at 3.125 ns, slow corner, before placement, as synthesized, with the scheduler, scrubber and monitor | 0 ps or more | on commit a00daaf, gdb_bfm +396 ps (254,822 cells), gdb_cmd +38 ps (108,342 cells), gdb_csc +777 ps (8,299 cells, before the two upstream beat fixes of gdb_csc), gdb_mon +880 ps (8,894 cells) and gdb_sw +1,597 ps (105,799 cells). After the pre-placement repair gdb_cmd misses by -7 ps (total negative slack -32 ps at 5 endpoints, 120,538 cells). Its worst path runs from input port bfm_pos_i (frame bit 0) through the 32-bit frame subtraction of the scheduler's late check (a carry chain of 29 MAJx2) and the commit decision into bit 12 of the armed commit's frame register (sched_o), 49 cells of which 5 are repair buffers, and the other four endpoints are the commit outcome register. As synthesized the same path has the +38 ps. The other four units stay positive after the repair (gdb_bfm +397 ps, gdb_csc +809 ps, gdb_mon +855 ps, gdb_sw +1,417 ps). On the RTL that first held the scheduler, scrubber and monitor the figures as synthesized were +405, +470, +823, +863 and +1,647 ps. gdb_bfm took 20 minutes at 1.3 GB peak memory on a loaded machine, the others 1 to 6 minutes | `make synth-gdb_bfm`, `synth-gdb_cmd`, `synth-gdb_csc`, `synth-gdb_mon`, `synth-gdb_sw` (not in CI) |
| Worst setup slack of the whole gdb_top at 3.125 ns, slow corner, before placement, reset tree cut, as synthesized | 0 ps or more | +107 ps, total negative slack 0, 1,335,859 cells, 722,731 um2, on commit 9b28977, where gdb_pfb_a registers each coefficient write at the unit and gdb_pfb_s at the unit and again per RAM. The worst path runs from the table write register of gdb_bfm_tables (tw_q) through one NOR2x1 that drives the write data pins of 84 RAM macros (slew 5.8 ns) into a weight RAM. Synthesis 5,984 s and timing 276 s on the loaded eight-core machine. The pre-placement repair was stopped unfinished, so no repaired figure is given. The run before, on commit 876d307, missed by -1,188 ps, where gdb_cmd's table port register drove 110 loads through one INVx1 (96 coefficient RAM macro pins in gdb_pfb_s, 12 in gdb_pfb_a, one register each in gdb_bfm and gdb_sw) | `make synth` (not in CI) |
| Worst setup slack of the whole gdb_top at 3.125 ns, slow corner, before placement, reset tree cut, after the pre-placement repair, on the RTL before the table port and counter input registers | 0 ps or more | +1,027 ps, total negative slack 0, 1,425,843 cells, of which 164,573 are buffers added by the repair (60,711 cells resized). The worst path lies inside gdb_cmd, from the ring size register to the ring error address register. As synthesized, before the repair: -1,623 ps, total negative slack -1,790 ns, 1,261,270 cells, 230 failing endpoints, every failing path through the unbuffered net at gdb_cmd's table-port output (110 loads, 108 of them coefficient RAM pins in gdb_pfb_s and gdb_pfb_a), which the repair turns into a tree of four buffers with 31 ps of delay | `make synth` (not in CI). The synthesis (77 minutes) and the first timing (5 minutes) ran as make synth on an earlier RTL of the release: before the local copy of the SECDED column table (Yosys writes the same netlist of both SECDED coders before and after it), and before the flush of the beamformer dot products and the synthesis bank pipeline on a disable and the asynchronous resets added to control registers of every unit, which were not synthesized at full size. The repair (20 minutes, 6.2 GB) and the second timing (5 minutes, 5.4 GB) ran `syn/repair.tcl` and `syn/sta.tcl`, the steps make synth now adds, on a copy of that netlist. All on the loaded eight-core machine |
| Synthesis of the whole reduced gdb_top for the netlist checks, hierarchical, on a loaded machine | none set | 482,816 cells with 149 macros, 116,776 um2, 19.6 minutes, 1.4 GB peak memory, on commit 52aed5a (the shipped RTL but for the gdb_csc and gdb_sw fixes that came after it). The earlier netlist of 646,046 cells held the corner-turn and analysis coefficient RAMs in flops | `make netlist-synth` (not in CI) |
| Conversion of that netlist for Verilator, every cell replaced by its Liberty function | none set | 3.6 minutes, 4.9 GB peak memory, 78 MB of Verilog, on commit 52aed5a | `make netlist-flat` (not in CI) |
| Verilator model of the converted netlist with the top-level testbench | none set | Verilator 15.3 minutes at 8.1 GB peak memory, then the C++ compile at -O0 in 14.7 minutes at 2.7 GB, on commit 52aed5a on the loaded machine | `make netlist-single` (not in CI) |
| Reduced gdb_top netlist against the C model, tests single, commit and sched-driver | every feeder sample and counter as modelled | on commit 52aed5a: single passed, 38,422 cycles, 52 feeder steps and 13,312 samples, 5.5 minutes in 51 MB. commit passed, 48,543 cycles, 52 feeder steps and 13,312 samples, 5.4 minutes in 51 MB. sched-driver passed, 100,118 cycles, 264 feeder steps and 67,584 samples, 9.6 minutes. The whole of make netlist-test took 77 minutes on the loaded machine | `make netlist-test` (not in CI) |
| Planted fault in a copy of the converted netlist, bit 0 of feed_tdata_o stuck at 0, test single | the test fails | on the netlist of commit 52aed5a (before the gdb_csc and gdb_sw fixes), with the one flop that drives the bit given a constant 0 in a copy (one changed line): failed with 6,253 errors over 38,422 cycles, the same cycle count as the passing run, the first at feeder step 2 sample 198 (seen (0,0), expected (1,0) from the model), and make stopped with an error. Its own Verilator build took 11 minutes at 8.1 GB and the compile 9 minutes | `make netlist-single` with `NETLIST_TB_BLD` and `NETLIST_TB_SRC` on the copy (not in CI) |
| Converted cell functions against the platform's cell models, every cell type of the reduced gdb_top netlist | every type equal | 79 of 79 types equal (77 combinational at every input combination, 2 flop types over 400 random clocked cycles with set and reset) on the netlist of commit 52aed5a, 17 s. Three faults planted in the converted output were each reported | `make netlist-cells` (not in CI) |
| Control outputs of the reduced gdb_top netlist known after reset, Icarus from X | every control output known after reset | all 15 known in every cycle from the last reset cycle on, with every RAM word starting at X, over 400 idle cycles and a run with a coefficient load, an enable, element samples and register reads (3,655 cycles, 54,720 control samples and 4,693 register and memory-port responses checked while valid, every counter but 36 known), on the netlist of commit 52aed5a. Compile 1.3 minutes in 5.4 GB, run 26 minutes in 2.0 GB (known issues, netlist X check scope) | `make netlist-x` (not in CI) |
| Cells per piece of gdb_pfb_s at the reduced configuration, flow synthesis, and the worst setup slack of each piece at 3.125 ns, slow corner, before placement | at most 40,000 cells per piece, 0 ps or more | gdb_pfb_s.core 3,307 cells with 19 macros (ten 256 x 128 history RAMs, eight 256 x 32 coefficient RAMs, the 128 x 64 feeder FIFO), +1,727 ps, on commit af6655c with the coefficient write registers; gdb_pfb_s.rot 3,391 cells, +1,789 ps; gdb_pfb_s.sum_re and gdb_pfb_s.sum_im 19,458 cells each, +709 ps from a tap input port through a multiplier, on commit 418bcc0. Whole, gdb_pfb_s synthesizes to 45,514 cells (+1,486 ps, commit af6655c), with every array past 3,072 bits already on macros and its 16 multipliers at 18 x 18 bits, so it is laid out by sub-module | `make pnr-synth-gdb_pfb_s.core`, `pnr-synth-gdb_pfb_s.rot`, `pnr-synth-gdb_pfb_s.sum_re`, `pnr-synth-gdb_pfb_s.sum_im`, `pnr-synth-gdb_pfb_s` (not in CI) |
| Layout of gdb_csc at the reduced configuration, 3.125 ns, WC and BC corners | every net routed, no router DRC violation, no negative setup or hold slack | 8,128 cells and 8 macros synthesized, 9,783 cells placed, 0 unrouted nets, 0 DRC violations; setup +728.1 ps (WC) and +906.4 ps (BC), hold +13.4 ps and +8.8 ps, reset recovery +1,999.8 ps and +2,042.4 ps, removal +20.9 ps and +72.6 ps; synthesis 46 s and layout 33 minutes on a loaded machine, on commit fb04266, whose gdb_csc is the shipped one (with the upstream beat fixes) | `make pnr-gdb_csc` (not in CI) |
| Layout of gdb_pfb_a at the reduced configuration, 3.125 ns, WC and BC corners | as above | 21,051 cells and 14 macros synthesized, 22,290 cells placed, 22,825 signal nets, 0 unrouted nets, 0 DRC violations; setup +1,445.1 ps (WC) and +1,842.1 ps (BC), hold +57.1 ps and +1.9 ps, reset recovery +1,767.1 ps and +1,945.4 ps, removal +107.0 ps and +95.2 ps; synthesis 3 minutes and layout 77 minutes beside CI, on commit 1a16e40, whose gdb_pfb_a is the shipped one. This was its second attempt; the first was killed by the kernel for memory in detailed routing | `make pnr-gdb_pfb_a` (not in CI) |
| Layout of gdb_mon at the reduced configuration, 3.125 ns, WC and BC corners | as above | 9,519 cells synthesized, 9,897 placed, 10,073 signal nets, 0 unrouted nets, 0 DRC violations; setup +780.5 ps (WC) and +1,500.2 ps (BC), hold +24.6 ps and +37.5 ps, reset recovery +1,787.0 ps and +1,969.3 ps, removal +29.1 ps and +78.8 ps; synthesis 93 s and layout 81 minutes at 5.9 GB peak on a loaded machine, on commit f8ad322 (the release RTL). The fine delay adds one tag bit to the beats gdb_mon takes and changes no line of rtl/mon | `make pnr-gdb_mon` (not in CI) |
| Layout of gdb_fdly at the reduced configuration, 3.125 ns, WC and BC corners | as above | 16,009 cells synthesized, 16,553 placed, 16,616 signal nets, 0 unrouted nets, 0 DRC violations; setup +785.6 ps (WC) and +1,517.0 ps (BC), hold +35.7 ps and +22.7 ps, reset recovery +1,672.8 ps and +1,890.9 ps, removal +56.6 ps and +88.1 ps; synthesis 201 s and layout 72 minutes at 5.4 GB peak on a loaded machine, on commit d0c65bc (the fine delay RTL of this release) | `make pnr-gdb_fdly` (not in CI) |
| Layouts of pieces and small units on the shipped RTL, reduced configuration, 3.125 ns, WC and BC corners | as above | every one passes every check of `syn/pnr_check.py`, 0 unrouted nets and 0 DRC violations (cells synthesized, setup WC/BC, hold WC/BC in ps): gdb_cmd.regs 4,299 cells, +449.3/+775.1, +23.6/+33.5 (commit c8ccc54, 18 minutes); gdb_cmd.sweep 123 cells, +1,732.3/+1,921.7, +82.6/+42.4; gdb_cmd.sched 604, +374.6/+726.9, +69.7/+42.5; gdb_cmd.exec 3,033, +430.7/+764.8, +37.9/+31.7; gdb_ctrn 1,388 and 32 macros, +1,313.5/+1,634.5, +34.8/+1.7; gdb_pfb_s.rot 3,391, +1,403.5/+1,776.7, +33.1/+55.8; gdb_fft_s.in 891, +858.7/+958.1, +25.6/+51.5; gdb_fft_s.bf0 1,627, +991.5/+1,593.2, +72.3/+43.8; gdb_fft_s.bf1 2,232, +1,277.6/+1,718.2, +12.2/+29.8; gdb_fft_s.comm0 355, +1,829.7/+1,968.3, +27.6/+34.2; gdb_fft_s.comm1 448, +1,811.7/+1,955.6, +17.2/+31.9; gdb_fft_s.comm2 601, +1,810.4/+1,955.1, +22.1/+33.1; gdb_fft_s.comm3 897, +1,817.1/+1,954.9, +18.0/+30.7; gdb_fft_s.comm4 1,485, +1,786.4/+1,943.2, +19.1/+28.7; gdb_fft_s.comm5 2,652, +1,800.7/+1,945.9, +30.1/+28.7; gdb_fft_s.comm6 4,961, +1,763.1/+1,924.4, +30.0/+26.6; gdb_fft_s.comm7 412 and 2 register file macros, +1,776.1/+1,931.8, +40.3/+9.6 in its second attempt with a 20 ps hold margin (the first missed BC hold by -7.4 ps at a register file's write address after detailed routing). Run on commits 5ff6173, 44d0c82, 9b28977, 4963759, f5ba1fd and c8ccc54. The RTL files of every one of these pieces and units are the same on the shipped commit, where gdb_pkg only gained the CAL_STATUS type and a comment on the format of gdb_vtag_t. Each layout took 6 to 14 minutes on the loaded machine, gdb_ctrn 31 and gdb_fft_s.comm6 27 minutes | `make pnr-<name>` for each name (not in CI) |
| Layout of gdb_ingress at the reduced configuration, 3.125 ns, WC and BC corners | as above | 26,973 cells and 2 macros synthesized, 28,463 cells placed, 0 unrouted nets, 0 DRC violations; setup +1,176.2 ps (WC) and +1,698.4 ps (BC), hold +56.6 ps and +7.2 ps, reset recovery +1,690.9 ps and +1,923.3 ps, removal +76.3 ps and +75.1 ps; 2.0 hours of layout on a loaded machine | `make pnr-gdb_ingress` (not in CI) |
| Layout of gdb_fft_a at the reduced configuration, 3.125 ns, WC and BC corners | as above | 33,673 cells synthesized, 33,288 placed, 0 unrouted nets, 0 DRC violations; setup +1,150.4 ps (WC) and +1,877.5 ps (BC), hold +59.5 ps and +27.7 ps, reset recovery +1,836.8 ps and +1,999.5 ps, removal +75.3 ps and +97.4 ps; synthesis 4.5 minutes and layout about 1.9 hours at 10.5 GB peak in detailed routing, on a loaded machine and on the RTL before the renames and register resets of the release | `make pnr-gdb_fft_a` (not in CI) |
| Worst setup slack of gdb_fdly at 3.125 ns, slow corner, before placement, as synthesized | 0 ps or more | on commit a00daaf, full size 58,850 cells, +926 ps (+880 ps and 66,166 cells after the pre-placement repair), and at the reduced configuration 15,178 cells, +1,021 ps (+948 ps and 16,975 cells after the repair). The worst path runs from the sample input through the delay select and the c x d product into the first pipeline register, the phase register of a rotator. An earlier run on an unnamed RTL gave 58,524 cells and +865 ps at full size (+784 ps and 65,856 cells after the repair) and the same reduced figures. The full-size run took 4.6 minutes at 0.5 GB peak memory on a loaded machine | `make synth-gdb_fdly`, `make synth-gdb_fdly SYNTH_DEFINES=GDB_REDUCED` (not in CI) |
| Hitless commit over 64 frames at full load, 2,304 slots, 63 commits on alternating banks, each after a full wload and 512 maps | every commit sample-exact, no sample dropped | 18,881,280 switch beats and 16,783,360 feeder samples match the model, 63 swaps, no drop, every counter as modelled (21.3 M cycles, 23 minutes on a loaded machine with the earlier `-O1` build, 967 s of CPU time with the `-O2` build in the release CI run) | `make test` (test-top-hitless) |
| Mutants killed of the 42 drawn | all, at most two waived | 41 of 42 killed, m38 survived and is waived as equivalent (proved with eqy on the release RTL). m46 and m47 are the rows of gdb_fdly | `make mutants` in the CI run of commit ca733a6 (1,705 s) |
| SymbiYosys proofs (FIFO flop and RAM builds, SECDED, corner-turn halves, switch writes, cascade step integrity, cascade head-wait bound of 80 cycles, cascade local beats once and in order, exclusive feeder bin ownership, bank change only at the armed frame with one outcome per commit) | proved | 16 proof tasks of the 10 files passed in the CI run of commit ca733a6, none listed as known, with the calibration adoption proof (gdb_cal, induction at depth 2 at full size, and its cover task), with the table port register of gdb_cmd in the ownership and bank harnesses: the preset task of the bank proof without a failure to depth 12 (bounded), cascade progress, cascade order and bank change by induction at depth 3, ownership at the reduced configuration by induction at depth 2 with bitwuzla | `make formal` |
| Line and branch coverage of `rtl/` per unit, the unit and top-level tests of `COV_RUNS` (every RTL simulation of make test but the reduced-configuration runs and the 64-frame run), each source line and branch counted once over all its instances | 90% of lines and 90% of branches in every unit | design 99.7% of lines (4,945 of 4,961) and 99.5% of branches (2,636 of 2,649), one branch excluded with its reason, lowest units bfm with 96.7% of lines and csc with 95.7% of branches, in the CI run of commit ca733a6. fdly has 99.5% and 99.1% | `make coverage` |
| Test-plan cover points hit, same runs | every cover point of the test plan | 114 of 114. The beamformer sum saturation, which no stimulus can reach, is an assertion instead (known issues) | `make coverage`, same run |
| Simulation time with coverage against without, CPU seconds | none set | test-scrub 10.7 s against 5.8 s, test-mon 27.5 s against 21.7 s, test-csc 0.66 s against 0.61 s | test-scrub, test-mon, test-csc built with and without `COV_FLAGS` |

## Known issues

Every feature of the requirements is built. Each line names a limitation, a
missed target with its best figure, or a weakness found by tests or review.

| Item | Kind | Detail |
|---|---|---|
| Beamformer sum saturation | limitation | No stimulus can saturate the beamformer sum: each part of a product of an 18-bit sample and a 16-bit weight is at most 2^33, so the sum of 16 shifted by 15 is at most 2^22 and never reaches the 24-bit limit (datasheet, section 3.4). The saturation is therefore asserted never to happen (SumNeverSaturates in `dv/cov/gdb_cov_bfm.sv`, in every build with coverage) rather than covered, and counter 21 reads zero by construction. The 64-frame run, the reduced configuration and the mutant copies are built without coverage, so they do not check it. |
| Coverage per unit | weakness | make coverage now requires 90% of lines and 90% of branches in every unit of `rtl/`, each source line and branch counted once over all its instances, with the unreachable logic excluded in `dv/cov/cov_exclude.txt` (Goderich-DBF build and run, section 1.1). The analysis twiddle ROM now holds only the 127 exponents that the 256-point transform forms (31 at the reduced configuration), so no fft_a line is unreachable. The whole make coverage passed under this rule in the CI run before landing (figures above). On test-cmd, test-scrub, test-fft_a and test-mon with test-top-single, -mon-head, -buserr and -commit, cmd reached 100% of lines and 99.8% of branches, fft_a and mon 100% of both. The earlier branch figures of cmd (88.8%), fft_a (85.8%) and mon (86.3%) were read from the lcov file of verilator_coverage, which counts every point of a line with more than one point as a branch, once per instance, so the three tiles of the chain testbench weighed three times. |
| CI length | weakness | The requirements aim at half an hour for CI with coverage, proofs and mutants, and CI must end well inside 120 minutes on two cores. The CI run of the landing of the previous tree passed in 1,894 s (32 minutes). `bash .ci/run` on a clean clone of commit ca733a6 with an empty HOME passed in 43.1 minutes of wall time and 213 minutes of CPU time at 5.2 GB peak on the eight-core machine, while one layout (and for its first 13 minutes a second) ran beside it. The short-run testbenches now compile at -O0, which saved about 290 s of CPU time over the targets it touches (Goderich-DBF build and run, section 3). No run on eight idle cores and no two-core run of this tree were made. The earlier two-core run of the release took 88 minutes with 174 minutes of CPU time, so 213 minutes suggest about 105 minutes on two cores, close to the 120-minute limit. The largest parts are the 50 top-level tests (2,338 s), the mutant rows (4,301 s of wall time in one job per group), the five three-tile chain tests (1,361 s), the proofs (1,245 s) and the 64-frame run (1,088 s). |
| Coverage registration file | weakness | With coverage, Verilator puts the registration of every coverage point of the three-tile testbench into one slow-path file of 11 MB, which compiled for about 9 minutes on one core at `-O1`, so the three-tile build took 704 s. The top testbench has one such file of 7.6 MB. Slow-path files now compile at `-O0`, and the three-tile build was not timed again. |
| make pnr | missed target | On the shipped RTL, gdb_mon, gdb_fdly, gdb_ctrn, gdb_csc, gdb_pfb_a and 17 pieces have a layout that passes every check of `syn/pnr_check.py` (figures above): gdb_cmd.regs, .sweep, .sched and .exec, gdb_pfb_s.rot, gdb_fft_s.in, .bf0, .bf1 and .comm0 to .comm7. gdb_fft_s.comm7 passed at its second attempt with a hold margin. gdb_csc was laid out after its two upstream beat fixes (commit fb04266). gdb_sw (38,554 cells, 8 macros) has no result on any RTL. Its detailed router takes more memory than the machine leaves beside a second job: two earlier attempts failed on memory beside other jobs, one run on the RTL before the switch beat fix was stopped in detailed routing when that fix landed, and the run on the shipped RTL (commit 1a16e40) was killed by the kernel for memory at 14.9 GB in the first detailed routing iteration (80% done, 4,540 violations), beside the gdb_pfb_a layout and CI. It has to run alone. gdb_pfb_a was killed by the kernel for memory in its first attempt, in detailed routing at 8.9 GB beside gdb_sw, and passed at its second (commit 1a16e40). gdb_ingress and gdb_fft_a passed on RTL before the release's register resets and the fine delay tag bit and were not laid out again. gdb_pfb_s.core, which gained its coefficient write registers, failed its first attempt in the power grid (PDN-0179) and was stopped in detailed routing in its second, where the router took 15 GB on a core of 420 um by 420 um at 10% utilization. It now gets 25% utilization and was not run again. gdb_cmd.wr was in detailed routing when this tree was handed over. No layout was run on this RTL for gdb_cmd.cnt, .scrub, .shadow, .ring and .fetch, gdb_pfb_s.sum_re and .sum_im, gdb_bfm.tables and .dot, or gdb_fft_s.bf2 to .bf8, because a layout takes 6 minutes to two hours, at most two ran at once, and layouts beside each other or beside CI were lost to memory. make pnr as a whole was not run. make netlist-x, make netlist-test, the planted stuck-at copy and make netlist-cells passed on the netlist of commit 52aed5a, whose RTL differs from the shipped RTL in the two gdb_csc upstream beat fixes and the gdb_sw beat fix (figures above). |
| gdb_cmd layout size | missed target | At the reduced configuration gdb_cmd is over the 40,000-cell limit for layout (cell counts in Layout configuration), so it is laid out by sub-module, and the logic of `gdb_cmd.sv` itself, gdb_cmd_cal and gdb_cmd_axi (apart from its gdb_cmd_wr, which is gdb_cmd.wr) are in no layout. Synthesized whole by the flow on commit af6655c, with the registered counter inputs, it meets 3.125 ns before placement at the slow corner by +111 ps (78,040 cells, `make pnr-synth-gdb_cmd`), where the RTL before those registers missed by -294 ps from input port bfm_pos_i through a chain of 34 buffers into the counters. The pieces are timed against their port constraints only, so a path that crosses from one piece into another is checked in that whole-unit synthesis only, before placement. |
| Layout by sub-module | limitation | gdb_cmd, gdb_pfb_s, gdb_bfm and gdb_fft_s are over the cell limit at the reduced configuration, so each is laid out as pieces of one sub-module instance (Goderich-DBF build and run, section 7.1). The logic of their own files is in no layout, and neither are gdb_cmd_cal and gdb_cmd_axi (the memory port's read arbitration, read-data routing and stats block timing), apart from gdb_cmd.wr. By the difference of the counts in Layout configuration that is 2,777 cells of gdb_bfm (stage registers, output logic and the SECDED decoders of the tables), while the pieces of gdb_cmd and gdb_fft_s add up to more cells than the unit synthesized whole. gdb_pfb_s keeps every register, RAM and FIFO in gdb_pfb_s_core, so only wiring and the flush inverter are left out of its pieces. A path that crosses a piece boundary is timed against the port constraints only, and the two dot products of gdb_bfm share one layout. |
| Unit boundary hold | weakness | The minimum input delay of a unit (150 ps) assumes the partner flop sits behind a clock tree of about 100 ps insertion delay, as in these layouts. Hold across unit boundaries is only as good as that assumption until the units are placed together. |
| Macro timing views | weakness | The fakeram and fakeregfile macros have one timing view, which both the slow and the fast corner use. |
| make netlist-test | limitation | The netlist of the whole reduced gdb_top runs against the C model in three tests only, the single, commit and sched-driver tests that the RTL also runs at the reduced configuration (figures above). Verilator could not take the netlist with the ASAP7 cell models of the platform (one module instance per cell, still converting after 40 minutes at 6.7 GB), so `syn/flatten.tcl` first replaces every cell by its function from the slow-corner Liberty files. `make netlist-cells` compares the converted function of each of the 79 cell types of that netlist with the platform's cell Verilog model (every input combination, and 400 random clocked cycles for the two flop types) and finds them equal. It changes one of the set and reset pins of DFFASRHQNx1 at a time, because the model settles a release of both in the same instant in simulator order where the Liberty function leaves it undefined. Every instance of that flop ties one of the two pins, so the case does not arise in the netlist. One planted fault was run on the netlist (a stuck output bit, figures above), and the power of these tests to find subtler faults rests on the RTL mutants. A full run takes about an hour on a loaded machine before the first test (synthesis, conversion, Verilator and compile) and about 21 minutes more for the three tests, and the model is compiled at -O0. Before the whole tile, the hierarchical gdb_csc and gdb_ctrn netlists were converted on their own with the whole unit flattened, and each passed the single test with the other units as RTL (`NETLIST_TB_SRC`). The netlist of the whole tile, its X check and its three tests (figures above) were made on commit 52aed5a, whose RTL is the shipped RTL but for the two gdb_csc upstream beat fixes and the gdb_sw beat fix that came after it, and were not made again. The unit netlists of gdb_csc and gdb_ctrn were run on an earlier RTL and not repeated. |
| Netlist tests that probe the RTL | limitation | In a netlist build (`GDB_NETLIST`) the probes of the beamformer, the enable and the scrubber row are left out. test-top-casc-disable, -tail-disable, -scrub-table and -scrub-swap then fail as soon as they need a probe, the edge and cycle tests find no step timing, and the beamformer timing print stays zero. |
| Netlist X check scope | weakness | make netlist-x starts every RAM word at X (`+gdb_sram_x_fill`, set by the netlist-x rule only) and runs 400 idle cycles, a load of the analysis filter coefficients through the command ring, an enable with the reset defaults, about 2,600 cycles of element samples with register reads, and a disable (3,655 cycles, about 26 minutes in Icarus on the netlist of commit 52aed5a, pass). The synthesis filter coefficients are not loaded, so the feeder data and counter 36 read X and are not checked. The memory port runs only that one load, and the cascade ports of a head or mid tile, commits, adoptions and ECC injection are not run. With no coefficient load at all the first coefficient read is X and turns counters 19, 20, 36 and 46 X, which datasheet section 2.1 rules out by requiring the load before the first enable. |
| Lane enabled in mid-run | weakness | The lane joins alignment only at the next realignment. |
| Cascade stalls | weakness | Downstream TREADY stalls use the same FIFO room as the skew, so stalls and skew together must stay within about 64 cycles per step. |
| Weight error log | limitation | WGT_ERR_LOG and MAP_ERR_LOG keep the first error of a cycle only, maps before weights. Counters count every error, and the WGT_DED and MAP_DED interrupts are raised from the counter increments, so both are raised when both kinds of error are read in one cycle. |
| Switch written flags | weakness | The flags that make an unwritten feeder bin read zero are 8,192 flops with their decoders and read multiplexers. They take gdb_sw from 64,978 to 105,799 cells and from 30,603 to 36,664 um2 (make synth-gdb_sw on commit a00daaf), and add 8,192 loads to the reset net. The smaller figures come from a copy whose read data select ignores the flags, so synthesis removes them. |
| Memory macro use | weakness | The ingress delay RAMs use 28 of 64 bits of their register-file macros, and the 12 analysis coefficient RAMs take one macro each. Neither is packed. The two ingress multipliers read their delay lines at independent delays, so a shared macro would need a second read port, and the coefficients arrive one word per cycle on a table port without backpressure, while a packed row on a macro without write masks would need a read-modify-write per word. |
| Scrubber in the C model | weakness | The C model has no scrubber. Top-level tests that inject ECC faults turn the scrubber off, except test-top-wgterr, test-top-scrub-table and test-top-scrub-swap, which check the scrubber's own counters, log and interrupt against the fault list they injected. Counter 44 is exact in test-top-wgterr and test-top-scrub-swap. In test-top-scrub-table it is only bounded by the 3 injected words, because the commands rewrite every injected word and whether a write-back went out first depends on the cycle. The model counts a corrected read at every step, so test-top-scrub-swap bounds the chip's corrected-read counters by the model's. |
| Disable on the tail | weakness | A disable drops the step in flight in every unit (datasheet, section 2.2). test-top-tail-disable clears the enable of a tail of two at full traffic twice in mid-step and compares every feeder sample and counter of the 30 steps after each enable with the model, and test-model checks that the model's restart matches a fresh tile. It passed without coverage in 12.3 s of CPU time (310,672 cycles, 90 feeder steps and 93,051 samples). The first disable held the sample of frame 0 step 21 for 359 cycles while the enable was set again, and the second took the sample of frame 2 step 9 in the disable cycle. Every counter read zero in the chip and the model, so the counters show only that nothing was counted. Each disable falls in the gap after an upstream TLAST beat, because the testbench's upstream would otherwise have to withdraw a beat or leave it to the re-enabled tile (test plan, section 6), so upstream beats shown while disabled are run in test-csc only, where 11,296 of them found TREADY low. Mid-input flushes of gdb_fft_s are checked by test-fft_s only. |
| Short disables | weakness | The control port cannot hold ENABLED low for fewer than 3 cycles, so test-top-tail-blip and test-top-head-blip run pulses of 3, 5 and 8 cycles at points of a step, and pulses of 1, 2, 3 and 7 cycles reach gdb_bfm and gdb_pfb_s in their unit tests only (test-bfm, test-pfb_s). Before the flush of the beamformer dot products and the synthesis bank pipeline on a disable, a 3-cycle pulse let up to 2 beats and 5 feeder samples of the dropped step out after the enable, and both top-level tests failed. On the tail the upstream stops 2 cycles before each disable, because the interface document does not say what becomes of an upstream beat shown in the first disabled cycle. In gdb_pfb_a the assertion OutContiguous fails on a disable of one cycle with an output beat in that cycle (seen in a unit testbench copy), so test-pfb_a disables for 3 cycles or more. |
| Cascade cut step late | weakness | After an upstream cut, the first local beat past the cut waits out the 79-cycle limit, so the rest of the cut step leaves the downstream tile up to 79 cycles late, beyond the 64-beat skew budget of the next tile. A cut less than 256 cycles before the first local beat of the next step reaches the head makes that step late as well, by up to 76 cycles, until the window ends or the local FIFO holds 79 beats. The silent steps after it leave on time by the upstream absent rule (datasheet section 3.5), and the step in which the upstream returns pairs whole when its beats lead the local ones. test-top-chain-cut passes at its hop latency of 48 and, run by hand, at the default of 16, where the tail still paired every beat of the late cut step. |
| Upstream back behind the local stream | weakness | When an absent upstream returns behind the local stream, the local beats that reach the FIFO head before its first beat is taken leave alone. The untimed pairing of the C model, which the chain tests use, pairs the whole returning step, so a chain test with the upstream behind at its return would differ from it. test-csc runs the case and allows either outcome for the first 48 beats, and in test-top-chain-cut the head's beats lead the mid's. |
| Cascade proofs | limitation | The progress proof assumes the downstream always ready and a local stream of whole steps in order, with frame and step fixed. Downstream stalls are run in simulation only (test-csc, test-top-mid, test-top-mon-stall). |
| Port flops | weakness | No assertion can show that a port comes from a flop. That elem_tready_o, m_axi_rready_o and s_axil_arready_o each come from a flop is kept by the direct connections, and the assertions compare each port with its flop. |
| Registers without reset | weakness | Control registers (valids, states, counts, pointers, banks, halves, steps and selects) are reset in every unit. The read row selects inside the RAM wrappers, the tag and index of the switch output register and the beat register at the switch input have no reset, like the data registers, because each is read only beside a valid that is reset. |
| AXI4-Lite reads | weakness | A read address is taken only while no read data waits, so reads run at one per two cycles. |
| Scrubber uncorrectable count | weakness | Counter 45 counts an uncorrectable word at every sweep that visits it, so one word left in place is counted about once per sweep. SCRUB_ERR_LOG keeps the first word logged. |
| Late limit cycle | weakness | The edge tests bracket the late limit in a window of five cycles. The cycle tests (test-top-sched-cycle-*) hit it exactly, on one seed, by timing the doorbell from two hierarchical probes of the beamformer instance (u_bfm.pos_o and u_bfm.sched_i in gdb_top), whose names come from the unit testbenches and are not given in the interface document. |
| Cascade beat timing | weakness | The C model pairs cascade beats by their cycles, with the FIFO latencies of interface section 5 and the decision cycles of datasheet section 3.5, in test-top-sched-casc-lag and test-top-sched-casc-wait only (test plan, section 6). Both match the chip in every beat and in counter 31 (5,580 and 16,919 at the end). test-top-sched-casc-wait cuts eight upstream steps and returns each in the next step 64 cycles late. After cuts of 1,022, 1,023, 1,060 and 1,087 beats the returning step sends 66, 65, 28 and 1 local beats alone, as worked by hand from the 256-cycle window judged in every cycle, and the chip does the same. A beat 0 that leaves on the window in the 10 cycles before it would expire leaves after the return's first take, so there the window is checked by the model's unit tests only. Silent steps after a cut are also checked there only, and a disable inside the window is neither run nor modelled. The other tests pair by the untimed rules, counter 31 is not compared in test-top-sched-casc, and no lag is run with an upstream break, an overflow or backpressure. |
| 64-frame run time | weakness | test-top-hitless simulates 21 M cycles of the full gdb_top. Its build is at `-O2`, and the run took 967 s of CPU time in the release CI run. A build with two Verilator threads (CHAIN1_THREADS=2) did not shorten test-top-hitless6 on a loaded machine: it had not finished after 30 minutes, where the one-thread build took 12.4 minutes of wall time with its build on a loaded machine, and it had used four times the CPU time. No run on an idle machine was made. |
| Fine delay settling | limitation | test-top-fdly-settle measures the settling after an adoption in a running acquisition against a second C model that runs on the new set from the start (figures above). It changes gain, delay and fine delay together on a single tile, as head of two and as tail of one. test-top-fdly-settle-fine changes the fine delays alone on a single tile. A tile with upstream tiles is not run, because the second model cannot take an upstream chain. The feeder count varies with the data (44 steps on seed 1, 43 on seed 2), since the last differences are single samples at the ends of the prototype. |
| Adoption cases at the top level | limitation | A CAL_ADOPT write that reaches the ingress in the cycle of a frame start is run in test-ingress only, because the ports do not show the cycle in which the ingress takes the strobe. The preset with an adoption pending is run on a single tile (test-top-cal-rules) and on the mid of a chain (test-top-chain-cal-preset), the reset on a single tile and on the head of a chain (test-top-chain-cal-reset). A reset of the mid or the tail of a chain is not run, because it drops the cascade TREADY of the tile before it, which the chain model does not cover, and the chain reset falls in the gap between steps. The C model has no in-flight window between steps, so test-top-cal-rules checks the CAL_BUSY refusal inside the IN_FLIGHT window against the interface rule and does not pass that write to the model. |
| Calibration set bit | weakness | gdb_csc compares the one set bit of the upstream tag with its own. Every adoption toggles the bit, so adopting again on every tile of a split chain keeps it split (test-top-chain-cal-preset), and a tile reset to set 0 after the rest of the chain has adopted an even number of times looks matched to gdb_csc although its calibration differs. Software must set up a reset tile's calibration and adopt on that tile alone to join it. |
| Fine delay test limits | weakness | The 0.05 dB amplitude limit of test-top-fdly-align cannot catch a fine delay fault, because the amplitude error is 0.0063 dB without fine delays and 0.0076 dB with them, so the phase limit carries that test. In test-top-cal-rules the C model judges a CAL_ADOPT written in a running acquisition by the chip's own FRAME_COUNT, and the expected status codes of the interface rules are checked beside it. IN_FLIGHT clearing on a disable is checked at the top level by test-top-cal-disable, which reads IN_FLIGHT set before the disable only when the adoption was at the acquisition start. For an adoption at a named frame the specification gives no bound on the first sample of the new set, so IN_FLIGHT may already have cleared in the 3 cycles between its read and the disable. Interface 2.5 names no counter and no interrupt for a disable while IN_FLIGHT is set, and the test expects the status OK to stay and CAL_ERROR to stay clear, as the chip and the C model do. The C model numbers the first frame of an acquisition at the strobe that the top-level testbench sees on every lane of the acquisition, so an acquisition cut before its first step still numbers its frame (test-top-cal-disable, with and without FRAME_PRESET). The chain, monitor and unit testbenches start the model at the first step as before, so a cut before the first step is not modelled there. test-py-scenarios regenerates the committed scenario files from their generators and compares them. |
| Waived mutant | weakness | Row m38 of the mutant table survives its test and is waived as equivalent. eqy proves the mutated gdb_cmd_fetch equal to the original from reset (`make formal-eqy`, not in CI). |
| Ownership proof size | limitation | gdb_own proves ownership at the reduced configuration (512 traffic slots, 512 bins) only. At full size (2,048 slots and bins) the same induction with bitwuzla had not finished after 25 minutes on a loaded machine, and with yices after 10. The reduced build has 9-bit bins in 11-bit map and shadow fields, where the full build has none to spare. |
| Ownership and bank proofs | limitation | The ownership proof runs with the scrubber and ECC injection off, and with every RAM replaced by the harness's copies of two watched slots. A shadow read of any other slot is assumed to return a word whose bin neither watched slot holds, which is the property itself for that pair of slots. The bank proof proves the preset in the cycle of a decision point to depth 12 only, models the ENABLE register, and checks a wload while the command engine waits for its fetch, without the fetch itself. |
| Scrubber races at the top level | weakness | test-top-scrub-table and test-top-scrub-swap time each race from probes of gdb_cmd_scrub, gdb_bfm_tables and the command's table port (test plan, section 2), so they run on the RTL only and fail at their setup on a netlist. Each drop is hit at one timing, near the middle of its window (test plan, section 2), on seeds 1 to 3. test-top-scrub-table runs its memory without backpressure, because the race is timed from a calibration of the same commands on other rows. Both run as the head of two: with wb_drop tied low in gdb_cmd_scrub the scrubber wrote a stale map word and a stale weight back after the commands, which a tail's feeder output did not show and the head's cascade output did (beats 400 and 600 from step 4 on). |
| One bin at a tail's feeder output | weakness | A fault confined to one feeder bin can vanish in the synthesis bank. In a copy of the scrubber with its table-write drop tied low, run as a tail in test-top-scrub-table, a stale map word and weight written back after the commands left every feeder sample equal to the model, because the synthesis rounds most of one small bin away, so the scrubber race tests run as the head of two and compare every slot at the cascade output. test-top-mapzero (with a feeder RMS floor of 2 LSB) and test-top-mapecc judge one bin at a tail's feeder output, and whether every one-bin fault of their size shows there was not checked. |
| Unit testbench checks | limitation | test-csc compares the upstream TREADY in every cycle with the interface rule (high exactly while enabled and out of reset at a position other than 0), and test-scrub reads the owned flag of every feeder bin of both banks before and after the scrubber's sweeps, with bins claimed and released through the ownership inputs as a map does (545 of 4,096 owned). The documents give neither the latency of the owned flag nor the bank input an ownership update takes, so test-scrub holds each bin for two cycles before it reads the flag and drives the command bank and the ownership bank alike. |
| gdb_cmd scheduler margin | weakness | At full size gdb_cmd meets 3.125 ns as synthesized by only +38 ps, and after the pre-placement repair it misses by -7 ps (`make synth-gdb_cmd` on commit a00daaf, figures above). The path starts at input port bfm_pos_i with the 1,040 ps input delay of the unit constraints and runs through the 32-bit frame subtraction of the late check into the armed commit's frame register. No RTL fix was made. Registering bfm_pos_i at the unit would need the late decision computed one cycle ahead, to keep the cycles of interface section 2.4 that the cycle tests check. Its layout piece gdb_cmd.sched meets the clock at the reduced configuration (figures above). |
| Switch gain stage on a disable | weakness | gdb_sw_gain has no enable input, so its three pipeline valids are not cleared on a disable, against the wording of datasheet section 2.2. The up to three samples in flight are written into the half of the dropped step, which is cleared before it is read again, and the gain saturation counter can count them, which section 2.2 allows. test-sw runs disables of 1 to 20 cycles with samples in that stage, mid-step, after the last traffic beat and after the first beat of a step, and checks every feeder bin after the enable. That case found a fault, now fixed: a beat held in the input register in the first disabled cycle was still written, into a half that no step cleared, so a stale sample could be read in the next step. |
| Re-enable with the upstream in mid-step | weakness | A mid or tail tile that is enabled again while its upstream is in the middle of a step counts one upstream beat error and discards the upstream beats up to the next beat 0, as datasheet section 3.5 now states. The local beats of that step leave alone without being counted. test-csc runs both cases; the second found a fault, now fixed, in which the discard named the last step opened before the disable, so all 1,152 local beats were counted. The top-level tests do not run the case, because in the tile the local stream restarts only with a new acquisition. |
| Whole-tile synthesis | weakness | make synth of the whole gdb_top meets 3.125 ns as synthesized on commit 9b28977 (figures above), the second attempt after the table port fix. The RTL changed after that run: gdb_bfm_tables keeps a copy of the table write data per bank and per bank and pipe, which takes the worst net of that run from 84 macro loads to at most 16, gdb_cmd's memory port moved into gdb_cmd_axi, gdb_cmd_cal judges CAL_ADOPT on the outcome of the same cycle, and CAL_STATUS became a struct, and gdb_csc and gdb_sw gained the fixes of their upstream beat and disable faults. The whole tile was not synthesized again on the shipped RTL. Hierarchical synthesis builds no buffer tree for a net that leaves one module and fans out in others. A scan of the netlist of commit 876d307 found such nets left with positive slack there: the flush of gdb_fft_s (69 loads) and of gdb_fft_a (32), ENABLED from gdb_cmd_regs (33 loads in 12 modules), the sign bits of the monitor sums (57 loads in gdb_cmd_wr), and the history write words of gdb_pfb_s and gdb_pfb_a (104 and 52 macro pins). A register at each receiving unit would make the flushes and ENABLED a cycle late against datasheet section 2.2, so those need ENABLED's next value at the ports of every unit instead, and were not changed. No figure holds wire delay. |
| Reduced layout size | missed target | The reduced gdb_top is not under the 40,000 cells of one layout. Before technology mapping it holds 524,155 generic gates (make synth-gdb_top SYNTH_DEFINES=GDB_REDUCED, design hierarchy in synth.log), because 109 real multipliers remain: 32 in gdb_bfm, 32 in gdb_fft_s, 16 in gdb_pfb_s, 8 each in gdb_pfb_a, gdb_fft_a and gdb_ingress, 4 in gdb_sw and 1 in gdb_mon. The inverse FFT alone needs four per stage after the first, so no set of dimensions that keeps every unit gets there, and the layout has to go unit by unit. Mapped onto ASAP7 by make netlist-synth it is 482,816 cells with 149 macros and 116,776 um2 on commit 52aed5a (figures above), and its slack was not measured. The generic gate count and the multiplier count come from an earlier RTL, before gdb_fdly, whose rotator adds nine multiplications at this configuration. |
