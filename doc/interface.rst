==========================
Goderich-DBF interface
==========================

``gdb_top`` is one tile of the chain. It takes sixteen element streams and the
cascade stream of the tile before it, and sends its own cascade stream to the
next tile and, on the tail, the feeder stream. Software controls it through an
AXI4-Lite port, and it fetches commands and tables and writes its results
through an AXI4 manager. What is seen at these ports, in the registers and
between the units is fixed here. The fixed-point behaviour is in the
fixed-point datapath document and the unit behaviour in the datasheet.

1. Ports
========

1.1 Clock and reset
-------------------

One clock and one reset serve every port. A two-stage synchronizer samples
``rst_ni`` on the rising edge of ``clk_i``, so the logic enters reset at the
second rising edge after ``rst_ni`` falls and leaves it at the second rising
edge after ``rst_ni`` rises. Every output therefore changes only just after a
rising edge of ``clk_i``, also when ``rst_ni`` changes between edges.
``rst_ni`` must stay low for at least two rising edges, with the clock
running. Until the logic enters reset it runs as normal, so a transfer in
those cycles completes as usual. While the logic is in reset every valid and
ready output is low and no port accepts a transfer. The clock, reset and
interrupt ports are listed below.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - core clock, 320 MHz
   * - ``rst_ni``
     - in
     - 1
     - reset, active low, sampled on ``clk_i``
   * - ``irq_o``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

The partners of the control port and the memory port must be reset with
``rst_ni``, or the tile must be reset alone only while no transaction is
outstanding on either port. AXI4 gives one reset per interface, so a read
beat or write response still owed from before the reset is outside the
protocol. A tile that takes such read beats after its reset loads them into
its idle fetch buffer and its command ring hangs, and a stale write response
is taken as the answer to a later write.

1.2 Element streams
-------------------

Sixteen AXI4-Stream lanes carry the element samples. TREADY is high from the
second cycle after the synchronized reset is released, so a lane is never
stalled. A sample that finds its lane FIFO full is dropped, and counted as
the datasheet (section 3.1) gives. The element ports are listed below.

.. list-table:: Element ports (lane ``e`` is bit or row ``e``)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``elem_tvalid_i``
     - in
     - 16
     - sample valid per lane
   * - ``elem_tready_o``
     - out
     - 16
     - ready per lane
   * - ``elem_tdata_i``
     - in
     - 16 x 32
     - I in [13:0], Q in [29:16], bits [15:14] and [31:30] ignored
   * - ``elem_tuser_i``
     - in
     - 16
     - frame strobe, set on the first sample of a frame

1.3 Cascade input and output
----------------------------

The cascade ports are AXI4-Stream with 96-bit TDATA. The even slot's I is in
[23:0] and its Q in [47:24], the odd slot's I in [71:48] and its Q in [95:72].
TLAST marks beat 1,151 of a step. TUSER carries the tag of section 4. The
cascade ports are listed below.

.. list-table:: Cascade ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``casc_in_tvalid_i``
     - in
     - 1
     - upstream beat valid
   * - ``casc_in_tready_o``
     - out
     - 1
     - high while enabled and out of reset, on every position but 0
   * - ``casc_in_tdata_i``
     - in
     - 96
     - upstream partial sums
   * - ``casc_in_tuser_i``
     - in
     - 40 (38 reduced)
     - upstream tag
   * - ``casc_in_tlast_i``
     - in
     - 1
     - last beat of a step
   * - ``casc_out_tvalid_o``
     - out
     - 1
     - beat valid, never raised on the tail, held with its beat until the
       transfer, also after the enable is cleared
   * - ``casc_out_tready_i``
     - in
     - 1
     - downstream ready
   * - ``casc_out_tdata_o``
     - out
     - 96
     - partial sums
   * - ``casc_out_tuser_o``
     - out
     - 40 (38 reduced)
     - tag
   * - ``casc_out_tlast_o``
     - out
     - 1
     - last beat of a step

When the enable is cleared, the beat shown on the cascade output in the first
cycle in which ENABLED is low stays there unchanged until the downstream tile
takes it. It is the last beat sent of the step in progress, and TVALID then
stays low until a new acquisition produces beats. If no beat is shown in that
cycle, the beat taken before it is the last one sent. The cut step therefore
ends without TLAST unless its last beat sent was beat 1,151. If the enable is
set again while the beat still waits, the beat is sent first and no other beat
from before the disable follows it. A reset clears TVALID when the logic
enters reset (section 1.1), held beat or not.

A downstream tile that stays enabled sees a short upstream step when the tile
before it is disabled or reset alone, and a reset costs it nothing more. The
beats that arrived pair as usual. Its own local beats of that step past the cut find
no upstream beat and leave alone with the degraded flag, by the cascade
pairing rules of the datasheet. The first of them waits out the wait limit and
marks the upstream absent, so the beats queued behind it leave without
waiting. The rest of the cut step leaves up to 79 cycles late, and the silent
steps that follow leave at their nominal times. If the last upstream beat was
taken in the 256 cycles before the first local beat of the next step reaches
the head of the local FIFO, that beat waits again, until its wait limit or
until 256 cycles have passed since that upstream beat, whichever comes first,
and its step is late as well. Every local beat sent alone for want of an upstream beat
counts in counter 31, except those still waiting when the next upstream step
arrives, which leave uncounted. The tail counts each of these steps as
degraded. The next upstream beat 0 ends the absence, counts one beat error for
the short step and opens its own step normally, which pairs whole when its
upstream beats lead the local ones. A cut after beat 1,151 leaves a whole
step, and nothing is counted.

A chain command that changes the role while a beat waits on the cascade output
does not withdraw it, and the beat still goes to the cascade output only.

At the same disable the cascade input drops TREADY and empties its skew FIFO,
so an upstream beat shown in the first disabled cycle is not taken. On the
tail the adder output is always taken by the switch, so nothing is held, and
the beat that leaves in the first disabled cycle is dropped by the switch.

1.4 Feeder output
-----------------

The feeder output is driven only on the tail. A sample held on the feeder
port when a chain command takes the tail role away stays there until the sink
takes it, as AXI4-Stream requires. The port carries 1,024 samples per
step through a 512-entry FIFO. A sample that finds the FIFO full is dropped and
counted, and the datapath never stalls. A reset clears TVALID when the logic
enters reset (section 1.1), held sample or not. The feeder port is listed
below.

.. list-table:: Feeder port
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``feed_tvalid_o``
     - out
     - 1
     - sample valid, held with its sample until the transfer, also after the
       enable is cleared
   * - ``feed_tready_i``
     - in
     - 1
     - downstream ready
   * - ``feed_tdata_o``
     - out
     - 32
     - I in [15:0], Q in [31:16]
   * - ``feed_tuser_o``
     - out
     - 16
     - step number in [7:0], frame[7:0] in [15:8]
   * - ``feed_tlast_o``
     - out
     - 1
     - sample 1,023 of a step, missing from a step cut short by a disable
       or a reset

1.5 Control port
----------------

The control port is AXI4-Lite with 12-bit byte addresses and 32-bit data.
Every register is 32 bits wide and aligned. Write strobes are honoured per
byte, apart from a write to CAL_ADOPT or to an error log that is cleared by
any write, which acts whatever its strobes. CAL_ADOPT takes NEXT as 0 when
WSTRB[0] is clear. An access to an address outside the map, or a write to a
read-only register, returns SLVERR and changes nothing. Reads return data the cycle
after the address is accepted. A register access never waits on the command
ring. The control port signals are listed below.

