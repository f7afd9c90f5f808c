Tamarack-MMQG interface specification
=====================================

Tamarack-MMQG holds three blocks: the quote engine, the order-book builder and the pre-trade
risk gate. Each has its own top, file list, package and registers, and each can be used without
the others. The builder's record is the engine's book record, so the builder can feed the
engine's book port directly. The gate's records are the engine's request, ack and fill records,
so the gate can be placed between the engine and order entry.

Quote engine
------------

Tamarack-MMQG turns three-level top-of-book updates for up to 1,024 instruments into
inventory-skewed, tick-legal, non-crossing two-sided quote requests. Every book update enters
one fixed-latency pipeline that never stalls. The pipeline checks the update's sequence number,
computes a fair value, shifts it by the instrument's position into a reservation price, places
a bid and an ask around it, rounds them to the tick of their price band, and compares them with
the quotes that order entry holds. Differences leave as new, replace and cancel requests, at
most one in flight per side of an instrument. Fills move the position, acks from order entry
make a request live, and an AXI4-Lite port stages per-instrument records that a commit makes
active for all staged instruments at once under a new generation number. When a fill, a commit,
a reject or a finished round trip calls for a new quote while the book of the instrument stays
quiet, the engine replays the latest book record of that instrument through the same pipeline.

Everything is synchronous to one clock (``clk``, 575 MHz), and every time below is counted in
cycles of that clock. The engine takes one update per cycle, sustained whatever the mix of
instruments, and sends the first request of an unthrottled update no later than 24 cycles after
the update's handshake.

Block overview
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Function
   * - Ingress
     - Book stream intake, sequence-gap and stale detection, sampling of the record bank and
       generation for each update, book store and replay injection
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
     - Comparison with the live quotes, per-side in-flight tracking, ack stream, token
       buckets, owed cancels, replay bits and replay scanner, kill, request output
   * - Configuration
     - AXI4-Lite slave, registers and counters, staging, validation and derivation of records,
       commit, generation, kill register

Clock, reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
   * - Sequence state and book store
     - No sequence seen and no book record stored for any instrument
   * - Positions
     - 0
   * - Live quotes, in-flight sides, refresh, owed, after-ack and forced flags
     - None, all clear
   * - Replay bits, starved marks
     - All clear
   * - Token buckets
     - Full
   * - KILL, ERROR, POS_VALUE, GLOBAL_DEPTH, GLOBAL_RATE, staging window
     - 0
   * - Counters
     - 0

Order entry must be reset with the engine. An ack for a request sent before a reset fails the
ack check (see `Acks`_) and is dropped and counted as a bad ack. Software reloads records and
positions after a reset before it sets any mode other than off.

Ports
~~~~~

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

* ``book_ready_o`` is always high. The pipeline never stalls and replays never hold the
  stream off, so the engine takes one update per cycle.
* ``fill_ready_o`` is high except for one cycle for each position load or position read-back,
  which goes through the fill path.
* ``ack_ready_o`` is always high. It never depends on ``req_ready_i``, so order entry can always
  return acks.

Record layouts
~~~~~~~~~~~~~~

Bit positions count from the least significant bit of the port. Reserved input bits are ignored.
Prices and book quantities are unsigned integers, prices in minimum increments.

Book record
^^^^^^^^^^^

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
^^^^^^^^^^^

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
^^^^^^^^^^^^^^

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
     - Side index, 2 * instrument + side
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

A cancel issued by the ack path or by the owed-cancel scanner has no producing update. It
carries sequence 0 and the generation current in the cycle in which it was issued (the value a
read of GENERATION returns in that cycle). A request produced by a replay carries the low 24
bits of the replayed record's sequence number and the generation that the replay sampled.

Ack record
^^^^^^^^^^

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
     - Side index of the request being answered, as sent in the request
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
~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~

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
   * - 0x100 to 0x154
     - counters
     - RO
     - 0
     - 22 event counters (`Counters`_)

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
     - The kill is in effect (`Kill`_)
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
~~~~~~~~~~~~~~~~~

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
^^^^^^^^^^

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
^^^^^^^^^^^^^^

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
~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~

An update enters the pipeline in one cycle, its entry cycle u: the cycle of its book handshake,
or for a replay the cycle in which it is injected (`Book store and replays`_). Every other path
meets the update at a fixed offset from u.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Event
     - Cycle at which its effect counts
   * - Entry in cycle u (book update or replay)
     - Replay bit of the instrument cleared at the end of u. Bank select and generation sampled
       in u+1. Sequence verdict and book store write in u+3. Decision resolved in u+21. Its
       first request beat is valid in u+23 at the earliest, and no later than u+24 when
       unthrottled.
   * - Fill handshake in cycle f
     - In the position from f+2, and in the snapshot of every update with u >= f. Refresh of
       its side and replay bit of its instrument set at the resolution in f+2. Limit pull at
       the resolution in f+3. Updates with u < f <= u+19 have outcome position.
   * - Ack handshake in cycle a
     - Applied at the resolution in a+2, before the fill and the decision of that cycle.
   * - COMMIT write handshake in cycle c
     - Updates with u >= c+1 see the new record. Replay bits of the instruments whose bank
       select flips are set at the end of c+1. GENERATION reads the new value from c+2.
   * - KILL write of 1 in cycle k
     - In effect from k+2. Decisions resolved in k+2 or later are killed, and queued new and
       replace requests are withdrawn from k+2. No new or replace beat is valid in k+4 or
       later.
   * - Stale book update or dropped replay entering in cycle u
     - Replay bit of the instrument set at the end of u+3.
   * - Starvation tick
     - In cycles T = 2049 + 256 n for n = 0, 1, 2 and so on. Marks count from T+1, so a
       scanner visit that begins in T+1 or later takes the marked sides, and the ack path and
       the try of a picked side see the mark from T+2.
   * - POS_LOAD write handshake in cycle p
     - In the snapshot of every update with u >= p+1.
   * - POS_READ write handshake in cycle p
     - Result in POS_VALUE at the end of p+3, with the fills handshaked in p or earlier.

A change made in a cycle is visible from the next cycle. The order of the effects inside one
resolution cycle is given in `Resolution`_.

Sequence numbers
~~~~~~~~~~~~~~~~

The engine keeps, per instrument, a seen bit and the last accepted sequence number. For a book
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
state, so the verdict equals that of processing the updates one at a time in entry order. A
stale update still passes the pipeline but sends nothing.

A replay carries the sequence number of the record it replays. It is passed (verdict accepted)
only when the seen bit of its instrument is set and its sequence number equals the last
accepted one. Otherwise it is dropped with outcome stale. A replay never writes the seen bit,
the last sequence number or the book store, and it is never counted as a gap. Because the
record is read from the book store before the replay enters, a replay that enters in cycle u is
dropped exactly when a book update of its instrument with verdict accepted or gap entered in
cycles u-3 to u-1. In every other case it is passed and carries the latest accepted book record
of its instrument.

Book store and replays
~~~~~~~~~~~~~~~~~~~~~~

A quote must follow a fill, a commit or a finished round trip even when the book of its
instrument stays quiet. The ingress keeps the latest accepted book record of every instrument
(the six levels and the sequence number) in the book store, written in cycle u+3 by every book
update with verdict accepted or gap. Each instrument also has a replay bit, which asks for that
record to be sent through the pipeline again.

Replay bits
^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - The bit is set by
     - In cycle
   * - A fill of the instrument handshaked in f
     - Resolution in f+2
   * - A COMMIT handshaked in c that flips the instrument's bank select
     - End of c+1
   * - An ack that finds requote after ack, with the kill not in effect
     - Resolution in a+2
   * - Every reject that passes the ack check
     - Resolution in a+2
   * - A decision with a throttled new or replace
     - Its resolution
   * - A decision with outcome position
     - Its resolution
   * - A kill withdrawal in cycle w
     - Resolution in w+1
   * - A stale book update or a dropped replay entering in u
     - End of u+3

The bit is cleared at the end of the entry cycle of every book update and every replay of the
instrument, whatever its verdict. A set and a clear of one bit in one cycle leave it set. A
stale book update sets the bit again, like a dropped replay, so a duplicate record never
swallows a replay that was asked for. A replay may be redundant, but one that is needed is never
lost.

Replay injection
^^^^^^^^^^^^^^^^

The decision unit serves the set bits round robin, 64 instruments at a time, and hands one
instrument at a time to the ingress. The ingress reads the instrument's record from the book
store, holds it, and injects it into the pipeline as a replay in a cycle with no book
handshake. The following rules hold:

* No replay enters in a cycle with a book handshake, and ``book_ready_o`` stays high after
  initialization whatever the replay bits hold.
* A held record is discarded when a book update of its instrument writes the book store.
* An instrument with no book update accepted since reset is never replayed. Its bit stays set
  until its first book update enters.
* At most one replay enters per cycle.

The specification does not fix how long a set bit waits for its pick and its book store read.
The ingress reports every entry, book update or replay, with its instrument on
``u_ingress.entry_o`` in the cycle after the entry. A testbench that predicts the engine cycle
by cycle takes the replay entry cycles from there: a report in cycle u+1 without a book
handshake in u is a replay that entered in u.

Once it has entered, a replay is an ordinary update. It uses the stored levels, samples the bank
select and generation in u+1 and the position in u+2, sees the fill window u+1 to u+19, and its
requests carry the low 24 bits of the stored sequence number and the generation it sampled. It
is counted in replays at its entry and in exactly one outcome at its resolution.

Starvation
^^^^^^^^^^

A replay enters only in a cycle without a book beat, so a stream that delivers a beat every
cycle holds it off. The engine ticks an epoch every 256 cycles (CFG.replay_epoch), in the
cycles given in `Timing reference`_. At a tick in cycle T, an instrument is marked starved when
its replay bit is set at the start of T and was set at the start of T-256, and no book update
or replay of the instrument entered in cycles T-256 to T. The mark stays until the end of the
next entry cycle of the instrument. A bit that stays set is therefore marked within 512 cycles,
and a bit that is set for 256 cycles or fewer is never marked.

While an instrument is marked, every live side of it that is not in flight counts as owed for
the owed-cancel scanner, and the ack path cancels a side of it that is live after its ack.
Both cancels are forced (`State per side`_). The replay bit stays set, so the replay that
finally enters quotes again from the latest book.

The bound is as follows. Let the replay bit of an instrument be set in cycle s, with no entry of
the instrument from s on, ``req_ready_i`` high from s on, and fewer than 256 sides of other
instruments owed in that time. Then the cancel of every side of the instrument that is live and
not in flight is issued by cycle s+1,024. A side in flight gets its cancel at its ack, when it
is live after it.

Pricing
~~~~~~~

All prices are unsigned integers in increments. Intermediate values are exact integers of the
widths given, and the operators below are exact: floor and ceil round toward minus and plus
infinity, ``<<`` multiplies by a power of two, and ``>>`` on a non-negative value is floor
division by it.

Fair value
^^^^^^^^^^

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
^^^^^^^^^^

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
^^^^^^^^^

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
^^^^^^^^^^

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
~~~~~~~~

The decision compares the desired quote of each side with what order entry holds or is about to
hold, bid before ask. Each of the 2,048 sides is tracked on its own, and a side has at most one
request in flight. Its side index, 2 * instrument + side, is the slot field of its requests and
of their acks. Nothing is stored for later except per-side flags. A quote that cannot be sent at
once is recomputed by a replay (`Book store and replays`_).

State per side
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Meaning
   * - live
     - Order entry holds a quote of the side. Its price and size are the live quote
   * - in flight
     - A request of the side has been issued and its ack has not been applied. The kind,
       price and size of that request are kept
   * - refresh
     - The next decision sends a replace even when the live quote matches
   * - cancel owed
     - A cancel of the live quote is due and has not been issued
   * - cancel after ack
     - A cancel is due once the request in flight has been acked
   * - requote after ack
     - The side is decided again once the request in flight has been acked
   * - forced
     - The side's cancel (owed, after ack or in flight) was set by the fill-path limit pull,
       the starvation rule, the kill or a kill withdrawal

Each instrument also has a replay bit, a starved mark and a token bucket. Cancel owed is only
ever set on a side that is live and not in flight. Forced is set together with the cancel it
marks, and it is cleared when a decision issues the side's cancel and when an ack leaves the
side not live. Every other step keeps it. A forced cancel owed or after ack is never cleared by
a decision.

Resolution
^^^^^^^^^^

Every change to the per-side state, the replay bits, the buckets and the request queue is made
in a resolution cycle. For an update entering in u this is cycle t = u+21. Within a cycle the
steps apply in this order, each seeing the results of those before it:

#. the ack handshaked in cycle t-2,
#. the fill handshaked in cycle t-2 (refresh of its side, replay bit of its instrument),
#. the limit pull of the fill handshaked in cycle t-3,
#. the decision of the update resolved in t, bid before ask,
#. the owed-cancel scanner,
#. the kill withdrawal of the cycle before and the starvation tick.

Everything is visible from t+1. When one flag is set and cleared in one cycle, a set by a fill,
the limit pull, the kill or the starvation rule wins over a clear by a decision. Steps 1, 2, 3,
5 and 6 run in every cycle, whether or not an update is resolved in it.

Actions
^^^^^^^

A side compares its desired quote D with a reference, after steps 1 to 3. The reference is the
live quote L when the side is not in flight. When it is in flight, the reference is the request
R in flight: a cancel counts as not live, and a new or replace counts as live with the price and
size of R.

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

Refresh is used against the request in flight too. A side with a forced cancel owed is treated
as disabled, so its decision sends the cancel and never a quote. Updates with outcome mode off
or no fair still cancel their live sides, because both sides are disabled. While the kill is in
effect every decision is killed: it issues nothing and changes nothing.

Sides not in flight
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 16 40 44

   * - Action
     - Issued when
     - Effect
   * - new, replace
     - a token is available from the instrument bucket and from the global bucket, and the
       output budget allows it
     - Request queued, tokens taken, refresh and owed cleared. Otherwise the side is
       throttled: nothing changes except that the replay bit is set.
   * - cancel
     - the output budget allows it (no tokens)
     - Cancel queued with the live quote, owed and forced cleared. Otherwise owed is set
       (counted owed) and the side counts as throttled.
   * - nothing
     -
     - Owed cleared unless forced.

An update with outcome position (`Fills and the recent-fill rule`_) issues no new or replace.
For it, a side whose action is new or replace, or nothing, keeps its refresh and owed flags, and
the replay bit of the instrument is set. Its cancels go as above.

Sides in flight
^^^^^^^^^^^^^^^

No tokens are taken and nothing is throttled for a side in flight. The action against R only
sets the flags that the ack will act on.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Action against R
     - Effect
   * - new, replace
     - Requote after ack set. Cancel after ack cleared unless forced.
   * - cancel
     - Cancel after ack set, requote after ack cleared.
   * - nothing
     - Both cleared, except that a forced cancel after ack stays.

An update with outcome position may set either flag as above but never clears one. Because a
new or replace issued by a decision needs the side not in flight, an update whose side is in
flight never sends, and the ack brings the side back through a replay.

Acks
^^^^

An ack handshaked in cycle a is applied at step 1 of the resolution in a+2. It is valid when
all of these hold:

* its slot equals 2 * instrument + side of the ack,
* that side is in flight at the start of cycle a+2,
* the beat of the request in flight handshaked in cycle a or earlier.

An ack that handshakes in the same cycle as its request is therefore valid. Any other ack is
dropped and counted as a bad ack. A valid ack ends the flight of its side and changes it as
follows.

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
     - Not live
     - Not live
   * - reject, other (or 3)
     - Live unchanged, refresh set
     - Live unchanged, owed set again (forced kept)

Every reject is counted as rejected and sets the replay bit of the instrument. Then, with live
as the ack left it, the after-ack flags are handled:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Effect
   * - Side live, and cancel after ack set, or the kill in effect, or the instrument marked
       starved
     - A cancel with the live quote, the current generation and sequence 0 is issued into the
       release queue when it has room (counted released), and owed is cleared. Without room
       owed is set. Forced is set under the kill or the starved mark and kept otherwise.
   * - Side not live and cancel after ack set
     - Nothing is sent (counted dropped).
   * - Requote after ack set, kill not in effect
     - Replay bit of the instrument set.

Both after-ack flags are cleared in every case. The release queue has room when it held fewer
than 16 entries at the start of the cycle. A side whose cancel is issued here is in flight again
from the next cycle.

Refresh
^^^^^^^

A side's refresh flag is set by a fill of that side at the resolution in f+2 and by a new or
replace rejected with reject (other) or status 3. It is cleared when a decision issues a new or
replace for the side. A fill's set wins over a clear in the same cycle.

Fills and the recent-fill rule
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A fill handshaked in cycle f sets the refresh flag of its side and the replay bit of its
instrument at the resolution in f+2. An update entering in cycle u whose instrument has a fill
handshaked in cycles u+1 to u+19 has outcome position. Its sizes may be stale, so it issues no
new or replace and leaves the flags of those sides as they were, as given in `Sides not in
flight`_ and `Sides in flight`_. The replay that the fill asked for recomputes the quote. A
position load is not a fill. It sets no flag and no replay bit and starts no limit pull.

If a filled order was fully filled, order entry rejects the following replace as unknown, which
leaves the side not live, and the replay that the reject asks for sends a new.

Fill-path limit pull
^^^^^^^^^^^^^^^^^^^^

A fill that leaves the position past the soft limit pulls the exposure-increasing side at once,
so the limits hold even while no update of the instrument can pass the pipeline. At step 3 of
the resolution in f+3, let P be the position after the fill handshaked in f and soft_limit that
of the record in effect for the instrument in cycle f+1 (the bank select as it is in f+1). If
\|P\| > soft_limit, the exposure-increasing side (the bid when P > 0, the ask when P < 0) gets a
forced cancel:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Side after steps 1 and 2
     - Effect
   * - In flight, whatever its request
     - Cancel after ack set, forced
   * - Live and not in flight
     - Cancel owed set, forced (not counted owed)
   * - Neither
     - Nothing

