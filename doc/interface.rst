Interface
=========

Iola-SDM takes equalized symbols on one AXI4-Stream, optional prior LLRs on
a second, and returns the LLR of every bit of every symbol on a third. The
mode of each frame (constellation, priors, output type, max-log and the two
LSB weights) comes from one of eight profiles, which software sets over
APB4 together with the constellation table. Everything runs on one clock.

Build parameters
----------------

The top ``iol_top`` takes one parameter, ``Cfg`` of type
``iol_pkg::iol_cfg_t``.

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Range
     - Meaning
   * - ``Lanes``
     - 4
     - 1 to 4
     - symbol lanes per input beat
   * - ``MaxQamLog2``
     - 12
     - 6 to 12, even
     - log2 of the largest square order
   * - ``TableDepth``
     - 256
     - 16 to 256, power of two
     - points per table bank
   * - ``LlrWidth``
     - 8
     - 4 to 8
     - bits per output LLR
   * - ``Profiles``
     - 8
     - 8
     - mode profiles

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axis_sym_tvalid``, ``s_axis_sym_tready``
     - in, out
     - 1
     - symbol stream handshake
   * - ``s_axis_sym_tdata``
     - in
     - 64 * Lanes
     - one 64-bit lane per symbol
   * - ``s_axis_sym_tkeep``
     - in
     - 8 * Lanes
     - byte enables, a lane is valid when all its 8 bits are set
   * - ``s_axis_sym_tlast``
     - in
     - 1
     - last beat of a frame
   * - ``s_axis_sym_tuser``
     - in
     - 3
     - profile index, used on the first beat of a frame
   * - ``s_axis_prior_tvalid``, ``s_axis_prior_tready``
     - in, out
     - 1
     - prior stream handshake
   * - ``s_axis_prior_tdata``
     - in
     - 256
     - 32 prior codes, byte j holds prior j
   * - ``s_axis_prior_tkeep``
     - in
     - 32
     - one bit per prior
   * - ``s_axis_prior_tlast``
     - in
     - 1
     - last beat of a prior frame
   * - ``m_axis_llr_tvalid``, ``m_axis_llr_tready``
     - out, in
     - 1
     - LLR stream handshake
   * - ``m_axis_llr_tdata``
     - out
     - 32 * LlrWidth
     - 32 LLR codes, LLR j in bits ``[j*LlrWidth +: LlrWidth]``
   * - ``m_axis_llr_tkeep``
     - out
     - 4 * LlrWidth
     - byte enables
   * - ``m_axis_llr_tlast``
     - out
     - 1
     - last beat of a frame
   * - ``m_axis_llr_tuser``
     - out
     - 3
     - profile index of the frame
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 13
     - byte address
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb``
     - in
     - 4
     - write strobes
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - level interrupt, the OR of the enabled status bits

Symbol stream
-------------

Lane n of ``s_axis_sym_tdata`` occupies bits ``[64n +: 64]``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 15:0
     - z_I
     - signed, 12 fraction bits
   * - 31:16
     - z_Q
     - signed, 12 fraction bits
   * - 51:32
     - w = \|h\|^2/N0
     - unsigned, 4 fraction bits
   * - 63:52
     - unused
     - ignored

z is the equalized symbol on the scale of a unit-energy constellation. A
lane is valid when its eight ``tkeep`` bits are all set. A lane with some
but not all bits set is treated as empty. The valid lanes of a beat are
taken in lane order, and any pattern of valid lanes is accepted.

A frame is the run of beats up to and including the beat with ``tlast``.
Its profile index is ``tuser`` of its first beat, whether or not that beat
holds a symbol. ``tuser`` of later beats is ignored. A beat with no valid
lane and no ``tlast`` adds nothing to the frame, although as a frame's
first beat it still sets the profile index. A beat with no valid lane and with
``tlast`` ends the frame, so the frame's last LLR beat still carries
``tlast``. A frame with no symbol at all produces no output and sets
EMPTY_FRAME.

The ingress issues at most S symbols of one beat per cycle, where S is
given by the mode (see Modes and rates). Symbols of two beats never share
an issue slot, so a run of partial beats is issued at a lower rate than
full beats.

Prior stream
------------

