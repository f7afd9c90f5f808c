Tamarack-MMQG interface specification
=====================================

Tamarack-MMQG turns three-level top-of-book updates for up to 1,024 instruments into
inventory-skewed, tick-legal, non-crossing two-sided quote requests. Every book update enters
one fixed-latency pipeline that never stalls. The pipeline checks the update's sequence number,
computes a fair value, shifts it by the instrument's position into a reservation price, places
a bid and an ask around it, rounds them to the tick of their price band, and compares them with
the quotes that order entry holds. Differences leave as new, replace and cancel requests, at
most one in flight per side of an instrument. Fills move the position, acks from order entry
make a request live, and an AXI4-Lite port stages per-instrument records that a commit makes
active for all staged instruments at once under a new generation number.

Everything is synchronous to one clock (``clk``, 575 MHz), and every time below is counted in
cycles of that clock. The engine takes one update per cycle, sustained whatever the mix of
instruments, and sends the first request of an unthrottled update no later than 24 cycles after
the update's handshake.

Block overview
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Function
   * - Ingress
     - Book stream intake, sequence-gap and stale detection, sampling of the record bank and
       generation for each update
   * - Reciprocal
     - Piecewise-quadratic reciprocal of a normalized 16-bit operand
   * - Fair value
     - Book validity, mid, level-1 microprice and depth-weighted microprice
   * - Inventory
     - Fill stream intake, positions, reservation price, half-spread, limits, sizes and side
       enables
   * - Constraint
     - Minimum spread, post-only clamp, price bands and tick rounding, collar
   * - Decision
     - Comparison with the live quotes, request slots and in-flight tracking, pending requests,
       ack stream, token buckets, owed cancels, kill, request output
   * - Configuration
     - AXI4-Lite slave, registers and counters, staging, validation and derivation of records,
       commit, generation, kill register

Clock, reset and initialization
-------------------------------

``rst_ni`` is an asynchronous active-low reset. Its release is synchronized inside the engine
by two flops. After the release, the engine runs an initialization sweep of 2,048 cycles that
writes zero into every per-instrument RAM and both record banks. While ``rst_ni`` is low and
until the sweep ends, no port accepts a transfer: ``book_ready_o``, ``fill_ready_o``,
``ack_ready_o``, ``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready`` are low, and
``req_valid_o``, ``s_axi_bvalid`` and ``s_axi_rvalid`` are low. Counting the first cycle after
the rising edge of ``rst_ni`` as cycle 0, the readies rise as follows, and a transfer held valid
through reset and initialization is accepted in the cycle in which its ready first rises:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Ready
     - First high in cycle
   * - ``book_ready_o``
     - 2049
   * - ``fill_ready_o``, ``ack_ready_o``, ``s_axi_arready``
     - 2050
   * - ``s_axi_awready`` and ``s_axi_wready``, with a write waiting
     - 2051

A reset returns the whole engine to the state below. There is one clock domain, so there is no
partial reset.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - State
     - After reset
   * - Records, both banks
     - All zero (mode off, source mid)
   * - Bank select, staged bits
     - 0 for every instrument
   * - Generation
     - 0
   * - Sequence state
     - No sequence seen for any instrument
   * - Positions
     - 0
   * - Live quotes, slots, pending entries, refresh and owed flags
     - None, all clear
   * - Token buckets
     - Full
   * - KILL, ERROR, POS_VALUE, GLOBAL_DEPTH, GLOBAL_RATE, staging window
     - 0
   * - Counters
     - 0

Order entry must be reset with the engine. An ack for a request sent before a reset fails the
slot check (see `Acks`_) and is dropped and counted as a bad ack. Software reloads records and
positions after a reset before it sets any mode other than off.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Width
     - Direction
     - Function
   * - ``clk``
     - 1
     - in
     - Clock, 575 MHz
   * - ``rst_ni``
     - 1
     - in
     - Asynchronous reset, active low
   * - ``book_valid_i``, ``book_ready_o``, ``book_i``
     - 448
     - in
     - Book stream, one update per beat (`Book record`_)
   * - ``fill_valid_i``, ``fill_ready_o``, ``fill_i``
     - 64
     - in
     - Fill stream (`Fill record`_)
   * - ``req_valid_o``, ``req_ready_i``, ``req_o``
     - 128
     - out
     - Quote requests (`Request record`_)
   * - ``ack_valid_i``, ``ack_ready_o``, ``ack_i``
     - 64
     - in
     - Acks and rejects from order entry (`Ack record`_)
   * - ``s_axi_*``
     - 32
     - slave
     - AXI4-Lite configuration port, 12-bit byte address (`Configuration port`_)

All four streams use valid/ready. A transfer (handshake) happens in a cycle in which valid and
ready are both high at the rising edge that ends it. On ``req_o`` the engine raises valid only
with a complete beat and holds valid and the data stable until the handshake. The engine
accepts input beats under the following rules once initialization has ended:

* ``book_ready_o`` is always high. The pipeline never stalls, so the engine takes one update
  per cycle.
* ``fill_ready_o`` is high except for one cycle for each position load or position read-back,
  which goes through the fill path.
* ``ack_ready_o`` is always high. It never depends on ``req_ready_i``, so order entry can always
  return acks.

Record layouts
--------------

Bit positions count from the least significant bit of the port. Reserved input bits are ignored.
Prices and book quantities are unsigned integers, prices in minimum increments.

