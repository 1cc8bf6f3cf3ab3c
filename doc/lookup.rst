Connection lookup
=================

``flt_lookup`` maps a connection tuple to its connection number and
generation (``flt_pkg::conn_ref_t``). It holds up to 4,096 exact tuples in a
two-way cuckoo table, answers one lookup every two cycles in request order,
and keeps a 16-entry cache of recent connections in front of the table. An
insert and delete engine changes the table in the cycles that lookups do not
use.

The key is ``flt_pkg::tuple_t``: port number, outer VLAN ID, IP version,
remote and local address (IPv4 zero-extended to 128 bits) and remote and local
TCP port, 303 bits in all. A hit is an exact compare of the whole tuple.

Table organization
------------------

Each of the two ways has ``CFG.lookup_buckets`` buckets (2,048) of
``CFG.lookup_slots`` slots (2). A tuple can live in bucket ``h0(t)`` of way 0
or bucket ``h1(t)`` of way 1, in either slot. Beside the table, a stash of
``CFG.lookup_stash`` entries (4) is held in flops and compared by every lookup.

Every slot is a 320-bit entry:

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - field
     - bits
     - meaning
   * - valid
     - 319
     - slot holds a connection
   * - conn
     - 318:303
     - generation (4 bits) and connection number (12 bits)
   * - tuple
     - 302:0
     - ``flt_pkg::tuple_t`` as packed

There is one ``flt_ram_sp`` per way and slot, 2,048 x 320 bits each, so a move
or a delete rewrites one whole entry and never needs a read-modify-write of a
wider word.

Why buckets of two slots and a stash
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The plan first had two ways of 4,096 single-slot buckets. With two choices and
one slot per bucket, a cuckoo table can only be filled to half its slots
before insertion starts to fail, and 4,096 connections in 8,192 slots is
exactly that limit. Near it, random sets of tuples regularly contain a group
that cannot be placed at all, and a 32-move limit gives up even on sets that
could be placed. A host that installs its 4,096th connection must not see it
refused.

