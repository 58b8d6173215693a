===================================
Kouvola-SCL Interface Specification
===================================

1 Design
========

Kouvola-SCL decodes 5G NR PDCCH candidates. The host places one 16-byte descriptor per blind
candidate in one of eight carrier rings in memory. The block fetches the descriptors over its AXI4
master, reads each candidate's soft bits from a slot buffer that the demapper fills over
AXI4-Stream, rate-recovers them, builds the polar code, decodes it with a CRC-aided list decoder
(L = 8 or L = 16, chosen per descriptor) and writes one 32-byte record per descriptor into a result
ring in memory. Candidates with the same CCE start, aggregation level, payload size and list size
share one decode. The block also decodes PBCH and polar-coded UCI of up to 1,706 bits (section 15).
The host programs the block through APB4 and is signalled by one level interrupt.

The decoder arithmetic is specified in the companion document *Kouvola-SCL Decoder Algorithm*.
This document covers everything seen at the ports and registers.

1.1 Build parameters
--------------------

The parameters of ``ksc_top`` are listed below. Every combination is a supported build, and the
BUILD register reports the build.

.. list-table:: Build parameters
   :header-rows: 1

   * - Parameter
     - Values
     - Default
     - Effect
   * - NUM_CORES
     - 1, 2
     - 2
     - Number of decoder cores
   * - PBCH_EN
     - 0, 1
     - 1
     - PBCH path present. Without it a PBCH descriptor retires as UNSUPPORTED
   * - GATE_EN
     - 0, 1
     - 1
     - Reliability gate present. Without it SLOT_CTRL.GATE_EN has no effect

Both list sizes are present in every build, and the LIST field of each descriptor selects one for
its decode (section 7.1). Every core holds 16 path slots and uses slots 0 to 7 at L = 8. At L = 16
the core runs each f and g step twice through the same eight-path PE array, once for each half of
the list, and takes three cycles per path split instead of two, so an L = 16 decode takes longer
than an L = 8 decode of the same code. The cycles per decode of both list sizes are given in the
Decoder Algorithm (sections 8 and 12.5). An L = 8 decode takes exactly as many cycles as in
release 1.1.

The block-level figures of L = 16 are listed below, each measured by the test named in the
README's measured results.

.. list-table:: L = 16 figures
   :header-rows: 1

   * - Quantity
     - Bound
   * - 384 DCI candidates of N = 512 on 8 carriers, every one at LIST 1, two cores, early
       termination off
     - Last record at most 150,000 cycles after the first descriptor fetch
   * - The same load on the one-core build
     - No bound. A core needs about 520 cycles per such decode at L = 16
   * - A UCI of A = 1,706 and E_UCI = 16,384 at LIST 1 on an otherwise idle block
     - Its payload slot's write and its record at most 10,000 cycles after its dispatch
   * - Block errors at each SNR point of the accuracy runs at LIST 1
     - At most 1.25 times those of a floating-point L = 16 list decoder on the same frames, plus 3

2 Ports
=======

All ports are synchronous to ``clk``. The port list of ``ksc_top`` is given below. AXI4 signals
not listed (AxLOCK, AxCACHE, AxPROT, AxQOS, AxREGION, AxUSER) are not present and are to be tied
by the integrator to their defaults (normal, non-secure, non-bufferable).

.. list-table:: Top-level ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk
     - in
     - 1
     - Core clock, 425 MHz in the reference flow
   * - rst_n
     - in
     - 1
     - Synchronous reset, active low
   * - irq
     - out
     - 1
     - Level interrupt
   * - apb_psel, apb_penable, apb_pwrite
     - in
     - 1
     - APB4 control
   * - apb_paddr
     - in
     - 12
     - Byte address
   * - apb_pwdata
     - in
     - 32
     - Write data
   * - apb_pstrb
     - in
     - 4
     - Write strobes (ignored, every write is a full word)
   * - apb_pprot
     - in
     - 3
     - Ignored
   * - apb_pready
     - out
     - 1
     - Always 1 outside reset
   * - apb_prdata
     - out
     - 32
     - Read data
   * - apb_pslverr
     - out
     - 1
     - Access to an unmapped or unaligned address (section 5.1)
   * - m_axi_arvalid, m_axi_arready
     - out, in
     - 1
     - Read address handshake
   * - m_axi_arid
     - out
     - 4
     - Ring index (carrier)
   * - m_axi_araddr
     - out
     - 40
     - Byte address, 16-byte aligned
   * - m_axi_arlen
     - out
     - 8
     - Beats minus one, 0 to 7
   * - m_axi_arsize, m_axi_arburst
     - out
     - 3, 2
     - Always 16 bytes (4) and INCR (1)
   * - m_axi_rvalid, m_axi_rready
     - in, out
     - 1
     - Read data handshake
   * - m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast
     - in
     - 4, 128, 2, 1
     - Read data
   * - m_axi_awvalid, m_axi_awready
     - out, in
     - 1
     - Write address handshake
   * - m_axi_awid
     - out
     - 4
     - Always 0
   * - m_axi_awaddr
     - out
     - 40
     - Record address, 32-byte aligned
   * - m_axi_awlen, m_axi_awsize, m_axi_awburst
     - out
     - 8, 3, 2
     - 1 (two beats) for a record and ceil(A / 128) - 1 for a UCI payload (section 15.5), 16 bytes
       and INCR
   * - m_axi_wvalid, m_axi_wready
     - out, in
     - 1
     - Write data handshake
   * - m_axi_wdata, m_axi_wstrb, m_axi_wlast
     - out
     - 128, 16, 1
     - Write data, strobes all ones
   * - m_axi_bvalid, m_axi_bready
     - in, out
     - 1
     - Write response handshake
   * - m_axi_bid, m_axi_bresp
     - in
     - 4, 2
     - Write response
   * - s_axis_tvalid, s_axis_tready
     - in, out
     - 1
     - Soft-bit stream handshake
   * - s_axis_tdata
     - in
     - 128
     - Sixteen 8-bit lanes
   * - s_axis_tkeep
     - in
     - 16
     - Ignored
   * - s_axis_tlast
     - in
     - 1
     - Last beat of a packet
   * - s_axis_tuser
     - in
     - 12
     - Carrier, slot number and first-beat flag

3 Clock, Reset and Enable
=========================

The block has one clock and one synchronous active-low reset. While ``rst_n`` is low and in the
cycle it rises, no port accepts a transfer: APB4 PREADY, AXI4 ARVALID, AWVALID, WVALID, RREADY,
BREADY and AXI4-Stream TREADY are low. Registers can be accessed from the first cycle after reset,
and the setup phase of the first transfer can be in the cycle in which ``rst_n`` rises.
The AXI4 interconnect and the demapper must be reset together with the block, as the AMBA
protocols require, because a response or beat that was in flight across the reset is not
recognised afterwards.

Reset clears every control state. Registers take their reset values. The rings' indices, the
candidate table, the slot contexts, the fill levels and the result ring's producer index, sequence
number and phase return to zero, and the stream waits for a first beat.

CTRL.ENABLE is 0 after reset. While it is 0 the block starts no decode and no descriptor fetch,
except the fetch of a ring with a pending abort up to its abort snapshot (section 8.4). After an
ENABLE write of 0 in access phase W, a fetch whose ARVALID rises in W + 1 can still be issued, and
no later one except for a pending abort. Fetches and decodes already started complete, and their
records are written. STATUS.IDLE is 1 when no AXI4 transaction is outstanding, no abort is requested
or pending, no decode or rate recovery runs and no record waits to be written. A STATUS read that
shows an abort pending therefore shows IDLE 0. To reset the block without resetting its bus
partners, software clears ENABLE, waits for IDLE and then resets the block.

4 Soft-Bit Stream
=================

4.1 Beat format
---------------

Each beat carries sixteen LLRs. Lane i is ``tdata[8i+7:8i]``, an 8-bit two's complement value that
is clamped to -31 .. +31 and stored as 6 bits. A positive LLR favours bit 0. TKEEP is ignored,
because every beat writes one whole buffer row. The TUSER fields are listed below.

.. list-table:: TUSER fields
   :header-rows: 1

   * - Bits
     - Field
   * - 2:0
     - Carrier
   * - 10:3
     - Slot number
   * - 11
     - First beat of a packet

4.2 Packets and regions
-----------------------

The demapper sends one packet per carrier and slot holding that carrier's PDCCH LLRs in CCE order
(108 LLRs per CCE), already descrambled. A slot context owns one soft-bit bank of 512 CCEs, and
carrier c uses the region set by REGION[c] at commit time. A region starts at row
27 x REGION.BASE (4 CCEs are exactly 27 rows of 16 LLRs) and holds REGION.SIZE CCEs, which is
ceil(108 x SIZE / 16) rows. The last row's lanes past the region's last LLR are padding. Software
must place regions so that they do not overlap and lie within 3,456 rows.

A packet whose first beat carries the slot number of an open context and a carrier whose region is
empty of data is written row by row from the region's first row. The region's fill level is the
number of rows written. A candidate is ready when the fill level covers its last LLR, that is when
it reaches floor((108 x (CCE + AL) - 1) / 16) + 1 rows.

4.3 Stream errors
-----------------

A packet starts with a first beat (TUSER[11] = 1) and ends with its TLAST beat or, without TLAST,
at the next first beat. Between packets the stream is idle. A packet that is dropped stays dropped
up to its end, so its remaining beats are discarded without a further error. After reset the
stream is inside a dropped packet. A stored packet whose context closes is dropped from the first
beat that finds the context closed. A dropped beat is counted in CNT_DROPPED. The cases below are
detected per packet.

.. list-table:: Stream cases
   :header-rows: 1

   * - Case
     - Action
   * - Beat without TUSER[11] inside a dropped packet (after reset, or after the beat that
       dropped the packet), up to and including the packet's TLAST
     - Dropped without an error
   * - Beat without TUSER[11] while the stream is idle, that is after the TLAST of a packet,
       stored or dropped
     - Dropped, ERR_STATUS.STREAM_DROP. The beat starts a dropped packet that ends at its own
       TLAST
   * - First beat with a slot number of no open context (see the context timing below), or for
       a region of size 0 or past the end of the bank
     - Packet dropped, ERR_STATUS.STREAM_DROP
   * - First beat for a region that already holds data, is complete or is truncated
     - Packet dropped, ERR_STATUS.STREAM_OVERRUN
   * - Region's last row written
     - Region complete from the cycle its last row is written (section 4.4), with or without TLAST
       on that beat
   * - Beat without TUSER[11] after the region's last row
     - Rest of the packet dropped, ERR_STATUS.STREAM_OVERRUN
   * - Beat of a stored packet whose context has closed (see the context timing below)
     - Rest of the packet dropped without an error
   * - TLAST before the region's last row
     - Region truncated, fill level frozen, ERR_STATUS.STREAM_TRUNC
   * - First beat while a packet is being stored and its region is not complete
     - Region of the old packet truncated, fill level frozen, ERR_STATUS.STREAM_TRUNC. The new
       first beat starts its own packet, which the rows above check
   * - First beat after the region's last row was written without TLAST
     - No error, the region stays complete. The new first beat starts its own packet, which the
       rows above check