Owed cancels and the scanner
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Cancels are never dropped. A side counts as owed when it is live, not in flight, and its owed
flag is set, or the kill is in effect, or its instrument is marked starved. The owed-cancel
scanner walks all 2,048 sides continuously in 32 chunks of 64 sides (chunk n holds side indices
64n to 64n+63), in order and wrapping from chunk 31 to chunk 0. The first visit, of chunk 0,
begins in cycle 2049.

A visit that begins in cycle v takes the sides of the chunk that count as owed at the start of
v, m of them, and picks one per cycle, lowest side index first, in cycles v to v+m-1. The next
visit begins in cycle v + max(m, 1). A side picked in cycle c is tried at step 5 of the
resolution in c+2. Its cancel is issued when all of these hold:

* the side still counts as owed after steps 1 to 4,
* its instrument is not that of the update resolved in c+2,
* the release queue held fewer than two entries at the start of c+2, counting the cancel that
  step 1 issued in c+2.

The cancel carries the live quote, the current generation and sequence 0, and clears owed. It
sets forced when the kill is in effect or the instrument is marked starved, and keeps it
otherwise. It is counted starved when the instrument is marked starved. A side that is not issued
waits for the next visit of its chunk. A full sweep is 32 consecutive visits.

Token buckets
^^^^^^^^^^^^^

Each instrument bucket is kept as the cycle F at which it is full again (0 after reset). For an
update resolved in cycle t (counted from reset) with token_depth D and s = 2^token_shift, the
j-th token of the decision (j = 1 for the first side that takes one, 2 for the second) is
available when D = 0, or when D >= j and F - t <= (D - j) * s. Every resolution writes the bucket
of its instrument back as max(F, t) + taken * s, with taken = 0 when D = 0. A commit that
changes token_shift keeps F, so the outstanding deficit in tokens, (F - t) / s, follows the new
s.

The engine holds F and t in CFG.time_bits (48) bits, which wrap. A bucket that no resolution has
written for 2^(time_bits-2) cycles counts as full, so a long idle time never wraps into an empty
bucket. Because (D - j) * s is below 2^39, the result always equals that of the formula above in
unbounded integers.

The global bucket holds a level L in 1/256 token (24 bits). A first token is available when
GLOBAL_DEPTH is 0 or L >= 256, and a second when L >= 512. At the end of every cycle L becomes
min(GLOBAL_DEPTH * 256, L + GLOBAL_RATE) - 256 * taken. In the cycle after GLOBAL_DEPTH changes
value, L is set to GLOBAL_DEPTH * 256 instead, and while GLOBAL_DEPTH is 0, L is 0. Writing the
value it already holds reloads nothing.

Tokens are taken only by a new or replace that a decision issues, the same number from both
buckets. Cancels never take tokens.

Output budget and request queue
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The port sends one beat per cycle, and one update may need two requests. Requests issued by
decisions wait in a direct queue of 4 entries (bid before ask). Cancels issued by the ack path
and by the scanner wait in a release queue of 16 entries, oldest first, the ack path's ahead of
the scanner's in one cycle. A side counts as in flight from the cycle after the resolution that
issues its request.

In the resolution cycle t, let Q be the number of entries in the direct queue, S = 1 when Q = 0
or when Q = 1 and that entry was queued in t-1 (else 0), and G = 1 while the starvation guard is
on (else 0). The k-th direct request of the update (k = 0 for the first, cancels included) is
issued only when Q + k + S + G <= 2. Otherwise it is throttled, and a cancel becomes owed. The
budget does not look at ``req_ready_i``. With the port ready in every cycle from t on, every
issued request is valid no later than u+24.

The output register loads when it is empty or its beat handshakes. It takes the head of the
release queue when the direct queue is empty, holds only an entry queued in the cycle before, or
has a new or replace at its head while the kill is in effect. Otherwise it takes the direct head.
An entry that joins the release queue at the end of cycle e has waited 16 cycles from cycle e+16
on, and the starvation guard is on in every cycle in which the head of the release queue has
waited that long.

Kill withdrawal. In every cycle w in which the kill is in effect and the head of the direct queue
is a new or replace, that head is removed at the end of w without a beat (counted dropped). At
step 6 of the resolution in w+1 its side leaves flight with live and refresh unchanged, both
after-ack flags are cleared, the replay bit of the instrument is set, and a side that is live
gets a forced cancel owed. A beat already valid on the port completes.

Outcomes
^^^^^^^^

Every book update and every replay is counted in exactly one outcome at its resolution, the
first of this list that applies:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Outcome
     - Condition
   * - stale
     - The sequence verdict is stale, or the replay was dropped
   * - killed
     - The kill is in effect at the resolution
   * - mode off
     - The record's mode is off
   * - no fair
     - The book has no fair value
   * - position
     - A fill of the instrument was handshaked in cycles u+1 to u+19
   * - quoted
     - At least one request was issued, cancels included
   * - in flight
     - A side in flight had action new, replace or cancel against its request
   * - throttled
     - At least one side was throttled or made owed
   * - unchanged
     - Nothing was needed

Kill
~~~~

Writing 1 to KILL in cycle k stops quoting within 4 cycles. The kill is in effect from cycle
k+2. It acts lazily, because no path can rewrite 2,048 sides in one cycle. While it is in
effect:

* every decision is killed and issues nothing, sets no flag and no replay bit,
* every live side that is not in flight counts as owed, so the scanner cancels it,
* the ack path cancels a side that is live after its ack, and sets no replay bit for requote
  after ack,
* a new or replace at the head of the direct queue is withdrawn (`Output budget and request
  queue`_),
* the output register loads no new or replace.

No new or replace beat becomes valid in cycle k+4 or later while the kill is in effect. A beat
already on the port completes, and its ack leads to the cancel. Every cancel issued under the
kill is forced. Backpressure on the request port only slows the sweep. A cancel rejected with
reject (other) leaves the side live and owed, so it is sent again.

Writing 0 to KILL clears STATUS kill at once. The kill stays in effect (STATUS kill draining)
until the end of a cycle d, no more than three cycles after the first cycle in which all of these
hold:

* KILL is 0,
* the scanner has completed a full sweep whose first visit began in k+2 or later,
* no side is live, in flight or owed,
* the direct queue, the release queue and the output register are empty.

Decisions resolved in d or earlier are killed, and those resolved after d are not. Once the
kill has drained, no side is live. Replay bits that were cleared by killed replays stay clear,
so an instrument quotes again at its next book update or replay.

Position commands
~~~~~~~~~~~~~~~~~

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
~~~~~~~~

Each counter is 32 bits wide and wraps. An event is visible to a read handshaked 2 or more
cycles after the cycle in which it is reported. Book updates and replays are reported in their
entry cycle u, gaps and dropped replays in u+3, request, ack and fill handshakes in the cycle
after the handshake, and outcomes (u+22) and the other events of the decision unit in the cycle
after their resolution. Read counters after the engine has been idle for 40 cycles (no
handshake on any stream and no replay entering). When idle, accepted plus replays equals the
sum of the nine outcome counters. Counter i is at address 0x100 + 4 * i.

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
     - Book updates with verdict gap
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
     - out_in_flight
     - Outcome in flight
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
     - replays
     - Replays entering the pipeline, dropped ones included
   * - 0x130
     - 12
     - dropped
     - Cancels after ack that found the side not live, and kill withdrawals
   * - 0x134
     - 13
     - rejected
     - Acks with a reject status that pass the ack check
   * - 0x138
     - 14
     - released
     - Cancels issued by the ack path
   * - 0x13C
     - 15
     - bad_ack
     - Acks that fail the ack check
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
   * - 0x150
     - 20
     - replay_dropped
     - Replays dropped by the sequence check
   * - 0x154
     - 21
     - starved
     - Cancels issued by the scanner or the ack path for an instrument marked starved

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Meeting
     - Outcome
   * - Ack and decision on one side in one resolution cycle
     - The ack is applied first, and the decision sees its result.
   * - Ack and update of one side, the ack landing while the update is in stages 19 to 21
     - An ack handshaked in a is seen by the decision resolved in t when a+2 <= t. An ack
       handshaked in t-1 or t is applied after that decision, so the decision works against
       the request in flight and its after-ack flags are handled by the ack.
   * - Ack and fill on one instrument in one resolution cycle
     - The ack is applied first, then the fill sets refresh and the replay bit.
   * - Fill and update on one instrument
     - The update's snapshot includes fills with f <= u. Fills with u < f <= u+19 give outcome
       position.
   * - Fill and replay
     - As for a book update, with u the replay's entry cycle. The fill sets the replay bit in
       f+2, and that set survives a replay entering in f+2, so a later replay always sees the
       fill.
   * - Fill pull and a side in flight
     - The pull comes after the ack and the fill of its cycle. It sets a forced cancel after ack
       on a side still in flight, whatever its request, and a forced owed cancel on a side that
       the ack of that cycle left live. A forced cancel after ack is cleared only by its ack.
   * - Fill and decision on one refresh flag
     - The fill's set wins.
   * - Replay and book update of one instrument, replay first
     - Both are used. The replay does not change the sequence state, so the book update gets
       the verdict it would get alone. The replay's decision comes first and the update's
       decision sees it.
   * - Replay and book update of one instrument, book update first
     - A replay entering 1 to 3 cycles after a book update with verdict accepted or gap is
       dropped (outcome stale) and sets the replay bit again. After a stale book update the
       replay is passed.
   * - Replay and book handshake in one cycle
     - Never. The replay waits for a cycle without a book handshake.
   * - Commit and update or replay
     - Entries in cycle c+1 or later use the new record. The replay bits set at the end of c+1
       survive an entry in c+1, so every flipped instrument is replayed under the new record.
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
     - The decision of the first killed resolution (k+2) already issues and sets nothing.
   * - Kill and ack
     - An ack applied in k+2 or later cancels its side if the side is live after it, even
       without cancel after ack, and sets no replay bit for requote after ack. A reject still
       sets the replay bit.
   * - Kill and a queued new or replace
     - Withdrawn at the head of the direct queue from k+2 on. A beat already valid on the port
       completes and its ack leads to the cancel.
   * - Starvation and update
     - An entry of the instrument clears its mark at the end of the entry cycle. A scanner
       cancel tried after that cycle finds the side no longer owed, unless its owed flag is set.
   * - Scanner and decision in one resolution cycle
     - The decision comes first. The scanner issues no cancel for the instrument being
       resolved.
   * - Ack path and scanner in one cycle
     - The ack path's cancel joins the release queue first and counts against the scanner's
       limit.
   * - Error set and clear in one cycle
     - The bit stays set.
   * - Counter clear and event
     - An event reported in the cycle before the clear's handshake is lost. Later events count.
   * - Position read-back and POS_VALUE write in one cycle
     - The read-back result wins.
   * - GLOBAL_DEPTH write and token take in one cycle
     - Order free.

Properties you can rely on
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every request satisfies these at the port:

* No bid is at or above the best ask, and no ask is at or below the best bid, of the update that
  produced it.
* Every price of a new or replace is a multiple of the tick of its band in the record that the
  producing update used.
* At most one request per side of an instrument is in flight. A side's request is issued only
  after the ack of its previous request has handshaked.
* Every request carries exactly one generation, that of its producing update or replay, and the
  low 24 bits of that update's sequence number. A cancel from the ack path or the scanner
  carries the generation current when it was issued and sequence 0. A new or replace has the
  price and size of that update's desired quote for its side. A cancel carries the price and
  size of the live quote.
* A new goes only to a side that is not live and a replace only to a side that is live.
* No new or replace beat becomes valid 4 or more cycles after a kill write.
* A cancel is never dropped. A side that a decision, the ack path, the limit pull, the
  starvation rule or the kill means to cancel stays owed or marked cancel after ack until its
  cancel is issued or an ack leaves it not live.
* Once the kill has drained, no side is live.

Known limitations
~~~~~~~~~~~~~~~~~

* Acks for requests sent before a reset are dropped as bad acks, so order entry must be reset
  with the engine.
* A book stream that delivers a beat in every cycle holds replays off. A starved instrument then
  loses its quotes rather than quoting on an old record, position or mode, and quotes again
  when its replay or its next book update enters.
* A replay requotes from the latest book record of its instrument, however old that record is.

Order-book builder
------------------

The order-book builder takes a normalized market-by-order feed, keeps every live order and the
price levels they form for up to 1,024 instruments, and publishes a three-level book record
whenever the published view of an instrument changes. Its record is the quote engine's book
record bit for bit, so the builder can drive the engine's book port directly, but it is a
block of its own with its own top (``tmq_book_top``), file list (``rtl/tmq_book.f``),
package (``tmq_book_pkg``), registers and register header (``include/tmq_book_regs.h``).

Every message passes one fixed-latency pipeline in arrival order. The large tables are
one-port RAMs, so the pipeline works in slots of two cycles and takes one message every two
cycles (a replace takes two slots). Orders live in a hashed table of four-way sets with a
small stash, and the levels of each instrument side are kept as a sorted array of the best
D levels with the rest of the side's quantity held as one unranked amount. Everything is
synchronous to ``clk`` (575 MHz), and every time below is counted in cycles of that clock.

Builder sizes
~~~~~~~~~~~~~

The sizes are fields of the configuration struct ``tmq_book_pkg::cfg_t``, passed to the top as
the parameter ``CFG``. The message and record structs are the type parameters ``msg_t`` and
``book_t``.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Default
     - Meaning
   * - ``instruments``
     - 1,024
     - Instruments served, numbered from 0. At most 1,024.
   * - ``sets``
     - 4,096
     - Sets of the order table, a power of two (S below)
   * - ``ways``
     - 4
     - Ways of each set
   * - ``stash``
     - 16
     - Entries of the fully associative stash
   * - ``levels``
     - 16
     - Ranked levels per instrument side (D below), at least 3

At the default size the table holds 16,384 orders in its sets and 16 in the stash.

Builder reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_ni`` is an asynchronous active-low reset, and its release is synchronized inside the
builder by two flops. There is one clock domain, so there is no partial reset. A reset
empties every book, forgets the last feed sequence number, clears ERROR and every counter, and
starts every instrument's output sequence numbers again from 1. After the release, the
builder runs an initialization sweep that writes every order set and every level row. It
takes S cycles at most (4,096 at the default size).

Counting the first cycle after the rising edge of ``rst_ni`` as cycle 0:

* While ``rst_ni`` is low, every ready and valid output of the builder is low.
* No AXI ready is high before cycle 2. ``s_axi_arready`` is high from cycle 2 while no read is
  waiting. ``s_axi_awready`` and ``s_axi_wready`` rise together for one cycle, the cycle after
  the one in which ``s_axi_awvalid`` and ``s_axi_wvalid`` are both high, so a write held valid
  through reset is accepted in cycle 3. Reads return normally during the sweep. A command
  written during the sweep gets SLVERR and does nothing (`Builder commands`_).
* ``msg_ready_o`` stays low until the sweep has ended and rises no later than cycle S + 16.
  STATUS bit 0 reads 1 from the cycle in which ``msg_ready_o`` first rises. A message held
  valid through the sweep is accepted in the first cycle in which ``msg_ready_o`` is high.
* ``book_valid_o`` stays low until a message or command has published a record.

Because a reset restarts the output sequence numbers, a consumer that drops records whose
sequence number is not newer than the last it saw, like the quote engine, must be reset
together with the builder. A clear or a clear-all never resets the numbers.

Builder ports
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 52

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
   * - ``msg_valid_i``, ``msg_ready_o``, ``msg_i``
     - 256
     - in
     - Feed messages, one per beat (`Message record`_)
   * - ``book_valid_o``, ``book_ready_i``, ``book_o``
     - 448
     - out
     - Book records, one per beat, the quote engine's book record (`Book record`_)
   * - ``s_axi_*``
     - 32
     - slave
     - AXI4-Lite configuration port, 12-bit byte address (`Builder registers`_)

Both streams use valid and ready. A transfer (handshake) happens in a cycle in which valid and
ready are both high at the rising edge that ends it. The builder raises ``book_valid_o`` only
with a complete record and holds valid and the data stable until the handshake. It never
drops, merges or reorders records, whatever ``book_ready_i`` does. A source must likewise hold
``msg_valid_i`` and ``msg_i`` stable until the handshake.

Message record
~~~~~~~~~~~~~~

Reserved bits are ignored. Prices are unsigned integers in minimum increments, and quantities
are unsigned.

.. list-table::
   :header-rows: 1
   :widths: 15 18 67

   * - Bits
     - Field
     - Meaning
   * - 255:238
     - reserved
     -
   * - 237:235
     - kind
     - 0 add, 1 execute, 2 cancel, 3 delete, 4 replace, 5 clear; 6 and 7 are unknown
   * - 234:225
     - instrument
     - Instrument number
   * - 224
     - side
     - 0 bid, 1 ask (add only)
   * - 223:192
     - feed_seq
     - Feed sequence number
   * - 191:128
     - reference
     - Order reference (for a replace, the order that is replaced)
   * - 127:64
     - new_reference
     - Reference of the new order (replace only)
   * - 63:32
     - price
     - Price (add and replace)
   * - 31:0
     - quantity
     - Quantity (add, execute, cancel and replace)

The kinds act as follows on an order that the builder holds (a live order, `Order table`_).

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Kind
     - Effect
   * - add
     - Stores a new order with the message's reference, instrument, side, price and quantity,
       and adds the quantity to the level at that price.
   * - execute
     - Reduces the order by the message's quantity and takes the same quantity from its
       level. An order that reaches zero is removed.
   * - cancel
     - As execute. The two kinds differ only in the counter they move.
   * - delete
     - Removes the order and takes its remaining quantity from its level.
   * - replace
     - Removes the order, as delete, and stores a new order under ``new_reference`` at the
       message's price and quantity, on the instrument and side of the removed order.
   * - clear
     - Empties both sides of the instrument and removes all its orders.

For every kind but add, the stored order governs: its instrument, side and price are used,
and the message's side and price are ignored. A message whose instrument differs from the
stored one is counted as a mismatch (`Message outcomes`_) and otherwise acts normally.

