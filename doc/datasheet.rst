=========================
Goderich-DBF datasheet
=========================

Goderich-DBF is a return-link beamformer and channelizer tile for a
geostationary S-band payload. Sixteen antenna elements are each split into
256 user sub-channels of 125 kHz by a 2x oversampled polyphase filter bank. A
corner turn regroups the samples by sub-channel, and two beamformer pipes form
2,304 beamlet partial sums per time step from double-banked weights. The
partial sums travel down a chain of up to seven tiles, from the first tile
(the head) through the mid tiles to the last (the tail), and each tile adds
its own. On the tail a channel switch places every traffic beamlet
in one of 2,048 feeder bins, and a 2,048-point synthesis bank multiplexes the
bins into a 256 Msps feeder stream. A command engine fetches commands, tables
and coefficients over an AXI4 manager.

The ports, registers and commands are specified in the interface document, and
every width, scaling and rounding point in the fixed-point datapath document.

1. Block diagram
================

The units and their order on the data path are shown below.

.. code-block:: text

   16 x AXIS 32 Msps                                                       cascade in
        |                                                                      |
   gdb_ingress -> gdb_pfb_a -> gdb_fft_a -> gdb_fdly -> gdb_ctrn -> gdb_bfm -> gdb_csc -> cascade out
   gain, delay    4 groups     4 x R2^2SDF   fine delay  ping-pong   2 pipes       |
   clip, tags     12 taps      256 points    4 rotators  2 copies    2,304 slots   |
                                                                                 gdb_sw -> gdb_fft_s -> gdb_pfb_s -> feeder out
                                                                                 2,048 bins  2,048 points  12 taps     256 Msps
   gdb_mon: monitor beams on the gdb_csc output, result blocks over AXI4
   gdb_covar: covariance of 2 to 16 slots on the gdb_csc output, result blocks over AXI4
   gdb_cmd: AXI4-Lite registers, command ring, AXI4 fetch and write-back,
            commit scheduler, scrubber, counters

2. Clock, reset and time base
=============================

One clock of 320 MHz serves every port and unit. The time base is fixed by the
element rate of 32 Msps, ten cycles per element sample.

.. list-table:: Time base
   :header-rows: 1

   * - Unit of time
     - Length
     - Cycles
   * - Element sample
     - 31.25 ns
     - 10
   * - Step (one sub-channel sample, 128 element samples)
     - 4 us
     - 1,280
   * - Frame (256 steps)
     - 1.024 ms
     - 327,680

Each element stream carries a frame strobe on the first sample of a frame. The
ingress aligns the enabled lanes on the strobe and numbers the frames. Every
vector leaving the ingress carries its frame number, its step number (0 to 255)
and its sample number within the step. The tag travels with the data through
every unit, and the parity of the step number is the ``m`` of both filter
banks' phase terms.

2.1 Reset
---------

The one reset ``rst_ni`` passes a two-stage synchronizer for both edges
(interface, section 1.1). While the logic is in reset every valid and ready
output is low, so no port accepts a transfer. Reset clears every control
register, counter, FIFO pointer and bin table, makes bank 0 active and places
the tile at position 0 of 1 with the tail role. After reset the command engine
writes zeros with valid check bits to every weight and map word and clears the
slot shadows (about 2,100 cycles), then sets STATUS.READY and starts fetching
descriptors. The control port's AWREADY, WREADY and ARREADY rise in the
second cycle after the synchronized reset is released, with the element
TREADY, and register accesses are accepted from then on. The coefficient
stores are not cleared, so a pfb load of both prototypes must precede the
first enable.

Every control register (valids, states, counts, pointers, banks, halves, steps
and selects) is reset. The read row selects inside the RAM wrappers, the tag
and index of the switch output register and the beat register at the switch
input have no reset, like the data registers, because each is read only
beside a valid that is reset.

2.2 Enable
----------

The datapath runs only while STATUS.ENABLED is set. While it is clear the
element ports accept and discard samples, the cascade ports are idle apart
from a beat held on the cascade output at the disable, and table
commands may write either bank. Setting CTRL.ENABLE is a request that is
applied once no command accepted under the disabled rules is still executing.
The ingress then waits for the next frame strobe on every enabled lane and
starts a clean acquisition: every filter history reads as zero for samples and
transforms from before that strobe.

Clearing the enable drops every step in flight. Each unit from the ingress to
the cascade adder, and from the switch to the synthesis bank, returns its step
position, pipeline valids and queued step tags to their reset values at the
end of the first cycle in which ENABLED is low. No output depends on the
ping-pong halves and history bank pointers at that point. They keep their
values, apart from the write half of the corner turn, which returns to 0.
From the next cycle no beat of a dropped step leaves any unit, apart from the beat held on
the cascade output (section 3.5) and the sample held on the feeder port
(section 3.6). The first step after the next enable therefore starts at
position 0 in every unit, as after a reset, and the disable leaves no trace in
any later output. The saturation and clip counters can hold part of the events
of a dropped step.

The gain stage of the switch (gdb_sw_gain) has no enable input, so its three
pipeline valids are not cleared on a disable. The up to three samples in
flight are written into the half of the dropped step, which is cleared before
it is read again, and the gain saturation counter can count them.

3. Data path
============

Every unit works on valid-qualified streams with no backpressure inside the
chip. The element FIFOs, the cascade skew FIFOs and the feeder FIFO are the
only places that hold data across a stall. The work of each unit per step of
1,280 cycles is listed below.