A beat accepted in cycle t (TVALID and TREADY high) is matched against the slot contexts with the
cycles below. Let C be the APB access-phase cycle of the COMMIT write that opens context x, and k
the cycle in which x closes, so that SLOT_DONE[x] reads 1 from cycle k + 1. Context x takes the
beats accepted in cycles C + 1 to k - 2. The outcome for each beat is given in the table below.

.. list-table:: Context timing of a beat accepted in cycle t
   :header-rows: 1

   * - Beat
     - Cycle t
     - Outcome
   * - First beat with the slot number of context x
     - t <= C
     - No open context: packet dropped, ERR_STATUS.STREAM_DROP
   * - First beat with the slot number of context x
     - C + 1 <= t <= k - 2
     - Checked against the region of x by the rows above
   * - First beat with the slot number of context x
     - t >= k - 1
     - No open context: packet dropped, ERR_STATUS.STREAM_DROP
   * - Later beat of a packet stored in context x
     - t <= k - 2
     - Handled by the rows above
   * - Later beat of a packet stored in context x
     - t >= k - 1
     - Rest of the packet dropped without an error

A truncation takes effect together with the fill level. When the beat that truncates a region
(the early TLAST beat, or the first beat that ends a stored packet without TLAST) is accepted in
cycle t, the region reads as truncated from cycle t + 3, the cycle from which its last stored row
counts (section 4.4). A first beat truncates the old region only while that packet is still stored,
that is for t <= k - 2 where k is the close of the old packet's context. Section 8.6 gives how the
candidates of the region take the truncation.

4.4 Buffer sharing
------------------

Each bank is built from single-port RAM macros arranged in segments of 256 rows (segment s holds
rows 256s to 256s + 255), so a bank has 14 segments and the last one is half used. The stream and
the rate-recovery reader share the banks. A beat accepted in cycle t (TVALID and TREADY high) that
is stored is written to its row in cycle t + 3, and it counts in the fill level from cycle t + 3.
A read request of the reader conflicts in a cycle when the stream writes a row of the same bank
and segment in that cycle. A conflicting request is refused and waits, and every other request is
accepted. The write is never delayed. A read of a row in the cycle its write makes it count is
therefore refused, and a read of a counted row that is accepted returns the streamed data.

To bound the wait, a refused request takes TREADY low for one cycle, which leaves the bank write
three cycles later free for the read. The rule is given below for every refusal cycle r outside
reset.

* TREADY is low in cycle r + 1 if a request is refused in cycle r because of a conflict and this
  rule has not taken TREADY low in cycle r - 2, r - 1 or r.
* TREADY is high in every other cycle, except while ``rst_n`` is low and in the cycle it rises.

TREADY is driven from registers and ``rst_n`` only, so it never depends on TVALID or on a read
request of the same cycle. Seen at the ports, outside reset and the cycle ``rst_n`` rises, TREADY
can be low in cycle u only if a beat was accepted in cycle u - 4 and TREADY was high in cycles
u - 3, u - 2 and u - 1. The demapper follows the AXI4-Stream handshake. Once it raises TVALID,
TVALID, TDATA, TUSER and TLAST stay unchanged until the beat is accepted, and TVALID does not wait
for TREADY.

The rule gives the following guarantees, which hold for any TVALID pattern, including a demapper
that never pauses.

.. list-table:: Sharing guarantees
   :header-rows: 1

   * - Item
     - Guarantee
   * - Wait of a read request that is held until accepted
     - Accepted at the latest in the fifth cycle in which it is presented, counting from the
       cycle after the one in which ``rst_n`` rises (four cycles of wait)
   * - TREADY outside reset
     - Low in at most one cycle of any four consecutive cycles, and only after a refused read
   * - Stream throughput
     - At least three beats in any four consecutive cycles while TVALID stays high
   * - Rate-recovery reader while every request conflicts
     - At least one row every six cycles (one row every two cycles without a conflict)
   * - Stream while every request of the rate-recovery reader conflicts
     - Five beats in six cycles

The rate-recovery reader presents its next request two cycles after an acceptance, which gives the
figures of the last two rows. A reader that requests again in the cycle after an acceptance gets
one row every five cycles, and the stream then gets four beats in five. A stream that writes one
bank never delays the reading of the other bank, and a conflict lasts only while the stream and
the reader are in the same segment.

4.5 LLR scale
-------------

The demapper must deliver each soft bit as round(4 r / a), clamped to -31 .. +31, where r is the
received value of the BPSK symbol after matched filtering and a is the received amplitude of a
transmitted symbol. One unit of received amplitude is therefore 4 LLR units. The decoder's
fixed-point ranges were sized for this scale. At 8 units per amplitude a large share of the soft
bits clip at the low Es/N0 of the repetition codes (about 35% at the AL16, A = 12 point of the
table below), and the decoder then fails about 1.4 times as many frames as a floating-point
decoder on the same soft bits. At 4 units the loss is small. At 6 units and at 3 units it is
larger, as the measurement below shows.

The accuracy of a configuration (aggregation level and payload size A) is stated at its 1% point,
the Es/N0 per BPSK symbol at which a floating-point CRC-aided SCL decoder with L = 8 and min-sum
updates fails 1% of frames. That point is found by bracketing the Es/N0 in steps of 1 dB and
fitting log BLER over five points 0.25 dB apart, with 3,000 frames each. The figures of this
section were measured at the points of the frame sets (Stimulus description, section 4), which
are listed below. From AL1 to AL8 they lie at the 1% points. At AL16 they lie above them, because
the floating-point decoder fails only 0.5% of the frames there (table of block errors below).
AL1 cannot carry A = 99 or 140.

.. list-table:: Es/N0 of the frame-set points in dB
   :header-rows: 1

   * - AL
     - A = 12
     - 24
     - 40
     - 57
     - 70
     - 99
     - 140
   * - 1
     - -3.3
     - -1.6
     - 0.2
     - 1.7
     - 3.3
     - none
     - none
   * - 2
     - -6.6
     - -5.3
     - -3.8
     - -2.6
     - -1.8
     - -0.3
     - 1.8
   * - 4
     - -9.7
     - -8.5
     - -7.4
     - -6.3
     - -5.5
     - -4.2
     - -2.7
   * - 8
     - -12.7
     - -11.4
     - -10.3
     - -9.2
     - -8.6
     - -7.4
     - -5.9
   * - 16
     - -15.3
     - -14.2
     - -13.1
     - -12.1
     - -11.5
     - -10.4
     - -8.9

The block errors at these points, measured on the model of the fixed-point decoder with the
de-repetition scale of the Decoder Algorithm (section 10.1) and on the floating-point decoder with
the same soft bits at 4 units per amplitude, are listed below (600 frames per configuration of the
payload sizes 12, 24, 40, 57, 70, 99 and 140 where K <= E, measured by ``make operating-points`` as
the stimulus description, section 7, gives). The limit is the accuracy bound that the decoder must
meet, 1.25 times the floating-point errors plus 3, rounded down.

.. list-table:: Block errors at the frame-set points, 4 LLR units per amplitude
   :header-rows: 1

   * - AL
     - Frames
     - Fixed-point decoder
     - Floating-point decoder
     - Limit
   * - 1
     - 3,000
     - 33
     - 34
     - 45
   * - 2
     - 4,200
     - 46
     - 45
     - 59
   * - 4
     - 4,200
     - 51
     - 51
     - 66
   * - 8
     - 4,200
     - 36
     - 37
     - 49
   * - 16
     - 4,200
     - 23
     - 21
     - 29

Without the de-repetition scale the fixed-point decoder failed 56 of the AL16 frames, and the
other aggregation levels do not use it.

On the 2,000 frames of each accuracy set (AL4 with A up to 70, AL8 and AL16, at 0.5 dB below, at
and 0.5 dB above the frame-set points), the fixed-point decoder fails 84, 24 and 3 frames at 4
units per amplitude, where the floating-point decoder fails 82, 23 and 3. At the frame-set points
the fixed-point decoder fails 40 of these frames at 8 units, 26 at 6 units and 27 at 3 units,
where the floating-point decoder fails 28, 22 and 25 (``make operating-points``).

5 Registers
===========

5.1 Access
----------

Registers are 32 bits wide at word-aligned byte addresses. Every access, RING_PROD writes
included, completes without wait states: PREADY is high in the first cycle of the access phase, so
a transfer takes exactly two cycles. A read returns the register value of the setup-phase cycle,
and a write takes effect at the end of the access-phase cycle, so a read in the next transfer
already shows it. The abort pending flags of STATUS are the exception, because they are set from
the second cycle after the ABORT write's access phase (section 8.6).
An access to an unmapped or unaligned address returns PSLVERR with read data 0 and has no effect. Writes to
read-only fields are ignored. Reserved bits read 0. Access types are RW (read and write), RO (read
only), WO (write only, reads 0) and W1C (write 1 to clear). Each event that sets a W1C bit has an
event cycle E, given with the bit (sections 5.3, 6, 7.2, 8.4 and 11). The bit reads 1 from cycle E + 1.
A W1C write whose access phase is in cycle W clears the events with E <= W - 1, and an event with
E = W leaves the bit set.

5.2 Global registers
--------------------