Record fields
~~~~~~~~~~~~~

The record is the quote engine's book record (448 bits, `Book record`_ in the quote engine's
chapter). The builder fills it as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Bits
     - Field
     - Value
   * - 447:426
     - reserved
     - 0
   * - 425:416
     - instrument
     - Instrument number
   * - 415:384
     - seq_num
     - Output sequence number of the instrument, 1 for its first record after reset and one
       more for each further record of that instrument, modulo 2^32
   * - 383:192
     - bid[0..2]
     - The published bid levels, best first, each a 32-bit price and a 32-bit quantity
   * - 191:0
     - ask[0..2]
     - The published ask levels, best first

A level that the published view does not hold has price 0 and quantity 0. A level's
quantity is its aggregate quantity, saturated to 2^32 - 1.

Feed sequence and message checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every accepted message goes through the checks below in this order. The first check that
drops a message decides its fate. A message moves exactly one counter of STALE, DROP_KIND,
DROP_RANGE, DROP_ZERO and the kind counters ADD to CLEAR, and a message whose sequence number
leaves a gap moves GAP as well, whether it is dropped later or enters the pipeline.

1. Sequence. The builder keeps the feed sequence number of the last message that passed this
   check. Let diff be ``feed_seq`` minus that number, modulo 2^32, read as a signed 32-bit
   value. If diff is 0 or negative, the message is stale: it is dropped and counted (STALE,
   ERROR stale). If diff is 2 or more, the gap is counted (GAP, ERROR gap), and the message
   goes on. In both the gap and the in-order case (diff of 1) the last number becomes
   ``feed_seq``. The first message after reset passes with no stale or gap check. Register
   commands do not take part. The builder does not recover from a gap: the feed handler
   does, and clears of the affected instruments reset their books.
2. Kind. A kind of 6 or 7 is dropped and counted (DROP_KIND, ERROR drop).
3. Instrument. An instrument of ``instruments`` or more is dropped and counted (DROP_RANGE,
   ERROR drop). This cannot happen at 1,024 instruments.
4. Quantity. An add, execute, cancel or replace with a quantity of 0 is dropped and counted
   (DROP_ZERO, ERROR drop).
5. Otherwise the message is counted by its kind (ADD to CLEAR) and enters the pipeline.

A dropped message changes nothing else and publishes nothing.

Order table
~~~~~~~~~~~

The order table holds orders in S sets of ``ways`` ways, plus a fully associative stash of
``stash`` entries. The set of a reference is the XOR fold of its 64 bits: with s = log2(S),
the reference is cut into s-bit pieces from bit 0 upwards, the last piece zero-extended, and
the pieces are XORed together. At the default size (s = 12) the pieces are bits 11:0, 23:12,
35:24, 47:36, 59:48 and 63:60. Exchanges allocate references mostly in sequence, so
consecutive references fall into consecutive sets.

An order is live from the add that stores it until its removal or a clear of its instrument.
Every lookup compares a reference with the ways of its set and with every stash entry. An add
whose reference is not live is stored in the lowest-numbered free way of its set, or, when
all ways of the set hold live orders, in the lowest-numbered free stash entry. When the stash
is full too, the add is not stored (table full, below). A removed order frees its way or
stash entry at once. A reference is live at most once.

A clear retires every order of its instrument at once. Each instrument has a 16-bit epoch
that the clear increments, and a way holds the epoch of its instrument at the add. This gives
the one limit of the table: an order whose set is not written while its instrument is cleared
65,536 times can become live again. Any write to the set (an add, reduce or removal of any
order in it) frees the ways of cleared orders for good.

Level book
~~~~~~~~~~

Each instrument side keeps up to D ranked levels, sorted best first (bids by falling price,
asks by rising price), each with a price and an aggregate quantity. The side also keeps its
unranked quantity and, while that is nonzero, its unranked bound. The ranked levels are the
best levels of the side: every ranked level is strictly better than the bound, and every
order that no ranked level holds sits at or behind the bound. A price is better than another
on the bid side when it is higher, and on the ask side when it is lower.

Every operation that changes quantity applies an increase or a decrease of quantity q at
price p on one side.

An increase:

1. If a ranked level has price p, its quantity grows by q.
2. Otherwise, if the unranked quantity is 0 or p is better than the bound, the price is
   ranked:

   a. With fewer than D ranked levels, a new level (p, q) is inserted in order.
   b. With D ranked levels and p worse than the worst of them, q is added to the unranked
      quantity, and the bound becomes p if the unranked quantity was 0 or p is better than
      the bound.
   c. With D ranked levels and p better than the worst of them, the new level is inserted in
      order and the worst level leaves the array: its quantity is added to the unranked
      quantity, and the bound becomes its price.

3. Otherwise q is added to the unranked quantity, and the bound stays.

A decrease:

1. If a ranked level has price p and q is less than its quantity, the quantity shrinks by q.
   If q equals its quantity, the level is removed and the worse levels move up by one. If q is
   greater, the level is removed as well, and the instrument becomes inexact (level short).
2. Otherwise q is taken from the unranked quantity. When the unranked quantity reaches 0,
   the bound is cleared. If q is greater than the unranked quantity, the unranked quantity
   becomes 0, the bound is cleared and the instrument becomes inexact (level short).

A ranked level never comes back from the unranked quantity, because the builder does not know
the prices that make it up. Cases 2b, 2c and 3 of an increase each count one unranked push
(UNRANKED_PUSH).

A side is degraded while it has unranked quantity and fewer than three ranked levels. An
instrument is inexact after any of the events named inexact in `Message outcomes`_, and it
stays inexact until a clear of the instrument. Degraded ends by itself when the side again has
three ranked levels or its unranked quantity drains to 0.

Aggregate quantities are 48 bits wide. A level or unranked quantity can pass 2^48 - 1 only
through more than 65,536 orders of the largest quantity that the table could not store, which
is the limit of the level book.

Published view and records
~~~~~~~~~~~~~~~~~~~~~~~~~~

The published view of an instrument is its three best ranked levels on each side as the
record shows them, with quantities saturated to 32 bits and levels past the ranked count empty.
While the instrument is inexact, or either of its sides is degraded, the view is empty on both
sides, so that a consumer like the quote engine pulls its quotes. A change that saturation
hides is no change of the view.

Every operation that reaches the level book compares the view before it with the view after
it. When they differ, the instrument's output sequence number increments and a record with the
new view is published. When they are equal, nothing is published and the number stays. A
message therefore publishes at most one record. The records of an instrument carry consecutive
sequence numbers, and the records of all instruments leave in the order in which their
messages and commands entered.

A replace publishes once. Its two halves run in consecutive slots, the delete half publishes
nothing, and the add half compares the view after both halves with the view before the delete
half. A consumer never sees the book between the halves.

Message outcomes
~~~~~~~~~~~~~~~~

The table gives the outcome of every message that enters the pipeline. "Inexact" names the
instrument that becomes inexact; each row moves the counter and sets the ERROR bit named.

.. list-table::
   :header-rows: 1
   :widths: 18 30 34 18

   * - Message
     - Condition
     - Effect
     - Counter, ERROR bit
   * - add
     - Reference not live, free way or stash entry
     - Order stored, increase of the message's quantity at its price and side
     -
   * - add
     - Reference not live, set and stash full
     - Order not stored, increase applied all the same, message instrument inexact
     - TABLE_FULL, table full
   * - add
     - Reference live
     - Message dropped, message instrument inexact
     - DUPLICATE, duplicate
   * - execute, cancel
     - Live, quantity less than remaining
     - Remaining quantity reduced, decrease of the message's quantity
     -
   * - execute, cancel
     - Live, quantity equal to remaining
     - Order removed, decrease of the message's quantity
     -
   * - execute, cancel
     - Live, quantity greater than remaining
     - Order removed, decrease of the remaining quantity, stored instrument inexact
     - OVER_REDUCE, over-reduce
   * - delete
     - Live
     - Order removed, decrease of its remaining quantity
     -
   * - replace
     - Old reference live, new reference not live after the removal, room
     - Old order removed as by delete, new order stored on the old order's instrument and
       side at the message's price and quantity, increase applied, one record at most
     -
   * - replace
     - Old reference live, new reference live after the removal
     - Old order removed, new order dropped, old order's instrument inexact
     - DUPLICATE, duplicate
   * - replace
     - Old reference live, no room for the new order
     - Old order removed, new order not stored, increase applied, old order's instrument
       inexact
     - TABLE_FULL, table full
   * - execute, cancel, delete, replace
     - Reference not live
     - Nothing changes but the message instrument becomes inexact (a replace is counted once)
     - UNKNOWN, unknown
   * - execute, cancel, delete, replace
     - Live, stored instrument differs from the message's
     - As the rows above, on the stored instrument
     - MISMATCH, mismatch (as well)
   * - clear
     - Always
     - Both sides emptied, inexact cleared, every order of the instrument retired, output
       sequence number kept
     -

Decreases that find less quantity than they take make the instrument inexact as given in
`Level book`_ (LEVEL_SHORT, ERROR level short). Because the order table governs every decrease,
this happens only past the limits in `Builder limits`_.

Operations of register commands act as follows. A clear command acts as a clear message. A
query reads the instrument's status into the query registers and changes nothing. Neither
moves a message counter.

Rate, slots and credit
~~~~~~~~~~~~~~~~~~~~~~

The pipeline starts an operation in the first cycle of a slot, and slots begin every other
cycle at a fixed phase. ``msg_ready_o`` is high only in the first cycle of a slot, so the
builder accepts at most one message every two cycles, and after a replace that enters the
pipeline it accepts nothing for the three cycles that follow (the add half takes the next
slot). A replace that the checks of `Feed sequence and message checks`_ drop takes one slot
only. With ``book_ready_i``
high and no command waiting, ``msg_ready_o`` is high in every slot after the sweep, so one
message every two cycles and one replace every four are sustained whatever the mix of
instruments, sets and kinds.

The builder has a record FIFO of 8 entries. A message or command enters only while the
FIFO's free entries exceed the operations in flight that can still publish, so a record
always has room when it is published. With ``book_ready_i`` low, the builder therefore takes
messages until 8 records are held or owed, and then holds ``msg_ready_o`` low until records
leave. Commands wait for the same credit.

Latency
~~~~~~~

With the message handshake in cycle 0, ``book_ready_i`` high and the FIFO empty, the record
that a message publishes is valid on ``book_o`` no later than cycle 16, and that of a replace
no later than cycle 18. The builder's own pipeline gives the same latency to every message.

Builder registers
~~~~~~~~~~~~~~~~~

The AXI4-Lite slave runs on ``clk`` with 32-bit data and a 12-bit byte address. Use
word-aligned addresses. ``s_axi_awprot``, ``s_axi_arprot`` and ``s_axi_wstrb`` are ignored, so
every write writes the whole word. The slave takes one write at a time, with the address and
data accepted together in one cycle, and one read at a time. A read returns the value that the
register holds in the cycle after its address handshake, and its data is valid no earlier than
that cycle. Registers of the builder:

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Address
     - Name
     - Access
     - Function
   * - 0x000
     - CONTROL
     - W
     - Bit 0: write 1 to clear every instrument (clear-all command). Bit 1: write 1 to clear
       the event counters. Reads 0.
   * - 0x004
     - STATUS
     - R
     - Bit 0: initialization done. Bit 1: a command is running. Bit 2: ERROR is not zero.
   * - 0x008
     - ERROR
     - R/W1C
     - Sticky error bits, below. Writing 1 to a bit clears it.
   * - 0x00C
     - CLEAR
     - W
     - Bits 9:0: instrument to clear (clear command). Reads 0.
   * - 0x010
     - QUERY
     - R/W
     - Bits 9:0: instrument whose status to read (query command). Reads the instrument of
       the last query.
   * - 0x014
     - QUERY_BOOK
     - R
     - Status of the queried instrument: bits 4:0 bid ranked count, 12:8 ask ranked count,
       16 bid unranked quantity present, 17 ask unranked quantity present, 18 bid degraded,
       19 ask degraded, 20 inexact
   * - 0x018
     - QUERY_ORDERS
     - R
     - Bits 15:0: live orders of the queried instrument that the table holds
   * - 0x01C
     - QUERY_SEQ
     - R
     - Output sequence number of the queried instrument's last record, 0 if none since reset
   * - 0x020
     - SIZE
     - R
     - Bits 15:0: ``instruments``. Bits 23:16: ``levels``.
   * - 0x100 + 4 i
     - counter i
     - R
     - Counters, below

Every other address is unmapped: a read returns 0 and a write does nothing, both with OKAY. A
write to a read-only register does nothing and gets OKAY. Bits above a register's fields read as
0 and are ignored when written, so CLEAR and QUERY take the instrument from bits 9:0 alone.
QUERY and the three query result registers read 0 after reset until the first query completes,
and a refused query leaves them unchanged.

ERROR bits: 0 stale, 1 gap, 2 drop (unknown kind, instrument out of range or zero
quantity), 3 unknown reference, 4 duplicate, 5 mismatch, 6 table full, 7 over-reduce, 8 level
short. A bit set by an event in the cycle in which a write clears it stays set.

Counters are 32 bits wide and wrap, except LIVE and LIVE_PEAK, which cannot pass 2^15.
Counter i sits at 0x100 + 4 i.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - i
     - Name
     - Counts
   * - 0
     - ADD
     - Add messages that entered the pipeline
   * - 1
     - EXECUTE
     - Execute messages that entered
   * - 2
     - CANCEL
     - Cancel messages that entered
   * - 3
     - DELETE
     - Delete messages that entered
   * - 4
     - REPLACE
     - Replace messages that entered
   * - 5
     - CLEAR
     - Clear messages that entered (not clear commands)
   * - 6
     - STALE
     - Stale messages dropped
   * - 7
     - GAP
     - Sequence gaps
   * - 8
     - DROP_KIND
     - Messages of unknown kind dropped
   * - 9
     - DROP_ZERO
     - Messages with zero quantity dropped
   * - 10
     - DROP_RANGE
     - Messages with an instrument out of range dropped
   * - 11
     - UNKNOWN
     - Messages whose reference is not live
   * - 12
     - DUPLICATE
     - Adds, and replaces' new orders, whose reference is live
   * - 13
     - MISMATCH
     - Messages whose instrument differs from the stored order's
   * - 14
     - TABLE_FULL
     - Orders not stored for lack of room
   * - 15
     - OVER_REDUCE
     - Executes and cancels larger than the remaining quantity
   * - 16
     - LEVEL_SHORT
     - Decreases larger than the level or unranked quantity they take from
   * - 17
     - UNRANKED_PUSH
     - Increases that added to an unranked quantity
   * - 18
     - RECORDS
     - Records published
   * - 19
     - LIVE
     - Live orders that the table holds now
   * - 20
     - LIVE_PEAK
     - Highest value of LIVE

An event is in the counters and ERROR no later than cycle 16 after the handshake of its
message, so read them after the builder has been idle for 16 cycles. Writing 1 to CONTROL bit
1 sets counters 0 to 18 to 0 and LIVE_PEAK to LIVE, at the end of the write's handshake cycle.
Events of that cycle are lost to the counters.

Builder commands
~~~~~~~~~~~~~~~~

A write of CONTROL bit 0 (clear-all), of CLEAR or of QUERY is a command. A command enters the
pipeline as one operation in a slot of its own (clear-all as one clear per instrument, in
instrument order), under the same credit as a message. From the cycle after the command's
write handshake until its last operation has entered, ``msg_ready_o`` is low, so a message
accepted in or before the handshake cycle enters before the command and one accepted later
enters after it.

The write response waits until the command's last operation has entered the pipeline, and for
a query until its result is in QUERY_BOOK, QUERY_ORDERS and QUERY_SEQ. STATUS bit 1 is set
from the cycle after the write handshake until the response is valid. A command gets SLVERR
and does nothing when it is written during the initialization sweep, or when CLEAR or QUERY
names an instrument of ``instruments`` or more. A refused command neither lowers
``msg_ready_o`` nor sets STATUS bit 1. A write of CONTROL with bit 0 clear and
bit 1 set is not a command and is never refused. With both bits set, the counters are cleared
even when the clear-all is refused.

Each clear of a clear-all acts as a clear message of its instrument: it publishes an empty
record if the instrument's view was not already empty, and the output sequence numbers go on.
A clear-all of 1,024 instruments takes at least 2,048 cycles.

Where operations meet
~~~~~~~~~~~~~~~~~~~~~

The builder processes operations in the order in which they enter, and the result is exactly
that of processing them one at a time in that order. The table names the cases where
operations meet on one resource.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Operations on one set, or on one instrument, in consecutive slots
     - Each sees every effect of the one before it (one-at-a-time result).
   * - An operation in the slot after a clear of its instrument
     - It sees the empty book and none of the instrument's orders.
   * - The two halves of a replace
     - They take consecutive slots, nothing enters between them, and they publish at most one
       record, after both.
   * - A replace whose new reference equals its old one
     - The old order is removed and the new one stored under the same reference.
   * - A message and a command
     - Ordered by entry as given in `Builder commands`_. A clear or query command that
       follows a message sees its effects.
   * - Records and the FIFO with ``book_ready_i`` low
     - Records wait in the FIFO in publication order. No record is dropped, merged or
       reordered, and ``msg_ready_o`` stays low while no credit is left.
   * - A command waiting for credit
     - Its write response waits too, and no message enters before it.
   * - A write to ERROR and a new error in the same cycle
     - The bit stays set.
   * - A counter clear and an event in the same cycle
     - The event is lost to the counters.
   * - Reads of counters, STATUS and ERROR during traffic
     - A read sees every event at least 16 cycles older than its address handshake. Which of
       the younger events it sees is free.

Builder limits
~~~~~~~~~~~~~~

* An order whose set is not written while its instrument is cleared 65,536 times can become
  live again (`Order table`_). Its removal then takes quantity that the level book no longer
  holds, so it counts a level short, and LIVE and QUERY_ORDERS are wrong from then on until a
  reset.