Frames whose profile has ITERATIVE set consume priors. Each such symbol
frame, including an empty one, takes exactly one prior frame, in order.
Frames without ITERATIVE take none. A prior frame holds N*m prior codes for
N symbols of m bits, in the order of the LLRs (symbol by symbol, bit 0
first), packed 32 per beat from byte 0 up. The priors of a beat are the
bytes from byte 0 up to the first byte whose ``tkeep`` bit is clear, and
bytes after such a gap are ignored, so a source must keep the valid bytes
of a beat contiguous from byte 0. Every
prior frame begins on a new beat. A code of -128 is taken as -127. The
prior LLR is La_k = code * 2^s_in, with s_in from the profile.

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
   * - The beat holding the frame's last prior has ``tlast`` and no prior after it
     - normal end
   * - The beat holding the frame's last prior has no ``tlast``, and the next beat with a valid byte or ``tlast`` is an empty beat with ``tlast``
     - normal end, the empty beat is consumed
   * - Otherwise, after the frame's last prior
     - PRIOR_LONG is set, and prior beats are discarded through the next ``tlast``
   * - ``tlast`` arrives before the frame's last prior
     - the missing priors read as zero, PRIOR_SHORT is set, and the symbols of the frame do not wait for priors
   * - An empty iterative symbol frame
     - consumes one prior frame, whose last prior is taken to precede its first beat, so an empty beat with ``tlast`` is a normal end and any prior sets PRIOR_LONG

Symbols of an iterative frame wait for their priors, so a late prior
stream stalls the symbol stream and never changes a result. The prior
stream's skid buffer takes up to two beats ahead of need, whatever the
frames in progress, and holds them until an iterative frame consumes
them.

LLR stream
----------

A frame of N symbols of m bits produces N*m LLRs in input order, symbol by
symbol, bit 0 first, packed 32 per beat. LLRs of two frames never share a
beat. The last beat of a frame carries ``tlast`` and may be partial. LLR
positions beyond the last valid LLR are zero. Byte b of ``tdata`` has its
``tkeep`` bit set when it holds part of a valid LLR, that is when
``8b < n * LlrWidth`` for a beat of n valid LLRs. ``tuser`` repeats the
frame's profile index on every beat. Each code is two's complement, and a
positive code favours bit value 0. Bit order follows "Soft demapping"
(section The problem): Gray labels per axis, in-phase bits first, most
significant bit first.

Modes and rates
---------------

S is the number of symbols per issue slot, P the number of passes per
symbol and m the bits per symbol. At the default build:

.. list-table::
   :header-rows: 1

   * - Mode
     - m
     - S
     - P
   * - Square QPSK to 256-QAM
     - 2 to 8
     - 4
     - 1
   * - Square 1024-QAM
     - 10
     - 2
     - 1
   * - Square 4096-QAM
     - 12
     - 1
     - 1
   * - Table, M = 2 to 16 points
     - 1 to 4
     - 4
     - 1
   * - Table, 32 points
     - 5
     - 2
     - 1
   * - Table, 64 points
     - 6
     - 1
     - 1
   * - Table, 128 points
     - 7
     - 1
     - 2
   * - Table, 256 points
     - 8
     - 1
     - 4

In general S = min(Lanes, Slices/(2 sqrt(M))) for square modes and
S = min(Lanes, Points/M) for tables, with Slices = 2 min(Lanes sqrt(Mmax),
64) and Points = min(Lanes min(TableDepth, 64), 64). A frame of N symbols
is issued in ceil(N/S)*P consecutive cycles when every beat but its last
holds a multiple of S symbols (full beats at the default build), its
priors are ready and the output is not backpressured, and frames of one
mode follow each other with no idle cycle. After a multi-pass frame the
next single-pass slot waits four cycles, so outputs stay in order.

The latency from the ``s_axis_sym`` handshake of a one-symbol frame to the
``m_axis_llr`` handshake of its beat, with the block idle and
``m_axis_llr_tready`` high, is at most 28 cycles for every single-pass mode
(see the latency table in the architecture document).