The global registers are listed below. The release fields of ID read 1 and 2 in release 1.2.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4B534C12
     - [31:8] block identifier 0x4B534C, [7:4] major release, [3:0] minor release
   * - 0x004
     - BUILD
     - RO
     - build
     - [1:0] NUM_CORES, [4] PBCH_EN, [5] GATE_EN
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ENABLE
   * - 0x00C
     - STATUS
     - RO
     - 1
     - [0] IDLE, [1] RES_FULL, [3:2] context open, [15:8] abort pending per carrier.
       RES_FULL is 1 while the result ring has no free entry, (n - RES_CONS) mod 2^16 >=
       2^RES_SIZE, where n is the index of the next record (section 9.2)
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [0] RESULT, [1] SLOT_DONE, [2] ABORT_DONE, [3] ERROR
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS
   * - 0x018
     - ERR_STATUS
     - W1C
     - 0
     - See section 5.3
   * - 0x01C
     - ERR_ADDR_LO
     - RO
     - 0
     - Address bits 31:0 of the last failed record or payload write
   * - 0x020
     - ERR_ADDR_HI
     - RO
     - 0
     - [7:0] address bits 39:32 of the last failed record or payload write
   * - 0x024
     - CARRIER_CAP
     - RW
     - 8
     - [3:0] table entries per carrier, 1 to 8. Other values are ignored
   * - 0x028
     - ABORT
     - WO
     - 0
     - [7:0] writing 1 aborts carrier c (section 8.4)
   * - 0x02C
     - SLOT_DONE
     - W1C
     - 0
     - [1:0] context x has closed
   * - 0x030
     - ABORT_DONE
     - W1C
     - 0
     - [7:0] abort of carrier c has completed
   * - 0x034
     - PROD_OVF
     - W1C
     - 0
     - [7:0] a RING_PROD write of ring c was ignored

5.3 Error status
----------------

Each ERR_STATUS bit is set by the event below and held until cleared. A bit that becomes set sets
IRQ_STATUS.ERROR.

.. list-table:: ERR_STATUS bits
   :header-rows: 1

   * - Bit
     - Name
     - Event
     - Event cycle E
   * - 0
     - REC_WRITE
     - A record write or a UCI payload write returned SLVERR or DECERR
     - b + 1, b the cycle of its B handshake
   * - 1
     - COMMIT_REJECT
     - COMMIT found no free context, or an open context with the same slot number
     - Access phase of the COMMIT write
   * - 2
     - PROD_OVERFLOW
     - A RING_PROD write was ignored
     - Access phase of the RING_PROD write
   * - 3
     - STREAM_DROP
     - A packet for no open context, or for a region of size 0 or past the end of the bank, was
       dropped, or a beat without TUSER[11] came while the stream was idle (section 4.3)
     - t + 3, t the handshake of the beat that section 4.3 names for the case
   * - 4
     - STREAM_OVERRUN
     - Beats past a region's end, or a second packet for a region
     - t + 3, as for STREAM_DROP
   * - 5
     - STREAM_TRUNC
     - A packet ended before its region was full
     - t + 3, t the handshake of the beat that truncates the region
   * - 6
     - DESC_BUS
     - A descriptor read returned SLVERR or DECERR
     - R + 2, R the cycle of the R handshake
   * - 7
     - DESC_INVALID
     - A descriptor retired as BAD_DESCRIPTOR, STALE_SLOT or UNSUPPORTED
     - R + 3, R the cycle of the R handshake
   * - 8
     - SIZE_IGNORED
     - A RING_SIZE write was ignored (section 5.5)
     - Access phase of the RING_SIZE write

A bit reads 1 from cycle E + 1, and a W1C write of ERR_STATUS follows the rule of section 5.1. An
event seen at the ports up to three cycles before the access phase of a W1C write can therefore
leave its bit set, for example a dropped beat accepted in cycle W - 3. IRQ_STATUS.ERROR is set in
cycle E when the bit reads 0 in cycle E or is cleared by a write in cycle E, and an event whose bit
is already set and not being cleared does not set it. ERR_ADDR_LO and ERR_ADDR_HI take the address
of a failed record write, or the start address of a failed payload write, in cycle b + 1 and show
it from b + 2.

5.4 Result ring registers
-------------------------

The result ring is described by the registers below. RES_SIZE can be written only while
CTRL.ENABLE is 0, and a write of 0 to 12 resets RES_PROD, RES_CONS, the sequence number and the
phase. Other values are ignored. Size 0 disables the ring, and the writer then takes no record
until a nonzero size is written. The result writer does not depend on ENABLE, so records of
decodes that were started are always written. Software changes RES_SIZE only while STATUS.IDLE is
1, because a record that is outstanding across the write completes at its old address.

.. list-table:: Result ring registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x040
     - RES_BASE_LO
     - RW
     - 0
     - [31:5] base address bits 31:5, 32-byte aligned
   * - 0x044
     - RES_BASE_HI
     - RW
     - 0
     - [7:0] base address bits 39:32
   * - 0x048
     - RES_SIZE
     - RW
     - 0
     - [3:0] log2 of the number of entries, 1 to 12. 0 disables the ring
   * - 0x04C
     - RES_PROD
     - RO
     - 0
     - [15:0] free-running producer index
   * - 0x050
     - RES_CONS
     - RW
     - 0
     - [15:0] free-running consumer index, written by the host
   * - 0x054
     - COAL_COUNT
     - RW
     - 1
     - [7:0] records per RESULT interrupt. 0 acts as 1
   * - 0x058
     - COAL_TIMER
     - RW
     - 0
     - [23:0] cycles from the first unsignalled record to a RESULT interrupt. 0 disables
   * - 0x05C
     - PAY_BASE_LO
     - RW
     - 0
     - [31:8] payload slot base address bits 31:8, 256-byte aligned. Bits 7:0 read 0
   * - 0x060
     - PAY_BASE_HI
     - RW
     - 0
     - [7:0] payload slot base address bits 39:32

PAY_BASE is the base of the UCI payload slots (section 15.5), one slot of 256 bytes per result ring
entry. A payload burst takes PAY_BASE and RES_SIZE as they were in the cycle before its AWVALID
rises, so a write whose access phase is in cycle W reaches the bursts whose AWVALID rises in cycle
W + 2 or later (section 15.7).

5.5 Descriptor ring registers
-----------------------------

Ring c (c = 0 to 7) has the registers below at offset 0x100 + 0x20 x c. A RING_SIZE write of 0 to
12 sets the size and resets both indices of the ring at the end of its access phase. It is taken
only while CTRL.ENABLE is 0, no abort of the ring is pending (section 8.4) and no read burst of
the ring is outstanding, from the cycle ARVALID rises to its last beat. Other writes are ignored and
leave RING_SIZE, RING_PROD and RING_CONS unchanged, and every ignored RING_SIZE write sets
ERR_STATUS.SIZE_IGNORED (section 5.3). A burst can still be outstanding after ENABLE is cleared
(section 3), so software writes RING_SIZE once STATUS.IDLE has read 1 after clearing ENABLE. A ring
of size 0 is not fetched and has no room for descriptors (section 7.2).

.. list-table:: Descriptor ring registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - RING_BASE_LO
     - RW
     - 0
     - [31:4] base address bits 31:4, 16-byte aligned
   * - +0x04
     - RING_BASE_HI
     - RW
     - 0
     - [7:0] base address bits 39:32
   * - +0x08
     - RING_SIZE
     - RW
     - 0
     - [3:0] log2 of the number of entries, 1 to 12. 0 disables the ring
   * - +0x0C
     - RING_PROD
     - RW
     - 0
     - [15:0] free-running producer index, written by the host
   * - +0x10
     - RING_CONS
     - RO
     - 0
     - [15:0] free-running consumer index

5.6 Slot configuration registers
--------------------------------

The slot configuration is a shadow set. Writes change only the shadow copy, which COMMIT copies
into a free slot context. An open context never changes.

.. list-table:: Slot configuration registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x200
     - SLOT_NUM
     - RW
     - 0
     - [7:0] slot number
   * - 0x204
     - SLOT_CTRL
     - RW
     - 3
     - [0] ET_EN early termination, [1] GATE_EN reliability gate
   * - 0x214
     - COMMIT
     - WO
     - 0
     - [0] writing 1 commits the shadow set
   * - 0x218
     - CTX_STATUS
     - RO
     - 0
     - [1:0] context open, [15:8] slot number of context 0, [23:16] of context 1
   * - 0x240 + 4c
     - REGION[c]
     - RW
     - 0
     - [6:0] base in units of 4 CCEs, [25:16] size in CCEs, 0 to 512
   * - 0x260 + 4c
     - DEADLINE[c]
     - RW
     - 0
     - [23:0] cycles from commit to carrier c's deadline
   * - 0x280 + 4i
     - RNTI[i]
     - RW
     - 0
     - [15:0] RNTI of table entry i, i = 0 to 15
   * - 0x2C0 + 8a
     - GATE_AL_LO[a]
     - RW
     - section 13.1
     - [15:0] BASE, [31:16] SLOPE
   * - 0x2C4 + 8a
     - GATE_AL_HI[a]
     - RW
     - section 13.1
     - [15:0] CURVE, [24:16] ORIGIN

GATE_AL[a] holds the gate settings of the decodes at AL = 2^a, a = 0 to 4. Section 13.1 gives
the fields and their reset values, and the bits above them read 0. The offsets 0x208 to 0x210
are reserved and answer PSLVERR.

5.7 Counters
------------

The counters below are 32 bits, wrap, and are cleared by any write. After a clearing write a
counter holds exactly the events from the cycle after its access phase on, so an event in the
cycle of the clearing write is not counted. The events of CNT_DESC, CNT_RECORD and CNT_DROPPED are
seen at the ports. The event of a descriptor beat is the cycle of its R handshake, that of a record
write the cycle of its B handshake (section 11.1), and that of a dropped stream beat the cycle of
its handshake (TVALID and TREADY high). A read whose setup phase is in cycle n shows the descriptor
beats up to cycle n - 3, the record writes up to n - 2 and the dropped beats up to n - 4.

.. list-table:: Counters
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x300
     - CNT_DESC
     - Descriptor beats returned, BUS_ERROR included
   * - 0x304
     - CNT_DECODE
     - Groups taken by a core, a cancelled group that the core drops without decoding included. Each
       UCI segment taken by a core counts once
   * - 0x308
     - CNT_RECORD
     - Records whose write completed with OKAY
   * - 0x30C
     - CNT_DCI
     - Records with DCI_FOUND handed to the writer
   * - 0x310
     - CNT_EARLY
     - Decodes ended by early termination (Decoder Algorithm, section 7.4), PBCH decodes and
       decodes whose paths all fail at the last node among them
   * - 0x314
     - CNT_GATE
     - Decodes ended by the gate
   * - 0x318
     - CNT_ERRCODE
     - Records with an error code (section 10) handed to the writer. A PAY_ERROR record is not
       counted, because its code is set by the writer after the hand-off
   * - 0x31C
     - CNT_DROPPED
     - Stream beats dropped

6 Slot Contexts
===============

