======================================
Goderich-DBF design review findings
======================================

The specification was reviewed before design work by working concrete cases
through it step by step. Each row gives the failing case, its severity, the fix
in the design or the reason for none, and the test or run that covers it. The
make target names the run.

1. Findings
===========

The findings and their fixes are listed below.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Slots 0 and 2 (both pipe 0) map to bins 0 and 1,024. The inverse FFT
       takes bins ``b`` and ``b + 1024`` in one cycle, so with one single-port
       RAM per switch lane both reads go to the same RAM whenever one pipe
       owns both bins.
     - high
     - Each switch lane is split into two RAMs on bin bit 10, the bit that
       separates the two bins read together.
     - test-sw (random bin permutation), test-top-single (all 2,048 bins on
       randomly drawn slots)
   * - 2
     - The inverse FFT emits two samples per cycle into one single-port history
       RAM per transform, 2,048 writes per 1,280-cycle step.
     - high
     - A transform is stored as 1,024 words of 72 bits holding samples ``n``
       and ``n + 1024``, which the inverse FFT emits together.
     - test-top-single, test-fft_s, test-pfb_s (back-to-back transforms)
   * - 3
     - Four groups in lockstep need 48 taps per cycle from 12 block banks, four
       reads per single-port bank, and per-element arrays fall under the
       macro threshold.
     - high
     - One history bank per block, 512 words of 128 bits holding the four
       elements read together.
     - test-top-single, test-pfb_a
   * - 4
     - Both pipes read a map entry every cycle from one 2,304-word RAM.
     - medium
     - Map banks are split by slot parity like the weights.
     - test-top-single
   * - 5
     - Decision points differ by position x hop, so a commit executed on all
       tiles at once is late at the head and on time at the tail, and the
       chain splits for good.
     - high
     - The head decides and announces the swap in the cascade tag. Rules in
       datasheet section 5.3.
     - test-top-sched-head, test-top-sched-mid, test-top-sched-tail,
       test-top-chain, make formal
       (gdb_bank_prove)
   * - 6
     - A mon waits for the next frame boundary, so a commit queued behind it
       on the tail alone arrives late.
     - high
     - mon completes on acceptance and gdb_mon arms itself.
     - test-top-monrules (a commit right behind a mon, on time)
   * - 7
     - wload to bank 0 or pfb load accepted while disabled, then the enable is
       set, and the datapath reads a RAM being rewritten.
     - high
     - The enable is a request applied when no command accepted under the
       disabled rules still runs, shown by STATUS.ENABLED.
     - test-cmd (ENABLE set during a feeder pfb load, ENABLED held to its last
       table write), make formal (gdb_bank_prove, ENABLE set during a wload)
   * - 8
     - A commit pending for frame 1,002 when the counter is preset to 5,000 or
       the datapath is disabled never applies and blocks every later commit.
     - high
     - A pending commit is cancelled on disable, on preset and at any decision
       point past its frame.
     - test-cmd, test-top-sched-stranded, make formal (gdb_bank_prove,
       and gdb_bank_preset to depth 12 only)
   * - 9
     - Upstream beat 400 is lost, positional pairing shifts every later beat,
       and about 750 wrong beats leave unflagged.
     - medium
     - The beat number travels in the tag and is checked on every beat.
     - test-csc
   * - 10
     - The last analysis FFT stage gives -131,072 in bin 1 of step 1, and the
       sign correction needs +131,072. The switch parity sign has the same
       case.
     - medium
     - Every saturation clamps symmetrically to plus or minus
       ``2^(W-1) - 1``.
     - test-fft_a, test-sw (saturated gains negated by the parity sign),
       test-top-clip
   * - 11
     - The ingress gain of 16 elements x 128 complex samples per step needs
       6.4 real products per cycle, which two real multipliers cannot give.
     - medium
     - Two complex multipliers at 80% duty.
     - test-ingress (random complex gains), test-top-clip (full-scale gain on
       eight elements), test-top-single
   * - 12
     - About 360 real multipliers put gdb_bfm past 60,000 cells, so no unit
       split brings it under 40,000 cells for layout.
     - medium
     - Dimensions are package parameters, and GDB_REDUCED selects a reduced
       layout configuration (datasheet section 8). Its whole tile is still
       past 40,000 cells, and so are gdb_cmd, gdb_pfb_s, gdb_bfm and
       gdb_fft_s, which are laid out by sub-module (README, known issues).
     - test-top-reduced-single, test-top-reduced-commit,
       test-top-reduced-sched-driver, make synth-gdb_top
       SYNTH_DEFINES=GDB_REDUCED, and make pnr unit by unit and piece by
       piece at the reduced configuration (its 43 layouts are listed in
       Goderich-DBF build and run, section 7.2)
   * - 13
     - The offset bound of the bfm's 128 idle cycles refuses a seven-tile
       chain with a hop over 21 cycles.
     - medium
     - chain is refused only past 320 cycles, inside the corner-turn slack of
       about 384 cycles.
     - test-cmd (offset 320 accepted, 322 refused), test-ctrn (cascade
       offsets 137 and 320), test-top-accuracy (position 6 of 7, offset
       240)
   * - 14
     - pfb_s writes 1,024 samples at one per cycle while the port drains 0.8
       per cycle, a swing of 205, and skew shifts the burst by 64 cycles.
     - medium
     - 512-entry feeder FIFO.
     - test-top-jitter (four in five with skew at its limit)
   * - 15
     - A scrubber read-correct-write on the standby bank that starts just
       before the decision point writes back after the swap.
     - medium
     - A write-back that would meet a beamformer read of that bank is dropped.
     - test-scrub (a swap during a write-back), test-top-scrub-swap (standby
       row read 3 cycles before the decision point, a write-back dropped, both
       words corrected once at the next visit)
   * - 16
     - A double-bit error in a map word sends the beamlet to a corrupted bin.
     - medium
     - The slot is inactive for the step, logged, counted and interrupts.
       Every switch buffer word carries a written flag that is cleared when
       its half opens, so the slot's own bin reads zero, never an older
       sample, until the map is rewritten.
     - test-sw (bins left unwritten), test-top-mapecc, test-top-mapzero
   * - 17
     - The 64-frame hitless run was outside make test.
     - medium
     - make test runs the 64 frames with a commit at every frame boundary.
     - test-top-hitless
   * - 18
     - A tile with unused element inputs never sees a strobe on them, so
       alignment never completes and the tile produces no steps.
     - high
     - LANE_ENABLE leaves a lane out of alignment and overflow handling and
       feeds zeros in its place.
     - test-top-lanes
   * - 19
     - One upstream tag error in the only announcing step hides the swap from
       the tiles below, which cancel while the others swap.
     - high
     - The head announces over the last four steps of the frame, and a tile
       latches the announcement from any paired upstream beat of steps 252 to
       255 and forwards it on local-only and filler beats too.
     - test-csc (latching), test-top-sched-tagerr-mid,
       test-top-sched-tagerr-tail
   * - 20
     - A queued commit activates a bank whose wload ended in a bus error after
       1,000 slots.
     - high
     - A failed wload marks the bank invalid and commits to it are refused
       until a covering wload succeeds.
     - test-cmd, test-top-commit
   * - 21
     - A map word with a double-bit error cannot be repaired, because map
       reads the old word to find the slot's bin.
     - medium
     - gdb_cmd keeps a SECDED-protected slot shadow of valid and bin and uses
       it for ownership and release.
     - test-top-mapecc (re-map of the slot to the same and to a free bin),
       test-cmd (slot shadow errors), make formal (gdb_own) and make
       formal-sva (gdb_own_formal_tb)