* Every 64-bit value, 0 included, is a valid order reference.
* A level or unranked quantity can wrap past 2^48 - 1 only as given in `Level book`_.
* The builder does not recover from a feed gap on its own.
* After a reset the output sequence numbers restart from 1, so the consumer must be reset
  with the builder.

Pre-trade risk gate
-------------------

The pre-trade risk gate sits inline between an order source, such as the quote engine, and
order entry. Every request that the source sends is either forwarded to order entry unchanged or
answered by the gate itself with a reject. Acks and fills from order entry pass back through the
gate to the source unchanged, and on the way they update the gate's view of every instrument's
position and open orders, which the checks of later requests use. The gate's records are the
quote engine's request, ack and fill records bit for bit, so it can be placed between the engine
and order entry without a change to either. It is a block of its own with its own top
(``tmq_risk_top``), file list (``rtl/tmq_risk.f``), package (``tmq_risk_pkg``), registers and
register header (``include/tmq_risk_regs.h``).

All work passes one ordered event pipeline that issues at most one event a cycle. An event is a
request, an ack, a fill, a register command or a kill conversion (`Gate kill`_). Per-instrument
limits and state are held in RAMs with one row per instrument, and back-to-back events of one
instrument see each other's effects. The result of every event is exactly that of processing
the events one at a time in issue order, except for the open notional and the rate bucket, which
are defined by issue cycle. Everything is synchronous to ``clk`` (575 MHz), and every time below
is counted in cycles of that clock.

Gate sizes
~~~~~~~~~~

The sizes are fields of the configuration struct ``tmq_risk_pkg::cfg_t``, passed to the top as
the parameter ``CFG``. The request, ack and fill structs are the type parameters ``req_t``,
``ack_t`` and ``fill_t``.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Default
     - Meaning
   * - ``instruments``
     - 1,024
     - Instruments served, numbered from 0. At most 1,024.
   * - ``request_depth``
     - 16
     - Requests that can be in the gate at once, each counted from its input handshake until
       it leaves the request port, its reject is written or it is converted by the kill
   * - ``ack_depth``
     - 16
     - Entries of the ack FIFO beyond those of the requests. The ack FIFO holds
       ``request_depth`` + ``ack_depth`` entries.
   * - ``fill_depth``
     - 16
     - Entries of the fill FIFO

Gate reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_ni`` is an asynchronous active-low reset, and its release is synchronized inside the gate
by two flops. There is one clock domain, so there is no partial reset. After the release, the
gate runs an initialization sweep that writes every limit row and every state row to zero in
parallel. The sweep takes ``instruments`` cycles.

Counting the first cycle after the rising edge of ``rst_ni`` as cycle 0:

* While ``rst_ni`` is low, every ready and valid output of the gate is low.
* No AXI ready is high before cycle 2. ``s_axi_arready`` is high from cycle 2 while no read is
  waiting. ``s_axi_awready`` and ``s_axi_wready`` rise together for one cycle, the cycle after
  the one in which ``s_axi_awvalid`` and ``s_axi_wvalid`` are both high, so a write held valid
  through reset is accepted in cycle 3. Reads return normally during the sweep. A command
  written before the sweep has ended gets SLVERR and does nothing (`Gate commands`_). A write
  of CONTROL is never refused, so the kill can be set or cleared during the sweep.
* ``req_ready_o``, ``ack_ready_o`` and ``fill_ready_o`` stay low until the sweep has ended.
  STATUS bit 0 and the three readies are high no later than cycle ``instruments`` + 16 (1,040
  at the default size), and no input ready is high before STATUS bit 0 reads 1. The bit and
  the readies need not rise in the same cycle. A beat held valid through the sweep is accepted in the first
  cycle in which its ready is high.
* ``req_valid_o``, ``ack_valid_o`` and ``fill_valid_o`` stay low until the sweep has ended.

A reset leaves the gate as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - State
     - After reset
   * - Limit rows
     - All zero, so every instrument is disabled
   * - Positions and sides
     - 0, no side live or in flight
   * - Open notional G, credit limit
     - 0
   * - Tokens, refill, burst
     - 0
   * - CONTROL, staging registers, QUERY and the query results
     - 0
   * - STATUS query done
     - 0
   * - Counters
     - 0

The gate therefore fails closed. Until you write an instrument's limit record, every new and
replace for it is rejected as DISABLED, and until you set the credit limit and the bucket, every
new and replace that passes the earlier checks fails CREDIT or RATE. Cancels pass from the end
of the sweep on.

A reset of the gate alone forgets every order and position while orders may still rest at the
exchange. Requests that are in the gate when the reset comes are lost without an answer, so the
source must treat a reset of the gate as the loss of every answer it still waits for. Reset the
source together with the gate, or let it cancel by slot. After the reset, acks of earlier
requests pass as acks with nothing in flight (ACK_IDLE), cancels pass because they are checked
only for MALFORMED and IN_FLIGHT, and new and replace requests fail DISABLED until software has
written the limits again. Software reloads the positions with POSITION_LOAD.

A reset of the source alone leaves the gate's sides live or in flight. A new for a live side
fails LIVE and every request for a side in flight fails IN_FLIGHT until order entry's acks
return or software resets those sides with RESET (`Gate commands`_).

Gate ports
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 52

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
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     - 128
     - in
     - Requests from the source (`Request record`_)
   * - ``req_valid_o``, ``req_ready_i``, ``req_o``
     - 128
     - out
     - Forwarded requests to order entry, unchanged
   * - ``ack_valid_i``, ``ack_ready_o``, ``ack_i``
     - 64
     - in
     - Acks from order entry (`Ack record`_)
   * - ``ack_valid_o``, ``ack_ready_i``, ``ack_o``
     - 64
     - out
     - Acks to the source, unchanged, merged with the gate's rejects (`Reject ack`_)
   * - ``fill_valid_i``, ``fill_ready_o``, ``fill_i``
     - 64
     - in
     - Fills from order entry (`Fill record`_)
   * - ``fill_valid_o``, ``fill_ready_i``, ``fill_o``
     - 64
     - out
     - Fills to the source, unchanged
   * - ``kill_i``
     - 1
     - in
     - Kill, synchronous to ``clk`` and level sensitive, ORed with CONTROL bit 0
       (`Gate kill`_)
   * - ``s_axi_*``
     - 32
     - slave
     - AXI4-Lite configuration port, 12-bit byte address (`Gate registers`_)

All six streams use valid and ready. A transfer (handshake) happens in a cycle in which valid
and ready are both high at the rising edge that ends it. The gate raises an output valid only
with a complete beat and holds valid and the data stable until the handshake. It never
withdraws a beat, and it never drops, merges or reorders the beats of a stream, whatever the
output readies do. A source must likewise hold an input's valid and data stable until the
handshake.

Gate records
~~~~~~~~~~~~

The gate's records are the quote engine's request record (`Request record`_), ack record
(`Ack record`_) and fill record (`Fill record`_), bit for bit. Forwarded requests, acks and
fills leave exactly as they arrived, reserved bits, generation and sequence number included.
The gate reads only the fields below.

.. list-table::
   :header-rows: 1
   :widths: 12 12 14 62

   * - Record
     - Bits
     - Field
     - Use in the gate
   * - request
     - 127:126
     - kind
     - 1 new, 2 replace, 3 cancel. Kind 0 is malformed.
   * - request
     - 125
     - side
     - 0 bid, 1 ask
   * - request
     - 124:114
     - slot
     - Must equal 2 * instrument + side
   * - request
     - 113:104
     - instrument
     - Row of the limits and state
   * - request
     - 63:32
     - price
     - p below, unsigned (new and replace)
   * - request
     - 31:0
     - quantity
     - q below, unsigned (new and replace)
   * - ack
     - 31:21
     - slot
     - Must equal 2 * instrument + side
   * - ack
     - 20:11
     - instrument
     - Row of the state
   * - ack
     - 10
     - side
     - Side whose request is answered
   * - ack
     - 9:8
     - status
     - 0 accepted, 1 reject (unknown order), 2 reject (other), 3 handled as 2
   * - fill
     - 42:33
     - instrument
     - Row of the state
   * - fill
     - 32
     - side
     - Side whose orders the fill reduces
   * - fill
     - 31:0
     - quantity
     - d below, signed change of the position

Reject ack
^^^^^^^^^^

A request that fails a check is not forwarded. The gate answers it on ``ack_o`` with a reject,
an ack record filled as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Bits
     - Field
     - Value
   * - 63:32
     - reserved
     - 0
   * - 31:21
     - slot
     - The request's slot, as received
   * - 20:11
     - instrument
     - The request's instrument, as received
   * - 10
     - side
     - The request's side, as received
   * - 9:8
     - status
     - 2, reject (other)
   * - 7:0
     - reason
     - Reason code, 1 to 13 (`Checks and reasons`_)

