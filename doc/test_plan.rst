==========================
Goderich-DBF test plan
==========================

The chip is checked bit for bit against the C reference model, which is
written from the arithmetic and interface documents. The double-precision
NumPy model judges the accuracy, flatness and isolation targets. Every test
runs with assertions on, from random initial state, on a fixed seed.

1. Unit tests
=============

The units with the hardest internal behaviour have testbenches of their own.
These tests, and those of the models, the register header and this plan, are
listed below.

.. list-table:: Unit tests
   :header-rows: 1

   * - Target
     - Unit
     - Cases
   * - test-model
     - C model
     - rounding and saturation by hand, SECDED columns and errors, both FFTs
       against a double-precision DFT, a tail disabled and started again
       against a fresh tile (every beat and feeder sample of 30 steps), the
       timed cascade pairing worked by hand at lags around the wait limit,
       after an older step, after an upstream cut with silent steps and a
       return ahead of and behind the local beats, and on both sides of the
       256-cycle window, with the cycle in which beat 0 leaves at once, on
       the window in the first cycle outside it, or on the full local FIFO,
       the fine delay rotation (zero delay on every sub-channel, exact
       quarter, half and eighth turns, error against double precision,
       saturation at full scale), every calibration adoption outcome, the set
       bit in the tags and a calibration set mismatch in a chain of two, and
       the frame numbers of acquisitions cut before and after their strobe,
       with and without FRAME_PRESET, before step 0
   * - test-fft_a
     - gdb_fft_a
     - impulses, tones, random, all 256 schedules, saturation, -131,072 in
       an odd bin of an odd step, disables in mid-input (40 cycles and one
       cycle), on the first and on the last input, with output in flight and
       in an idle gap, each followed by steps checked at the usual latency
   * - test-fdly
     - gdb_fdly
     - every sub-channel of every element at fine delays -256, -1, 0, 1 and
       255, random delays and samples, full-scale samples that clamp I, Q or
       both, both sets after reset, adoptions in an idle cycle, on the last
       beat of a step and while disabled, samples of the old set arriving for
       the rest of a step after an adoption on its first and on its middle
       beat, a standby set that changes in every cycle between adoptions,
       disables of one, two and five cycles in mid-step, on the first beat
       and with beats in flight, random gaps, adoptions and disables, each
       beat against the C model, at full size and built again with
       GDB_REDUCED (coverage from the full build only), and two runs with an
       adoption into the set of the sample at the input and an adoption that
       leaves the set bit unchanged, each of which must fail its assertion
       (AdoptNotInFlight, AdoptToggles)
   * - test-fdly-tables
     - gdb_fdly factor tables
     - ``rtl/fdly/gdb_fdly_tables.sv`` against a fresh run of its generator
       ``rtl/fdly/gen_fdly_tables.py``, line by line. It is a prerequisite
       of test-fdly
   * - test-fft_s
     - gdb_fft_s
     - impulses in bins 0, 1, 1,023, 1,024 and 2,047, tones, random, all
       2,048 schedules, saturation, the disables of test-fft_a
   * - test-ctrn
     - gdb_ctrn
     - random pairs, both pipes on one sub-channel, all slots on one
       sub-channel, sub-channels 0 and 255, at cascade offsets 0, 137 and
       320, disables of 1, 3 and up to 2,560 cycles at random points of a
       step, after which the next fill must start at position 0 in half 0
       with no pulse of a dropped step, and two runs with a read of the half
       being written and a rewrite before release, each of which must fail
       its assertion (ReadNotWriteHalf, NoRewriteBeforeRelease)
   * - test-csc
     - gdb_csc
     - skew up to 64 cycles either way, backpressure, head and tail roles,
       tag, beat and overflow errors, an upstream beat 1, 2, 576 or 1,151
       tagged with the next step and upstream beats 1 and 2 both tagged with
       another frame or the next step while the upstream is 32 beats behind,
       announcement latching from steps 252 to 255 only, one bad upstream
       beat 0 in step 252, local-only and filler beats, upstream steps cut
       short, an upstream silent for two steps after a cut with the local beats timed from port to output (at most
       16 cycles) and its return ahead of and behind the local stream, a
       cut 32 beats before the end of a step, a whole upstream step of an
       older frame followed by the upstream 40 cycles behind and ahead, an
       upstream beat 0 of step 12 met by local beat 10 of step 10, a beat 0
       with TLAST right after a cut step, a disable with TREADY low mid-step,
       on beat 0, on the TLAST beat and for 5,000 cycles, the enable set
       again and a reset while the beat is held, the monitor valid, the
       enable set again while the upstream is in the middle of a step, with
       the local stream in mid-step as well and with it 64 beats behind
   * - test-cmd
     - gdb_cmd
     - ring wrap, every command and refusal, bus errors on descriptor, status
       and table reads, bank validity, slot shadow and bin ownership, enable
       request, reset in mid-command, full-bank wload time, enabled commits
       (late limit, arming, sealed banks, completion, cancel on disable,
       preset and a past frame), mon and stats acceptance and refusals, stats
       clear and add-back, prefetch with the producer index moved, full
       remap time, failed wloads that widen a bank's failed range below and
       above, release of a slot without a bin, with gdb_bfm_tables behind the
       scrubber port a shadow word with a double-bit error refused until the
       scrubber rebuilds it from its map word within one table sweep, then
       released and its bin claimed by another slot, left as it is when the
       map word is uncorrectable too, and reported and rebuilt after a map
       that made it uncorrectable dropped its single-bit write-back, ECC_INJECT
       kind bits without a flip bit taken by the next weight, map and shadow
       word
   * - test-cmd-reduced
     - gdb_cmd, reduced configuration
     - HOP_LATENCY 0x100 and 0x1FF read back, a chain offset of 256 refused
       and one of 80 accepted, ECC_INJECT [20] armed while a wload passes the
       unstored weight words 4 to 15 of a slot and taken by word 0 of the
       next slot
   * - test-cmd-cal
     - gdb_cmd_cal with gdb_ingress
     - an adoption at once with ENABLED rising in the next cycle, NEXT while
       enabled and its adoption at the acquisition's frame start, the disable
       that clears IN_FLIGHT, and a CAL_ADOPT write in the cycle after the
       disable that cancels a pending adoption
   * - test-bfm
     - gdb_bfm
     - every row of the decision-point table, head announcement on steps 252
       to 255, degraded state until agreement, 16-bit frame wrap, SECDED on
       the read path, disables of 1, 2, 3 and 7 cycles in mid-step and one
       while beat 0 is in the dot products, with no beat of the cut step
       after the enable
   * - test-mon
     - gdb_mon
     - even, odd, 0 and 2,301 first slots, back-to-back windows, bank
       changes, map mismatch, disable at every stage, write error, reset,
       dropped steps, random windows against a 128-bit reference, full scale
       at N = 65,535 with the middle frames preloaded
   * - test-covar
     - gdb_covar
     - ``J = 2`` and 16 from even and odd first slots, windows started in the
       cycle of the previous done, the highest slots with gaps and entry
       backpressure, bank and calibration changes, degraded beats, bad maps
       at the first step, after a bank change and on an unchecked step,
       disables before the window, in its first step after a window with
       sums, on a named beat, while products run, on the closing beat and
       while the request waits, a write error, reset inside a window,
       dropped steps, a cov accepted while disabled and in the cycle ENABLED
       clears, a frame preset back into the window, random windows, and the
       255-frame window at full scale (section 2.1), each against the C
       model
   * - test-scrub
     - gdb_cmd_scrub with gdb_bfm_tables and gdb_cmd_shadow
     - single and double errors in every table kind of both banks, each
       corrected or logged once, shadow words with double errors rebuilt from
       their map words, write-back races with table writes at five timings
       and with a swap, rate and off, sweep time at GAP 0
   * - test-sw
     - gdb_sw
     - full, partial, back-to-back and skipped steps, every bin checked
       against an independent computation, slots that stop writing for five
       steps across both halves and a bank change, a slot of the other lane
       writing an owned bin, silent slots over random buffer content after
       reset, disables of 1, 2, 3 and 20 cycles with samples in the gain
       stage (mid-step, after beat 1,023 and after the first beat of a step,
       also with the enable in the cycle of the next beat), each followed by
       two steps that lack the beats in flight
   * - test-ingress, test-pfb_a, test-pfb_s
     - the other units
     - smoke tests against an independent computation in the testbench, in
       test-ingress every adoption outcome that the ingress decides, with a
       request in the cycle of a frame start and one in the cycle ENABLED
       clears, in test-pfb_s disables of 1, 2, 3 and 7 cycles while a
       step is sent, with no sample of the cut step after the enable, and in
       test-pfb_a coefficient writes above index 3,071 that share their low
       bits with a loaded index, and disables of 3 to 40 cycles at random
       points of a step
   * - test-py
     - NumPy model
     - flatness and isolation sweeps, confirmed by a shorter C model sweep
   * - test-py-fdly
     - NumPy and C models
     - the one-tile fractional delay scenario realigned by the fine delays in
       both models (and far off without them), and the accuracy scenario
       with a fine delay on every element through the C model
   * - test-py-accuracy
     - C model
     - the accuracy scenario run through the C model instead of the chip and
       measured like test-top-accuracy, outside make test
   * - test-py-design
     - prototypes
     - the prototypes of ``dv/tests/cases`` designed again and compared with
       the committed tables, outside make test
   * - test-py-scenarios
     - scenario generators
     - the accuracy scenario with and without fine delays, the one-tile
       fractional delay scenario and the fine delay alignment scenario of
       ``dv/tests/cases`` written again by their generators into the build
       folder and compared with the committed files, line by line
   * - test-regs
     - register header
     - register offsets, array strides and lengths, every reset value the
       header gives (one is required for each register that does not reset
       to zero), every field of the register map and its macro in both
       directions, interrupt causes, counter indices in table order, opcodes,
       status codes, the words set by each descriptor builder, the status
       word fields and the member offsets and sizes of the mon and stats
       blocks of ``sw/include/gdb_regs.h``, built and run against the tables
       of the interface document, with no header name left unchecked except
       the constants that the document gives only in its prose
   * - test-plan
     - test plan
     - every test target of the makefiles, every formal task and assertion
       twin, the checks of section 5 and every cover point of ``dv/cov``
       named in this plan, and every test of TOP_KNOWN and task of
       FORMAL_KNOWN named in the README's known issues

2. Top-level tests
==================