2. Fine delay findings
======================

The fine delay and its calibration adoption were reviewed in the same way
before their design work. The findings are listed below.

.. list-table:: Fine delay review findings
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - A commit re-points a beam at frame 40,960 and new fine delays are
       written on all seven tiles. The weights swap at 40,960, each tile takes
       its delays at its own next strobe, and the tail adds sums made with two
       sets of delays.
     - high
     - The fine delay is element calibration, kept apart from the weights,
       and its adoption is keyed to a named frame and checked along the chain
       (rows 25 and 26).
     - test-top-chain-cal, test-top-cal-rules
   * - 23
     - The phase is taken from the FFT output position. Position 3 carries bin
       192, which is sub-channel -64, and the position gives a phase 47
       degrees off at d = 128.
     - medium
     - The phase comes from the signed frequency index of the bin each sample
       carries.
     - test-fdly (every sub-channel of both configurations against the C
       model), test-top-fdly-align
   * - 24
     - An adoption for frame 100 is named during frame 105. The ingress takes
       the set at the strobe of 106, and the rotators wait for frame 100,
       which never comes, so new integer delays run with old fine delays.
     - high
     - The ingress alone decides and toggles the calibration set bit in the
       tag. The rotators hold both fine delay sets and select by the bit. A
       named frame already past is refused as LATE, and a preset, a disable
       or a reset cancels a pending adoption.
     - test-ingress, test-fdly (set selection), test-cmd-cal,
       test-top-cal-rules, test-top-chain-cal, test-top-chain-cal-preset,
       test-top-chain-cal-reset
   * - 25
     - Seven tiles are armed for frame F, and the strobe of F falls between the
       writes to tiles 2 and 3. Tiles 0 to 2 adopt at F and the others at
       F + 1, and the sum mixes two calibrations for 256 steps without a flag.
     - medium
     - A late adoption is refused, never taken a frame late. The set bit
       travels in the cascade tag, and gdb_csc counts a mismatch with the
       upstream and sets the degraded flag.
     - test-csc, test-top-chain-cal (one tile left on the old set),
       test-top-chain-cal-preset (one tile cancelled by a preset)
   * - 26
     - A delay of t samples turns bin k by exp(-j 2 pi k t / K), so a phase of
       +k d / 65,536 turns is an advance. n = 3 and d = 64, meant as 3.25
       samples, give 2.75.
     - medium
     - The rotator turns sub-channel k by -k d / (256 K) turns, so the delay is
       n + d / 256 samples.
     - test-model (phase of known cases), test-py-fdly (realignment of
       delayed tones), test-top-fdly-align
   * - 27
     - Set A is active, software writes set B, a strobe passes, then software
       names F. The tile takes B at once and swaps back to A at F.
     - medium
     - The calibration registers are a standby copy, and a CAL_ADOPT write is
       the only trigger.
     - test-ingress, test-top-cal-rules (writes without an adoption change
       nothing)
   * - 28
     - The settling after an adoption was given as twelve steps, but the
       3,072-tap prototype spans 24 steps of 128 samples and the synthesis
       bank adds about 24 more.
     - low
     - The datasheet states 24 steps at the sub-channel outputs and about 48
       at the feeder.
     - datasheet section 3.8, test-top-fdly-settle