The block has two slot contexts. Context x owns soft-bit bank x. A COMMIT write takes the lowest
free context, copies the shadow set into it (slot number, SLOT_CTRL, gate settings, regions,
deadlines and RNTI table), clears the bank's fill levels and the context's expired flags, starts
the context's cycle timer at zero and opens it. A COMMIT is rejected with ERR_STATUS.COMMIT_REJECT
when both contexts are open or an open context has the same slot number.

When the timer of a context reaches DEADLINE[c], carrier c of that context expires (section 8.3).
A context closes when all eight of its carriers have expired and none of its candidates is in the
candidate table. Closing sets SLOT_DONE[x] and IRQ_STATUS.SLOT_DONE. A context that closes in the
same cycle as a COMMIT write is not yet free for that COMMIT.

Let C be the access phase of the COMMIT write that opened x and T the latest of the cycles
C + 2 + DEADLINE[c]. Context x closes in cycle k = n + 1, where n is the first cycle from T + 2 on
that no descriptor holds. A descriptor whose data returns in cycle R holds cycle R + 1 when it
carries the slot number of x, whatever the outcome of its checks. A descriptor that is checked
against x (section 8.6) also holds every cycle up to H + 1, where H is the cycle in which its
record is handed to the result writer. A context that no descriptor reaches therefore closes in
cycle C + 5 + max DEADLINE[c]. The hand-off is not seen at the ports, so a testbench takes k from
the registers or the interrupt, as the table below gives.

.. list-table:: Close of context x in cycle k
   :header-rows: 1

   * - Item
     - Cycle
   * - Event cycle E of SLOT_DONE[x] and IRQ_STATUS.SLOT_DONE (section 5.1)
     - k, so both read 1 from k + 1
   * - ``irq`` high, when IRQ_ENABLE.SLOT_DONE is 1
     - From k + 1
   * - Context open in STATUS and CTX_STATUS
     - From C + 1 to k
   * - COMMIT write that sees x open (same slot number, or no free context)
     - Access phase from C + 1 to k
   * - Bank x free for a COMMIT write
     - Access phase from k + 1

7 Descriptors and Rings
=======================

7.1 Descriptor format
---------------------

A descriptor is 16 bytes, one AXI beat, with byte 0 in bits 7:0. Reserved bits are ignored. The
fields are listed below.

.. list-table:: Descriptor fields
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 31:0
     - CAND_ID
     - Candidate identifier, returned in the record
   * - 39:32
     - SLOT
     - Slot number
   * - 42:40
     - CARRIER
     - Carrier, must equal the ring index
   * - 45:44
     - TYPE
     - 0 DCI, 1 PBCH, 2 UCI, 3 invalid
   * - 47:46
     - LIST
     - List size of the decode: 0 is L = 8, 1 is L = 16, 2 and 3 are invalid
   * - 55:48
     - A
     - DCI payload size, 12 to 140
   * - 58:56
     - AL
     - log2 of the aggregation level, 0 to 4
   * - 72:64
     - CCE
     - First CCE within the carrier region (PBCH: offset in units of 108 LLRs)
   * - 95:80
     - RNTI_MASK
     - RNTI table entries to check, not 0
   * - 105:96
     - CELL_ID
     - PBCH physical cell identity
   * - 109:108
     - LMAX
     - PBCH L_max: 0 is 4, 1 is 8, 2 is 64

A UCI descriptor (TYPE 2) has CAND_ID, SLOT, CARRIER, TYPE and LIST as above and the fields below
in place of A, AL, CCE and RNTI_MASK. LIST selects the list size of both segments of a two-segment
UCI. CELL_ID, LMAX and the other bits that no UCI field names are ignored.

.. list-table:: UCI descriptor fields
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 58:48
     - UCI_A
     - Payload size A, 12 to 1,706
   * - 75:64
     - ROW
     - Offset of the first LLR within the carrier region, in rows of 16 LLRs
   * - 94:80
     - E_UCI
     - Rate-matching output length E_UCI in LLRs

7.2 Ring protocol
-----------------

Each ring has 2^RING_SIZE entries of 16 bytes from its base address. Indices are free-running 16-bit
counters, and an index i refers to entry i mod 2^RING_SIZE. The host writes descriptors at the
producer index and then advances RING_PROD. Entries from RING_CONS up to RING_PROD belong to the
block. The host may overwrite an entry only once RING_CONS has passed it.

A RING_PROD write is accepted only if (new - old) mod 2^16 is at most
C - ((old - RING_CONS) mod 2^16), which forbids both overfilling and moving backwards.
Otherwise it is ignored and PROD_OVF[c] and ERR_STATUS.PROD_OVERFLOW are set, with the write's
access phase as their event cycle (section 5.1). The capacity C is
2^RING_SIZE, and 0 for a ring of size 0, which is never fetched. A write to a ring of size 0 is
therefore accepted only if it leaves RING_PROD unchanged, and an abort of such a ring completes
without a fetch.

The block fetches rings round robin over the rings with work, in bursts of up to 8 descriptors that
cross neither the ring's end nor a 4 KB boundary, with ARID equal to the ring index and at most 4
bursts outstanding. Table space is reserved when a burst is issued, and a ring is not fetched while
its carrier's table entries plus its reserved entries would exceed CARRIER_CAP. Because 8 carriers
times the cap of 8 equals the table size of 64, every carrier always finds room for its own
descriptors, however long other carriers' candidates wait.

The rule is applied in the cycle before the burst's ARVALID rises, with the CARRIER_CAP value of
that cycle. Each descriptor of the ring's earlier bursts counts from the decision cycle of its
burst until the end of the cycle in which its record is handed to the result writer, whether or
not it entered the table.

RING_CONS advances by one when each descriptor's read data has returned, never when the read is
issued. A descriptor whose R handshake is in cycle R counts in RING_CONS from cycle R + 1. Read data
of different rings may return in any order and interleaved beat by beat, because each ring keeps its
own indices. The beats of one ring's bursts return in order, as AXI4 requires for one ID. A read
beat that returns SLVERR or DECERR retires its descriptor as BUS_ERROR, sets ERR_STATUS.DESC_BUS and
the ring continues with the next entry.

7.3 Descriptor checks
---------------------

A returned descriptor is checked in the order of the table below. The first rule that applies
decides its outcome, and a descriptor that passes every rule is accepted into the candidate table.

.. list-table:: Descriptor checks
   :header-rows: 1

   * - Order
     - Condition
     - Outcome
   * - 1
     - Read response SLVERR or DECERR
     - BUS_ERROR
   * - 2
     - Carrier abort pending and the index is below the abort snapshot
     - ABORTED
   * - 3
     - TYPE invalid, LIST 2 or 3, or CARRIER differs from the ring. For DCI also A outside 12 .. 140, AL
       above 4, RNTI_MASK zero or A + 24 > 108 x 2^AL. For PBCH also LMAX = 3. For UCI also
       UCI_A outside 12 .. 1,706, E_r > 8,192 or K + n_PC > E_r (section 15.1)
     - BAD_DESCRIPTOR
   * - 4
     - TYPE is PBCH and the build has no PBCH path
     - UNSUPPORTED
   * - 5
     - SLOT matches no open context
     - STALE_SLOT
   * - 6
     - CCE + 2^AL (PBCH: CCE + 8) exceeds the carrier's region size in that context. For UCI,
       16 x ROW + E_UCI exceeds 108 x the region size
     - BAD_DESCRIPTOR
   * - 7
     - Carrier expired in that context
     - UNDERRUN if the region does not cover the candidate, else DEADLINE
   * - 8
     - Region truncated and the fill level does not cover the candidate
     - TRUNCATED

8 Candidate Table and Scheduling
================================

8.1 Groups
----------

The table holds 64 accepted candidates. A new DCI candidate is compared with every entry on
context, carrier, CCE, AL, A, LIST and type. A match with a group that has not been dispatched and
is not cancelled joins that group, and its RNTI mask is ORed into the group's decode mask.
Membership closes at dispatch, and a later match starts a new group. PBCH and UCI candidates are
never merged. A group is decoded once at its LIST and every member retires with its own record
(Decoder Algorithm, section 7.5). Candidates that differ only in LIST are decoded separately, so a
member's result never depends on the list size of another descriptor.

8.2 Dispatch
------------

A group is ready when its region's fill level covers its last LLR. Ready groups are dispatched
oldest first, by the arrival of their first member, to a core whose input buffer is free. Rate
recovery is shared by the cores and code construction runs beside it.

Rate recovery reads the soft bits of one job at a time, one row of 16 LLRs every second cycle, and
writes the job's channel rows of 8 LLRs to its core, one per cycle, once the job's last soft bit is
in. It reads one job while it writes the channel rows of a job for the other core. A DCI or PBCH
job that rate recovery takes in cycle a, with no other job in rate recovery, writes its last
channel row in cycle a + ceil((E + l) / 8) + N / 8 + 10. E and N are those of the Decoder
Algorithm, section 9, and l = (108 x CCE) mod 16 is the lane of the job's first LLR. Each cycle in
which a read request waits for the stream (section 4.4) adds one cycle. A job is taken in the
second cycle after its dispatch at the earliest. Rate recovery holds two jobs, so the next job can
be taken from cycle a + 2 ceil((E + l) / 16) + 3, once the job ahead of the one taken in cycle a
has left. An AL16 job (E = 1,728, N = 512) therefore takes 290 to 292 cycles, also behind another
AL16 job, and jobs that alternate between two cores can be taken every 219 to 221 cycles.

A region that becomes truncated before covering a waiting group retires that group's members as
TRUNCATED. The members of a group stop waiting in the same cycle, so a candidate that joins a
group in the cycle its region becomes truncated also retires as TRUNCATED, and no member ever waits
without its group's first member.

8.3 Deadlines
-------------

When carrier c of context x expires, its expired flag stays set until the context closes, and every
table entry of that context and carrier is cancelled. A member that has not been dispatched retires
as UNDERRUN if its region did not cover it in the cycle before the expiry and as DEADLINE otherwise
(section 8.6 gives the cycle for a descriptor that returns close to the expiry).
A dispatched member retires as DEADLINE. Its decode is dropped or stopped within the core's cancel
latency (Decoder Algorithm, section 8), and a finished result that has not been handed to the result
writer is replaced. Rate recovery stops the job of a cancelled group. It presents no new soft-bit
read and writes one row of zeros marked as the last to the group's core, which then drops the group
without decoding. The row is written within 16 cycles of the later of the cancel and the taking of
the job. It does not wait for the reads, the coded-bit deinterleaver or the drain of another job,
and it can come between two rows of a job for the other core. Rate recovery never holds two jobs
for one core, because a group is dispatched only to a core whose input buffer is free (section
8.2). The rows already read are discarded, and the buffer is released after the buffers taken
before it. A
dispatched group that is cancelled before rate recovery has taken its job is taken without a
buffer, so it does not wait for the reads of the job ahead, and gets the same row. Code
construction stops the tables of a cancelled group and writes one last word within 8 cycles of the
later of the cancel and the taking of the job, so the core can drop the group. A candidate that
has passed the descriptor checks but is not yet in the table when the expiry or an abort occurs is
cancelled as a table entry. A descriptor that arrives later for an expired context
and carrier retires at once by the same rule.