The top-level testbench drives sixteen element lanes, an upstream chain
model built from the C model, downstream sinks with TREADY patterns, an AXI4
memory model with latency, backpressure and error injection, and the control
path through the command ring. The lane driver and the tile harness (the chip
with its memory model and control driver) are shared with the three-tile
testbench, and both testbenches bind the port and stream assertions of
gdb_tb_sva into every chip. Those checks follow the reset as the chip's
synchronizer passes it, so the outputs are checked as live until the second
edge after reset falls and as idle from the edge after that until the logic
leaves reset. They and the chip's own assertions start once two edges in a row
have sampled reset low, because the synchronizer powers up at random. The tile
harness also holds an edge monitor, which fails the test when a cascade or
feeder output of the chip changes at any time other than the time step of a
rising edge of ``clk_i``.

Each test checks every cascade beat, feeder sample and counter against the C
model. The tests are listed below, with step counts in steps of 1,280 cycles.

.. list-table:: Top-level tests
   :header-rows: 1

   * - Target
     - Cases
   * - test-top-single
     - position 0 of 1, tail, full load of 2,304 beamlets, element input to
       feeder output, 52 steps
   * - test-top-mid
     - position 3 of 7 with the upstream model of the three tiles before it,
       upstream skew up to 32 beats both ways, cascade TREADY low one cycle
       in 64, 30 steps
   * - test-top-accuracy
     - tail of seven, 112 elements, tones at -12 dBFS from the scenario in
       ``dv/tests/cases``, 64 steps, then the accuracy figure
   * - test-top-accuracy-fdly
     - the accuracy test with a link delay of up to one sample on each of
       the 112 elements and the fine delays that cancel it, adopted on every
       tile, measured against the NumPy model with the same fine delays
   * - test-top-jitter
     - tail of two, element jitter and skew, feeder TREADY four cycles in
       five with upstream skew at its limit (alternating +64 and -64 beats),
       30 steps
   * - test-top-onesub
     - all slots on sub-channel 255, then a commit to a bank with a spread
       of slots on sub-channel 0, feeder bin 2,047, bins 0 and 1 from two
       even slots, even and odd slots on the two bin halves
   * - test-top-clip
     - full-scale clipping on every element with worst-case weights, every
       saturation counter, 28 steps
   * - test-top-reset
     - reset in mid-traffic nine steps into a run, an AXI4-Lite write in the
       first cycle after it, a full restart, 30 steps
   * - test-top-commit
     - 26 steps on each bank around a commit while disabled, then a commit
       queued behind a wload that ends in SLVERR
   * - test-top-lanes
     - four enabled lanes, then a lane that stops in mid-run, is disabled
       and realigns
   * - test-top-lanes-overflow
     - the same, with counter 18 against the model, given the cycle in
       which each lane's seventeenth sample after the stop is accepted and
       finds its FIFO full
   * - test-top-mapecc
     - map word double-bit error, repair through the slot shadow, re-maps to
       the same and to a free bin, every feeder sample against the model with
       the slot's bin at zero
   * - test-top-mapzero
     - a bin written for 30 steps, then 30 steps with a double-bit error in
       its slot's active map word, in which the bin reads zero (the model
       zeroes it in every one of them and every feeder sample matches), then
       the map rewritten, with a feeder RMS of at least 2 LSB
   * - test-top-casc-disable
     - head of two, disable with cascade TREADY low in mid-step (beat held
       with TVALID and data stable for 400 cycles, taken, nothing after it),
       disable with TREADY high, and an enable set again while beat 1,151
       waits (that beat first, then beat 0 of the new acquisition), no beat
       passed to gdb_mon while a beat is held or when it is taken
   * - test-top-tail-disable
     - tail of two with all 2,304 slots mapped, disabled in mid-step right
       after an upstream TLAST beat, once with feeder TREADY held low (the
       sample shown in the first disabled cycle held unchanged, the enable
       set again while it waits, then taken) and once with TREADY four
       cycles in five. After each disable no other feeder sample is shown
       until sample 0 of step 0 of the next frame number, every feeder
       sample of the 30 steps after each enable and every counter against
       the model, cascade input TREADY low in every disabled cycle, cascade
       output TVALID never raised
   * - test-top-tail-blip
     - tail of two with all 2,304 slots mapped, ENABLED low for 3, 5 and 8
       cycles at N - 4, N + 1, N + 576 and N + 1,100 of step 5 (N the
       nominal cycle of local beat 0) and at feeder samples 2 and 512 of
       step 1, then for 3 and 8 cycles with feeder TREADY low from before the
       disable until after the enable, each case in an acquisition of its
       own. After each pulse no feeder sample follows the one shown in the
       first disabled cycle until sample 0 of step 0 of the next frame, no
       beat of the cut frame leaves gdb_bfm or gdb_sw, and every feeder
       sample of the three steps after the enable (30 after the last case)
       and every counter match the model
   * - test-top-head-blip
     - head of two with all 2,304 slots mapped, the same pulses at N - 30,
       N - 4, N - 1, N + 1, N + 576, N + 1,151 and N + 1,220 of step 3, then
       with cascade TREADY low across the enable while beat 0 (N + 3) or a
       mid-step beat (N + 576) is held. After each pulse no beat follows the
       held one until beat 0 of step 0 of the next frame, no beat of the
       cut frame leaves gdb_bfm, every cascade beat of the three steps after
       the enable (30 after the last case) and every counter match the
       model, and no beat is passed to gdb_mon while one is held
   * - test-top-role-casc, test-top-reduced-role-casc
     - head of two, a mid-step beat held on the cascade output by TREADY low
       across a disable, then a chain to position 0 of 1 (tail) while it
       waits. The beat stays unchanged for 300 cycles until TREADY rises and
       is taken, no beat follows it for four steps, and feeder TVALID stays
       low. Also at the reduced configuration
   * - test-top-role-feed, test-top-reduced-role-feed
     - tail of one, a feeder sample held by TREADY low across a disable,
       then a chain to position 0 of 2 (head) while it waits. The sample
       stays unchanged for 300 cycles until TREADY rises and is taken, no
       sample follows it for four steps, and cascade output TVALID stays
       low. Also at the reduced configuration
   * - test-top-mon
     - beacon plane wave on a tail of one, sum and difference beams in slots
       2,300 to 2,302 on sub-channel 12 over four frames, every result field
       against the C model, pointing estimate of ``dv/py/mon_pointing.py``
       within 0.02 degrees from the NumPy model
   * - test-top-mon7
     - the same on a tail of seven with the upstream chain model, four
       upstream steps with the degraded flag
   * - test-top-mon-head, -mon-mid
     - the beacon of seven tiles watched on the head and on position 3 with
       upstream skew up to 32 beats both ways, two frames, every result field
       against the C model
   * - test-top-mon-stall
     - the same on position 1 with cascade TREADY low on beat 1,150 of every
       step and three cycles in 97, beats counted once when taken. The stall
       is timed from the beat number in the cascade output TUSER: the sink
       drops TREADY from the cycle after beat 1,148 is shown, for four
       cycles. The test fails unless beat 1,150 was shown with TREADY low
       for at least 512 cycles in all (one per step of the window) and
       beat 1,151 for at least one cycle
   * - test-top-monrules
     - BAD_FIELD cases of mon and stats, MON_BUSY while a mon is armed and
       while it integrates, ABORTED by the disable on a mon whose block
       write then fails (BUS_ERROR in MON_STATUS), a window across a swap
       with MAP_MISMATCH (a slot on another sub-channel), frame numbers
       0xFFFE to 0x0002 across 0xFFFF, a commit for the next frame right
       behind a mon in mid-frame, on time
   * - test-top-stats
     - snapshots with and without clear while the clip, saturation and
       weight error counters run, no event lost
       across the clear, block against the register reads, BUS_ERROR on the
       block write with the counts kept
   * - test-top-wgterr
     - double-bit weight errors in a live and a standby slot (product zeroed,
       counter, log, interrupt), then the scrubber: single-bit weight, map
       and shadow errors corrected once, double-bit errors logged with
       SCRUB_DED, traffic bit-exact throughout
   * - test-top-scrub-table
     - head of two. While bank 0 carries traffic, a remap of slot 801 of
       standby bank 1 to another sub-channel, whose map word holds a
       single-bit error, and a wload from other data
       of rows 600 to 603, whose row 600 holds a single-bit error in weight
       0 of both slots, each with the scrubber reading the row a few cycles
       before the command writes it (timing below). Fails unless a
       write-back of each row was dropped for a table write. After a commit,
       the cascade output carries the new data bit-exact in every mapped
       slot of those rows, counter 44 is at most the 3 injected words, counter 45,
       SCRUB_ERR_LOG and SCRUB_DED stay clear, and every other counter is
       as modelled
   * - test-top-scrub-swap
     - head of two, row 0 of bank 1 with single-bit errors in its map word
       and in weight 0 of slot 0, a commit of bank 1 for frame 42, and the
       scrubber reading the row 3 cycles before step 0 of frame 42 reads
       bank 1 (timing below). Fails unless a write-back of the row was dropped for
       a beamformer read. Traffic bit-exact across the swap, both words
       counted once in counter 44 after the next visit, no drop for a table
       write, counter 45, SCRUB_ERR_LOG and SCRUB_DED clear, the
       corrected-read counters at least 1 and no higher than the model's,
       268 steps
   * - test-top-hop, test-top-reduced-hop
     - HOP_LATENCY written with 0x100, with the cascade offset bound (320
       cycles, 80 reduced) and with the bound plus one, each read back and
       followed by chain position 1 of 2 with the tail role. The status and
       CHAIN are compared with the model, which refuses an offset past the
       bound with BAD_FIELD, so 0x100 is refused at the reduced size only
   * - test-top-shadow-repair
     - datapath disabled, scrubber off, slot 1,230 of bank 1 mapped to bin
       1,511 and mapped again with ECC_INJECT [22] (bits 4 and 20 flipped).
       A map of the slot with valid clear must then give SHADOW_ECC and a map
       of slot 1,231 to bin 1,511 BIN_OWNED. The scrubber, enabled at GAP 0,
       must raise SCRUB_DED on ``irq_o`` within 200,000 cycles with counter
       45 at 1 and SCRUB_ERR_LOG naming kind 2, bank 1 and slot 1,230. The
       rebuild must then show in counter 44 within three times the sweep time
       of interface section 2.4 (44,817 cycles), and the model rebuilds the
       word from the map word. One sweep time later counters 44 and 45 must
       still read 1 and the log be unchanged, and both maps must then give
       OK. Every status and the other counters match the model
   * - test-top-ports
     - AXI4-Lite reads with RREADY held low, memory read data interleaved
       between IDs, feeder TVALID held until its transfer on disable,
       element FIFO overflow on fifteen lanes in one cycle
   * - test-top-buserr
     - control port SLVERR on writes to read-only registers, outside the map
       and of a delay above 64, and on reads outside the map, nothing
       changed. SLVERR and DECERR on the middle of three descriptor fetches
       (RING_ERROR status, RING_ERR_ADDR, interrupt, the descriptor not
       executed), on a table read (BUS_ERROR with the slots written, bank
       invalid, commit refused, reload), on a status write (RING_ERR_ADDR,
       interrupt, the command executed) and on a stats block with clear
       (every count kept), DECERR and OKAY on mon blocks of windows ended by
       the disable, each outcome against the model or the interface rule
   * - test-top-sched-head, -mid, -tail
     - commit while enabled at positions 0, 3 and 6 of seven, swap at the
       first beat of step 0 of the named frame (frame 42) and at the first
       feeder sample built from it, 264 steps
   * - test-top-sched-late
     - commit at the head during step 253 of ``F - 1`` (frame 41), LATE, no
       change
   * - test-top-sched-tagerr-mid, -tail
     - wrong frame tag on upstream beat 0 of step 252, the tile still swaps
   * - test-top-sched-unannounced, -missed
     - position 3 armed with the chain silent, so without announcement
       (cancelled), and a tail not armed while the chain swaps (missed,
       degraded for one frame until the chain returns to its bank and
       agrees, 520 steps)
   * - test-top-sched-stranded
     - disable, preset and a past frame each end a commit, then a commit
       swaps
   * - test-top-sched-busy
     - wload and map to sealed banks refused with BANK_BUSY until
       COMMIT_DONE
   * - test-top-sched-driver
     - tail, full-bank wload, 64 maps and a commit while traffic runs
   * - test-top-sched-edge-head, -mid, -tail
     - three commits around the late limit of the head, one per frame, and
       commits in the last cycles before the decision point of mid and tail,
       each outcome one of the two legal ones and changing once with the
       execution cycle
   * - test-top-sched-casc
     - upstream steps of another frame and past the skew FIFO, with and
       without an announcement in flight
   * - test-top-sched-cycle-head-late, -head-ontime
     - head, commit for ``F`` (frame 42) executed in the cycle the
       beamformer starts step 252 of ``F - 1`` (LATE) and in the cycle before
       (swap at ``F``)
   * - test-top-sched-cycle-mid, -tail
     - positions 3 and 6, commit executed in the last cycle of ``F - 1``
       (frame 41), the cycle before the decision point, swap at ``F`` with
       the chain
   * - test-top-sched-cycle-mid-late
     - position 3, commit executed at the decision point of ``F`` (frame
       42, LATE), the chain swaps without it, missed and degraded
   * - test-top-casc-tagstep, test-top-reduced-casc-tagstep
     - position 1 of 3 with every upstream step 32 beats behind the local
       one (8 at the reduced configuration), and in steps 6, 12 and 18 one
       upstream beat (beat 16, the middle beat, the last beat) tagged with
       the next step and the right frame. After each, counter 27 counts one
       more tag error, the beats before it pair, the rest of that step
       leaves alone and degraded, and the next step pairs whole without a
       degraded beat, 22 steps
   * - test-top-casc-tagstep-first, test-top-reduced-casc-tagstep-first
     - the same with beats 1, 2 and 3 tagged with the next step, each
       taken by the cycle in which beat 0 can first be at the upstream FIFO
       head (interface section 5)
   * - test-top-sched-casc-lag
     - upstream steps 30 and 252 sent 236 cycles late, so that two steps
       each lag past the local wait, and a step of an older frame, every
       beat against the model's pairing by beat timing, counter
       31 after each of them, the announcement latched from the first paired
       beat of steps 252 to 255
   * - test-top-sched-casc-wait
     - position 3, one upstream step at each lag of 72 to 79 cycles (the
       local FIFO fills from 73) and of 151 to 158 cycles (the first beat
       queued at the step end waits out its 79 cycles from 152), then eight
       steps cut after 1,022
       to 1,099 beats whose next step returns 64 cycles late, the last take
       257 to 180 cycles before the next local beat 0 reaches the head, every
       beat and counter 31 after each lagging or returning step against the
       model
   * - test-top-chain
     - three real tiles (head, mid, tail) on one element feed, one commit
       swapping all three at the same step, a commit late at the head
       cancelled on mid and tail
   * - test-top-chain-cut
     - head of three disabled in step 252 while its link to the mid is held,
       beat 600 held and taken, the mid's short step and silent steps sent
       alone and degraded with counter 31 and one beat error counted, the
       tail's degraded steps, the head back at the next frame with its beats
       ahead of the mid's (hop latency 48), every beat, feeder sample and
       counter of the three tiles against the model
   * - test-top-chain-cal
     - three real tiles, each with its own standby gains, delays and fine
       delays, written with a first write of ELEM_FDELAY in the first cycle
       after the reset. Every tile adopts at a named frame (CAL_BUSY while
       pending, no set mismatch), a named frame in progress is LATE on every
       tile, then the head keeps its set while the mid and tail adopt at the
       next frame, so the mid counts one set mismatch per step and the tail
       counts degraded steps. A pending adoption is cancelled by the
       disable. CAL_STATUS, CAL_DONE and CAL_ERROR after each case against
       the interface rules and the model, counter 47 zero while every tile
       is on one set, counters 47 and 33 equal to the steps of the split
       frame, every beat, feeder sample and counter against the model
   * - test-top-chain-cal-preset
     - three real tiles name the same frame, and the mid takes a preset at
       that frame start with the adoption pending, so its adoption is
       cancelled while the head and tail adopt. Every tile adopts again at
       the next frame, which keeps the chain split because each adoption
       toggles the set bit, then the mid adopts alone and the chain joins.
       The mid and the tail count one set mismatch per step of the two split
       frames (512 each) and the tail as many degraded steps, with no
       further mismatch after the join. CAL_STATUS, CAL_DONE, CAL_ERROR and
       irq_o after each case by the interface rules and the model, every
       beat, feeder sample and counter against the model
   * - test-top-chain-cal-reset
     - three real tiles name the same frame, and the head is reset alone in
       the gap after its output step 16, which removes its pending adoption
       without an outcome or an interrupt and restores the reset calibration
       in the standby set. The head is set up again and returns at the named
       frame on set 0 (hop latency 48) while the mid and tail adopt, so the
       mid sends 239 silent steps alone (counter 31) and then counts one set
       mismatch per step of that frame, until the head adopts alone at the
       next frame and the chain joins. The element lanes are not shown to
       the head until its element TREADY returns. Checks as in
       test-top-chain-cal-preset
   * - test-top-chain-reset
     - three real tiles on the reset calibration (hop latency 48). The
       mid's ``rst_ni`` falls between clock edges while it shows beat 600 of
       step 16, stays low for 8 edges and rises between edges. The mid must
       still run at the two rising edges after the fall, so beats 600 and
       601 are taken and the tail sees a cut after 602 beats, and its
       cascade TREADY and TVALID must be low after the second edge. The mid
       is set up again and returns at the next frame. Before its own reset
       the tail must show counter 29 once, counter 31 for the 550 beats past
       the cut and the 239 silent steps, counter 33 for 240 degraded steps
       and no other cascade count, in the model by these rules and in the
       chip against the model. The tail is then reset in the same way while
       the mid shows beat 600 of step 272, so it must take beats 600 and 601
       before its TREADY falls, and it returns a frame later. The edge
       monitor, every beat and feeder sample (those of the tail's cut step
       and of its feeder steps in flight then checked for their values only)
       and every counter of the three tiles against the model
   * - test-top-chain-cov
     - three real tiles, with slots weighted 0x8000 on one element of one
       tile and zero on every other element of the chain. The mid runs a
       cov of eight lanes of the head and eight of its own, and the tail
       one of 16 lanes spread over the three tiles, both over the first
       frame. Each block, its bursts, COV_STATUS and COV_DONE against the C
       model, every entry between two tiles non-zero, and the entry of a
       lane taken on two tiles equal to that lane's power. 264 steps
   * - test-top-hitless
     - tail of one at full load for 64 frames, a commit at every frame
       boundary after a full wload and 512 maps, every switch beat and
       feeder sample and every counter against the model
   * - test-top-hitless6
     - the same over six frames, for a quick look, outside make test
   * - test-top-cal-rules
     - head of two, each CAL_ADOPT outcome of the interface document:
       adopted at once while disabled, NEXT at the acquisition start,
       CAL_BUSY while pending and while IN_FLIGHT, LATE for the frame in
       progress and a past one, the frame of FRAME_COUNT named while enabled
       and not acquired (pending, then LATE at the acquisition's first frame
       start), a named next frame adopted at its step 0
       (set bit of every cascade step checked at the port), cancelled by a
       disable and by a frame start that takes FRAME_PRESET, removed by a
       reset. Standby writes without an adoption, ELEM_FDELAY and CAL_FRAME
       written in the first cycle after a reset, CAL_STATUS and the
       interrupts against the interface rules and the model. IN_FLIGHT of the
       adoption at the acquisition start and of the one at the named frame,
       which meets samples of the old set in gdb_fdly
       (``u_cov_fdly.cp_adopt_in_flight``), must still be set after sample
       127 of the frame's step 0 is accepted and clear before beat 0 of that
       step leaves the cascade output. A last run with the analysis FFT
       unscaled turns full-scale samples off the axes, and counter 46 must
       count saturations and equal the model
   * - test-top-fdly-align
     - head of two, eight tones at sub-channel centres through converter
       links with fractional delays (``dv/py/gen_fdly_align_scenario.py``), each
       slot one element on one sub-channel. Without fine delays the phases
       must spread beyond 0.5 degrees, standby fine delays without an
       adoption must leave every beamlet unchanged, and the adopted fine
       delays must bring every element within 0.5 degrees and 0.05 dB of
       element 0 at every sub-channel, every beat against the model
   * - test-top-fdly-settle
     - head of two, then tail of one, each at full load. One calibration
       set (gain, delay and fine delay of every element) is adopted while
       disabled, and a second is named for the second frame of the
       acquisition, which runs 64 steps past that frame start. Every
       cascade beat and feeder sample is compared with the C model of the
       adoption and with a second C model that runs on the second set from
       the acquisition start. The eight steps before the adoption must
       differ from the second model. Counted from the adoption frame start,
       every output must equal it from step 24 on at the cascade output and
       from step 48 on at the feeder. The datasheet gives about 48 for the
       feeder, which the test reads as the 24 steps of the analysis
       prototype plus the 24 transforms that the synthesis commutator sums.
       Both counts are printed
   * - test-top-fdly-settle-fine
     - the runs of test-top-fdly-settle with a second set that keeps every
       gain and integer delay of the first and changes only the fine
       delays, each output against the second C model with the same limits
       of 24 steps at the cascade output and 48 at the feeder, both counts
       printed
   * - test-top-cal-disable
     - head of two. A NEXT adoption at the acquisition start and a named
       frame in a running acquisition are each ended by a CTRL write that
       clears ENABLE while a read has just shown IN_FLIGHT, the first before
       sample 127 of step 0 is accepted and the second after it. With
       ENABLED read clear, IN_FLIGHT must read clear and the outcome must
       stay OK with the new ACTIVE_SET, CAL_DONE raised by the adoption and
       CAL_ERROR clear. A CAL_ADOPT written after the reads, and in the
       second case as the very next access after the disable, must be
       adopted at once (OK, ACTIVE_SET toggled, neither pending nor in
       flight, CAL_DONE). Counters 38 to 40 must stay zero, and the run on
       the set of that CAL_ADOPT is checked beat by beat, with every
       counter, against the model. The model must number the acquisition
       after the first cut one past the cut frame (interface 2.1), and that
       acquisition runs on its number. A last acquisition takes FRAME_PRESET
       at its strobe and is cut once ACQUIRED reads set, before step 0 ends.
       FRAME_COUNT must read the preset before the cut and PRESET_PENDING
       must read clear after it, and the next acquisition must run on the
       preset plus one, as numbered by the model
   * - test-top-cov
     - tail of one, a cov of J = 16 on the last 16 slots (2,288 to 2,303)
       for one frame of 256 steps, its result written while AWREADY,
       WREADY and BVALID are offered 30, 40 and 20% of the cycles. Every
       header and entry byte, the address and length of every burst with
       AWID 3, COV_STATUS, COV_DONE and the descriptor status word are
       compared with the C model, fed with the beats the monitor model
       takes
   * - test-top-cov-rules
     - tail of one, a cov refused for each BAD_FIELD cause (reserved bits
       of words 0 to 3, 5 and 6, a last slot equal to, below and 16 past
       the first, a last slot past 2,303, no frames, an unaligned address
       and blocks of J = 16 and J = 2 that cross 4 kB), then J = 2 from
       slot 0 with slot 1 on another sub-channel (MAP_MISMATCH) for one
       frame, with a cov behind it refused as COV_BUSY while armed and
       another while it integrates, and a field error while busy still
       BAD_FIELD
   * - test-top-cov-abort
     - tail of one, four covs ended by a disable: one accepted right
       after reset and enabled without a frame strobe (no sample), J = 2
       on slots 2,302 and 2,303 disabled after the frame strobe and before
       beat 0 of step 0 leaves the adder (no sample), J = 16
       from slot 1,000 disabled after 40 steps with SLVERR on its third
       entry burst, and J = 6 from slot 2,001 disabled in step 0 of its
       window, after beat 0 and before the named beats, with DECERR on the
       header. The cut step must leave every entry zero after the earlier
       window's sums. Beats of the model are held until the cut beat is
       known from the step timing
   * - test-top-cov-mon
     - tail of two, J = 16 from the odd slot 2,287 beside a mon of slots
       2,300 to 2,302 for the same frame, the upstream beats of steps 44 to
       47 carrying the degraded flag, both result blocks against the models
   * - test-top-cov-commit
     - tail of one, J = 8 from slot 1,501 for three frames (768 steps), a
       commit to bank 1 for the second frame and a CAL_ADOPT with NEXT set
       during it, so that the bank and calibration set flags are set and
       the integration goes on across both
   * - test-top-null
     - head of two, a wanted tone and an interferer 30 dB above it on user
       sub-channel 20 from different directions. A cov of 16 slots, each
       weighted 0x8000 on one element, gives the element covariance of the
       first frame, which must equal the C model and lie within 1e-3 of the
       double-precision model. cov_null.py computes nulling weights from it
       (sample matrix inversion toward the wanted direction with a diagonal
       loading of 0.1 of the mean element power, quantized to Q1.15), which
       are loaded with a wload into bank 1 and committed for the third
       frame. The interferer's suppression in the nulled slot against a slot
       with conventional weights, measured over 128 steps after the swap,
       must be within 0.25 dB of the suppression of the same weights in the
       double-precision model, and the wanted tone within 0.05 dB. 640 steps
   * - test-top-null-seed2
     - test-top-null with the wanted and interferer directions, the
       interferer bin and the starting phases of both tones drawn from seed
       2 (wanted at (-4.8, -4.0) degrees, interferer at (-39.4, 8.0) degrees
       on bin -28), on simulator seed 2, measured over 64 steps before and
       64 steps after the swap (576 steps)
   * - test-top-null-two
     - test-top-null with two interferers of half the power each, at (-32,
       14) and (12, 38) degrees on bins 16 and -24, each interferer held to
       the same rule, measured as in test-top-null-seed2 (576 steps)
   * - test-top-cov-busy
     - tail of one. COV_STATUS is read in every third or fourth cycle, from
       before a cov of J = 16 from slot 1,200 is fetched until after
       COV_DONE, and each read is timed by its address handshake, with
       irq_o (COV_DONE alone enabled) in that cycle. An earlier cov aborted
       before its window leaves ABORTED as the old outcome, and a cov
       refused with COV_BUSY while the first is armed must change nothing.
       The memory holds AWREADY low for 600 cycles once the first cov AW is
       offered, WREADY for 600 cycles after that AW is taken and the
       header's BVALID for 1,500 cycles, with readies at 30, 40 and 20% in
       between. A read must show COV_BUSY clear with the old outcome up to
       the descriptor's last read beat, COV_BUSY set with the old outcome
       from the cycle after the status write's AW until the header's
       write response, and COV_BUSY clear with the result in every cycle in
       which irq_o is high, never another value and never a step back.
       irq_o must stay low until after the header's response. Each of eight
       phases (before the descriptor, armed while disabled, armed while
       enabled, window open, window ended, entry bursts, header response,
       after COV_DONE) must hold at least 20 reads, and the block is then
       checked as in test-top-cov
   * - test-top-cov-disable-sweep
     - tail of one, J = 2 from slot 600, the memory without backpressure so
       that every run repeats the timing of the one before. In each run
       ENABLE is set without a frame strobe, a cov is rung, and the CTRL
       write that clears ENABLE is taken a fixed number of cycles after the
       descriptor's last read beat, from 4 before it to 4 after the status
       write's AW, both measured by a first run. A cov whose block goes out
       within 3,000 cycles was accepted before the disable and must write
       ABORTED without a sample. Any other cov is armed, and must read
       COV_BUSY with the old outcome, leave COV_DONE and irq_o clear, write
       nothing through a further enable of 1,000 cycles without a strobe,
       and write ABORTED at the next disable. A disable before the
       descriptor's last beat must leave the cov armed and one after the
       status write must abort it, and the outcome must change once over
       the sweep, from armed to aborted. The last armed offset is run
       again, and the cov must then integrate the first frame of the next
       acquisition with status OK. Each block, descriptor status, RING_CONS
       and counter is checked against the models
   * - test-top-reduced-single, test-top-reduced-commit,
       test-top-reduced-sched-driver
     - the same tests of single, commit and sched-driver at the reduced
       layout configuration (datasheet section 8), built with GDB_REDUCED
       against the C model built with it, in a build of their own
       (``build/top-reduced``)
   * - test-top-reduced-cov
     - test-top-cov at the reduced configuration, J = 16 on slots 560 to
       575, the last of its range
   * - test-top-reduced-wgt-inject
     - one-slot wloads whose last table beat (elements 12 to 15) the memory
       holds for 20 cycles, each with ECC_INJECT [20] and both flips written
       a given distance after that beat is taken, 3 to 14 cycles, while the
       wload passes elements 4 to 15, which the reduced tile does not store.
       A first run at 19 cycles sets the write's timing, and every distance
       measured at the ports must be the one aimed at. ECC_INJECT is read
       back after that wload and after a wload of another slot, against the
       model, which keeps the injection armed until the next stored word
       (element 0 of that slot). Then 8 steps with all 26 slots mapped, with
       every feeder sample, counter 23 and WGT_ERR_LOG against the model