3. Covariance findings
======================

The covariance estimation was reviewed in the same way before its design
work. The findings are listed below.

.. list-table:: Covariance review findings
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 29
     - A cov of ``J = 16`` writes a header and 136 entries, 137 beats in one
       burst, and any ``J`` of 6 or more needs more than 16 beats. The memory
       port issues bursts of at most 16 beats.
     - high
     - The block is written with AWID 3 in bursts of at most 16 beats, each
       sent whole. The entry bursts go first, and the header follows in a
       burst of its own after their write responses. A failed burst of the
       block gives BUS_ERROR in COV_STATUS.
     - test-cmd (bursts of J = 2, 6 and 16, errors on an entry burst and on
       the header), test-top-cov (bursts under AW, W and B backpressure),
       test-top-cov-abort (SLVERR on an entry burst, DECERR on a header),
       test-top-reduced-cov
   * - 30
     - A window with no integrated step writes stale sums. A cov after an
       earlier one is disabled in the first step of its window and reports
       samples 0 and ABORTED, with the previous window's sums as its
       entries, or unknown RAM words after a reset.
     - high
     - The entries are zero while samples is zero, and a step is integrated
       whole or not at all.
     - test-covar (a window disabled in its first step after one with sums,
       reset inside a window), test-top-cov-abort (entries zero after an
       earlier window's sums)
   * - 31
     - A 255-frame window in a fast top-level test is 65,280 steps, 83.6
       million cycles.
     - low
     - The 255-frame window runs at full scale in the unit testbench, and
       the test plan gives the reason.
     - test-covar (255 frames, each step cut to its named beats)
   * - 32
     - The element-space blocks were overstated. A 16 x 16 cross block
       between two tiles needs 32 slots in one window.
     - low
     - The datasheet (section 3.9) allows any ``J`` elements of the chain in
       one window and cross blocks of two tiles up to 8 x 8, and states that
       blocks from separate windows need not form a positive semidefinite
       matrix.
     - test-top-chain-cov (8 x 8 cross block on the mid, 16 elements of
       three tiles on the tail)
   * - 33
     - A unit weight is not representable. 0x7FFF gives
       ``round(Z x 32,767 / 32,768)``, so ``Z = 131,071`` reads 131,067.
     - low
     - Element slots are weighted 0x8000 (-1.0), which is exact, and the
       sign cancels in ``x_a conj(x_b)``.
     - test-top-chain-cov, test-top-null (element covariance against the C
       and double-precision models)