.. list-table:: Unit rates
   :header-rows: 1

   * - Unit
     - Work per step
     - Busy cycles
   * - gdb_ingress
     - 16 x 128 samples, delay, complex gain on two time-shared complex
       multipliers, clip counts
     - 1,024
   * - gdb_pfb_a
     - four groups in lockstep, one branch of 12 taps per cycle for four
       elements x 256 branches
     - 1,024
   * - gdb_fft_a
     - four 256-point radix-2^2 pipelines, four transforms each
     - 1,024
   * - gdb_fdly
     - four rotators, one complex product per FFT output sample
     - 1,024
   * - gdb_ctrn
     - fill four samples per cycle, drain two 16-element vectors per cycle
     - 1,024 fill, 1,152 drain
   * - gdb_bfm
     - two pipes, one slot each per cycle
     - 1,152
   * - gdb_csc
     - one beat per cycle
     - 1,152
   * - gdb_sw
     - 1,024 traffic beats in, 2 bins per cycle out
     - 1,024
   * - gdb_fft_s
     - 2,048-point inverse FFT at two samples per cycle
     - 1,024
   * - gdb_pfb_s
     - one feeder sample per cycle, 24 products each
     - 1,024
   * - gdb_mon
     - ten real products for one sample on one multiplier
     - 13
   * - gdb_covar
     - one complex product per slot pair on one multiplier
     - 136 at ``J = 16``

3.1 Ingress
-----------

Each lane has a 16-entry FIFO. The ingress emits a 16-element vector when every
enabled lane holds a sample and at least ten cycles have passed since the
previous vector, so a step never lasts less than 1,280 cycles. A disabled lane
(LANE_ENABLE) takes no part in alignment or overflow handling and supplies
zeros. A strobe out of place on any enabled lane, a missing strobe at a frame
start, or a sample that finds its FIFO full is counted and makes the ingress
acquire again at the next strobe. Delay (0 to 64 samples) and complex gain
come from the active calibration set, which changes only at an adoption
(section 3.8).

FIFO overflows are counted only while an acquisition runs, and the cycle of
the first overflow ends it. Counter 18 therefore counts the enabled lanes
whose sample finds the FIFO full in that cycle, one each. A lane whose FIFO
overflows in a later cycle, before the ingress has acquired again, is not
counted.

A strobe error or an overflow makes the ingress acquire again cleanly, as
after an enable. Counter 17 counts one per such event, whatever the number of
lanes. A lane enabled in LANE_ENABLE while an acquisition runs joins the
alignment only when the ingress acquires again, and until then it supplies
samples of undefined alignment.

3.2 Analysis bank
-----------------

The analysis bank is a generalized DFT filter bank with K = 256 channels,
decimation M = 128 and a prototype of 3,072 taps (12 per branch). Four groups
of four elements work in lockstep and share one coefficient store of twelve
256 x 18-bit RAMs. The history is banked by block of 128 samples: 26 RAMs of
512 words of 128 bits, each word holding one element of every group, so a
cycle reads twelve banks and the incoming block is written into a thirteenth.
The analysis FFT output is multiplied by ``(-1)^(k m)``, which references the
sub-channel phase to absolute time.

3.3 Corner turn
---------------

The corner turn is ping-pong by step. Each half holds two read copies, one per
beamformer pipe, so both pipes can read any sub-channel, the same one
included, in the same cycle. A half is filled in 1,024 cycles and then read for
1,152 cycles plus the cascade offset (section 3.5). The fill of step ``s + 2``
starts about 2,560 cycles after the fill of step ``s`` began, which leaves about
384 cycles of slack for the cascade offset and the read pipeline.

3.4 Beamformer
--------------

Pipe 0 serves the even slots and pipe 1 the odd slots, one slot per pipe per
cycle for 1,152 cycles. Each slot reads its map word, the corner-turn vector of
its user sub-channel and sixteen weights, multiplies and sums. The weight and
map RAMs are split by bank and by slot parity. The bank is chosen once per
step, at the cycle of the step's first read, and is carried in the tag. Nothing
after the beamformer reads the bank register.

The beamformer sum cannot saturate. Each part of a complex product is at most
2^33 in magnitude, and sixteen of them shifted right by 15 stay at most 2^22,
below the 24-bit limit, so counter 21 reads zero by construction.

3.5 Cascade
-----------

The cascade input and output carry two beamlets per beat, 1,152 beats per step
in slot order, with the tag of the interface document. Every tile starts its
beamformer a cascade offset after its corner-turn half is ready. The offset is
``position x HOP_LATENCY`` and may not exceed 320 cycles. All tiles see the same
element samples at the same time, so the offset lines the local sums up with
the upstream beats of the same step. Either stream may lead the other by 64
beats, measured from the nominal step times of interface section 5. Each skew
FIFO holds 80 beats, because lane jitter and a step start spread of a few
cycles come on top of that skew.

gdb_csc pairs beats by frame, step and beat number and adds them. The cascade
input is always ready while the tile is enabled, except on the head, which
takes no upstream beats, and the local stream is never stalled. A wrong tag, a missing or extra beat, or an upstream FIFO overflow is
counted, upstream beats are discarded up to the next step boundary, and the
local sums are sent alone with the degraded flag set. When the local FIFO is
full and the matching upstream beat has not arrived, the local beat leaves
alone with the degraded flag. If the downstream tile holds TREADY low past the
local FIFO, whole steps are dropped and counted. The degraded flag is ORed down
the chain, and the tail counts degraded steps.

The pairing rules are listed below. They are exact, so the C model and the
testbench can predict every beat.