The scrubber race tests time their stimulus and count the races from probes
read hierarchically for timing only: the request (``req_q``), the held row
(``row_bank_q``, ``row_addr_q``) and the drop conditions of gdb_cmd_scrub
(``u_dut.u_cmd.u_scrub``), the row read, queue head and gap counter of
gdb_bfm_tables (``scrub_read``, ``scrub_head``, ``scrub_head_valid``,
``scrub_gap_q``) and its bank use (``bfm_busy``), the command's table writes
on the table port (``u_dut.u_cmd.tbl_o`` without the write-backs that
``scrub_req_o.wb`` marks) and the beamformer position (``u_bfm.pos_o``). A
write-back dropped for a table write is ``wb_drop``, or ``hold_q`` with a bit
of ``pending_q & hit_now`` set, and one dropped for a beamformer read is
``rsp_i.wb_dropped``. These are the conditions of the cover points
``u_cov_scrub.cp_wb_drop_table_write`` and ``u_cov_scrub.cp_wb_drop_bfm_read``,
and a drop counts for the race while the scrubber holds the row under test.
The probes never give an expected value.

Both tests run as the head of a chain of two, so that every slot's partial sum
is compared bit-exact at the cascade output. At a tail the synthesis rounds
away most of a single small bin: with wb_drop tied low in gdb_cmd_scrub, the
scrubber wrote a stale map word and a stale weight back after the commands,
and the tail's feeder output still matched the model.