.. list-table:: Control ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
   * - ``s_axil_awvalid_i``, ``s_axil_awready_o``
     - in, out
     - 1
   * - ``s_axil_awaddr_i``
     - in
     - 12
   * - ``s_axil_wvalid_i``, ``s_axil_wready_o``
     - in, out
     - 1
   * - ``s_axil_wdata_i``
     - in
     - 32
   * - ``s_axil_wstrb_i``
     - in
     - 4
   * - ``s_axil_bvalid_o``, ``s_axil_bready_i``
     - out, in
     - 1
   * - ``s_axil_bresp_o``
     - out
     - 2
   * - ``s_axil_arvalid_i``, ``s_axil_arready_o``
     - in, out
     - 1
   * - ``s_axil_araddr_i``
     - in
     - 12
   * - ``s_axil_rvalid_o``, ``s_axil_rready_i``
     - out, in
     - 1
   * - ``s_axil_rdata_o``
     - out
     - 32
   * - ``s_axil_rresp_o``
     - out
     - 2

1.6 Memory port
---------------

The memory port is an AXI4 manager with 32-bit addresses and 128-bit data. It
issues INCR bursts of 16-byte beats (AxSIZE = 4) of at most 16 beats that never
cross a 4 kB boundary. Reads use ARID 0 for the ring and ARID 1 for tables, and
up to four read bursts may be outstanding. Writes use AWID 0 for descriptor
status words, AWID 1 for stats blocks, AWID 2 for mon blocks and AWID 3 for
cov blocks. Several writes
may be outstanding, and the beats of one burst are sent without another
burst's beats in between. A response of SLVERR or DECERR is a bus error. The
memory port signals are listed below.

.. list-table:: Memory ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1
   * - ``m_axi_awid_o``
     - out
     - 4
   * - ``m_axi_awaddr_o``
     - out
     - 32
   * - ``m_axi_awlen_o``
     - out
     - 8
   * - ``m_axi_awsize_o``
     - out
     - 3
   * - ``m_axi_awburst_o``
     - out
     - 2
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1
   * - ``m_axi_wdata_o``
     - out
     - 128
   * - ``m_axi_wstrb_o``
     - out
     - 16
   * - ``m_axi_wlast_o``
     - out
     - 1
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1
   * - ``m_axi_bid_i``
     - in
     - 4
   * - ``m_axi_bresp_i``
     - in
     - 2
   * - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - out, in
     - 1
   * - ``m_axi_arid_o``
     - out
     - 4
   * - ``m_axi_araddr_o``
     - out
     - 32
   * - ``m_axi_arlen_o``
     - out
     - 8
   * - ``m_axi_arsize_o``
     - out
     - 3
   * - ``m_axi_arburst_o``
     - out
     - 2
   * - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - in, out
     - 1
   * - ``m_axi_rid_i``
     - in
     - 4
   * - ``m_axi_rdata_i``
     - in
     - 128
   * - ``m_axi_rresp_i``
     - in
     - 2
   * - ``m_axi_rlast_i``
     - in
     - 1

2. Registers
============

The registers are listed below, with their reset values in hexadecimal. RW1C
bits clear where a one is written.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 47444246
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 00010000
     - [31:16] major, [15:0] minor
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ENABLE request, [1] PRESET_ARM (self-clearing), [2] CNT_CLEAR (reads 0)
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [0] ENABLED, [1] READY, [2] CMD_BUSY, [3] COMMIT_PENDING, [4] ACTIVE_BANK,
       [5] ACQUIRED, [6] PRESET_PENDING
   * - 0x010
     - RING_BASE
     - RW
     - 0
     - [31:5] ring base address, [4:0] read as zero
   * - 0x014
     - RING_SIZE
     - RW
     - 0
     - [15:0] number of descriptors, 0 stops the ring
   * - 0x018
     - RING_PROD
     - RW
     - 0
     - [15:0] producer index
   * - 0x01C
     - RING_CONS
     - RO
     - 0
     - [15:0] consumer index
   * - 0x020
     - IRQ_STATUS
     - RW1C
     - 0
     - interrupt causes, table below
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - one enable per cause
   * - 0x028
     - FRAME_COUNT
     - RO
     - 0
     - frame number of the current frame
   * - 0x02C
     - FRAME_PRESET
     - RW
     - 0
     - frame number taken at the next strobe when PRESET_ARM is set
   * - 0x030
     - COMMIT_STATUS
     - RO
     - 0
     - [7:0] outcome of the last accepted commit (PENDING, OK or CANCELLED),
       [8] pending, [9] bank of the pending commit (0 when none is
       pending), [10] applied and not yet complete. A
       refused commit changes nothing
   * - 0x034
     - COMMIT_FRAME
     - RO
     - 0
     - frame of the pending or last commit
   * - 0x038
     - CHAIN
     - RO
     - 00000210
     - [2:0] position, [7:4] length, [9:8] role, [24:16] cascade offset
   * - 0x03C
     - HOP_LATENCY
     - RW
     - 0
     - [8:0] cycles per cascade hop
   * - 0x040
     - FFT_A_SCALE
     - RW
     - FF
     - [7:0] stage shifts of the analysis FFT
   * - 0x044
     - FFT_S_SCALE
     - RW
     - 007
     - [10:0] stage shifts of the inverse FFT
   * - 0x048
     - LANE_ENABLE
     - RW
     - FFFF
     - [15:0] element lane enables
   * - 0x04C
     - ECC_INJECT
     - RW
     - 0
     - [5:0] bit A, [13:8] bit B, [16] flip A, [17] flip B, [20] weights,
       [21] maps, [22] shadow
   * - 0x050
     - BANK_VALID
     - RO
     - 3
     - [1:0] bank holds a complete weight load
   * - 0x054
     - WGT_ERR_LOG
     - RW
     - 0
     - [11:0] slot, [15:12] element, [16] bank, [31] valid, cleared by any write
   * - 0x058
     - MAP_ERR_LOG
     - RW
     - 0
     - [11:0] slot, [16] bank, [31] valid, cleared by any write. Where a map
       and a weight word are uncorrectable in one cycle, only the map word is
       logged
   * - 0x05C
     - RING_ERR_ADDR
     - RO
     - 0
     - address of the last descriptor whose fetch or write-back failed
   * - 0x060
     - MON_STATUS
     - RO
     - 0
     - [7:0] outcome of the last mon (result status, or BUS_ERROR when its
       result write failed), [8] MON_BUSY
   * - 0x064
     - SCRUB_CTRL
     - RW
     - 00000001
     - [0] scrubber enable, [15:8] GAP, free cycles left unused after each
       word visit (0 is the highest rate)
   * - 0x068
     - SCRUB_ERR_LOG
     - RW
     - 0
     - [11:0] slot (traffic slot for a shadow word), [15:12] element,
       [16] bank, [18:17] kind (0 weight, 1 map, 2 shadow), [31] valid,
       cleared by any write
   * - 0x06C
     - CAL_FRAME
     - RW
     - 0
     - frame ``F`` named by the next CAL_ADOPT write with NEXT clear
   * - 0x070
     - CAL_ADOPT
     - WO
     - 0
     - [0] NEXT. A write adopts the standby calibration set, at the frame
       start of frame CAL_FRAME (NEXT clear) or at the next frame start (NEXT
       set). Reads as zero
   * - 0x074
     - CAL_STATUS
     - RO
     - 0
     - [7:0] outcome of the last CAL_ADOPT write (PENDING, OK, LATE,
       CANCELLED or CAL_BUSY), [8] ADOPT_PENDING, [9] ACTIVE_SET,
       [10] IN_FLIGHT
   * - 0x078
     - COV_STATUS
     - RO
     - 0
     - [7:0] outcome of the last cov (result status, or BUS_ERROR when a
       burst of its result write failed), [8] COV_BUSY
   * - 0x080 + 4e
     - ELEM_GAIN[e]
     - RW
     - 00004000
     - standby gain, [15:0] I, [31:16] Q, 14 fraction bits
   * - 0x0C0 + 4e
     - ELEM_DELAY[e]
     - RW
     - 0
     - standby delay, [6:0] delay in samples, 0 to 64
   * - 0x100 + 4i
     - COUNTER[i]
     - RO
     - 0
     - counter ``i`` of section 2.3
   * - 0x1C0 + 4e
     - ELEM_FDELAY[e]
     - RW
     - 0
     - standby fine delay, [8:0] signed, in 1/256 sample, -256 to 255.
       Bits [31:9] are ignored and read as zero

