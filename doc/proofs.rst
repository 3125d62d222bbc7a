Cutbank-SLC proofs
==================

SymbiYosys proves the issue arbiter and the queues at small sizes, and checks
the MSHR file to a bounded depth. Every harness in ``formal/`` instantiates the
unit unchanged, drives its inputs freely within the contract stated by
``assume``, and states each property as a clocked ``assert property`` of one
expression. ``make formal`` runs every proof and prints ``PASS formal.<name>``
or ``FAIL formal.<name>: <reason>`` for each; a proof that times out or ends
without a result is a failure. The target is not part of the per-landing CI
yet.

The proof front end rejects the implication and ``$onehot0`` in the RTL's own
assertions, so the flow reads a build copy of each RTL file in which every
labelled ``assert property`` statement is blanked, with line numbers kept and
the logic unchanged. The arbiter and queue harnesses restate those assertions
or stronger ones; the MSHR harness does not yet.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 16 24 36 14 10

   * - Proof
     - Unit and size
     - What is proved
     - Engine and depth
     - Run time
   * - ``issue_arb_grants``
     - cb_issue_arb, 4 partitions, 2-bit weights, any share 0 to 15
     - A partition that stays eligible sees at most S grants to others before
       its own (S is the sum of the other partitions' served weights). One
       grant per cycle at most, only in an issue slot, only to an eligible
       partition, and a slot with any work is never idle.
     - abc pdr, unbounded
     - 2 to 5 s
   * - ``issue_arb_slots``
     - as above
     - A partition that stays eligible is granted within
       ``ceil((S + 1 + 2 * REKEY_SHARE) * 16 / (16 - REKEY_SHARE))`` issue
       slots, the bound of *Cutbank-SLC interface specification*, section
       Issue and memory rates.
     - smtbmc with bitwuzla, k-induction of length 4
     - 17 to 48 s
   * - ``queue_pointers``
     - cb_fifo and cb_part_queue, depth 3
     - Count within depth, commit <= issue <= write on the ring, and both
       units match a shift-register reference queue through any mix of push,
       issue, commit, retry and wake, so nothing is lost, duplicated or
       reordered across a rewind.
     - abc pdr, unbounded
     - 3 s
   * - ``mshr_lines``
     - cb_mshr, 2 MSHRs, 2 targets each
     - No two valid MSHRs in the miss phase hold the same line, and every
       target has been due before its MSHR retires.
     - smtbmc with bitwuzla, bounded, depth 8 from reset
     - 98 s of CPU

Run times are single runs on the development machine, which was loaded by
other jobs; the three fast proofs together took between 55 s and 11 minutes of
wall time.

Contracts and limits
--------------------

- Weights and share may take any value after reset and then hold still,
  because the bound is stated for fixed settings. Issue slots, eligibility and
  service requests are free every cycle.
- The slot proof assumes the grant count that ``issue_arb_grants`` proves and
  adds three lemmas on the round counter and service credit. Without them
  neither abc pdr nor yices closed it within 5 minutes.
- The queue contract keeps issue and retry out of one cycle, although the
  queue itself lets a retry win. Depth 3 is used so that the pointer wrap of a
  depth that is not a power of two is covered.
- The MSHR proof takes requests as tag misses only (no SAE, installs, victim
  messages, D-stage responses or maintenance), and memory answers only
  outstanding fetches and writes. Depth 12 did not reach the solver within
  300 s. A full proof of this unit, and the pointer bijection, no-line-twice,
  same-ID order and noninterference proofs, are not written.
- Each harness was run against a one-line fault in a build copy (no rewind on
  retry, a FIFO pointer wrapping one entry early, service granted without
  credit), and each proof failed on its fault.
- The harness properties have not been run in a simulator yet; the arbiter and
  queue harnesses need width casts before Verilator accepts them.
