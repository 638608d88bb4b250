Command processor
-----------------

The command processor (``bw_cmd``) reads the ring, decodes one instruction a
cycle in ring order and issues operations in the same order, at most one a
cycle, to the five units. It holds up to 8 operations in flight and tags each
with its in-flight slot. This section gives the rules that software and tests
can observe. The ordering rules themselves are in the Ordering section above.

Fetch
~~~~~

We read the ring in 32-byte beats, each holding two entries (the even entry in
the low 16 bytes). A burst has 1 to 16 beats and stays inside one aligned
512-byte block of the ring, so it never crosses 4 KB. Bursts are requested only
for entries between the current read position and ``RING_TAIL``, and the ring
wraps from entry ``RING_SIZE - 1`` to entry 0.

* When the tail is odd, the last beat of a burst also holds the entry at the
  tail. That half is discarded and read again in a later burst once the tail
  has moved past it, so software may write the entry at the tail at any time.
* Up to 4 bursts are outstanding. Entries wait in a 64-entry buffer, and a
  burst is requested only when the buffer has room for all of its entries.
* ``RING_TAIL`` must be below ``RING_SIZE``. ``RING_BASE`` and ``RING_SIZE``
  are taken at START, and a later write to them affects the next job only.
* A fetch response with SLVERR or DECERR marks both entries of its beat. The
  error is reported when decode reaches one of them, as that entry's own fault,
  and is ignored for entries that are never decoded.

``RING_HEAD`` reads the entry after the last one decoded while a job runs,
the entry after the FENCE with END once the job is done, and the faulting
entry after a fault.

Job parameter check
~~~~~~~~~~~~~~~~~~~

In the cycle after START the shadowed parameters are checked. If any of the
following fails, the job ends with an illegal-instruction fault at the ring
index in ``RING_HEAD``, and nothing is fetched or issued.

.. list-table::
   :header-rows: 1

   * - Field
     - Legal values
   * - ``VIEWS``
     - 2 to 4
   * - ``MAP_SIZE`` width and height
     - 1 to 256 each
   * - ``CHANNELS``
     - 32 to 256, a multiple of 32
   * - ``HYPS``
     - 16 to 256, a multiple of 16
   * - ``WINDOW``
     - 1 to 3
   * - ``TILE``
     - 2 to 5
   * - ``SIG_K``
     - 8 to 32
   * - ``SH_DEGREE``
     - 0 to 3, or 0 to 1 in a build without SH degrees 2 and 3
   * - ``LAG``
     - 1 to 128

``HAM_THRESH`` and the FP32 registers are not checked.

Decode
~~~~~~

An instruction is illegal at decode when any of these holds:

* its opcode is not in the opcode table;
* it is not a SET and bits [15:14] are not zero;
* it is neither a SET nor a FENCE, and ``NPIX`` is above 64;
* it is neither a SET nor a FENCE, and a range with a nonzero length has base
  plus length above 7,168;
* it is a CONV, GEMM, NORM, ACTIVATION, REDUCE, BILINEAR or PATH.GATHER whose
  ``W`` range overlaps its ``RA`` or ``RB`` range (both of nonzero length and
  sharing at least one word);
* it is a BILINEAR that breaks the lag rule below;
* it is a REDUCE that breaks the commit rule below;
* it breaks one of the weight ring rules below.

These checks apply to an operation whether or not its predicate later skips
it. Other encodings of the class-specific fields are checked by the unit that runs
the operation, which retires it with the illegal bit set and without effect.
The reported fault is the same as for a decode-time check, because faults are
reported in program order. A FENCE ignores every field except ``OPC``, the
reserved bits, END and FRAME. A SET is never illegal.

Two pixel sequence counters start from zero at START and after every FENCE
with FRAME, in program order. A BILINEAR with ``SEQF`` takes ``NPIX`` lookup
numbers and a REDUCE with ``SEQF`` takes ``NPIX`` commit numbers. The first
number is passed with the operation (``op_seq``), and every other operation
gets zero. Skipped operations take their numbers like any other.

