# Goderich-DBF 1.0

Goderich-DBF is a 16-element return-link digital beamformer and channelizer
tile for a geostationary S-band payload, written in SystemVerilog for one
320 MHz clock on ASAP7. Sixteen 32 Msps element streams are split into 256
user sub-channels each, two beamformer pipes form 2,304 beamlet partial sums
per 4 us step, up to seven tiles add their sums along a cascade, and the last
tile multiplexes 2,048 feeder bins into a 256 Msps feeder stream.

This is release 1.0 with fine delay and covariance estimation added. Every
feature is built at full size and checked in gdb_top against the C reference
model, apart from the scrubber, which the model lacks.

```
 16 x AXIS 32 Msps                                             cascade in
      |                                                             |
 gdb_ingress -> gdb_pfb_a -> gdb_fft_a -> gdb_fdly -> gdb_ctrn -> gdb_bfm -> gdb_csc -> cascade out
                                                                                 |
                                                                                 +-> gdb_mon, gdb_covar -> result blocks
                                                                                 |
                                                                               gdb_sw -> gdb_fft_s -> gdb_pfb_s -> feeder out

 gdb_cmd: AXI4-Lite registers, command ring, AXI4 fetch and write-back,
          commit scheduler, scrubber, counters
```

The specification is in `doc/` (Goderich-DBF datasheet, fixed-point datapath,
interface, design review findings, test plan, and build and run), the register
header in `sw/include/gdb_regs.h`, and the models, testbenches, proofs and
flow scripts in `dv/`, `formal/` and `syn/`.

## Running

```
make venv && make -j$(nproc) test lint elab formal formal-sva mutants coverage
```

This runs lint, elaboration, every test, the proofs and their twins, the 51
mutants and coverage, and `bash .ci/run` runs it from a clean clone. make
synth, pnr, netlist-test and formal-eqy run outside CI (Goderich-DBF build
and run, sections 5 to 8).

## Features

- Element lanes with alignment, complex gain and 1/256-sample fine delay.
- Analysis bank of K = 256, M = 128 and 12 taps, four radix-2^2 SDF FFTs.
- Two beamformer pipes over 2,304 slots with double-banked SECDED weights.
- Cascade adder with 80-beat skew FIFOs, channel switch, 2,048-bin synthesis.
- Command ring, frame-keyed commits, monitor beams, scrubber, 48 counters.
- Covariance of 2 to 16 beamlet slots for adaptive nulling (gdb_covar).

## Layout

The whole tile is about 1.3 million cells, far past the 40,000 cells of one
layout, so `+define+GDB_REDUCED` selects a reduced configuration of the same
RTL, model and testbench: four elements, K = 64, M = 32, 512 feeder bins and
four taps per branch (datasheet, section 8). make pnr lays out nine units
whole and gdb_cmd, gdb_pfb_s, gdb_bfm and gdb_fft_s in 10, 4, 2 and 18 pieces,
43 layouts from one config and SDC, and `make pnr-<name>` runs one. Each of
the 43 has passed every check at both corners: 19 with the shipped RTL and
settings, and the other 24 on earlier commits, each with the same netlist as
the shipped RTL gives. make pnr as a whole was not run here. Goderich-DBF
build and run, section 7.2, gives the commit, cells and slacks of each.

## Measured results

Each figure was measured by the make target beside it on the commit given.
Slack is the worst setup slack at 3.125 ns at the slow corner before placement.

