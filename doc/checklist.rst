..
   =============================================================================
   checklist.rst : interface items and the tests that check them
   =============================================================================

###################
Interface Checklist
###################

.. sectnum::

Every register, field, status code, error cause and ordering rule of the
Interface Datasheet is listed here with the test that checks it. A test is a
top-level case (``file:variant``, run with its fixed seed from the top-level
case lists of ``make test-top``, ``make test-top-long`` or
``make test-top-full``), a unit testbench (its make target) or the register header check
(``make test-regs``). An item marked none has no check yet, and the reason is
given where it is not obvious.

Register reset values and access types are also checked against the C
header by ``make test-regs``, which parses the register tables of the
Interface Datasheet.

Ports and reset
===============

The port and reset items are listed below.

.. list-table:: Ports and reset
   :header-rows: 1
   :widths: 50 20 30

   * - Item
     - Datasheet section
     - Check
   * - Zero wait states outside reset (PREADY in the access phase)
     - Ports
     - every case (the host fails an access with a wait state)
   * - A read returns the register's value in its setup phase
     - Ports
     - regs:meet_tail_edge
   * - Unmapped address: PSLVERR, reads return zero
     - Ports
     - apb:registers, regs:access
   * - PADDR[1:0] not zero is unmapped
     - Ports
     - regs:access
   * - PSTRB ignored, every write a full word
     - Ports
     - ports:strobe_rw, ports:strobe_ro, ports:strobe_clear, ports:strobe_random
   * - Write to a read-only register or a refused write: PSLVERR, no effect
     - Ports, Register map
     - apb:registers, regs:access
   * - AXI bursts: AxSIZE 6, INCR, AxLEN 15 on 1 KiB or AxLEN 0, no 4 KiB crossing
     - Ports
     - every case (memory model checks every AR and AW)
   * - Presented AR, AW and W held until taken
     - Ports
     - every case (memory model assertions)
   * - Writes only inside a job's window or a completion ring
     - Ports, Abort, fence and retry
     - every case (memory model)
   * - BREADY high outside reset, RREADY low only with a full skid buffer
     - Ports
     - every case (AXI port checker), ports:ready_after_reset
   * - Read data in any order across IDs
     - Ports
     - every case (memory model returns due bursts at random)
   * - Valid, ready, PREADY and irq_o low during the internal reset
     - Reset
     - every case (testbench check inside reset)
   * - APB access started in reset completes with wait states, PREADY high
       in the second cycle after the internal reset ends
     - Reset
     - reset:mid_traffic (wait states only, the cycle of PREADY not checked)
   * - Reset clears queues, pointers, job table and VALID bits
     - Reset
     - reset:mid_traffic, regs:reset_values
   * - Responses to requests issued before reset never arrive
     - Reset
     - reset:mid_traffic
   * - CLEAR_DONE reads 1 from cycle SpadRows after reset, no fetch before it
     - Reset
     - regs:reset_values, every case (polls CLEAR_DONE), test-spad (sweep
       length within two cycles, the exact cycle not checked)

Registers
=========

Global registers
----------------