Book record
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Bits
     - Field
     - Meaning
   * - 447:426
     - reserved
     -
   * - 425:416
     - instrument
     - Instrument number, 0 to 1,023
   * - 415:384
     - seq_num
     - Sequence number of the update
   * - 383:352
     - bid[0].price
     - Best bid price (level 1)
   * - 351:320
     - bid[0].quantity
     - Best bid quantity, 0 means the level is empty
   * - 319:288
     - bid[1].price
     - Level 2 bid price
   * - 287:256
     - bid[1].quantity
     - Level 2 bid quantity
   * - 255:224
     - bid[2].price
     - Level 3 bid price
   * - 223:192
     - bid[2].quantity
     - Level 3 bid quantity
   * - 191:160
     - ask[0].price
     - Best ask price (level 1)
   * - 159:128
     - ask[0].quantity
     - Best ask quantity, 0 means the level is empty
   * - 127:96
     - ask[1].price
     - Level 2 ask price
   * - 95:64
     - ask[1].quantity
     - Level 2 ask quantity
   * - 63:32
     - ask[2].price
     - Level 3 ask price
   * - 31:0
     - ask[2].quantity
     - Level 3 ask quantity

Each update is a full three-level snapshot of its instrument. Below, Pb1, Qb1, Qb2 and Qb3 are
the bid level prices and quantities, and Pa1, Qa1, Qa2 and Qa3 those of the ask.

Fill record
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Bits
     - Field
     - Meaning
   * - 63:43
     - reserved
     -
   * - 42:33
     - instrument
     - Instrument number
   * - 32
     - side
     - Side of the filled quote (0 bid, 1 ask)
   * - 31:0
     - quantity
     - Signed change of the position (positive for a bought quantity)

The quantity alone moves the position. The side only selects which side's refresh flag is set.

Request record
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Bits
     - Field
     - Meaning
   * - 127:126
     - kind
     - 1 new, 2 replace, 3 cancel (0 is never sent)
   * - 125
     - side
     - 0 bid, 1 ask
   * - 124:114
     - slot
     - Request slot, 0 to 63
   * - 113:104
     - instrument
     - Instrument number
   * - 103:88
     - generation
     - Generation of the producing update
   * - 87:64
     - seq_num
     - Low 24 bits of the producing update's sequence number
   * - 63:32
     - price
     - Quote price (new, replace) or the live quote's price (cancel)
   * - 31:0
     - quantity
     - Quote size (new, replace) or the live quote's size (cancel)

A cancel created by the kill or by the owed-cancel scanner has no producing update. It carries
sequence 0 and the generation current when it was created.

Ack record
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Bits
     - Field
     - Meaning
   * - 63:32
     - reserved
     -
   * - 31:21
     - slot
     - Slot of the request being answered
   * - 20:11
     - instrument
     - Instrument of that request
   * - 10
     - side
     - Side of that request
   * - 9:8
     - status
     - 0 accepted, 1 reject (unknown order), 2 reject (other), 3 reserved (handled as 2)
   * - 7:0
     - reserved
     -

Order entry answers every request it receives with exactly one ack in the order of its choice.

Configuration port
------------------

The AXI4-Lite slave runs on ``clk`` with 32-bit data and a 12-bit byte address. Use
word-aligned addresses. ``s_axi_awprot``, ``s_axi_arprot`` and ``s_axi_wstrb`` are ignored, so
every write writes the whole word.

* A write is taken when ``s_axi_awvalid`` and ``s_axi_wvalid`` are both high and no write
  response is waiting. ``s_axi_awready`` and ``s_axi_wready`` are registered and rise together
  in the next cycle, which is the write handshake. ``s_axi_bvalid`` rises in the cycle after
  the handshake and holds until ``s_axi_bready``. One write is handled at a time.
* ``s_axi_arready`` is high whenever no read response is waiting, so a read handshakes in the
  first such cycle with ``s_axi_arvalid`` high. ``s_axi_rvalid`` rises in the next cycle and
  holds until ``s_axi_rready``.
* A register write takes effect at the end of its handshake cycle. A read returns the value
  the register holds in its handshake cycle, so a read that handshakes in the same cycle as a
  write to the same register returns the old value.
* An unmapped address gives SLVERR (2) and sets ERROR address. A write to it changes nothing
  else, and a read returns 0.
* A write to a read-only register is ignored and answered with OKAY. A read of a write-only
  register returns 0 with OKAY.
* A command takes its instrument from bits 9:0 of the written data and ignores the bits above,
  so with 1,024 instruments every number is valid. A build with fewer instruments refuses a
  number at or above its instrument count with SLVERR and sets ERROR instrument.