Lag rule. Let ``lookups`` and ``commits`` be the counters before a BILINEAR
with ``SEQF`` and ``NPIX`` greater than zero. Its last lookup is
``n_last = lookups + NPIX - 1``. The BILINEAR is illegal when
``n_last - LAG >= commits``, because lookup ``n_last`` would wait for a commit
that no earlier operation makes. For example, with ``LAG`` at 64 a first batch
of 64 lookups is legal, and a second batch before any commit is illegal.

Commit rule. Let ``lookups`` and ``commits`` be the counters before a REDUCE
with ``SEQF`` and ``NPIX`` greater than zero. Its last commit is
``m_last = commits + NPIX - 1``. Commit ``m`` is applied before lookup
``m + LAG``, so the lookups of earlier operations free the queue of every
commit numbered below ``lookups - LAG``, and the queue holds 256 commits. The
REDUCE is illegal when ``m_last >= 256 + max(0, lookups - LAG)``, because its
last commit would wait for room that only later lookups make, and issue is in
order. For example, at the start of a frame four REDUCEs of 64 commits each
are legal before any lookup, and a fifth is illegal. Both rules hold in every
build and for skipped operations.

Weight ring rules. The weight ring handshake of the MAC array pairs ring loads
(DMA loads with ``WSYNC``) with ring CONVs (CONVs with ``WSYNC``) by program
order. Two counters start from zero at START and after every FENCE: ``chunks``,
the chunks of the ring CONVs decoded so far, and ``loads``, the ring loads
decoded so far. ``P``, the chunks in the ring before the first ring load, is 4
at START and after every FENCE. The first ring CONV after START or a FENCE
sets the ring (its ``RB_BASE`` and ``WRING``), and ``Q`` is a quarter of the
ring. When that CONV has ``WCOLD`` set, ``P`` becomes 0. Then:

* a ring CONV is illegal when its ``WRING`` is below 4 or above 8, when its ``RB_BASE``
  or ``WRING`` differ from the ring already set, when it has ``WCOLD`` set and
  the ring is already set, when its ``WFIRST`` differs from ``chunks mod 4``,
  or when its ``PMASK`` is nonzero. Otherwise it adds
  ``ceil(OW K^2 CW 32 / Q)`` to ``chunks``;
* a ring load is illegal when ``loads + P`` is not below ``chunks + 4`` (its
  slot would wait for a release that no decoded CONV makes), when ``TABLE`` is
  set, or when its ``W`` range does not lie inside slot ``loads mod 4`` of the
  ring. Otherwise it adds one to ``loads``;
* while ``loads + P < chunks``, the last ring CONV still waits for chunks that
  only later ring loads bring, so every instruction other than a ring load or
  a SET is illegal. A FENCE there is illegal too.

These rules make every legal ring program free of deadlock. A CONV with
``WSYNC`` whose own fields are illegal is rejected by the MAC array, which
ends the job before any ring load waits on it. An illegal instruction after a
ring CONV can leave the CONV waiting for a chunk that no load will bring, so
while a fault is pending every ring slot counts as loaded for the MAC array.
The CONV then finishes with unspecified weights, which is allowed because the
memory of an aborted job is unspecified.

Parameter slots
~~~~~~~~~~~~~~~

The 16 slots are cleared at START. A SET writes its half of a slot at decode,
and an operation with ``XUSE`` copies its slot at decode, so the descriptor
that a unit receives is ``{slot copy, instruction}`` with the slot copy zero
when ``XUSE`` is clear. The table below lists the resources that the
scoreboard derives from each class. The scratchpad ranges are the RA, RB and W
fields of every class, and the system-memory range is bytes ``[base, base +
length)`` of the slot copy.