8.4 Host abort
--------------

Writing 1 to ABORT[c] snapshots RING_PROD of ring c and sets the carrier's abort pending flag.
Every table entry of carrier c, in any context, is cancelled and retires as ABORTED. Descriptors of
ring c that are in flight on AXI or below the snapshot retire as ABORTED when their data returns.
The abort completes, setting ABORT_DONE[c] and IRQ_STATUS.ABORT_DONE and clearing the pending flag,
once RING_CONS has reached the snapshot, no read for ring c is outstanding and every cancelled
entry of carrier c has been handed to the result writer. A cancelled group takes no new members, so
a descriptor posted after the abort never joins a group that will not be decoded. An ABORT write
for a carrier whose abort is pending is ignored. An abort does not expire the carrier in any
context.

An abort completes whatever the value of ENABLE. While the abort of ring c is pending and ENABLE is
0, ring c is fetched by the rules of section 7.2, with every burst also ending at the snapshot, and
the descriptors retire as ABORTED by the descriptor checks without a decode. No other ring is
fetched and no group is dispatched while ENABLE is 0. A RING_SIZE write to ring c is ignored from
the cycle after the ABORT write until the abort completes, so a pending abort never applies its old
snapshot to a reset ring.

The pending flag clears in cycle max(Q + 2, A + 6) at the latest and never before A + 6, and
ABORT_DONE[c] reads 1 from the next cycle. A is the access phase of the ABORT write, and Q is the
first cycle from A + 2 on in which RING_CONS has reached the snapshot, no read of ring c is
outstanding (from the cycle ARVALID rises to its last beat) and every descriptor of ring c that has
returned has been handed to the result writer. The abort can complete earlier, because entries of
carrier c that it did not cancel do not hold it.

The cycle X in which the flag clears (STATUS shows it clear from X) is the event cycle E of
ABORT_DONE[c] and IRQ_STATUS.ABORT_DONE (section 5.1), so both read 1 from X + 1, ``irq`` is high
from X + 1 when IRQ_ENABLE.ABORT_DONE is 1, and a W1C write whose access phase is in X leaves the
bit set. The flag clears in exactly X = A + 6 when, in cycle A, RING_CONS equals RING_PROD, no read
of ring c is outstanding and the record write of every descriptor of ring c that has returned has
completed (B handshake), and RING_PROD of ring c is not written before X.

While ENABLE is 0 from the ABORT write on, the descriptors of ring c below the snapshot retire by
the descriptor checks, and Q comes at the latest in the cycle after the later of two cycles. The
first is the 68th cycle in which the result writer is ready (section 8.5) from cycle R + 5 on,
where R is the first cycle from A + 2 on in which RING_CONS has reached the snapshot and no read
of ring c is outstanding. The second is the 300th such cycle from A + 1 on, which is the cancel
bound of section 8.5 and covers the groups of carrier c that were dispatched before ENABLE fell.

8.5 Retirement
--------------