Order entry's acks carry 0 in bits 7:0, or a code of order entry's own outside 1 to 13 (the
order-entry engine's rejects carry 33 to 38 and 128 to 255), so a value from 1 to 13 there marks a
reject of the gate.
The quote engine ignores the field and takes the reject as a reject (other). Every request gets
exactly one answer, its own reject or order entry's ack of the forwarded request, except that a
reset of the gate loses the answers of requests inside it.

Orders and sides
~~~~~~~~~~~~~~~~

An order is named by its side index, slot = 2 * instrument + side, as in the quote engine. A
side holds at most one live order and has at most one request in flight. Records that break
the rules below are malformed.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Record
     - Malformed when
     - Outcome
   * - request
     - Kind 0, slot not equal to 2 * instrument + side, or instrument at or above
       ``instruments``
     - Rejected with reason MALFORMED
   * - ack
     - Slot not equal to 2 * instrument + side, or instrument at or above ``instruments``
     - Passed unchanged and counted (ACKS, ACK_MALFORMED), no state change
   * - fill
     - Instrument at or above ``instruments``
     - Passed unchanged and counted (FILLS, FILL_MALFORMED), no state change

The status of an ack never makes it malformed, and the sign of a fill's quantity is not
checked against its side.

Checks and reasons
~~~~~~~~~~~~~~~~~~

A new or replace is checked against reasons 1 to 13, a cancel against reasons 1 and 2 only. The
reported reason is the first that fails, and a request with no failing reason passes and is
forwarded. A rejected request changes no state, takes no token and adds nothing to the open
notional. Below, p and q are the request's price and quantity, n = p * q is their exact product,
and the state and limit row are those of the request's instrument as the request sees them
(`Processing order`_). The other side is the opposite side of the same instrument.

.. list-table::
   :header-rows: 1
   :widths: 6 14 14 66

   * - Code
     - Reason
     - Applies to
     - Fails when
   * - 1
     - MALFORMED
     - all
     - The request is malformed (`Orders and sides`_)
   * - 2
     - IN_FLIGHT
     - all
     - The side's flight is not NONE
   * - 3
     - LIVE
     - new
     - The side is live
   * - 4
     - KILL
     - new, replace
     - The kill is seen in the request's commit cycle (`Gate kill`_)
   * - 5
     - DISABLED
     - new, replace
     - The limit row is not enabled
   * - 6
     - QUANTITY
     - new, replace
     - q = 0 or q > max_quantity
   * - 7
     - PRICE
     - new, replace
     - p = 0, or a bid with p > reference + collar, or an ask with p < reference - collar
   * - 8
     - NOTIONAL
     - new, replace
     - n > max_notional, or n >= 2^48 whatever the limit
   * - 9
     - SELF_CROSS
     - new, replace
     - The row's self_cross is set, and a bid has p >= Lp of the other side while that side is
       live, or p >= Fp of the other side while its flight is NEW or REPLACE. For an ask, p <=
       Lp of the other side while it is live, or p <= Fp while its flight is NEW or REPLACE.
   * - 10
     - LONG
     - bid new, replace
     - P + O + q > long_limit, with O of the bid side
   * - 11
     - SHORT
     - ask new, replace
     - O + q - P > short_limit, with O of the ask side
   * - 12
     - CREDIT
     - new, replace
     - G_seen + n > credit_limit (`Open notional`_)
   * - 13
     - RATE
     - new, replace
     - T < 0x10000, less than one token (`Rate bucket`_)

Every sum and compare is exact, on signed values where P takes part. reference + collar is a
33-bit sum, and reference - collar may be negative, in which case an ask has no lower bound.
A new or replace that passes takes one token. Cancels take none and are never checked for
RATE.

LIVE applies to a new only, so a replace of a side that the gate does not hold live is checked
like a new and forwarded, and order entry answers it. No limit, no kill and no part of the
gate's view of the side stops a cancel. A cancel of an order that the gate counts as gone is
forwarded, and order entry answers it. LONG applies to bids and SHORT to asks only, so a
request that reduces a breached position is never trapped by the limit it breaches.

State and its updates
~~~~~~~~~~~~~~~~~~~~~

Each instrument's state row holds its position and the state of both sides.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Field
     - Bits
     - Meaning
   * - P (position)
     - 48
     - Signed position, saturating at -2^47 and 2^47 - 1
   * - live
     - 1
     - The side holds a live order at order entry
   * - flight
     - 2
     - Request in flight: 0 NONE, 1 NEW, 2 REPLACE, 3 CANCEL
   * - L (live quantity)
     - 32
     - Remaining quantity of the live order
   * - Lp (live price)
     - 32
     - Price of the live order
   * - O (open quantity)
     - 33
     - L plus the quantity of a new or replace in flight
   * - Fp (flight price)
     - 32
     - Price of the new or replace in flight

The quantity in flight is F = O - L. A replace in flight counts both the old order and the new
one until its ack, because the gate cannot know which of the two the exchange fills first. The
following hold after every event: O >= L, O = L unless flight is NEW or REPLACE, and L = 0
when the side is not live.

The limit row holds enabled (1 bit), self_cross (1 bit), max_quantity (32), max_notional (48),
reference (32), collar (32), long_limit (32) and short_limit (32), all unsigned.

Every event changes only side s of its instrument and the position, as follows. Fields that a
row does not name keep their values.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Update
   * - new passes
     - O = O + q, flight NEW, Fp = p
   * - replace passes
     - O = O + q, flight REPLACE, Fp = p
   * - cancel passes
     - flight CANCEL
   * - request rejected
     - None
   * - ack status 0, flight NEW
     - live, L = O, Lp = Fp, flight NONE
   * - ack status 0, flight REPLACE
     - live, L = O - L, then O = L, Lp = Fp, flight NONE
   * - ack status 0, flight CANCEL
     - not live, L = 0, O = 0, flight NONE
   * - ack status 1, flight NEW
     - O = L, flight NONE
   * - ack status 1, flight REPLACE or CANCEL
     - not live, L = 0, O = 0, flight NONE
   * - ack status 2 or 3, flight not NONE
     - O = L, flight NONE
   * - ack, flight NONE
     - None, counted as ACK_IDLE
   * - kill conversion
     - O = L, flight NONE, as an ack of status 2
   * - fill of d, a = \|d\|
     - L = max(L - a, 0), O = max(O - a, 0), P = P + d saturated. The unmatched quantity
       max(a - O, 0), with O before the fill, is added to UNMATCHED.
   * - RESET command
     - not live, flight NONE, L = O = Lp = Fp = 0. P is kept.
   * - POSITION_LOAD command
     - P = the 48-bit value
   * - malformed ack or fill
     - None

A fill reduces the live order first and then the one in flight, which is what the two clamps
give. A fill of quantity 0 changes nothing but the FILLS counter. A fill that takes the position past -2^47 or 2^47 - 1 leaves it at that bound. A fill
never clears the live flag. L is the gate's count of what remains, and only an ack ends an
order.

Report order
~~~~~~~~~~~~

The updates above are exact only if the gate sees each side's acks and fills in the order in
which the exchange reported them. A fill of the old order of a replace that is applied after
the replace's ack would be taken from the new order, and the exposure would be undercounted.
Order entry must therefore offer a report (an ack or a fill) of a side only after every earlier
report of that side has been taken, that is, has handshaked on ``ack_i`` or ``fill_i``. Reports
of different sides may come in any order. The gate processes reports in handshake order, so
the two streams act as one ordered report stream for each side.

A fill can come before the ack of the order it fills, when the exchange filled a new order at
once. The updates cover this case, because the ack of the new then makes live only what
remains (L = O).

Processing order
~~~~~~~~~~~~~~~~

Processing order is part of the specification, because the checks depend on it. A reference
model reproduces it from the port handshakes alone. The handshake cycle h of an event is:

* for a request, an ack or a fill, the cycle of its input handshake,
* for a command, the cycle e in which the pipeline takes it, which is the cycle before
  ``s_axi_bvalid`` first rises for its write (`Gate commands`_),
* for a kill conversion, the cycle in which the request FIFO head is converted (`Gate kill`_).

Events are issued by these rules:

1. An event is pending from cycle h+1.
2. Pending events are ordered by h. Events with the same h are ordered kill conversion, ack,
   fill, command, request.
3. In each cycle c, the first pending event is issued, unless its instrument field equals that
   of the event issued in cycle c-1. In that case nothing is issued in c, and no younger event
   passes it (the interlock).
4. At most one event is issued a cycle, and in every other case a pending event is issued.

The interlock compares the 10-bit instrument fields whatever the kinds of the two events,
malformed events included. A kill conversion carries the instrument of its request, and
commands that name no instrument (CREDIT_LO, REFILL, BURST, TOKENS) carry instrument 0. With no
queueing, an event that handshakes in h is issued in h+1.

An event issued in cycle i passes these steps, and the gate's outputs follow from them:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - i+1
     - Limit and state rows read
   * - i+2
     - Stateless checks against the limit row
   * - i+3
     - Commit A, forwarding from the events issued just before
   * - i+4
     - Commit B: the kill is sampled, the decision and reason are made, G and the tokens are
       updated
   * - i+5
     - State written, counters moved, query results loaded, output FIFO written at the end of
       the cycle

A request issued in cycle i sees:

* the position and sides left by every event issued before i,
* the limit row of the last LIMIT_WRITE command issued before i, and the credit limit of the
  last CREDIT_LO command issued before i,
* the open notional G_seen(i) (`Open notional`_),
* the token count T(i) (`Rate bucket`_),
* kill_seen in cycle i+4 (`Gate kill`_).

Open notional
~~~~~~~~~~~~~

The open notional G is the sum over all sides of Lp * L + Fp * (O - L), in price increments
times quantity units. It is held exactly in 60 bits and never saturates. Because no order of
2^48 or more passes, G stays below 2^60.

A new or replace that passes adds n to G in its commit cycle, and every request issued after it
sees the add. Every other update that changes a side's term Lp * L + Fp * (O - L) is a release,
and it lowers G by the term before the update minus the term after it. A release is never
negative. The ack of a replace releases Lp * L of the old order, the ack of a new releases
nothing, and a RESET command or the ack of a cancel releases the whole term. A release takes
effect after its multiplier, R = 6 issue cycles later. The open notional that a request issued
in cycle j sees is therefore::

   G_seen(j) = (sum of n over the requests that passed and were issued before j)
             - (sum of the releases of the events issued in cycles up to j - 6)

A release by an event issued in cycle i is seen by the requests issued in i+6 or later and by
none issued earlier. G_seen is never below the exact G, so a request can fail CREDIT in the 6
cycles after a release that would have let it pass, and never the other way round.

A read of OPEN_NOTIONAL_LO returns bits 31:0 of the G register in the cycle of its address
handshake and latches bits 59:32 into OPEN_NOTIONAL_HI, so read LO first. Every effect of an
event, its releases included, is in the register for reads whose address handshake is 16 or
more cycles after the event's issue. Which younger events a read sees is free.

Rate bucket
~~~~~~~~~~~

One token bucket limits the new and replace requests of all instruments. The token count T is
32 bits in 1/65,536 token (16.16), the refill is 17 bits in 1/65,536 token a cycle, and the
burst is 16 bits in whole tokens. The bucket is defined in issue cycles, and it runs every cycle
whether or not an event is issued::

   T(c+1) = min(T(c) - take(c) + refill(c), burst(c) * 2^16)

where take(c) is 0x10000 when a request issued in cycle c passes and 0 otherwise, and the
arithmetic is exact. A new or replace issued in cycle c fails RATE when T(c) < 0x10000.

* A TOKENS command issued in cycle c sets T(c+1) to its value instead.
* A REFILL or BURST command issued in cycle c changes the refill or burst from cycle c+1, so
  T(c+1) still uses the old value.
* After reset T, the refill and the burst are 0, so no new or replace passes until you program
  them. With a burst of 0 none ever passes.

A refill above 0x10000 fills faster than tokens can be spent, because at most one request is
issued a cycle. A read of TOKENS whose address handshake is in cycle c returns T(c-4).

Credits and FIFOs
~~~~~~~~~~~~~~~~~

Each output has a FIFO followed by an output register that drives the port. An input stream
takes a beat only when the output FIFOs that its event may write have room for it, reserved at
the handshake as credit. After the handshake nothing but older events and the interlock can
delay an event, so no output stall reorders events.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Event
     - Takes at its handshake
     - Returned when
   * - request
     - One request credit and one ack credit
     - The request credit when the request leaves the request port, its reject is written or
       it is converted. The ack credit when the request leaves the request port, or, when its
       reject (or its conversion's reject) is written, when that reject leaves the ack port.
   * - ack
     - One ack credit
     - It leaves the ack port
   * - fill
     - One fill credit
     - It leaves the fill port
   * - command, kill conversion
     - Nothing
     - A conversion uses the credits its request holds

An input's ready is low while its stream lacks credit, and the request stream needs both of its
credits. A ready can also be low for other reasons, such as a full input register or an ack
credit kept for the ack stream. The gate promises only that a ready is low without credit and
before initialization has ended, and the sustained rates of `Gate latency`_. At most ``request_depth`` requests are in the gate at once. The ack FIFO holds
``request_depth`` + ``ack_depth`` entries, so every request that the request FIFO can hold has
room for its reject, and a stalled request port never stops acks or fills.

* With ``req_ready_i`` low, the beat on ``req_o`` keeps valid and its data, passed requests wait
  in the request FIFO, and ``req_ready_o`` falls once ``request_depth`` requests are in the
  gate. Acks, fills and rejects go on.
* With ``ack_ready_i`` low, acks and rejects wait in the ack FIFO in issue order, and
  ``ack_ready_o`` and ``req_ready_o`` fall when the ack credit is used up. Fills go on.
* With ``fill_ready_i`` low, fills wait in the fill FIFO, and ``fill_ready_o`` falls once
  ``fill_depth`` fills are held. Requests and acks go on.

Nothing is dropped when an output stalls. Each output stream keeps the order of its input
stream, and a reject enters the ack stream in issue order among order entry's acks.

Gate latency
~~~~~~~~~~~~

With an event's handshake in cycle h, no event pending before it and the output port ready, the
event is issued in h+1, its output FIFO is written at the end of h+6, the output register is
loaded in h+7, and the first beat is valid in h+8. This holds for a forwarded request, a reject,
an ack and a fill. The specification's target is 10 cycles.

The gate sustains one event a cycle over requests, acks and fills when the traffic is spread
over the instruments. With all traffic on one instrument, the interlock allows one event every
two cycles.

Gate kill
~~~~~~~~~

The kill is the OR of ``kill_i`` and CONTROL bit 0, registered once::

   kill_seen(c) = kill_i(c-1) OR CONTROL.KILL(c-1)

CONTROL bit 0 takes a written value in the cycle after the write handshake. So ``kill_i`` high in
cycle k gives kill_seen from k+1, and a kill write handshaked in cycle w gives kill_seen from
w+2. STATUS bit 1 shows kill_seen.

A new or replace issued in cycle i fails KILL when kill_seen(i+4) is high. Cancels are never
stopped by the kill.

The request FIFO feeds an output register that drives ``req_valid_o`` and ``req_o``. A passed
request is written at the end of cycle i+5 and is in the FIFO from i+6. In every cycle c:

1. If the output register is valid and ``req_ready_i`` is high, its beat leaves.
2. At most one of the following acts on the FIFO head:

   a. If kill_seen(c) is high, the head is a new or replace, and the gate's one-entry
      conversion buffer is empty at the start of c, the head is removed and converted. Cycle c
      is the conversion's handshake cycle. The buffer holds a conversion from its handshake
      until it is issued, so it is empty at the start of c when every earlier conversion was
      issued before c.
   b. Otherwise, if kill_seen(c) is low or the head is a cancel, and the output register is
      empty or its beat leaves in c, the head is loaded into the output register and offered
      from c+1.
   c. Otherwise the head stays.

A converted request becomes a kill conversion event. It is issued in order like any other
event, makes the update of an ack with status 2 (O = L, flight NONE), which releases its
quantity and notional, and leaves on ``ack_o`` as a reject with reason KILL, using the ack
credit that the request already holds. It is counted under REJECT_KILL. Cancels in the FIFO are
sent.

With ``kill_i`` rising in cycle k, no new or replace is loaded into the output register from k+1
on, so every beat offered from k+2 on is a cancel or the beat that was already offered. With a
kill write handshaked in w, the same holds from w+3. A beat already offered keeps valid and may
still leave, because the port never withdraws a beat. The specification's target is that from
4 cycles after the kill write's handshake or the rise of ``kill_i``, no new or replace beat is
offered and at most the one already offered leaves.

When kill_seen falls, the head is loaded again and new requests can pass. The gate never issues
requests of its own. Cancelling the live orders is the job of the source, whose cancels the gate
passes.

Gate registers
~~~~~~~~~~~~~~

The AXI4-Lite slave runs on ``clk`` with 32-bit data and a 12-bit byte address. Use
word-aligned addresses. ``s_axi_awprot``, ``s_axi_arprot`` and ``s_axi_wstrb`` are ignored, so
every write writes the whole word. The slave takes one write at a time, with the address and
data accepted together in one cycle, and one read at a time. A read returns the value that the
register holds in the cycle after its address handshake, and its data is valid no earlier than
that cycle. Registers of the gate:

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 8 50

   * - Address
     - Name
     - Access
     - Reset
     - Function
   * - 0x000
     - CONTROL
     - R/W
     - 0
     - Bit 0: kill. Bit 1: write 1 to clear the counters, reads 0.
   * - 0x004
     - STATUS
     - R
     - 0
     - Bit 0: initialization done. Bit 1: kill seen. Bit 2: query done.
   * - 0x008
     - SIZE
     - R
     - ``instruments``
     - Bits 15:0: ``instruments``
   * - 0x010
     - LIMIT_FLAGS
     - R/W
     - 0
     - Staged limit record. Bit 0: enabled. Bit 1: self_cross.
   * - 0x014
     - LIMIT_MAX_QUANTITY
     - R/W
     - 0
     - Staged max_quantity
   * - 0x018
     - LIMIT_MAX_NOTIONAL_LO
     - R/W
     - 0
     - Staged max_notional, bits 31:0
   * - 0x01C
     - LIMIT_MAX_NOTIONAL_HI
     - R/W
     - 0
     - Bits 15:0: staged max_notional, bits 47:32
   * - 0x020
     - LIMIT_REFERENCE
     - R/W
     - 0
     - Staged reference price
   * - 0x024
     - LIMIT_COLLAR
     - R/W
     - 0
     - Staged collar
   * - 0x028
     - LIMIT_LONG
     - R/W
     - 0
     - Staged long_limit
   * - 0x02C
     - LIMIT_SHORT
     - R/W
     - 0
     - Staged short_limit
   * - 0x030
     - LIMIT_WRITE
     - W
     -
     - Bits 9:0: instrument. Writes the staged record as its limit row (command). Reads 0.
   * - 0x040
     - POSITION_LO
     - R/W
     - 0
     - Position to load, bits 31:0
   * - 0x044
     - POSITION_HI
     - R/W
     - 0
     - Bits 15:0: position to load, bits 47:32
   * - 0x048
     - POSITION_LOAD
     - W
     -
     - Bits 9:0: instrument. Loads the position (command). Reads 0.
   * - 0x04C
     - RESET
     - W
     -
     - Bits 9:0: instrument. Bit 16: side. Resets that side (command). Reads 0.
   * - 0x050
     - QUERY
     - R/W
     - 0
     - Bits 9:0: instrument whose row to read (command). Reads the instrument of the last
       accepted query, from its write handshake on.
   * - 0x060
     - QUERY_POSITION_LO
     - R
     - 0
     - Queried P, bits 31:0
   * - 0x064
     - QUERY_POSITION_HI
     - R
     - 0
     - Bits 15:0: queried P, bits 47:32
   * - 0x068 + 4 k
     - QUERY bid words
     - R
     - 0
     - Queried bid side, word k of the side table below
   * - 0x080 + 4 k
     - QUERY ask words
     - R
     - 0
     - Queried ask side, word k of the side table below
   * - 0x0A0
     - CREDIT_LO
     - R/W
     - 0
     - Credit limit, bits 31:0. A write sets the credit limit (command).
   * - 0x0A4
     - CREDIT_HI
     - R/W
     - 0
     - Bits 27:0: credit limit, bits 59:32, staged for the next CREDIT_LO write
   * - 0x0A8
     - OPEN_NOTIONAL_LO
     - R
     - 0
     - G, bits 31:0. A read latches bits 59:32 into OPEN_NOTIONAL_HI.
   * - 0x0AC
     - OPEN_NOTIONAL_HI
     - R
     - 0
     - Bits 27:0: G, bits 59:32, as latched by the last read of OPEN_NOTIONAL_LO (0 until
       the first)
   * - 0x0B0
     - REFILL
     - R/W
     - 0
     - Bits 16:0: refill in 1/65,536 token a cycle (command)
   * - 0x0B4
     - BURST
     - R/W
     - 0
     - Bits 15:0: burst in tokens (command)
   * - 0x0B8
     - TOKENS
     - R/W
     - 0
     - T in 1/65,536 token. A read returns T four cycles old (`Rate bucket`_), and a write
       sets T (command).
   * - 0x100 + 4 i
     - counter i
     - R
     - 0
     - Counters (`Gate counters`_)

Each side of a query result has six words, in this order:

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - k
     - Word
     - Contents
   * - 0
     - FLAGS
     - Bit 0: live. Bits 5:4: flight.
   * - 1
     - LIVE_QTY
     - L
   * - 2
     - LIVE_PRICE
     - Lp
   * - 3
     - OPEN_QTY_LO
     - O, bits 31:0
   * - 4
     - OPEN_QTY_HI
     - Bit 0: O, bit 32
   * - 5
     - FLIGHT_PRICE
     - Fp

Every other address is unmapped: a read returns 0 and a write does nothing, both with OKAY. A
write to a read-only register does nothing and gets OKAY. Bits above a register's fields read as
0 and are ignored when written. The query results read 0 until the first query completes.
CREDIT_LO, CREDIT_HI, REFILL and BURST read the last value that a write set. A refused command
(`Gate commands`_) changes nothing that a read returns.

A write of CONTROL always writes the kill bit, so set bit 0 together with bit 1 if you clear the
counters while the kill is to stay on.

Gate commands
~~~~~~~~~~~~~

A write of LIMIT_WRITE, POSITION_LOAD, RESET, QUERY, CREDIT_LO, REFILL, BURST or TOKENS is a
command. A write of CONTROL, of a staging register or of CREDIT_HI is not.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Register
     - Command
   * - LIMIT_WRITE
     - The instrument's limit row becomes the staged record (LIMIT_FLAGS to LIMIT_SHORT). It
       governs every event issued after the command.
   * - POSITION_LOAD
     - The instrument's P becomes {POSITION_HI[15:0], POSITION_LO}, a signed 48-bit value.
   * - RESET
     - The side named by bit 16 of the instrument is reset (`State and its updates`_), and its
       term of G is released. Reset an instrument with two writes, one for each side.
   * - QUERY
     - Clears STATUS bit 2 at the write handshake. In cycle i+5 of the command, the instrument's
       row, after every event issued before it, is copied into the query result registers, and
       STATUS bit 2 is set.
   * - CREDIT_LO
     - The credit limit becomes {CREDIT_HI[27:0], written value}. It governs every request
       issued after the command.
   * - REFILL, BURST
     - Set the refill or the burst (`Rate bucket`_).
   * - TOKENS
     - Sets T (`Rate bucket`_).

A command is offered to the pipeline from the cycle after its write handshake. The pipeline's
one-entry command buffer takes it in cycle e, as soon as the buffer is free, and that is the
command's handshake cycle in `Processing order`_. ``s_axi_bvalid`` rises in e+1 with OKAY. A
request that handshakes in the cycle in which ``s_axi_bvalid`` rises, or later, is therefore
issued after the command, and so is one that handshakes in e. Note that the write response of a
query comes before its result, so poll STATUS bit 2 before you read the results. Wait for the bit
before you write the next query as well, because the result of an earlier query sets the bit and
loads the result registers when it arrives, even after a later query has cleared it.

A command gets SLVERR and does nothing when it is written before initialization has ended, or
when LIMIT_WRITE, POSITION_LOAD, RESET or QUERY names an instrument at or above
``instruments``. Its ``s_axi_bvalid`` rises in the cycle after the write handshake. A refused
write leaves the register it addressed, so a refused QUERY changes neither QUERY nor STATUS
bit 2, and a refused CREDIT_LO, REFILL, BURST or TOKENS write changes neither what a read
returns nor the value in use. Commands take
the instrument from bits 9:0 alone, so with 1,024 instruments every number is valid.

Gate counters
~~~~~~~~~~~~~

Counters are 32 bits wide and wrap. Counter i sits at 0x100 + 4 i. An event moves its counters
at the end of its cycle i+5, and a read whose address handshake is 16 or more cycles after the
event's issue sees it. Writing 1 to CONTROL bit 1 sets every counter to 0 at the end of the
write's handshake cycle, and events that move counters in that cycle are lost to them.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - i
     - Name
     - Counts
   * - 0
     - PASSED_NEW
     - New requests that passed
   * - 1
     - PASSED_REPLACE
     - Replace requests that passed
   * - 2
     - PASSED_CANCEL
     - Cancel requests that passed
   * - 3
     - ACKS
     - Acks taken from order entry, malformed ones and those with nothing in flight included.
       The gate's own rejects are not counted.
   * - 4
     - FILLS
     - Fills taken from order entry, malformed ones and those of quantity 0 included
   * - 5 to 17
     - REJECT_MALFORMED to REJECT_RATE
     - Rejects with reason r at counter 4 + r, in the order of `Checks and reasons`_. Kill
       conversions count under REJECT_KILL (counter 8).
   * - 18
     - ACK_IDLE
     - Acks, not malformed, whose side had nothing in flight. A malformed ack counts only
       under ACK_MALFORMED.
   * - 19
     - ACK_MALFORMED
     - Malformed acks
   * - 20
     - FILL_MALFORMED
     - Malformed fills
   * - 21
     - UNMATCHED
     - Fill quantity beyond the open quantity of its side

A request that passes and is later converted by the kill is counted once under PASSED_NEW or
PASSED_REPLACE and once under REJECT_KILL.

Where gate operations meet
~~~~~~~~~~~~~~~~~~~~~~~~~~

The gate processes events in issue order (`Processing order`_), and the result is that of
processing them one at a time in that order, with G and the bucket as defined by issue cycle.
The table names the cases where operations meet on one resource.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - A request and an ack or fill of its side handshaked in one cycle
     - The ack or fill is issued first, and the request sees its effect. A new handshaked
       with the ack that makes its side live fails LIVE.
   * - An ack and a fill of one instrument handshaked in one cycle
     - The ack is issued first. Under `Report order`_ the two belong to different sides.
   * - A command and a request handshaked in one cycle (command handshake e)
     - The command is issued first. A request handshaked before e is issued before it.
   * - A LIMIT_WRITE and a request
     - Every request that handshakes in e or later, and so every one that handshakes once the
       write response is valid, is checked against the new row. Earlier ones see the old row.
   * - A CREDIT_LO, REFILL, BURST or TOKENS write and a request
     - As for a limit write, with the bucket's cycle rules in `Rate bucket`_. These commands
       carry instrument 0 and take part in the interlock with events of instrument 0.
   * - A passed request waiting for a stalled request port, and a later request of its side
     - The later request fails IN_FLIGHT, and its reject can leave on ``ack_o`` before the
       earlier request leaves on ``req_o``, because the two output streams are independent. A
       reject names only its slot, so a source that keeps one request in flight per side never
       has to tell the two apart.
   * - A kill conversion and an input handshake in one cycle
     - The conversion is issued first.
   * - The kill and a stalled request port
     - The beat already offered keeps valid and leaves when ``req_ready_i`` rises. Every other
       new or replace reaching the FIFO head while the kill is seen is converted, one at a
       time as the conversion buffer frees, and cancels are sent in FIFO order.
   * - The kill and a request in the pipeline
     - Decided by kill_seen in the request's cycle i+4. A request that passed earlier is
       converted at the FIFO head if the kill is still seen when it gets there.
   * - Two events of one instrument back to back
     - The second is issued one cycle after the first at the earliest and sees every effect of
       it, G releases as given in `Open notional`_.
   * - A release and a request within 6 issue cycles
     - The request sees G before the release.
   * - A POSITION_LOAD and a fill of one instrument
     - In issue order. A fill issued before the load is overwritten, and one issued after adds
       to the loaded value.
   * - A RESET of a side and a later ack of its request
     - The ack finds nothing in flight and passes as ACK_IDLE.
   * - A QUERY and events of its instrument
     - The result holds every event issued before the query and none after.
   * - Two queries, the second written before the result of the first
     - The first result sets STATUS bit 2 and loads the result registers when it arrives, and
       the second result replaces it later.
   * - A counter clear and an event in one cycle
     - The event is lost to the counters.
   * - Reads of counters, STATUS, query results, G and TOKENS during traffic
     - A read sees every event issued 16 or more cycles before its address handshake. Which
       of the younger events it sees is free.

Gate limits
~~~~~~~~~~~

* The gate serves at most 1,024 instruments, numbered by the 10-bit instrument field.
* G is exact up to 2^60 - 1, which no sequence of passing orders can reach. The position
  saturates at -2^47 and 2^47 - 1.
* A request can fail CREDIT during the 6 issue cycles after a release that would let it pass.
* The updates are exact only while order entry keeps `Report order`_.
* One instrument takes at most one event every two cycles.
* The kill stops new orders but cancels nothing. The source must cancel its live orders.
* A reset of the gate loses the answers of the requests inside it and every order and
  position. Software must write limits and positions again.

Order-entry engine
------------------

The order-entry engine turns the requests of an order source into messages of the exchange's
order-entry protocol, sends them in TCP segments over up to four TCP connections (sessions) to
the exchange, and turns the exchange's answers into the quote engine's ack and fill records. Its
request, ack and fill records are the quote engine's, so it can follow the engine directly or the
risk gate's request output. It is a block of its own with its own top (``tmq_oe_top``), file list
(``rtl/tmq_oe.f``), package (``tmq_oe_pkg``), registers and register header
(``include/tmq_oe_regs.h``).

Speculative transmit hides the time that an upstream check takes. With the verdict port enabled,
every request waits for one verdict, pass or reject, and a message whose verdict has not arrived
may still start its frame on the wire. The frame's last beat goes out only with the verdict
known. On a pass the segment is committed. On a reject, or when the verdict is still missing as
the last beat falls due, the last beat carries the MAC's abort flag, so the frame ends with a bad
FCS, the exchange never sees it, and its bytes take no TCP sequence space.

Everything is synchronous to ``clk`` (575 MHz), and every time below is counted in cycles of
that clock. The MAC streams are on ``clk``, and crossing into the MAC's own clock is the MAC's
job.

Order-entry sizes
~~~~~~~~~~~~~~~~~

The sizes are fields of the configuration struct ``tmq_oe_pkg::cfg_t``, passed to the top as the
parameter ``CFG``. The request, ack, fill and verdict structs are the type parameters ``req_t``,
``ack_t``, ``fill_t`` and ``verdict_t``.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Default
     - Meaning
   * - ``instruments``
     - 1,024
     - Instruments served, numbered from 0. At most 1,024.
   * - ``sessions``
     - 4
     - TCP sessions, numbered from 0. At most 4.
   * - ``tx_ring_bytes``
     - 4,096
     - Transmit ring of each session, a power of two of at least 64 bytes, so that it holds
       the longest message
   * - ``rx_ring_bytes``
     - 4,096
     - Receive ring of each session, a power of two and a multiple of 8, at most 65,535 + 1
   * - ``queue_depth``
     - 32
     - Message descriptors in the send queue of each session
   * - ``report_depth``
     - 32
     - Entries of the report FIFO, shared by acks and fills
   * - ``verdict_depth``
     - 32
     - Requests that can wait for their verdicts at once, at least 8
   * - ``software_depth``
     - 64
     - 64-bit words of the software receive FIFO, at least 8

Order-entry ports
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 8 10 48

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
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     - 128
     - in
     - Requests from the source, the quote engine's request record
   * - ``verdict_valid_i``, ``verdict_ready_o``, ``verdict_i``
     - 16
     - in
     - Verdicts, one per request in request order while CONTROL bit 0 is set
   * - ``ack_valid_o``, ``ack_ready_i``, ``ack_o``
     - 64
     - out
     - Acks to the source, the quote engine's ack record
   * - ``fill_valid_o``, ``fill_ready_i``, ``fill_o``
     - 64
     - out
     - Fills to the source, the quote engine's fill record
   * - ``mac_tx_valid_o``, ``mac_tx_ready_i``, ``mac_tx_data_o``, ``mac_tx_keep_o``,
       ``mac_tx_last_o``, ``mac_tx_abort_o``
     - 64
     - out
     - One Ethernet frame without preamble and FCS. ``mac_tx_abort_o`` is valid on the last
       beat and asks the MAC to end the frame with a bad FCS.
   * - ``mac_rx_valid_i``, ``mac_rx_data_i``, ``mac_rx_keep_i``, ``mac_rx_last_i``,
       ``mac_rx_error_i``
     - 64
     - in
     - One received frame without preamble and FCS, with no ready. ``mac_rx_error_i`` on the
       last beat marks a bad FCS or a MAC fault.
   * - ``irq_o``
     - 1
     - out
     - Interrupt, a level: any cause of IRQ_STATUS that IRQ_ENABLE enables
   * - ``s_axi_*``
     - 32
     - slave
     - AXI4-Lite configuration port, 12-bit byte address (`Order-entry registers`_)

The request, verdict, ack, fill and transmit streams use valid and ready, with the handshake
rules of the gate's ports: a beat is transferred at a rising edge where valid and ready are both
high, and valid and data are held stable until then. Once the first beat of a frame is offered on
the transmit port, valid stays high until the frame's last beat has been taken, so the block
never underruns a frame. The MAC may hold ready low at any beat. The receive port has no ready,
so the block takes a beat in every cycle in which ``mac_rx_valid_i`` is high. A receive frame
may pause between beats (valid low).

On both MAC streams byte k of a beat is carried in data bits 8k + 7 to 8k, and the first byte of
the frame is byte 0 of the first beat. ``keep`` bit k marks byte k as part of the frame. Every
beat but the last has all keep bits set, and the last beat's keep bits are contiguous from bit 0.

Order-entry records
~~~~~~~~~~~~~~~~~~~

The request, ack and fill records are the quote engine's (`Request record`_, `Ack record`_ and
`Fill record`_). The block reads the request's kind, side, slot, instrument, price and quantity.
The generation and sequence number are not sent to the exchange.

The verdict record has 16 bits.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 10:0
     - slot
     - The slot of the request that the verdict answers, 2 x instrument + side
   * - 11
     - pass
     - 1 for pass, 0 for reject
   * - 15:12
     - reserved
     - Ignored

An ack of this block carries the request's slot, instrument and side, a status and, in bits 7:0,
a reason. Bits 63:32 are zero.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Status
     - Reason
     - Meaning
   * - 0
     - 0
     - Accepted, replaced or cancelled by the exchange
   * - 1
     - 0
     - Unknown order: the exchange rejected the request as unknown, or a replace or cancel
       named a side that the order table does not hold live
   * - 2
     - 33 to 38
     - Rejected by the block (`Order-entry reasons`_)
   * - 2
     - 128 to 255
     - Rejected by the exchange with a reason other than unknown order; bits 6:0 are the low
       bits of the exchange's reason

A fill carries the instrument, the side and the executed quantity, positive for a bid and
negative for an ask.

Order-entry reasons
^^^^^^^^^^^^^^^^^^^

The block's own rejects use the codes below, which do not overlap the risk gate's codes 1 to 13.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Cause
   * - 33
     - MALFORMED
     - Kind 0, slot not 2 x instrument + side, or an instrument at or above ``instruments``
   * - 34
     - IN_FLIGHT
     - The side already has a request in flight
   * - 35
     - LIVE
     - A new for a side that the order table holds live
   * - 36
     - DISABLED
     - A new or replace for a disabled instrument
   * - 37
     - SESSION_DOWN
     - The instrument's session is not open for orders when the request reaches its queue,
       or the session's queued message was removed by ORDERS_OFF
   * - 38
     - SESSION_LOST
     - The session ended while the request was queued or in flight

Exchange protocol
~~~~~~~~~~~~~~~~~

The exchange's order-entry protocol is carried as a byte stream in each direction of a session.
Integers are little-endian. Every message is a multiple of 8 bytes long and begins with its
length in bytes 0 and 1 (the whole message) and its type in byte 2. Bytes that the table does not
name are zero when sent and ignored when received.

.. list-table::
   :header-rows: 1
   :widths: 14 8 8 8 62

   * - Message
     - Way
     - Type
     - Length
     - Fields (byte offsets)
   * - NEW
     - out
     - 0x01
     - 24
     - 3 side (0 bid, 1 ask), 4 to 7 token, 8 to 11 security id, 12 to 15 price, 16 to 19
       quantity
   * - REPLACE
     - out
     - 0x02
     - 24
     - 4 to 7 token of the live order, 8 to 11 new token, 12 to 15 price, 16 to 19 quantity
   * - CANCEL
     - out
     - 0x03
     - 8
     - 4 to 7 token of the live order
   * - HEARTBEAT
     - both
     - 0x04
     - 8
     - none
   * - ACCEPTED
     - in
     - 0x11
     - 8
     - 4 to 7 token
   * - REPLACED
     - in
     - 0x12
     - 16
     - 4 to 7 old token, 8 to 11 new token
   * - CANCELED
     - in
     - 0x13
     - 8
     - 4 to 7 token
   * - REJECTED
     - in
     - 0x14
     - 8
     - 3 reason (1 means unknown order), 4 to 7 token
   * - EXECUTED
     - in
     - 0x15
     - 24
     - 4 to 7 token, 8 to 11 executed quantity, 12 to 15 price, 16 to 19 leaves quantity

Every other type is a software message of 8 to 64 bytes, sent and received by software
(`Software messages`_). An inbound message is a protocol error if its length is below 8, not a
multiple of 8 or above 64, or if its type is one of HEARTBEAT, ACCEPTED, REPLACED, CANCELED,
REJECTED and EXECUTED and its length differs from the table.

Orders are named by 32-bit tokens that the block chooses. Bits 31:21 hold the slot, 2 x
instrument + side, and bits 20:0 count the orders of that side. The count starts at 0 after
reset, is taken by every new and every replace of the side, and wraps after 2^21 orders. The
protocol only requires that a token is never reused while an order or request with it is open on
the session, and a side has at most one order and one request open at a time.

The exchange answers requests in the order it processed them, and the accept of an order
precedes every execution of it. When a TCP connection ends, the exchange cancels that session's
open orders.

Frames
~~~~~~

Frames are Ethernet II without a VLAN tag, IPv4 and TCP, and the block sends them with the fields
below. Multi-byte header fields are big-endian, as in every Internet header, while the exchange's
messages inside the payload are little-endian.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Bytes
     - Field
     - Value sent
   * - 0 to 5
     - Destination MAC
     - The session's peer MAC
   * - 6 to 11
     - Source MAC
     - MAC_LO and MAC_HI
   * - 12 to 13
     - EtherType
     - 0x0800
   * - 14
     - Version, header length
     - 0x45
   * - 15
     - DSCP, ECN
     - 0
   * - 16 to 17
     - Total length
     - 40 + payload bytes, or 44 for a SYN
   * - 18 to 19
     - Identification
     - The session's frame counter, which counts every frame that the block picks for the
       session, aborted frames and RSTs included. CONNECT sets it to 0, and the first SYN of a
       connection is picked ahead of any RST, so it carries 0.
   * - 20 to 21
     - Flags, fragment offset
     - 0x4000 (DF)
   * - 22
     - TTL
     - TTL register
   * - 23
     - Protocol
     - 6
   * - 24 to 25
     - Header checksum
     - Over bytes 14 to 33
   * - 26 to 29, 30 to 33
     - Source and destination IP
     - IP register, the session's peer IP
   * - 34 to 37
     - Ports
     - The session's local port, then its peer port
   * - 38 to 41
     - Sequence number
     - See `Order-entry sessions`_
   * - 42 to 45
     - Acknowledgment number
     - rcv_nxt, or 0 in the first SYN
   * - 46
     - Data offset
     - 0x50, or 0x60 in a SYN
   * - 47
     - Flags
     - ACK on every segment but the first SYN and an RST that answers a segment with ACK,
       PSH exactly on segments with payload, SYN, FIN and RST as sent
   * - 48 to 49
     - Window
     - The receive window (`Order-entry receive`_), 0 in an RST
   * - 50 to 51
     - Checksum
     - Over the pseudo-header, the TCP header and the payload
   * - 52 to 53
     - Urgent pointer
     - 0
   * - 54 to 57
     - MSS option, SYN only
     - Kind 2, length 4, the session's MSS register, or 64 when the register is below 64

The payload starts at byte 54 (58 in a SYN, which carries none). A frame shorter than 60 bytes
is padded with zero bytes to 60, and the padding is outside the IP total length. A received frame
may carry padding or bytes beyond the IP total length, and they are ignored.

Orders and answers
~~~~~~~~~~~~~~~~~~

Instrument table
^^^^^^^^^^^^^^^^

Each instrument has a record of three fields, written by software through INSTR_WRITE
(`Order-entry registers`_): enabled, the session that carries its orders, and the exchange's
32-bit security id. After reset every record is zero, so every instrument is disabled and on
session 0.

A record write is refused with SLVERR while either side of the instrument is live or has a
request in flight, unless it changes only the enabled bit. So a replace or cancel always goes on
the session that holds its order. While an instrument write is being processed the request port
takes nothing, so every request sees its instrument's record from before or after the write.

Sides and tokens
^^^^^^^^^^^^^^^^

The order table holds, for each side of each instrument, whether an order is live, the live
order's count, the next count, and the request in flight (none, new, replace or cancel) with
its count. A request's message is sent on the session that the instrument's record named when
the request was taken.

Requests
^^^^^^^^

A request is checked in the order below. The first check that fails decides the answer, and a
request that passes them all is in flight from then on and its message is queued.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Check, in order
     - Result when it fails
   * - Malformed: kind 0, slot not 2 x instrument + side, instrument at or above ``instruments``
     - Reject MALFORMED
   * - The side has a request in flight
     - Reject IN_FLIGHT
   * - A new for a side that is live
     - Reject LIVE
   * - A new or replace for a disabled instrument (a cancel still goes)
     - Reject DISABLED
   * - A replace or cancel for a side that is not live
     - Ack status 1, nothing is sent
   * - The request's session is not ESTABLISHED with ORDERS_ON when the request reaches its
       queue
     - Reject SESSION_DOWN

A request that passes sets the side as follows.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Kind
     - Side update
     - Message
   * - new
     - In flight new with the next count, next count + 1
     - NEW with that token, the instrument's security id, side, price and quantity
   * - replace
     - In flight replace with the next count, next count + 1
     - REPLACE with the live token, the new token, price and quantity
   * - cancel
     - In flight cancel with the live count
     - CANCEL with the live token

Answers
^^^^^^^

The exchange's answers are matched by the token's slot and count. An answer whose slot is not
well formed, or that arrives on a session other than the instrument's, matches nothing.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Answer
     - Side update
     - Report
   * - ACCEPTED of the count of a new in flight
     - Live with that count, nothing in flight
     - Ack status 0
   * - REPLACED whose new token has the count of a replace in flight (the old token is not
       checked)
     - Live count becomes that count, nothing in flight
     - Ack status 0
   * - CANCELED of the live count with a cancel in flight whose CANCEL has been sent
     - Not live, nothing in flight
     - Ack status 0
   * - CANCELED of the live count with no cancel in flight, or with a cancel in flight whose
       CANCEL is still unsent (the exchange's own cancel)
     - Not live. A cancel in flight stays in flight.
     - None. Counted (EXCHANGE_CANCELS, not UNMATCHED), latched in UNMATCHED_INFO and
       UNMATCHED_TOKEN, and IRQ_STATUS bit 5 is set.
   * - REJECTED of the count in flight, reason 1
     - Nothing in flight, and not live for a replace or cancel
     - Ack status 1
   * - REJECTED of the count in flight, another reason
     - Nothing in flight
     - Ack status 2, reason 0x80 + the low seven bits of the exchange's reason
   * - EXECUTED of any count
     - Not live when the count is the live one, the side is live and leaves is 0
     - Fill of the executed quantity, positive for a bid and negative for an ask
   * - Any other answer
     - None
     - None. Counted (UNMATCHED), latched in UNMATCHED_INFO and UNMATCHED_TOKEN, and
       IRQ_STATUS bit 5 is set.

An execution of the old token after a replace, which the exchange sends when the old order
traded before the replace took effect, is a fill like any other.

A CANCEL is unsent while its message is in its send queue, which includes a speculative frame
that has not committed, and while its removal from the queue has not yet reached the order
table. The exchange cannot answer a CANCEL that it has not received, so a CANCELED that the
block receives in that time is the exchange's own cancel. The cancel then stays in flight until
its own answer, which is one of the following: the exchange's REJECTED once the CANCEL has been
sent (usually reason 1, since the order is gone), the removal's SESSION_DOWN or SESSION_LOST,
or none from the block when its verdict rejects. A request for the side meanwhile is rejected
IN_FLIGHT.

Every request taken at the port gets exactly one answer on the ack port, except a request whose
verdict is a reject, which gets none from the block because the verdict's source answers it.

Verdicts and speculation
~~~~~~~~~~~~~~~~~~~~~~~~

With CONTROL bit 0 set, every request taken gets exactly one verdict, in request order,
including the requests that the block answers itself. The verdict port's ready is high only
while at least one request taken in an earlier cycle waits for its verdict, so a verdict is taken
in the cycle after its request's handshake at the earliest, and at most ``verdict_depth``
requests wait at once (the request port holds while that many wait). A verdict whose slot differs
from its request's slot is counted (VERDICT_MISMATCH), sets IRQ_STATUS bit 6 and is taken as a
reject. A pass verdict never delays a request, so requests are still taken one a cycle with the
verdict port on.

While a request's verdict is unknown, every answer that the block makes itself for it (a reject
of `Order-entry reasons`_ or an unknown-order ack) is held. It leaves in its place in the report
order once the verdict passes, and it is dropped if the verdict rejects.

A request whose verdict rejects before its message is sent takes its side back out of flight,
and its message is removed from the queue unsent. Every request taken after the reject
verdict's handshake finds the side out of flight, even while the removal of the message is
still under way, so a source that hears of the reject from the verdict's source can send the
side's next request at once. Two exceptions hold until the removal has passed the order table,
a few cycles after the verdict or at the last beat of a speculative frame that carries the
message: a CANCEL that follows a rejected CANCEL of the same side, because both name the same
live order, and any request of the side while eight such removals are already outstanding. In
either case the request is rejected IN_FLIGHT. The count that the request took stays taken,
whenever the reject arrives, so the next new or replace of the side uses the count after it. A new
or replace that fails only the session check at its queue takes its count too, so the count does
not depend on whether ORDERS_OFF or the session's end found the request queued or still on its
way to the queue. The rules for a
queued message whose verdict is needed are:

* Pass known before its segment starts: the message is firm and goes in firm segments. A frame
  is speculative when its message's verdict was unknown in the cycle in which the frame's first
  beat was first offered, and only speculative frames are counted in SPEC_COMMITTED,
  SPEC_REJECTED and SPEC_LATE.
* Reject known before its segment starts: the message is removed from the queue unsent.
* Unknown, with CONTROL bit 1 (speculation) set, when the message is the first unsent one of its
  queue and its session may send new data: it goes alone in a speculative segment. With
  speculation off it waits.
* A speculative frame's last beat is offered only once the verdict is known or the beat falls
  due. On a pass the segment is committed as a firm one would be (SPEC_COMMITTED). On a reject
  the last beat carries abort, nothing is committed, and the message is removed
  (SPEC_REJECTED). If the verdict is still unknown in the cycle the last beat falls due, the last
  beat carries abort, the message stays queued as unsent (SPEC_LATE), and it is sent again only
  once its verdict is known.

A verdict that arrives before the last beat falls due costs no cycle. A change of CONTROL bit 0
while any request waits for its verdict is refused with SLVERR (STATUS bit 3 shows such a wait).

Report order and credits
~~~~~~~~~~~~~~~~~~~~~~~~

Acks and fills leave through one report FIFO of ``report_depth`` entries, in the order in which
the block produced them, and only the FIFO's head is offered, on the ack port or the fill port.
The reports of one side therefore leave in the exchange's order, and a held answer at the head
holds every report behind it until its verdict arrives. A request is taken only with a FIFO
entry reserved for its answer, and an exchange answer is taken from the decoder only with an
entry reserved, so the order table never waits for the ack or fill port. When the ports are held
off, the FIFO fills, the decoder waits, the receive ring fills and the session's receive window
closes. Nothing is dropped.

Send queues and segments
~~~~~~~~~~~~~~~~~~~~~~~~

Each session has a send queue of ``queue_depth`` message descriptors in request order. A request
is taken at the port only when the queue of the session that its instrument's record names has a
free entry that no earlier request in the block has reserved. A request for a full session
therefore holds the port, and every request behind it waits. Two entries of every queue are kept
for one software message and one heartbeat, so order messages fill at most ``queue_depth`` - 2
entries, and a heartbeat that falls due while one is still queued is not queued twice. Software can take a stuck session
out with ORDERS_OFF, which answers every order message still queued for it with a SESSION_DOWN
reject and lets later requests for it be rejected at once.

A firm segment carries the session's queued firm messages in order, from the first unsent one,
as many as fit in the MSS, the usable peer window and the free space of the transmit ring. A
message with an unknown verdict ends the batch. Heartbeats and software messages are always
firm. The block never splits a message across segments, so every segment carries whole messages
and starts and ends on a word of the stream. The MSS of a session is the smaller of its MSS
register and the MSS option of the peer's SYN-ACK (536 without one), rounded down to a multiple
of 8.

At each frame boundary the block picks one segment, in this order of priority: an RST, a SYN, an
owed pure ACK, a retransmission, a FIN, new data (round robin over the sessions with new data to
send), a heartbeat, a window probe. A session's RST waits until the first SYN after a CONNECT
has been picked. The next frame may start in the cycle after the last beat of the previous one
has been taken or in the cycle after that, so there is at most one idle cycle between frames.

New data
^^^^^^^^

New data may go only when snd_nxt equals snd_max (no resend is under way), snd_max + length -
snd_una is at most ``tx_ring_bytes`` and snd_max + length is at most snd_una + the peer's window. Its words are written into the transmit ring as
the beats leave, and they count only once the segment commits. A commit advances snd_max by the
segment's length and moves the committed messages out of the queue. An aborted segment changes
neither, and its words in the ring are overwritten by the next segment.

Retransmission
^^^^^^^^^^^^^^

Retransmission is go-back-N. On a retransmission timeout, or on the third duplicate ACK, snd_nxt
is set back to snd_una rounded down to a multiple of 8, and the session resends from its ring up
to snd_max, in segments of at most the MSS, before new data may go. A resent segment ends on the
last whole word at or below snd_una plus the peer's window, and when not even one word fits,
the window probe is the only segment the session sends. Bytes that the peer already
holds may be sent again. A retransmitted segment is read from the ring, so it carries exactly the
committed bytes. It starts and ends on a word, but it may split a message. New data is sent only
within the window last taken from the peer, while a retransmission resends up to snd_max even
when the peer has since moved its window's right edge to the left. A decision that moves snd_nxt back is kept pending and takes effect at the next frame boundary,
before the segment choice of that boundary, with snd_una as it stands then. A segment on the wire
when the decision is made still commits and advances snd_max by its length, but it does not
advance snd_nxt. A commit otherwise sets snd_nxt to the larger of snd_nxt and the segment's end.
An ACK that takes snd_una past snd_nxt pulls snd_nxt up to snd_una rounded down to its word, so
snd_una rounded down to its word, snd_nxt and snd_max never fall out of that order. A FIN that
must be sent again goes on the last resent data segment when it fits in it, and it is sent alone
only once snd_nxt has reached its sequence number, so it never goes ahead of data still to be
resent. A window that holds no whole word, or that cannot take the first waiting message while
nothing is outstanding, is probed like a window of 0, and while the peer answers the probes the
session stays open however long the window stays closed, as RFC 9293 (section 3.8.6.1) requires
(`Timers`_).

Order-entry sessions
~~~~~~~~~~~~~~~~~~~~

Each session follows the client states of TCP: CLOSED, SYN_SENT, ESTABLISHED, FIN_WAIT_1,
FIN_WAIT_2, CLOSING, TIME_WAIT, CLOSE_WAIT and LAST_ACK. It holds snd_una, snd_nxt and snd_max
(send), rcv_nxt (receive), the peer's window with the sequence and acknowledgment numbers that
last set it, the duplicate ACK count, the retransmission timeout and its retry count, and the
initial sequence numbers of both directions. Orders go on a session only in ESTABLISHED with
ORDERS_ON, and leaving ESTABLISHED clears ORDERS_ON.

Commands
^^^^^^^^

Software controls a session through its COMMAND register. A command that the session's state
does not allow is refused with SLVERR and does nothing.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Command
     - Allowed in
     - Effect
   * - CONNECT
     - CLOSED, once the session's sweep has ended
     - snd_una = snd_nxt = snd_max = ISS register, SYN with sequence number ISS and the MSS
       option, state SYN_SENT
   * - CLOSE
     - ESTABLISHED, CLOSE_WAIT
     - ORDERS_ON is cleared. A FIN is sent once every queued message has been committed, and
       the state becomes FIN_WAIT_1 or LAST_ACK.
   * - ABORT
     - every state but CLOSED
     - An RST with sequence number snd_nxt at once, then CLOSED
   * - ORDERS_ON
     - ESTABLISHED
     - Orders may be queued on the session
   * - ORDERS_OFF
     - ESTABLISHED (elsewhere orders are already off)
     - ORDERS_ON is cleared, and the session's queued order messages are removed and answered
       SESSION_DOWN (`Send queues and segments`_)

A SYN that the block had already picked when an ABORT is taken is still sent, ahead of the
ABORT's RST, and starts no timer.

Segment processing
^^^^^^^^^^^^^^^^^^

A received segment that passes every check of `Order-entry receive`_ is processed by its
session as the standard rules for a TCP client with no out-of-order buffer direct. The table
gives the cases that the tests rely on. In it, a segment with payload is acceptable when its sequence range holds rcv_nxt within
the window, and a segment with no payload and no FIN is acceptable when rcv_nxt <= its sequence
number < rcv_nxt + window (its sequence number equal to rcv_nxt when the window is 0). A payload
segment that starts beyond rcv_nxt inside the window is not acceptable, but its ACK and window
fields are still processed before it is dropped and answered with an ACK. Pure ACKs and RSTs that
the block sends carry snd_nxt as their sequence number unless the table says otherwise. A command
and a received segment of one session that arrive within a few cycles of each other take effect
as if one came first, and either order can occur. A segment that arrived while the session was
CLOSED is processed by the CLOSED row even if a CONNECT is taken before it is processed.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - State
     - Segment
     - Action
   * - SYN_SENT
     - SYN and ACK of ISS + 1
     - irs = its sequence number, rcv_nxt = irs + 1, snd_una = snd_nxt = snd_max = ISS + 1,
       window and MSS taken, pure ACK owed, ESTABLISHED
   * - SYN_SENT
     - RST with ACK of ISS + 1
     - CLOSED, lost (last error RESET)
   * - SYN_SENT
     - ACK of anything other than ISS + 1, without RST
     - RST with that acknowledgment number as its sequence number, state unchanged
   * - SYN_SENT
     - Any other segment
     - Dropped
   * - Synchronized
     - RST with sequence number rcv_nxt
     - CLOSED, lost (last error RESET)
   * - Synchronized
     - RST with another sequence number in the window
     - Challenge ACK (a pure ACK), nothing else
   * - Synchronized
     - RST outside the window
     - Dropped
   * - Synchronized
     - SYN
     - Pure ACK owed, segment dropped
   * - Synchronized
     - Not acceptable (starts beyond rcv_nxt, holds only old bytes, a probe below rcv_nxt, or
       lies beyond the window), not RST
     - Pure ACK owed at once, segment dropped
   * - Synchronized
     - ACK beyond snd_max
     - Pure ACK owed, segment dropped. snd_una, the window and the duplicate count are not
       changed.
   * - Synchronized
     - ACK above snd_una up to snd_max
     - snd_una = ACK, duplicate count 0, timer restarted (stopped when snd_una = snd_max),
       timeout back to its initial value, retry count 0
   * - Synchronized
     - ACK equal to snd_una, no data, no SYN or FIN, window unchanged, snd_una below snd_max
     - Duplicate ACK counted. The third moves snd_nxt (`Retransmission`_).
   * - Synchronized
     - Any acceptable segment with ACK
     - The window is taken when the segment's sequence number is above the one that last set
       it, or equal with an acknowledgment number at or above the one that last set it
   * - Synchronized
     - Acceptable payload
     - The bytes from rcv_nxt up to the window's right edge are kept and rcv_nxt advances over
       them. The bytes before rcv_nxt and beyond the window are trimmed. A delayed ACK is owed.
   * - ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2
     - FIN at rcv_nxt after the kept payload
     - rcv_nxt + 1, pure ACK owed, then CLOSE_WAIT, CLOSING (FIN_WAIT_1 whose FIN is not yet
       acknowledged) or TIME_WAIT (FIN_WAIT_1 whose FIN this segment acknowledges, and
       FIN_WAIT_2)
   * - FIN_WAIT_1
     - ACK of the FIN
     - FIN_WAIT_2
   * - CLOSING
     - ACK of the FIN
     - TIME_WAIT
   * - LAST_ACK
     - ACK of the FIN
     - CLOSED
   * - TIME_WAIT
     - FIN again
     - Pure ACK owed, TIME_WAIT timer restarted
   * - CLOSED
     - Any segment but an RST
     - RST: sequence number = the segment's ACK if it has one, else 0 with ACK of its sequence
       number + its length

A FIN occupies one sequence number after the session's last data byte, and the FIN is
retransmitted by the same timer as data.

Timers
^^^^^^

Every timer counts ticks. A tick is TICK_DIVIDER cycles of ``clk``, and with TICK_DIVIDER 0 no
tick occurs and every timer stands still.

A timer takes its setting when it starts or reloads, so a changed setting governs from the
timer's next start. The retransmission timeout takes RTO_INITIAL at CONNECT and at every ACK
that advances snd_una, and RTO_MAX at each doubling.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Timer
     - Rule
   * - Retransmission
     - Runs while snd_una is below snd_max (a FIN counted). Starts at RTO_INITIAL, doubles at
       every expiry up to RTO_MAX, and is reset to RTO_INITIAL when an ACK advances snd_una. At
       an expiry snd_nxt moves back (`Retransmission`_). The expiry after RETRY_LIMIT expiries
       in a row aborts the session with an RST and loses it (last error RETRIES). While the
       peer's window is closed (see Persist), the timer runs and doubles in the same way and
       every expiry also owes a probe. An expiry in that state with an answer of
       the peer since the previous expiry (a segment whose window the session took, or whose
       ACK advanced snd_una) sets the retry count to 0 instead of counting, and never aborts
       the session.
   * - SYN retry
     - In SYN_SENT, the same rules, resending the SYN. Past the retry limit the session is
       closed and lost (last error SYN_RETRIES).
   * - Delayed ACK
     - Started by kept payload. At expiry a pure ACK is owed unless a segment has carried the
       acknowledgment already. With DELAYED_ACK 0 the ACK is owed at once.
   * - Persist
     - Runs while the peer's window is closed and data waits (a queued message, or snd_nxt
       below the end of the data). The window is closed while it holds no whole word (less
       than 8 bytes), and also while nothing is outstanding (snd_una equals snd_max) and it is
       smaller than the first message that new data would carry (the first firm message, or
       with speculation on the speculative message that would go). Every PERSIST ticks a probe
       is sent: a segment with no payload and sequence number snd_una - 1, which the peer
       answers with an ACK of its window. A window that is no longer closed stops it.
   * - Heartbeat
     - In ESTABLISHED, restarted by every segment that carries data. At expiry a HEARTBEAT
       message is queued as a firm message (HEARTBEATS_OUT).
   * - TIME_WAIT
     - Started on entry to TIME_WAIT. At expiry the session goes to CLOSED.
   * - FIN_WAIT_2
     - Started on entry to FIN_WAIT_2 with the TIME_WAIT setting. At expiry the session sends
       an RST and is closed and lost (last error FIN_TIMEOUT), so a peer that vanishes after
       acknowledging the FIN does not hold the session for good.

