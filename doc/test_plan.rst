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

.. list-table:: Unit tests
   :header-rows: 1

   * - Target
     - Unit
     - Cases
   * - test-model
     - C model
     - rounding and saturation by hand, SECDED columns and errors, both FFTs
       against a double-precision DFT
   * - test-fft_a
     - gdb_fft_a
     - impulses, tones, random, all 256 schedules, saturation, -131,072 in
       an odd bin of an odd step
   * - test-fft_s
     - gdb_fft_s
     - impulses in bins 0, 1, 1,023, 1,024 and 2,047, tones, random, all
       2,048 schedules, saturation
   * - test-ctrn
     - gdb_ctrn
     - random pairs, both pipes on one sub-channel, all slots on one
       sub-channel, sub-channels 0 and 255
   * - test-csc
     - gdb_csc
     - skew up to 64 cycles either way, backpressure, head and tail roles,
       tag, beat and overflow errors, announcement latching
   * - test-cmd
     - gdb_cmd
     - ring wrap, every command and refusal, bus errors on descriptor, status
       and table reads, bank validity, slot shadow and bin ownership, enable
       request, reset in mid-command, full-bank wload time
   * - test-ingress, test-pfb_a, test-bfm, test-sw, test-pfb_s
     - the other units
     - smoke tests against an independent computation in the testbench
   * - test-py
     - NumPy model
     - flatness and isolation sweeps, confirmed by a shorter C model sweep

2. Top-level tests
==================

The top-level testbench drives sixteen converter-link lanes, an upstream chain
model built from the C model, downstream sinks with TREADY patterns, an AXI4
memory model with latency, backpressure and error injection, and the control
path through the command ring.

.. list-table:: Top-level tests
   :header-rows: 1

   * - Target
     - Cases
   * - test-top-single
     - position 0 of 1, tail, full load of 2,304 beamlets, element input to
       feeder output
   * - test-top-mid
     - mid tile with the upstream model, skew both ways, cascade backpressure
   * - test-top-accuracy
     - tail of seven, 112 elements, tones at -12 dBFS, accuracy figure
   * - test-top-jitter
     - element jitter and skew, feeder TREADY four cycles in five with
       upstream skew at its limit
   * - test-top-onesub
     - all slots on one sub-channel, sub-channels 0 and 255, feeder bin 2,047,
       bins 0 and 1 from two even slots, even and odd slots on the two bin
       halves
   * - test-top-clip
     - full-scale clipping on every element with worst-case weights
   * - test-top-reset
     - reset in mid-traffic, an AXI4-Lite access in the first cycle after it
   * - test-top-commit
     - commit while disabled, and a commit queued behind a failed wload
   * - test-top-lanes
     - four enabled lanes, a lane that stops in mid-run
   * - test-top-mapecc
     - map word double-bit error, repair through the slot shadow
   * - test-top-mon
     - beacon plane wave on a tail of one, sum and difference beams over
       four frames, every result field against the C model, pointing
       estimate within 0.02 degrees from the NumPy model
   * - test-top-mon7
     - the same on a tail of seven with the upstream chain model, four
       upstream steps with the degraded flag
   * - test-top-monrules
     - BAD_FIELD cases of mon and stats, MON_BUSY while a mon is armed and
       while it integrates, ABORTED by the disable, BUS_ERROR in MON_STATUS
       for a failed block write, a window across a swap
       with MAP_MISMATCH, frame numbers across 0xFFFF, a commit for the next
       frame right behind a mon in mid-frame, on time
   * - test-top-stats
     - snapshots with and without clear while counters run, no event lost
       across the clear, block against the register reads, BUS_ERROR on the
       block write with the counts kept
   * - test-top-wgterr
     - double-bit weight errors in a live and a standby slot (product zeroed,
       counter, log, interrupt), then the scrubber: single-bit weight, map
       and shadow errors corrected once, double-bit errors logged with
       SCRUB_DED, traffic bit-exact throughout
   * - test-top-ports
     - AXI4-Lite reads with RREADY held low, memory read data interleaved
       between IDs, feeder TVALID held until its transfer on disable,
       element FIFO overflow on fifteen lanes in one cycle

3. Formal proofs and mutants
============================

SymbiYosys proves the properties below at the sizes given, and each has a
concurrent-assertion twin that runs in Verilator (make formal-sva).

.. list-table:: Formal proofs
   :header-rows: 1

   * - Task
     - Property
     - Method
   * - gdb_fifo flop and RAM builds, depth 4 and 5
     - order kept, nothing lost or duplicated, count, ready exactly when not
       full, output held while not accepted
     - unbounded (pdr, or 1-step induction)
   * - gdb_secded, 32 and 36 data bits
     - clean words pass, every single error corrected, every double error
       flagged
     - complete
   * - gdb_ctrn
     - the writer and the readers are never on one half
     - unbounded (pdr)
   * - gdb_sw
     - each traffic beat written at most once per step
     - unbounded (pdr)
   * - gdb_csc
     - output beats 0 to 1,151 in order within one step, never a partial
       step, payload held while stalled
     - unbounded (pdr)
   * - gdb_csc_progress
     - with the upstream silent, a head beat leaves within 88 cycles
     - bounded, depth 96, outside CI; fails at depth 94 (known issue)

make mutants applies each row of the mutant table (deliberate test bugs,
drawn with shuf across the units, half in control logic) to a copy of the tree
and runs the test named in its row.

4. Planned cases
================

The cases below wait for the commit scheduler, the monitor, the scrubber and
the stats command.

.. list-table:: Planned cases
   :header-rows: 1

   * - Case
     - Check
   * - Hitless commit
     - full load with a commit at every frame boundary for 64 frames, every
       cascade beat and feeder sample against the model
   * - Commit on the last cycle of a frame
     - late exactly at the head's start of step 252 of frame ``F - 1``, on
       time one cycle earlier
   * - Upstream tag error in one announcing step
     - tile 3 of seven sees a wrong frame tag in step 255 of frame ``F - 1``,
       every armed tile still swaps at ``F``, one degraded step
   * - Stranded commit
     - preset, disable and a missed frame each cancel a pending commit with
       status and interrupt
   * - Scrubber against wload
     - a write-back of a word that a wload rewrote after the scrubber read it
       is dropped
   * - Scrubber across a swap
     - a write-back that would meet a beamformer read of the bank is dropped
