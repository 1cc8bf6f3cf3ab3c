Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it. They worked concrete
cases through the plan and reported only faults they could show. The table keeps each fault, the fix that
went into the plan, and the test or run that covers it. A row whose test has not landed says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - Commits for connections A, B, A arrive at cycles 0, 2 and 4. The third reads the state RAM before the
       first writes back, sees the old rcv_nxt, files in-order data as an island, and its write-back undoes
       the first update. One connection at 64-byte frames hits the same hazard.
     - high
     - Every event between read and write-back forwards its updated state, youngest match first. The island
       record and the placement context forward the same way.
     - conn and conn_ref unit tests: events A, B, A two cycles apart, eight back-to-back frames of one
       connection, and random runs that fail unless both forwarding distances were used. Connection pipeline model
       (``make model``). ooo unit test: back-to-back and A, B, A events and steals followed by B, B, A
       (distance five); its random runs fail unless distances two to five are all used, which covers the
       odd-cycle cases C2 and C3 at unit level.
   * - DR2
     - A 9,018-byte in-order segment is placed cut-through, its early bursts return OKAY, an ACK or
       completion goes out, and then the frame fails its FCS.
     - high
     - The confirmed pointer is the lesser of the committed and written sequences, and ACKs, completions
       and digests use only it.
     - Receive message model (``make model``). place unit test DR2 case, and the top-level run
       ``b100_rx_dr2`` (``make test-toe``).
   * - DR3
     - An exception job heads the only placement queue while the exception ring is full, so ring data for
       every connection stops behind it. Dropping the job instead loses a FIN.
     - high
     - One job queue per destination, pass-through dropped while its ring is full, and an exception credit
       taken before the state change, the frame dropped with the state unchanged otherwise.
     - conn unit test: an exception without a credit drops the frame with the state unchanged. place_host
       unit test: a full exception or pass-through ring never holds up completions. The top-level run
       ``b100_rx_dr3`` fails today and is listed in the known issues.
   * - DR4
     - An ACK waits in the gate for bytes whose write returns SLVERR. The connection pauses and its ACK never
       leaves, and with one shared gate every other connection's ACKs wait behind it.
     - high
     - One pending ACK per connection, released by its own confirmed pointer, replaced by newer requests,
       cleared by a placement failure or a generation change.
     - Receive message model (``make model``). place unit test DR4 case, and the top-level run
       ``b100_rx_slverr``.
   * - DR5
     - During an abort's release walk over 300 buffers the audit sees their stale generation, frees some,
       one is reallocated to another island, and the walker frees it a second time.
     - high
     - A releasing bit per owner in flops, skipped by the audit, and every free a compare-and-free on the
       owner tag.
     - Compare-and-free: bufmgr unit test (double free ignored and counted). Releasing bit: bufmgr_audit unit
       test (walks under the releasing bit). The audit is not wired into flt_bufmgr yet.
   * - DR6
     - A double-bit error truncates a free list and the audit returns every buffer freed before it,
       including those still in the head cache, so one buffer reaches two owners.
     - high
     - A free epoch per pool advanced on truncation, reachable buffers restamped, and the audit returning
       only free buffers of an older epoch.
     - bufmgr_audit unit test (truncations with the restamp on time, late, and twice before it). The audit
       and the epochs are not wired into flt_bufmgr yet.
   * - DR7
     - A corrupt in-order segment inside a digest range is folded into the CRC by cut-through placement
       before its FCS fails, and the retransmission is folded in again.
     - high
     - Each job saves the partial CRC it started from. A completing commit makes its end value the
       committed one, and a reject restores the first rejected job's value.
     - Receive message model (``make model``) with the digest position modelled. place unit test digest
       runs with rejected jobs. The corrupt-retransmission case is not a named test of its own.
   * - DR8
     - After a reorder and a drained island the speculative sequence stays behind rcv_nxt, so cut-through
       never resumes, and a late corrupt duplicate can overwrite confirmed bytes.
     - medium
     - Every commit that advances rcv_nxt brings the speculative sequence up to it, and the speculative test
       also requires the segment not to start below the confirmed pointer.
     - Receive message model (``make model``). place unit test DR8 case (cut-through resumes after a
       reject). The drained-island half waits for flt_ooo to be wired.
   * - DR9
     - An RTO entry sits in a wheel slot 1 s away when a delayed ACK is armed 500 us ahead, so the ACK leaves
       about 1 s late.
     - medium
     - The timer record holds its slot's deadline, and a rearm earlier than that moves the entry in
       constant time through doubly linked slot lists.
     - rtx unit test ``levels_1`` (RTO 1,000,000 ticks away, a delayed ACK 500 ticks ahead fires on time).
       flt_rtx is not wired yet.
   * - DR10
     - With islands every commit took a second pass and each pool-empty commit added a steal event, 297 to
       446 M events/s against 266 M/s of capacity at 64 bytes.
     - high
     - In-window data and ACKs finish in one pass, and steals are applied in the island RAM's idle phase
       without a pass.
     - ooo unit test: steals in the cycles between events without an event slot. The one-pass slow path in
       flt_conn is not built yet.
   * - DR11
     - Every buffer starts in bank 0, so small frames and free-list links all hit one bank and the abort
       walker slows to 2.26 cycles per buffer or ingress drops.
     - high
     - Row r of buffer b sits in bank (r + b) mod 4.
     - bufmgr unit test: 64-, 65- and 9,018-byte frames at line rate with the release walker running.
   * - DR12
     - A covering retransmission drops a holder count by six at once, so Highest must step over empty lists,
       and stealing the last buffer of a singly linked chain needs a walk.
     - medium
     - Multi-buffer releases go through the release walker one list move per buffer, and chains are doubly
       linked.
     - Walker and doubly linked descriptors: bufmgr unit test. Holder lists one move per buffer:
       bufmgr_steal unit test. Covered islands released by one walk: ooo unit test. Not wired yet.