2.1 Control and status
----------------------

ENABLE is a request. ENABLED follows it once no command accepted under the
disabled rules is still executing. It clears in the cycle in which the write
response of the CTRL write that clears ENABLE is first shown, two cycles after
the later of that write's address and data handshakes, and the enable of
every unit clears with it.
While ENABLED is set the ingress waits for the next frame strobe on every
enabled lane, then runs, and ACQUIRED shows that it runs. READY is set when
the reset-time sweep of the weight and map banks has finished. No descriptor
is fetched before READY. CMD_BUSY is set while the command ring fetches a
descriptor, executes one or waits for a status write-back. PRESET_PENDING is
set by a CTRL write with PRESET_ARM set and clears when a frame start takes
FRAME_PRESET.

Every frame start (the strobe that starts an acquisition, and every later
strobe while it runs) numbers the new frame. With PRESET_ARM set it takes
FRAME_PRESET, and PRESET_ARM and PRESET_PENDING clear. Otherwise the first
frame after reset is numbered 0 and every later one the previous number plus
one. FRAME_COUNT shows the number of the frame in progress.

A write of RING_BASE or RING_SIZE resets RING_PROD and RING_CONS to zero. Such
a write while CMD_BUSY is set returns SLVERR and is ignored. A RING_PROD
value other than zero that is not below RING_SIZE, or one with a bit of
[31:16] set, returns SLVERR and is ignored. ELEM_DELAY values above 64 return
SLVERR and are ignored.

CNT_CLEAR clears every counter in one cycle. An event in that cycle is lost.

ELEM_GAIN, ELEM_DELAY and ELEM_FDELAY hold the standby calibration set, and
reads return the standby values. The datapath runs on the active set, which
changes only by an adoption (section 2.5).

ECC_INJECT arms one fault per kind. The next code word written of each kind
whose bit (20 weights, 21 maps, 22 shadow) is set gets bit A flipped when
FLIP_A is set and bit B flipped when FLIP_B is set, and then that kind bit
clears. Bit numbers and flip bits stay as written. A bit number beyond the
code word flips nothing. Only wload and map writes take an injection, never
the sweep after reset or a scrubber write-back.

2.2 Interrupts
--------------

Each bit of IRQ_STATUS is set by one cause, as listed below.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - CMD_DONE
     - a descriptor's status is written back
   * - 1
     - CMD_ERROR
     - a descriptor completes with a status other than OK
   * - 2
     - COMMIT_DONE
     - a commit completes (section 3.4)
   * - 3
     - COMMIT_CANCEL
     - a pending commit is cancelled
   * - 4
     - WGT_DED
     - an uncorrectable weight word is read
   * - 5
     - MAP_DED
     - an uncorrectable map word is read
   * - 6
     - RING_ERROR
     - a descriptor fetch or status write-back fails
   * - 7
     - CASC_ERROR
     - the cascade counts a tag, bank, beat, skew or calibration set error
   * - 8
     - FEED_DROP
     - a feeder sample is dropped
   * - 9
     - MON_DONE
     - a mon result block write has completed, with either response
   * - 10
     - SCRUB_DED
     - the scrubber finds an uncorrectable word
   * - 11
     - CAL_DONE
     - an adoption copies the standby calibration set into the active set
   * - 12
     - CAL_ERROR
     - a CAL_ADOPT write is refused (LATE or CAL_BUSY), or a pending adoption
       is cancelled
   * - 13
     - COV_DONE
     - a cov result block write has completed, whatever the responses of its
       bursts

2.3 Counters
------------

Counters 0 to 15 are the clip counters of elements 0 to 15. Every counter is
listed below.

.. list-table:: Counters
   :header-rows: 1

   * - Index
     - Counts
   * - 16
     - ingress gain saturations
   * - 17
     - lane misalignments
   * - 18
     - element FIFO overflows in a running acquisition, one per lane in the cycle of the first (datasheet 3.1)
   * - 19
     - analysis filter saturations
   * - 20
     - analysis FFT saturations
   * - 21
     - beamformer saturations
   * - 22, 23
     - weight words corrected, uncorrectable
   * - 24, 25
     - map words corrected, uncorrectable
   * - 26
     - cascade saturations
   * - 27
     - cascade tag errors
   * - 28
     - cascade bank mismatches
   * - 29
     - cascade beat-count errors
   * - 30
     - upstream skew FIFO overflows
   * - 31
     - local beats sent without upstream
   * - 32
     - steps dropped at the cascade output
   * - 33
     - degraded steps
   * - 34
     - switch gain saturations
   * - 35
     - inverse FFT saturations
   * - 36
     - synthesis output saturations
   * - 37
     - feeder samples dropped
   * - 38
     - refused commands (status other than OK, BUS_ERROR and RING_ERROR)
   * - 39
     - late commits
   * - 40
     - cancelled commits
   * - 41
     - missed swap announcements
   * - 42, 43
     - slot shadow words corrected, uncorrectable
   * - 44, 45
     - words corrected and uncorrectable words found by the scrubber
   * - 46
     - fine delay saturations
   * - 47
     - cascade calibration set mismatches

2.4 Scrubber
------------

The scrubber reads every weight, map and slot shadow word of both banks in
turn and rewrites the words that hold a single-bit error. A table visit reads
one row, which is the 16 weight words and the map word of both pipes at one
word address (34 code words). A shadow visit reads one word. The tables and the
shadow are walked side by side, bank 0 before bank 1 and in address order.

A row is read only in a cycle in which the beamformer reads neither table of
that bank and no table write to that bank is on the table port or at the RAMs.
In the active bank these are
the idle cycles of each step, and the standby bank is free in nearly every
cycle. A shadow word is read in a cycle without a command access to the
shadow. After each visit, GAP free cycles (SCRUB_CTRL [15:8]) are left unused.
Clearing the enable stops new visits, and at most four row reads already
queued in the beamformer still complete.

.. list-table:: Scrubber sweep time
   :header-rows: 1

   * - Condition
     - Target
     - Measured
   * - GAP 0, beamformer reading one bank 1,152 of every 1,280 cycles, both
       banks of tables and shadow, no word to rewrite
     - one frame (327,680 cycles)
     - 12,796 cycles

A word with a single-bit error is corrected and written back. It is counted
once in counter 44, when the write-back is done, and after it the beamformer
no longer sees the error. A table write-back is dropped when a table write
reaches the word after the scrubber read it or when it would meet a beamformer
read of its bank, and a shadow write-back is dropped when a command write
reaches the word first (section 7). The row or word is then visited again.

Both table drops can be reached from the ports. The table port is the output
register of gdb_cmd, and a write on it reaches the RAMs one cycle later. A row
read in cycle ``R`` is decoded in ``R + 2``. Its corrected words are taken into
the port register one at a time from ``R + 4``, each in a cycle in which no
command table write is taken, so they are on the table port from ``R + 5`` and
reach the RAMs from ``R + 6``. The outcome for the first corrected word of the
row is listed below, with the command table writes counted on the table port.