| Figure | Target | Measured | Make target | Commit |
|---|---|---|---|---|
| Tail output error against the double-precision model, seven tiles, 112 elements, tones at -12 dBFS | at most -60 dB | -78.5 dB | `test-top-accuracy` | 4f1136b |
| The same with a link delay of up to one sample on every element and the fine delays that cancel it | at most -60 dB | -78.6 dB | `test-top-accuracy-fdly` | 425918f |
| Phase and amplitude of 15 elements against element 0 at eight sub-channel centres, fractional link delays cancelled by fine delays | within 0.5 degrees and 0.05 dB | 0.186 degrees, 0.0076 dB (159 degrees without fine delays) | `test-top-fdly-align` | 425918f |
| Steps after the frame start of an adoption until every output equals a model run on the new set (datasheet section 3.8), for a whole set and for a fine delay alone | 24 at the cascade output, about 48 at the feeder (the test holds 48) | 23 and 44, and 0 and 22 | `test-top-fdly-settle`, `-settle-fine` | b76bf17, 9f8f8ac |
| Flatness of 1 MHz and 4 MHz channels over 0.906 and 3.906 MHz, and isolation of sub-channel k in k +- 2 and beyond, double-precision model (shorter sweep of the C model) | 0.5 dB p-p, at least 55 dB | 0.001 dB p-p, 92.1 dB (0.002 dB p-p, 83.4 dB) | `test-py` | 4f1136b |
| Full-bank wload of 2,304 slots, and a full remap with a commit, at 200 cycles of memory latency | within one frame (327,680 cycles) | 37,281 and 98,045 cycles | `test-cmd` | 322ea3d |
| Scrubber sweep of both banks at its highest rate beside the beamformer, no word to rewrite | within one frame | 12,796 cycles | `test-scrub` | 28e84ef |
| Hitless commit over 64 frames at full load, 63 commits | every commit sample-exact, no sample dropped | 18,881,280 switch beats and 16,783,360 feeder samples as modelled, no drop | `test-top-hitless` | cbee331 |
| Interferer suppression by nulling weights from the chip's element covariance, one tile, interferer 30 dB above the wanted signal, on three geometries | the suppression the same weights give in the double-precision model, within 0.25 dB | -43.32 against -43.30 dB, -46.61 against -46.66 dB, and -36.71 against -36.68 dB and -36.07 against -36.07 dB with two interferers | `test-top-null`, `-null-seed2`, `-null-two` | 2b9def3 |
| Covariance blocks against the C model (unit, top level, three tiles) | bit for bit | every byte and burst equal | `test-covar`, `test-top-cov*`, `test-top-chain-cov` | 2b9def3 |
| CI on a clean clone with an empty HOME, eight cores, beside one layout, an eqy run, the netlist X check and two flows up to global routing (load 13 to 22) | about 30 minutes, passed | passed in 36.3 minutes, 141 minutes of CPU time | `bash .ci/run` | 2b9def3 |
| CI on a clean clone with an empty HOME, two cores (`taskset -c 0,1`), beside one layout on two other cores (load 4 to 10) | well inside 120 minutes, passed | passed in 67.4 minutes, 134 minutes of CPU time | `bash .ci/run` | f2a0161 |
| Mutants killed | all, at most two waived | 49 of 51, m38 and m49 waived as equivalent | `make mutants` | 2b9def3 |
| Waived mutants proved equal to the original | proved | m38 (547 partitions) and m49 (968 partitions) | `make formal-eqy` | 2c023db |
| SymbiYosys proofs | proved | 16 of 16 tasks | `make formal` | 2b9def3 |
| Line and branch coverage of `rtl/` per unit | 90% and 90% | design 99.6% and 99.5%, lowest bfm 96.7% of lines and csc 95.7% of branches | `make coverage` | 2b9def3 |
| Test-plan cover points hit | all | 140 of 140 | `make coverage` | 2b9def3 |
| Slack of the whole gdb_top, as synthesized | 0 ps or more | +1,146 ps, 1,369,032 cells (+1,032 ps after the pre-placement repair) | `make synth` | e6acca1 |
| Slack of gdb_bfm, gdb_csc, gdb_fdly, gdb_mon and gdb_sw, full size, as synthesized | 0 ps or more | +396, +777, +926, +880 and +1,597 ps | `make synth-<unit>` | a00daaf |
| Slack of gdb_cmd, full size | 0 ps or more | +246 ps as synthesized, +163 ps after the pre-placement repair | `make synth-gdb_cmd` | 753c3a9 |
| Slack of gdb_covar, full size | 0 ps or more | +1,036 ps as synthesized, 29,930 cells, +911 ps after the pre-placement repair | `make synth-gdb_covar` | eb8b6fc |
| Reduced gdb_top netlist against the C model, tests single, commit and sched-driver, and a planted stuck-at copy | every feeder sample and counter as modelled, the copy failing | passed, the copy failed | `make netlist-test` | b925360 |
| Control outputs of that netlist after reset, Icarus from X | every control output known | all 15 known | `make netlist-x` | b925360 |
| Converted cell functions against the platform's cell models | every type equal | 77 of 77 | `make netlist-cells` | b925360 |