* A command refused because another is running gives SLVERR and sets ERROR busy. A command
  that is both sets both bits. Every other access is answered with OKAY.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 54

   * - Address
     - Register
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x544D5101
     - Identification
   * - 0x004
     - CONTROL
     - WO
     - 0
     - Bit 0: write 1 to clear every counter (reads 0)
   * - 0x008
     - KILL
     - RW
     - 0
     - Bit 0: kill (`Kill`_)
   * - 0x00C
     - STATUS
     - RO
     - 0x1
     - Status bits, table below (ready is 1 whenever the port can be read)
   * - 0x010
     - GENERATION
     - RO
     - 0
     - Bits 15:0: current generation
   * - 0x014
     - ERROR
     - RW1C
     - 0
     - Error bits and rule code, table below
   * - 0x018
     - STAGE
     - WO
     -
     - Bits 9:0: instrument. Stages the window for that instrument
   * - 0x01C
     - COMMIT
     - WO
     -
     - Any data. Commits every staged instrument
   * - 0x020
     - POS_VALUE
     - RW
     - 0
     - Signed value for a position load, or the result of a read-back
   * - 0x024
     - POS_LOAD
     - WO
     -
     - Bits 9:0: instrument. Loads POS_VALUE as its position
   * - 0x028
     - POS_READ
     - WO
     -
     - Bits 9:0: instrument. Reads its position into POS_VALUE
   * - 0x030
     - GLOBAL_DEPTH
     - RW
     - 0
     - Bits 15:0: global bucket depth in tokens, 0 means no global limit
   * - 0x034
     - GLOBAL_RATE
     - RW
     - 0
     - Bits 8:0: global refill in 1/256 token per cycle
   * - 0x040 to 0x090
     - staging window
     - RW
     - 0
     - One register per record field (`Instrument record`_)
   * - 0x100 to 0x14C
     - counters
     - RO
     - 0
     - 20 event counters (`Counters`_)

Every other address is unmapped. Bits of a register above its width read as zero, and written
values are truncated to the width.

.. list-table:: STATUS bits
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Set while
   * - 0
     - ready
     - Initialization has ended
   * - 1
     - busy
     - A stage command or a position command is running or waiting
   * - 2
     - guard
     - The write guard after a commit is active
   * - 3
     - kill
     - The KILL bit is 1
   * - 4
     - kill draining
     - The kill is in effect (KILL is 1, or it was cleared and cancels are still owed or
       pending)
   * - 5
     - pos valid
     - POS_VALUE holds a read-back result. Cleared by the next POS_READ or POS_LOAD

.. list-table:: ERROR bits
   :header-rows: 1
   :widths: 8 22 70

   * - Bits
     - Name
     - Set when
   * - 0
     - busy
     - A command was refused because one was running
   * - 1
     - invalid
     - A staged record failed validation
   * - 2
     - instrument
     - A command named an instrument beyond the instrument count
   * - 3
     - address
     - An access went to an unmapped address
   * - 11:8
     - rule
     - Rule code of the last validation failure. Cleared together with bit 1

Writing 1 to an error bit clears it. If a new error sets a bit in the cycle in which a write
clears it, the bit stays set.

Instrument record
-----------------

Every instrument has one record in each of two banks. The pipeline reads the active bank, and
stage commands write the inactive one. The staging window holds one record as software writes
it. Each field sits right-aligned in its own register.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - Address
     - Field
     - Bits
     - Meaning and unit
   * - 0x040
     - mode
     - 3
     - 0 off, 1 two-sided, 2 bid-only, 3 ask-only, 4 reduce-only
   * - 0x044
     - source
     - 2
     - Fair-value source: 0 mid, 1 level-1 microprice, 2 depth-weighted microprice
   * - 0x048
     - band_count
     - 3
     - Number of price bands, 1 to 4
   * - 0x04C
     - half_spread
     - 32
     - Base half-spread, in 2^-16 increments
   * - 0x050
     - skew
     - 32
     - Reservation shift at a position equal to the hard limit, in 2^-16 increments
   * - 0x054
     - widen
     - 32
     - Half-spread added at an absolute position equal to the hard limit, in 2^-16 increments
   * - 0x058
     - base_size
     - 32
     - Quote size before limits, in units of quantity
   * - 0x05C
     - soft_limit
     - 32
     - Absolute position above which the instrument is reduce-only
   * - 0x060
     - hard_limit
     - 32
     - Position limit, 1 to 2^31-1
   * - 0x064
     - lot
     - 32
     - Size granularity
   * - 0x068 to 0x070
     - band_edge[0..2]
     - 32
     - Lowest price of bands 1 to 3, in increments
   * - 0x074 to 0x080
     - tick[0..3]
     - 32
     - Tick of bands 0 to 3, in increments
   * - 0x084
     - collar
     - 32
     - Largest distance of a quote from the touch mid, in increments (0 turns the collar off)
   * - 0x088
     - threshold
     - 32
     - Smallest price move, in increments, that sends a replace
   * - 0x08C
     - token_depth
     - 8
     - Instrument bucket depth in tokens, 0 means no limit
   * - 0x090
     - token_shift
     - 5
     - The instrument bucket refills one token every 2^token_shift cycles

Validation
~~~~~~~~~~

A stage command validates the window against the rules below in this order. The first rule
that fails is reported in ERROR bits 11:8, ERROR invalid is set, and nothing is written. Ticks,
edges and limits of bands at or above band_count are not checked.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Rule
     - Condition that must hold
   * - 1
     - band count
     - 1 <= band_count <= 4
   * - 2
     - tick
     - tick[b] >= 1 for every b < band_count
   * - 3
     - lot
     - lot >= 1
   * - 4
     - edge order
     - band_edge[0] < band_edge[1] < ... < band_edge[band_count-2]
   * - 5
     - edge grid
     - band_edge[e] is a multiple of tick[e] and of tick[e+1], for every e < band_count-1
   * - 6
     - limits
     - soft_limit <= hard_limit
   * - 7
     - hard limit
     - 1 <= hard_limit <= 2^31-1
   * - 8
     - mode
     - mode <= 4
   * - 9
     - source
     - source <= 2

Derived values
~~~~~~~~~~~~~~