.. list-table:: Table write-back against other accesses, row read in cycle R
   :header-rows: 1

   * - Other access to the word or its bank
     - Cycle on the table port or at the RAMs
     - Outcome
   * - Command table write to the word
     - ``R + 1`` to ``R + 3``
     - no write-back, row visited again
   * - Command table write to the word
     - ``R + 4``, or later while the write-back still waits for a free
       cycle of the table port
     - write-back dropped, row visited again
   * - Beamformer read of the bank
     - the cycle the write-back reaches the RAMs, ``R + 6``
     - write-back dropped, row visited again

A wload writes one word in every cycle, so once it has started no write-back
goes out until it ends, and a waiting write-back of a word that it will reach
is dropped. A remap writes two bin table entries in the cycles before its map
word, which also hold off a write-back. Because the scrubber reads a bank only
in a cycle in which no table write goes to it, a row is read just before the
command's first write to that bank or between two commands. The beamformer
drops the first write-back of a row read in the last six idle cycles before a
step reads the bank. In the active bank this can happen before any step, and a
standby row read just before the decision point that activates its bank meets
step 0 of the new bank.

An uncorrectable word is counted in counter 45, written to SCRUB_ERR_LOG and
raises SCRUB_DED at every visit. It is never rewritten, except a shadow word
that is rebuilt from its slot's map word (section 3.4). A row visited again
after a dropped write-back does not report its uncorrectable words a second
time. A shadow word visited again holds what the command wrote, so it is
reported as at any visit. Where several uncorrectable words are found in one
cycle, SCRUB_ERR_LOG takes the first in the order map words of pipe 0 and
pipe 1, weight words of pipe 0 and pipe 1 by element, shadow word. Where
both map words of a row are uncorrectable, the log therefore takes pipe 0's.

2.5 Calibration adoption
------------------------

The element calibration is the gain, integer delay and fine delay of every
element. It has an active set, which the datapath uses, and a standby set,
which software writes through ELEM_GAIN, ELEM_DELAY and ELEM_FDELAY. A write
of CAL_ADOPT is the only way to change the active set. The ingress decides
every adoption. At an adoption it copies the whole standby set into the active
set, from sample 0 of the frame that starts, and toggles the calibration set
bit (ACTIVE_SET). Every vector carries the set bit in its tag from that sample
on, gdb_fdly selects the fine delays of that set by the bit, and the bit
reaches the cascade TUSER (section 4). Reset makes set 0 active, with every
gain 1.0 (0x4000) and every delay and fine delay zero in both sets.

The outcome of a CAL_ADOPT write is given below. ``N`` is FRAME_COUNT, and
``F - N`` is taken as a signed 32-bit difference.

.. list-table:: CAL_ADOPT outcomes
   :header-rows: 1

   * - Condition at the write
     - Outcome
   * - ADOPT_PENDING or IN_FLIGHT set
     - refused, CAL_BUSY, CAL_ERROR raised, nothing else changes
   * - ENABLED clear
     - adopted at once, OK, CAL_DONE raised
   * - ENABLED set, NEXT set
     - PENDING, adopted at the next frame start
   * - ENABLED and ACQUIRED set, NEXT clear, ``F - N <= 0``
     - refused, LATE, CAL_ERROR raised
   * - ENABLED set, NEXT clear, otherwise
     - PENDING, judged at each frame start

At each frame start a pending adoption is judged in the order below, with
``N`` the number of the frame that starts.

.. list-table:: Pending adoption at a frame start
   :header-rows: 1

   * - Condition
     - Outcome
   * - the frame start takes FRAME_PRESET
     - cancelled, CANCELLED, CAL_ERROR raised
   * - NEXT set, or ``N = F``
     - adopted, OK, CAL_DONE raised
   * - ``F - N < 0``
     - refused, LATE, CAL_ERROR raised, never adopted a frame late
   * - otherwise
     - stays pending

Clearing ENABLED cancels a pending adoption (CANCELLED, CAL_ERROR raised), and
a reset removes it. An adoption while ENABLED is set sets IN_FLIGHT, which
clears when gdb_fdly emits the first sample of the new set, or when ENABLED
clears. Until then the fine delays of the old set are still in use, so a
further CAL_ADOPT write is refused. CAL_STATUS [7:0] takes the code of the
latest write or outcome, so a CAL_BUSY refusal shows there while an earlier
adoption is still pending, and its outcome replaces it.

3. Command ring
===============

3.1 Ring
--------

Software writes 32-byte descriptors into a ring of RING_SIZE entries at
RING_BASE and advances RING_PROD. The chip fetches the descriptor at
RING_CONS while RING_CONS differs from RING_PROD, executes it, writes its
status word back, advances RING_CONS (wrapping from RING_SIZE - 1 to 0) and
sets CMD_DONE. Commands execute one at a time in ring order. A descriptor
whose fetch returns a bus error gets status RING_ERROR written back where
possible, and the ring moves on. A status write-back that fails raises
RING_ERROR instead of CMD_DONE or CMD_ERROR, and RING_CONS still moves past
the descriptor.

3.2 Descriptor
--------------

A descriptor is eight 32-bit words, little endian. Word 0 holds the opcode in
[7:0]. Word 7 is the status word. Software writes it as zero. The chip writes
the status code into [7:0] and a detail value into [31:16]. Unused words and
bits must be zero, or the command is refused with BAD_FIELD.

.. list-table:: Commands
   :header-rows: 1

   * - Opcode
     - Command
     - Word 1
     - Word 2
     - Word 3
     - Word 4
     - Word 5
     - Word 6
   * - 0x01
     - chain
     - [2:0] position
     - [3:0] length, 1 to 7
     - [1:0] role: 0 head, 1 mid, 2 tail
     -
     -
     -
   * - 0x02
     - pfb load
     - [0] side: 0 user, 1 feeder
     - table address, 16-byte aligned
     -
     -
     -
     -
   * - 0x03
     - wload
     - [0] bank
     - [11:0] first slot
     - [12:0] slot count, 1 to 2,304
     - table address, 16-byte aligned
     -
     -
   * - 0x04
     - map
     - [0] bank
     - [11:0] slot
     - [7:0] user sub-channel
     - [10:0] feeder bin
     - [15:0] gain
     - [0] valid
   * - 0x05
     - commit
     - [0] bank
     - frame number
     -
     -
     -
     -
   * - 0x06
     - mon
     - [11:0] first slot
     - [7:0] sub-channel
     - [15:0] frames
     - result address
     -
     -
   * - 0x07
     - stats
     - result address
     - [0] clear after snapshot
     -
     -
     -
     -
   * - 0x08
     - cov
     - [11:0] first slot
     - [11:0] last slot
     - [7:0] frames
     - result address
     -
     -

The detail field of a wload holds the number of slots written, also after a
bus error. The detail field of every other command is zero.

3.3 Status codes
----------------

The status codes written back into the descriptors are listed below.