## Known issues

Each line names a limitation, a missed target or a weakness, with the
Goderich-DBF document and section that give its detail.

| Item | Kind | Issue | Detail in |
|---|---|---|---|
| Beamformer sum saturation | limitation | No stimulus can saturate the beamformer sum, so the assertion SumNeverSaturates stands in for its cover point and counter 21 reads zero by construction. | datasheet, section 3.4, and test plan, section 4.3 |
| Coverage per unit | weakness | make coverage counts lines and branches once per source location against 90% in every unit, the branch figures of its lcov file are not those of its report, and the coverage registration of the three-tile build fills one 11 MB slow-path file, which compiles on one core. | build and run, sections 1.1 and 11 |
| CI length | weakness | The eight-core run took 36.3 minutes beside other jobs, over the half hour the requirements aim at, and the two-core run 67.4 minutes. test-top-hitless alone takes about 1,000 s of CPU time, and a two-thread build gave no gain on the loaded machine. | build and run, sections 3.1 and 11 |
| make pnr | limitation | make pnr as a whole was not run here, and 24 of its 43 layouts were not run again with the shipped RTL and settings. | build and run, section 7.2 |
| Clock slew of gdb_bfm.tables | weakness | In the gdb_bfm.tables layout four leaf buffers of the macro clock tree see up to 420 ps of slew, and one data buffer 324 ps, against the platform's 320 ps. The reports time that slew, and make pnr does not check slew. | build and run, section 7.2 |
| Layout by sub-module | limitation | gdb_cmd (78,040 cells), gdb_pfb_s, gdb_bfm and gdb_fft_s are laid out by sub-module, so their own logic, gdb_cmd_cal and most of gdb_cmd_axi are in no layout and a path across pieces is timed only by whole-unit synthesis. The reduced gdb_top, 515,210 cells with about a hundred real multipliers, is laid out unit by unit. | build and run, sections 7.1, 7.3 and 8.5 |
| Unit boundary hold | weakness | The 150 ps minimum input delay of a unit assumes a clock tree of about 100 ps behind the partner flop, so hold across units is open until they are placed together, and the fakeram and fakeregfile macros have one timing view for both corners. | build and run, section 7.3 |
| Netlist checks | limitation | make netlist-test (netlist-x and the tests single, commit and sched-driver) and netlist-cells (78 of 78) passed on commit 5f64d93, before the last gdb_cmd edits (injection without flip bits, shadow word refound, ring input registers), and the planted stuck-at copy was not run again. A netlist build leaves out the RTL probes, so the disable, scrubber race, edge and cycle tests cannot run on it, and make netlist-x loads only the analysis coefficients and runs no cascade, commit, adoption or ECC injection. | build and run, sections 8.2, 8.3 and 8.5 |
| Lane enabled in mid-run | weakness | The lane joins alignment only at the next realignment. | datasheet, section 3.1 |
| Cascade stalls | weakness | Downstream stalls and skew share the FIFO room and together must stay within about 64 cycles per step. | datasheet, section 3.5 |
| Weight error log | limitation | Where a map word and a weight word fail in one cycle, only the map word is logged, while the counters and interrupts see both. | datasheet, section 7.1 |
| Switch written flags | weakness | The 8,192 flags that make an unwritten feeder bin read zero take gdb_sw from 64,978 to 105,799 cells at full size. | build and run, section 6.1 |
| Memory macro use | weakness | The ingress delay RAMs use 28 of 64 bits of their macros, the 12 analysis coefficient RAMs take one macro each, and the eight synthesis coefficient RAMs of gdb_pfb_s (256 x 18 bits, read at one address) take eight macros where three would hold them. | datasheet, section 4 |
| Scrubber in the C model | weakness | The C model has no scrubber, so test-top-wgterr, -scrub-table and -scrub-swap check the scrubber against the faults they inject, and the other ECC tests turn it off. | test plan, section 6.1 |
| Disable on the tail | weakness | test-top-tail-disable disables only after an upstream TLAST beat, so upstream beats shown to a disabled tile are run in test-csc only. | test plan, sections 6 and 6.1 |
| Short disables | weakness | The control port cannot hold ENABLED low for fewer than 3 cycles, so shorter pulses are run in the unit tests of gdb_bfm and gdb_pfb_s only. | test plan, sections 6 and 6.1 |
| Cascade cut step late | weakness | The rest of an upstream cut step, and a step soon after, can leave up to 79 cycles late, beyond the skew the next tile absorbs. | datasheet, section 3.5, and test plan, section 6.1 |
| Upstream back behind the local stream | weakness | The C model pairs a returning upstream step whole where the chip sends the early local beats alone, so no chain test returns the upstream behind. | datasheet, section 3.5, and test plan, section 6.1 |
| Cascade proofs | limitation | The progress proof assumes an always-ready downstream and whole local steps, so downstream stalls are checked in simulation only. | test plan, section 3 |
| Port flops | weakness | No assertion can show that a port comes from a flop, so the assertions compare each such port with its flop. | test plan, section 6.1 |
| Registers without reset | weakness | The read row selects of the RAM wrappers and parts of two switch registers have no reset, because each is read only beside a valid that is reset. | datasheet, section 2.1 |
| AXI4-Lite reads | weakness | Register reads run at one per two cycles. | datasheet, section 6 |
| Scrubber uncorrectable count | weakness | Counter 45 counts an uncorrectable word at every sweep that visits it, and SCRUB_ERR_LOG keeps the first. | interface, section 2.4 |
| Late limit cycle | weakness | The edge tests place the late limit in a window of five cycles, and the cycle tests hit it exactly, on one seed, from two beamformer probes that the interface document does not name. | test plan, sections 2 and 6 |
| Cascade beat timing | weakness | The C model pairs beats by their cycles in test-top-sched-casc-lag and -casc-wait only, and no lag is run with a break, an overflow or backpressure. | test plan, sections 6 and 6.1 |
| Fine delay settling | limitation | Settling after an adoption is measured on a single tile, because the second C model cannot take an upstream chain. | test plan, section 6.1 |
| Adoption cases at the top level | limitation | A CAL_ADOPT write in the cycle of a frame start is run in test-ingress only, and a reset of a mid or tail with an adoption pending is not run. | test plan, sections 6 and 6.1 |
| Calibration set bit | weakness | gdb_csc compares one set bit, so an even number of adoptions apart looks matched, and software joins a reset tile by adopting on it alone. | datasheet, section 3.8 |
| Fine delay test limits | weakness | The amplitude limit of test-top-fdly-align cannot catch a fine delay fault, and the calibration tests leave the cases listed in the test plan. | test plan, section 6.1 |
| Covariance timing at the ports | limitation | The documents give no latency from the header's write response of a cov to COV_BUSY and COV_DONE and do not say what COV_STATUS [7:0] holds while busy, and the cycle that accepts a cov is not seen at the ports, so test-top-cov-disable-sweep runs a disable in that cycle without showing which run did. | test plan, sections 2.1 and 6.1 |
| Waived mutants | weakness | Mutants m38 and m49 survive and are waived as equivalent, both proved by `make formal-eqy` outside CI, m49 on gdb_covar fed by gdb_cmd_exec, because gdb_covar alone differs on a one-slot command that its CommandInRange assertion forbids. | test plan, section 3 |
| Ownership and bank proofs | limitation | gdb_own proves ownership at the reduced configuration only, because the full-size induction did not finish, and without the scrubber and ECC injection on two watched slots. The bank proof holds the preset case to depth 12. | test plan, section 3 |
| Scrubber races at the top level | weakness | test-top-scrub-table and -scrub-swap time their races from RTL probes and hit each drop at one timing, on seeds 1 to 3. | test plan, sections 2 and 6.1 |
| One bin at a tail's feeder output | weakness | A fault confined to one feeder bin can vanish in the synthesis bank, and test-top-mapzero and -mapecc still judge one bin there. | test plan, sections 2 and 6.1 |
| Unit testbench checks | limitation | test-scrub assumes a latency and a bank input for the owned flag, which the documents do not give. | test plan, section 6.1 |
| gdb_cmd scheduler margin | weakness | At full size gdb_cmd meets 3.125 ns by +246 ps as synthesized and +163 ps after the pre-placement repair on commit 753c3a9, from `bfm_pos_i`, and the margin varied between runs (+106 ps on equal RTL). | build and run, section 6.1 |
| Switch gain stage on a disable | weakness | gdb_sw_gain has no enable, so up to three samples in flight are written into the half of the dropped step, which is cleared before it is read. | datasheet, section 2.2, and test plan, section 6.1 |
| Re-enable with the upstream in mid-step | weakness | A mid or tail tile enabled while its upstream runs takes upstream beats from the enable on, but pops them only once its own first step, at the next frame start, reaches the local FIFO head. Its skew FIFO fills, every upstream step until then counts a skew overflow (counter 30, CASC_ERROR), and the upstream step that matches its first own step overflows too, so that step leaves mostly alone and degraded. The first beats taken count one beat or tag error, and no top-level test runs the case. | datasheet, section 3.5, and test plan, section 6.1 |
| Whole-tile synthesis | weakness | make synth of the whole gdb_top meets 3.125 ns by +1,146 ps on commit e6acca1, but nets that fan out across units get no buffer tree and no figure holds wire delay. Every unit now takes its own ENABLED copy. | build and run, section 6.1 |
| Power rail cuts of gdb_sw | weakness | gdb_sw joins its M1 and M2 rails with V1 cuts at 0.54 um instead of the platform's 36 nm to cut the memory of its detailed router (9.3 GB at its peak), and the flow has no IR drop check. | build and run, section 7.4 |
| Covariance beat input | weakness | The beat valid of gdb_covar depends combinationally on the tile input casc_out_tready_i through gdb_csc and fans out to its capture enables, a path that only the whole-tile synthesis times. | build and run, section 7.3 |
| gdb_cmd file size | weakness | gdb_cmd.sv holds 631 lines of logic, past the split point of about 600 lines. | build and run, section 7.3 |
| Reset checks | weakness | The edge monitor watches the cascade and feeder outputs only, and only test-top-chain-reset moves rst_ni off the clock edge. The path from the reset synchronizer through the clear pins to an output is timed by `syn/sta.tcl` before placement for the cascade and feeder outputs and gdb_cmd.regs only, with an ideal reset net, and not for the element TREADY, AXI and irq outputs. test-top-chain-reset resets the mid and tail of three tiles and hides upstream beats from a reset tile until its upstream ends step 255. | build and run, section 7, and test plan, sections 2 and 6 |
| Shadow rebuild | limitation | The scrubber's shadow walk waits at an uncorrectable shadow word until the next visit of the slot's table row, up to one table sweep. Where the map word of the slot is uncorrectable too, every map of the slot is refused with SHADOW_ECC until a tile reset. | interface, sections 2.4 and 3.4 |
| Upstream beats 1 and 2 with one wrong tag | weakness | The cascade takes beat 0 as the bad beat when upstream beats 1 and 2 carry the same wrong frame or step, so the local beats of that step also leave alone if they reach the head before the next upstream beat 0. | datasheet, section 3.5 |