Both tests stop the scrubber through SCRUB_CTRL alone, with the row before the
row under test as its last read: GAP 0 up to 16 rows before it, GAP 63 from
there so that each register write lands between two requests, and the disable
after the request of that row. The GAP of that last request sets the free
cycles between the release and the read of the row under test. The cycle
relations of the interface document (section 2.4) give the windows.

In test-top-scrub-table each command under test runs behind a lead wload of
eight slots of bank 1 that writes in every cycle. The scrubber is released
while the lead writes and reads the row GAP + 2 cycles after the lead's last
write. A calibration of the same commands on other rows, with the scrubber
stopped, measures the distance from that write to the command's first write
to the row, and GAP puts the read 5 cycles before the map word of the remap
(drop window 4 to 7 cycles) and 4 cycles before the first word of the wload
(window 1 to 7 cycles), all counted on the table port. The memory runs without backpressure in this test,
so that the calibration and the race see the same command timing.

In test-top-scrub-swap the scrubber is stopped with row 1,150 of bank 0 as
its last read, before the datapath is enabled, and released while step 255
of frame 41 reads bank 0. Row 1,151 waits at the head of the queue and is
read in the first idle cycle, and GAP, set from the idle run between the two
steps before, puts the read of row 0 of bank 1 3 cycles before step 0 of
frame 42 reads bank 1 (window 1 to 6 cycles).