.. list-table:: Status codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0x00
     - PENDING
     - written by software, not yet executed
   * - 0x01
     - OK
     - executed
   * - 0x02
     - BAD_OPCODE
     - unknown opcode
   * - 0x03
     - BAD_FIELD
     - a field is out of range, a reserved bit is set, or the chain fields
       disagree
   * - 0x04
     - ENABLED
     - chain or pfb load while the datapath is enabled
   * - 0x05
     - BANK_BUSY
     - wload or map to the active or a sealed bank while enabled
   * - 0x06
     - BIN_OWNED
     - map to a feeder bin that another slot of the bank owns
   * - 0x07
     - BUS_ERROR
     - a table read returned SLVERR or DECERR, partial load
   * - 0x08
     - COMMIT_BUSY
     - commit while another commit is pending
   * - 0x09
     - BANK_ACTIVE
     - commit to the bank already active
   * - 0x0A
     - LATE
     - commit too late for its frame, or CAL_ADOPT naming a frame already
       started
   * - 0x0B
     - BANK_INVALID
     - commit to a bank whose last weight load failed
   * - 0x0C
     - SHADOW_ECC
     - map whose slot shadow word is uncorrectable
   * - 0x0D
     - UNSUPPORTED
     - reserved, never written by this release
   * - 0x0E
     - RING_ERROR
     - the descriptor fetch failed
   * - 0x0F
     - CANCELLED
     - COMMIT_STATUS and CAL_STATUS only: an armed commit or a pending
       adoption was cancelled
   * - 0x10
     - MON_BUSY
     - mon while another mon is armed, integrating or writing its result
   * - 0x11
     - ABORTED
     - mon and cov results only: the datapath was disabled before the window
       ended
   * - 0x12
     - MAP_MISMATCH
     - mon and cov results only: a monitored slot was inactive or on another
       sub-channel at a checked step
   * - 0x13
     - CAL_BUSY
     - CAL_STATUS only: CAL_ADOPT written while an adoption was pending or
       in flight
   * - 0x14
     - COV_BUSY
     - cov while another cov is armed, integrating or writing its result

3.4 Command rules
-----------------

A descriptor is checked in this order: the opcode (BAD_OPCODE), then every
field (BAD_FIELD: reserved bits of word 0, unused bits of words 1 to 6, ranges,
chain fields that disagree, an offset over 320, a table address not 16-byte
aligned), then the state checks of the command in the order of the status
code table. Word 7 is not checked.

chain is accepted only while the datapath is disabled. Position 0 with length
1 must have the tail role. Otherwise position 0 is the head, position
``length - 1`` the tail and every other position mid. The cascade offset is
``position * HOP_LATENCY`` and must not exceed 320 cycles. Until the first
chain, the chip is position 0 of 1 with the tail role.

pfb load is accepted only while the datapath is disabled. It reads 3,072
(user) or 24,576 (feeder) 32-bit words, each holding one coefficient in
[17:0]. Bits [31:18] are ignored.

wload reads 64 bytes per slot, 16 words of ``{Q[15:0], I[15:0]}`` for elements
0 to 15, encodes each with the weight code and writes the named bank. A
slot's 16 words are written in element order, one a cycle, once the slot's
last table beat has arrived. A range
that runs past slot 2,303 (first slot plus slot count above 2,304) is
BAD_FIELD. A bus
error stops the load, reports BUS_ERROR with the slots written, and marks the
bank invalid in BANK_VALID. The bank becomes valid again when a later wload to
it succeeds over a range that covers every slot from the first slot of the
failed load to the end of its range. After several failed wloads of one bank,
that range runs from the lowest first slot of the failed loads to the highest
end of their ranges.

map writes the slot's map word and keeps the feeder bin assignment of each
bank one to one. Slots 2,048 to 2,303 are monitor slots. Their bin and gain
are stored but own no bin. For a traffic slot, gdb_cmd reads the slot's shadow
word. If the requested bin belongs to another slot, the map is refused with
BIN_OWNED. A map with the valid bit clear claims no bin and is never refused
with BIN_OWNED. Otherwise the old bin is released, the new bin is claimed when
the valid bit is set, and the map word, shadow word and switch bin table are
written together. An uncorrectable shadow word refuses the map with
SHADOW_ECC, and nothing is written.

The scrubber rebuilds an uncorrectable shadow word from the slot's map word in
the same bank, which holds the same valid bit and bin. Its shadow walk finds
the word, counts it in counter 45, logs it in SCRUB_ERR_LOG and raises
SCRUB_DED (section 2.4), and then waits at the word until the next visit of
the slot's table row, which comes within one table sweep. Clearing the
scrubber enable keeps the wait, and a row read already queued then still
counts as the visit. If the map word is correctable at that visit, the
scrubber writes the shadow word with the map word's valid bit and bin and
counts it once in counter 44, and the walk goes on. From then on a map of
the slot is executed as usual and releases the bin that the map word named. A
map whose shadow read comes before that write is still refused with
SHADOW_ECC. A table write that reaches the map word after the row read leaves
the decision to the visit after. If the map word is
uncorrectable too, the shadow word is left as it is and the walk goes on, so
every map of the slot is refused with SHADOW_ECC until a reset.

commit while the datapath is disabled takes effect at once: the named bank
becomes active and COMMIT_DONE is raised. It is refused with BANK_ACTIVE if the
bank is already active and with BANK_INVALID if the bank is marked invalid.

commit while the datapath is enabled names bank ``B`` and frame ``F``. Its
state checks are, in the order of the status code table, COMMIT_BUSY (a commit
is pending, from acceptance until it completes or is cancelled), BANK_ACTIVE,
LATE and BANK_INVALID. In the commit rules the head is the tile at position 0,
which for a chain of one is the tail. On the head a commit is late once the
beamformer has started step 252 of frame ``F - 1``, and on any other tile once
the beamformer has started step 0 of frame ``F``. A commit executed in the
cycle of that step start is late. Frames compare as 32-bit serial numbers
(``F`` is in the past when ``F - frame``, taken as a signed 32-bit value, is
negative). A LATE commit is counted and changes nothing. Before the beamformer
has started a step after ENABLED, no commit is late. An accepted commit writes
status OK at once, so the ring goes on, and arms the tile: COMMIT_STATUS shows
it pending with outcome PENDING, COMMIT_FRAME holds ``F``, and bank ``B`` is
sealed. wload and map to a sealed bank are refused with BANK_BUSY.

An armed head sets swap and swap_bank ``B`` in the tag of every beat of steps
252 to 255 of frame ``F - 1`` that its beamformer sends. Every other tile
takes the announcement latched by its cascade from the upstream beats of steps
252 to 255 that pair with a local beat (datasheet, section 3.5), and the head ignores its
own latched announcement. At the decision point of frame ``G``, the cycle the
beamformer starts reading step 0 of ``G``, the tile decides as the table below
gives. An announcement for ``G`` is one latched from beats of frame ``G - 1``
(16-bit compare).

.. list-table:: Decision point of frame G
   :header-rows: 1

   * - Tile state
     - Outcome
   * - armed for ``F = G``, head
     - swap to ``B``
   * - armed for ``F = G``, announcement of ``B`` for ``G``
     - swap to ``B``
   * - armed for ``F = G``, no announcement for ``G``
     - commit cancelled
   * - armed for ``F = G``, announcement of the other bank for ``G``
     - commit cancelled, missed commit counted, tile degraded
   * - armed for ``F`` before ``G``
     - commit cancelled
   * - not armed for ``G``, announcement for ``G`` of a bank other than the
       active one
     - missed commit counted, tile degraded
   * - anything else
     - no change

A swap makes ``B`` the bank of step 0 of ``G`` and every later step, and
ACTIVE_BANK changes. The commit completes when the beamformer starts step 2
of ``G``, when the last step of the old bank has left the switch: COMMIT_STATUS
shows OK and no longer pending, COMMIT_DONE is raised and the old bank, now
standby, accepts writes again. From the swap to completion the old bank is
sealed. A cancelled commit sets the outcome CANCELLED, counts a cancelled
commit, raises COMMIT_CANCEL and unseals ``B``. A commit that is armed and not
yet swapped is also cancelled when ENABLED clears and at a frame start that
takes FRAME_PRESET. A commit that has swapped completes at once when ENABLED
clears, because the old bank is then no longer read, and a preset does not
affect it. Where several rows of the table hold, every outcome they give
applies (an armed commit for a past frame is cancelled, and a missed commit is
also counted when an announcement for ``G`` names a bank other than the
active one). A degraded tile sets the degraded flag on every beat its
beamformer sends, from the decision point that degraded it until a later
decision point at which the announced bank equals its active bank, or until
ENABLED clears.