A valid record is stored with these values, computed exactly in integers:

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Value
     - Bits
     - Definition
   * - tick_m[b]
     - 33
     - floor(2^32 / tick[b]) for b < band_count, else 0
   * - lot_m
     - 33
     - floor(2^32 / lot)
   * - skew_factor
     - 32
     - min(2^32-1, floor(skew * 2^16 / hard_limit))
   * - widen_factor
     - 32
     - min(2^32-1, floor(widen * 2^16 / hard_limit))
   * - band_last
     - 2
     - band_count - 1

Staging and commit
------------------

To change the record of an instrument, you write every field of the window, then write the
instrument number to STAGE. The engine latches the window, validates and derives it, and writes
it into the inactive bank of that instrument. Its staged bit is then set. With the STAGE
handshake in cycle 0 and B bands in use, the command runs as follows, and STATUS busy is set
from cycle 1 until the staged bit is set or the error is visible.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - Failure of rules 1 to 4 visible in ERROR
     - 3
   * - Failure of rules 5 to 9 visible in ERROR
     - 10 + 66 (B - 1)
   * - Staged bit set, STATUS busy clear
     - 185 + 100 (B - 1)

A four-band record therefore takes 485 cycles. A failed validation writes nothing and leaves
the staged bit as it was. The write response to STAGE is OKAY once the command has started, so
you read ERROR to learn the result. Staging an instrument again before a commit replaces its
staged record. The window can be rewritten as soon as the STAGE write has handshaked.

A write to COMMIT, in cycle c, makes every staged record active at once. At the end of cycle c+1
the bank select of every staged instrument flips, all staged bits clear and the generation
increments by one (modulo 2^16). Every update carries the bank select and generation that it
sampled, so it sees exactly one record:

* an update accepted in cycle c or earlier uses the old record and generation,
* an update accepted in cycle c+1 or later uses the new ones.

This is stronger than the requirement that a commit governs every update accepted 8 or more
cycles after it. A commit with nothing staged only increments the generation.

After a commit, writes into the banks are held in cycles c+2 to c+25 (STATUS guard), because
the old active bank is the new inactive one and updates in flight still read it. A stage command
accepted during the guard derives at once and holds only its bank writes.

STAGE is refused while a stage or position command is running or waiting, POS_LOAD and
POS_READ while a position command is running, and COMMIT while a stage command is running or
waiting. A refused command changes nothing except ERROR.

Timing reference
----------------

Cycle 0 of an update is its book handshake, cycle u. All paths meet the update at fixed offsets
from it.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Event
     - Cycle at which its effect counts
   * - Book handshake in cycle u
     - Bank select and generation sampled in u+1. Sequence verdict in u+3. Decision resolved
       in u+21. Its first request beat is valid in u+23 at the earliest, and no later than u+24
       when unthrottled.
   * - Fill handshake in cycle f
     - In the position from f+2, and in the snapshot of every update with u >= f. Refresh set
       and pending quotes dropped at the resolution in f+2. Updates with u < f <= u+19 send
       no new or replace.
   * - Ack handshake in cycle a
     - Applied at the resolution in a+2, before the decision of that cycle.
   * - COMMIT write handshake in cycle c
     - Updates with u >= c+1 see the new record. GENERATION reads the new value from c+2.
   * - KILL write of 1 in cycle k
     - Decisions resolved in k+2 or later are killed. No new or replace beat is valid in k+4
       or later.
   * - POS_LOAD write handshake in cycle p
     - In the snapshot of every update with u >= p+1.
   * - POS_READ write handshake in cycle p
     - Result in POS_VALUE at the end of p+3, with the fills handshaked in p or earlier.

The order of the effects inside one resolution cycle is given in `Resolution`_.

Sequence numbers
----------------

The engine keeps, per instrument, a seen bit and the last accepted sequence number. For an
update with sequence number s, let diff be s minus the last sequence number, taken modulo 2^32
and read as a signed 32-bit value.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Condition
     - Verdict
     - Effect
   * - No sequence seen yet
     - accepted
     - Used. Seen is set and s becomes the last sequence number
   * - diff <= 0
     - stale
     - Dropped (outcome stale). The state is unchanged
   * - diff = 1
     - accepted
     - Used. s becomes the last sequence number
   * - diff > 1
     - gap
     - Counted, then used like an accepted update

Sequence numbers therefore may wrap. Back-to-back updates of one instrument see each other's
state, so the verdict equals that of processing the updates one at a time in arrival order. A
stale update still passes the pipeline but sends nothing.

Pricing
-------

All prices are unsigned integers in increments. Intermediate values are exact integers of the
widths given, and the operators below are exact: floor and ceil round toward minus and plus
infinity, ``<<`` multiplies by a power of two, and ``>>`` on a non-negative value is floor
division by it.

Fair value
~~~~~~~~~~

::

   bid present  = Qb1 != 0
   ask present  = Qa1 != 0
   S            = Pa1 - Pb1                                  (when Pb1 <= Pa1)

   source mid:    N = 1,   D = 2
   source micro1: N = Qb1, D = Qb1 + Qa1
   source micro3: Vb = 4*Qb1 + 2*Qb2 + Qb3, Va = 4*Qa1 + 2*Qa2 + Qa3
                  N = Vb,  D = Vb + Va                        (D is 36 bits)

   fair         = bid present and ask present and Pb1 <= Pa1 and D != 0

   lz           = number of leading zeros of D as a 36-bit value
   f            = bits 34:19 of (D << lz), taken to 36 bits
   n17          = bits 35:19 of (N << lz), taken to 36 bits
   R            = 65536 for source mid, recip(f) otherwise
   offset       = min(S << 16, (S * n17 * R) >> 16)           (Q32.16)

