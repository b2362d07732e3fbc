# Goderich-DBF 1.0

Goderich-DBF is a 16-element return-link digital beamformer and channelizer
tile for a geostationary S-band payload, written in SystemVerilog for one
320 MHz clock on ASAP7. Sixteen 32 Msps element streams are split into 256
user sub-channels each, two beamformer pipes form 2,304 beamlet partial sums
per 4 us step, up to seven tiles add their sums along a cascade, and the last
tile multiplexes 2,048 feeder bins into a 256 Msps feeder stream.

This is release 1.0 with per-element fine delay and covariance estimation,
the first items of the later work, added. Every feature is built at full size
and checked in gdb_top against the C reference model, apart from the
scrubber, which the model lacks. No known issue corrupts data or hangs.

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

## Repository

| Folder | Content |
|---|---|
| `rtl/`, `sw/include/` | package, common cells, one folder per unit, `gdb_top.sv`, register header `gdb_regs.h` |
| `dv/`, `formal/`, `syn/` | C and NumPy models, testbenches, cover modules, mutants, proofs, synthesis and layout scripts |
| `doc/` | Goderich-DBF datasheet, fixed-point datapath, interface, design review findings, test plan, and build and run |

## Running

```
make venv && make -j$(nproc) test lint elab formal formal-sva mutants coverage
```

This lints and elaborates the design and runs every unit and top-level test,
the proofs and their assertion twins, the 51 mutants and the coverage report.
Each test prints its own figures, and `bash .ci/run` runs the command from a
clean clone. make synth, make pnr, make netlist-test and make formal-eqy run
outside CI (Goderich-DBF build and run, sections 5 to 8).

## Features

- Element lanes with alignment, complex gain and 1/256-sample fine delay.
- Analysis bank of K = 256, M = 128 and 12 taps, four radix-2^2 SDF FFTs.
- Two beamformer pipes over 2,304 slots with double-banked SECDED weights.
- Cascade adder with 80-beat skew FIFOs, channel switch, 2,048-bin synthesis.
- Command ring, frame-keyed commits, monitor beams, scrubber, 48 counters.
- Covariance of 2 to 16 beamlet slots for adaptive nulling (gdb_covar).

## Layout configuration

