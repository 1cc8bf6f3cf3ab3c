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
     - Connection pipeline model (``make model``). The flt_conn directed test has not landed.
   * - DR2
     - A 9,018-byte in-order segment is placed cut-through, its early bursts return OKAY, an ACK or
       completion goes out, and then the frame fails its FCS.
     - high
     - The confirmed pointer is the lesser of the committed and written sequences, and ACKs, completions
       and digests use only it.
     - Receive message model (``make model``). The flt_place directed test has not landed.
   * - DR3
     - An exception job heads the only placement queue while the exception ring is full, so ring data for
       every connection stops behind it. Dropping the job instead loses a FIN.
     - high
     - One job queue per destination, pass-through dropped while its ring is full, and an exception credit
       taken before the state change, the frame dropped with the state unchanged otherwise.
     - Not landed (flt_place and flt_conn are not built yet).
   * - DR4
     - An ACK waits in the gate for bytes whose write returns SLVERR. The connection pauses and its ACK never
       leaves, and with one shared gate every other connection's ACKs wait behind it.
     - high
     - One pending ACK per connection, released by its own confirmed pointer, replaced by newer requests,
       cleared by a placement failure or a generation change.
     - Receive message model (``make model``). The flt_place directed test has not landed.
   * - DR5
     - During an abort's release walk over 300 buffers the audit sees their stale generation, frees some,
       one is reallocated to another island, and the walker frees it a second time.
     - high
     - A releasing bit per owner in flops, skipped by the audit, and every free a compare-and-free on the
       owner tag.
     - Compare-and-free: bufmgr unit test (double free ignored and counted). The releasing bit and the audit
       are not built yet.
   * - DR6
     - A double-bit error truncates a free list and the audit returns every buffer freed before it,
       including those still in the head cache, so one buffer reaches two owners.
     - high
     - A free epoch per pool advanced on truncation, reachable buffers restamped, and the audit returning
       only free buffers of an older epoch.
     - Not landed (the epoch and the audit are not built yet).
   * - DR7
     - A corrupt in-order segment inside a digest range is folded into the CRC by cut-through placement
       before its FCS fails, and the retransmission is folded in again.
     - high
     - Each job saves the partial CRC it started from. A completing commit makes its end value the
       committed one, and a reject restores the first rejected job's value.
     - Not landed (the digest engine is not built yet).
   * - DR8
     - After a reorder and a drained island the speculative sequence stays behind rcv_nxt, so cut-through
       never resumes, and a late corrupt duplicate can overwrite confirmed bytes.
     - medium
     - Every commit that advances rcv_nxt brings the speculative sequence up to it, and the speculative test
       also requires the segment not to start below the confirmed pointer.
     - Receive message model (``make model``). The flt_place directed test has not landed.
   * - DR9
     - An RTO entry sits in a wheel slot 1 s away when a delayed ACK is armed 500 us ahead, so the ACK leaves
       about 1 s late.
     - medium
     - The timer record holds its slot's deadline, and a rearm earlier than that moves the entry in
       constant time through doubly linked slot lists.
     - Not landed (flt_rtx is not built yet).
   * - DR10
     - With islands every commit took a second pass and each pool-empty commit added a steal event, 297 to
       446 M events/s against 266 M/s of capacity at 64 bytes.
     - high
     - In-window data and ACKs finish in one pass, and steals are applied in the island RAM's idle phase
       without a pass.
     - Not landed (flt_conn and flt_ooo are not built yet).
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
     - Walker and doubly linked descriptors: bufmgr unit test. Holder lists are not built yet.