A book that is one-sided, crossed (Pb1 > Pa1) or has a zero denominator has no fair value, and
both sides are pulled. A locked book (Pb1 = Pa1) is valid, with S = 0. The fair value is
Pb1 + offset / 2^16. For source mid, f = 0 and n17 = 32768, so the offset is S << 15.

Reciprocal
~~~~~~~~~~

The operand is x = 1 + f / 2^16 with f of 16 bits. Its top 4 bits select one of 16 segments
and its low 12 bits are the offset d in the segment. Each segment has coefficients c0 (17 bits),
c1 (13 bits) and c2 (7 bits), fitted by the Remez exchange after the approximator in chapter 3
of the thesis "Approssimazione di funzioni mediante l'uso di hardware dedicato e progetto di
sistema per il calcolo del reciproco" (University of Pisa). The table is a generated package
constant (rtl/tmq_recip_coeff_pkg.sv), committed with its generator.

::

   seg   = f[15:12]
   d     = f[11:0]
   recip = (c0[seg] - ((((c1[seg] << 10) - c2[seg] * d) * d) >> 22)) >> 1    (Q1.16, 17 bits)

The table holds c0 at twice the resolution of the result (2^-17), so the final shift can place
each segment's offset to half an LSB. Every shift truncates. For every one of the 65,536
operands, the result differs from 2^32 / (2^16 + f) by at most 1 (2^-16 in value). The worst
case is f = 0, where the result is 65535, and no result reaches 65536.

Inventory
~~~~~~~~~

The position of an instrument is a signed 32-bit value. A fill adds its quantity, saturating at
-2^31 and 2^31-1. The snapshot P of an update accepted in cycle u includes exactly the fills
handshaked in cycles up to and including u.

::

   shift  = floor(P * skew_factor / 2^16)                    (signed)
   H      = half_spread + floor(|P| * widen_factor / 2^16)     (|P| unsigned, so |-2^31| = 2^31)
   Rv     = (Pb1 << 16) + offset - shift                     (signed, Q.16)
   bid_raw = min(max(floor((Rv - H) / 2^16), 0), 2^32)
   ask_raw = min(max(ceil((Rv + H) / 2^16), 0), 2^32)

The mode sets which sides may quote. Mode off quotes nothing. For every other mode, if
\|P\| > soft_limit the effective mode is reduce-only.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Effective mode
     - Sides that may quote
   * - two-sided
     - Both
   * - bid-only
     - Bid
   * - ask-only
     - Ask
   * - reduce-only
     - Ask if P > 0, bid if P < 0, none if P = 0

Sizes are computed with signed arithmetic:

::

   bid_size = min(base_size, hard_limit - P)
   ask_size = min(base_size, hard_limit + P)
   in effective reduce-only, the side that may quote is also capped at |P|
   size     = floor(size / lot) * lot                         (when size > 0)

A side is enabled when the book is fair, the effective mode lets it quote and its size after lot
rounding is above zero. Past the hard limit, the cap of the exposure-increasing side is zero or
negative, so that side is pulled.

Constraint
~~~~~~~~~~

The constraint stage applies, in order, the minimum spread, the post-only clamp against the
producing book, band selection, tick rounding and the range and collar checks:

::

   ask1 = max(ask_raw, bid_raw + 1)
   bid2 = min(bid_raw, Pa1 - 1)                               (signed, may be -1)
   ask2 = max(ask1, Pb1 + 1)

   band(p) = the largest b <= band_last with b = 0 or p >= band_edge[b-1]
   bid     = floor(bid2 / tick[band(bid2)]) * tick[band(bid2)]
   ask     = ceil(ask2 / tick[band(ask2)]) * tick[band(ask2)]

The quotient is formed as (p * tick_m) >> 32 and then corrected by one step (plus one when the
remainder is at least the tick). Because tick_m = floor(2^32 / tick) and p < 2^32, the product
is floor(p / tick) or one less, so the result is the exact quotient.

A side is pulled when its rounded price is below 1 or above 2^32-1, or when collar != 0 and
\|2*price - (Pb1 + Pa1)\| > 2*collar. The desired quote of a side is (enable, price, size), with
enable as computed by the inventory and not pulled. The price and size of a disabled side have
no meaning.

Because every band edge is a multiple of the ticks of both bands it separates, rounding never
leaves the tick grid, and an ask that rounds up onto an edge lies on the grid of the upper
band. The following hold for every enabled side:

* the price is a multiple of the tick of its own band,
* bid < Pa1 and ask > Pb1 of the producing book,
* when both sides are enabled, ask >= bid + tick of the bid's band,
* with a collar, both prices are within it.

Decision
--------

The decision compares each side's desired quote with what order entry holds, bid before ask.
Its state is a live flag, a refresh flag and a cancel-owed flag per side of every instrument,
the live quote (price and size) per side, 64 request slots, the token buckets and the kill. A
slot holds one request (kind, instrument, side, price, size, generation, sequence) and at most
one pending entry. A side is in flight while a slot holds it.

Resolution
~~~~~~~~~~

Every change to slots, flags, buckets and live quotes is made in the resolution cycle t of an
update (t = u+21) and is visible from t+1. Within the cycle the steps apply in this order, each
seeing the results of those before it:

#. the ack handshaked in cycle t-2,
#. the fill handshaked in cycle t-2,
#. the decision of update u, bid before ask,
#. the owed-cancel scanner,
#. the kill, when it is in effect.