The cycle tests time their doorbells from two ports of the beamformer
instance inside ``gdb_top``, read hierarchically for timing only:
``u_bfm.pos_o`` (``gdb_bfm_pos_t``, the step the beamformer reads) and
``u_bfm.sched_i.armed`` (``gdb_sched_t``, the armed commit). The lanes run
without jitter. A calibration commit in step 20 of the first frame gives the
cycles from the RING_PROD write to execution, which is the cycle before the
commit shows armed (interface document, section 7). The start of the limiting
step is predicted from its element input at the distance seen two steps
before. Each test then checks that the step started in the predicted cycle,
that the RING_PROD handshake and the descriptor fetch came at the calibrated
distances and, for an accepted commit, that it executed in the cycle aimed
at. The status and every later effect come from the C model, given the step
in which the commit executed.

2.1 Covariance
--------------

The covariance estimation is checked against the C model of the cov command
(``dv/model/gdb_model_cov.c``), which is written from the interface and
fixed-point datapath documents, at four levels.

test-covar drives gdb_covar alone with beats, commands, entry ready
patterns and write responses, and compares every request, header and entry
with the model, together with COV_STATUS and the done pulse. It also runs
the 255-frame window at full scale. At the tile's rate that window is
65,280 steps and 83.6 million cycles, far too long for a top-level test, so
the testbench cuts each step to beat 0 and the named beats with one beat on
either side and sends the steps 288 cycles apart, the spacing of one slot at
the reduced configuration. The window then takes 18.8 million cycles, and
samples of -2^23 in both parts on slots 0 and 1 take their entries to the
bound of 2^63 - 2^55.

The top-level tests of a tail (test-top-cov, -cov-rules, -cov-abort,
-cov-mon, -cov-commit, -cov-busy, -cov-disable-sweep and
test-top-reduced-cov) run the command through the ring and
compare every byte of the block in memory, the address and length of every
burst with AWID 3, COV_STATUS and COV_DONE with the model, fed with the
beats that leave the cascade adder. test-top-chain-cov takes element-space
blocks on three real tiles, a cross block of 8 x 8 on the mid and 16
elements of all three tiles on the tail. test-top-null closes the loop. The
element covariance of the head of two gives nulling weights, which are
loaded and committed, and the suppression of the interferer is measured
against the double-precision model. test-top-null-seed2 and
test-top-null-two close it again on a geometry drawn from a second seed and
on two interferers.

test-top-cov-busy and test-top-cov-disable-sweep judge the timing of a cov
from the ports alone, with no probe of the RTL. A register read returns the
value of the cycle in which its address is taken or of the next (interface
document, section 1.5), and irq_o shows IRQ_STATUS of its own cycle, so each
COV_STATUS read is placed against the descriptor fetch, the status write and
the bursts and responses of the block on the memory port. The disable sweep
places the CTRL write on every cycle from before the descriptor arrives to
after its status is written, so one run clears ENABLED in the cycle that
accepts the cov. Which run that is cannot be shown from the ports, because
neither the distance from the descriptor's last beat to its execution nor
that from the CTRL write to ENABLED is specified. The test shows that the
outcome changes once inside the range and that the last armed offset then
runs a whole window. A chip that aborted a cov accepted in the cycle
ENABLED clears would move the change by one cycle and still pass.

No formal proof covers gdb_covar. Its pipeline invariants, among them that
no read meets a word still being summed and that the diagonal im is zero,
are concurrent assertions checked in every simulation that holds the unit.

3. Formal proofs and mutants
============================

SymbiYosys proves the properties below at the sizes given (make formal). A
task is named by its .sby file and, where the file has tasks, the task.

.. list-table:: Formal proofs
   :header-rows: 1

   * - Task
     - Property
     - Method
   * - gdb_fifo_flop_d4, gdb_fifo_flop_d5, gdb_fifo_ram_d4, gdb_fifo_ram_d5
     - flop and RAM builds at depth 4 and 5, order kept, nothing lost or
       duplicated, count, ready exactly when not full, output held while not
       accepted
     - unbounded (pdr for the flop builds, induction at depth 3 for the RAM
       builds)
   * - gdb_secded_data32, gdb_secded_data36
     - at 32 and 36 data bits, clean words pass, every single error
       corrected, every double error flagged
     - complete
   * - gdb_ctrn
     - the writer and the readers are never on one half
     - unbounded (pdr)
   * - gdb_sw
     - each traffic beat written at most once per step
     - unbounded (pdr)
   * - gdb_csc
     - output beats 0 to 1,151 in order within one step, never a partial
       step, payload held while stalled, also across a disable
     - unbounded (pdr)
   * - gdb_csc_progress
     - with the upstream silent and the downstream ready, a head beat leaves
       within 80 cycles
     - unbounded (induction at depth 3)
   * - gdb_csc_order
     - every local beat leaves exactly once and in order through the real
       local FIFO
     - unbounded (induction at depth 3)
   * - gdb_own
     - in either bank no two traffic slots own one feeder bin, in the map
       words, the slot shadow and the bin table, through maps, re-maps to the
       same and to a free bin, BIN_OWNED refusals, the reset sweep and loads
       that end in a bus error, and the bin table agrees with the ownership
       bitmap
     - unbounded at the reduced configuration (induction at depth 2,
       bitwuzla)
   * - gdb_bank_prove
     - a step reads one bank, the bank changes only at step 0 of the armed
       frame and to the armed bank, the decision point gives the outcomes of
       the decision-point table (interface section 3.4), every armed commit
       has exactly one outcome, an accepted commit is not late, and no table
       write reaches a sealed bank or the active bank
     - unbounded (induction at depth 3)
   * - gdb_bank_preset
     - the same with a preset allowed in the cycle of a decision point
     - bounded, no failure to depth 12
   * - gdb_cal_prove
     - the CAL_ADOPT outcomes and the judgement of a pending adoption at a
       frame start (interface section 2.5): the active set changes only at an
       adoption and to the standby set, the set bit toggles once per adoption
       and tags the vectors from the frame that starts, at most one adoption
       is pending, a write while pending or in flight is refused with CAL_BUSY
       and changes nothing, a named frame already past ends LATE and is never
       adopted, a preset, a disable or a reset cancels a pending adoption, a
       NEXT adoption is taken at the first frame start, and CAL_STATUS,
       CAL_DONE, CAL_ERROR and FRAME_COUNT follow the rules
     - unbounded (induction at depth 2)
   * - gdb_cal_cover
     - every outcome is reached: adopted at once, at a named frame and at the
       next frame start, LATE at the write and at a frame start, cancelled by
       preset and by disable, CAL_BUSY while in flight, and IN_FLIGHT cleared
       by the first sample of the new set
     - cover, all reached within 7 cycles

The three cascade proofs share one harness, gdb_csc_formal.sv, whose
parameters select the step checks, the progress bound or the marked beat.

The ownership and bank proofs run on the real units, which take their
dimensions from the package. The bank proof runs at full size and the
ownership proof at the reduced configuration (512 traffic slots and 512 feeder
bins), where its induction closes in minutes. The ownership harness joins
gdb_cmd_exec, gdb_cmd_shadow, gdb_cmd_sweep, gdb_cmd_fetch, gdb_cmd_tbl_arb
(the table port order of gdb_cmd) with the port's output register,
gdb_bfm_tables and gdb_sw_tbl. Descriptors
arrive one at a time after the sweep, and table reads are answered for the
bursts issued with any data and any response, SLVERR included. The scrubber
and ECC injection are off. The RAMs are replaced by a model that holds no
words, and the harness keeps the shadow and map words of two traffic slots of
one bank, all three chosen by the solver. A shadow read of any other slot of
that bank returns any word whose bin is in range and held by neither watched
slot, which is the property itself for that pair of slots. The supporting
invariants tie the running map's state to the bitmap and to every bin write
still in the command engine's table register, the port register or the bin
table's write register. The properties are sampled at the clock edge, so an induction at
depth 2 is one step on them. The bank harness joins gdb_cmd_exec,
gdb_cmd_sched and gdb_bfm, with the port register between them. Step tags, ready pulses, the latched announcement,
presets and every response are free, ENABLE is modelled as the register that
waits for a command taken while disabled, and a wload is checked while
gdb_cmd_exec waits for its fetch.

The calibration harness joins gdb_ingress and gdb_cmd_cal at full size as
gdb_cmd and gdb_top connect them. CAL_ADOPT writes, CAL_FRAME, ENABLED,
PRESET_ARM and FRAME_PRESET, the standby set, the element streams, the fine
delay output and the reset are free. The harness holds the adoption rules as a
model of its own and checks the status, the outcome pulses and the active set
against it. A write in the cycle of a frame start is judged after that frame
start. No CAL_ADOPT write comes in the first cycle with ENABLED low, which the
register port cannot give (a CTRL write clears ENABLED, and the port applies
one write in two cycles). Without that limit the proof fails: such a write is
judged as enabled and ends CANCELLED instead of adopted at once.

Every harness also runs as a concurrent-assertion twin in Verilator (make
formal-sva), driven at random by a testbench of its own. The twins are listed
below with the tasks whose harness they drive.

.. list-table:: Assertion twins
   :header-rows: 1

   * - Twin
     - Tasks
   * - gdb_fifo_formal_tb
     - gdb_fifo_*
   * - gdb_secded_formal_tb
     - gdb_secded_*
   * - gdb_ctrn_formal_tb
     - gdb_ctrn
   * - gdb_sw_formal_tb
     - gdb_sw
   * - gdb_csc_formal_tb
     - gdb_csc and gdb_csc_progress (a tail with a wait bound and a mid tile
       with a stalling downstream)
   * - gdb_csc_order_formal_tb
     - gdb_csc_order
   * - gdb_own_formal_tb
     - gdb_own
   * - gdb_bank_formal_tb
     - gdb_bank_prove and gdb_bank_preset
   * - gdb_cal_formal_tb
     - gdb_cal_prove and gdb_cal_cover

The twins of gdb_own and gdb_bank drive the same harnesses at random for
about 8,000 and 100,000 cycles. Each twin failed on a planted fault in a copy
of the RTL (BIN_OWNED never given, and a swap that leaves the active bank
unchanged). The gdb_cal twin runs 400,000 cycles with strobes every 8 to 60
samples and a fine delay output 40 cycles behind the ingress. It failed on a
preset that does not cancel and on an adoption taken while in flight, also
with only its concurrent assertions left in the harness.