Every accepted descriptor retires exactly once, when its record is handed to the result writer.
A cancel event that acts before the hand-off cycle decides the record's code, and the first cancel
reason (deadline or abort) is the one reported, as section 8.6 gives to the cycle. Codes decided by
the descriptor checks of section 7.3 are final and are not replaced by a cancel. An entry that can
retire (its code is decided or its group's result is available) is handed off within 68 cycles in
which the writer is ready, a UCI that section 15.3 holds back included. The result writer is
ready in a cycle in which RES_SIZE is not 0 and no RES_SIZE write was taken in the cycle before,
RES_FULL is 0, and fewer than four records handed to it wait for their B handshake. A table entry
is freed only by its hand-off.

Records take their producer indices in hand-off order (section 9.2). Of the entries that can
retire, the one whose descriptor arrived first is handed off first, unless section 15.3 holds it
back. The members of one group are therefore handed off in arrival order. The order between the
two cores' results is free.

An entry that a deadline or an abort cancels is handed off within 300 cycles in which the result
writer is ready, whatever the cores are decoding. The count starts in the cycle after the ABORT
write (A + 1) or in the expiry event's cycle (T + 1, section 8.6) and includes the hand-off cycle. A
core drops a cancelled group from its input buffer without waiting for its running decode (Decoder
Algorithm, section 8), so a cancel never waits for the decode of another group.

The figure covers the longest of the cases below, where the group of the entry stands when the
cancel acts. Each case ends with the hand-off of its members within 68 cycles once they can retire.
A UCI held back by section 15.3 waits only for records that can already retire when the cancel
acts, so the figure covers that wait, whether the UCI is the cancelled entry or a core's previous
result.

.. list-table:: Cancel to hand-off
   :header-rows: 1

   * - Group at the cancel
     - Cycles until its members can retire
     - Total
   * - Waiting, not dispatched
     - 0
     - 68
   * - Dispatched, its job or its input buffer not yet complete
     - Up to 170 until the buffer is complete, then 3 until the drop. Code construction takes one
       job at a time, so the job can wait until the job ahead has written its last code-table
       word, at most 151 cycles after that job was taken (a UCI segment at N = 1,024, 79 for DCI
       and PBCH), and is then taken within 2 cycles. Its own tables and its last row then follow
       within 8 and 16 cycles of the later of the cancel and its taking (section 8.3)
     - 241
   * - Complete in the core's input buffer
     - 3 until the drop
     - 71
   * - Decoding
     - Up to 68 for the release of the core's previous result, then 32 until the decode ends
     - 168
   * - Finished, its result not yet handed off
     - 0, the result is replaced
     - 68

A group whose cancel acts in its start cycle or in the cycle before is started and then stopped,
and follows the Decoding row (section 12). A descriptor that returns after the cancel has its
code decided by the descriptor checks and is handed off within 68 cycles from its return.

8.6 Event timing
----------------

An abort and an expiry each act in one cycle, the event cycle V. Every stage that holds a
candidate of the carrier (and, for an expiry, of the context) takes the event at the clock edge
that ends cycle V. The event cycles and the cycle from which a stream beat counts are given in the
table below, with the cycle of the request's handshake at the ports.

.. list-table:: Event cycles
   :header-rows: 1

   * - Request
     - Handshake cycle
     - Effect
   * - ABORT write that sets the pending flag of ring c
     - A, the APB access phase (PSEL, PENABLE and PREADY high)
     - Abort event of carrier c in cycle A + 2, pending flag set from A + 2
   * - COMMIT write that opens context x
     - C, the APB access phase
     - Timer of context x reads 0 in cycle C + 2 and j in cycle C + 2 + j
   * - Timer of context x reaches DEADLINE[c]
     - T = C + 2 + DEADLINE[c]
     - Expiry event of carrier c of context x in cycle T + 1, expired flag set from T + 2
   * - Stream beat that is stored
     - t, TVALID and TREADY high
     - Counts in the fill level from cycle t + 3 (section 4.4)
   * - Stream beat that truncates a region (section 4.3)
     - t, TVALID and TREADY high
     - Region truncated from cycle t + 3. A waiting candidate of the region takes the truncation
       at the edge that ends cycle t + 4
   * - Descriptor read data
     - R, RVALID and RREADY high
     - Descriptor checks see the pending flags of cycle R + 1 and the contexts x with
       C + 1 <= R <= k - 2 (below), and the expired flags, the fill levels and the truncated
       regions of cycle R + 2

The rules below follow from these cycles and apply to every candidate, whatever stage holds it.

* A descriptor whose data arrives in cycle R is cancelled by an event in cycle V >= R + 2. An
  event in cycle V <= R + 1 is applied by the descriptor checks instead, which retire an index
  below the snapshot as ABORTED and a candidate of an expired carrier as UNDERRUN or DEADLINE, in
  the order of section 7.3.
* The first event that cancels a candidate decides its code, and a later event does not change
  it. An abort and an expiry of the candidate's carrier in the same cycle give ABORTED. So an
  expiry in cycle V followed by an abort in cycle V + 1 gives DEADLINE or UNDERRUN, and an abort
  in cycle V followed by an expiry in cycle V + 1 gives ABORTED.
* A candidate that has not been dispatched and is cancelled by an expiry in cycle V retires as
  UNDERRUN if the fill level of its region does not cover it in cycle max(V - 1, R + 2), and as
  DEADLINE otherwise. For a candidate in the table, a beat that completes its coverage counts when
  it is accepted in cycle V - 4 or earlier.
* An event in cycle V changes the records handed to the result writer in cycle V + 1 or later.
  A record handed off in cycle V keeps its code.
* A descriptor whose data arrives in cycle R is checked against context x when
  C + 1 <= R <= k - 2, where C is the access phase of the COMMIT write that opened x and k the
  cycle in which x closes (section 6). A descriptor that lies in this window of no context with
  its slot number retires as STALE_SLOT, unless an earlier check decides it. These are the cycles
  of a first stream beat in section 4.3.
* A truncation by a beat accepted in cycle t is applied by the descriptor checks (check 8 of
  section 7.3) to a descriptor with R >= t + 1, whose code is then final. So an abort or expiry in
  cycle V <= R + 1 decides the code of such a descriptor by the earlier checks, and a later event
  leaves it TRUNCATED.
* A candidate with R <= t that the region does not cover retires as TRUNCATED at the edge that
  ends cycle t + 4, unless an abort or an expiry of its carrier in cycle V <= t + 4 cancels it
  first. An event in cycle t + 4 wins over the truncation, and an event in cycle t + 5 or later
  leaves the code TRUNCATED. A candidate that the region covers is not affected.

9 Records and Result Ring
=========================

9.1 Record format
-----------------

A record is 32 bytes, written as one burst of two beats. Beat 0 holds bytes 0 to 15. The fields
are listed below, and the bits that no field names (62 and 127, and 126:124 except in a UCI
record) are written as 0.

.. list-table:: Record fields
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 31:0
     - CAND_ID
     - From the descriptor
   * - 47:32
     - SEQ
     - Producer index at which the record is written
   * - 52:48
     - CODE
     - Result code, section 10
   * - 55:53
     - CARRIER
     - Ring index
   * - 59:56
     - RNTI_IDX
     - RNTI table entry of a DCI_FOUND, else 0
   * - 61:60
     - LIST
     - LIST of the descriptor as read, which for a decoded record is the list size of its decode.
       0 for BUS_ERROR
   * - 63
     - PHASE
     - 1 on the first lap of the ring, flipped on every lap
   * - 79:64
     - RING_IDX
     - Index of the descriptor in its ring
   * - 87:80
     - SLOT
     - From the descriptor
   * - 95:88
     - A
     - From the descriptor, 32 for MIB_FOUND. UCI_A bits 7:0 for a UCI
   * - 111:96
     - METRIC
     - Absolute path metric of a DCI_FOUND or MIB_FOUND, else 0
   * - 123:112
     - PAYLOAD_HI
     - Payload bits a_128 .. a_139
   * - 126:124
     - A_HI
     - UCI_A bits 10:8 of a UCI record, else 0
   * - 255:128
     - PAYLOAD
     - Payload bits a_0 .. a_127, a_i in bit 128 + i. Bits past A are 0

Only DCI_FOUND and MIB_FOUND records carry payload and metric, and UCI records as section 15.4
gives. Records whose code comes from the
descriptor checks or a cancel carry CAND_ID, CARRIER, RING_IDX and the fields of the descriptor as
read (a BUS_ERROR record carries CAND_ID 0, SLOT 0, A 0, A_HI 0 and LIST 0, because the data is
not valid).

9.2 Ring protocol
-----------------

The result ring has 2^RES_SIZE entries of 32 bytes. The record with producer index p is written at
base + 32 x (p mod 2^RES_SIZE) with SEQ = p and PHASE = 1 - ((p >> RES_SIZE) mod 2). The block
writes only while (p - RES_CONS) mod 2^16 < 2^RES_SIZE, so a full ring stalls the writer, which
stalls retirement and, through the table, dispatch. Up to 4 record writes are outstanding. The
AWVALID of a DCI or PBCH record rises in the cycle after the later of its hand-off and the AW
handshake of the record before it. RES_PROD advances in order when each write response returns,
whether OKAY or not. A write whose B handshake (BVALID and BREADY high) is in cycle b is counted in
RES_PROD from cycle b + 1. A failed write sets ERR_STATUS.REC_WRITE and ERR_ADDR and the record is
lost. A UCI payload burst counts as one of the 4 outstanding writes and is written before its record
(section 15.5).

A RES_SIZE write that is taken in access-phase cycle W starts a new ring. No record is handed to
the writer in cycle W + 1, and the records handed to it from cycle W + 2 on are numbered from 0 in
the new ring. RES_PROD reads 0 from cycle W + 1. A record handed to the writer in cycle W or earlier
whose write completes in cycle W + 1 or later is written at its old address. Its completion does not
advance RES_PROD and does not count towards a RESULT interrupt (section 11.1). It is still counted
in CNT_RECORD when its response is OKAY, and it sets ERR_STATUS.REC_WRITE and ERR_ADDR when not.
Software avoids such writes by changing RES_SIZE only while STATUS.IDLE is 1 (section 5.4).

The host reads entries from its consumer index up to RES_PROD. It must accept the entry at index p
only if the entry's SEQ equals p mod 2^16, and should also check PHASE. A failed write leaves
the previous content of the entry, whose SEQ is p - k x 2^RES_SIZE for some k >= 1, so the host
detects the lost record even after several failed writes to the same entry (PHASE alone repeats
every second lap). The host then advances RES_CONS.

10 Result Codes
===============

The result codes are listed below. Codes 0x08 to 0x0F and 0x12 are error codes.

.. list-table:: Result codes
   :header-rows: 1

   * - Code
     - Name
     - Produced when
   * - 0x01
     - DCI_FOUND
     - A surviving path passes the CRC for an RNTI in the member's mask
   * - 0x02
     - NO_DCI
     - The decode completed without such a path
   * - 0x03
     - CRC_EARLY_STOP
     - Early termination: every path failed the distributed CRC check
   * - 0x04
     - GATE_REJECT
     - The reliability gate ended the decode
   * - 0x05
     - MIB_FOUND
     - PBCH decode passed its CRC
   * - 0x06
     - MIB_CRC_FAIL
     - PBCH decode failed its CRC
   * - 0x08
     - DEADLINE
     - Cancelled by its carrier's deadline with its soft bits present
   * - 0x09
     - UNDERRUN
     - Cancelled by its carrier's deadline while its soft bits were incomplete
   * - 0x0A
     - ABORTED
     - Cancelled by a host abort
   * - 0x0B
     - TRUNCATED
     - Its LLRs lie beyond a truncated region
   * - 0x0C
     - BUS_ERROR
     - Its descriptor read returned SLVERR or DECERR
   * - 0x0D
     - BAD_DESCRIPTOR
     - A descriptor check of section 7.3 failed
   * - 0x0E
     - STALE_SLOT
     - Its slot number matches no open context
   * - 0x0F
     - UNSUPPORTED
     - PBCH descriptor in a build without the PBCH path
   * - 0x10
     - UCI_FOUND
     - Every segment of a UCI passed its CRC
   * - 0x11
     - UCI_CRC_FAIL
     - A segment of a UCI failed its CRC
   * - 0x12
     - PAY_ERROR
     - The payload write of a UCI_FOUND record returned SLVERR or DECERR (section 15.6)

11 Interrupt
============

The interrupt output is high while any bit of IRQ_STATUS AND IRQ_ENABLE is 1. The events that set
IRQ_STATUS bits are listed below.

.. list-table:: Interrupt sources
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - RESULT
     - COAL_COUNT record writes have completed (with any response) since the last RESULT event,
       or COAL_TIMER cycles have passed since the first completion after it (section 11.1)
   * - 1
     - SLOT_DONE
     - A slot context closes
   * - 2
     - ABORT_DONE
     - A carrier abort completes
   * - 3
     - ERROR
     - An ERR_STATUS bit becomes set

SLOT_DONE, ABORT_DONE and ERROR are set in the event cycles E of sections 6, 8.4 and 5.3. Each
reads 1 from cycle E + 1, ``irq`` is high from E + 1 when the bit is enabled, and a W1C write of
IRQ_STATUS follows the rule of section 5.1. Section 11.1 gives the cycles of RESULT.

11.1 Result coalescing
----------------------

A record write completes in the cycle of its B handshake, whatever its response. The writer counts
the completions since the last RESULT event. A RESULT event in cycle f sets IRQ_STATUS.RESULT, which
reads 1 from cycle f + 2, and ``irq`` is high from cycle f + 2 when IRQ_ENABLE.RESULT is 1. For the
rule of section 5.1 the event cycle of IRQ_STATUS.RESULT is E = f + 1. With
COAL_COUNT 1, a write that completes in cycle b therefore shows in IRQ_STATUS and on ``irq`` from
cycle b + 2, one cycle after RES_PROD counts it (section 9.2).

The event occurs in the first cycle f in which one of the conditions below holds. Each uses the
COAL_COUNT and COAL_TIMER values of cycle f, and a write of either takes effect at the end of its
access phase.

* Count: the completions in cycles up to and including f since the last event number at least
  COAL_COUNT, or at least 1 when COAL_COUNT is 0.
* Timer: COAL_TIMER is not 0, and f - b >= COAL_TIMER, where b is the cycle of the first completion
  since the last event. The difference f - b stops at 2^24 - 1.

An event covers every completion up to and including its own cycle. A completion in the cycle of a
timer event therefore does not count towards the next event, and count and timer start again with
the first completion after f. The effect of a register write on a waiting event is listed below.

.. list-table:: Coalescing register writes (access phase in cycle W)
   :header-rows: 1

   * - Write
     - Effect
   * - COAL_COUNT written with a value at or below the completions counted up to cycle W + 1
     - Event in cycle W + 1
   * - COAL_COUNT raised
     - The completions already counted stay counted, and the event waits for the new count
   * - COAL_TIMER written with a nonzero value of at most W + 1 - b
     - Event in cycle W + 1
   * - COAL_TIMER written 0
     - The timer stops, and the waiting completions are signalled by the count. A later nonzero
       value applies the timer rule to the same b
   * - RES_SIZE, taken (section 5.4)
     - An event in cycle W or earlier is raised as usual. The completions up to cycle W + 1 that
       it does not cover are discarded, and no event occurs in cycle W + 1. From cycle W + 2 the
       count and the timer take only completions of records handed to the writer after the write
       (section 9.2)

12 Concurrent Requests
======================

The outcome wherever two requests meet on one address or resource is given below.

.. list-table:: Concurrent requests
   :header-rows: 1

   * - Requests
     - Outcome
   * - Host writes a ring entry while the block reads it
     - Not allowed. The host owns only entries below RING_CONS, which covers entries whose read
       has been issued but has not returned
   * - Two candidates with the same key, the first not yet dispatched
     - One decode, two records
   * - The same candidate under two descriptors, the first already dispatched
     - Two decodes
   * - Deadline and abort on one entry
     - The first event to act wins. In the same cycle the abort wins (section 8.6)
   * - CARRIER_CAP write (access phase W) and a burst of a ring near its cap
     - A burst whose ARVALID rises in cycle W + 1 or earlier was checked against the old value,
       and one whose ARVALID rises from W + 2 against the new value (section 7.2). Bursts
       already issued are not recalled, so a lowered value can leave a carrier above it until
       its records are handed off
   * - Record hand-off of a ring's descriptor and a burst decision of that ring in one cycle
     - The handed-off descriptor still counts in that cycle, so its entry can be taken by a
       burst whose ARVALID rises two cycles after the hand-off at the earliest (section 7.2)
   * - Cancel event and hand-off of a finished result in the same cycle
     - The record keeps its result. The event changes records handed off from the next cycle
       (section 8.6)
   * - Stream write and rate-recovery read of one segment of a bank
     - The stream writes, and the read waits for at most four cycles with TREADY low for one
       cycle (section 4.4). A read of another segment or bank is accepted
   * - COMMIT write and a first beat of the committed slot number in its access-phase cycle
     - The beat finds no open context, and its packet is dropped with ERR_STATUS.STREAM_DROP. A
       first beat accepted in the next cycle is checked against the new context (section 4.3)
   * - Context close in cycle k and beats of its slot number accepted in cycle k - 1 or k
     - Treated as after the close: a first beat is dropped with ERR_STATUS.STREAM_DROP, and a
       later beat of a stored packet is dropped without an error (section 4.3)
   * - Two cores finish in the same cycle
     - Core 0's result is retired first
   * - Truncation of a region and an abort or expiry that cancels a waiting candidate of it
     - The first to act decides the code. A truncation by a beat accepted in cycle t acts at the
       end of cycle t + 4, and an event in that cycle wins (section 8.6)
   * - Event that sets a W1C bit or counts in a counter, and a write that clears it
     - A W1C bit stays set when its event cycle E is the access phase of the write or later
       (section 5.1). A counter takes the events from the cycle after the access phase (section
       5.7)
   * - Cancel event in the cycle in which a core starts the cancelled group, or in the cycle
       before
     - The decode starts and is stopped as a running decode, which reports the cancel (Decoder
       Algorithm, section 8). The core samples the cancel of its next group one cycle late, so a
       cancel in the cycle before the start does not drop the group. Its hand-off follows the
       Decoding row of section 8.5
   * - COMMIT and context close in the same cycle
     - The closing context is not free for this COMMIT
   * - RES_CONS write and a full-ring check in the same cycle
     - The check uses the new value from the next cycle
   * - RNTI or region writes while contexts are open
     - Affect only the shadow set and the next COMMIT
   * - RING_SIZE write while a read burst of the ring is outstanding
     - Ignored, and the ring keeps its size and indices, so the burst's descriptors are counted in
       the old ring. ERR_STATUS.SIZE_IGNORED is set. Software writes RING_SIZE once STATUS.IDLE
       has read 1 after clearing ENABLE (section 5.5)
   * - RING_BASE or RES_BASE write while the block runs
     - Taken at once. Bursts issued and records handed to the writer before the write use the old
       base. Software changes a base only while STATUS.IDLE is 1
   * - PAY_BASE write (access phase W) and a payload burst
     - A burst whose AWVALID rises in cycle W + 1 or earlier uses the old base, and one whose
       AWVALID rises in W + 2 or later the new base (section 15.7)
   * - Segment 1 of a UCI and an older ready group, both waiting for the input buffer of the core
       that decoded segment 0
     - Segment 1 takes the buffer first, so no other decode comes between the two segments
       (section 15.3)
   * - Cancel event after segment 0 of a UCI has finished, before the hand-off
     - One record with the cancel code, and no payload is written (section 15.7)
   * - RES_CONS write behind the records read or past RES_PROD
     - Taken as written. The writer counts (p - RES_CONS) mod 2^16 as the ring's fill, so it sees
       less room, and a value past RES_PROD stalls it until a value in range is written
   * - RES_SIZE write while a record is outstanding
     - The record is written at its old address, and its completion neither advances RES_PROD
       nor counts towards RESULT (section 9.2). Software avoids the case (section 5.4)
   * - Record write completion and a RESULT timer event in the same cycle
     - The event covers the completion, which does not count towards the next event (section
       11.1)
   * - COAL_COUNT or COAL_TIMER write while completions wait for RESULT
     - The new value applies from the next cycle and can raise RESULT in that cycle (section 11.1)
   * - RES_SIZE write and a RESULT event due in the next cycle
     - The event is discarded with the completions it would cover (section 11.1)
   * - Context timers while CTRL.ENABLE is 0
     - The timers run and carriers expire whatever ENABLE is. A timer stops at 2^24 - 1, which
       every DEADLINE value reaches
   * - DEADLINE[c] of 0
     - Carrier c expires in the first cycles after the COMMIT, so its descriptors retire as
       UNDERRUN or DEADLINE

13 Reliability Gate
===================

The gate ends a DCI decode early when the best path's metric exceeds a threshold that is fixed for
the decode, or when no live path can pass its CRC any more. The threshold is the channel reliability of the candidate times the share of it that a
received codeword of this code is expected to stay below. That share grows with the number of
frozen positions that carry channel energy, and the growth differs between aggregation levels, so
each aggregation level has its own settings. The gate is present when GATE_EN is 1 and acts on a
decode when SLOT_CTRL.GATE_EN of the candidate's slot context is 1. PBCH decodes are never gated.

13.1 Settings
-------------

Register GATE_AL[a] holds the settings of aggregation level 2^a, a = 0 to 4. The decode uses the
settings of its candidates' aggregation level, taken from the slot context when the decode starts.
The fields are listed below, with bits counted over the 64-bit register (word 0 holds bits 31:0,
word 1 bits 63:32). Bits 63:57 read as 0 and ignore writes.

.. list-table:: GATE_AL[a] fields
   :header-rows: 1

   * - Bits
     - Field
     - Unit
     - Meaning
   * - 15:0
     - BASE
     - 2^-16 M
     - Threshold at D = 0
   * - 31:16
     - SLOPE
     - 2^-24 M
     - Threshold added per unit of D
   * - 47:32
     - CURVE
     - 2^-30 M
     - Threshold added per unit of D^2
   * - 56:48
     - ORIGIN
     - positions
     - Value of min(N, E) - K at which D starts

The reset values are listed below. They were tuned with ``make gate-eval`` on frames of their own
seeds at 4 LLR units per amplitude (section 4.5 and Stimulus, section 3), so that the gate
rejects none of 1,000 correctly decoded DCIs of each code (AL and A) at its frame-set point, with
Q at least 1% above what each of them needs. The noise of the tuning is Gaussian with a deviation
of 0.5 to 4.2 amplitudes, which spans the noise of every frame-set point. The reset values end
most such noise at AL4 to AL16 but only part of it at AL1 and AL2, where few frozen positions
carry channel energy. All-zero soft bits give M = 0 and B = 0 and are never ended, and saturated
soft bits of random sign are mostly not ended at AL8.

.. list-table:: GATE_AL[a] reset values
   :header-rows: 1

   * - a
     - AL
     - BASE
     - SLOPE
     - CURVE
     - ORIGIN
   * - 0
     - 1
     - 1113
     - 768
     - 33792
     - 8
   * - 1
     - 2
     - 1632
     - 2048
     - 12288
     - 48
   * - 2
     - 4
     - 6287
     - 512
     - 8192
     - 232
   * - 3
     - 8
     - 8388
     - 1024
     - 9216
     - 328
   * - 4
     - 16
     - 8080
     - 1024
     - 7168
     - 312

13.2 Threshold
--------------

The channel reliability M is the sum of abs(y) over the N channel LLRs y that rate recovery writes
for the decode (Decoder Algorithm, section 10), where a value of magnitude 127 counts as 0.
Magnitude 127 marks a shortened position, because a de-repeated value never exceeds 62 (Decoder
Algorithm, section 10.1). M is therefore below 2^16.

The code enters through R = min(N, E) - K, where E = 108 x 2^a is the candidate's rate-matching
output length. R counts the frozen positions that are neither punctured nor shortened, which are
the frozen positions whose leaves carry channel energy. With the settings of the decode,

.. code-block:: text

   D = max(R - ORIGIN, 0)
   Q = 16384 x BASE + 64 x SLOPE x D + CURVE x D^2
   T = floor(Q x M / 2^30)

in exact integer arithmetic. Q is below 2^35 and T below 2^21. T is computed once per decode.

For example, the AL4 candidate with A = 40 has K = 64, E = 432 and N = 512, so R = 368. With the
AL4 reset values (BASE = 6,287, SLOPE = 512, CURVE = 8,192, ORIGIN = 232), D = 136 and
Q = 103,006,208 + 4,456,448 + 151,519,232 = 258,981,888. For M = 5,000,
Q x M = 1,294,909,440,000 and T = 1,205.

13.3 Checks
-----------

A node boundary follows every node operation of the walk (rate-0, rate-1, repetition and SPC
nodes, single leaves included, Decoder Algorithm section 4), once the node's last split and
rebasing are done. The last node of the walk also ends at a boundary. Every boundary of a gated
decode is checked. With B the best path's absolute metric at the boundary (the offset of Decoder
Algorithm, section 5.4), a check fails when B > T, which is B x 2^30 > Q x M. In the example of
section 13.2, B = 1,205 passes and B = 1,206 fails. A check also fails when every live path has
failed its CRC (Decoder Algorithm, section 7.3), whatever B. The first failed check ends the
decode. Every member of the group then retires as GATE_REJECT, and CNT_GATE counts the decode once.