We keep the same storage but group it as 2,048 buckets of two slots per way.
With two slots per bucket the placement limit rises to close to 90% of the
slots, so at 50% load the home buckets almost always have room and cuckoo
paths stay short. The stash takes the rare tuple for which the 32-move search
still fails, which makes a failed insert depend on several such tuples at once
(Kirsch, Mitzenmacher and Wieder, "More Robust Hashing: Cuckoo Hashing with a
Stash"). An insert is refused only when the search fails with all four stash
entries in use, and then the table is left exactly as it was.

Hash functions
--------------

Both hashes are H3 functions (Carter and Wegman, "Universal Classes of Hash
Functions"): bucket bit ``j`` of way ``w`` is the parity of the tuple ANDed
with a 320-bit mask ``M[w][j]``. The tuple is the packed ``tuple_t`` with
``local_port[0]`` at bit 0, zero-extended to 320 bits. ``B = log2(lookup_buckets)``
bits are used (11 in the full build, 7 in the reduced one).

The masks come from a xorshift32 generator, ``x ^= x << 13; x ^= x >> 17;
x ^= x << 5``, one stream per way. Way 0 starts from ``0x3C6EF372`` and way 1
from ``0xA54FF53A``. For each way, the generator is stepped once per 32-bit
mask word, in the order ``j = 0 .. B-1`` and, inside each ``j``, word
``k = 0 .. 9``. Word ``k`` supplies mask bits ``32k+31 .. 32k``, and the first
step output is used (the seed itself is not).

The hash takes two pipeline stages: the parities of the ten 32-bit words, then
the parity of those ten bits.

Lookups
-------

A request is accepted when ``req_valid_i`` and ``req_ready_o`` are both
high. ``req_ready_o`` is high only in every other cycle, so that the table
read three cycles later falls in the lookup half of the RAM schedule. A request
that is offered in the wrong cycle therefore waits one cycle, and back-to-back
requests are accepted at one every two cycles.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - 1
     - request registered
   * - 2
     - first hash stage, cache compared in 32-bit chunks, tuple compared with
       the older lookups still in flight
   * - 3
     - second hash stage, cache hit decided
   * - 4
     - both ways read at their buckets, unless the cache hit
   * - 5
     - the four slots, the stash and the entry in motion compared in chunks
   * - 6
     - result chosen and written into the response FIFO
   * - 7
     - ``resp_valid_o``

The response for a request accepted in cycle *t* is valid in cycle *t* + 6
when ``resp_ready_i`` has kept the FIFO drained. Responses leave in request
order and carry the request's tag. A miss returns ``hit = 0`` and a zero
``conn``. A credit counter admits a request only if the 8-entry response FIFO
has room for it behind every lookup in flight, so backpressure on the
responses stops the requests and never drops a result.

Recent-connection cache
~~~~~~~~~~~~~~~~~~~~~~~

The cache holds 16 tuples with their ``conn``. A lookup that hits in the cache
skips the table read, and ``cache_hit_o`` pulses once for it. A lookup that
misses the cache but hits in the table or the stash fills the cache with its
tuple, into the lowest invalid entry or else the entry named by a round-robin
pointer.

Every delete invalidates the cache entry that holds its tuple, in the cycle
after the entry leaves the table or stash. A fill from a lookup whose table
read came before such a delete is dropped, so the cache never keeps a removed
tuple. A lookup also does not fill when an older lookup of the same tuple is
still in flight, so a tuple is never cached twice.

Insert and delete
-----------------

Commands are taken one at a time when ``cmd_valid_i`` and ``cmd_ready_o`` are
high, and each ends with a one-cycle ``cmd_done_o`` with ``cmd_ok_o``. The
engine owns the RAMs in the cycles between lookup reads, so commands never
slow the lookups down.

Every command first hashes its tuple, reads both home buckets and compares
them and the stash.

- A delete of a present tuple clears its slot or stash entry and reports
  ``ok``. A delete of an absent tuple reports not ``ok``.
- An insert of a tuple that is already present (with any ``conn``) reports
  not ``ok`` and changes nothing.
- An insert with a free home slot writes it and reports ``ok``. Way 0 is
  preferred over way 1, and slot 0 over slot 1.
- Otherwise the engine looks for a cuckoo path.

Cuckoo path
~~~~~~~~~~~

The path is searched without writing anything. The engine picks a way and slot
of the home buckets at random (from a 16-bit LFSR), takes the entry there as
the first victim, hashes it, and reads the victim's other bucket. A free slot
there ends the search. Otherwise one of its slots is picked at random as the
next victim. A slot that is already on the path is never picked again, since
it will hold a different entry once the path is applied. The search gives up
when it has ``CFG.lookup_moves`` (32) victims and no free slot, or when both
slots of a bucket are on the path.

The path is then applied from its end. The last victim is read, held in the
moving register, and written into the free slot. Each earlier victim is then
read and written into the slot the later one has just left, and finally the
new tuple is written into the first path slot. Every write puts an entry in its
new slot while its old slot still holds it, and the old slot is only
overwritten by the next entry of the path. A lookup therefore always finds a
live entry, at one place or two. The moving register is compared by every
lookup as well.

When the search gives up, the new tuple goes into a free stash entry, the
command reports ``ok`` and ``stash_use_o`` pulses. With the stash full the
command reports not ``ok``, ``insert_fail_o`` pulses, and the table and stash
are unchanged. A stash entry stays in the stash until it is deleted.

Command timing
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - command
     - cycles from accept to ``cmd_done_o``
   * - delete from the stash, insert of a present tuple, delete of an absent tuple
     - 7 to 8
   * - delete from the table, insert into a free home slot
     - 9 to 10
   * - insert over a path of *n* moves (measured for 31 and 32)
     - about 10 *n*, 319 for 31 moves

Ordering between commands and lookups
-------------------------------------

A lookup accepted in the cycle of a command's ``cmd_done_o`` or later sees
the command's effect, from the table, the stash and the cache alike. A lookup
accepted before the command was accepted sees the state before it. A lookup
accepted in between may see either state, never anything else. A lookup of an
entry that a path moves is never affected.

Reset and initialization
------------------------

The RAMs are not initialized, so after every reset the unit writes zeros into
all buckets of all four RAMs, one bucket per cycle. ``init_done_o`` rises
``CFG.lookup_buckets`` cycles after reset is released (2,048 in the full
build). Until then ``req_ready_o`` and ``cmd_ready_o`` are low, and a request
or command that is already offered is taken in the first cycle after the sweep
in which it may be. A reset discards the lookups and the command in flight and
empties the table, the stash and the cache. No completion or response is
produced for them.

``enable_i`` low holds ``req_ready_o`` and ``cmd_ready_o`` low. Work already
accepted completes.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - signal
     - dir
     - type
     - meaning
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``enable_i``
     - in
     - 1
     - allows new lookups and commands
   * - ``init_done_o``
     - out
     - 1
     - table cleared after reset
   * - ``req_valid_i``, ``req_ready_o``
     - in, out
     - 1
     - lookup request handshake
   * - ``req_i``
     - in
     - ``req_t``
     - ``tuple``, ``tag`` (default ``flt_pkg::lookup_req_t``, 8-bit tag)
   * - ``resp_valid_o``, ``resp_ready_i``
     - out, in
     - 1
     - lookup response handshake
   * - ``resp_o``
     - out
     - ``resp_t``
     - ``hit``, ``conn``, ``tag`` (default ``flt_pkg::lookup_resp_t``)
   * - ``cmd_valid_i``, ``cmd_ready_o``
     - in, out
     - 1
     - command handshake
   * - ``cmd_i``
     - in
     - ``cmd_t``
     - ``op`` (``LOOKUP_INSERT``, ``LOOKUP_DELETE``), ``tuple``, ``conn``
       (default ``flt_pkg::lookup_cmd_t``)
   * - ``cmd_done_o``
     - out
     - 1
     - one-cycle pulse at the end of a command
   * - ``cmd_ok_o``
     - out
     - 1
     - the command succeeded, valid with ``cmd_done_o``
   * - ``cache_hit_o``
     - out
     - 1
     - pulse per lookup answered by the cache
   * - ``stash_use_o``
     - out
     - 1
     - pulse per insert placed in the stash
   * - ``insert_fail_o``
     - out
     - 1
     - pulse per insert refused for lack of room

A request, command or stalled response must hold its value until it is
accepted. Assertions check these handshakes, that no two lookups are
accepted in consecutive cycles, that the response FIFO never overflows, and
that no entry is accepted before ``init_done_o``.

Configuration
-------------

The unit reads ``lookup_buckets``, ``lookup_slots``, ``lookup_stash``,
``lookup_cache`` and ``lookup_moves`` from ``CFG``. The reduced builds keep 128
buckets per way, for 256 connections at the same 50% load. ``lookup_buckets``
must be a power of two.

Verification
------------

``tb_lookup`` (``dv/unit/lookup``) checks the unit against a model kept in an
associative array, updated at each ``cmd_done_o``, with the ordering rule above
for lookups that overlap a command of the same tuple. Its own copy of the hash
functions, written from this note, lets it check the RAM contents after each
phase: every valid entry sits in the bucket its hash selects, no tuple is held
twice, and table plus stash equal the model. Responses are checked for order by
tag. Runs start from random flop and RAM contents, with assertions on.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - test
     - what it does
     - result
   * - random
     - fills to 4,096 entries with random tuples while random lookups run
       (live, deleted and unknown tuples, responses 75% ready, ``enable_i``
       dropped at times), then 4,096 mixed inserts and deletes at full size,
       refill, and a lookup of every live and recently deleted tuple. A set of
       hot tuples keeps the cache busy and is deleted and reinserted with new
       generations while cached
     - no insert failure and no stash use on seeds 1 to 3, all lookups correct
   * - random with ``+server``
     - the same with tuples that share one local endpoint and one remote /24,
       so that only 24 tuple bits vary
     - no insert failure and no stash use on seed 5
   * - chain
     - builds chains of full buckets that force paths of 31 and 32 moves and
       looks up the entries of the path before, during and after their moves;
       then chains of 33 and 34 moves fill the stash, a fifth insert fails with
       the table unchanged, and a stash delete makes room again
     - 319 and 329 cycles per path insert, all lookups correct
   * - rate
     - lookups offered in every cycle with responses always ready, while
       inserts and deletes run back to back, over 4,000 cycles
     - one lookup per 2.000 cycles, with 400 inserts and deletes in the
       same window
   * - reset
     - resets at random points of mixed traffic, refills, then offers a lookup
       and an insert of one tuple during the sweep
     - lookup taken in the first cycle after ``init_done_o``, insert completes
   * - random, reset (reduced build)
     - the same at 256 entries and 128 buckets per way
     - pass

``scripts/unit_test.sh dv/unit/lookup`` builds both variants and runs all eleven
tests in about 90 s of CPU, nearly all of it in the two builds.

Limits
------

- A stash entry is never moved back into the table, even when a delete later
  makes room for it. At 50% load the stash has not been used by any random
  test.
- The moving register is compared by every lookup although, with the path
  applied from its end, an entry is never absent from the table while it is
  moved. It costs one tuple compare and covers the path order.