Session end
^^^^^^^^^^^

A session that reaches CLOSED by any path ends its connection. Answers that were committed to
its receive ring before the end are decoded and applied first, unless the end was a protocol
error, after which the rest of the stream is dropped. A new-data frame of it on the wire
is aborted at its last beat, its queue is flushed (order messages answered SESSION_LOST, held for
a verdict that is still unknown, and heartbeats and software messages dropped), and a sweep of the
order table then runs for it: every side of an instrument on the session that is in flight is
answered SESSION_LOST and set to nothing in flight, and every live side is set not live, since
the exchange cancels those orders. Requests still inside the block find the session not open
when they reach its queue and are rejected SESSION_DOWN. CONNECT is refused until the session's
sweep has ended, so a sweep never meets an order of the next connection. The session's event bit
in IRQ_STATUS is set at the end of the sweep, and STATE bit 5 is set while the sweep runs. A
session is lost when it ends by an RST, by the retry limit, by ABORT or by a protocol error.

Order-entry receive
~~~~~~~~~~~~~~~~~~~

The block parses each received frame at one beat a cycle and keeps it only if all of these hold,
in this order of the drop reason that is counted for the first that fails.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Drop
     - Name
     - Frame dropped when
   * - 8
     - LENGTH
     - The frame ends before its IP header, its TCP header or its IP total length is complete
   * - 0
     - NOT_IPV4
     - The EtherType is not 0x0800
   * - 1
     - IP_HEADER
     - The version is not 4, the header length not 5, or the frame is a fragment (MF set or a
       fragment offset)
   * - 2
     - NOT_TCP
     - The protocol is not 6
   * - 3
     - ADDRESS
     - The destination MAC or destination IP is not the block's
   * - 4
     - IP_CHECKSUM
     - The IP header checksum fails
   * - 5
     - TCP_CHECKSUM
     - The TCP checksum fails
   * - 6
     - NO_SESSION
     - No session's peer IP, peer port and local port match, or the session that matches is
       CLOSED (such a frame is also answered with an RST, `Segment processing`_)
   * - 7
     - MAC_ERROR
     - The error flag is set on the last beat

