Scratchpad
~~~~~~~~~~

The scratchpad holds 448 KB as 7,168 words of 64 bytes, addressed by a 13-bit
word address. It is built from 28 banks of 256 words. Each bank is two
256x256 single-port macros side by side, so a bank does one read or one write
of a whole word per cycle. Fifteen lanes reach every bank through a full
crossbar, and each bank has its own arbiter.

Map and banking
^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Region
     - Word addresses
     - Banks
     - Bank index
     - Row in the bank
   * - features
     - 0x0000 to 0x0FFF
     - 0 to 15, four groups of four
     - 4 × addr[4:3] + addr[1:0]
     - {addr[11:5], addr[2]}
   * - weights
     - 0x1000 to 0x17FF
     - 16 to 23
     - 16 + addr[2:0]
     - addr[10:3]
   * - tiles
     - 0x1800 to 0x1BFF
     - 24 to 27
     - 24 + addr[1:0]
     - addr[9:2]

In the feature region, addr[4:3] is the bank group. Every aligned block of 32
words holds eight consecutive words of each group, starting at offset 8g for
group g. The sampler's tap-cache lines are placed so that the four neighbours
of a bilinear tap come from the four groups, and lanes 4 to 7 can then read
one word from each group in the same cycle without meeting each other.
Consecutive words of any region fall in different banks, so unit-stride
streams from different lanes spread over the banks.

Word addresses 0x1C00 to 0x1FFF are outside the scratchpad. Units never issue
them, because every address is checked against the declared ranges first. If
one does arrive, it is accepted at once, a write to it is dropped and a read
returns zero.

Lanes
^^^^^

.. list-table::
   :header-rows: 1

   * - Lane
     - Requester
   * - 0
     - ``bw_dma``
   * - 1
     - ``bw_mx`` activations
   * - 2
     - ``bw_mx`` weights
   * - 3
     - ``bw_vec`` reads of the first pixel of a beat
   * - 4 to 7
     - ``bw_smp``, one per feature bank group
   * - 8
     - ``bw_tile``
   * - 9 to 12
     - ``bw_ggu``, lane 9 + k reads only words whose address ends in k
   * - 13
     - ``bw_vec`` reads of the second pixel of a pair
   * - 14
     - ``bw_vec`` result writes

A request is accepted in the cycle where ``req_valid`` and ``req_ready`` are
both high. The requester must hold ``req_valid`` and every request field
stable until then. The arbiter decides in the same cycle, so ``req_ready``
depends combinationally on the valid and address of every lane, and no lane
may derive ``req_valid`` or its address from ``req_ready``. A read returns its word with ``rsp_valid`` exactly four
cycles after acceptance (``BW_SPM_RD_LAT``), and the requester cannot refuse
it, so it must have room before it requests. A write returns nothing. Each
lane is served in order, so its responses come back in request order.

A write with every strobe bit set writes the word directly. Any other strobe
pattern, including all zeros, is a read-modify-write inside the bank. The
bank reads the word in the cycle after acceptance and writes the merged word
in the next, so it accepts no request in the cycle that follows an accepted
partial write.

Ordering
^^^^^^^^

Accesses to one bank take effect in acceptance order, and at most one request
per bank is accepted in a cycle. A read accepted after a write to the same
word (in any later cycle, from any lane) returns the written data, and a read
accepted before it returns the old data. Requests to different banks are
independent. Two lanes that must see each other's data are ordered by the
scoreboard, not by the scratchpad.

Arbitration and the grant bound
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each bank grants the request that has waited longest. Waiting time counts from
the first cycle a request is presented, so a request is never passed by one
presented later. Requests first presented in the same cycle are ordered by
lane, lowest first. Only the lanes that address the bank in a cycle take part,
and a lane that is refused keeps its age.

We state the bound for verification as follows. **A request is accepted no
later than 23 cycles after the first cycle it is presented**, so ``req_valid``
is never high with ``req_ready`` low for more than 23 consecutive cycles. When
a request arrives, at most eleven requests can be older, each of them holds
the bank for at most two cycles, and the bank can be busy for one more cycle
with a partial write accepted just before. Twelve lanes can meet on one bank:
the eleven general lanes and the one Gaussian lane whose number matches the
low two bits of the bank index. The Gaussian lanes only read, so they hold a
bank for one cycle. The bound is reached by the Gaussian lane when the eleven
general lanes issue partial writes to its bank, and the unit test and the bound
checker both measure it. With L lanes that can meet on a bank the bound is
1 + 2(L - 1) cycles, and a proof of the arbiter at four lanes and two banks
shows that 7 cycles holds in every reachable state and that 6 does not.

Reset
^^^^^

While ``rst_n`` is low every ``req_ready`` and ``rsp_valid`` is low. The
arbiter also keeps ``req_ready`` low in the first cycle after reset ends, so
a request presented then is accepted one cycle later at the earliest. Reads
in flight at reset return nothing. The memory keeps its contents, but a write
accepted in the last two cycles before reset may be lost.
