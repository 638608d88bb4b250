DMA load and store
~~~~~~~~~~~~~~~~~~

A DMA load (``OPC`` 0x08) copies bytes from system memory into the
scratchpad or into the hyperplane table. A DMA store (``OPC`` 0x09) copies
scratchpad words to system memory. Both describe a block of up to three
dimensions. On the system-memory side a row is a run of bytes that may start
at any byte address and have any length. On the scratchpad side the data is
addressed in 64-byte words with a stride for each dimension, so the layout of
a tensor in the scratchpad can differ from its layout in memory while every
AXI burst stays long.

The operation always uses the parameter slot (``XUSE`` must be 1). The slot's
system-memory range is both the declared range and the start of the transfer:
the first byte moved is at the slot's base address. The scratchpad range is
``W`` for a load and ``RA`` for a store, and the transfer starts at that
range's base word.

Fields
^^^^^^

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - instr 102
     - ``TABLE``
     - load into the hyperplane table instead of the scratchpad
   * - instr 104:103
     - ``STREAM``
     - stream 0 to 3
   * - instr 105
     - ``BLOCK``
     - block-interleaved scratchpad side (see below)
   * - instr 108:106
     - ``ZCNT``
     - planes minus one
   * - instr 113:109
     - ``SX``
     - scratchpad column stride, words
   * - instr 125:114
     - ``SY``
     - scratchpad row stride, words
   * - instr 126
     - ``WSYNC``
     - ring load of the MAC array's weight ring (load only)
   * - instr 127
     - reserved
     - must be zero
   * - ext 85:72
     - ``XCNT``
     - bytes per row minus one, or with ``BLOCK`` columns minus one
   * - ext 93:86
     - ``YCNT``
     - rows minus one
   * - ext 105:94
     - ``DY``
     - system-memory row stride, 64-byte units (with ``BLOCK`` the length
       and stride of a row pair)
   * - ext 117:106
     - ``DZ``
     - system-memory plane stride, 512-byte units
   * - ext 127:118
     - ``SZ``
     - scratchpad plane stride, words

We write ``D0`` for the slot's base address, ``S0`` for the base of the
scratchpad range, ``NX = XCNT + 1``, ``NY = YCNT + 1`` and ``NZ = ZCNT + 1``.
All address arithmetic is exact (no wrap at 40 bits or at 13 bits).

Byte mapping
^^^^^^^^^^^^

With ``BLOCK`` clear, row ``y`` of plane ``z`` is the run of ``NX`` bytes at

  ``A(z, y) = D0 + 512 DZ z + 64 DY y``

and byte ``k`` of the run (``0 <= k < NX``) maps to byte ``k mod 64`` of
scratchpad word

  ``S0 + SZ z + SY y + SX floor(k / 64)``

so every row starts at byte 0 of a scratchpad word, whatever the alignment of
``A(z, y)``. The last word of a row is partial when ``NX`` is not a multiple
of 64. A load writes only the bytes that the mapping names (a byte strobe per
byte). A store writes only the system-memory bytes of the runs.

With ``BLOCK`` set, the scratchpad side is a plane of ``NY`` rows and ``NX``
columns, and system memory holds it in blocks of 4 columns by 2 rows, one
64-byte word per position. This is the sampling layout of the layouts section
when the plane is one 32-channel slice of one quarter map. Row pair ``p`` of
plane ``z`` (``0 <= p < ceil(NY / 2)``) is the run of ``64 DY`` bytes at
``A(z, p)``. Word ``j`` of that run (``0 <= j < DY``), bytes ``64 j`` to
``64 j + 63``, belongs to

  ``col = 4 floor(j / 8) + (j mod 4)``, ``row = 2 p + (floor(j / 4) mod 2)``

and maps to scratchpad word ``S0 + SZ z + SY row + SX col``. A word with
``col >= NX`` or ``row >= NY`` is padding: a load discards it and a store
writes 64 zero bytes there without reading the scratchpad. Every scratchpad
word of a block transfer is moved whole.

Storing quarter map ``g`` of a ``W x H`` map kept pixel-major in the
scratchpad (pixel ``(x, y)``, slice ``s`` at word ``M + S (W y + x) + s``)
takes ``S0 = M + S (W gy + gx)``, ``SX = 2 S``, ``SY = 2 S W``, ``SZ = 1``,
``NX`` and ``NY`` the quarter map's own size, ``NZ = S``, ``DY = 8 QWL`` and
``DZ = QWL QHL``. Every burst is then an aligned 512-byte burst.

Elements are moved in order of plane, then row (row pair with ``BLOCK``), then
byte. When two elements name the same scratchpad byte (a load) or the same
system-memory byte (a store), the later one is the result.