Actions
~~~~~~~

Each side compares its desired quote D with a reference after steps 1 and 2. The reference is
the request in its slot when the side is in flight (a cancel in flight counts as not live), and
the live quote L otherwise.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Desired
     - Reference
     - Action
   * - disabled
     - live
     - cancel
   * - disabled
     - not live
     - nothing
   * - enabled
     - not live
     - new
   * - enabled
     - live, and refresh set, or D.size != L.size, or D.price != L.price and
       \|D.price - L.price\| >= threshold
     - replace
   * - enabled
     - live otherwise
     - nothing

Refresh is used against the in-flight request too. An update with outcome position (see `Fills
and the recent-fill rule`_) turns every new and replace into nothing and leaves a side with
nothing to do as it was. Updates with outcome mode off or no fair still send the cancels of
their pulled sides.

Sides not in flight
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 40 44

   * - Action
     - Issued when
     - Effect
   * - new, replace
     - a slot beyond the reserve, a token from the instrument bucket and from the global
       bucket, and the output budget are available
     - Slot allocated, request queued, tokens taken, refresh and owed cleared. Otherwise the
       side is throttled and nothing changes.
   * - cancel
     - a slot and the output budget are available
     - Slot allocated, cancel queued with the live quote, owed cleared. Otherwise owed is set
       (counted owed) and the side counts as throttled.
   * - nothing
     -
     - Owed cleared.

Free slots are counted at the start of cycle t, so a slot freed in t is usable from t+1. The bid
takes the lowest free slot. It needs one free slot for a cancel and more than 4 (the reserve)
for a quote. The ask takes the highest free slot. It needs two free slots for either kind, and
for a quote more than 4, or more than 5 when the bid has taken a slot in the same decision.

Sides in flight and pending entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Action
     - Effect
   * - nothing
     - The slot's pending entry, if any, is cleared (counted superseded).
   * - cancel
     - A pending cancel is stored, unless one is already there.
   * - new, replace
     - A pending quote is stored with the update's price, size, generation, sequence and bank.

A pending quote needs a token from both buckets unless the entry it replaces is a pending quote,
whose tokens it inherits. Without them the side is throttled and the older entry stays. Every
stored pending quote therefore holds tokens, and a pending cancel holds none. Replacing an
entry counts superseded. Storing a pending quote leaves refresh as it is.

Acks
~~~~

An ack handshaked in cycle a is applied at the resolution in a+2. It is valid when its slot is
below 64, in cycle a+1 the slot holds a request of the ack's instrument and side that is on the
port or sent, and in cycle a+2 the slot still holds it and its beat has handshaked (in cycle
a+1 or earlier). An ack that handshakes in the same cycle as its request is therefore valid.
Any other ack is dropped and counted as a bad ack.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Status
     - Request new or replace
     - Request cancel
   * - accepted
     - Live, with the request's price and size
     - Not live
   * - reject, unknown order
     - Not live. Counted rejected
     - Not live. Counted rejected
   * - reject, other (or 3)
     - Live unchanged, refresh set. Counted rejected
     - Live unchanged. Counted rejected

Then the slot's pending entry is handled, with live as the ack left it:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Pending entry
     - Outcome
   * - none
     - Slot freed.
   * - cancel, side live
     - Sent from the same slot with the live quote's price and size (counted released).
   * - cancel, side not live
     - Dropped and slot freed (counted dropped).
   * - quote, stale
     - Dropped and slot freed (counted dropped).
   * - quote, not stale
     - Sent from the same slot as a new if the side is not live and as a replace if it is
       (counted released).

A pending quote is stale when the kill is in effect in cycle a+2, when the generation in cycle
a+1 is 2 or more ahead of the entry's, or when it is exactly 1 ahead and the instrument's bank
select in cycle a+1 differs from the entry's bank. A released request keeps its own generation
and sequence.

Refresh
~~~~~~~

A side's refresh flag is set by a fill of that side and by a new or replace rejected with
reject (other) or status 3. It is cleared by a new or replace issued directly, and by a
released new or replace whose beat handshakes in cycle h, at the resolution in h+1. A fill's set
wins over a clear in the same cycle.

Fills and the recent-fill rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A fill handshaked in cycle f sets the refresh flag of its side at the resolution in f+2 and
drops every pending quote (not cancels) of its instrument, each counted dropped. An update
accepted in cycle u whose instrument has a fill handshaked in cycles u+1 to u+19 has outcome
position. It issues and stores no new or replace, because its sizes may be stale, keeps the
pending entries and owed flags of sides with nothing to do, and still sends its cancels (direct
when the side is not in flight, as a pending cancel when it is).

If a filled order was fully filled, order entry rejects the following replace as unknown, and
the next decision sends a new.

Owed cancels
~~~~~~~~~~~~

Cancels are never dropped. The owed flags are set only on live sides, and a flag is cleared when
its side stops being live. A scanner walks the flags in chunks of 64 sides (32 instruments) and
tries the owed sides of a chunk one per cycle, lowest first. A side picked in cycle c is tried at
the resolution in c+2, and its cancel is issued when, in that cycle, the side is still owed and
not in flight, the update being resolved is of another instrument, at least three slots are
free, and fewer than two entries wait in the release queue. The cancel carries the live quote,
the current generation and sequence 0, and clears the owed flag. A side that is not issued waits
until the scanner returns to its chunk.

Token buckets
~~~~~~~~~~~~~