The global registers and their fields are listed below.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 50 20 30

   * - Item
     - Datasheet section
     - Check
   * - ID, RO, 0x565A0001
     - Global registers
     - regs:reset_values, regs:access, apb:registers
   * - CTRL.SCRUB_EN, RW, 0
     - Global registers
     - regs:access, ecc:scrub_double
   * - STATUS, RO, 0x2: CLEAR_DONE and IDLE
     - Global registers
     - regs:reset_values, every case (finish)
   * - STATUS[13:8] jobs in the table
     - Global registers
     - queues:disabled, every case (zero at the end)
   * - STATUS[21:16] QUARANTINED
     - Global registers
     - errors:drain_timeout, lifecycle:lc3_late_slverr,
       retire:drain_quarantine (zero between the abort and the drain
       timeout, one after it, zero once the held B returns)
   * - A quarantined entry keeps IDLE low and counts in STATUS and Q_STATUS
     - Global registers
     - errors:drain_timeout (STATUS and Q_STATUS read while quarantined)
   * - RETRY_LIMIT, RW, 2: job retries
     - Global registers
     - errors:retry_limit, errors:lc2_write_retry, errors:attempts_saturate
   * - RETRY_LIMIT as refetch limit
     - Global registers, Validation
     - errors:desc_decerr_stop, errors:desc_checksum_stop
   * - RETRY_LIMIT as completion rewrite limit
     - Global registers, Steps and progress
     - errors:cpl_write_stop, errors:lc4_cpl_order
   * - WDOG_DEFAULT, RW, 0x00100000, used for a zero budget
     - Global registers
     - regs:access, regs:wdog_default
   * - DRAIN_TIMEOUT, RW, 0x00010000
     - Global registers
     - regs:access, errors:drain_timeout, errors:b_withheld
   * - STARVE_LIMIT, RW, 0x00100000
     - Global registers, Admission and regions
     - regs:access, queues:ring_full_others, test-cmd
   * - SCRUB_INTERVAL, RW, 0x1000, [23:0]
     - Global registers
     - regs:access, ecc:scrub_double
   * - IRQ_STATUS.CPL[q] set when the record's OKAY is taken
     - Global registers
     - queues:multi, errors:cpl_tail_okay
   * - IRQ_STATUS.FAULT
     - Global registers
     - regs:irq_fault, every FAULT case (final read)
   * - IRQ_STATUS.FAULT set by a dropped record
     - Fault records
     - regs:fault_overflow_irq
   * - IRQ_STATUS.QSTOP
     - Global registers
     - regs:irq_qstop, errors:desc_decerr_stop, errors:cpl_write_stop
   * - IRQ_STATUS W1C, only bits written as one
     - Global registers
     - regs:clear_bits
   * - IRQ_ENABLE, RW, 0, same bits as IRQ_STATUS
     - Global registers
     - regs:access, apb:registers
   * - irq_o high while an enabled IRQ_STATUS bit is set, low when masked
     - Interrupt
     - queues:multi (CPL), regs:irq_fault (FAULT), regs:irq_qstop (QSTOP), every case with interrupts (low at the end)
   * - irq_o two cycles after its cause and after a write of IRQ_STATUS
     - Interrupt
     - test-cmd (interrupt and register cycles)
   * - QUEUE_FAILED, W1C, set by a retirement other than OK
     - Global registers
     - regs:clear_bits, queues:dependency_chain
   * - ECC_CORR counts corrections, any write clears
     - Global registers
     - ecc:spad_single, bcu:const_single, ecc:corr_clear
   * - ECC_UNCORR counts double errors, any write clears
     - Global registers
     - ecc:spad_double, ecc:scrub_double, ecc:uncorr_clear
   * - JOB_ERR counts aborted attempts, any write clears
     - Global registers
     - regs:clear_bits, every case (finish)
   * - RETRIES counts retries, any write clears
     - Global registers
     - regs:clear_bits, every case (finish)
   * - Counters saturate at 2^32-1
     - Global registers
     - test-integrity (counters and clears)
   * - Counter increment and clear in one cycle give zero
     - Global registers
     - test-integrity (counters and clears)
   * - W1C set and clear in one cycle: set wins, irq_o stays high
     - Global registers, Interrupt
     - test-cmd (interrupt and register cycles)
   * - FAULT_COUNT[5:0] records held
     - Global registers
     - every FAULT case (faults popped by count)
   * - FAULT_COUNT[31:16] dropped records, saturating, cleared by reset only
     - Global registers
     - regs:fault_overflow, test-integrity (fault queue overflow)
   * - FAULT_POP, WO: removes the head, harmless when empty
     - Global registers
     - regs:access, regs:fault_pop_empty, every FAULT case
   * - FAULT_REC0 to FAULT_REC4, RO, zero when empty
     - Global registers
     - regs:reset_values, regs:access
   * - FAULT_COUNT and FAULT_REC0 to FAULT_REC4 from the cycle after a push,
       a drop or a FAULT_POP
     - Interrupt, Global registers
     - regs:fault_count_push, regs:fault_count_push_gap, regs:fault_pop_next,
       regs:fault_push_pop, regs:fault_pop_empty, regs:fault_full_pop,
       regs:fault_full_drop,
       regs:fault_two_queues (records of two queues in consecutive cycles)
   * - A record that finds the queue full is dropped, even beside a FAULT_POP
     - Fault records
     - regs:fault_full_pop
   * - Every record made in a cycle enters the queue in the next cycle, so a
       record is dropped only when it finds the queue full
     - Fault records
     - regs:fault_no_job_collide (descriptor and completion write errors
       beside a job record, 54 placements), test-integrity (record_burst)
   * - Records of one cycle enter in the order job record, descriptor error,
       scrub error, completion write error
     - Fault records
     - test-integrity (its cycle model's head and count in every cycle,
       record_burst and fault queue overflow)
   * - SEED_ADDR, RW, 0, [13:0], increments on SEED_DATA
     - Global registers
     - apb:registers, test-cmd (registers)
   * - SEED_DATA, WO, reads zero, writes the seed word
     - Global registers
     - regs:access, every NTT case
   * - Bits outside the fields read zero
     - Register map
     - regs:reserved_bits, test-cmd (registers)