make formal-eqy applies each waived mutant to a copy of its file and proves
the copy equal to the original with eqy. Every partition is proved with pdr
from the all-zero state, with reset as a free input. The target is not part
of make formal. Mutant m38 is proved on gdb_cmd_fetch. Mutant m49 is proved
on gdb_covar fed by gdb_cmd_exec (harness ``formal/gdb_covar_eqy.sv``) at the
full configuration, because gdb_covar alone is not equal. A command of one
slot, which its CommandInRange assertion forbids, gives a run of one pair,
and the mutant then requests the result three cycles early. gdb_cmd_exec
refuses such a command with BAD_FIELD, so the proof covers every command the
tile can give.

make mutants applies each of the 51 rows of the mutant table (one-line RTL
faults drawn with shuf across the units, half in control logic) to a copy of
the tree and runs the test named in its row. The two rows of gdb_fdly are its
share of a draw of forty rows over every unit, and both are datapath rows. The
nine rows of gdb_covar (m48 to m56, five control and four datapath) are its
share of a later draw of forty rows over every unit with gdb_covar, drawn from
a table holding only the header. A row counts as killed when its
test fails with a verdict of its testbench in the log (an assertion, a FAIL
line or a cycle watchdog). A build error or a wall-clock timeout is no kill,
and any other failure, such as a simulator crash, is reported as a crash.
make mutants-draw adds rows and keeps the existing ones.
When an edit moves a drawn line, ``dv/mutants/draw_mutants.py --follow`` moves
its row to the new line number. Rows m50 and m55 carry the renamed and
realigned text of their lines after a style edit of gdb_covar, with the same
fault on the same statement, and both were killed again by test-covar.

The cascade progress proof assumes that the downstream is always ready and
that the local stream sends whole steps in order, with frame and step fixed.
Downstream stalls are run in simulation only (test-csc, test-top-mid and
test-top-mon-stall).

gdb_own proves ownership at the reduced configuration only. At full size
(2,048 traffic slots and bins) the same induction had not finished after 25
minutes with bitwuzla, or after 10 minutes with yices, on the loaded machine.
The reduced build has 9-bit bins in map and shadow fields of 11 bits, where
the full build has no bit to spare.

4. Coverage
===========

Every unit and top-level testbench is built with Verilator line and user
coverage, and each test run writes its own coverage file, apart from the
cases at the end of this paragraph. make coverage merges the files of the runs
with verilator_coverage and sums the lines and branches of ``rtl/`` per unit,
counting every source line and branch once over all its instances. The target
is 90% of lines and 90% of branches in every unit, the shared cells of
``rtl/common`` included (Goderich-DBF build and run, section 1.1). A missing
coverage file, a record that does not parse, a unit without records, a unit
below the target, an exclusion that no longer holds and a cover point below
without a hit each fail the run, except a point named in COV_KNOWN of
``dv/cov/cov.mk``, which is a known issue with its reason. The
64-frame run (test-top-hitless) is built without coverage, because it is the
longest run of make test and coverage slows a simulation by 1.1 to 1.8 times
in the unit tests. test-top-sched-driver runs the same kinds of case with
coverage (a full-bank wload, maps and a commit while traffic runs), with 64
maps and one commit in place of 512 maps and 63 commits. The
reduced-configuration tests are built without coverage as well, and the runs
of the tests in TOP_KNOWN do not count, because a failing test can stop before
it writes its file. The five tests of three tiles run one binary, each in a
folder of its own, and the coverage file of each counts (``COV_RUNS`` in
``dv/cov/cov.mk``).

Testbenches, cover modules and the memory macro models are outside the design
and are not instrumented. Logic of ``rtl/`` that no stimulus can reach is
excluded with its reason in ``dv/cov/cov_exclude.txt``, and no reachable logic
is excluded.

The cover points are cover properties in modules of ``dv/cov`` that are bound
into the units, so the RTL is unchanged and a point counts in the unit
testbench and at the top level alike. A point is named by its instance and
property. The report of make coverage gives the hits of every point and the
tests that hit it.

4.1 Commit scheduler
--------------------

The points below cover every row of the decision-point table of the interface
document (section 3.4) and the two late limits. A late limit point is hit only
by a commit executed in the very cycle of the step start.

.. list-table:: Commit scheduler cover points
   :header-rows: 1

   * - Point
     - Case
   * - ``u_cov_bfm.cp_row_head_swap``
     - armed for ``G`` on the head, swap
   * - ``u_cov_bfm.cp_row_announced_swap``
     - armed for ``G``, announcement of the same bank, swap
   * - ``u_cov_bfm.cp_row_unannounced_cancel``
     - armed for ``G``, no announcement, cancelled
   * - ``u_cov_bfm.cp_row_other_bank_cancel_missed``
     - armed for ``G``, announcement of the other bank, cancelled and missed
   * - ``u_cov_bfm.cp_row_past_cancel``
     - armed for a past frame, cancelled
   * - ``u_cov_bfm.cp_row_unarmed_missed``
     - not armed, announcement of a bank other than the active one, missed
   * - ``u_cov_bfm.cp_row_no_change``
     - decision point without an outcome
   * - ``u_cov_bfm.cp_degraded_set``, ``u_cov_bfm.cp_degraded_cleared``
     - tile degraded, and back at a decision point that agrees
   * - ``u_cov_cmd.cp_late_head``, ``u_cov_cmd.cp_late_other``
     - LATE on the head and on another tile
   * - ``u_cov_cmd.cp_late_head_limit``
     - LATE on the head in the cycle the beamformer starts step 252 of
       ``F - 1``
   * - ``u_cov_cmd.cp_late_other_step0``
     - LATE on another tile in the cycle the beamformer starts step 0 of ``F``

4.2 Commands and monitor
------------------------

Every refusal is counted where the status word is posted to the ring, and every
mon result where MON_DONE is raised. UNSUPPORTED has no point, because every
opcode of this release is implemented and an unknown one is BAD_OPCODE.

.. list-table:: Command and monitor cover points
   :header-rows: 1

   * - Point
     - Case
   * - ``u_cov_ring.cp_status_bad_opcode``, ``u_cov_ring.cp_status_bad_field``,
       ``u_cov_ring.cp_status_enabled``, ``u_cov_ring.cp_status_bank_busy``,
       ``u_cov_ring.cp_status_bin_owned``, ``u_cov_ring.cp_status_bus_error``,
       ``u_cov_ring.cp_status_commit_busy``, ``u_cov_ring.cp_status_bank_active``,
       ``u_cov_ring.cp_status_late``, ``u_cov_ring.cp_status_bank_invalid``,
       ``u_cov_ring.cp_status_shadow_ecc``, ``u_cov_ring.cp_status_ring_error``,
       ``u_cov_ring.cp_status_mon_busy``
     - descriptor status of each refusal code
   * - ``u_cov_mon.cp_mon_ok``, ``u_cov_mon.cp_mon_map_mismatch``,
       ``u_cov_mon.cp_mon_aborted``, ``u_cov_mon.cp_mon_bus_error``
     - MON_STATUS of each mon result
   * - ``u_cov_exec.cp_reset_mid_command``
     - reset while a command executes
   * - ``u_cov_scrub.cp_wb_drop_table_write``
     - scrubber write-back dropped because a table write reached the word
   * - ``u_cov_scrub.cp_wb_drop_bfm_read``
     - scrubber write-back dropped because it would meet a beamformer read
   * - ``u_cov_scrub.cp_wb_drop_shadow_write``
     - shadow write-back dropped because a command wrote the word first

4.3 Datapath
------------

The datapath points cover the cascade cases, the FIFO limits, the edge
sub-channels and bins, and every saturation point of the fixed-point datapath
document that stimulus can reach.

.. list-table:: Datapath cover points
   :header-rows: 1

   * - Point
     - Case
   * - ``u_cov_csc.cp_up_wrong_tag``, ``u_cov_csc.cp_up_beat_error``,
       ``u_cov_csc.cp_up_bank_mismatch``
     - upstream beat with a wrong tag, a wrong beat count and another bank
   * - ``u_cov_csc.cp_up_past_skew_fifo``
     - upstream beat that finds the skew FIFO full
   * - ``u_cov_csc.cp_up_degraded_beat``, ``u_cov_csc.cp_out_degraded_beat``
     - degraded upstream beat paired, degraded beat sent
   * - ``u_cov_csc.cp_local_sent_alone``, ``u_cov_csc.cp_filler_beat``,
       ``u_cov_csc.cp_local_discarded``, ``u_cov_csc.cp_step_dropped``
     - local beat sent alone and counted, filler beat, local beat discarded,
       step dropped
   * - ``u_cov_csc.cp_local_alone_no_wait``, ``u_cov_csc.cp_upstream_back``,
       ``u_cov_csc.cp_absent_first_waits``
     - local beat sent alone without waiting while the upstream is absent,
       the upstream beat that ends the absence, and a beat 0 at the FIFO head
       that waits because the upstream is only between steps
   * - ``u_cov_ingress.cp_lane_fifo_full``, ``u_cov_ingress.cp_lane_fifo_overflow``
     - element FIFO full on an enabled lane, and overflowing
   * - ``u_cov_pfb_s.cp_feed_fifo_full``, ``u_cov_pfb_s.cp_feed_fifo_drop``
     - feeder FIFO at 512 samples, and a sample dropped
   * - ``u_cov_bfm.cp_sub0_traffic``, ``u_cov_bfm.cp_sub255_traffic``
     - active slot on user sub-channel 0, and on 255
   * - ``u_cov_bfm.cp_all_slots_one_sub``
     - all 2,304 slots of a step active on one user sub-channel
   * - ``u_cov_sw.cp_bin0_traffic``, ``u_cov_sw.cp_bin2047_traffic``
     - switch write to feeder bin 0, and to 2,047
   * - ``u_cov_ingress.cp_gain_sat``
     - ingress gain saturation
   * - ``u_cov_pfb_a.cp_filter_sat``
     - analysis filter saturation
   * - ``u_cov_fft_a.cp_stage0_sat``, ``u_cov_fft_a.cp_stage1_sat``,
       ``u_cov_fft_a.cp_stage2_sat``, ``u_cov_fft_a.cp_stage3_sat``,
       ``u_cov_fft_a.cp_stage4_sat``, ``u_cov_fft_a.cp_stage5_sat``,
       ``u_cov_fft_a.cp_stage6_sat``, ``u_cov_fft_a.cp_stage7_sat``
     - analysis FFT saturation per butterfly stage
   * - ``u_cov_fft_a.cp_twiddle0_sat``, ``u_cov_fft_a.cp_twiddle1_sat``,
       ``u_cov_fft_a.cp_twiddle2_sat``
     - analysis FFT saturation in the twiddle steps after pairs 0 to 2
   * - ``u_cov_fdly.cp_output_sat``, ``u_cov_fdly.cp_output_sat_both``
     - fine delay saturation, and a sample whose I and Q both clamp
   * - ``u_cov_fdly.cp_set0_used``, ``u_cov_fdly.cp_set1_used``
     - samples on each fine delay set
   * - ``u_cov_fdly.cp_adopt_set0``, ``u_cov_fdly.cp_adopt_set1``,
       ``u_cov_fdly.cp_adopt_in_flight``
     - adoption into each set, and in a cycle with a sample of the old set
   * - ``u_cov_fdly.cp_quarter0``, ``u_cov_fdly.cp_quarter1``,
       ``u_cov_fdly.cp_quarter2``, ``u_cov_fdly.cp_quarter3``
     - fine delay rotation in each quarter turn
   * - ``u_cov_csc.cp_sum_sat``
     - cascade sum saturation
   * - ``u_cov_sw.cp_gain_sat``
     - switch gain saturation
   * - ``u_cov_fft_s.cp_stage0_sat``, ``u_cov_fft_s.cp_stage1_sat``,
       ``u_cov_fft_s.cp_stage2_sat``, ``u_cov_fft_s.cp_stage3_sat``,
       ``u_cov_fft_s.cp_stage4_sat``, ``u_cov_fft_s.cp_stage5_sat``,
       ``u_cov_fft_s.cp_stage6_sat``, ``u_cov_fft_s.cp_stage7_sat``,
       ``u_cov_fft_s.cp_stage8_sat``, ``u_cov_fft_s.cp_stage9_sat``,
       ``u_cov_fft_s.cp_stage10_sat``
     - inverse FFT saturation per stage, twiddle included
   * - ``u_cov_pfb_s.cp_output_sat``
     - synthesis output saturation

