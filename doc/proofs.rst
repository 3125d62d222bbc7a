Cutbank-SLC proofs
==================

SymbiYosys proves the issue arbiter, the queues and the slice issue stage at
small sizes, and checks the MSHR file and the same-ID order of an upstream
port to a bounded depth. Every harness in ``formal/`` instantiates the units
unchanged, drives their inputs freely within the contract stated by
``assume``, and states each property as a clocked ``assert property`` of one
expression. ``make formal`` runs every proof and prints ``PASS formal.<name>``
or ``FAIL formal.<name>: <reason>`` for each. A proof that times out, ends
without a result or is undecided is a failure. Every proof must finish within
``FORMAL_LIMIT`` of ``formal/formal.mk`` (1,200 s). The target is not part of
the per-landing CI yet.

The proof front end rejects the implication and ``$onehot0`` in the RTL's own
assertions, so the flow reads a build copy of each RTL file in which every
labelled ``assert property`` statement is blanked, with line numbers kept and
the logic unchanged. The harnesses restate what they prove.

Where a property is also wanted in simulation, it lives in a checker module of
its own (``formal/*_check.sv``). The proof harness instantiates the checker on
the unit, and a bind file (``formal/*_bind.sv``) attaches the same checker to
every instance of the unit in its unit testbench. Those runs are in
``dv/tests/tests.list`` and use the second simulator.

Results
-------

Run times are wall times of one proof under ``make formal`` on the shared
development machine, which other jobs kept loaded, and include reading the
RTL. The whole target took 9 minutes in its last run.

.. list-table::
   :header-rows: 1
   :widths: 14 20 34 14 8 10

   * - Proof
     - Unit and size
     - What is proved
     - Engine and depth
     - Run time
     - In simulation
   * - ``issue_arb_grants``
     - cb_issue_arb, 4 partitions, 2-bit weights, any share 0 to 15
     - A partition that stays eligible sees at most S grants to others before
       its own (S is the sum of the other partitions' served weights). One
       grant per cycle at most, only in an issue slot, only to an eligible
       partition, and a slot with any work is never idle.
     - abc pdr, unbounded
     - 2 to 5 s
     - not run
   * - ``issue_arb_slots``
     - as above
     - A partition that stays eligible is granted within
       ``ceil((S + 1 + 2 * REKEY_SHARE) * 16 / (16 - REKEY_SHARE))`` issue
       slots, the bound of *Cutbank-SLC interface specification*, section
       Issue and memory rates.
     - smtbmc with bitwuzla, k-induction of length 4
     - 17 to 48 s
     - not run
   * - ``issue_arb_grants8``
     - cb_issue_arb, 8 partitions, 2-bit weights
     - The grant count of ``issue_arb_grants`` for a partition that the
       solver picks, with the rotation lemmas below.
     - smtbmc with bitwuzla, k-induction of length 1
     - 23 to 38 s
     - not run
   * - ``queue_pointers``
     - cb_fifo and cb_part_queue, depth 3
     - Count within depth, commit <= issue <= write on the ring, and both
       units match a shift-register reference queue through any mix of push,
       issue, commit, retry and wake, so nothing is lost, duplicated or
       reordered across a rewind.
     - abc pdr, unbounded
     - 3 s
     - not run
   * - ``mshr_lines``
     - cb_mshr, 2 MSHRs, 2 targets each
     - No two valid MSHRs in the miss phase hold the same line. A miss that
       leaves K1 without a retry takes exactly one free target slot (a new
       MSHR or a free slot of the matching one). Every response leaves for a
       slot that holds a request and has not been answered, and an MSHR
       retires only after each of its targets was due and answered.
     - abc bmc3, bounded, depth 20 from reset
     - 264 to 500 s
     - ``cb_mshr.lines.alt``
   * - ``port_order``
     - cb_port and cb_xbar_ret, 4 reorder-buffer and write-tracker entries,
       4 slices answering in any order
     - For AXI IDs 0 and 1, every R beat and B belongs to an open burst of
       its ID, and a watched burst gets its beats only after every earlier
       burst of its ID has ended. Its beats carry its own lines in address
       order with RLAST on beat LEN, and its B carries the response of its own
       line.
     - abc bmc3, bounded, depth 12 from reset
     - 134 to 219 s
     - ``cb_port.order.alt``
   * - ``slice_persist``
     - cb_xbar_slice, 16 partitions, queues of depth 2, 2 ingress entries and
       2 write slots per port
     - A partition that is eligible (an install offer, or an unissued entry
       in a queue that is not blocked) stays eligible until it is granted or
       its own request is retried, and its grant always takes its install or
       its oldest unissued request.
     - abc pdr, unbounded
     - 92 to 266 s
     - ``cb_xbar.grants.alt``

Contracts and limits
--------------------

- Weights and share may take any value in reset and then hold still, because
  the bound is stated for fixed settings. Issue slots, eligibility and service
  requests are free every cycle.
- The arbiter slot proof assumes the grant count that ``issue_arb_grants``
  proves and adds three lemmas on the round counter and service credit.
  Without them neither abc pdr nor yices closed it within 5 minutes.
- The queue contract keeps issue and retry out of one cycle, although the
  queue itself lets a retry win. Depth 3 is used so that the pointer wrap of a
  depth that is not a power of two is covered.
- The MSHR proof takes requests as tag misses only (no SAE, installs, victim
  messages, D-stage responses or maintenance), and memory answers only
  outstanding fetches and writes. Most of its run time is spent reading the
  RTL, and smtbmc with bitwuzla reached only depth 8 in the same time. In
  simulation the checker sees every kind of op of the unit
  testbench, hits and installs included.
- The port proof drives full-line INCR bursts inside one 4 KiB page, reads of
  one to four lines and writes of one line, with IDs 0 and 1 so that bursts
  of one ID meet often. W follows its AW with all strobes set and zero data,
  so merging is not part of this proof. The slice model holds every line
  request at a slice chosen freely, answers held lines in any order with the
  line address as read data, and answers a write with SLVERR when its line
  address is odd. A burst is watched from any AR or AW that the solver
  picks. In simulation the checker sees every burst type and size of the
  unit testbench, but compares only IDs, counts and RLAST, because the
  testbench's responder does not return the line address.
- The slice proof takes commits and retries only for a partition with an
  issued request, keeps an install offer until it is taken and a line request
  until it is accepted, and leaves weights, wakes, issue slots and service
  work free. It shows that the arbiter's eligibility input behaves at the
  slice as the arbiter proofs allow, so their grant bound carries over to a
  queued partition at the slice. The checker also counts the grants to
  others against S in simulation (``grant_bound_a``).
- The arbiter's grant bound is proved at 4 and at 8 partitions, not at the
  slice's 16. A direct proof on the whole slice was stopped without an
  answer (abc pdr after 10 minutes, k-induction with the lemmas below after
  7 minutes), and so was abc pdr on the arbiter alone at 16 partitions after
  7 minutes. ``issue_arb_grants8`` holds the grants to others, plus the
  credit and quanta still ahead of the partition in the rotation, to at most
  S. With these lemmas the induction closes in one step at 8 partitions,
  while at 16 partitions it timed out after 18 minutes. The number of issue
  slots follows from ``issue_arb_slots``, which is proved at 4 partitions
  only.
- The time a retried partition waits for its wake is outside the bound,
  because the wake comes from the MSHR file when the cause of the retry
  clears.

Faults
------

The faults below were planted in build copies of the RTL, and each proof or
test named failed on its fault.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Proof or test
     - Fault
     - Result
   * - ``queue_pointers``
     - No rewind on retry. A FIFO pointer wraps one entry early.
     - counterexample
   * - ``issue_arb_grants``
     - Service granted without credit.
     - counterexample
   * - ``port_order``
     - The reorder buffer offers entries that are not the head of their ID.
     - counterexample at step 10 (``r_last_on_len_a``,
       ``r_line_in_order_a``)
   * - ``slice_persist``
     - A queued partition is eligible only while no service op waits.
     - counterexample at step 5 (``stays_eligible_a``)
   * - ``cb_port.order.alt``
     - The same fault as ``port_order``.
     - ``r_last_on_len_a`` and ``r_has_open_burst_a`` fail
   * - ``mshr_lines``
     - The response merge does not clear the due bit of a read target.
     - counterexample at step 6 (``read_answer_once_a``)
   * - ``cb_mshr.lines.alt``
     - The same fault as ``mshr_lines``.
     - ``read_answer_once_a`` fails

Not proved
----------

- The pointer bijection and no line resident twice, across a rekey, are not
  written. The rekey and maintenance engines are not merged into this work.
- The bounded noninterference proof of two slices is not written.
- ``make formal`` is not in CI, and the arbiter and queue harnesses are not
  run in a simulator.