Every accepted symbol leaves on ``m_axis_llr`` within a bounded number of
cycles after its ``s_axis_sym`` handshake, provided that
``m_axis_llr_tready`` is held high, ``s_axis_sym_tvalid`` is held high with
a symbol or ``tlast`` in every beat, and every frame is posterior. The input
condition matters because LLRs that do not fill a beat wait for the next
symbols of their frame or for its end. The bound is (3 Lanes + F)(R + 2) + R
cycles, where R is the latency from a group's issue to its last beat and F
the number of further slots that can be needed to fill that beat. At every
build F = 31, and at the default build R = 30, so the bound is 1406 cycles.
It is an upper bound put together from proved bounds in the formal
verification document, and it is far above the latency of a steady stream.
With ``tready`` low at times, or with priors, no bound
is stated.

Register map
------------

Registers are 32 bits wide at word-aligned byte addresses. Every access
completes with ``pready`` high in its access phase, except table writes,
which hold ``pready`` low until the entry and its norm are stored. An
access to an unmapped or unaligned address, a write to a read-only
register, a write with ``pstrb`` other than ``4'b1111``, and every write
refused below get ``pslverr`` and change nothing. Reads with an error
return zero.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x494F4C01
     - block identifier and version
   * - 0x004
     - CONFIG
     - RO
     - build
     - build parameters
   * - 0x008
     - SWAP
     - RW
     - 0
     - table swap request
   * - 0x00C
     - BANK
     - RO
     - 0
     - table bank state
   * - 0x010
     - STATUS
     - W1C
     - 0
     - sticky status
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - interrupt enable per status bit
   * - 0x020
     - LLR_COUNT
     - RW
     - 0
     - LLRs sent on ``m_axis_llr``
   * - 0x024
     - SAT_COUNT
     - RW
     - 0
     - saturated LLRs
   * - 0x028
     - FRAME_COUNT
     - RW
     - 0
     - frames sent on ``m_axis_llr`` (beats with ``tlast``)
   * - 0x040 + 4n
     - PROFILE[n], n = 0 to 7
     - RW
     - see below
     - mode profile n
   * - 0x1000 + 0x800b + 8e
     - TABLE_I[b][e]
     - RW
     - not reset
     - in-phase value of entry e of bank b
   * - 0x1004 + 0x800b + 8e
     - TABLE_Q[b][e]
     - RW
     - not reset
     - quadrature value of entry e of bank b

Table entries e from 0 to TableDepth - 1 are mapped, and the rest of each
bank's window is unmapped.

CONFIG
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 2:0
     - ``Lanes``
   * - 7:4
     - ``MaxQamLog2``
   * - 11:8
     - log2 ``TableDepth``
   * - 15:12
     - ``LlrWidth``
   * - 19:16
     - ``Profiles``

SWAP
~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - REQUEST
     - write 1 to request a swap, reads as the pending bit
   * - 4
     - MATCH
     - apply the swap only at a frame whose profile index is PROFILE
   * - 10:8
     - PROFILE
     - profile index for MATCH

MATCH and PROFILE read back as last written. A write with REQUEST set
while a swap is pending gets ``pslverr`` and changes nothing. A write with
REQUEST clear only updates MATCH and PROFILE.

BANK
~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ACTIVE
     - bank that new frames bind to
   * - 1
     - PENDING
     - a swap was requested and the old bank is not yet free
   * - 2
     - BUSY0
     - a frame bound to bank 0 has slots that have not read the table
   * - 3
     - BUSY1
     - the same for bank 1
   * - 4
     - VALID
     - a swap has applied since reset, so table frames may run

STATUS and IRQ_ENABLE
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - EMPTY_FRAME
     - a symbol frame ends with no symbol
   * - 1
     - PRIOR_SHORT
     - a prior frame ends before its frame's last prior
   * - 2
     - PRIOR_LONG
     - a prior frame holds priors beyond its frame's last
   * - 3
     - LLR_SATURATED
     - an output LLR saturates
   * - 4
     - ORDER_ERROR
     - the post unit sees a slot out of order (never in normal operation)

