..
   =============================================================================
   design_review.rst : review findings on the architecture and their tests
   =============================================================================

####################
Design Review Record
####################

.. sectnum::

Findings
========

The architecture was reviewed before design work by reviewers who took no
part in it and worked concrete cases through it. Each finding below was fixed
in the architecture, and the last column names the test or run that covers
it. Coverage marked pending has no test yet and is carried in the known-issues
list of the README.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 8 30 28 28

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - high
     - The skew used the absolute row, so a 2^13 job at page 5 or a 2^16 job
       at page 8 read both NTT half rows from the same 64 banks and ran at
       half rate.
     - Skew computed on the region-relative address.
     - ``make test-spad`` (skew check at 2^12, 2^13, 2^16 with unaligned
       bases), ``make test-ntt`` (unaligned region with the conflict
       assertion)
   * - DR-2
     - high
     - An NTT using 128 reads and writes per cycle lost whole cycles to a
       LOAD or STORE of another job.
     - Two constant-geometry stages per pass at 64 reads and 64 writes per
       cycle.
     - pending: NTT throughput at 2^16 beside a LOAD and a STORE
   * - DR-3
     - high
     - Full-row VMU writes in the key inner product blocked load beats and
       capped read-port use at 4d/(4d+2).
     - R skid FIFO of at least 8 beats per port, load write client draining
       two beats per port per cycle.
     - pending: vector unit not built
   * - DR-4
     - high
     - Four key-switch jobs whose key streams were separate steps held all
       load contexts and deadlocked.
     - Key streams and constant blocks started by their consumer in reserved
       contexts.
     - pending: vector and basis conversion units not built
   * - DR-5
     - high
     - An in-place NTT with an odd pass count ended in the temporary slot.
     - Passes alternate from the input, and an in-place step with an odd pass
       count names a second temporary slot, enforced by validation rule 11.
     - ``make test-ntt`` (in place at log N 13, 14, 15), ``make test-top``
       (in place at log N 13, rule 11)
   * - DR-6
     - high
     - SLVERR on the last B of the last limb arrived as the write count
       reached zero, so the job could retire OK with a lost write.
     - Drained is reported only after any B error, the integrity unit owns
       the outcome, events carry entry and attempt tags.
     - ``make test-top`` (SLVERR on the last beat of the last limb),
       ``make model``
   * - DR-7
     - high
     - A job retired after the second timeout left its entry's counters to
       the next job.
     - Entries are released only when every transaction has completed, and a
       drain timeout quarantines the entry.
     - ``make model``; pending: top-level test with B withheld
   * - DR-8
     - medium
     - A waiting job held space while its predecessor waited on a full
       completion ring, and the starvation freeze stopped all queues.
     - WAIT_PREV jobs are admitted only after their predecessors retired.
     - pending: top-level test with one completion ring held full
   * - DR-9
     - high
     - The NTT sum check cannot see errors that cancel, and adders were not
       checked.
     - Residue code carried beside every word and checked on every add,
       subtract and multiply.
     - ``make test-ntt`` (fault on a last-stage adder output)
   * - DR-10
     - medium
     - The watchdog counted from dispatch, so a small job queued behind a
       long NTT faulted.
     - The watchdog counts only cycles with a running step and no progress.
     - pending: top-level test
   * - DR-11
     - medium
     - One twiddle recurrence through a six- to eight-stage multiplier gives
       one base every six to eight cycles.
     - Twiddles from a table product with no recurrence.
     - ``make test-ntt`` (2^16 throughput)
   * - DR-12
     - medium
     - An AR or AW already presented cannot be withdrawn, so the 64-cycle
       abort bound could not hold with ARREADY held low.
     - One presented AR, AW and W beat per port may complete after the abort.
     - pending: top-level test with ARREADY and AWREADY held low
   * - DR-13
     - medium
     - DECERR on every read of one job flooded the error path and delayed
       another job's abort.
     - First error per unit and attempt only, one event per unit per cycle.
     - pending: top-level test