mon names three consecutive slots, the sum beam ``S`` at the first slot and
the east-west and north-south difference beams ``D_EW`` and ``D_NS`` at the
next two, all on one user sub-channel, a number of frames ``N`` and a
16-byte-aligned result address. A first slot above 2,301, ``N = 0``, an
unaligned address or a result block that would cross a 4 kB boundary is
BAD_FIELD, and a mon while MON_BUSY is set is refused with MON_BUSY. An
accepted mon writes status OK at once and sets MON_BUSY. gdb_mon then watches
the beats leaving this tile's cascade adder (the cascade output beats that are
transferred, or on the tail the beats sent to the switch). The window opens
on beat 0 of step 0 of a frame ``f0`` after acceptance and holds frames
``f0`` to ``f0 + N - 1`` (16-bit tag frame numbers). It also closes when
samples reaches ``256 N``, which matters only after a frame preset. Every
step of the window whose beats arrive adds one sample of each slot:

* power += ``S.i^2 + S.q^2``
* ew_re += ``S.i D.i + S.q D.q`` and ew_im += ``S.q D.i - S.i D.q`` for
  ``D = D_EW``
* ns_re and ns_im likewise for ``D = D_NS``

The window closes after the last monitored beat of step 255 of frame
``f0 + N - 1``, or at the first beat of a frame outside the window. Samples
counts the steps added. Degraded counts the beats holding a monitored slot
(two per step) with the degraded flag. Bank changed is set when a monitored
beat carries a bank other than that of the window's first beat. At the first
step of the window and at the first step after every bank change, the map
fields of the three slots in the beats are checked: any slot with valid clear
or another user sub-channel makes the result status MAP_MISMATCH, and the
integration goes on. Clearing ENABLED ends the window with status ABORTED. The
result block (section 3.5) is then written with AWID 2. When its write
response arrives, MON_STATUS takes the result status (BUS_ERROR on SLVERR or
DECERR), MON_BUSY clears and MON_DONE is raised. Reset abandons a mon without
a write.

cov names ``J`` consecutive slots, from the first slot ``s0`` to the last
slot ``s0 + J - 1``, a number of frames ``N`` and a 16-byte-aligned result
address. ``J`` must be 2 to 16 and the last slot at most 2,303 (575 in the
reduced configuration), and ``N`` must be 1 to 255. A last slot below the
first slot plus one, ``J`` above 16, a last slot past the highest slot,
``N = 0``, an unaligned address or a result block (``16 (1 + J (J + 1) / 2)``
bytes) that would cross a 4 kB boundary is BAD_FIELD, and a cov while
COV_BUSY is set is refused with COV_BUSY. An accepted cov writes status OK at
once and sets COV_BUSY. gdb_covar watches the same beats as gdb_mon, and the
window opens, holds frames and closes by the rules of mon above, with the
``J`` slots in place of the three monitored ones: it opens on beat 0 of step
0 of a frame ``f0`` after acceptance, holds frames ``f0`` to ``f0 + N - 1``,
closes after the last beat holding a named slot in step 255 of frame
``f0 + N - 1``, at the first beat of a frame outside the window, or when
samples reaches ``256 N``, and ends with ABORTED when ENABLED clears. Reset
abandons a cov without a write. mon and cov run independently, and their
slots may overlap.

The ``J`` samples of a step (``x_0`` at slot ``s0`` to ``x_{J-1}``) arrive
in the consecutive beats ``floor(s0 / 2)`` to ``floor((s0 + J - 1) / 2)``. A
step whose named beats have all arrived with one frame and step number is
integrated: for every pair ``a <= b`` its entry adds ``x_a conj(x_b)``:

* re += ``a.i b.i + a.q b.q``
* im += ``a.q b.i - a.i b.q``

in 64-bit two's complement, exact for every sample. The first integrated
step of a window sets the entries instead of adding to them. Samples counts
the integrated steps. An entry is updated for all of a step or not at all: a
step whose named beats have all arrived is integrated even when ENABLED
clears while its products run, and a step cut by the disable before its last
named beat is dropped. A window with no integrated step writes zero in every
entry. Degraded counts the beats holding a named slot with the degraded flag
(one per beat, also where it holds two named slots). Bank changed is set
when a beat holding a named slot carries a bank other than that of the
window's opening beat, and calibration set changed when such a beat carries
a cal bit other than that of the opening beat. At the first step of the
window and at the first step after every bank change, the map fields of the
``J`` slots are checked: a slot with valid clear, or with a user sub-channel
other than that of slot ``s0`` in the same step, makes the result status
MAP_MISMATCH, and the integration goes on.

When the window has ended and the last step's products are summed, the
result block (section 3.5) is written with AWID 3 as bursts of at most 16
beats. The ``J (J + 1) / 2`` entry beats go first, from the address after
the header, in bursts of 16 beats in entry order with the remainder in the
last. The header beat is written in a burst of its own at the result address
once every entry burst has had its write response, so that a status byte
other than zero in memory shows a complete block. The header is written also
when an entry burst has failed. When the header's write response arrives,
COV_STATUS takes the result status, or BUS_ERROR where any burst of the block
got SLVERR or DECERR, COV_BUSY clears and COV_DONE is raised. A refused cov
leaves COV_STATUS as it was.

In the mon and cov results ABORTED takes precedence over MAP_MISMATCH, and a
window that never opened reports first frame 0.

stats writes a snapshot of every counter to the result address with AWID 1.
An unaligned address or a block that would cross a 4 kB boundary is
BAD_FIELD. All counters are taken in one cycle. With the clear bit set, every
counter takes in that same cycle only the events of that cycle, so no event
is lost. The descriptor's status is
written after the block's write response: OK, or BUS_ERROR on SLVERR or
DECERR, in which case each counter gets its snapshot value added back
(saturating), as if no clear had happened.

Descriptors are fetched ahead of execution and status words are posted, but
execution, status write-back and RING_CONS keep ring order, and CMD_DONE and
CMD_ERROR follow the status write-back as before. Only descriptors between
RING_CONS and RING_PROD are fetched. When RING_PROD is moved back over
descriptors already fetched, those not yet executed are discarded and fetched
again once RING_PROD passes them.

3.5 Result blocks
-----------------

The blocks are little endian. The mon and stats blocks are each written as
one burst of 16-byte beats, and the cov block as several (section 3.4). The
mon result block is laid out as follows.

.. list-table:: mon result block (96 bytes)
   :header-rows: 1

   * - Bytes
     - Content
   * - 0
     - result status: OK, MAP_MISMATCH or ABORTED
   * - 1
     - [0] bank changed inside the window
   * - 4 to 5
     - first frame of the window (tag frame number)
   * - 8 to 11
     - samples integrated
   * - 12 to 15
     - degraded beats seen
   * - 16 to 31
     - power, unsigned, zero-extended
   * - 32 to 47
     - ew_re, two's complement, sign-extended
   * - 48 to 63
     - ew_im
   * - 64 to 79
     - ns_re
   * - 80 to 95
     - ns_im

The accumulated values hold at most 72 significant bits for every ``N`` up
to 65,535. The cov result block is laid out as follows, with entry ``k``
holding the pair ``(a, b)`` in row order (``a`` from 0 to ``J - 1``, ``b``
from ``a`` to ``J - 1``).