Hyperplane table
^^^^^^^^^^^^^^^^

A load with ``TABLE`` set writes 32-byte table words instead of scratchpad
bytes. Table word ``w`` is the 32 bytes at ``D0 + 32 w``, for ``w`` from 0 to
``NX / 32 - 1``. The element order of the table is given in the layouts
section. Such a load must be one row (``YCNT = 0``, ``ZCNT = 0``, ``BLOCK``
clear), ``NX`` must be a multiple of 32 up to 16,384, and ``W_LEN`` must be
zero. The command processor treats it as the writer of the hyperplane table.

Ring loads
^^^^^^^^^^

A load with ``WSYNC`` set moves its bytes like any other load. The command
processor issues it only when its slot of the weight ring is free, as given
in the MAC array section "Weight ring handshake", and marks the slot full when
the load retires. A store with ``WSYNC`` set is illegal.

Streams and completion
^^^^^^^^^^^^^^^^^^^^^^

Operations on one stream complete and retire in issue order. There is no order
between streams, and the unit may interleave their transfers in any way. Each
stream has its own load engine, so a long load holds back only the loads of its
own stream, and the read bursts of all engines share the AXI port round-robin.
A load is complete when its last scratchpad or table word is written. A store is
complete when the last write response has been received. The order of AXI
transactions within an operation is free, except that overlapping bytes of a
store are written in transfer order (every store burst uses one AXI ID).

The unit splits each run into INCR bursts at 512-byte boundaries. A run that
covers an aligned 512-byte block moves it in one 16-beat burst, and only the
first and last burst of a run can be shorter. A store sends whole beats with
``wstrb`` cleared on the bytes that are not written.

AXI identifiers
^^^^^^^^^^^^^^^

The unit is the only AXI master of the block, and it shares the port between
instruction fetch, tap-cache fills, DMA operations, record writes and table
loads.

.. list-table::
   :header-rows: 1

   * - ID
     - Use
   * - 0 to 31
     - read bursts, one ID per burst in flight (fetch, fill and DMA load
       alike), so read data may return in any order
   * - 32
     - DMA store bursts, responses in order
   * - 33
     - record-write bursts from the writer, responses in order

Up to 32 read bursts and 8 write bursts are outstanding. The read buffer holds
64 bursts of 16 beats. A burst takes a buffer slot when its address is sent and
keeps it until its last beat is delivered, but its ID is free again as soon as
its last beat arrives. Bursts that arrive ahead of an older burst of the same
client wait in the buffer without holding back further reads. Because room is
reserved before the address is sent, ``rready`` is high from the first rising edge
of ``clk`` after ``rst_n`` rises and a slow client never stalls another one.

Read streaming is one beat per cycle as long as the 32 outstanding bursts cover
the latency. When the memory interleaves the beats of every due burst, an ID
is held for the latency plus the time the burst is spread over, so the rate
falls below one beat per cycle from about 300 cycles of latency.

Range violations and errors
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every system-memory byte and every scratchpad word that a transfer names is
checked against the operation's declared ranges:

* a system-memory byte at or above ``D0`` plus the slot's length;
* a scratchpad word outside the ``W`` range (load) or the ``RA`` range
  (store).

Such an access is suppressed and the operation reports a range violation. A
load writes zero for a system-memory byte outside the range, and writes no
scratchpad word outside its range. A store writes zero bytes to memory for a
scratchpad word outside its range and clears the strobe of a memory byte
outside its range. Padding words of a ``BLOCK`` transfer are checked like any
other memory byte, for a load as well as a store. The beats that hold
suppressed bytes may still be read or sent (a sent beat has the bytes' strobes
clear), and an AXI error on them is reported with the range violation.

An AXI SLVERR or DECERR on any beat or response of the operation sets the
matching fault bit. The operation still runs to its end. The data of a read
beat with an error response is written as received, and the destination is
unspecified afterwards.

Illegal encodings
^^^^^^^^^^^^^^^^^

The following are illegal instructions, in addition to the common rules:

* ``XUSE`` clear, or a slot length of zero;
* reserved bits, ``NPIX``, ``SEQF`` or ``RB_LEN`` nonzero;
* a load without ``TABLE`` and ``W_LEN`` zero, or with ``RA_LEN`` nonzero;
* a store with ``RA_LEN`` zero, or with ``W_LEN``, ``TABLE`` or ``WSYNC``
  nonzero;
* a load with ``WSYNC`` that breaks the weight ring rules of the command
  processor;
* ``TABLE`` with any of ``BLOCK``, ``YCNT``, ``ZCNT`` or ``W_LEN`` nonzero,
  or with ``NX`` not a multiple of 32;
* ``BLOCK`` with ``DY`` zero.