Queue registers
---------------

The queue registers and the rules for writing them are listed below.

.. list-table:: Queue registers
   :header-rows: 1
   :widths: 50 20 30

   * - Item
     - Datasheet section
     - Check
   * - DR_BASE_LO, RW, 0, bits [9:0] read zero
     - Queue registers
     - apb:registers, regs:access
   * - DR_BASE_HI, RW, 0, [15:0]
     - Queue registers
     - apb:registers, regs:access
   * - DR_SIZE_LOG, RW, 0, clears DR_HEAD and DR_TAIL
     - Queue registers
     - apb:registers, regs:access
   * - DR_SIZE_LOG clears the fetch pointer
     - Queue registers
     - none (a rerun of one ring index needs a testbench change)
   * - DR_HEAD, RO, oldest descriptor not retired
     - Queue registers
     - every case (finish), errors:cpl_tail_okay
   * - DR_TAIL, RW, doorbell
     - Queue registers
     - every case, queues:multi (two doorbells)
   * - CR_BASE_LO, RW, 0, bits [5:0] read zero
     - Queue registers
     - apb:registers, regs:access
   * - CR_BASE_HI, RW, 0
     - Queue registers
     - regs:access
   * - CR_SIZE_LOG, RW, 0, clears CR_HEAD and CR_TAIL
     - Queue registers
     - apb:registers, regs:access
   * - CR_HEAD, RW, 0
     - Queue registers
     - every case (host advances it), queues:ring_full
   * - CR_TAIL, RO, advances on OKAY
     - Queue registers
     - every case (finish), errors:cpl_tail_okay
   * - Q_CTRL.ENABLE gates fetches, held jobs still retire
     - Queue registers
     - queues:disabled
   * - Q_CTRL.CLEAR_STOP reads zero, restarts a stopped queue
     - Queue registers
     - errors:desc_decerr_stop, errors:cpl_write_stop, regs:access
   * - Q_STATUS.STOPPED and stop cause
     - Queue registers
     - errors:desc_checksum_stop, errors:desc_decerr_stop, errors:cpl_write_stop, errors:desc_read_and_checksum
   * - Q_STATUS[20:16] jobs of the queue
     - Queue registers
     - queues:ring_full, queues:disabled
   * - Ring writes refused while ENABLE is set
     - Queue registers
     - apb:registers, regs:access
   * - Ring writes refused while the queue holds a job
     - Queue registers
     - queues:disabled
   * - Ring entry address, base plus index modulo 2^v
     - Queue registers
     - every case, stress:ring_wrap
   * - Ring indices wrap at 2^16
     - Queue registers
     - none (needs 65,536 jobs in one queue)

Modulus table
-------------

The modulus table items are listed below.

.. list-table:: Modulus table
   :header-rows: 1
   :widths: 50 20 30

   * - Item
     - Datasheet section
     - Check
   * - MOD_Q, MOD_MU_LO, MOD_MU_HI, RW, [0] of MU_HI only
     - Modulus table
     - regs:access, apb:registers
   * - MOD_CFG K, MAX_LOG_N, VALID; VALID resets to zero
     - Modulus table
     - regs:reset_values, regs:access, validation:rule_08, validation:rule_08b
   * - Seed-table double error clears VALID until MOD_CFG is written
     - Modulus table, Seed table
     - ecc:seed_double, test-cmd (modulus table)
   * - Modulus-table double error (MOD_DED)
     - Modulus table, Errors
     - ecc:mod_double, detail:store_mod_ded, detail:key_mod_ded

Status codes
============

The status codes and the completion record fields that go with them are
listed below.