.. list-table:: cov result block (16 (1 + J (J + 1) / 2) bytes, at most 2,192)
   :header-rows: 1

   * - Bytes
     - Content
   * - 0
     - result status: OK, MAP_MISMATCH or ABORTED
   * - 1
     - [0] bank changed, [1] calibration set changed inside the window
   * - 2
     - ``J``
   * - 4 to 5
     - first slot
   * - 6 to 7
     - first frame of the window (tag frame number)
   * - 8 to 11
     - samples integrated
   * - 12 to 15
     - degraded beats seen
   * - ``16 (k + 1)`` to ``16 (k + 1) + 7``
     - re of entry ``k``, two's complement
   * - ``16 (k + 1) + 8`` to ``16 (k + 1) + 15``
     - im of entry ``k``, two's complement, zero where ``a = b``

Byte 3 of the cov header is zero. The stats result block is laid out as
follows.

.. list-table:: stats result block (192 bytes)
   :header-rows: 1

   * - Bytes
     - Content
   * - ``4i`` to ``4i + 3``
     - counter ``i`` of section 2.3, 0 to 47

4. Cascade tag
==============

The cascade TUSER is 40 bits, with the fields listed below.

.. list-table:: Cascade TUSER
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - frame
     - frame number, low 16 bits
   * - [23:16]
     - step
     - step number, 0 to 255
   * - [34:24]
     - beat
     - beat number, 0 to 1,151
   * - [35]
     - bank
     - weight and map bank used for the step
   * - [36]
     - swap
     - swap announcement
   * - [37]
     - swap_bank
     - bank announced by the swap flag
   * - [38]
     - degraded
     - the beat lacks an upstream contribution somewhere in the chain, or
       two tiles of the chain used different calibration sets
   * - [39]
     - cal
     - calibration set of the tile that sent the beat (section 2.5)

A step always carries 1,152 beats in slot order, active slots or not. In the
reduced configuration (datasheet section 8) a step carries 288 beats, TUSER
is 38 bits with the beat in [32:24] and bank, swap, swap_bank, degraded and
cal in bits 33 to 37, and the element ports have four lanes.

5. Step timing
==============

When every lane delivers a sample each ten cycles, the nominal cycle of beat
``n`` of a step is ``N + n``, where ``N`` is the cycle in which the last lane's
sample 127 of that step is accepted plus ``LatStepOut + p * HOP_LATENCY``
(``LatStepOut`` is 1,351 cycles, 379 in the reduced configuration, of which
``FdlyLat`` = 8 are the fine delay, and ``p`` is the position). A tile at position ``p``
therefore starts its beamformer ``p * HOP_LATENCY`` cycles later than the head
would. Either cascade stream may lead the other by up to 64 beats from
these nominal times. The skew FIFOs hold 80 beats to cover the FIFO latency
and lane jitter on top of that skew.

The beamformer sends the beats of a step in consecutive cycles. The following
table gives the cycles of a beat through the cascade unit for an enabled tile
whose lanes each send a sample every ten cycles and whose cascade output is
always ready. An upstream beat is taken in cycle ``u`` when TVALID and TREADY
are both high in that cycle, and a beat is decided in cycle ``d`` when the
cascade unit pairs it, sends it alone or discards it.

.. list-table:: Cascade beat timing
   :header-rows: 1

   * - Event
     - Cycle
   * - Local beat ``n`` leaves gdb_bfm and enters the local FIFO
     - ``N + n - 4``
   * - Local beat ``n`` first at the local FIFO head
     - ``N + n - 1``, or the cycle after the decision on the local beat
       before it, whichever is later
   * - Upstream beat first at the upstream FIFO head
     - ``u + 3``, or the cycle after the upstream beat before it leaves the
       upstream FIFO head, whichever is later
   * - Beat on the cascade output
     - ``d + 2``

A local beat and an upstream beat can therefore meet from cycle
``max(N + n - 1, u + 3)`` when neither FIFO holds an older beat. A local beat
that waits for nothing leaves the cascade output in cycle ``N + n + 1``, one
cycle after its nominal cycle, so on the head beat 0 of a step is on the
cascade output ``LatStepOut + 1`` cycles after sample 127. The decisions
themselves, the wait limit, the full local FIFO and the window of the upstream
absent rule are specified in the datasheet, section 3.5.

6. Internal interfaces
======================

Every unit interface is a valid-qualified stream of a gdb_pkg type with no
ready. The receiving unit takes every valid beat. The unit interfaces are
listed below.

.. list-table:: Unit interfaces
   :header-rows: 1

   * - From
     - To
     - Type
     - Rate and order
   * - gdb_ingress
     - gdb_pfb_a
     - ``gdb_vec_t``
     - one vector per at least 10 cycles, samples in order
   * - gdb_pfb_a
     - gdb_fft_a
     - ``gdb_lane4_t``
     - 1,024 consecutive cycles per step, element index 0 to 3 outer, branch
       ``r`` 0 to 255 inner, lane ``g`` holds element ``4g + elem``
   * - gdb_fft_a
     - gdb_fdly
     - ``gdb_lane4_t``
     - same order as the input, ``index`` is the output position ``i``, bin
       ``bitrev8(i)``, corrected
   * - gdb_fdly
     - gdb_ctrn
     - ``gdb_lane4_t``
     - every input beat ``FdlyLat`` (8) cycles later, same order, tag and
       index, data rotated
   * - gdb_cmd
     - gdb_ingress
     - ``gdb_cal_req_t``
     - one pulse per CAL_ADOPT write that is not refused as CAL_BUSY
   * - gdb_ingress
     - gdb_cmd, gdb_fdly
     - ``gdb_cal_evt_t``
     - outcome pulses, at most one per cycle, and the active set as a level.
       gdb_fdly copies the standby fine delays into the new set in the cycle
       of ``adopted``
   * - gdb_fdly
     - gdb_cmd
     - output valid and its tag's set bit, ``gdb_fdly_evt_t``
     - every output beat
   * - gdb_ctrn
     - gdb_bfm
     - ``gdb_ctrn_rdy_t`` pulse, ``gdb_ctrn_rd_t`` request, ``gdb_ctrn_data_t``
     - one pulse when a step's half is complete, read data ``CtrnRdLat``
       cycles after the request
   * - gdb_bfm
     - gdb_csc
     - ``gdb_beat_t``
     - 1,152 consecutive cycles per step, beat 0 to 1,151
   * - gdb_csc
     - gdb_sw
     - ``gdb_beat_t``
     - tail only, beats in order, one per cycle at most
   * - gdb_sw
     - gdb_fft_s
     - ``gdb_pair_t``
     - 1,024 consecutive cycles per step, ``index`` ``c``, bins
       ``bitrev10(c)`` and ``bitrev10(c) + 1024``, each as the switch rule
       below
   * - gdb_fft_s
     - gdb_pfb_s
     - ``gdb_pair_t``
     - 1,024 cycles per step, ``index`` ``n``, samples ``n`` and ``n + 1024``
   * - gdb_cmd
     - units
     - ``gdb_cfg_t``, ``gdb_tbl_wr_t``
     - configuration levels and one table write per cycle at most
   * - units
     - gdb_cmd
     - event structs, ``gdb_ded_log_t``
     - one increment set per cycle
   * - gdb_cmd
     - gdb_bfm
     - ``gdb_sched_t``
     - level, the armed commit, changes only at acceptance and outcome
   * - gdb_bfm
     - gdb_cmd
     - ``gdb_bfm_pos_t``, ``gdb_sched_evt_t``
     - position set in the cycle a step starts, outcome pulses in the cycle
       of the decision point
   * - gdb_csc
     - gdb_bfm
     - ``gdb_announce_t``
     - level, the latched announcement
   * - gdb_csc
     - gdb_mon
     - ``gdb_beat_t``
     - every beat that leaves the adder, in the cycle it leaves, except a
       cascade beat held across a disable
   * - gdb_cmd
     - gdb_mon
     - ``gdb_mon_cmd_t`` with a start pulse
     - one start per accepted mon, MON_BUSY set from the next cycle
   * - gdb_mon
     - gdb_cmd
     - ``gdb_mon_block_t`` with a write request, ``gdb_mon_stat_t``
     - block held until the write response pulse
   * - gdb_csc
     - gdb_covar
     - ``gdb_beat_t``
     - the beats that gdb_mon takes, in the same cycles
   * - gdb_cmd
     - gdb_covar
     - ``gdb_cov_cmd_t`` with a start pulse
     - one start per accepted cov, registered, so it arrives one cycle after
       the decode. A cov whose start arrives in the cycle ENABLED clears is
       armed without an abort. COV_BUSY is set from the next cycle
   * - gdb_covar
     - gdb_cmd
     - ``gdb_cov_wr_t``, ``gdb_cov_stat_t``, a done pulse
     - request and header held until the write done pulse from gdb_cmd, then
       the status and the done pulse that raises COV_DONE
   * - gdb_cmd
     - gdb_covar
     - write done pulse with an error flag
     - one pulse when the header's write response arrives, the flag set when
       any burst of the block got SLVERR or DECERR
   * - gdb_covar
     - gdb_cmd
     - ``gdb_cov_entry_t`` stream with valid and ready
     - the entry beats of the block in entry order, once per request, zero
       while samples is zero
   * - gdb_cmd
     - gdb_bfm
     - ``gdb_scrub_req_t``
     - one row read request per cycle at most, never more than
       ``ScrubQueueDepth`` unanswered, and the mark of a write-back on the
       table port in the same cycle
   * - gdb_bfm
     - gdb_cmd
     - ``gdb_scrub_rsp_t``
     - row data one cycle after the read, in request order, and the outcome
       of a write-back two cycles after it was on the table port