Each instrument bucket is kept as the cycle F at which it is full again (48 bits, 0 after reset).
For an update resolved in cycle t (counted from reset) with token_depth D and s =
2^token_shift, the j-th token of the decision (j = 1 for the first side that takes one, 2 for
the second) is available when D = 0, or when D >= j and F - t <= (D - j) * s. The bucket is
written back as max(F, t) + taken * s, with taken = 0 when D = 0. A commit that changes
token_shift while tokens are outstanding rescales the outstanding deficit.

The global bucket holds a level L in 1/256 token (24 bits). A first token is available when
GLOBAL_DEPTH is 0 or L >= 256, and a second when L >= 512. At the end of every cycle L becomes
min(GLOBAL_DEPTH * 256, L + GLOBAL_RATE) - 256 * taken. In the cycle after GLOBAL_DEPTH changes
value, L is set to GLOBAL_DEPTH * 256 instead, and while GLOBAL_DEPTH is 0, L is 0. Writing the
value it already holds reloads nothing.

Tokens are taken by a new or replace issued directly and by a pending quote stored without
inherited tokens, the same number from both buckets. Cancels never take tokens.

Output budget
~~~~~~~~~~~~~

The port sends one beat per cycle, and one update may need two requests. Direct requests wait in
a direct queue (bid before ask), and released requests and owed cancels in a release queue,
oldest first. In the resolution cycle t, let Q be the number of entries in the direct queue,
S = 1 when Q = 0 or when Q = 1 and that entry was queued in t-1 (else 0), and G = 1 while the
starvation guard is on (else 0). The k-th direct request of the update (k = 0 for the first,
cancels included) is issued only when Q + k + S + G <= 2. Otherwise it is throttled, and a
cancel becomes owed. The budget does not look at ``req_ready_i``. With the port ready in every
cycle from t on, every issued request is valid no later than u+24.

The output register loads when it is empty or its beat handshakes. It takes the head of the
release queue when that head can be sent and the direct queue is empty, holds only an entry
queued in the cycle before, or has a head that cannot be sent. Otherwise it takes the direct
head. A head cannot be sent when its slot was voided by the kill (it is removed without a beat),
or when it is a new or replace while the kill is in effect. An entry that joins the release
queue at the end of cycle e has waited 16 cycles from cycle e+16 on, and the starvation guard is
on in every cycle in which the head of the release queue has waited that long.

Outcomes
~~~~~~~~

Every accepted update is counted in exactly one outcome, the first of this list that applies:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Outcome
     - Condition
   * - stale
     - The sequence verdict is stale
   * - killed
     - The kill is in effect at the resolution
   * - mode off
     - The record's mode is off
   * - no fair
     - The book has no fair value
   * - position
     - A fill of the instrument was handshaked in cycles u+1 to u+19
   * - quoted
     - At least one request was issued directly, cancels included
   * - pending
     - At least one pending entry was stored
   * - throttled
     - At least one side was throttled or made owed
   * - unchanged
     - Nothing was needed

Kill
----

Writing 1 to KILL in cycle k stops quoting within 4 cycles. The kill is in effect from cycle k+2,
and while it is in effect, in every cycle:

* decisions issue and store nothing (outcome killed), while the scanner keeps running,
* every live side is owed,
* every pending quote becomes a pending cancel,
* every slot whose request is a new or replace (queued, on the port or sent) and that has no
  pending entry gets a pending cancel,
* every pending cancel becomes a kill cancel, with the current generation and sequence 0,
* a new or replace still queued is withdrawn. If its side is live, the slot's request becomes a
  kill cancel with the live quote and keeps its place in the queue. Otherwise the slot is voided
  (counted dropped) and freed when its entry reaches the head of its queue,
* the output register loads no new or replace.

No new or replace beat becomes valid in cycle k+4 or later while the kill is in effect. A beat
already on the port completes, and its ack releases the slot's pending cancel. The scanner sends
the owed cancels as slots and beats free up, and backpressure on the request port only slows
the sweep. A cancel rejected with reject (other) leaves the side live and owed, so the scanner
sends it again.

Writing 0 to KILL clears STATUS kill at once. The kill stays in effect (STATUS kill draining)
until the end of a cycle in which no side is owed, no slot holds a pending cancel and no slot's
request is a kill cancel. Because every live side is owed while the kill is in effect, the drain
ends only when every quote has been cancelled. Decisions resume after that.

Position commands
-----------------

A position command handshaked in cycle p is passed to the fill path in cycle p+1, with the
instrument and the value that POS_VALUE held in cycle p. ``fill_ready_o`` is low in cycle p+1,
so the command sits between the fills handshaked in p or earlier and those handshaked in p+2 or
later. STATUS pos valid clears at the end of cycle p.

POS_LOAD sets the position of the instrument to the signed value, replacing every fill
handshaked in p or earlier, and fills from p+2 on add to it. It is in the snapshot of every
update accepted in p+1 or later, exactly as a fill handshaked in p+1 would be. It emits no fill
event and sets no refresh flag. STATUS busy is set for cycles p+1 to p+4. Load positions while
the instrument's mode is off, because the loaded position moves the next quote at once.

POS_READ copies the position of the instrument, including every fill handshaked in p or earlier
and none later, into POS_VALUE at the end of cycle p+3. STATUS pos valid is set and STATUS busy
cleared in the same cycle, so a read of POS_VALUE handshaked in p+4 or later returns the
result. If a register write to POS_VALUE lands in the same cycle, the read-back result wins.

Counters
--------

