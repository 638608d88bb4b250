Formal proofs
=============

The proofs run in SymbiYosys on the RTL as shipped, read through Yosys with
``read_slang``. Each harness sits in ``dv/unit/<unit>/formal/`` next to its
``.sby`` file, and each unit has a make fragment ``formal.mk`` that adds its
target to ``FORMAL_TESTS``. A target passes only if every proof ends in PASS.
A time-out (600 s per proof, ``FORMAL_TIMEOUT``), an undecided induction or an
error counts as a failure.

The proof properties are immediate assertions in the harness. The same
properties are written as concurrent SVA in bound checkers
(``dv/sva/bw_dcache_formal_chk.sv``, ``dv/sva/bw_tile_formal_chk.sv`` and
``dv/sva/bw_dma_formal_chk.sv``), so they also run in simulation.

Abstractions
------------

Some library blocks are replaced inside the harnesses, and every replacement
over-approximates the real block, so a property proved on them holds on the
RTL.

* ``bw_ram_1r1w`` and ``bw_ram_sp`` are replaced by models that store only
  the word at one arbitrary, fixed address and return free data elsewhere
  (``dv/unit/dcache/formal/ram_one_word.sv``). A property that depends on RAM
  data is asserted only when the read hit that word. Because the address is
  arbitrary, this covers every address.
* ``bw_fp32_recip`` and ``bw_fp32_fma`` are replaced by valid pipelines of
  the real latency with free results (``fp_delay.sv``). The cache control
  never looks at converted depths.

Note that Yosys gives an undriven ``reg`` a separate free value at every use.
Free values in the harnesses are therefore declared as undriven ``wire``.

Depth cache
-----------

``dcache_min`` proves the search datapath at the CAM's own size. The Hamming
distance of ``bw_popcount`` (32 bits) equals the bit count, and
``bw_min_tree`` (64 entries of 7 bits, two stages, enable high as in the CAM)
returns the minimum and the lowest index that holds it, two cycles after its
inputs.

``dcache_lag_count`` and ``dcache_lag_order`` drive ``bw_dcache_cam`` at full
size (64 entries, a commit queue of 256 and a signature ring of 128) with
lookups and commits numbered from 0 after a flush, in program order, and any
lag from 1 to 128, any flush, null lookups, null commits and backpressure.

* Count, unbounded: when lookup n starts its search, exactly
  max(0, n - L + 1) commits have been applied since the flush. Helper
  assertions on the state machine make this 1-inductive. A frame is assumed
  to hold fewer than 2^17 lookups.
* Order, bounded: the commit applied before lookup n has sequence number
  n - L, and it carries the signature and null flag of lookup n - L.

Together they give the rule that lookup n sees exactly the commits numbered
n - L or lower. We left out the glue between the entries and the tree (the
registered distances and the window start of the winner) from the proofs. A
full-CAM search proof with both in it did not finish induction within ten
minutes. The bound checker asserts the whole search, window start included,
in simulation. The signature hash and the depth conversion are not covered.

The harnesses tie ``fault_pending`` low. While a fault is pending the cache
drops every commit, and a lookup that waits for a dropped commit goes on
without it, so the lag rule does not hold in an aborted job. The Lag section
of the depth-cache specification allows this, because every job starts with
the cache invalidated. In simulation the bound checker therefore checks the
count and the order only at lookups after the last flush or reset and before
the first cycle with ``fault_pending`` high. The search properties are
checked at every lookup. ``make test-dcache`` raises the fault while lookup 2
waits for commit 0 at a lag of 2, lets a lookup apply a commit out of step
after the fault has gone, and then checks the lag again in a clean job after
the flush.

Tile scheduler
--------------

``tile_queue_stall`` proves, for every tile side from 4 to 32, every clipped
tile size and every batch, that a pixel offered by ``bw_tile_queue`` and not
taken stays offered and unchanged in the next cycle. Taking at most 64 pixels
per batch and starting a batch only after the probe set is built are
assumptions, as ``bw_tile`` behaves.

``tile_queue_order`` runs batch 0 without stalls for every clipped size at
T = 4 and T = 8. Each taken pixel lies inside the tile and was not taken
before. The first ones are the probe set in candidate order, computed in the
harness from the probe rules of the path-selection section. The rest come in
raster order, and the queue reports pixels beyond the tile exactly when every
pixel has been taken. With the stall proof, the sequence is the same under any
backpressure, because the queue state moves only on a take or a probe skip.

Reorder buffer
--------------

``dma_rob_order`` checks ``bw_dma_rob`` with two clients against an abstract
AXI slave. The slave accepts any AR, interleaves beats of different IDs
freely and returns beats of one ID in order. Each request encodes its client,
number and length in its address, and each beat returns them with its beat
index, so a delivered beat names itself. The harness asserts the following:

* every delivered beat is the next beat of the oldest open request of its own
  client, so no beat is lost, duplicated or reordered;
* ``last`` marks exactly the final beat of each request;
* a response is delivered with its own beat;
* an AR ID is not reused while its burst is open;
* ``idle`` is asserted only when every accepted request has been delivered.

Bursts are limited to two beats, and the depth reaches about four delivered
beats. The per-stream retire order of ``bw_dma`` is not proved. The bound
checker asserts the same properties in simulation at three clients and bursts
of up to 16 beats.

Results
-------

The results below are from the make targets, run on a shared and heavily
loaded machine, so the times are pessimistic. The T = 8 order proof was run
on its own with a longer time limit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Property
     - Size
     - Depth
     - Engine
     - Make target
     - Result as run
   * - bw_dcache
     - minimum distance, lowest index on ties
     - 64 entries, 7-bit distances, 32-bit signatures
     - unbounded (induction, depth 4)
     - smtbmc bitwuzla
     - ``formal-dcache-cam``
     - PASS, 63 s
   * - bw_dcache
     - lookup n searches after exactly n - L + 1 commits
     - full CAM, lag 1 to 128
     - unbounded (induction, depth 4)
     - smtbmc bitwuzla
     - ``formal-dcache-cam``
     - PASS, 8 s
   * - bw_dcache
     - commit n - L applied before lookup n, with its own signature
     - full CAM, lag 1 to 128
     - 30 cycles
     - smtbmc bitwuzla
     - ``formal-dcache-cam``
     - PASS, 254 s
   * - bw_tile
     - an offered pixel is held until taken
     - T = 4 to 32, any size and batch
     - unbounded (induction, depth 3)
     - smtbmc bitwuzla
     - ``formal-tile``
     - PASS, 5 s
   * - bw_tile
     - every pixel once, probes first, then raster order
     - T = 4, every size
     - 48 cycles
     - abc bmc3
     - ``formal-tile``
     - PASS, 39 s
   * - bw_tile
     - every pixel once, probes first, then raster order
     - T = 8, every size
     - 112 cycles
     - abc bmc3
     - ``formal-tile``
     - PASS, 1,358 s, over the 600 s limit of the target
   * - bw_dma
     - no beat lost, duplicated or reordered per client
     - 2 clients, 32 slots, bursts of 1 or 2 beats
     - 11 cycles
     - smtbmc bitwuzla
     - ``formal-dma``
     - PASS, 125 s

All three checkers are bound in the top-level testbench, which compiles every
file of ``dv/sva``. The depth-cache checker is also bound in ``make
test-dcache`` and the DMA checker in ``make test-dma``, both in Verilator and
in the team simulator. The tile testbench does not bind the tile checker.
The scratchpad arbiter and the command scoreboard have their own proofs
(``formal-spm`` and the command processor's), which are not listed here.