A frame that fails more than one check is counted once, for the first reason in the table's
order. During reset and its sweep every frame is dropped without being counted.

The TCP options are read by their kinds and lengths up to the data offset. An end of list (kind
0) ends them, a NOP (kind 1) takes one byte, and every other option takes as many bytes as its
length byte gives. A length below 2, or an option that runs past the data offset, ends the list.
An MSS option (kind 2, length 4) is taken wherever it stands in the list, and of several the last
one is taken. Every other option is skipped.

A kept segment's payload bytes are written into the session's receive ring at their stream
offset, and the session's rcv_nxt advances only at the end of a frame that passed every check. A
frame that fails leaves rcv_nxt and the ring's committed bytes as they were.

The receive ring holds the committed bytes not yet decoded. The window that the block advertises
is the ring's free space, ``rx_ring_bytes`` minus the bytes committed and not decoded, so the
window's right edge never moves left. When the window grows from below the smaller of the MSS and ``rx_ring_bytes`` to that value or
more, the session owes a pure ACK (a window update), so a peer stopped by a closed window
resumes without waiting for a probe.

Software messages
~~~~~~~~~~~~~~~~~

The decoder frames each session's committed bytes into messages by their length. Answers go to
the order table, heartbeats are counted (HEARTBEATS_IN), and every other message goes whole to
the software receive FIFO with its session and length. When the order table or the FIFO has no
room, the decoder waits and the session's window closes, and nothing is dropped. A protocol error
aborts the session with an RST and loses it (last error PROTOCOL), counts PROTOCOL_ERRORS and
sets IRQ_STATUS bit 7.