Each counter is 32 bits wide and wraps. An event is visible to a read handshaked 2 or more
cycles after the cycle in which the unit reports it, and outcomes are reported at the
resolution in cycle u+21, so read counters after the engine has been idle for 40 cycles. When
idle, accepted equals the sum of the nine outcome counters.

Writing 1 to CONTROL bit 0 clears every counter at the end of its handshake cycle. Events
reported in the cycle before the handshake are lost, and events from the handshake cycle on are
counted.

.. list-table::
   :header-rows: 1
   :widths: 10 8 18 64

   * - Address
     - Index
     - Counter
     - Counts
   * - 0x100
     - 0
     - accepted
     - Book handshakes
   * - 0x104
     - 1
     - gap
     - Updates with verdict gap
   * - 0x108
     - 2
     - out_stale
     - Outcome stale
   * - 0x10C
     - 3
     - out_no_fair
     - Outcome no fair
   * - 0x110
     - 4
     - out_quoted
     - Outcome quoted
   * - 0x114
     - 5
     - out_pending
     - Outcome pending
   * - 0x118
     - 6
     - out_unchanged
     - Outcome unchanged
   * - 0x11C
     - 7
     - out_throttled
     - Outcome throttled
   * - 0x120
     - 8
     - out_position
     - Outcome position
   * - 0x124
     - 9
     - out_killed
     - Outcome killed
   * - 0x128
     - 10
     - out_mode_off
     - Outcome mode off
   * - 0x12C
     - 11
     - superseded
     - Pending entries replaced or cleared by a later decision
   * - 0x130
     - 12
     - dropped
     - Pending entries dropped without being sent (at an ack, a withdrawal or a fill)
   * - 0x134
     - 13
     - rejected
     - Acks with a reject status that pass the slot check
   * - 0x138
     - 14
     - released
     - Pending entries sent after an ack, cancels included
   * - 0x13C
     - 15
     - bad_ack
     - Acks that fail the slot check
   * - 0x140
     - 16
     - requests
     - Request handshakes
   * - 0x144
     - 17
     - acks
     - Ack handshakes, bad ones included
   * - 0x148
     - 18
     - fills
     - Fill handshakes (position loads are not counted)
   * - 0x14C
     - 19
     - owed
     - Cancels deferred by a decision to the owed flag

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Meeting
     - Outcome
   * - Ack and decision on one slot in one resolution cycle
     - The ack is applied first, and the decision sees its result.
   * - Ack and fill on one instrument in one resolution cycle
     - The ack is applied first, so a pending quote it releases is sent, and the fill's drop
       finds nothing.
   * - Fill and update on one instrument
     - The update's snapshot includes fills with f <= u. Fills with u < f <= u+19 suppress its
       new and replace requests.
   * - Fill and decision on one refresh flag
     - The fill's set wins.
   * - Commit and update
     - Updates accepted in cycle c+1 or later use the new record.
   * - Stage command and update
     - They never interact, because stage writes only reach the inactive bank.
   * - Stage or commit while a command runs
     - Refused (ERROR busy, SLVERR). A stage command during the commit guard is accepted and
       holds its bank writes until the guard ends.
   * - Write and read on the configuration port in one cycle
     - Both complete. The read returns the value from before the write.
   * - Position command and fill
     - The command handshaked in p takes cycle p+1 of the fill path, with ``fill_ready_o`` low.
       Fills handshaked in p or earlier come before it and fills from p+2 on after it.
   * - Kill and decision in one resolution cycle
     - The kill effects come last in the cycle. The decision of the first killed resolution
       (k+2) already issues and stores nothing.
   * - Scanner and decision in one resolution cycle
     - The decision comes first. The scanner issues no cancel for the instrument being
       resolved.
   * - Error set and clear in one cycle
     - The bit stays set.
   * - Counter clear and event
     - An event reported in the cycle before the clear's handshake is lost. Later events count.
   * - Position read-back and POS_VALUE write in one cycle
     - The read-back result wins.
   * - GLOBAL_DEPTH write and token take in one cycle
     - Order free.

Properties you can rely on
--------------------------

Every request satisfies these at the port:

* No bid is at or above the best ask, and no ask is at or below the best bid, of the update that
  produced it.
* Every price of a new or replace is a multiple of the tick of its band in the record that the
  producing update used.
* At most one request per side of an instrument is in flight, from its handshake to the
  handshake of its ack.
* Every request carries exactly one generation, that of its producing update, and the low 24
  bits of that update's sequence number (a kill or scanner cancel carries the generation current
  when it was created and sequence 0). A new or replace has the price and size of that update's
  desired quote for its side. A cancel carries the price and size of the live quote.
* A new goes only to a side that is not live and a replace only to a side that is live.
* No new or replace beat becomes valid 4 or more cycles after a kill write.

Known limitations
-----------------

* The 64 slots cap the unacknowledged requests at 60 new and replace requests, with 4 slots held
  in reserve for cancels.
* An update whose requests are suppressed by a recent fill is not retried while the book stays
  quiet. Refresh stays set and the next update of the instrument sends.
* A request throttled by a token bucket or the output budget is not retried either. The live
  quote stays as it was until the next update of the instrument.
* Acks for requests sent before a reset are dropped as bad acks, so order entry must be reset
  with the engine.
* The cycle count behind the instrument buckets is 48 bits wide and wraps after 2^48 cycles
  (about 5.7 days at 575 MHz). The engine must be reset before that, or a bucket can stay empty for
  up to one wrap.