.. list-table::
   :header-rows: 1

   * - Class
     - System memory
     - Hyperplane table
     - Tile path
     - Writer
   * - DMA load
     - read
     - write, when ``TABLE`` (bit 102) is set
     -
     -
   * - DMA store
     - write
     -
     -
     -
   * - BILINEAR
     - read
     - read, when ``SEQF`` is set
     -
     -
   * - PATH.BEGIN, PATH.DECIDE
     -
     -
     - write
     -
   * - PATH.GATHER
     -
     -
     - read
     -
   * - PATH.EMIT
     - write
     -
     - read
     - write
   * - any class with ``PMASK`` nonzero
     -
     -
     - read
     -

Issue
~~~~~

An operation leaves the issue stage when it conflicts with no operation in
flight, a slot is free and its unit takes it. A FENCE leaves once nothing is
in flight. Issue is in order, so a blocked operation holds every younger one.
The issue stall counter counts the cycles in which the head operation waits
for a conflict to clear or, for a ring load, for its ring slot. A FENCE
waiting for operations in flight, a wait for a free slot and a wait for the
unit to take the operation are not counted.

* ``op_skip`` is set for an operation with a nonzero ``PMASK`` when the bit of
  the current tile path is clear, or the path is not L0, L1 or Full. The path
  is read when the operation issues, which is after every earlier PATH.BEGIN
  and PATH.DECIDE has retired. ``bw_tile`` must drive the new path no later
  than the cycle in which it retires the DECIDE.
* A ring load leaves only when its ring slot is free. The four slots are
  full at START, after every FENCE and after an abort, and all four become
  free when a ring CONV with ``WCOLD`` leaves. A ring load makes its
  slot loading when it issues and full when it retires, and the MAC array
  makes a full slot free when it releases its chunk. A ring load does not
  wait for a ring CONV in flight because of the CONV's ``RB`` range, and every
  other conflict is checked as usual.
* A write notice is sent one cycle after each issue of an operation that has a
  W range or writes system memory. Its scratchpad fields are zero when there
  is no W range, and its system-memory fields are zero unless the class writes
  system memory and the length is nonzero.
* The retired-instruction counter counts every instruction of the job:
  operations when they retire, SETs when they are decoded and FENCEs when they
  are passed.

FENCE and job end
~~~~~~~~~~~~~~~~~

A FENCE waits until every operation in flight has retired. With FRAME, the
command processor then pulses ``frame_start`` for one cycle. Each pulse starts
a frame: the two pixel sequence counters restart at zero, and the depth cache
drops its queued commits and invalidates every entry.

Two FRAME fences in a row pulse ``frame_start`` on two consecutive cycles. The
second pulse starts an empty frame, so the state afterwards is the same as
after one FRAME fence, and a first batch of lookups after it follows the lag
rule from zero. A unit that takes ``frame_start`` must therefore accept a pulse
in every cycle.

With END, no further instruction is decoded, the outstanding fetch bursts are
completed and discarded, and then DONE is set and BUSY clears.

Faults and abort
~~~~~~~~~~~~~~~~

Each issued operation carries an issue index. A fault becomes pending when a
unit retires an operation with a nonzero fault field, or when an illegal or
fetch-error instruction reaches the issue stage, which gives it the index that
the next operation would have had. A pending fault stops issue at once, and an
older fault that arrives later replaces it. The reported code is the lowest
set bit of the pending operation's fault field.

Once no operation older than the pending one is in flight, we raise ``abort``
and hold it for at least 4 cycles and until every unit reports ``idle`` and
every fetch burst has completed. Retires that arrive during ``abort`` are
ignored. ``frame_start`` pulses in the first cycle with ``abort`` low, when
the scoreboard, the slots and the queues have been cleared, and one cycle later
the fault is reported: STATUS and ``IRQ_STATUS`` are set, ``FAULT_INDEX`` and
``RING_HEAD`` hold the faulting entry and BUSY clears. A new START can follow
at once, without a reset.