Software reads a received message through SW_RX_STATUS, which shows whether a message is at the
FIFO's head with its session and length, and then reads SW_RX_DATA once for every 4 bytes of it,
in stream order. Each read returns the next 32 bits, least significant byte first.

Software sends a message by writing it into the software message buffer (up to 64 bytes, a
multiple of 8) and then SW_SEND with the session and the length. The message enters that
session's queue as a firm message outside the order table, and STATUS bit 2 stays set until it
has been committed. SW_SEND is refused while STATUS bit 2 is set, for a length that is not a
multiple of 8 from 8 to 64, and for a session that is not ESTABLISHED. If the session ends first,
the message is dropped, STATUS bit 2 clears and the session's event bit is set.

Order-entry latency and rates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measure
     - Figure
   * - Request handshake to the first beat of its frame, idle link, session open, window open,
       verdicts off or speculation on
     - 8 cycles or less
   * - A verdict that arrives before the frame's last beat falls due
     - costs no cycle
   * - Last beat of a received segment to the first beat of its first answer's ack or fill,
       ports ready
     - 12 cycles or less
   * - Receive
     - one beat every cycle, back-to-back minimum frames, nothing dropped while the report
       ports are ready
   * - Transmit
     - back-to-back new-data frames with at most one idle cycle between them, full MSS
       segments when messages wait. A resent segment is first read from the ring, one word a
       cycle, so it may follow the frame before it after as many idle cycles as it has words.
   * - Requests
     - one a cycle taken while the session queues have room

Order-entry reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_ni`` is an asynchronous active-low reset, and its release is synchronized inside the block
by two flops. There is one clock domain. After the release the block runs an initialization
sweep that writes every instrument record (disabled, session 0, security id 0) and every order
table row (nothing live or in flight, counts 0). The sweep takes ``instruments`` cycles and
ends no later than cycle ``instruments`` + 16 after the release, when STATUS bit 0 rises.

* While ``rst_ni`` is low and until the sweep has ended, ``req_ready_o`` and ``verdict_ready_o``
  are low, ``ack_valid_o``, ``fill_valid_o`` and ``mac_tx_valid_o`` are low, and every received
  frame is dropped without being counted.
* Counting the first cycle after the rising edge of ``rst_ni`` as cycle 0, no AXI ready is high
  before cycle 2. ``s_axi_arready`` is high from cycle 2 while no read is waiting, and a write
  held valid through reset is accepted in cycle 3. Reads return normally during the sweep.
  An instrument write or a session command during the sweep gets SLVERR and does nothing.
  Other registers can be written.
* Every session is CLOSED with its sweep ended, every register is 0, and every counter is 0.

A reset of the block alone drops its TCP connections without an RST. The exchange's next segment
for a session finds it CLOSED and is answered with an RST, and the exchange then cancels the
session's orders. Requests that the source has sent and that are still unanswered get no answer
from the block, so the source must be reset with the block or told by software to forget them.

A reset of the source alone leaves the block's sides live and in flight. Their answers leave as
acks and fills that the source no longer expects. A new for a side that is still live is
rejected LIVE, and a request for a side in flight is rejected IN_FLIGHT until its answer has
come, so the block never opens a second order on a side.

Order-entry counters
~~~~~~~~~~~~~~~~~~~~

Counter i is a 32-bit register at 0x200 + 4 x i. Every counter wraps and is cleared by CONTROL
bit 2. A counter clear in the cycle of an event loses that event.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Index
     - Name
     - Counts
   * - 0
     - TX_FRAMES
     - Frames whose last beat was taken without abort
   * - 1
     - TX_BYTES
     - Bytes of those frames, padding included
   * - 2
     - RX_FRAMES
     - Frames kept by the receive checks
   * - 3
     - RX_BYTES
     - Payload bytes of kept frames that were committed to a receive ring
   * - 4
     - RETRANSMITTED
     - Segments sent from the transmit ring
   * - 5
     - DUPLICATE_ACKS
     - Duplicate ACKs
   * - 6
     - SPEC_COMMITTED
     - Speculative frames committed
   * - 7
     - SPEC_REJECTED
     - Speculative frames aborted by a reject verdict
   * - 8
     - SPEC_LATE
     - Speculative frames aborted because the verdict was late
   * - 9
     - VERDICT_MISMATCH
     - Verdicts whose slot differed from their request's
   * - 10 to 15
     - REJECTS
     - The block's rejects by reason, counter 10 + reason - 33, including held ones that
       were dropped
   * - 16
     - UNMATCHED
     - Answers that matched nothing
   * - 17
     - EXCHANGE_CANCELS
     - Cancels of live orders that the exchange made on its own
   * - 18
     - HEARTBEATS_IN
     - Heartbeats received
   * - 19
     - HEARTBEATS_OUT
     - Heartbeats committed
   * - 20
     - SW_IN
     - Messages written into the software receive FIFO
   * - 21
     - SW_OUT
     - Software messages committed
   * - 22
     - PROTOCOL_ERRORS
     - Inbound protocol errors
   * - 23
     - RST_SENT
     - RST segments sent
   * - 24 to 32
     - DROPS
     - Received frames dropped, counter 24 + drop reason (`Order-entry receive`_)

Where order-entry operations meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Requests, answers, removals and instrument writes pass one ordered pipeline, and the result is
that of processing them one at a time in the order in which they enter it. In one cycle an
exchange answer or sweep step enters first, then a removal from a send queue, then an instrument
write, then a request.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - A verdict offered in the cycle of its request's handshake
     - It is taken in the next cycle at the earliest.
   * - A verdict and the last beat of its speculative frame
     - A verdict taken in a cycle before the one in which the last beat is first offered
       decides the frame. One taken later makes the abort a late one, and the message goes
       again once its verdict is known (a pass) or is removed (a reject).
   * - An answer and a request of one side in one cycle
     - The answer enters first and the request sees its effect. A new taken with the ACCEPTED
       of the same side is rejected LIVE.
   * - Two events of one instrument back to back, either side
     - The second sees every effect of the first.
   * - An instrument write and a request
     - A request taken in or before the cycle of the write's AXI handshake is processed with
       the old record and goes on the old session, and the write is then refused because the
       side is in flight. From the next cycle the request port takes nothing until the write
       response is valid, and later requests see the new record.
   * - An ACK or a timeout while a frame is on the wire
     - The ACK is processed at once. A move of snd_nxt takes effect at the next frame boundary,
       and the frame on the wire commits as it would have.
   * - ORDERS_OFF with messages queued or waiting for verdicts
     - A new-data frame of the session on the wire is aborted at its last beat. A last beat
       first offered two or more cycles after the write's handshake carries abort, and one
       offered in the next cycle may or may not. A last beat already offered without abort
       keeps it while the MAC holds ready low, so that frame commits, and its messages are
       not flushed but answered by the exchange. Every order
       message of the session still queued is removed and answered SESSION_DOWN, held while
       its verdict is unknown. Requests still inside the block are rejected SESSION_DOWN at
       the queue.
   * - Session loss with sides in flight, live and waiting for verdicts
     - As ORDERS_OFF, with SESSION_LOST, then the sweep (`Session end`_).
   * - A reject verdict for a message in a speculative frame on the wire
     - The frame is aborted at its last beat and the message is removed.
   * - CLOSE with messages queued
     - The FIN follows the last queued message. Requests taken after CLOSE are rejected
       SESSION_DOWN.
   * - SW_SEND and order messages of one session
     - The software message takes its place in the queue's order.
   * - A counter clear and an event in one cycle
     - The event is lost to the counter.

Order-entry limits
~~~~~~~~~~~~~~~~~~

* At most 1,024 instruments and 4 sessions.
* No window scaling, selective acknowledgment or timestamps, no IP options, no fragments and no
  VLAN tags. Segments that start beyond rcv_nxt are dropped and answered with an ACK, so the
  peer must resend them.
* The MSS register must be 64 or more, so that a software message of 64 bytes fits one segment.
  A smaller value is used as 64.
* A side's order count wraps after 2^21 orders.
* The advertised window is at most ``rx_ring_bytes``, and at most 65,535.

Order-entry registers
~~~~~~~~~~~~~~~~~~~~~

The configuration port is an AXI4-Lite slave on ``clk`` with 32-bit data and a 12-bit byte
address. It takes one write and one read at a time, and every access is a whole word (strobes,
protection and address bits 1:0 are ignored). The port opens one cycle after reset ends. Every
register resets to 0, so after reset nothing is enabled and every timer setting is 0. A read
returns OKAY unless the table says otherwise, and a write to a read-only register or to an
undefined address is ignored with OKAY. Undefined addresses read 0 with OKAY. A read returns
STATUS, IRQ_STATUS, SW_RX_STATUS, SW_RX_DATA and the session registers STATE to RETRANSMISSIONS
as they are in its address handshake cycle, and every other register as it is in the cycle
after.

Global registers
^^^^^^^^^^^^^^^^

=======  ===============  ======  =====  ==============================================================
Address  Name             Access  Reset  Function
=======  ===============  ======  =====  ==============================================================
0x000    CONTROL          RW      0      Bit 0 enables the verdict port, bit 1 enables speculation.
                                         Writing 1 to bit 2 clears every counter (bit 2 reads 0).
0x004    STATUS           RO      0      Bit 0 reset sweep ended (init done), bit 1 a software receive
                                         message waits, bit 2 a software SEND is busy, bit 3 a request
                                         waits for its verdict.
0x008    IRQ_STATUS       RW1C    0      Bits 3:0 session s event, bit 4 software receive FIFO not
                                         empty (a level, not cleared by a write), bit 5 unmatched
                                         answer, bit 6 verdict mismatch, bit 7 protocol error. Writing
                                         1 clears a sticky bit. A cause raised in the cycle of its
                                         clear stays set.
0x00C    IRQ_ENABLE       RW      0      Bits 7:0 enable the causes. ``irq_o`` is the OR of the enabled
                                         causes, a level, one cycle after the cause.
0x010    MAC_LO           RW      0      Bits 31:0 of the block's MAC address.
0x014    MAC_HI           RW      0      Bits 15:0 hold bits 47:32 of the MAC address.
0x018    IP               RW      0      The block's IPv4 address.
0x01C    TTL              RW      0      Bits 7:0, the IP time to live.
0x020    TICK_DIVIDER     RW      0      Bits 15:0. N gives one timer tick every N clock cycles. 0
                                         stops the tick, so no timer advances.
0x024    RTO_INITIAL      RW      0      Bits 15:0, first retransmission timeout in ticks.
0x028    RTO_MAX          RW      0      Bits 15:0, largest retransmission timeout in ticks.
0x02C    RETRY_LIMIT      RW      0      Bits 7:0, retransmission and SYN retries before the session
                                         is aborted.
0x030    DELAYED_ACK      RW      0      Bits 15:0, delayed-ACK time in ticks.
0x034    PERSIST          RW      0      Bits 15:0, persist (window probe) time in ticks.
0x038    HEARTBEAT_IDLE   RW      0      Bits 15:0, idle time in ticks before a HEARTBEAT.
0x03C    TIME_WAIT        RW      0      Bits 15:0, TIME_WAIT duration in ticks.
0x040    INSTR_INDEX      RW      0      Bits 9:0, instrument of the staged record.
0x044    INSTR_FLAGS      RW      0      Bit 0 enabled, bits 5:4 session of the staged record.
0x048    INSTR_SECURITY   RW      0      Security id of the staged record.
0x04C    INSTR_WRITE      WO      0      Any write writes the staged record into the instrument table.
                                         The response waits for the orders unit: OKAY when written,
                                         SLVERR when refused. Reads 0.
0x050    SIZE             RO      --     Bits 15:0 instruments, bits 23:16 sessions of the build.
0x060    UNMATCHED_INFO   RO      0      Newest unmatched answer: bits 7:0 message type, bits 9:8
                                         session.
0x064    UNMATCHED_TOKEN  RO      0      Token of the newest unmatched answer.
0x080    SW_TX_BUFFER     RW      0      16 words (0x080 to 0x0BC), the software message in stream
                                         order, message byte 0 in bits 7:0 of the first word.
0x0C0    SW_SEND          RW      0      Write: bits 1:0 session, bits 14:8 length in bytes. Sends the
                                         first length bytes of the buffer as one message on that
                                         session. Reads the last accepted SEND.
0x0D0    SW_RX_STATUS     RO      0      Bit 0 a message is at the head of the software receive FIFO,
                                         bits 9:8 its session, bits 22:16 its length in bytes (0 when
                                         bit 0 is 0).
0x0D4    SW_RX_DATA       RO      0      Each read returns and removes the next 32-bit word of the head
                                         message, in stream order. Read length / 4 times. With no
                                         message it returns 0 with SLVERR.
0x200    COUNTERS         RO      0      33 counters of 32 bits at 0x200 + 4 i, in the package's
                                         order, wrapping, cleared by CONTROL bit 2.
=======  ===============  ======  =====  ==============================================================

Session registers
^^^^^^^^^^^^^^^^^

Session s has its block at 0x400 + 0x80 s, for s from 0 to 3. A block with s at or above the
configured session count reads 0 everywhere, and every write to it gets SLVERR.

======  ===============  ======  =====  ===============================================================
Offset  Name             Access  Reset  Function
======  ===============  ======  =====  ===============================================================
0x00    PEER_MAC_LO      RW      0      Bits 31:0 of the peer's MAC address.
0x04    PEER_MAC_HI      RW      0      Bits 15:0 hold bits 47:32 of the peer's MAC address.
0x08    PEER_IP          RW      0      The peer's IPv4 address.
0x0C    PORTS            RW      0      Bits 15:0 local port, bits 31:16 peer port.
0x10    ISS              RW      0      Initial send sequence number of the next CONNECT.
0x14    MSS              RW      0      Bits 15:0, the MSS limit.
0x18    COMMAND          WO      0      1 CONNECT, 2 CLOSE, 3 ABORT, 4 ORDERS_ON, 5 ORDERS_OFF. Reads 0.
0x1C    STATE            RO      0      Bits 3:0 TCP state, bit 4 orders on, bit 5 sweep running,
                                        bits 11:8 last error.
0x20    SND_UNA          RO      0      Oldest unacknowledged sequence number.
0x24    SND_NXT          RO      0      Next sequence number to send.
0x28    SND_MAX          RO      0      End of committed data.
0x2C    RCV_NXT          RO      0      Next sequence number expected.
0x30    PEER_WINDOW      RO      0      Bits 15:0, the peer's advertised window.
0x34    RETRANSMISSIONS  RO      0      Retransmitted segments of the session.
======  ===============  ======  =====  ===============================================================

TCP states are 0 CLOSED, 1 SYN_SENT, 2 ESTABLISHED, 3 FIN_WAIT_1, 4 FIN_WAIT_2, 5 CLOSING,
6 TIME_WAIT, 7 CLOSE_WAIT and 8 LAST_ACK. Last errors are 0 none, 1 reset by the peer, 2
retransmission retries, 3 SYN retries, 4 protocol error, 5 aborted and 6 FIN timeout.

Refused writes
^^^^^^^^^^^^^^

The writes below get SLVERR and change nothing. Each condition is checked in the cycle that the
write is taken.

==================================  ==============================================================
Write                               Refused when
==================================  ==============================================================
CONTROL                             bit 0 differs from the verdict port enable while a request
                                    waits for its verdict (STATUS bit 3); the counters are then
                                    not cleared either
MAC_LO, MAC_HI, IP                  any session is not CLOSED
INSTR_WRITE                         the reset sweep has not ended, INSTR_INDEX is at or above the
                                    instrument count, the INSTR_FLAGS session is at or above the
                                    session count, or the orders unit refuses the write (either
                                    side of the instrument live or in flight and the write changes
                                    more than the enabled bit)
SW_TX_BUFFER                        a SEND is busy
SW_SEND                             the reset sweep has not ended, a SEND is busy, the length is
                                    not a multiple of 8 from 8 to 64, the session is at or above
                                    the session count, or the session is not ESTABLISHED
session PEER_MAC, PEER_IP, PORTS,   the session is not CLOSED
ISS, MSS
COMMAND                             the reset sweep has not ended, the value is not 1 to 5 (bits
                                    31:3 included), or the session's state does not allow it
                                    (`Commands`_)
any register of a session block     the session is at or above the session count
==================================  ==============================================================