The beamlet sum cannot saturate (datasheet, section 3.4), so gdb_cov_bfm
asserts it in place of a cover point. The assertion SumNeverSaturates fails
every test in which a beamlet sum saturates, in every build that carries the
cover modules. The 64-frame run, the reduced configuration and the mutant
copies are built without them, so they do not check it.

4.4 Ports and reset
-------------------

The memory port points count every response handshake by ID, so each read and
write path is seen with OKAY, SLVERR and DECERR. The control port answers
OKAY or SLVERR only.

.. list-table:: Port and reset cover points
   :header-rows: 1

   * - Point
     - Case
   * - ``u_cov_top.cp_ring_read_okay``, ``u_cov_top.cp_ring_read_slverr``,
       ``u_cov_top.cp_ring_read_decerr``
     - descriptor read (ARID 0) responses
   * - ``u_cov_top.cp_table_read_okay``, ``u_cov_top.cp_table_read_slverr``,
       ``u_cov_top.cp_table_read_decerr``
     - table read (ARID 1) responses
   * - ``u_cov_top.cp_status_write_okay``, ``u_cov_top.cp_status_write_slverr``,
       ``u_cov_top.cp_status_write_decerr``
     - status word write (AWID 0) responses
   * - ``u_cov_top.cp_stats_write_okay``, ``u_cov_top.cp_stats_write_slverr``,
       ``u_cov_top.cp_stats_write_decerr``
     - stats block write (AWID 1) responses
   * - ``u_cov_top.cp_mon_write_okay``, ``u_cov_top.cp_mon_write_slverr``,
       ``u_cov_top.cp_mon_write_decerr``
     - mon block write (AWID 2) responses
   * - ``u_cov_top.cp_axil_read_okay``, ``u_cov_top.cp_axil_read_slverr``,
       ``u_cov_top.cp_axil_write_okay``, ``u_cov_top.cp_axil_write_slverr``
     - control port responses
   * - ``u_cov_top.cp_reset_mid_traffic``
     - reset while the datapath is enabled and beats or samples flow

4.5 Covariance
--------------

The covariance points cover the window shapes, every result status and flag
where COV_DONE is raised, each refusal of a cov, and the bursts of the result
write. A field refusal point counts only a descriptor that passes every
earlier field check, so each cause is seen on its own.

.. list-table:: Covariance cover points
   :header-rows: 1

   * - Point
     - Case
   * - ``u_cov_covar.cp_cov_slots_2``, ``u_cov_covar.cp_cov_slots_16``
     - a block of ``J = 2``, and of ``J = 16``
   * - ``u_cov_covar.cp_cov_first_even``, ``u_cov_covar.cp_cov_first_odd``
     - a block whose first slot is even, and odd
   * - ``u_cov_covar.cp_cov_ok``, ``u_cov_covar.cp_cov_aborted``,
       ``u_cov_covar.cp_cov_bus_error``
     - COV_STATUS of each outcome but MAP_MISMATCH
   * - ``u_cov_covar.cp_cov_map_mismatch``
     - a block with status MAP_MISMATCH
   * - ``u_cov_covar.cp_cov_bank_changed``, ``u_cov_covar.cp_cov_cal_changed``
     - a block with the bank flag, and with the calibration set flag
   * - ``u_cov_covar.cp_cov_empty_written``
     - a block written with no integrated step, its entries zero
   * - ``u_cov_covar.cp_cov_degraded_beat``
     - a named beat with the degraded flag
   * - ``u_cov_covar.cp_cov_entry_stalled``
     - an entry beat held while gdb_cmd is not ready
   * - ``u_cov_covar.cp_cov_abort_in_run``
     - ENABLED clears while the products of a step run
   * - ``u_cov_exec.cp_cov_accept``
     - a cov accepted
   * - ``u_cov_exec.cp_cov_refuse_few_slots``,
       ``u_cov_exec.cp_cov_refuse_many_slots``,
       ``u_cov_exec.cp_cov_refuse_past_end``,
       ``u_cov_exec.cp_cov_refuse_no_frames``,
       ``u_cov_exec.cp_cov_refuse_unaligned``,
       ``u_cov_exec.cp_cov_refuse_page_cross``
     - BAD_FIELD for a last slot below the first slot plus one, ``J`` above
       16, a last slot past the highest slot, ``N = 0``, an unaligned address
       and a block that would cross 4 kB
   * - ``u_cov_exec.cp_cov_refuse_busy``
     - a cov refused with COV_BUSY
   * - ``u_cov_cmd.cp_cov_burst_split``
     - an entry burst after the first of a block
   * - ``u_cov_cmd.cp_cov_other_between_bursts``
     - a status, stats or mon write granted between two bursts of a cov block
   * - ``u_cov_cmd.cp_cov_entry_skid``
     - an entry beat held in the skid register of the write path
   * - ``u_cov_cmd.cp_cov_bus_error``
     - the write of a cov block ends with an error

5. Other checks
===============

The checks below read, synthesize or lay out the design without a simulation
against the model, or run the simulations above in another way. Those marked
outside CI are not part of the README's test command.

.. list-table:: Other checks
   :header-rows: 1

   * - Target
     - Check
   * - lint
     - lint-tb, then Verilator ``-Wall`` and slang with ``-Werror`` on the
       shipped build
   * - lint-tb
     - the same on every testbench with the sources of its simulation build
       (lint-tb-top, -chain and one per unit testbench), waivers with their
       reasons in ``dv/lint``
   * - elab
     - Yosys reads the design and fails on a latch, a combinational loop, or
       an undriven or multiply driven net
   * - formal
     - every task of section 3, failing on a task without PASS unless it is
       in FORMAL_KNOWN
   * - formal-sva
     - the assertion twins of section 3
   * - formal-eqy
     - the waived mutants proved equal to the original, outside CI
   * - mutants
     - the mutant table of section 3, without coverage
   * - coverage
     - the runs of section 4 and their report
   * - coverage-report
     - the report of section 4 from the coverage files of the last runs,
       without running the tests again
   * - synth
     - Yosys synthesis of the whole tile and OpenSTA timing at the slow corner
       at 3.125 ns, outside CI (synth-<unit> for one unit)
   * - pnr
     - the layout of every unit at the reduced configuration, or of its
       sub-modules for a unit over 40,000 cells, and ``syn/pnr_check.py`` over
       the reports, outside CI (pnr-<name> for one unit or piece)
   * - netlist-x
     - the netlist of the reduced gdb_top started from X in Icarus, with
       every macro word at X, no X or Z on a TVALID, TREADY, AXI4 or
       AXI4-Lite valid or ready output or on irq_o from the last reset cycle
       through 400 idle cycles, a pfb load of the analysis prototype through
       the ring, an enable with the reset defaults, element samples with the
       frame strobe, register reads and a disable, and no unknown register
       read but of the synthesis filter's saturation counter, outside CI
   * - netlist-single
     - test-top-single at the reduced configuration on the netlist, its cells
       replaced by their Liberty functions, outside CI (NETLIST_TEST names
       another test)
   * - netlist-test
     - netlist-x and the single, commit and sched-driver tests at the reduced
       configuration on the netlist, outside CI
   * - netlist-cells
     - the Liberty function of every cell type of the netlist, as
       ``syn/flatten.tcl`` converts it, against the platform's cell model in
       Icarus, outside CI

6. Cases not simulated
======================

The edge tests test-top-sched-edge-* place a commit's execution within a
window of five cycles. The cycle tests hit the late limit of the head and the
decision point of a mid and a tail tile exactly, on one seed each.

The C model pairs cascade beats by their cycles only in
test-top-sched-casc-lag and test-top-sched-casc-wait. There the testbench
gives it the cycle in which each upstream beat is taken at the cascade input
and the nominal cycle of each local beat (interface document, section 5),
which holds exactly because every lane sends a sample each ten cycles and the
cascade output is always ready. The model adds the latencies of that section
to the FIFO heads and takes the decisions, the wait limit, the full local FIFO
and the upstream absent rule cycle by cycle as the datasheet (section 3.5)
gives them. The other tests pair by the untimed rules, which give every beat
exactly while both streams stay within the skew, but not counter 31 after an
upstream step of an older frame, so counter 31 is not compared in
test-top-sched-casc. Lags with a break, an overflow or backpressure are not
run with beat timing.

test-top-sched-casc-wait cuts eight upstream steps, each followed by a step
64 cycles behind the local beats. The returning step shows the cycle in which
the next local beat 0 left only if that beat left by the return's first take,
65 cycles after it reached the head, which holds for a last take 192 to 257
cycles before it reached the head. From 182 to 191 cycles the window ends
after that take, and at 181 and below the beat expires on the full local
FIFO, so those cuts give the same pairing whether the window is judged once
or in every cycle. A return later than 72 cycles would fill the local FIFO,
and none is run after a cut. The last cycles of the window before the beat
expires, and the silent steps after a cut, are checked by the model's unit
tests only. A disable inside the window is neither run nor modelled.