.. list-table:: Cascade pairing rules
   :header-rows: 1

   * - Case
     - Rule
   * - Upstream step
     - A step opens on upstream beat 0, whatever its tag. Every later beat must
       carry the same frame and step, the next beat number, and TLAST exactly
       on beat 1,151. No step is open after a reset or an enable, so an
       upstream that is then in the middle of a step loses the rest of it.
       Its first beat taken counts one beat error, and it and the later beats
       up to the next beat 0 are discarded without further counts.
   * - Upstream error
     - The first break in a step counts once: a wrong frame or step as a tag
       error, a wrong beat number, a misplaced TLAST, a beat after 1,151 or a
       beat 0 inside a short step as a beat error. The bad beat and the rest
       of that upstream step are discarded without further counts. When a
       wrong frame or step breaks the step on beat 1 and beat 2 carries the
       frame and step of beat 1, beat 0 is taken as the bad beat, and the
       step of beats 1 and 2 is discarded as well as the one beat 0 opened.
   * - Upstream overflow
     - A beat that finds the upstream FIFO full counts a skew overflow, and
       the rest of its step is discarded. The FIFO is full for a beat when it
       holds 80 beats (32 reduced) at the start of the cycle, also if its
       head leaves in that cycle.
   * - Pairing
     - A local beat pairs with the upstream beat of the same frame, step and
       beat number. Older upstream beats are discarded silently, and so is an
       upstream beat two or more steps ahead.
   * - Local beat alone
     - A local beat leaves alone, degraded, when the upstream has passed it or
       is discarding its step. Otherwise it waits at the head of the local
       FIFO. It leaves alone, degraded, and counts in counter 31 once it has
       waited there 79 cycles in which the output could advance, or as soon
       as the local FIFO holds 79 beats. The wait starts when the beat
       reaches the head, so while beats stream in, the full FIFO bounds every
       local beat's delay to about 79 cycles, and once the beamformer's step
       ends, the beats still queued each wait up to 79 cycles at the head and
       pair with upstream beats that arrive in that time. The wait limit lets
       the last beats of a stream leave when no upstream beat follows.
   * - Upstream absent
     - A local beat that leaves alone on the wait limit or the full local
       FIFO while the upstream FIFO head is empty marks the upstream absent.
       While it is absent, a local beat with the upstream FIFO head empty
       leaves alone, degraded, and counts in counter 31 as soon as it reaches
       the head. Beat 0 of a step still waits as usual if an upstream beat was
       taken in the last 256 cycles (twice the idle gap at the end of a
       step), because the upstream is then only between steps. The first
       upstream beat taken ends the absence. After the upstream stops, the
       first beat without a partner waits out the limit, the beats queued
       behind it leave in the 128 cycles at the end of the step in which the
       beamformer is idle, and the later steps leave at their nominal times.
       When the upstream returns, the local beats that reach the head before
       its first beat is taken leave alone, so a returning step pairs whole
       when its upstream leads.
   * - Degraded flag
     - Set on a local-only beat of every tile but the head, on every filler
       beat (on the head too) and copied from the upstream beat of a pair. The
       tail counts every output step that holds a degraded beat once in
       counter 33, which counts on the tail only.
   * - Local FIFO full
     - A step whose beat 0 finds the local FIFO full is dropped whole and
       counted. If a later beat of an admitted step is lost, the step is
       counted as dropped, and every beat from the lost one to the end of the
       step is a filler beat (zero data, zero map fields, degraded, the
       step's tag), so every output step carries 1,152 beats.
   * - Bank mismatch
     - Counted at most once per output step.
   * - Calibration set mismatch
     - A paired beat whose upstream set bit differs from the tile's own leaves
       with the degraded flag set and the tile's own set bit. Counted at most
       once per output step.
   * - Swap announcement
     - Latched from a paired upstream beat of steps 252 to 255 with the swap
       flag set (on the head from its own beat of those steps), applied to
       every outgoing beat of that frame, local-only and filler beats
       included, and cleared when the output starts a step of another frame.
       A swap flag on any other step is neither latched nor passed on.

The rules act on the local beat at the head of the local FIFO. In every cycle
in which a beat of the expected sequence is there and the output can advance,
gdb_csc takes one decision on it from the upstream FIFO head of the same
cycle, as the following table gives. The first row that applies is taken. On
the head tile every beat leaves alone at its first decision, and counter 31
counts none of them.

.. list-table:: Decision on the local head beat
   :header-rows: 1

   * - Upstream FIFO head
     - Local beat
     - Upstream beat
   * - Same frame, step and beat
     - paired
     - paired
   * - Older, or two or more steps ahead
     - leaves alone and counts if it has expired, otherwise stays
     - discarded
   * - Newer, or empty with no beat on its way to it while the upstream
       discards the local beat's step
     - leaves alone, uncounted
     - stays
   * - Empty
     - leaves alone, counts and marks the upstream absent if it has expired
       or no wait applies, otherwise stays
     - none

A beat has expired in a cycle in which it has reached the wait limit or the
local FIFO holds 79 beats. No wait applies while the upstream is absent,
except to beat 0 of a step inside the 256-cycle window. A beat can still pair
in the cycle in which it expires, because pairing comes first. The cycle
meaning of each term is given in the following table, for an enabled tile
whose cascade output is always ready. The latencies from the beamformer and
the cascade input to the FIFO heads are given in interface section 5.

.. list-table:: Cycle meaning of the pairing rules
   :header-rows: 1

   * - Term
     - Meaning
   * - Decision
     - At most one local beat leaves the local FIFO head per cycle, and the
       next beat can be at the head from the following cycle. At most one
       upstream beat leaves the upstream FIFO head per cycle, paired or
       discarded, and only in a cycle with a local beat at the local head.
   * - Wait limit
     - A beat first at the head in cycle ``h`` has waited cycles ``h`` to
       ``h + 78`` and reaches the limit in cycle ``h + 79``. A cycle is
       counted when the output can advance, which means the pair register or
       the output register is empty or the output is ready. With an
       always-ready output every enabled cycle counts.
   * - Local FIFO holds 79 beats
     - In cycle ``x``, at least 79 beats that entered the local FIFO in
       cycles up to ``x - 1`` are still in it, those on their way to the
       head included. A beat that enters in cycle ``x`` counts from
       ``x + 1``.
   * - Upstream discards a step
     - From cycle ``b + 1``, when the beat that breaks the step is taken in
       cycle ``b``, up to and including the cycle in which the next upstream
       beat 0 is taken, or until a disable or a reset. The step of beats 1 and 2 named by the
       upstream error rule is discarded from the cycle after beat 2 is taken.
   * - No beat on its way to the upstream FIFO head
     - In cycle ``x``, every upstream beat that entered the upstream FIFO in
       cycles up to ``x - 1`` has left it. An upstream beat that is not
       discarded enters the FIFO in the cycle in which it is taken.
   * - Upstream absent
     - Marked from cycle ``g + 1`` when a beat leaves alone by the last row
       of the decision table in cycle ``g``. Ended from cycle ``u + 1`` by an
       upstream beat taken in cycle ``u``, and a take in cycle ``g`` itself
       keeps the upstream present.
   * - 256-cycle window
     - Beat 0 at the head in cycle ``x`` waits as usual if an upstream beat
       was taken in any cycle from ``x - 256`` to ``x - 1``, both included,
       or if the tile was disabled in one of those cycles. The window is
       judged anew in every cycle in which beat 0 is at the head, so a beat 0
       that began to wait inside it leaves alone in the first cycle outside
       it, before its wait limit, if the upstream is still absent and its
       FIFO empty.
   * - Output
     - A beat decided in cycle ``d`` is on the cascade output from cycle
       ``d + 2``, and on the switch on the tail in the same cycle.

Downstream TREADY stalls use the same FIFO room as the skew. A step in which
stall cycles and skew together exceed about 64 cycles overflows the upstream
FIFO.

Clearing the enable never withdraws a beat from the cascade output. The beat
on the port is held until it is taken, and the rest of the step is not sent,
as the interface document describes for the cascade ports.

After an upstream cut, the first local beat past the cut waits out the wait
limit, so the rest of the cut step leaves up to 79 cycles late, beyond the
64-beat skew that the next tile absorbs. A cut less than 256 cycles before the
first local beat of the next step reaches the head makes that step late as
well, by up to 76 cycles, until the window ends or the local FIFO holds 79
beats. The silent steps after it leave on time by the upstream absent rule.

3.6 Channel switch and synthesis
--------------------------------

On the tail, the switch scales each traffic beamlet by its gain, applies the
parity sign ``(-1)^(b m)`` for its feeder bin ``b`` and writes it into a
ping-pong buffer with one lane per pipe. Each lane is split into two RAMs on
bin bit 10, because the inverse FFT reads bins ``b`` and ``b + 1024`` together.
The bin table, written by the map command, tells the reader which lane holds
each bin, and unused bins read as zero.

Every word of the switch buffer has a written flag in flops beside its RAM.
The flags of a half are cleared when a step opens in that half, and a write
sets the flag of its word. The reader returns zero for a bin whose word was
not written in the step it reads, so a feeder bin carries a sample of the
current step or zero, never an older sample. This covers a slot made inactive
by a map word with a double-bit error, a slot moved to another bin, and RAM
content from before the reset or the enable.

The switch buffer half alternates with every step received rather than
following the step parity, so a dropped step or a restart at step 0 can never
make the writer meet the reader.

Adjacent sub-channels add in phase across the chain only if the two
prototypes line up: the analysis prototype's delay plus one eighth of the
feeder prototype's delay, less 127, must be a multiple of 256 input samples.
The project's prototypes give exactly 11 x 256. A prototype of full symmetric
length gives 11.5 x 256, which cancels adjacent sub-channels at their
crossover.

The 2,048-point inverse FFT takes two bins per cycle and emits samples ``n`` and
``n + 1024`` together. The synthesis commutator keeps the last 26 transforms,
each as 1,024 words of 72 bits holding both samples, and sums 24 products per
feeder sample from 24 coefficient banks. The feeder FIFO holds 512 samples.
pfb_s writes 1,024 samples per step at one per cycle while the port drains 0.8
per cycle on average, a swing of about 205 entries, and upstream skew moves
the burst by up to 64 cycles. A sample that finds the FIFO full is dropped and
counted.

When the enable is cleared, a sample already shown on the feeder port stays
there unchanged until the sink takes it. The feeder FIFO is emptied in the
cycle of that transfer, or at once if no sample is shown, and TVALID then stays
low until a new acquisition produces samples. The step in progress ends
without TLAST, so the sink must discard a step that holds fewer than 1,024
samples. If the enable is set again while the sample still waits, the FIFO is
emptied after the transfer all the same, and no sample from before the
disable follows it.

3.7 Monitor beams
-----------------

gdb_mon integrates the sum beam and the two difference beams named by a mon
command. It watches the beats that leave this tile's cascade adder, which are
the transferred cascade output beats on the head and mid tiles and the beats
sent to the switch on the tail. gdb_cmd decodes the command and writes the
result block over AXI4, and gdb_mon keeps the window, the sums and the outcome
shown in MON_STATUS.

An accepted mon arms the unit, and the window opens on beat 0 of step 0 of the
next frame. For first slot ``s`` the three slots sit in beats ``floor(s / 2)``
and the one after it (slot ``k`` in pipe ``k mod 2``), so ``S`` and, for an even
``s``, ``D_EW`` are held until the second beat arrives. A sample is complete
when both beats of one step have arrived. Its ten real products are then
issued one per cycle to a single 25 x 24-bit multiplier, with the operand of
each subtracted product negated first, and one shared 72-bit adder adds each
product into its sum. Operand, product and sum registers form a three-stage
pipeline, and a sample is in the sums 13 cycles after its second beat.
Consecutive samples are at least 1,152 beats apart, so one multiplier is
enough even when steps follow each other with no gap.

When the window ends, the unit waits for the product pipeline to drain and
then requests the write of the block, which it holds unchanged until the write
response. MON_STATUS, MON_BUSY and the pulse that raises MON_DONE change one
cycle after the write response. Reset clears the unit at once, and no block is
written.

The states of the unit are listed below.

.. list-table:: Monitor states
   :header-rows: 1

   * - State
     - Held while
     - Left
   * - Idle
     - no mon is active
     - on an accepted mon
   * - Armed
     - the window has not opened
     - on beat 0 of step 0 (Open), or when ENABLED clears (Drain)
   * - Open
     - the window integrates
     - when the window closes or ENABLED clears (Drain)
   * - Drain
     - the last sample is in the product pipeline
     - when the pipeline is empty (Write)
   * - Write
     - the block waits for its write response
     - on the write response (Idle)

A step is map-checked when it is the first step of the window with monitored
beats, or when its bank differs from that of the previous such step. The check
is decided on the first monitored beat of the step and applies to both beats.
The table below gives the outcome of the cases that meet in the unit.

.. list-table:: Monitor cases
   :header-rows: 1

   * - Case
     - Outcome
   * - A beat in the cycle in which ENABLED clears
     - the beat is taken first, and the result is ABORTED unless that beat
       closed the window
   * - A mon accepted while the datapath is disabled
     - armed until ENABLED is set and a frame starts, because only a falling
       ENABLED aborts
   * - A mon accepted in the cycle in which ENABLED clears
     - armed after the disable, like a mon accepted while disabled
   * - ENABLED clears after the window has ended
     - no effect on the block or its status
   * - A mon aborted before its window opened
     - a block with status ABORTED and every other field zero
   * - A frame preset moves the frame numbers back inside the window
     - the steps count again, and the window closes when the sample count
       reaches ``256 N``, which keeps the sums inside their widths

3.8 Fine delay
--------------

Each element has a fine delay ``d`` from -256 to 255 in units of 1/256 sample
(0.12 ns), beside its integer delay ``n``, so its total delay is
``n + d / 256`` samples. The fine delay calibrates path delay differences
between elements across the whole band. It is applied as a phase per
sub-channel between the analysis FFT and the corner turn, because a delay of
``t`` samples turns sub-channel ``k`` by ``exp(-j 2 pi k t / 256)``. gdb_fdly
turns sub-channel ``k`` of element ``e`` by ``-k d / 65536`` turns, with ``k``
the signed frequency index of the bin (-128 to 127). The phase is exact at
every sub-channel centre, and a fine delay of zero passes every sample
unchanged. The rounding of the rotation is given in the fixed-point datapath
document.

Four rotators, one per FFT lane, each make one complex product per sample
at the FFT's rate, so gdb_fdly adds no buffering and a fixed latency of 8
cycles. It holds the fine delays of both calibration sets and selects them by
the set bit in each sample's tag, so the integer and fine delays of one frame
always come from the same set.

Each rotator is a pipeline of eight registers, listed below. The factor
``v`` is built from the sub-channel and the fine delay in the first five
stages while the sample waits, and the tag, element and index follow in a
register chain beside the data. Only stage 1 reads the fine delay sets, so an
adoption changes no sample already in the pipeline. Clearing ENABLED drops
every sample in the pipeline and keeps both sets.

.. list-table:: Fine delay pipeline
   :header-rows: 1

   * - Stage
     - Register contents
   * - 1
     - phase index ``p`` from ``-c d``, the sample
   * - 2
     - ``A(h)`` and ``B(l)``, the quarter ``q``
   * - 3
     - the products of ``A(h)`` with the sine of ``B(l)`` and with 65,536 less
       its cosine
   * - 4
     - the exact complex product ``A B``
   * - 5
     - ``v``, rounded and turned by ``q``
   * - 6
     - the real products of ``X`` and ``v``
   * - 7
     - the exact complex product ``X v``
   * - 8
     - ``Z`` after rounding and saturation, the saturation count

A phase cannot delay the envelope inside one sub-channel. The residual at a
frequency ``f`` from the sub-channel centre is a phase error of
``2 pi f d / (256 x 32 MHz)``, at most 0.009 rad at the edge of the roll-off
band (93.75 kHz) for half a sample. The beam weights therefore see the same
array on every sub-channel to that limit.

Software writes the standby calibration set, then writes CAL_ADOPT, naming a
frame or the next frame start (interface section 2.5). The adoption is not
hitless. The analysis prototype spans 24 steps, so the sub-channel outputs
settle over the 24 steps after the frame start of the adoption, and the tail's
synthesis bank adds about 24 more steps at the feeder output, about 48 in all.
In a chain, every tile must adopt at the same frame. Software names a frame a
few frames ahead on every tile. A tile that adopts a frame later than the one
before it is caught by gdb_csc, which compares the set bit of the upstream
beat with its own, counts the mismatch and sets the degraded flag (section
3.5). An adoption named too late on one tile is refused there, never taken a
frame late, so the chain stays split until software adopts again.

gdb_csc compares only the one set bit of the upstream tag with its own. Every
adoption toggles the bit, so adopting again on every tile of a split chain
keeps it split. A tile reset to set 0 after the rest of the chain has adopted
an even number of times looks matched to gdb_csc although its calibration
differs. Software joins a reset tile by writing its calibration and adopting
on that tile alone.

3.9 Covariance estimation
-------------------------

gdb_covar estimates the spatial covariance that adaptive nulling needs on the
user sub-channel where the interference sits. A cov command names ``J``
consecutive beamlet slots (2 to 16) and a window of ``N`` frames. At every
step of the window the unit takes the ``J`` samples of those slots from the
beats that leave this tile's cascade adder, which are the beats gdb_mon
watches (section 3.7), and adds ``x_a conj(x_b)`` to entry ``(a, b)`` for
every pair ``a <= b``. The result block holds these ``J (J + 1) / 2`` sums,
the upper triangle of a Hermitian matrix, with the sample count and the flags
of the window. The command, the window, the map check and the result block
are specified in the interface document (sections 3.4 and 3.5), and the
arithmetic in the fixed-point datapath document (section 12).

The chip does not invert the estimate. Software computes the nulling weights
from it and loads them with wload and commit like any other weights (section
5).

On the tail the beats are beams of the whole array, and the estimate is a
beamspace covariance. Software places a main beam and up to 15 auxiliary
beams in consecutive slots on the user sub-channel to be cleaned, and the
nulling weights combine these beams.

An element-space covariance takes one slot per element. The slot of element
``e`` of a tile is weighted 0x8000 (-1.0) on ``e`` in that tile and zero on
every other element of every tile of the chain, and its beat carries the
element's sub-channel sample negated with no rounding. The sign cancels in
``x_a conj(x_b)``. The largest positive weight, 0x7FFF, is not a unit
weight. The beamformer gives ``round(Z x 32,767 / 32,768)`` for it, and
``Z = 131,071`` reads 131,067. Any ``J`` elements of the chain can be named
in one window. The cov runs on the last tile that holds a named element or
on a later tile, normally the tail, and each element slot is mapped on the
chosen sub-channel in the tile of its element and in the tile that runs the
cov. A cross block between the elements of two tiles is at most 8 x 8 in one
window, because a 16 x 16 block would need 32 slots. Blocks taken in separate windows come from different samples, and
a matrix assembled from them need not be positive semidefinite. The monitor
slots (2,048 to 2,303) own no feeder bin, so element slots placed there leave
the feeder output unchanged.

A window that spans a commit or a calibration adoption mixes two sets of
weights or calibrations. The header flags it, and such an estimate is
normally discarded.

The unit is built from the parts listed below.

.. list-table:: Covariance unit
   :header-rows: 1

   * - Part
     - Function
   * - Capture
     - holds the ``J`` samples of one step in flops, taken from the beats
       that carry the named slots as they pass
   * - Pair sequencer
     - starts when the last named beat of a step has arrived with the frame
       and step of the first, and issues the pairs in entry order, one per
       cycle
   * - Multiplier
     - one complex product ``x_a conj(x_b)`` per cycle, without rounding
   * - Accumulator
     - 136 words of 128 bits (re in the low half) on register-file macros
       with one read and one write port, one read-modify-write per pair
   * - Readout
     - the entries in entry order to gdb_cmd, which writes the result block

The first integrated step of a window writes its products into the
accumulator instead of adding them, so no pass clears the RAM between
windows. Until that step the RAM still holds the sums of the previous window,
or unknown words after a reset, and the readout sends zero entries while the
sample count is zero. A step is integrated whole or not at all, also when
ENABLED clears while its beats arrive or its products run.

A step takes ``J (J + 1) / 2`` multiplier cycles, 136 at ``J = 16``, against
1,280 cycles per step. The same slot of the next step arrives at least 1,152
cycles later, also after a downstream stall (288 at the reduced
configuration). One capture buffer is therefore enough, and each word is
written back long before the next step reads it.

Against ENABLED, a cov counts as accepted in the cycle its start pulse
reaches gdb_covar, one cycle after gdb_cmd decodes it, because the pulse is
registered. A cov decoded in the last cycle in which ENABLED is set thus
reaches the unit in the cycle ENABLED clears, is not aborted and stays armed
until the next enable, as a mon does (section 3.7).

When the window has ended and the last products are in the RAM, the unit
requests the write of the block and holds the header. gdb_cmd writes the
entries in bursts of at most 16 beats with AWID 3 and then the header in a
burst of its own (interface document, section 3.4). Software clears the
status byte of the block before it issues the cov, and a status byte other
than zero then shows a complete block in memory. COV_STATUS, COV_BUSY and the
pulse that raises COV_DONE change after the header's write response. A
cov and a mon run independently and may name the same slots. Reset abandons
a cov at once, and no block is written.

4. Memories
===========

RAMs sit behind the ``gdb_ram_sp`` and ``gdb_ram_1r1w`` wrappers. An array of
more than 4,096 bits is built from ASAP7 fakeram (single port, no write mask)
or fakeregfile (one read, one write) macros, tiled by depth and width, and
smaller arrays are flops. The wrapper picks the macro shape with the fewest
bit cells including a fixed periphery cost. The simulation models of the
macros start from random contents, and every history is masked by a fill
count, so no output depends on an unwritten word.

.. list-table:: Memories
   :header-rows: 1

   * - Memory
     - Unit
     - Organization
   * - Ingress delay lines
     - ingress
     - 2 x 512 x 28
   * - Analysis history
     - pfb_a
     - 26 x 512 x 128
   * - Analysis coefficients
     - pfb_a
     - 12 x 256 x 18
   * - Corner turn
     - ctrn
     - 2 halves x 2 copies x 4 x 256 x 144
   * - Weights
     - bfm
     - 2 banks x 2 pipes x 16 elements x 1,152 x 39
   * - Maps
     - bfm
     - 2 banks x 2 pipes x 1,152 x 43
   * - Cascade local FIFO
     - csc
     - 80 x 209 (beat with tag and map fields)
   * - Cascade upstream FIFO
     - csc
     - 80 x 136 (beat with tag)
   * - Slot shadow
     - cmd
     - 2 banks x 2,048 x 39
   * - Bin table
     - sw
     - 2 banks x 2,048 x 2, flops
   * - Switch buffer
     - sw
     - 2 halves x 2 lanes x 2 x 1,024 x 36
   * - Synthesis history
     - pfb_s
     - 26 x 1,024 x 72
   * - Synthesis coefficients
     - pfb_s
     - 24 x 1,024 x 18
   * - Feeder FIFO
     - pfb_s
     - 512 x 49 (sample, TUSER and TLAST)
   * - Covariance accumulators
     - covar
     - 136 x 128, one read and one write port

The weight, map and slot shadow words carry SECDED check bits and are
scrubbed. Every weight and map RAM of a bank shares its word address, so the
scrubber reads a whole row of 16 weights and a map word for both pipes in one
cycle. Because the RAMs are single-port, a scrubber access takes only cycles
that the beamformer, the table writes and the command engine leave free.

The ingress delay RAMs use 28 of the 64 bits of their register file macros,
and each of the 12 analysis coefficient RAMs takes a macro of its own. Neither
is packed. The two ingress multipliers read their delay lines at independent
delays, so a shared macro would need a second read port. The coefficients
arrive one word per cycle on a table port without backpressure, and a packed
row on a macro without write masks would need a read-modify-write per word.
The eight synthesis coefficient RAMs of gdb_pfb_s (256 x 18 bits, on
macros of 32 bits) are read at one address in the same cycle and written only
while the datapath is disabled, so one row of 144 bits on three macros would
hold them. They are not packed, for the same reason as the analysis
coefficients.

5. Banks and commits
====================

Weights and maps have bank 0 and bank 1. One is active and the other is
standby. A table command writes a bank through the table port of gdb_cmd, with
SECDED check bits. While the datapath is disabled both banks accept writes and
a commit takes effect at once.

5.1 Bank validity
-----------------

A wload that ends in a bus error marks its bank invalid, and a commit to an
invalid bank is refused with BANK_INVALID. The bank is valid again after a
wload to it succeeds over every slot from the first slot of the failed load to
the end of its range. A commit queued behind a failed wload can therefore not
activate a partly loaded bank.

5.2 Feeder bin ownership
------------------------

A map keeps each bank's feeder bin assignment one to one. gdb_cmd keeps a
SECDED-protected shadow of every traffic slot's valid bit and feeder bin, and
a bitmap of the bins in use. A map to a bin that another slot owns is refused.
A map releases the slot's old bin and claims the new one, and writes the map
word, the shadow word and the switch's bin table together. Because ownership
comes from the shadow, a map word with a double-bit error can be repaired by
mapping the slot again, to the same bin or to another one, and the old bin is
released correctly. In turn, the scrubber rebuilds a shadow word with a
double-bit error from the slot's map word, so only a slot whose map and shadow
words are both uncorrectable keeps its bin until a reset.

5.3 Commits while enabled
-------------------------

The frame-keyed commit scheduler lets a chain change bank at the same step on
every tile while the datapath runs. The head decides every swap for the whole
chain. A commit names the bank to activate and a frame ``F``. It is refused if a
commit is pending, if the bank is already active or if the bank is invalid, and
an accepted commit arms the tile and seals its standby bank. The head announces
the swap by setting the swap flag and the new bank in the tag of every beat of
the last four steps of frame ``F - 1``. A commit reaching the head after its
beamformer has started step 252 of frame ``F - 1`` is late. A tile other than
the head latches the announcement from any upstream beat of those steps that
pairs with a local beat and sets it on every beat it sends until the end of the
frame, local-only and filler beats included, so one faulty upstream step cannot
split the chain. Every armed tile that holds the announcement swaps at its
decision point of frame ``F``, the cycle its beamformer starts reading step 0.
An armed tile without the announcement cancels its commit, and a tile with the
announcement but no commit keeps its bank, counts a missed commit and sets the
degraded flag until the chain agrees again. An armed commit is cancelled when
the datapath is disabled, when the frame counter is preset, and at any decision
point whose frame is past ``F``. An applied commit completes two steps after the
swap, when the last step of the old bank has left the switch, and only then can
the old bank be written. Disabling the datapath completes an applied commit at
once.

The scheduler is split between gdb_cmd and gdb_bfm. gdb_cmd checks a commit
against the step the beamformer reads, arms it, seals the bank and keeps
COMMIT_STATUS, COMMIT_FRAME, ACTIVE_BANK and the late, cancelled and missed
counters. gdb_bfm reports the step it starts and makes the decision in the
cycle it starts reading step 0 of a frame, from the armed commit, the
announcement latched by gdb_csc and the tile position. A swap selects the
new bank for that first read, so the bank travels in the tag and the switch
and the feeder change bank at the same step as the beamformer. The beamformer
sets the swap and degraded flags of its own beats, and the cascade keeps the
announcement on every beat it sends to the end of the frame.

6. Control
==========

Software writes 32-byte descriptors into a ring in memory and advances the
producer index. gdb_cmd fetches them over the AXI4 manager, executes them in
ring order, writes a status code back into each, advances the consumer index
and raises an interrupt. Register reads and writes never wait on the ring. The
table fetch keeps at least two read bursts outstanding, so a full-bank wload
of 147 kB finishes well within one frame at 200 cycles of memory latency.
Descriptors are fetched ahead in bursts and status words are posted, several
at a time, so a map takes a few tens of cycles and a full remap of 2,304
slots with its commit fits in one frame. A bus error ends the command with an
error status and never hangs the ring. Status write-backs, stats blocks,
mon result blocks and the bursts of cov result blocks share the AXI4 write
channels, each burst sent whole.

The control port takes a read address only while no read data waits, so
register reads run at one per two cycles.

7. Errors and counters
======================

Counters are 32 bits, saturate, and are readable over AXI4-Lite. Their list is
in the interface document. The action taken on each error is given below.

.. list-table:: Error handling
   :header-rows: 1

   * - Event
     - Action
   * - Element sample at ADC full scale
     - counted per element
   * - Lane strobe misalignment, element FIFO overflow
     - counted, acquire again at the next strobe
   * - Saturation at a rounding point
     - clamp symmetrically, count
   * - Weight word with a single-bit error
     - corrected on the fly, counted
   * - Weight word with a double-bit error
     - that weight's product is zero for the slot, counted, logged, interrupt
   * - Map word with a double-bit error
     - the slot is inactive for the step and its feeder bin reads zero,
       counted, logged, interrupt
   * - Weight, map or slot shadow word with a single-bit error found by the
       scrubber
     - rewritten corrected, counted once
   * - Weight or map word with a double-bit error found by the scrubber
     - counted, logged, interrupt, not rewritten
   * - Slot shadow word with a double-bit error found by the scrubber
     - counted, logged, interrupt, rebuilt from the slot's map word at the
       next visit of its table row unless that word is uncorrectable too
       (interface, section 3.4)
   * - Cascade tag, bank, beat-count and skew errors
     - counted, degraded beats as section 3.5
   * - Feeder FIFO full
     - sample dropped and counted

7.1 Limitations
---------------

A map word with a double-bit error makes its slot write nothing for the step,
so its feeder bin reads zero (section 3.6) at every step until the map is
rewritten, and the beamlet's traffic is lost for that time. The scrubber
reports such a word in the standby bank within one sweep, which is much
shorter than a frame at the highest rate, so software can rewrite it before a
later commit makes that bank active. In the active bank the beamformer reads
every word at every step and usually finds the error first.

Until the scrubber has rewritten a word with a single-bit error, the read
paths correct the error and count it at every read. A word that collects a
second error before the scrubber visits it is uncorrectable. WGT_ERR_LOG,
MAP_ERR_LOG and SCRUB_ERR_LOG each keep the first uncorrectable word found
after they were last cleared, one word of a cycle in a fixed order, while the
counters count every word.

Where a map word and a weight word are uncorrectable in one cycle, only the map
word is logged. The weight words of beat ``i`` and the map word of beat
``i + 2`` are read in one cycle, so this is the pair it applies to. The WGT_DED and MAP_DED interrupts are raised from the counter
increments, so both are raised.

8. Layout configuration
=======================

The whole tile synthesizes to about 1.3 million cells (make synth), so it is
laid out at a reduced configuration of the same RTL. The define ``GDB_REDUCED`` selects it
in gdb_pkg, in the C model and in the testbench, and no unit is copied or
changed for it. Every rule of this datasheet holds with the reduced values in
place of the full ones. The time base keeps its proportions: ten cycles per
element sample, 1.25 cycles per feeder sample, 256 steps per frame, and the
beamformer busy for nine tenths of a step.

The two configurations are compared below.

.. list-table:: Configurations
   :header-rows: 1

   * - Dimension
     - Full
     - Reduced
   * - Elements per tile, element groups
     - 16, 4
     - 4, 1
   * - User channels K, decimation M
     - 256, 128
     - 64, 32
   * - Step
     - 1,280 cycles
     - 320 cycles
   * - Frame (256 steps)
     - 327,680 cycles
     - 81,920 cycles
   * - Feeder bins, samples per step
     - 2,048, 1,024
     - 512, 256
   * - Slots (traffic and monitor), beats per step
     - 2,304 (2,048 and 256), 1,152
     - 576 (512 and 64), 288
   * - Taps per branch, analysis and synthesis
     - 12, 12
     - 4, 4
   * - Analysis history banks, synthesis transforms kept
     - 26, 26
     - 10, 10
   * - FFT stages, analysis and inverse
     - 8, 11
     - 6, 9
   * - Cascade skew, skew FIFO
     - 64, 80 beats
     - 16, 32 beats
   * - Cascade wait limit and local FIFO expiry (skew FIFO depth less one)
     - 79
     - 31
   * - Upstream-absent window (twice the idle gap of a step)
     - 256 cycles
     - 64 cycles
   * - Cascade offset bound
     - 320 cycles
     - 80 cycles
   * - Feeder FIFO
     - 512 samples
     - 128 samples
   * - pfb load, user and feeder side
     - 3,072 and 24,576 words
     - 256 and 2,048 words
   * - FFT_A_SCALE, FFT_S_SCALE and LANE_ENABLE, one bit per stage or lane
     - [7:0], [10:0] and [15:0]
     - [5:0] (reset 3F), [8:0] (reset 007) and [3:0] (reset F)
   * - Sweep after reset, until READY
     - about 2,100 cycles
     - about 520 cycles
   * - Cascade TUSER
     - 40 bits
     - 38 bits (9-bit beat number)
   * - Arrays on macros
     - more than 4,096 bits
     - more than 3,072 bits, the corner-turn and analysis coefficient RAMs

The analysis FFT pairs its stages as radix-2^2, so K must be an even power of
two, and 64 is the smallest that leaves the corner turn and the cascade their
slack. Commands, tables and registers keep their formats. A wload table still
holds 16 weight words per slot, of which the tile uses the first four.
ELEM_GAIN, ELEM_DELAY and ELEM_FDELAY exist for elements 0 to 3 only, and an
access to those of elements 4 to 15 returns SLVERR. The stored map and shadow words and
the error logs keep their full-size field positions. Because the
sub-channel, bin and slot fields are narrower, a command naming a value past
the reduced range is refused with BAD_FIELD, as a value past the full range
is. The reduced prototypes have four taps per
branch, so the flatness, isolation and accuracy targets apply to the full
configuration only.

A cov names up to 16 slots in the reduced configuration too, within its 576
slots. The covariance accumulator RAM keeps its 136 words of 128 bits, so it
is on macros at both sizes.