Second review
-------------

A second reading of the plan against the requirements found the cases below. Rows without a landed test say
so.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - With rcv_nxt at 1000 and an island at 2000-5000, the peer resends 1000-2000 and then a corrupt
       2000-3000 back to back. The second is speculated before the first commits, the first commit drains
       the island, and the corrupt burst either overwrites committed bytes or is confirmed by its own OKAY.
       The model found the same fault without an island, for a retransmission that commits ahead of a live
       speculative job.
     - high
     - A commit that does not land on the oldest live speculative job cancels every speculative job of the
       connection. Their responses no longer move the written sequence, which falls back to the first
       cancelled byte.
     - Receive message model (``make model``, rule SPECULATION_CHAIN). place unit test P2 and P3. P1 needs
       islands and has not landed.
   * - R2
     - A double-bit error in a row read by an island drain after commit stops the confirmed pointer, the
       pending ACK never leaves, and the peer's resend lies below rcv_nxt, so the connection hangs.
     - high
     - flt_place cancels the connection's jobs and sends a read-failure event with the confirmed pointer,
       and flt_conn rolls rcv_nxt back to it without a pause.
     - Receive message model (rule READ_FAIL_ROLLS_BACK). place unit test P4 and P5. A read error before
       the commit is turned into EV_READ_FAIL at the commit (doc/place.rst), not a reject as P5 states.
   * - R3
     - After a commit, one burst of a segment returns OKAY and the next SLVERR. rcv_nxt rolls back to the
       middle of the segment, where no saved CRC value exists, so the digest of the resumed stream is wrong.
     - medium
     - Each burst carries its end CRC. An OKAY for committed data, or a commit, stores it as the confirmed
       digest state, which a rollback restores.
     - Receive message model (rule DIGEST_WITH_BURST). place unit test P6.
   * - R4
     - On a steady stream with 1 us write responses, each new ACK request replaces the pending one before
       the confirmed pointer reaches it, so no ACK leaves until the peer's window is used up.
     - high
     - The gate keeps the oldest requested number as its threshold and the newest as its target. Reaching
       the threshold sends an ACK for the confirmed pointer, and the target becomes the next threshold.
     - Receive message model (rule ACK_GATE_THRESHOLD). place unit test P7.
   * - R5
     - Two ways of 4,096 single-slot buckets hold 4,096 connections at exactly the 50% load limit of
       two-choice cuckoo hashing. Some tuple sets then cannot be placed by any sequence of moves, and the
       32-move limit refuses more, so an install fails with connection numbers free.
     - high
     - Each way is 2,048 buckets of two slots, the same storage, with a four-entry stash compared by every
       lookup. An insert fails only when the path search and the stash are both exhausted.
     - lookup unit test: fills to 4,096 entries on several seeds and a clustered tuple set without a failure;
       forced 33- and 34-move paths go to the stash.
   * - R6
     - In the four-port build each port FIFO gathered a whole frame before the shared pipeline saw it. An
       in-order 1,518-byte frame then needs 48 more cycles after its last beat at the port, so the budget
       reaches about 100 cycles against 64, and a 9,018-byte frame about 334.
     - high
     - Ports pass beats cut-through, each port has its own parser, and the parsers' beats are merged beat by
       beat with per-port state in the buffer writer.
     - rx_port unit test (latency of 6 cycles from last word to last beat, unloaded). End to end, the
       top-level runs ``rx_latency`` measure the last beat to the completion write (``make test-toe``).