B never falls along the walk and a failed path stays failed, so the decode fails at the first
boundary where B exceeds T or the last live path has failed. A decode that fails only at its last
boundary also retires as GATE_REJECT, although it was not ended early.

The metric term depends on M and on the settings. The CRC term is the event that early
termination uses, so with both enabled it never decides a result, and with early termination
disabled it ends the decodes that could only end as NO_DCI. On the noise of the evaluation set
(``make gate-eval``) the metric term alone ends 60% of the candidates before the last leaf.

With early termination enabled, the first boundary at which either event occurs ends the decode,
and early termination wins a tie. When every path has failed at a boundary whose check also
fails, the result is CRC_EARLY_STOP. A cancel takes precedence over both (section 8.5).

14 PBCH
=======

A PBCH descriptor decodes the 864 LLRs from the given offset with K = 56 (A = 32), no CRC prefix and
no RNTI mask. The decoded payload a'_0 .. a'_31 is the word that entered CRC attachment, that is
after the payload interleaving of 3GPP TS 38.212 section 7.1.1 and the scrambling of section 7.1.2.
A decode that passes its CRC retires as MIB_FOUND, and its record carries the payload descrambled
and deinterleaved. A decode that fails its CRC, including one ended by early termination, retires
as MIB_CRC_FAIL without payload. PBCH decodes are never gated.

14.1 Descrambling
-----------------

The scrambling sequence is that of 3GPP TS 38.212 section 7.1.2 with c_init = CELL_ID. The value v
is taken from a'_G(7) and a'_G(8), the third and second LSBs of the SFN, which are not scrambled.
LMAX selects M and the unscrambled positions of that section: 0 and 1 select L_max = 4 and 8, and
2 selects L_max = 64. The reserved value 3 fails the descriptor checks. The descrambler is a pipeline
with a fixed latency of two clock cycles that accepts one payload per cycle.

14.2 Record payload
-------------------

The record's PAYLOAD field holds the 32 bits in the input order of 3GPP TS 38.212 section 7.1.1,
bit i in record bit 128 + i, as listed below. PAYLOAD bits 32 and up and PAYLOAD_HI are 0.