One case of the cascade disable is not run at the top level: a held beat
taken by a downstream tile that was itself disabled and is enabled again
before the upstream tile. The interface document does not say how a tile
treats an upstream beat other than beat 0 that arrives with no step open. For
the same reason test-top-tail-disable clears the enable in the gap after an
upstream TLAST beat, so no upstream beat is shown in the first disabled cycle.
test-top-tail-blip stops the upstream beats two cycles before each disable,
as an upstream tile disabled first with no beat shown would.

Two CTRL writes driven back to back on the control port leave ENABLED low for
3 cycles, and no shorter pulse can be made there. The blip tests measure the
pulse of every spacing of the two writes before they run, print every pulse,
and run the requested pulses of 1 and 2 cycles as 3.

A monitored beat held across the disable is run in test-top-casc-disable.
Beat 1,151 (monitor slot 2,302) waits while the enable is set again, and the
beat valid from gdb_csc to gdb_mon, probed in the RTL, must stay low until the
held beat has been taken. No mon is armed, so the check is on that valid and
not on a result block.

A CAL_ADOPT write that reaches the ingress in the cycle of a frame start is
run in test-ingress only. The ports give the cycle in which the strobe sample
is accepted, but not the cycle in which the ingress takes it as a frame start,
so the write cannot be aimed at that cycle without a probe. The preset and the
reset with an adoption pending are run on one tile in test-top-cal-rules. On
the chain of three tiles the disable is run in test-top-chain-cal, the preset
on the mid in test-top-chain-cal-preset and the reset on the head in
test-top-chain-cal-reset. The reset of the mid and of the tail, in
test-top-chain-reset, drops the cascade TREADY of the tile before it, and the
steps that a long-held TREADY drops there are not in the chain model. The
testbench therefore takes the upstream beats itself from the second edge after
the reset falls, and hides them from the reset tile until the upstream has
ended a step 255 after the tile is enabled again, so that tile sees the next
frame from its first beat.

6.1 Known limits of the tests
-----------------------------

The limits below stand beside the cases of this section, each under the name
of its known issue in the README.

.. list-table:: Known limits of the tests
   :header-rows: 1

   * - Known issue
     - Limit
   * - Scrubber in the C model
     - The C model has no scrubber. Top-level tests that inject ECC faults
       turn the scrubber off, except test-top-wgterr, test-top-scrub-table,
       test-top-scrub-swap and test-top-shadow-repair, which check its
       counters, log and interrupt against the faults they inject.
       test-top-shadow-repair applies the scrubber's rebuild of the shadow
       word to the model once counter 44 shows it. Counter 44 is exact in
       test-top-wgterr and test-top-scrub-swap. In test-top-scrub-table it
       is only bounded by the 3 injected words, because the commands rewrite
       every injected word and whether a write-back went out first depends
       on the cycle. The model counts a corrected read at every step, so
       test-top-scrub-swap bounds the corrected-read counters of the chip by
       those of the model.
   * - Disable on the tail
     - test-top-tail-disable passed without coverage in 12.3 s of CPU time
       (310,672 cycles, 90 feeder steps and 93,051 samples). The first
       disable held the sample of frame 0 step 21 for 359 cycles while the
       enable was set again, and the second took the sample of frame 2 step
       9 in the disable cycle. Every counter read zero in the chip and the
       model, so the counters show only that nothing was counted. Because
       each disable falls in the gap after an upstream TLAST beat, upstream
       beats shown to a disabled tile are run in test-csc only, where 11,296
       of them found TREADY low. test-model checks that the restart of the
       model matches a fresh tile, and mid-input flushes of gdb_fft_s are
       checked by test-fft_s only.
   * - Short disables
     - Pulses of 1, 2, 3 and 7 cycles reach gdb_bfm and gdb_pfb_s in
       test-bfm and test-pfb_s only. Before the flush of the beamformer dot
       products and the synthesis bank pipeline on a disable, a 3-cycle pulse
       let up to 2 beats and 5 feeder samples of the dropped step out after
       the enable, and test-top-tail-blip and test-top-head-blip both failed.
       In gdb_pfb_a the assertion OutContiguous fails on a disable of one
       cycle with an output beat in that cycle (seen in a copy of the unit
       testbench), so test-pfb_a disables for 3 cycles or more.
   * - Cascade cut step late
     - test-top-chain-cut passes at its hop latency of 48 and, run by hand,
       at the default of 16, where the tail still paired every beat of the
       cut step that left the mid late.
   * - Upstream back behind the local stream
     - The untimed pairing of the C model, which the chain tests use, pairs
       the whole returning step, so a chain test whose upstream returns
       behind the local stream would differ from the chip. test-csc runs the
       case and allows either outcome for the first 48 beats, and in
       test-top-chain-cut the beats of the head lead those of the mid.
   * - Port flops
     - No assertion can show that a port comes from a flop. That
       ``elem_tready_o``, ``m_axi_rready_o`` and ``s_axil_arready_o`` each
       come from a flop is kept by their direct connections, and the
       assertions compare each port with its flop.
   * - Cascade beat timing
     - test-top-sched-casc-lag and test-top-sched-casc-wait match the chip in
       every beat and in counter 31 (5,580 and 16,919 at the end). In
       test-top-sched-casc-wait, cuts after 1,022, 1,023, 1,060 and 1,087
       beats make the returning step send 66, 65, 28 and 1 local beats
       alone, as worked by hand from the 256-cycle window judged in every
       cycle, and the chip does the same. A beat 0 that would leave on the
       window in the 10 cycles before it expires leaves after the first take
       of the return, so there the window is checked by the model's unit
       tests only.
   * - Fine delay settling
     - test-top-fdly-settle changes gain, delay and fine delay together on a
       single tile, as head of two and as tail of one, and
       test-top-fdly-settle-fine changes the fine delays alone. A tile with
       upstream tiles is not run, because the second C model cannot take an
       upstream chain. The feeder count varies with the data (44 steps on
       seed 1, 43 on seed 2), since the last differences are single samples
       at the ends of the prototype. With the fine delays alone changed, the
       cascade output equals the second model from the adoption on and the
       feeder from step 22, because the rotation follows the analysis
       transform and only the synthesis bank settles.
   * - Adoption cases at the top level
     - The C model has no in-flight window between steps, so
       test-top-cal-rules checks the CAL_BUSY refusal inside the IN_FLIGHT
       window against the interface rule and does not pass that write to the
       model. The chain reset of test-top-chain-cal-reset falls in the gap
       between steps.
   * - Fine delay test limits
     - The 0.05 dB amplitude limit of test-top-fdly-align cannot catch a
       fine delay fault, because the amplitude error is 0.0063 dB without
       fine delays and 0.0076 dB with them, so the phase limit carries that
       test. In test-top-cal-rules the C model judges a CAL_ADOPT written in
       a running acquisition by the chip's FRAME_COUNT, and the expected
       status codes of the interface rules are checked beside it.
       test-top-cal-disable reads IN_FLIGHT set before the disable only for
       the adoption at the acquisition start. For an adoption at a named
       frame the specification gives no bound on the first sample of the new
       set, so IN_FLIGHT may already have cleared in the 3 cycles between its
       read and the disable. Interface section 2.5 names no counter and no
       interrupt for a disable while IN_FLIGHT is set, and the test expects
       the status OK to stay and CAL_ERROR to stay clear, as the chip and the
       C model do. The C model numbers the first frame of an acquisition at
       the strobe that the top-level testbench sees on every lane, so an
       acquisition cut before its first step still numbers its frame. The
       chain, monitor and unit testbenches start the model at the first
       step, so a cut before the first step is not modelled there.
   * - Covariance timing at the ports
     - The interface document gives no latency from the header's write
       response to COV_BUSY clearing and COV_DONE, so test-top-cov-busy
       bounds them by that response and by irq_o only. On seed 1 the last
       busy read was taken 1 cycle before the response, the first idle read
       2 cycles after it and irq_o rose 3 cycles after it. The document does
       not say what COV_STATUS [7:0] holds while a cov is busy, and the test
       expects the outcome of the cov before, because the header's response
       is the only event named as changing it. STATUS holds no COV_BUSY bit,
       which is COV_STATUS [8] only. The cycle that accepts a cov is not seen
       at the ports, so test-top-cov-disable-sweep hits the disable in that
       cycle without showing which run did (section 2.1). On seed 1 a CTRL
       write taken up to 1 cycle after the descriptor's last beat left the
       cov armed, and from 2 cycles after it aborted the cov, with the status
       write's AW 5 cycles after the last beat.
   * - Scrubber races at the top level
     - test-top-scrub-table and test-top-scrub-swap time each race from
       probes of the RTL (section 2), so they fail at their setup on a
       netlist. Each drop is hit at one timing, near the middle of its
       window, on seeds 1 to 3.
   * - One bin at a tail's feeder output
     - With the table-write drop of gdb_cmd_scrub tied low, the stale map
       word and weight written back after the commands showed at the head's
       cascade output (beats 400 and 600 from step 4 on) but left every
       feeder sample of a tail equal to the model (section 2).
       test-top-mapzero (with a feeder RMS floor of 2 LSB) and
       test-top-mapecc still judge one bin at a tail's feeder output, and
       whether every one-bin fault of their size shows there was not
       checked.
   * - Unit testbench checks
     - test-csc compares the upstream TREADY in every cycle with the
       interface rule (high exactly while enabled and out of reset at a
       position other than 0). test-scrub reads the owned flag of every
       feeder bin of both banks before and after the scrubber's sweeps, with
       bins claimed and released through the ownership inputs as a map does
       (545 of 4,096 owned). The documents give neither the latency of the
       owned flag nor the bank input that an ownership update takes, so
       test-scrub holds each bin for two cycles before it reads the flag and
       drives the command bank and the ownership bank alike.
   * - Switch gain stage on a disable
     - test-sw runs its disables with samples in the gain stage (section 1)
       and checks every feeder bin after the enable. That case found a
       fault, now fixed, in which a beat held in the input register in the
       first disabled cycle was still written, into a half that no step
       cleared, so a stale sample could be read in the next step.
   * - Re-enable with the upstream in mid-step
     - test-csc runs the enable with the upstream in mid-step in two cases,
       with the local stream in mid-step as well and with it 64 beats
       behind. The second found a fault, now fixed, in which the discard named the last step opened
       before the disable, so all 1,152 local beats were counted. The
       top-level tests do not run the case, because in the tile the local
       stream restarts only with a new acquisition.