Writing 1 clears a STATUS bit. A write of any value to a counter clears
it. LLR_COUNT and FRAME_COUNT count ``m_axis_llr`` handshakes one cycle
after they happen, and SAT_COUNT counts saturated LLRs one cycle after the
post unit forms them, which is before they reach the output FIFO. A write
to LLR_COUNT or FRAME_COUNT whose access phase is in cycle W leaves the
counter holding exactly the handshakes of cycle W-1 and later. ``irq`` is
high while any STATUS bit is set together with its IRQ_ENABLE bit.

PROFILE[n]
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 3:0
     - ORDER
     - log2 M, the bits per symbol m
   * - 4
     - TABLE
     - 0 for square QAM, 1 for the constellation table
   * - 8
     - ITERATIVE
     - the frame consumes priors
   * - 9
     - EXTRINSIC
     - output E = L - La instead of L
   * - 10
     - MAX_LOG
     - use max in place of max*
   * - 14:12
     - SHIFT_IN
     - s_in, two's complement, prior LSB weight 2^s_in
   * - 18:16
     - SHIFT_OUT
     - s_out, two's complement, output LSB weight 2^s_out

Other bits read as zero and are ignored on write. A write gets ``pslverr``
and leaves the profile unchanged when any of these holds:

* TABLE is 0 and ORDER is odd, below 2 or above ``MaxQamLog2``,
* TABLE is 1 and ORDER is 0 or above log2 ``TableDepth``,
* TABLE is 1 and BANK.VALID is 0,
* SHIFT_IN or SHIFT_OUT is outside -3 to 1.

Every profile resets to square ``MaxQamLog2``, no priors, posterior, max*,
s_in = 0 and s_out = -2 (LSB 1/4).

TABLE_I and TABLE_Q
~~~~~~~~~~~~~~~~~~~

Bits 21:0 hold the value, signed with 20 fraction bits (range [-2, 2)).
Reads return it sign-extended to 32 bits, and bits 31:22 are ignored on
write. Entry e of a table of M points is the point with label e. A write
to a table word stores the word and recomputes the entry's norm before
``pready`` rises.

Tables and swapping
-------------------

Each frame binds the active bank when its first beat is accepted, and all
its slots read that bank. Software loads a table into the inactive bank and
then writes SWAP.REQUEST. Without MATCH the swap applies at the next frame
start, or at once when no frame is in progress in the ingress. A frame is
in progress there from the acceptance of its first beat to the acceptance
of its beat with ``tlast``, so a swap requested after that applies at once
even while slots of accepted frames wait for credits, and the old bank stays
busy until they have read the table. With MATCH
it applies only at the first frame start whose profile index equals
SWAP.PROFILE, which lets software queue a swap for a known frame. When the
swap applies, ACTIVE flips and VALID is set. PENDING stays set until the
old bank is no longer busy. The following table writes get ``pslverr``
and change nothing:

* a write to the active bank,
* a write to a busy bank,
* any table write while PENDING is set.

A frame therefore never runs on a half-written table. Table reads are
always allowed.

Reset
-----

``rst_ni`` asserts asynchronously and is released through a two-stage
synchronizer. While the synchronized reset is asserted, and so for at
least two clock edges after ``rst_ni`` rises, ``s_axis_sym_tready``,
``s_axis_prior_tready`` and ``pready`` are low and ``m_axis_llr_tvalid``
is low. A reset drops everything in flight: an output frame in progress
ends without ``tlast``, and input beats held inside are lost. Profiles,
STATUS, IRQ_ENABLE, the counters, SWAP and BANK return to their reset
values, so ACTIVE is 0 and VALID is 0. The table storage is not reset, but
its contents are not used after a reset until a new table has been loaded
into bank 1 and a swap has applied, and table profiles are refused until
then.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - A PROFILE write and the acceptance of a frame's first beat using it
     - the frame binds the old value, later frames the new one
   * - A SWAP request and the acceptance of a frame's first beat
     - the frame binds the old bank, and the swap applies at the next frame start
   * - A table write and a frame binding that bank
     - a write to the inactive, idle bank with no swap pending is accepted and cannot be bound by a frame before a swap
   * - A STATUS event and a write of 1 to the same bit
     - the bit stays set
   * - A counter increment and a write to the counter
     - the counter takes the count of that cycle's events, so no event is lost or counted twice
   * - A counter at 0xFFFFFFFF and an increment
     - the counter stays at 0xFFFFFFFF
