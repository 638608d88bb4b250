Depth cache
~~~~~~~~~~~

The depth cache narrows the hypothesis search of a pixel to a window around a
depth committed earlier for a pixel with similar reference features. It keys
its entries by a signature of ``K`` bits (``SIG_K``), one bit per hyperplane
of a table that the program loads. A BILINEAR with ``SEQF`` makes one lookup
per pixel, and a REDUCE in expectation mode with ``SEQF`` makes one commit per
pixel. The cache is absent from the minimal build.

Signature
^^^^^^^^^

Bit ``k`` of a pixel's signature, for ``k < K``, is 1 when ``d_k >= 0`` and
0 otherwise (a NaN gives 0, ``-0`` gives 1). Bits ``K`` to 31 are zero.
``d_k`` is the dot product of hyperplane ``k`` with the pixel's reference
features, computed slice by slice:

* ``T(k, s)`` is the dot product of the 32 table values of hyperplane ``k``,
  channels ``32 s`` to ``32 s + 31``, with slice ``s`` of the features, by
  the same exact products and five-level pairwise FP32 tree as the
  BILINEAR partial score;
* ``d_k`` starts at ``+0`` and adds ``T(k, 0)`` to ``T(k, S - 1)`` in slice
  order, one rounded FP32 addition each.

The table image has hyperplane ``k``, channel ``c`` at byte ``2 (k C + c)``
(see the layouts section). It is loaded by a DMA with ``TABLE`` and read by
every BILINEAR with ``SEQF``.

Entries and lookup
^^^^^^^^^^^^^^^^^^

The cache has 64 entries. Each holds a valid bit, a 32-bit signature, a
hypothesis position ``xi`` and a recency rank.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - entry in use
   * - signature
     - 32
     - signature of the committed pixel
   * - ``xi``
     - 12
     - ``floor(x)``, two's complement, saturated to -2,048 to 2,047
   * - rank
     - 6
     - 0 for the most recently used valid entry

A lookup computes the Hamming distance between its signature and each valid
entry's, and takes the smallest. Equal distances go to the lowest entry
index. The lookup hits when a valid entry exists and the smallest distance is
at most ``HAM_THRESH``. On a hit the window of ``NW = D / R`` hypotheses
starts at

  ``ws = min(max(xi + 1 - NW / 2, 0), D - NW)``

which is the set of ``NW`` hypotheses nearest to ``x``, a tie going to the
higher index. A window is therefore always ``NW`` wide and inside ``[0, D)``.
On a miss the pixel searches all ``D`` hypotheses. A hit also makes the entry
the most recently used.

Hypothesis position
^^^^^^^^^^^^^^^^^^^

Hypotheses are uniform in inverse depth, so a committed depth ``z`` (FP32)
becomes a continuous hypothesis position with one reciprocal and one fused
multiply-add, rounded once:

  ``x = fma(recip(z), INVD_SCALE, INVD_OFFSET)``

The entry keeps ``xi = floor(x)``, an integer. Values beyond the 12-bit range
saturate, ``+inf`` gives 2,047, and ``-inf`` and NaN give -2,048. The
fraction of ``x`` is not kept because the window depends only on ``floor(x)``.
A program sets ``INVD_SCALE = 1 / INVD_STEP`` and ``INVD_OFFSET = -INVD_BASE
/ INVD_STEP`` so that ``x`` is the hypothesis index.

Commits and replacement
^^^^^^^^^^^^^^^^^^^^^^^

A commit carries the sequence number ``m`` of a pixel and its depth. It uses
the signature computed at lookup ``m``:

* if a valid entry has exactly that signature, the entry is refreshed: its
  ``xi`` is replaced and it becomes the most recently used;
* else, if an entry is invalid, the lowest invalid entry is written and
  becomes valid and the most recently used;
* else the least recently used entry (rank 63) is written and becomes the
  most recently used.

The ranks of the valid entries are always a permutation of 0 to ``n - 1``,
``n`` being the number of valid entries. When an entry becomes the most
recently used, every valid entry with a lower rank moves up by one and it
takes rank 0. A newly valid entry pushes every other valid entry up by one.
Two entries never share a rank, so the victim is always unique.

A null commit changes no entry. A commit whose lookup was null (a skipped
BILINEAR) is treated as a null commit.

Lag
^^^

Lookups and commits are numbered from 0 at the start of a frame, each in
program order. With ``L`` the ``LAG`` register, lookup ``n`` sees exactly the
commits numbered ``n - L`` or lower. Commit ``m`` is applied after lookup
``m + L - 1`` and before lookup ``m + L``, and lookup ``n`` waits until commit
``n - L`` has arrived. Commits that arrive early wait in a queue of 256
commits, which the commit rule of the command processor keeps from
overflowing. The outcome depends only on the program and its data, whatever
the timing of the two streams.

While a fault is pending, the cache takes every commit and drops it, so an
older REDUCE always retires and the fault is reported. The weight ring counts
every slot as loaded for the same reason. The cache contents of an aborted
job do not matter, because every job starts with the cache invalidated.

A null lookup advances the lookup number and touches nothing, and its window
is a miss. Job start and frame start invalidate every entry, drop every
queued commit and restart both numbers at 0.

Minimal build
^^^^^^^^^^^^^

Without the cache every lookup misses and every commit is dropped. The
numbering, the handshakes and the decode rules on the lag and the commits
stay, so a program runs unchanged and searches every hypothesis.

Throughput
^^^^^^^^^^

The hash computes one hyperplane of one slice per cycle, so a pixel takes
``K S`` cycles, and it accepts the next pixel's slices while the previous
lookup is in progress. A lookup takes about ten cycles after the signature
is complete, plus any wait for its commit. The sampler streams the slices of
the next BILINEAR while the previous one searches, so the hash is hidden
when ``K <= (D / R)(VIEWS - 1) / 0.9`` (see BILINEAR).