The whole tile is about 1.3 million cells, far past the 40,000 cells of one
layout, so `+define+GDB_REDUCED` selects a reduced configuration of the same
RTL, model and testbench: four elements, K = 64, M = 32, 512 feeder bins and
four taps per branch (Goderich-DBF datasheet, section 8). Nine units are laid
out whole, and gdb_bfm, gdb_pfb_s, gdb_cmd and gdb_fft_s by sub-module in 2,
4, 10 and 18 pieces. The following table gives the cells of each unit after
the flow's synthesis (`make pnr-synth-<name>`) and its layout (`make
pnr-<name>`) with the worst slack of both corners in ps. Goderich-DBF build
and run, sections 7.1 to 7.4, gives the pieces with their slacks and commits.

| Unit | Cells | Macros | Layout | Layout outcome | Setup | Hold | Commit |
|---|---|---|---|---|---|---|---|
| gdb_ingress | 27,579 | 2 | whole | passed on the RTL before fine delay, not run on the shipped RTL | +1,176.2 | +7.2 | f975093 |
| gdb_pfb_a | 21,051 | 14 | whole | passed | +1,445.1 | +1.9 | 1a16e40 |
| gdb_fft_a | 33,746 | none | whole | passed on the RTL before fine delay, not run on the shipped RTL | +1,150.4 | +27.7 | 04c5cdd |
| gdb_fdly | 16,009 | none | whole | passed | +785.6 | +22.7 | d0c65bc |
| gdb_ctrn | 1,373 | 32 | whole | passed | +1,313.5 | +1.7 | 5ff6173 to f5ba1fd |
| gdb_bfm | 76,980 | 60 | 2 pieces | tables missed, dot not run | none | none | 1aaa0c2 |
| gdb_csc | 8,128 | 8 | whole | passed | +728.1 | +8.8 | fb04266 |
| gdb_mon | 9,519 | none | whole | passed | +780.5 | +24.6 | f8ad322 |
| gdb_covar | 29,337 | 4 | whole | passed | +488.7 | +3.4 | 3abd7b5 |
| gdb_sw | 38,629 | 8 | whole | not run, its router needs the machine alone | none | none | none |
| gdb_fft_s | 86,475 | 2 | 18 pieces | 13 passed, bf4 to bf8 not run | +858.7 (in) | +9.6 (comm7) | several |
| gdb_pfb_s | 45,514 | 19 | 4 pieces | rot passed, core missed, sum_re and sum_im not run | +1,403.5 (rot) | +33.1 (rot) | several |
| gdb_cmd | 79,342 | 4 | 10 pieces | regs, exec, scrub, sweep and sched passed, cnt, shadow, ring, fetch and wr not run | +374.6 (sched) | +25.4 (scrub) | several |

## Measured results

Every figure below was measured by the make target named beside it, against
the target of the requirements or the datasheet, on the commit given or, where
a run named none, the commit that recorded it. make test, formal, mutants and
coverage passed in the CI run of commit ca733a6. Slack is the worst setup slack
at 3.125 ns at the slow corner before placement (Goderich-DBF build and run,
sections 3, 6 and 8).

| Figure | Target | Measured | Make target | Commit |
|---|---|---|---|---|
| Tail output error against the double-precision model, seven tiles, 112 elements, tones at -12 dBFS | at most -60 dB | -78.5 dB | `test-top-accuracy` | 4f1136b |
| The same with a link delay of up to one sample on every element and the fine delays that cancel it | at most -60 dB | -78.6 dB | `test-top-accuracy-fdly` | 425918f |
| Phase and amplitude of 15 elements against element 0 at eight sub-channel centres, fractional link delays cancelled by fine delays | within 0.5 degrees and 0.05 dB | 0.186 degrees, 0.0076 dB (159 degrees without fine delays) | `test-top-fdly-align` | 425918f |
| Steps after the frame start of an adoption until every output equals a model run on the new set (datasheet section 3.8) | 24 at the cascade output, about 48 at the feeder (the test holds 48) | 23 and 44 | `test-top-fdly-settle` | b76bf17 |
| The same for a change of fine delay alone | as above | 0 and 22 | `test-top-fdly-settle-fine` | 9f8f8ac |
| Flatness of a 1 MHz channel over 0.906 MHz, double-precision model | 0.5 dB p-p | 0.001 dB p-p | `test-py` | 4f1136b |
| Flatness of a 4 MHz channel over 3.906 MHz, double-precision model | 0.5 dB p-p | 0.001 dB p-p | `test-py` | 4f1136b |
| Isolation of sub-channel k in k +- 2 and beyond, double-precision model | at least 55 dB | 92.1 dB | `test-py` | 4f1136b |
| Flatness and isolation, shorter sweep of the C model | as above | 0.002 dB p-p, 83.4 dB | `test-py` | 4f1136b |
| Full-bank wload of 2,304 slots at 200 cycles of memory latency | within one frame (327,680 cycles) | 37,281 cycles | `test-cmd` | 322ea3d |
| Full remap of 2,304 slots and a commit at 200 cycles of memory latency | within one frame | 98,045 cycles | `test-cmd` | 322ea3d |
| Scrubber sweep of both banks at its highest rate beside the beamformer | within one frame | 14,939 cycles | `test-scrub` | 322ea3d |
| Hitless commit over 64 frames at full load, 63 commits | every commit sample-exact, no sample dropped | 18,881,280 switch beats and 16,783,360 feeder samples as modelled, no drop | `test-top-hitless` | cbee331 |
| Interferer suppression by nulling weights computed from the chip's element covariance, one tile, interferer 30 dB above the wanted signal | the suppression the same weights give in the double-precision model, within 0.25 dB | -43.32 dB against -43.30 dB | `test-top-null` | 3ed66e0 |
| Covariance blocks against the C model (unit, top level, three tiles) | bit for bit | every byte and burst equal | `test-covar`, `test-top-cov*`, `test-top-chain-cov` | 3ed66e0 |
| Slack of gdb_covar, full size, as synthesized | 0 ps or more | +1,030 ps, 30,769 cells | `make synth-gdb_covar` | 3abd7b5 |
| Mutants killed of the 42 drawn before covariance | all, at most two waived | 41, m38 waived as equivalent | `make mutants` | ca733a6 |
| SymbiYosys proofs | proved | 16 of 16 tasks | `make formal` | ca733a6 |
| Line and branch coverage of `rtl/` per unit | 90% and 90% | design 99.7% and 99.5%, lowest bfm 96.7% of lines and csc 95.7% of branches | `make coverage` | ca733a6 |
| Test-plan cover points hit | all | 114 of 114 | `make coverage` | ca733a6 |
| Slack of the whole gdb_top, as synthesized | 0 ps or more | +1,146 ps, 1,369,032 cells (+1,032 ps after the pre-placement repair) | `make synth` | e6acca1 |
| Slack of gdb_bfm, gdb_csc, gdb_fdly, gdb_mon and gdb_sw, full size, as synthesized | 0 ps or more | +396, +777, +926, +880 and +1,597 ps | `make synth-<unit>` | a00daaf |
| Slack of gdb_cmd, full size | 0 ps or more | +246 ps as synthesized, +163 ps after the pre-placement repair | `make synth-gdb_cmd` | 753c3a9 |
| Reduced gdb_top netlist against the C model, tests single, commit and sched-driver | every feeder sample and counter as modelled | passed | `make netlist-test` | 52aed5a |
| Control outputs of that netlist after reset, Icarus from X | every control output known | all 15 known | `make netlist-x` | 52aed5a |
| Converted cell functions against the platform's cell models | every type equal | 79 of 79 | `make netlist-cells` | 52aed5a |

## Known issues

Each line names a limitation, a missed target or a weakness found by tests or
review, with the Goderich-DBF document and section that give its detail.

| Item | Kind | Issue | Detail in |
|---|---|---|---|
| Beamformer sum saturation | limitation | No stimulus can saturate the beamformer sum, so the assertion SumNeverSaturates stands in for its cover point and counter 21 reads zero by construction. | datasheet, section 3.4, and test plan, section 4.3 |
| Coverage per unit | weakness | make coverage counts lines and branches once per source location against 90% in every unit, and the branch figures of its lcov file are not those of its report. | build and run, section 1.1 |
| CI length | weakness | A two-core clean-clone run of commit e6acca1 (without the top-level and chain covariance tests) passed every target but the test plan and coverage checks, which then lacked the covariance names, in 64.0 minutes with 126 minutes of CPU time. The final tree was run on six cores only, so the two-core figure with every covariance test is an estimate of about 70 minutes. | build and run, sections 3.1 and 11 |
| Coverage registration file | weakness | The coverage registration of the three-tile build fills one 11 MB slow-path file, which compiles on one core. | build and run, section 11 |
| make pnr | missed target | gdb_bfm.tables missed twice and gdb_pfb_s.core once, and gdb_ingress, gdb_fft_a, gdb_sw, gdb_bfm.dot and 12 pieces have no layout on the shipped RTL. make pnr as a whole was not run. | build and run, sections 7.3 and 7.4 |
| gdb_cmd layout size | missed target | At 78,040 cells gdb_cmd is laid out by sub-module, so gdb_cmd.sv, gdb_cmd_cal and most of gdb_cmd_axi are in no layout. Its whole-unit flow synthesis meets 3.125 ns by +111 ps. | build and run, section 7.3 |
| Layout by sub-module | limitation | The own logic of gdb_cmd, gdb_pfb_s, gdb_bfm and gdb_fft_s is in no layout, and a path across a piece boundary is timed against the port constraints only. | build and run, sections 7.1 and 7.3 |
| Unit boundary hold | weakness | The 150 ps minimum input delay of a unit assumes a clock tree of about 100 ps behind the partner flop, so hold across units is open until they are placed together. | build and run, section 7.3 |
| Macro timing views | weakness | The fakeram and fakeregfile macros have one timing view for both corners. | build and run, section 7.3 |
| make netlist-test | limitation | The reduced gdb_top netlist runs three tests against the C model, with its cells replaced by their Liberty functions, on commit 52aed5a, before the last gdb_csc and gdb_sw fixes and before gdb_covar. | build and run, sections 8.3 and 8.5 |
| Netlist tests that probe the RTL | limitation | A netlist build leaves out the RTL probes, so the disable, scrubber race, edge and cycle tests cannot run on the netlist. | build and run, section 8.5 |
| Netlist X check scope | weakness | make netlist-x loads the analysis coefficients only, so feeder data and counter 36 are not checked, and runs no head or mid cascade, commit, adoption or ECC injection. | build and run, section 8.2 |
| Lane enabled in mid-run | weakness | The lane joins alignment only at the next realignment. | datasheet, section 3.1 |
| Cascade stalls | weakness | Downstream stalls and skew share the FIFO room and together must stay within about 64 cycles per step. | datasheet, section 3.5 |
| Weight error log | limitation | Where a map word and a weight word fail in one cycle, only the map word is logged, while the counters and interrupts see both. | datasheet, section 7.1 |
| Switch written flags | weakness | The 8,192 flags that make an unwritten feeder bin read zero take gdb_sw from 64,978 to 105,799 cells at full size. | build and run, section 6.1 |
| Memory macro use | weakness | The ingress delay RAMs use 28 of 64 bits of their macros, and the 12 analysis coefficient RAMs take one macro each. | datasheet, section 4 |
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
| 64-frame run time | weakness | test-top-hitless took 967 s of CPU time, and a two-thread build gave no gain on the loaded machine. | build and run, section 11 |
| Fine delay settling | limitation | Settling after an adoption is measured on a single tile, because the second C model cannot take an upstream chain. | test plan, section 6.1 |
| Adoption cases at the top level | limitation | A CAL_ADOPT write in the cycle of a frame start is run in test-ingress only, and a reset of a mid or tail with an adoption pending is not run. | test plan, sections 6 and 6.1 |
| Calibration set bit | weakness | gdb_csc compares one set bit, so an even number of adoptions apart looks matched, and software joins a reset tile by adopting on it alone. | datasheet, section 3.8 |
| Fine delay test limits | weakness | The amplitude limit of test-top-fdly-align cannot catch a fine delay fault, and the calibration tests leave the cases listed in the test plan. | test plan, section 6.1 |
| Covariance timing at the ports | limitation | The documents give no latency from the header's write response of a cov to COV_BUSY and COV_DONE and do not say what COV_STATUS [7:0] holds while busy, and the cycle that accepts a cov is not seen at the ports, so test-top-cov-disable-sweep runs a disable in that cycle without showing which run did. | test plan, sections 2.1 and 6.1 |
| Waived mutant | weakness | Mutant m38 survives and is waived as equivalent, proved by `make formal-eqy` outside CI. Mutant m49 of gdb_covar survives and is waived as equivalent by argument only, with no eqy proof (reason in its row). | test plan, section 3 |
| Ownership proof size | limitation | gdb_own proves ownership at the reduced configuration only, because the full-size induction did not finish. | test plan, section 3 |
| Ownership and bank proofs | limitation | The ownership proof runs without the scrubber and ECC injection on two watched slots, and the bank proof holds the preset case to depth 12. | test plan, section 3 |
| Scrubber races at the top level | weakness | test-top-scrub-table and -scrub-swap time their races from RTL probes and hit each drop at one timing, on seeds 1 to 3. | test plan, sections 2 and 6.1 |
| One bin at a tail's feeder output | weakness | A fault confined to one feeder bin can vanish in the synthesis bank, and test-top-mapzero and -mapecc still judge one bin there. | test plan, sections 2 and 6.1 |
| Unit testbench checks | limitation | test-scrub assumes a latency and a bank input for the owned flag, which the documents do not give. | test plan, section 6.1 |
| gdb_cmd scheduler margin | weakness | At full size gdb_cmd meets 3.125 ns by +246 ps as synthesized and +163 ps after the pre-placement repair on commit 753c3a9, from `bfm_pos_i`, and the margin varied between runs (+106 ps on equal RTL). | build and run, section 6.1 |
| Switch gain stage on a disable | weakness | gdb_sw_gain has no enable, so up to three samples in flight are written into the half of the dropped step, which is cleared before it is read. | datasheet, section 2.2, and test plan, section 6.1 |
| Re-enable with the upstream in mid-step | weakness | A mid or tail tile enabled while its upstream is in mid-step counts one beat error and sends its local beats of that step alone, and no top-level test runs the case. | datasheet, section 3.5, and test plan, section 6.1 |
| Whole-tile synthesis | weakness | make synth of the whole gdb_top meets 3.125 ns by +1,146 ps on commit e6acca1, but nets that fan out across units get no buffer tree and no figure holds wire delay. Every unit now takes its own ENABLED copy. | build and run, section 6.1 |
| Reduced layout size | missed target | The reduced gdb_top is 482,816 cells, because about a hundred real multipliers remain, so it is laid out unit by unit. | build and run, section 7.3 |