The switch rule fixes the value of every feeder bin of a step. Bin ``b`` of
a step carries the sample written to ``b`` in that step by a slot of the pipe
that the bin table of the step's bank names for ``b``. It reads zero when the
table entry is invalid, and also when no slot of that pipe wrote ``b`` in the
step, whatever the cause: a slot made inactive by a map word with a
double-bit error, a slot whose map no longer names ``b``, or a bin not written
since the reset or the enable. A bin never carries a sample of an earlier
step.

6.1 Table port
--------------

The table port of gdb_cmd writes the targets listed below.

.. list-table:: Table port targets
   :header-rows: 1

   * - Target
     - Address
     - Select
     - Data
   * - TblPfbA
     - coefficient index 0 to 3,071
     - unused
     - [17:0]
   * - TblPfbS
     - coefficient index 0 to 24,575
     - unused
     - [17:0]
   * - TblWgt
     - slot
     - element
     - [38:0] weight code word
   * - TblMap
     - slot
     - unused
     - [42:0] map code word
   * - TblBin
     - feeder bin
     - unused
     - [0] valid, [1] lane (owner slot parity)

With ``sweep`` set the write goes to word address ``addr`` (slot / 2) of every
weight RAM and every map RAM, in both banks and both pipes, with zero data.
The bin tables are cleared by reset.

The sources of the table port are served in the order sweep, fetch, exec and
scrubber, and the scrubber writes only in a cycle that no other source uses.
The chosen write is registered in gdb_cmd, so every unit takes it from a flop
one cycle after its source offered it. gdb_bfm registers a weight or map write
once more and writes the RAMs from that register, with one copy of the write
data per bank for the map RAMs and one per bank and pipe for the weight RAMs.
It drops a scrubber write-back that meets a beamformer read of its bank.
gdb_pfb_a registers a coefficient write once more at the unit before it
reaches the RAM. gdb_pfb_s registers it twice more, once at the unit and once
in a copy per coefficient RAM. Coefficients are loaded only while the datapath
is disabled (section 3.4), so these cycles are not seen at the ports.

7. Requests that meet
=====================

The outcome of each case in which two requests meet on one resource is given
below.

.. list-table:: Outcome where requests meet on one resource
   :header-rows: 1

   * - Case
     - Outcome
   * - Two pipes read one sub-channel in a cycle
     - both get the vector, from separate read copies
   * - A table write to the standby bank while the beamformer reads
     - no interaction, the banks are separate RAMs
   * - A map whose bin another slot owns
     - refused with BIN_OWNED, nothing is written
   * - A map of a slot to the bin it already owns
     - accepted, the bin stays claimed
   * - Register writes while the ring runs
     - take effect at once, except the standby calibration set (at its
       adoption), the FFT schedules (next step at the unit) and HOP_LATENCY
       (read by chain only)
   * - A CAL_ADOPT write that reaches the ingress in the cycle of a frame
       start
     - the frame start sees no pending adoption. A named frame equal to the
       frame that starts is then late
   * - A CAL_ADOPT write in the cycle ENABLED clears
     - judged as written while ENABLED is set, then cancelled if pending
   * - A CAL_ADOPT write one cycle after the ingress decided a pending
       adoption at a frame start or a disable
     - judged on the outcome of that decision. It is refused as CAL_BUSY
       after an adoption while ENABLED is set (IN_FLIGHT), and taken as a new
       request after LATE or CANCELLED, adopted at once after the disable
   * - An adoption and a write of the standby set in one cycle
     - the adoption copies the value before the write
   * - ENABLE set while a command accepted under the disabled rules runs
     - ENABLED rises when that command has finished
   * - A commit in the cycle of its late limit
     - late
   * - A commit and a decision point, disable or preset in one cycle
     - the decision point, disable or preset sees the commit not yet armed. A
       commit armed in the cycle ENABLED clears is cancelled in the next cycle
   * - A swap at a decision point and a frame start that takes FRAME_PRESET
       in one cycle
     - the swap stands and the commit completes as after any swap, because
       step 0 already reads the new bank
   * - A wload or map and the scrubber on one word
     - the scrubber's write-back of a word that a table write reached after
       the scrubber read it is dropped, and the word is visited again
   * - A scrubber write-back and a beamformer read of that bank
     - the write-back is dropped, and the word is visited again
   * - A scrubber write-back of a slot shadow word and a command write to
       that word
     - the write-back is dropped, and the word is visited again
   * - Status write-back, stats block, mon block and cov bursts on the AXI4
       write channels
     - the order between them is free, each burst is sent whole, and the
       other sources may be granted between two bursts of a cov block
   * - A cov and a mon on overlapping slots
     - each integrates its own slots, independently
   * - stats with clear and a counted event in one cycle
     - the event is counted after the clear
   * - A step anywhere in the analysis or synthesis chain when ENABLED clears
     - dropped by every unit at the end of that cycle, and the first step
       after the next enable starts at position 0 in every unit
   * - A beat leaving the adder in the cycle ENABLED clears
     - gdb_mon and gdb_covar take it before the abort
   * - A cascade output beat held across the disable and taken later
     - gdb_mon does not take it, also if the enable is set again first
   * - A mon or cov accepted in the cycle ENABLED clears, or while disabled
     - it is armed and waits for the next enable, without an abort
   * - CNT_CLEAR in the cycle of a counted event
     - the event is lost
   * - An interrupt cause set in the cycle that a write clears its bit in
       IRQ_STATUS
     - the cause stays set