.. list-table:: Status codes
   :header-rows: 1
   :widths: 50 20 30

   * - Item
     - Datasheet section
     - Check
   * - OK: all steps done, writes acknowledged, no uncorrected error
     - Completion record
     - every case
   * - INVALID with the number of the first failing rule
     - Validation
     - validation:rule_01 to rule_14, validation:rule_order, vmu, aut and bcu rule cases
   * - FAULT after the last allowed retry, with a fault record
     - Abort, fence and retry
     - errors:flip_persist, errors:retry_limit, errors:slverr_last_persist
   * - A FAULT job retires only after its last attempt's transactions have
       completed, with its fault record pushed first
     - Abort, fence and retry, Fault records
     - retire:fault_after_drain (no fault or completion record of the queue
       while a B of the last attempt is withheld, the next job of the queue
       retiring behind it and another queue's job retiring meanwhile)
   * - FAULT on drain timeout without retry
     - Abort, fence and retry
     - errors:drain_timeout, errors:b_withheld, retire:drain_quarantine
       (retires at the timeout with its B withheld, the next job of its
       queue and another queue's job of the whole scratchpad retiring while
       the entry is quarantined)
   * - DEPENDENCY for WAIT_PREV after a failed predecessor
     - Admission and regions
     - queues:dependency_chain
   * - ATTEMPTS: attempts run, zero for INVALID and DEPENDENCY
     - Completion record
     - validation cases, queues:dependency_chain, errors:flip_once
   * - ATTEMPTS saturates at 15
     - Completion record, Fault records
     - errors:attempts_saturate
   * - CAUSE of the last abort, also for an OK job with retries
     - Completion record
     - errors:flip_once, errors:slverr_last_once
   * - UNIT, STEP and LIMB of the cause
     - Completion record
     - errors cases where the specification fixes them
   * - DETAIL of load events in the completion and fault records
     - Completion record, Errors
     - errors:detail_slverr_last_persist, errors:detail_extent, errors:detail_range, errors:detail_flip_persist, errors:detail_trailer
   * - DETAIL of store events (burst address)
     - Completion record, Errors
     - errors:detail_window, errors:detail_bresp_decerr_persist, errors:detail_bresp_slverr
   * - DETAIL of WATCHDOG (budget) and DRAIN_TIMEOUT (cause of the abort)
     - Detected errors
     - errors:detail_watchdog, errors:detail_drain_timeout, errors:detail_b_withheld
   * - DETAIL of NTT_SUM (N times coefficient 0) and AUT_SUM (sum of the words read)
     - Detected errors, Automorphism
     - errors:detail_ntt_sum, errors:detail_aut_sum (the half changed by the force is not compared)
   * - DETAIL of NTT, vector, automorphism and conversion SPAD_DED, RESIDUE, SEED_DED, MOD_DED and CONST_DED events
     - Detected errors, unit sections
     - detail:ntt_spad_ded (beat not compared), detail:vmu_spad_ded,
       detail:aut_spad_ded, detail:bcu_ext_spad_ded, detail:bcu_lincomb_spad_ded,
       detail:bcu_rescale_ded, detail:bcu_rescale_last_ded, detail:seed_ded,
       detail:const_ded, detail:ntt_residue, detail:vmu_residue,
       detail:aut_residue, detail:bcu_residue (pass, row, term and chunk of a
       forced residue error not compared), detail:mod_ded; MOD_DED of these
       units with its UNIT fixed is not produced at the top level
   * - DETAIL of key-stream and constant-block events
     - Detected errors
     - detail:key_slverr, detail:key_range, detail:key_trailer,
       detail:key_checksum, detail:key_mod_ded, detail:const_slverr,
       detail:const_trailer; MOD_DED of a constant block is not produced at
       the top level
   * - UNIT 9, STEP and LIMB zero for WATCHDOG and DRAIN_TIMEOUT
     - Detected errors
     - errors:watchdog, errors:drain_timeout, errors:b_withheld, regs:wdog_default
   * - Queue error record: QUEUE, CAUSE, descriptor ring index as DETAIL
     - Validation
     - errors:detail_desc_decerr_stop, errors:detail_desc_checksum_stop
   * - SCRUB_DED record: UNIT 4, row and bank as DETAIL, QUEUE, STEP and LIMB zero
     - Scratchpad regions
     - ecc:detail_scrub_double

Error causes
============

Every cause of the Detected errors table and every rule on how causes are
reported is listed below.

.. list-table:: Error causes
   :header-rows: 1
   :widths: 50 50

   * - Cause or rule
     - Check
   * - 1 RESIDUE
     - bcu:lane_residue, vmu:residue_lane, abort:decerr_flood
   * - 2 NTT_SUM
     - errors:ntt_sum
   * - 3 AUT_SUM
     - errors:aut_sum
   * - 4 LOAD_CHECKSUM
     - errors:flip_once, errors:flip_persist, vmu:key_checksum_once
   * - 5 LOAD_RANGE
     - errors:range, vmu:key_range
   * - 6 SPAD_DED
     - ecc:spad_double
   * - 7 SEED_DED
     - ecc:seed_double
   * - 8 READ_SLVERR
     - errors:slverr_last_once, errors:slverr_last_persist
   * - 9 READ_DECERR
     - errors:decerr_data, abort:decerr_flood
   * - 10 WRITE_SLVERR
     - errors:bresp_slverr
   * - 11 WRITE_DECERR
     - errors:bresp_decerr_persist
   * - 12 WINDOW
     - errors:window
   * - 13 DESC_CHECKSUM (queue error)
     - errors:desc_flip_once, errors:desc_checksum_stop
   * - 14 WATCHDOG
     - errors:watchdog, regs:wdog_default
   * - 15 REGION
     - errors:region, errors:region_neighbour
   * - 16 DRAIN_TIMEOUT
     - errors:drain_timeout, errors:b_withheld
   * - 17 LOAD_EXTENT
     - errors:extent, errors:extent_top, errors:attempts_saturate
   * - 18 TRAILER
     - errors:trailer, errors:flip_trailer, vmu:key_trailer, vmu:const_trailer
   * - 19 SCRUB_DED (block error)
     - ecc:scrub_double
   * - 20 MOD_DED
     - ecc:mod_double, detail:mod_ded, detail:store_mod_ded, detail:key_mod_ded
   * - 21 CPL_WRITE (queue error)
     - errors:cpl_write_stop, errors:lc4_cpl_order
   * - 22 DESC_READ (queue error)
     - errors:desc_decerr_once, errors:desc_decerr_stop
   * - 23 CONST_DED
     - bcu:const_ded_retry
   * - EXOKAY taken as SLVERR on R and B
     - errors:exokay_read, errors:exokay_write
   * - LOAD_RANGE before TRAILER before LOAD_CHECKSUM
     - errors:check_order_range, errors:check_order_trailer
   * - Read error and checksum mismatch on one fetch count as DESC_READ
     - errors:desc_read_and_checksum
   * - Events of several units in one cycle: lowest unit number reported
     - test-integrity (first_error)

Ordering rules
==============

The ordering rules of the Ordering table and of the sections on steps,
admission, retirement and abort are listed below.

.. list-table:: Ordering rules
   :header-rows: 1
   :widths: 50 20 30

   * - Rule
     - Datasheet section
     - Check
   * - Jobs retire in ring order within a queue
     - Steps and progress
     - every case with several jobs in a queue (records compared in order)
   * - CR_TAIL and DR_HEAD advance only on the record's OKAY, at one edge
     - Steps and progress
     - errors:cpl_tail_okay (both stay until the OKAY); the common edge is
       not checked, because the host reads the two registers over APB
   * - OKAY taken three cycles after the B handshake, CR_TAIL and CPL[q]
       changed at the edge that ends that cycle
     - Steps and progress, Interrupt
     - regs:meet_tail_edge (old values in a read whose setup phase is that
       cycle, new values one cycle later)
   * - One completion response per cycle, lowest-numbered queue first
     - Steps and progress
     - none at the top level, which holds one queue's record at a time
   * - W1C of CPL[q] in the cycle the OKAY is taken leaves the bit set
     - Steps and progress, Interrupt
     - regs:meet_irq_clear, test-cmd (interrupt and register cycles)
   * - At most one completion record outstanding per queue
     - Descriptor and completion traffic
     - every case (memory model)
   * - A completion record only after every write of its job is acknowledged
     - Ordering
     - ordering:cpl_after_writes
   * - Old writes of a job retired with cause DRAIN_TIMEOUT may follow its
       record
     - Ordering, Abort, fence and retry
     - errors:drain_timeout, retire:load_after_drain
   * - Completion ring full stops retiring, jobs still run
     - Ordering
     - queues:ring_full, queues:ring_full_others
   * - CR_HEAD written in the cycle the OKAY of a record is taken
     - Ordering
     - regs:meet_cr_head, test-cmd (interrupt and register cycles)
   * - DR_TAIL written while the queue runs
     - Ordering
     - stress:ring_wrap (descriptors written into reused entries before
       their doorbell), queues:multi
   * - Descriptor written between DR_HEAD and DR_TAIL
     - Ordering
     - not checked: not allowed
   * - A job's extent, key material, constant block or window on a
       descriptor or completion ring passes validation, and records of the
       job's own queue replace its writes
     - Ordering
     - sharing:ring_overlap (a LOAD, a constant block and key material from
       unused descriptor entries, a STORE over the whole completion ring
       under three records); other meetings with ring entries in use are
       free, and the model rejects them
   * - Ring base or size refused while the queue is enabled or holds a job
     - Ordering
     - apb:registers (enabled), queues:disabled (holds a job)
   * - WAIT_PREV admitted after every earlier job retired
     - Admission and regions
     - queues:wait_prev, queues:multi
   * - Jobs of a queue admitted in ring order, a waiting job holding back
       only its own queue
     - Admission and regions
     - sharing:wait_prev_holds (a short job behind a waiting WAIT_PREV job
       stores nothing before the long job retires, another queue's job
       retires first)
   * - Admission order between queues
     - Admission and regions
     - not checked: not fixed
   * - A WAIT_PREV job reads and overwrites the data of the earlier jobs of
       its queue
     - Ordering
     - queues:wait_prev (reads), ordering:wait_prev_overwrite (a write of the
       earlier job that lands only with its late B)
   * - QUEUE_FAILED sampled when the predecessors have retired
     - Admission and regions, Ordering
     - queues:failed_clear_early, queues:dependency_chain
   * - A queue holding entries leaves one for every queue holding none,
       enabled or not, so one queue alone takes at most 17
     - Admission and regions
     - test-cmd
   * - Admission frozen for others after STARVE_LIMIT
     - Admission and regions
     - queues:ring_full_others, test-cmd
   * - Steps dispatched in order, limb sync, SYNC_WHOLE and BARRIER
     - Steps and progress
     - every case, vmu:mac_4k and ntt:quad_modes (BARRIER),
       queues:wdog_queued (SYNC_WHOLE)
   * - A chained STORE never writes data a later check rejects
     - Steps and progress
     - lifecycle:lc1_dispatch_abort, ordering:store_after_check
   * - A STORE chained on a STORE writes each limb after the producer's
     - Store steps, Ordering
     - storeq:retry_same_limb
   * - Writes of an aborted attempt land before the retry's
     - Abort, fence and retry, Ordering
     - storeq:retry_same_limb (the aborted attempt's data lands with its late
       B and the retry overwrites it), errors:lc2_write_retry
   * - Read data of an aborted attempt never reaches the scratchpad
     - Ordering
     - ordering:abort_read_late
   * - A region is freed at completion, before retirement
     - Steps and progress
     - ordering:free_at_completion
   * - The region of a FAULT job is freed and its fault record pushed at
       the fault decision, before retirement
     - Abort, fence and retry
     - sharing:fault_free_early (FAULT_COUNT is 1 and another queue's job of
       the whole scratchpad retires while the record's B is withheld),
       retire:region_after_drain (that job is not admitted while a write of
       the aborted attempt is outstanding)
   * - A page belongs to one job until it has completed or its fault has
       been decided, and a later owner reads back its own data
     - Ordering
     - errors:region_neighbour, ordering:abort_read_late,
       sharing:fault_late_read (late data of the quarantined job returns
       after the later owner loaded the same words)
   * - Abort bound of 64 cycles: no new AR or AW, WSTRB zero
     - Abort, fence and retry
     - abort:ready_low, abort:decerr_flood
   * - Other jobs and queues not stalled by an abort
     - Abort, fence and retry
     - errors:store_not_stalled, errors:b_withheld, errors:mixed
   * - Watchdog counts only running steps
     - Abort, fence and retry
     - queues:wdog_queued
   * - Transfer beats exempt the watchdog only while their group's wait is
       within the scratchpad's bound, blocked cycles left out
     - Abort, fence and retry, Job state
     - test-load (refused_bound), test-store (refused_report, refused_bound)
   * - STORE steps of several jobs served in rotation
     - Store steps, Ordering
     - ordering:store_rotation (rotation), storeq:behind_ntt and
       storeq:five_queues (a step waiting for its producer delays no other),
       ordering:third_store (a job's third STORE waiting for a record)
   * - Key and constant contexts shared by the steps of several jobs
     - Key material and the key ring, Constant blocks, Ordering
     - vmu:keyswitch_four, ordering:const_shared
   * - Two jobs on one address, LOAD, key stream or constant block of one
       job and STORE of another
     - Ordering
     - not checked where the order is free (the model rejects such cases)
   * - A WAIT_PREV job reads the data of the earlier jobs of its queue, except
       old writes of a job retired with cause DRAIN_TIMEOUT
     - Ordering
     - retire:load_after_drain (a late write of an OK job is read, and the
       old limb is read while the drained job's writes are withheld)
   * - Steps of one job without a declared dependency on one slot or one
       address
     - Steps and progress, Store steps, Ordering
     - not checked: the order is free, and the model, which runs the steps
       in program order, does not reject such cases
   * - A job's own LOAD extent, key material or constant block on its window
     - Ordering, Validation
     - validation:rule_14, vmu:rule_17b, bcu:rule17_window
   * - Modulus or seed table written while a job uses the modulus
     - Ordering
     - not checked: not allowed
   * - Entries of other moduli written while jobs run
     - Ordering
     - ordering:seed_write_beside
   * - Entry reused only after retirement and every transaction
     - Job lifecycle
     - lifecycle:lc7_entry_reuse, lifecycle:lc3_late_slverr
   * - An uncorrected error against the completion of its job (a late B
       error against the close handshake)
     - Job lifecycle, Ordering
     - lifecycle:lc6_last_b, errors:lc8_awready_hold, test-integrity
       (close), ordering:retire_wait_wdog (no watchdog once complete)
   * - Resubmission into a quarantined window
     - Job lifecycle
     - lifecycle:lc5_resubmit
   * - Scratchpad arbitration and the longest transfer wait
     - Scratchpad clients, Ordering
     - test-spad, perf:ntt_load_store
   * - Scrub write-back against a client write of the same word
     - Scratchpad regions, Ordering
     - test-spad (scrub_race)
   * - Error events of several units in one cycle, lowest unit reported
     - Ordering
     - test-integrity (first_error)

Runs
====

The cases below were added for items that had no check. Each was run on the
top-level testbench with its seed from the top-level case list, and
``make test-regs`` and ``make model-selftest`` were run beside them. With
the DETAIL, interrupt and quarantine rows, every errors, regs, ecc, abort
and lifecycle case of the list and ``make test-cmd``, ``make
test-integrity`` and ``make test-ntt`` were run as well. The rest of the
top-level suite and the other unit testbenches were not run for this page.

.. list-table:: Added cases
   :header-rows: 1
   :widths: 35 8 47 10

   * - Case
     - Seed
     - Item
     - Result
   * - regs:reserved_bits
     - 614
     - bits outside the fields read zero
     - pass
   * - regs:wdog_default
     - 615
     - WDOG_DEFAULT used for a zero budget
     - pass
   * - regs:irq_fault
     - 616
     - irq_o on FAULT, masked causes keep it low
     - pass
   * - regs:irq_qstop
     - 617
     - irq_o on QSTOP
     - pass
   * - regs:fault_overflow
     - 618
     - FAULT_COUNT dropped records
     - pass
   * - queues:disabled
     - 209
     - ENABLE gates fetches, refused ring writes while a job is held, STATUS job counts
     - pass
   * - queues:failed_clear_early
     - 210
     - QUEUE_FAILED sampled when the predecessors have retired
     - pass
   * - errors:attempts_saturate
     - 443
     - ATTEMPTS saturates at 15
     - pass
   * - errors:check_order_range
     - 444
     - LOAD_RANGE before TRAILER and LOAD_CHECKSUM
     - pass
   * - errors:check_order_trailer
     - 445
     - TRAILER before LOAD_CHECKSUM
     - pass
   * - errors:desc_read_and_checksum
     - 446
     - read error and checksum mismatch count as DESC_READ
     - pass
   * - errors:detail_slverr_last_persist
     - 447
     - DETAIL of READ_SLVERR
     - pass
   * - errors:detail_extent
     - 448
     - DETAIL of LOAD_EXTENT
     - pass
   * - errors:detail_range
     - 449
     - DETAIL of LOAD_RANGE
     - pass
   * - errors:detail_flip_persist
     - 450
     - DETAIL of LOAD_CHECKSUM
     - pass
   * - errors:detail_trailer
     - 451
     - DETAIL of TRAILER (modulus index)
     - pass
   * - errors:detail_check_order_trailer
     - 452
     - DETAIL of TRAILER (log N)
     - pass
   * - errors:detail_desc_decerr_stop
     - 453
     - DETAIL of a DESC_READ queue error
     - pass
   * - errors:detail_desc_checksum_stop
     - 454
     - DETAIL of a DESC_CHECKSUM queue error
     - pass
   * - errors:detail_bresp_decerr_persist
     - 455
     - DETAIL of WRITE_DECERR
     - pass
   * - errors:detail_window
     - 456
     - DETAIL of WINDOW
     - pass
   * - errors:detail_bresp_slverr
     - 457
     - DETAIL of an OK job after a retry
     - pass
   * - ecc:corr_clear
     - 808
     - ECC_CORR cleared by a write of zero
     - pass
   * - ecc:uncorr_clear
     - 809
     - ECC_UNCORR cleared by a write
     - pass
   * - ecc:detail_scrub_double
     - 810
     - every field of a SCRUB_DED record
     - pass
   * - errors:detail_watchdog
     - 458
     - DETAIL of WATCHDOG, UNIT 9
     - pass
   * - errors:detail_drain_timeout
     - 459
     - DETAIL of DRAIN_TIMEOUT after a B error
     - pass
   * - errors:detail_b_withheld
     - 460
     - DETAIL of DRAIN_TIMEOUT after a watchdog
     - pass
   * - errors:detail_ntt_sum
     - 461
     - DETAIL of NTT_SUM, N times coefficient 0
     - pass
   * - errors:detail_aut_sum
     - 462
     - DETAIL of AUT_SUM, sum of the words read
     - pass
   * - errors:drain_timeout (extended)
     - 426
     - STATUS and Q_STATUS job counts while quarantined
     - pass
   * - regs:fault_overflow_irq
     - 619
     - IRQ_STATUS.FAULT set by dropped records
     - pass

The cases below were added for the ordering rules. Each was run on the
top-level testbench with its seed from the top-level case lists, and again
with three other seeds. The model's check for unordered jobs now counts key
material and constant blocks as reads, so ``make model-selftest``, the whole
of ``make test-top`` (165 cases, all passed) and the model of every other
listed case were run as well, beside ``make test-regs``. The first case
below is in the list of ``make test-top`` and the others in that of
``make test-top-long``.

.. list-table:: Added ordering cases
   :header-rows: 1
   :widths: 35 8 47 10

   * - Case
     - Seed
     - Item
     - Result
   * - ordering:wait_prev_overwrite
     - 9205
     - a WAIT_PREV job overwrites a write of the earlier job that lands with
       its late B
     - pass
   * - ordering:cpl_after_writes
     - 9200
     - no completion record of the queue while a B of its first job is
       withheld
     - pass
   * - ordering:store_rotation
     - 9201
     - two ready STOREs of eight limbs served in rotation
     - pass
   * - ordering:seed_write_beside
     - 9202
     - seed table and modulus entry of an unused modulus written during
       transforms, then used by the next job
     - pass
   * - ordering:abort_read_late
     - 9203
     - read data of a job retired FAULT on the drain timeout returns while
       the next job, with the whole scratchpad as its region, runs
     - pass
   * - ordering:store_after_check
     - 9204
     - a STORE chained on a LOAD writes the limbs from the failed one on only
       in the retry
     - pass
   * - ordering:const_shared
     - 9206
     - constant blocks of VMU_MULC and BCU_RESCALE steps of two queues at
       once
     - pass
   * - ordering:free_at_completion
     - 9207
     - a job of every page runs while the last job of a full completion ring
       has completed and not retired
     - pass
   * - ordering:third_store
     - 9208
     - another queue's job completes while three STOREs of one job wait for
       a held LOAD limb
     - pass
   * - ordering:retire_wait_wdog
     - 9209
     - jobs with a budget of 2,000 cycles wait up to 6,000 cycles to retire
       after completing, and retire OK
     - pass
   * - retire:fault_after_drain
     - 9400
     - a job faults with a write of its last attempt withheld and retires
       only after its B
     - pass
   * - retire:drain_quarantine
     - 9401
     - QUARANTINED before the drain timeout, after it and after the withheld
       B returns
     - pass
   * - retire:load_after_drain
     - 9402
     - WAIT_PREV readers behind an OK job with a late write and behind a
       drained job whose writes are withheld
     - pass
   * - retire:region_after_drain
     - 9403
     - a job of the whole scratchpad admitted only after the faulted job's
       last write is acknowledged, and before its record is
     - pass