.. list-table:: PBCH record payload
   :header-rows: 1

   * - Record bits
     - Payload bits
     - Content
   * - 128
     - 0
     - First bit of the BCH transport block (message type of BCCH-BCH-Message)
   * - 134:129
     - 6:1
     - SFN bits 9 to 4, bit 9 in record bit 129 (systemFrameNumber of the MIB)
   * - 151:135
     - 23:7
     - Remaining MIB fields in MIB order, first bit in record bit 135
   * - 155:152
     - 27:24
     - SFN bits 3 to 0, bit 3 in record bit 152
   * - 156
     - 28
     - Half-frame bit
   * - 159:157
     - 31:29
     - LMAX 2: SSB index bits 5, 4 and 3, bit 5 in record bit 157. LMAX 0 and 1: k_SSB bit 4
       in record bit 157, then two reserved bits

15 UCI
======

A UCI descriptor (TYPE 2) decodes E_UCI LLRs of a carrier region into a payload of A = 12 to 1,706
bits, coded as in 3GPP TS 38.212 section 6.3.1 with n_max = 10, I_IL = 0 and I_BIL = 1. A payload
of 360 bits or more can be split into two segments, each with its own CRC and its own decode, and
the block joins them into one record. The record holds the first 140 payload bits. A longer
payload is also written into a payload slot in memory before its record. Code construction, the
parity-check bits and the decode of a segment are specified in the Decoder Algorithm.

15.1 Segmentation
-----------------

The segment count and the code parameters of a segment follow 3GPP TS 38.212 sections 6.3.1.2.1,
6.3.1.4 and 6.3.1.5 and are listed below, with A = UCI_A and r = 0 .. C - 1.

.. list-table:: UCI segment parameters
   :header-rows: 1

   * - Quantity
     - Value
   * - C, number of segments
     - 2 when A >= 1,013, or A >= 360 and E_UCI >= 1,088. Else 1
   * - A', padded payload size
     - C x ceil(A / C)
   * - a, payload bits per segment
     - A' / C
   * - L, CRC bits per segment
     - 6 (CRC6) when A <= 19, else 11 (CRC11)
   * - n_PC, parity-check bits
     - 3 when A <= 19, else 0
   * - n_PC^wm, parity-check bits at the minimum row weight
     - 1 when A <= 19 and E_r - K + 3 > 192, else 0
   * - K, segment code size
     - a + L
   * - E_r, LLRs per segment
     - floor(E_UCI / C)
   * - First LLR of segment r
     - 16 x ROW + r x E_r within the carrier region

Segment r carries the bits a'_(r a) .. a'_(r a + a - 1) of the padded payload a'. When C = 2 and A
is odd, a'_0 = 0 is a filler bit and a'_(i+1) = a_i. Otherwise a' equals the payload. The first
LLR of segment 1 need not lie on a row boundary. When C = 2 and E_UCI is odd, the UCI's last LLR
belongs to no segment and is ignored.

The descriptor checks of section 7.3 retire a UCI as BAD_DESCRIPTOR when A lies outside 12 to
1,706, when E_r exceeds 8,192, when K + n_PC exceeds E_r or when 16 x ROW + E_UCI exceeds the
region's 108 x REGION.SIZE LLRs. The standard does not state the rule K + n_PC <= E_r. It is
needed because a code with fewer unfrozen positions than K + n_PC after puncturing or shortening
cannot be built. For A = 12 to 19 the rule rejects E_UCI = A + 8 and accepts E_UCI = A + 9.

15.2 Soft bits and readiness
----------------------------

The LLRs of a UCI are the E_UCI values from LLR 16 x ROW of its carrier region, in the order of
the stream. The UCI's last LLR is LLR 16 x ROW + E_UCI - 1, and the UCI is ready when the fill
level reaches floor((16 x ROW + E_UCI - 1) / 16) + 1 rows. Wherever sections 7.3, 8.2, 8.3 and 8.6
say that a region covers a candidate, a UCI needs that its last LLR is covered, whether or not a
segment uses that LLR. A UCI retires as TRUNCATED when a truncation freezes its region below that
row, and an expiry retires it as UNDERRUN or DEADLINE by the same rule. SLOT, STALE_SLOT and the
host abort apply as to a DCI. UCI is present in every build.

15.3 Scheduling
---------------

A UCI entry is a group of one member. It never joins a group, and no later descriptor joins it.
Its C segments are decoded one after the other on one core, segment 0 first, and no other decode
runs on that core between them. The reliability gate and early termination do not act on a UCI
decode, whatever SLOT_CTRL holds. A UCI retires exactly once, with one record, in the hand-off of
section 8.5, which follows the result of its last segment.

The result writer pairs the payload streams of a core (Decoder Algorithm, section 11.8) with that
core's UCI records in hand-off order, so these records are handed off in the order of their
streams. A two-segment UCI whose segment 0 was decoded to the end, and any other UCI once its core
has given the result of its last segment, are therefore held back until every two-segment UCI
whose segment 0 was decoded to the end earlier on the same core has been handed off, even one
whose descriptor arrived later. No other record is held back. A UCI record can thus be written after records of descriptors that
arrived later, DCI and PBCH records included.

15.4 Record
-----------

A UCI record has the fields of section 9.1 with the values below.

.. list-table:: UCI record fields
   :header-rows: 1

   * - Field
     - Value
   * - CODE
     - UCI_FOUND when every segment passed its CRC, else UCI_CRC_FAIL. PAY_ERROR when the payload
       write failed (section 15.6). A cancel code, or a code of the descriptor checks, as for a DCI
   * - RNTI_IDX
     - 0
   * - A and A_HI
     - UCI_A, bits 7:0 in A and bits 10:8 in A_HI, for every code except BUS_ERROR
   * - METRIC
     - For UCI_FOUND, UCI_CRC_FAIL and PAY_ERROR the larger of the segments' absolute path metrics,
       each the metric of the segment's survivor (Decoder Algorithm, section 11.6). Else 0
   * - PAYLOAD and PAYLOAD_HI
     - For UCI_FOUND and PAY_ERROR the payload bits a_0 .. a_139, a_i in record bit 128 + i for
       i < 128 and in bit 112 + (i - 128) above. Bits past A are 0. Else 0

The payload bits are those that the host passed to CRC attachment. The filler bit is removed and
segment 1's bits follow segment 0's, so a_i is a'_(i+1) when C = 2 and A is odd and a'_i otherwise.

15.5 Payload slot
-----------------

A record that is handed to the writer with UCI_FOUND and A > 140 also writes a_0 .. a_(A-1) into
the payload slot of its ring entry, and the record write is issued only after the payload write
has completed. The slot of the record with producer index p starts at
PAY_BASE + 256 x (p mod 2^RES_SIZE). Payload bit a_i is bit i of the slot, that is bit i mod 8 of
byte i / 8. The payload write is one burst from the start of the slot with the properties below.

.. list-table:: Payload burst
   :header-rows: 1

   * - Item
     - Value
   * - AWADDR
     - PAY_BASE + 256 x (p mod 2^RES_SIZE), with PAY_BASE and RES_SIZE of the cycle before the
       one in which AWVALID rises, held until the AW handshake
   * - AWLEN, AWSIZE, AWBURST, AWID
     - ceil(A / 128) - 1 (2 to 14 beats), 16 bytes, INCR, 0
   * - Beat b
     - a_(128b) .. a_(128b + 127), a_i in WDATA bit i mod 128, WSTRB all ones
   * - Last beat
     - WDATA bits above a_(A-1) are 0, and the slot's bytes past the last beat are not written
   * - Record write
     - AWVALID of the record rises in cycle b + 1 or later, b the cycle of the payload burst's B
       handshake

A record with A <= 140, with UCI_CRC_FAIL, with a cancel code or with a code of the descriptor
checks writes no slot. The payload burst counts as one of the 4 outstanding writes of section 9.2,
lies within one 4 KB page because the slot is 256-byte aligned, and is issued only while the full
ring rule of section 9.2 lets record p be written. Its completion does not advance RES_PROD, is not
counted in CNT_RECORD and does not count towards a RESULT interrupt. A record that waits for its
payload write keeps STATUS.IDLE at 0.

15.6 Payload write errors
-------------------------

A payload burst whose B response is SLVERR or DECERR sets ERR_STATUS.REC_WRITE in cycle b + 1, as a
failed record write does (section 5.3), and ERR_ADDR takes the burst's AWADDR. The record is still
written after the response, with CODE PAY_ERROR and the A, METRIC and payload of the UCI_FOUND
record it replaces, so the descriptor retires once. A failed write of that record then follows
section 9.2 and sets ERR_ADDR to the record's address. The slot's content after a failed payload
write is undefined.

15.7 Cancels, register writes and reset
---------------------------------------

A cancel acts on a UCI as on a DCI group (sections 8.3 to 8.6), and its code replaces the result
whenever the event comes before the hand-off, even when segment 0 has finished. A segment that
waits in a core's input buffer is dropped, a segment that decodes is stopped, and a segment not yet
dispatched is never dispatched. The table below gives the outcome of the events that can meet a
UCI, with V the event cycle of section 8.6 and H the cycle in which the record is handed to the
writer.

.. list-table:: Events that meet a UCI
   :header-rows: 1

   * - Event
     - Outcome
   * - Abort or expiry with V <= H - 1, in any state of the segments
     - One record with the cancel code of section 8.6, METRIC and payload 0, no payload write
   * - Abort or expiry with V >= H
     - The record keeps its code. Its payload and record are written
   * - RES_SIZE write taken in cycle W >= H
     - The record is written at its old address (section 9.2), and its slot address is formed
       from the RES_SIZE of the cycle before the payload burst's AWVALID rises. Software changes
       RES_SIZE only while STATUS.IDLE is 1, which excludes the case
   * - PAY_BASE_LO or PAY_BASE_HI write with access phase in cycle W
     - A payload burst whose AWVALID rises in cycle W + 1 or earlier uses the register's old
       value, and one whose AWVALID rises in W + 2 or later its new value. AWADDR then stays
       unchanged until the AW handshake, whatever later writes do. The two registers follow the
       rule separately, so a burst that rises between a PAY_BASE_LO write and a PAY_BASE_HI
       write takes the new low bits and the old high bits. Software changes PAY_BASE only while
       STATUS.IDLE is 1
   * - Payload write response SLVERR or DECERR
     - Record PAY_ERROR (section 15.6)
   * - Reset during a payload burst or before its record write
     - The rest of the burst and the record are not written, and the slot holds the beats written
       before the reset. Registers, PAY_BASE included, take their reset values and can be accessed
       from the first cycle after reset
