..
   =============================================================================
   interface.rst : Vierzon-FHE interface specification
   =============================================================================

################################
Vierzon-FHE Interface Datasheet
################################

.. sectnum::

Vierzon-FHE executes jobs of RNS limb operations that software places in
descriptor rings in card memory. A job loads limbs into a private region of a
16 MiB scratchpad, runs up to 15 steps on them (NTT, vector arithmetic,
automorphism, basis conversion) and stores its results, and every arithmetic
result is checked on the way. This document specifies everything seen at the
ports, in memory and in the registers, and the interfaces between the units.
It is the reference for the testbench and the reference model.

All numbers are little-endian. A word is 32 bits. Word ``i`` of a 64-byte
beat occupies bits ``32*i+31`` to ``32*i`` of the AXI data bus.

Ports
=====

The block has one clock, one reset, an APB4 subordinate, four AXI4 managers
and an interrupt. The request and response structs of APB and AXI are type
parameters of ``vz_top`` with the defaults in ``vz_pkg``; a replacement type
must keep the field names.

.. list-table:: Top-level ports
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - clock, 360 MHz target
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - APB4 request: psel, penable, pwrite, paddr (16 bits), pwdata, pstrb, pprot
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - APB4 response: pready, prdata, pslverr
   * - ``axi_req_o[3:0]``
     - out
     - ``axi_req_t``
     - AXI4 manager requests: AW, W, B ready, AR, R ready
   * - ``axi_rsp_i[3:0]``
     - in
     - ``axi_rsp_t``
     - AXI4 manager responses: AW ready, W ready, B, AR ready, R
   * - ``irq_o``
     - out
     - logic
     - level interrupt

The AXI managers use 48-bit addresses, 512-bit data, 6-bit IDs and INCR bursts
of 64-byte beats (AxSIZE 6). Data bursts are 16 beats (AxLEN 15, 1 KiB) and
start on a 1 KiB boundary, so no burst crosses a 4 KiB boundary. Trailers and
completion records are single-beat bursts (AxLEN 0). The AXI lock, cache,
prot, qos, region and user signals are not driven and are taken as zero by
the interconnect. Read data may return in any order across IDs and in order
within one ID, as AXI4 requires. BREADY and RREADY are low during reset and
in the first cycle after the internal reset ends, because they are
registered. From the next cycle on, BREADY is high at all times, and
RREADY of a port is high except while that port's skid buffer of read beats
is full, which lasts only as long as another client holds the scratchpad
write banks. No bound in cycles is given for that time.

A port issues an ID on AR again only after the last R beat of the burst that
last used it, and on AW only after the B of that burst, so each port has at
most 64 reads and 64 writes outstanding. The W beats of a burst can be
presented before its AW is accepted. WSTRB is all ones, or zero on the beats
that sections `Limb trailer`_ and `Abort, fence and retry`_ name.

APB is 32 bits wide with a 16-bit byte address. PSTRB and PPROT are ignored,
so every write is a full word and every access is taken whatever its
protection type. An address with PADDR[1:0] not zero is unmapped. The block
answers every access with zero wait states (PREADY high in the access phase)
once out of reset. Read data is captured at the clock edge that ends the
setup phase, so a read returns the value that the register holds in its
setup phase. An access to an unmapped address, a write to a read-only
register or a refused write (section `Register map`_) completes with PSLVERR
high and has no effect, and a read of an unmapped address returns zero.

Reset
=====

``rst_ni`` asserts asynchronously and is released through a two-flop
synchronizer, so the internal reset ends on the second rising edge of
``clk_i`` after ``rst_ni`` rises. While the internal reset is asserted every
AXI valid and ready output is low, PREADY is low and ``irq_o`` is low, so no
port accepts a transfer. An APB access that starts while the internal reset
is asserted completes normally, with wait states, once it ends, and its
PREADY is high in the second cycle after the internal reset ends.

Reset clears all control state: every register takes its reset value, queues
are disabled, ring pointers are zero, the job table, trackers, counters and
the fault-record queue are empty. The AXI interconnect and card memory share
the reset, so responses to requests issued before reset never arrive and
must not be presented. Reset leaves RAM contents (modulus table, seed table,
scratchpad) to software and to the clear sweep. After reset the scratchpad
writes every word with zero data and valid check bits, which takes
``SpadRows`` cycles (32,768 at full size). STATUS.CLEAR_DONE reads 1 from
cycle ``SpadRows`` on, counting the first cycle after the internal reset
ends as cycle 0. Descriptors are fetched and jobs admitted only after
CLEAR_DONE. The modulus table VALID bits reset to zero.

Register map
============

Registers are 32 bits at word-aligned byte addresses. The C header
``sw/vz_regs.h`` carries the same map. Access types are RO (read only), RW,
W1C (write one to clear), WO (write only, reads return zero) and WC (any
write clears, whatever the data). Write-only registers hold no state and
have no reset value. Bits outside the listed fields read zero and ignore
writes.

Global registers
----------------

The global registers are listed below.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x565A0001
     - block identifier and revision
   * - 0x004
     - CTRL
     - RW
     - 0x0
     - [0] SCRUB_EN
   * - 0x008
     - STATUS
     - RO
     - 0x2
     - [0] CLEAR_DONE, [1] IDLE (job table empty), [13:8] jobs in the
       table, [21:16] QUARANTINED (entries held after a drain timeout)
   * - 0x00C
     - RETRY_LIMIT
     - RW
     - 0x2
     - [3:0] retries of a job after its first attempt, also the refetch and
       completion rewrite limit
   * - 0x010
     - WDOG_DEFAULT
     - RW
     - 0x00100000
     - watchdog budget in cycles for descriptors whose budget is zero
   * - 0x014
     - DRAIN_TIMEOUT
     - RW
     - 0x00010000
     - cycles an aborted attempt may wait for its AXI transactions
   * - 0x018
     - STARVE_LIMIT
     - RW
     - 0x00100000
     - cycles a job may wait for space before admission is frozen for others
   * - 0x01C
     - SCRUB_INTERVAL
     - RW
     - 0x1000
     - [23:0] cycles between forced scrub reads, zero for idle cycles only
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0x0
     - [15:0] CPL (a completion record of queue q was acknowledged), [16]
       FAULT (a fault record entered the record queue or was dropped at a
       full queue), [17] QSTOP (a queue stopped)
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0x0
     - same bits as IRQ_STATUS
   * - 0x028
     - QUEUE_FAILED
     - W1C
     - 0x0
     - [15:0] a job of queue q retired unsuccessfully
   * - 0x030
     - ECC_CORR
     - RO, WC
     - 0x0
     - corrected single-bit errors (scratchpad, seed table, modulus table,
       constant RAM)
   * - 0x034
     - ECC_UNCORR
     - RO, WC
     - 0x0
     - uncorrected double-bit errors, including scrub and the constant RAM
   * - 0x038
     - JOB_ERR
     - RO, WC
     - 0x0
     - job attempts aborted by an uncorrected error
   * - 0x03C
     - RETRIES
     - RO, WC
     - 0x0
     - retry attempts started
   * - 0x040
     - FAULT_COUNT
     - RO
     - 0x0
     - [5:0] records in the fault-record queue, [31:16] records dropped
       because the queue was full (saturating, cleared only by reset)
   * - 0x044
     - FAULT_POP
     - WO
     - 
     - any write removes the head record
   * - 0x048
     - FAULT_REC0
     - RO
     - 0x0
     - head record word 0
   * - 0x04C
     - FAULT_REC1
     - RO
     - 0x0
     - head record word 1
   * - 0x050
     - FAULT_REC2
     - RO
     - 0x0
     - head record word 2
   * - 0x054
     - FAULT_REC3
     - RO
     - 0x0
     - head record word 3
   * - 0x058
     - FAULT_REC4
     - RO
     - 0x0
     - head record word 4
   * - 0x060
     - SEED_ADDR
     - RW
     - 0x0
     - [13:0] seed table word address, modulus index times 256 plus word
   * - 0x064
     - SEED_DATA
     - WO
     - 
     - writes the word at SEED_ADDR, then SEED_ADDR increments

An entry counts in STATUS (IDLE low, jobs in the table) and in the job count
of its queue's Q_STATUS from the descriptor fetch that takes it until it is
released, which is after retirement once no unit holds work or transactions
of it. A quarantined entry therefore keeps IDLE low and counts in both job
counts and in QUARANTINED until its transactions complete, and its queue
refuses ring base and size writes until then.

The counters saturate at 2^32-1. A counter and its clear in the same cycle
give zero. Where hardware sets a W1C bit in the cycle that software clears
it, the set wins. Software must not write SEED_DATA while SEED_ADDR is at or
above 15,360 (past modulus 59).

Queue registers
---------------

Queue q (0 to 15) has a block of registers at 0x100 + 0x40*q, listed below.

.. list-table:: Queue registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - DR_BASE_LO
     - RW
     - 0x0
     - [31:10] descriptor ring base bits [31:10], bits [9:0] read zero
   * - +0x04
     - DR_BASE_HI
     - RW
     - 0x0
     - [15:0] descriptor ring base bits [47:32]
   * - +0x08
     - DR_SIZE_LOG
     - RW
     - 0x0
     - [3:0] ring of 2^v entries, a write also clears DR_HEAD, DR_TAIL and
       the fetch pointer
   * - +0x0C
     - DR_HEAD
     - RO
     - 0x0
     - [15:0] index of the oldest descriptor not yet retired
   * - +0x10
     - DR_TAIL
     - RW
     - 0x0
     - [15:0] index one past the newest descriptor (doorbell)
   * - +0x14
     - CR_BASE_LO
     - RW
     - 0x0
     - [31:6] completion ring base bits [31:6], bits [5:0] read zero
   * - +0x18
     - CR_BASE_HI
     - RW
     - 0x0
     - [15:0] completion ring base bits [47:32]
   * - +0x1C
     - CR_SIZE_LOG
     - RW
     - 0x0
     - [3:0] ring of 2^v entries, a write also clears CR_HEAD and CR_TAIL
   * - +0x20
     - CR_HEAD
     - RW
     - 0x0
     - [15:0] index of the next record software will read
   * - +0x24
     - CR_TAIL
     - RO
     - 0x0
     - [15:0] index one past the newest record written
   * - +0x28
     - Q_CTRL
     - RW
     - 0x0
     - [0] ENABLE, [1] CLEAR_STOP (write one, reads zero)
   * - +0x2C
     - Q_STATUS
     - RO
     - 0x0
     - [0] STOPPED, [15:8] stop cause, [20:16] jobs of the queue in the table

Ring indices are 16-bit counters that wrap at 2^16. Entry ``i`` of a ring of
2^v entries is at ``base + (i mod 2^v) * 1024`` for descriptors and
``base + (i mod 2^v) * 64`` for completion records. The ring base, size and
CR_HEAD reset to zero.

Writes to DR_BASE_LO, DR_BASE_HI, DR_SIZE_LOG, CR_BASE_LO, CR_BASE_HI and
CR_SIZE_LOG are refused with PSLVERR while ENABLE is set or the queue holds a
job. DR_TAIL and CR_HEAD may be written at any time.

ENABLE gates descriptor fetches only. A queue whose ENABLE is clear fetches
no descriptor, while the jobs it already holds run, complete and retire as
usual. Writing CLEAR_STOP to a queue that is not stopped has no effect. The
stop cause of Q_STATUS holds the code of the error cause that stopped the
queue (13, 21 or 22, section `Detected errors`_).

Modulus table
-------------

Modulus m (0 to 59) has four registers at 0x1000 + 0x10*m. The table is held
with SECDED check bits.

.. list-table:: Modulus table entry
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x0
     - MOD_Q
     - RW
     - undefined
     - modulus q, odd, 2^16 < q < 2^32
   * - +0x4
     - MOD_MU_LO
     - RW
     - undefined
     - Barrett constant mu = floor(2^(2k) / q), bits [31:0]
   * - +0x8
     - MOD_MU_HI
     - RW
     - undefined
     - [0] mu bit 32
   * - +0xC
     - MOD_CFG
     - RW
     - VALID 0, other fields undefined
     - [5:0] K (bit length of q), [12:8] MAX_LOG_N (largest log N for which
       q = 1 mod 2N), [16] VALID

Software writes MOD_Q, MOD_MU_LO, MOD_MU_HI, then MOD_CFG with VALID set, and
changes no entry that a job in flight uses. An uncorrected error in the seed
table of modulus m clears its VALID bit until software writes MOD_CFG again;
if both happen in one cycle the clear wins.

Descriptor rings and jobs
=========================

Descriptor
----------

A descriptor is 1 KiB: a 64-byte header (words 0 to 15) and up to 15 step
records of 64 bytes, step s at words 16*(s+1) to 16*(s+1)+15. The header is
listed below. Reserved fields must be zero.

.. list-table:: Descriptor header
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 31:0
     - JOB_TAG
     - copied into the completion record
   * - 1
     - 4:0
     - LOG_N
     - ring degree N = 2^LOG_N, 12 to 16
   * - 1
     - 11:8
     - STEP_COUNT
     - 1 to 15
   * - 1
     - 16
     - WAIT_PREV
     - admit only after every earlier job of the queue retired
   * - 2
     - 7:0
     - REGION_SLOTS
     - region size in limb slots of N words
   * - 3
     - 31:0
     - WDOG_BUDGET
     - watchdog budget in cycles, zero selects WDOG_DEFAULT
   * - 4
     - 31:0
     - WINDOW_BASE_LO
     - write window base, bytes, bits [31:0]
   * - 5
     - 15:0
     - WINDOW_BASE_HI
     - write window base bits [47:32]
   * - 6
     - 31:0
     - WINDOW_LEN
     - write window length in KiB
   * - 15
     - 31:0
     - CHECKSUM
     - descriptor checksum

The checksum is ``sum over i in 0..255, i != 15, of rotl32(w[i], i mod 32)``
modulo 2^32, where ``w[i]`` is word i of the 1 KiB descriptor and rotl32 is a
left rotation. Every word counts, including records past STEP_COUNT.

Words 0 and 1 of every step record have one layout, listed below.

.. list-table:: Step record common fields
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - OPCODE
     - operation, table below
   * - 0
     - 11:8
     - PRODUCER
     - step index of the producer, lower than this step's
   * - 0
     - 12
     - HAS_PRODUCER
     - the step waits on PRODUCER
   * - 0
     - 13
     - SYNC_WHOLE
     - 1: wait until the producer finished every limb, 0: limb i waits for
       the producer's limb i
   * - 0
     - 14
     - BARRIER
     - wait until every earlier step of the job finished
   * - 1
     - 6:0
     - LIMB_COUNT
     - 1 to 64 limbs
   * - 1
     - 13:8
     - FIRST_MOD
     - modulus index of limb 0, limb i uses FIRST_MOD + i

The opcodes are listed below. Operations of a unit that the build does not
contain fail validation (rule 6).

.. list-table:: Opcodes
   :header-rows: 1

   * - Code
     - Name
     - Unit
     - Operation
   * - 0x01
     - LOAD
     - load
     - limbs from memory into region slots, with trailer check
   * - 0x02
     - STORE
     - store
     - limbs from region slots to memory, with trailers
   * - 0x10
     - NTT_FWD
     - NTT
     - forward negacyclic NTT
   * - 0x11
     - NTT_INV
     - NTT
     - inverse negacyclic NTT
   * - 0x20 to 0x25
     - VMU_ADD, VMU_SUB, VMU_MUL, VMU_MULC, VMU_MAC, VMU_MAC_KEY
     - vector unit
     - section `Vector operations`_
   * - 0x30
     - AUT
     - automorphism unit
     - section `Automorphism`_
   * - 0x40 to 0x42
     - BCU_EXT, BCU_RESCALE, BCU_LINCOMB
     - basis conversion unit
     - section `Basis conversion`_

An NTT record holds its slots in word 2: SLOT_IN [7:0], SLOT_OUT [15:8],
SLOT_TMP [23:16] and SLOT_TMP2 [31:24]. Limb i uses slots SLOT_IN + i,
SLOT_OUT + i, SLOT_TMP + i and SLOT_TMP2 + i. Words 3 to 15 are reserved.

A vector unit record (VMU_ADD to VMU_MAC_KEY) is listed below. Fields that
an opcode does not use must be zero.

.. list-table:: Vector unit record
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 2
     - 7:0
     - SLOT_A
     - first operand, term d of limb i at SLOT_A + d*LIMB_COUNT + i
   * - 2
     - 15:8
     - SLOT_B
     - second operand (ADD, SUB, MUL, MAC), same layout as SLOT_A
   * - 2
     - 23:16
     - SLOT_OUT
     - result, limb i at SLOT_OUT + i
   * - 2
     - 31:24
     - SLOT_OUT2
     - VMU_MAC_KEY only: second result, limb i at SLOT_OUT2 + i
   * - 3
     - 3:0
     - TERMS
     - VMU_MAC and VMU_MAC_KEY: terms (digits) D, 1 to 15; zero otherwise
   * - 4, 5
     - 47:0
     - SRC_ADDR
     - VMU_MULC: constant block address; VMU_MAC_KEY: key material
       address; 1 KiB aligned (word 5 holds bits [47:32])
   * - 6
     - 7:0
     - KEY_SLOT
     - VMU_MAC_KEY only: first slot of the key ring
   * - 6
     - 15:8
     - KEY_SLOTS
     - VMU_MAC_KEY only: key ring size in slots, at least 1

An automorphism record holds SLOT_IN [7:0] and SLOT_OUT [15:8] in word 2 and
the odd index K [16:0], below 2N, in word 3. Limb i is read from
SLOT_IN + i and written to SLOT_OUT + i. Words 4 to 15 are reserved.

A basis conversion record is listed below. Fields that an opcode does not
use must be zero.

.. list-table:: Basis conversion record
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 2
     - 7:0
     - SLOT_IN
     - source limb j at SLOT_IN + j
   * - 2
     - 15:8
     - SLOT_OUT
     - result limb t at SLOT_OUT + t
   * - 2
     - 23:16
     - SLOT_TMP
     - BCU_EXT only: scaled source j at SLOT_TMP + j
   * - 3
     - 6:0
     - SRC_COUNT
     - BCU_EXT and BCU_LINCOMB: source limbs S, 1 to 64; zero for
       BCU_RESCALE
   * - 3
     - 21:16
     - SRC_MOD
     - BCU_EXT only: modulus index of source limb 0, source j uses
       SRC_MOD + j
   * - 4, 5
     - 47:0
     - CONST_ADDR
     - constant block address, 1 KiB aligned (word 5 holds bits [47:32])

For BCU_EXT and BCU_LINCOMB, LIMB_COUNT is the number of result limbs T and
result t uses modulus FIRST_MOD + t. For BCU_RESCALE, LIMB_COUNT is the
number of input limbs L (at least 2), limb i uses modulus FIRST_MOD + i, and
the step writes L - 1 result limbs.

A LOAD or STORE record holds two address quads and, for LOAD, the memory
extent. Its fields are listed below.

.. list-table:: LOAD and STORE record
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 2
     - 0
     - GRANULE
     - 0: the quads advance once per limb, 1: once per burst
   * - 2
     - 2:1
     - MEM_MODE
     - memory quad modifier: 0 linear, 1 modulo, 2 reverse carry
   * - 2
     - 4:3
     - REG_MODE
     - region quad modifier
   * - 2
     - 12:8
     - MEM_RC_BITS
     - reverse-carry field width of the memory index
   * - 2
     - 20:16
     - REG_RC_BITS
     - reverse-carry field width of the region index
   * - 3, 4
     - 47:0
     - MEM_BASE
     - memory base in bytes, 1 KiB aligned (word 4 holds bits [47:32])
   * - 5
     - 31:0
     - MEM_INDEX
     - initial memory index in KiB
   * - 6
     - 31:0
     - MEM_INCR
     - memory index increment in KiB
   * - 7
     - 31:0
     - MEM_MOD_LEN
     - modulo length of the memory index in KiB
   * - 8
     - 31:0
     - REG_BASE
     - region base in blocks of 256 words
   * - 9
     - 31:0
     - REG_INDEX
     - initial region index in blocks
   * - 10
     - 31:0
     - REG_INCR
     - region index increment in blocks
   * - 11
     - 31:0
     - REG_MOD_LEN
     - modulo length of the region index in blocks
   * - 12, 13
     - 47:0
     - EXTENT_BASE
     - LOAD only: first byte that the step may read
   * - 14
     - 31:0
     - EXTENT_LEN
     - LOAD only: length in KiB that the step may read

Address quads
-------------

The quads follow the I/O processors of the PRECISION coprocessor ("PRECISION:
A reconfigurable SIMD/MIMD coprocessor for Computer Vision Systems-on-Chip",
section 2.1.1). A quad of base, index, increment and modifier gives the
address ``base + index * unit`` for one transfer granule and then advances
the index. The unit is 1 KiB for the memory quad and 256 words for the region
quad. The modifiers are:

* linear: ``index = index + incr`` modulo 2^32;
* modulo: ``index = index + incr``, less the modulo length if the sum reaches
  it (validation requires index and incr below the modulo length);
* reverse carry: the low RC_BITS bits of the index are advanced by the low
  RC_BITS bits of the increment with the carry running from the most
  significant of those bits towards bit 0, and the upper bits are kept.

With GRANULE 0, limb i of the step is read or written at the memory address
``A_i`` of granule i: its data bursts are at ``A_i + 1024*b`` for b from 0 to
N/256-1 and its trailer at ``A_i + 4N``, and its region words are the N
words from the region address of granule i. With GRANULE 1 each data burst
is one granule of both quads, and the trailer of a limb takes one granule of
the memory quad after the limb's last data burst, so the memory quad advances
N/256+1 times per limb and the region quad N/256 times. A host that packs
limbs with their trailers uses a stride of 4N + 1024 bytes.

Every generated address is checked at run time before its burst is issued.
A LOAD burst of L bytes at address A (L = 64 for a trailer) must lie inside
the extent, EXTENT_BASE <= A and A + L <= EXTENT_BASE + 1024*EXTENT_LEN
(cause LOAD_EXTENT), a STORE burst
inside the job's write window (cause WINDOW), and the region words of every
granule inside the job's region of REGION_SLOTS*N words (cause REGION). A
failing check is an uncorrected error of the job (section `Detected
errors`_) and the burst is not issued. An address at or past 2^48 fails the window or extent
check. With GRANULE 0 the region check covers the whole limb when its first
burst is issued.

Limb trailer
------------

Every limb in memory, every key block and every constant block is followed by
a 64-byte trailer beat, listed below. Words 2 to 15 are zero.

.. list-table:: Trailer
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 31:0
     - CHECKSUM
     - ``sum over j of (j+1)*x[j]`` modulo q, j from 0 to N-1
   * - 1
     - 5:0
     - MOD_INDEX
     - modulus index of the limb
   * - 1
     - 12:8
     - LOG_N
     - log N of the limb

A W beat that would carry a scratchpad word read with a double error is
sent with WSTRB zero, and the job takes the error SPAD_DED. In the
checksum, ``x[j]`` counts the limb's words in memory order, so data burst b
of the limb holds j = 256b to 256b+255 whatever its region address.

The load engine checks that every word of the limb is below q (cause
LOAD_RANGE), that the checksum matches (cause LOAD_CHECKSUM) and that
MOD_INDEX and LOG_N match the step and the job (cause TRAILER). When several
checks of one limb fail, LOAD_RANGE is reported before TRAILER, and TRAILER
before LOAD_CHECKSUM. The store engine writes the trailer of every limb it
stores.

Validation
----------

A fetched descriptor with a good checksum is validated against the rules
below, in order. Only the header and the step records below STEP_COUNT are
validated. Rule 9 applies only to a step with HAS_PRODUCER set. The modulo
length, index and increment checks of rule 12 apply only to a quad in modulo
mode, and the RC_BITS check only in reverse-carry mode. The extent fields of a
STORE record (EXTENT_BASE and EXTENT_LEN) are ignored. SLOT_TMP2 of an NTT
step that does not need it (section `NTT convention`_) is ignored by every
rule. The first failing rule ends validation, and the job retires with status
INVALID and that rule number, without being admitted.

.. list-table:: Validation rules
   :header-rows: 1

   * - Rule
     - Fails when
   * - 1
     - LOG_N is outside 12 to 16
   * - 2
     - STEP_COUNT is 0 or above 15
   * - 3
     - REGION_SLOTS is 0, or REGION_SLOTS*N words exceed the scratchpad
   * - 4
     - a reserved header field is not zero
   * - 5
     - WINDOW_BASE is not 1 KiB aligned, or the window ends past 2^48
   * - 6
     - a step's OPCODE is unknown or its unit is not in the build
   * - 7
     - a step's LIMB_COUNT is 0 or above 64
   * - 8
     - a step's moduli run past index 59, or one of them has VALID clear or a
       MAX_LOG_N below LOG_N
   * - 9
     - a step's PRODUCER is not lower than its own index
   * - 10
     - an NTT step's slot range (input, output, temporary, and the second
       temporary where it is needed) runs past REGION_SLOTS
   * - 11
     - an NTT step's temporary range overlaps its input or output range, its
       output range overlaps its input range without being equal to it, or it
       is in place with an odd pass count and its second temporary range
       overlaps the input or temporary range
   * - 12
     - a LOAD or STORE quad has MODE 3, a modulo length of 0, an index or
       increment not below its modulo length, or reverse carry with
       RC_BITS 0
   * - 13
     - a LOAD or STORE MEM_BASE is not 1 KiB aligned, or a reserved field of
       a step record, or a field that its opcode does not use other than
       TERMS and SRC_COUNT, which rules 16 and 19 check, is not zero
   * - 14
     - a LOAD extent overlaps the write window
   * - 15
     - a vector, automorphism or basis conversion step's slot range (every
       operand, result, temporary and key ring range that its opcode uses)
       runs past REGION_SLOTS
   * - 16
     - a VMU_MAC or VMU_MAC_KEY step has TERMS 0, another vector step has
       TERMS not 0, or a VMU_MAC_KEY step has KEY_SLOTS 0, a key ring that
       overlaps its operand or result ranges, or SLOT_OUT2 range overlapping
       its SLOT_OUT range
   * - 17
     - SRC_ADDR or CONST_ADDR is not 1 KiB aligned, or the key material or
       constant block with its trailer ends past 2^48 or overlaps the write
       window
   * - 18
     - an automorphism step's K is even or not below 2N, or its output range
       overlaps its input range
   * - 19
     - a basis conversion step has SRC_COUNT 0 or above 64 (BCU_EXT,
       BCU_LINCOMB) or not 0 (BCU_RESCALE), source moduli that fail rule 8 (BCU_EXT), a constant
       block over 4,096 words, an output range overlapping its input range,
       or a temporary range overlapping its input or output range (BCU_EXT)
   * - 20
     - a BCU_RESCALE step has LIMB_COUNT 1
   * - 21
     - a VMU_MAC, VMU_MAC_KEY or basis conversion step has HAS_PRODUCER set
       without SYNC_WHOLE

A descriptor checksum mismatch or an error response on its fetch is taken as
transient. The descriptor is fetched again, up to RETRY_LIMIT more times,
after which the queue stops (Q_STATUS.STOPPED, stop cause DESC_CHECKSUM or
DESC_READ, taken from the last fetch), a fault record without a job is
pushed with the descriptor ring index as DETAIL, and the descriptor is
neither admitted nor retired. A fetch with both a read error and a checksum
mismatch counts as DESC_READ. Later descriptors of the queue may be fetched
while a failed one is fetched again. Other queues go on. Writing CLEAR_STOP
fetches it again with a fresh refetch budget, and likewise rewrites a failed
completion record.

Admission and regions
---------------------

The command processor fetches the oldest unfetched descriptor of every
enabled, not stopped queue with one pending (fetch pointer differs from
DR_TAIL), in round-robin order over the queues, with up to four fetches in
flight. A fetch takes one of 32 job-table entries when it is issued. A queue
that already holds an entry takes another only while the free entries
outnumber the queues holding none. Every one of the 16 queues counts, enabled
or not, so one queue alone takes at most 17 entries.

A valid job is admitted when a region fits. A region is a contiguous run of
16 KiB pages (REGION_SLOTS*N/4096 pages), allocated first fit. A job with
WAIT_PREV is admitted only after every earlier job of its queue retired. If
QUEUE_FAILED of its queue is set at that point, it retires with status
DEPENDENCY without running. QUEUE_FAILED[q] is set by every retirement of
queue q with a status other than OK and is cleared only by software. A
WAIT_PREV job samples it in the first cycle in which it is validated and has
no unretired predecessor.

Each queue admits its jobs in ring order, so a job that waits for a region or
for its predecessors holds back every later job of its queue, while the other
queues go on. A queue stopped on a descriptor (section `Validation`_) keeps
the entries it holds and admits none of them until CLEAR_STOP, and then runs
them in ring order. Between queues the order of admission is not fixed. Once
a job that does not fit has waited STARVE_LIMIT cycles, no other job is
admitted until it fits.

Steps and progress
------------------

Steps of a job are dispatched in order. A step is dispatched once its
producer step has started, and, with SYNC_WHOLE or BARRIER, once the producer
or every earlier step has finished, so the units themselves wait only for
limb sync. With limb sync, limb i of the step starts
once the producer has finished limb i. A unit finishes a limb only after
every check covering it has passed, so a chained STORE never writes data that
a later check rejects. Ordering between steps that declare no dependency is
free; it only ever affects the job's own region.

A job completes when all its steps have finished, all its writes have been
acknowledged, and no uncorrected error was detected in the attempt. Its
region is freed at completion. A job that fails frees its region when its
fault is decided (section `Abort, fence and retry`_). Jobs retire in ring
order within each queue: the completion record is written, and the command
processor takes its OKAY three cycles after the B handshake at the AXI port.
With the handshake in cycle t, the OKAY is taken in cycle t+3, CR_TAIL and
DR_HEAD advance at the clock edge that ends cycle t+3, and IRQ_STATUS.CPL[q]
is set from cycle t+4. The store engine passes on one completion response
per cycle, lowest-numbered queue first, so a response waits one more cycle
for each response of a lower-numbered queue that is taken before it, one
whose handshake came later included. Records of several queues whose B
handshakes fall in the same cycle, with no other response waiting, are thus
taken in consecutive cycles from t+3 on, in ascending queue order. An APB
write whose access phase is the cycle in which the OKAY is taken takes
effect at the same edge, where a W1C of CPL[q] leaves the bit set (section
`Interrupt`_) and a write of CR_HEAD takes its value beside the advance of
CR_TAIL (section `Ordering`_).
A queue whose completion ring is full (CR_TAIL - CR_HEAD = 2^CR_SIZE_LOG)
stops retiring until software advances CR_HEAD; its jobs still run and
complete. A completion write answered with SLVERR or DECERR is written again,
up to RETRY_LIMIT more times, after which the queue stops with stop cause
CPL_WRITE and a fault record; CLEAR_STOP writes it again.

Store steps
-----------

The store engine holds up to sixteen STORE steps at once, at most two of any
one job, each as a small record of its address quads and limb counter. A
job's third STORE step is dispatched when one of its first two has finished,
and the steps of other jobs are dispatched meanwhile. The limits are listed
below.

.. list-table:: Store engine limits
   :header-rows: 1

   * - Resource
     - Number
     - Shared by
   * - STORE steps held
     - 16
     - every job, at most 2 per job
   * - limbs with writes outstanding
     - 32
     - every step
   * - bursts open for scratchpad reads
     - 2 per port
     - every step
   * - bursts queued between AW and the last W beat
     - 4 per port
     - every step and the completion records
   * - write trackers (AXI IDs)
     - 64 per port
     - every step and the completion records

A burst leaves the queue when its last W beat enters the port's output
pipeline of at most three beats. A port can therefore show up to seven
bursts whose AW has been taken and whose last W beat has not.

A step's next limb is ready when its producer has finished that limb, or at
once when the step has no producer or waits for it whole. The engine's burst
pipeline serves the ready steps in rotation, one limb at a time: it issues
the limb's data bursts and its trailer, and the step then waits for its next
turn. A ready step therefore waits for at most one limb of each other ready
step. Buffers, trackers and limb entries are taken only by the limb being
issued, so a step that waits for its producer holds nothing that another
job's STORE needs. Bursts are spread over the four ports in rotation, and the
W beats of each burst go out in order on its port.

The limbs of one STORE step are reported finished in limb order, each once
every burst of the limb has been acknowledged with OKAY. Limbs of different
STORE steps, of one job or of several, are issued and reported in any order
relative to each other. Two STORE steps of one job that write the same
address with no declared dependency land in either order.

After an abort, no burst of a later attempt of the job, in any of its STORE
steps, is presented on AW until every write of the aborted attempt has been
acknowledged, so a write of the aborted attempt never lands after one of the
retry. A STORE step of a job with such writes outstanding waits outside the
burst pipeline and does not delay other jobs.

Completion record
-----------------

The completion record is one 64-byte beat, listed below. Words 6 to 15 are
zero.

.. list-table:: Completion record
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 31:0
     - JOB_TAG
     - from the descriptor
   * - 1
     - 15:0
     - RING_INDEX
     - descriptor ring index of the job
   * - 1
     - 19:16
     - QUEUE
     - queue number
   * - 2
     - 3:0
     - STATUS
     - 0 OK, 1 INVALID, 2 FAULT, 3 DEPENDENCY
   * - 2
     - 7:4
     - ATTEMPTS
     - attempts run (saturating at 15), 0 for INVALID and DEPENDENCY
   * - 2
     - 15:8
     - CAUSE
     - cause of the last abort, 0 when none
   * - 2
     - 23:16
     - RULE
     - failing validation rule for INVALID
   * - 3
     - 3:0
     - UNIT
     - unit that reported CAUSE
   * - 3
     - 7:4
     - STEP
     - step that reported CAUSE
   * - 3
     - 14:8
     - LIMB
     - limb that reported CAUSE
   * - 4, 5
     - 63:0
     - DETAIL
     - address or syndrome of CAUSE

An OK job that needed retries reports the cause of its last abort with
ATTEMPTS above 1. UNIT, STEP, LIMB and DETAIL are those of the error event
that aborted the last attempt (section Errors of Internal interfaces),
and the fault record of a FAULT job holds the same values.

Limbs, scratchpad and NTT
=========================

Scratchpad regions
------------------

The scratchpad holds 2^22 words of 32 bits in 128 banks (fewer rows in the
reduced simulation configuration), protected by SECDED. A job's region
starts on a 16 KiB page (4,096 words), and slot s of the region holds the N
words at region-relative word addresses s*N to s*N+N-1. A region-relative
word address ``a`` lives in row ``base_page*32 + a[21:7]`` and in bank
``{a[6] ^ P_odd, a[5] ^ P_even, a[4:0]}``, where P_odd is the parity of the
odd-numbered bits of ``a`` from bit 7 up and P_even the parity of its
even-numbered bits from bit 8 up. The skew makes the NTT's four quarter-N
groups, its two half-N groups, and every aligned 64- or 128-word row
conflict-free.

Corrected single errors are counted in ECC_CORR and cost nothing. A double
error read by a unit is an uncorrected error of the job (cause SPAD_DED).
With SCRUB_EN set, the scrubber reads one row in a forced slot every
SCRUB_INTERVAL cycles, and in idle cycles, and writes corrected words back
only to banks that no client wrote in or after the RAM cycle of the scrub
read, writes granted and still in the write pipeline included. A read and a
write of one address in the same RAM cycle return the old word, so a client
word written in that cycle is never replaced by the corrected old one. A double error found by scrub
pushes a fault record without a job (cause SCRUB_DED) with DETAIL bits
21:7 holding the row and bits 6:0 the bank, UNIT 4 (scratchpad) and QUEUE,
STEP and LIMB zero. Such a word is not rewritten, so
it is reported again on every scrub pass until software or a job writes it.
SCRUB_INTERVAL counts cycles since the last scrub read, forced or idle, and
a forced slot takes every bank of the read side for one cycle.

NTT convention
--------------

For each modulus software chooses a chain of roots of unity h_0 to h_15,
where h_s is a primitive 2^(s+2)-th root of unity modulo q and
h_s = h_(s+1)^2, defined for s below MAX_LOG_N. A forward NTT of size
N = 2^L uses psi = h_(L-1), a primitive 2N-th root, takes the coefficients
a_0 to a_(N-1) in natural order and writes

``A_j = sum over i of a_i * psi^((2*rev_L(j)+1)*i) mod q``

into word j of the output slot, where rev_L reverses the L low bits. The
inverse NTT takes that order back to natural coefficients, with the factor
1/N folded in, so it inverts the forward transform exactly. Every input word
must be below q, and every output word is below q.

An NTT step of P passes, with P = ceil(L/2), reads SLOT_IN in its first pass
and alternates its writes between SLOT_OUT and SLOT_TMP so that the last pass
writes SLOT_OUT. When P is odd and SLOT_OUT equals SLOT_IN, the first pass
writes SLOT_TMP2 instead. Temporary slots hold unspecified data afterwards.

Every forward and inverse NTT checks that the sum of the evaluation-domain
words equals N times coefficient 0 modulo q (cause NTT_SUM), and every
butterfly's add, subtract and multiply is checked by the residue code modulo
127 (cause RESIDUE).

Seed table
----------

The seed table holds 256 words per modulus, written through SEED_ADDR and
SEED_DATA, with SECDED check bits. Word w of modulus m is at SEED_ADDR
``256*m + w``. Its contents are listed below, with
``P(x, o) = product over the set bits k of x of h_(k+o)`` and ``g_s`` the
inverse of ``h_s`` modulo q. An entry that needs a root at or above MAX_LOG_N
is written as zero.

.. list-table:: Seed table of one modulus
   :header-rows: 1

   * - Words
     - Contents
   * - 0 to 15
     - h_s for s = 0 to 15
   * - 16 to 47
     - P(x, 0) for x = 0 to 31
   * - 48 to 79
     - P(x, 5) for x = 0 to 31
   * - 80 to 111
     - P(x, 10) for x = 0 to 31
   * - 112 to 127
     - zero
   * - 128 to 143
     - g_s for s = 0 to 15
   * - 144 to 239
     - the three tables above built from g instead of h
   * - 240 to 244
     - N^-1 mod q for L = 12 to 16, not read by the NTT unit
   * - 245 to 255
     - zero

The twiddle of Cooley-Tukey stage s (0 to L-1) and butterfly group r
(below 2^s) is ``psi^rev_L(2^s + r) = h_s * P(r[4:0], 0) * P(r[9:5], 5) *
P(r[14:10], 10)``, which is independent of N; the inverse uses the g tables.
A double error in the seed table is an uncorrected error of the job that read
it (cause SEED_DED) and clears VALID of that modulus.

Vector operations
-----------------

A vector step runs over LIMB_COUNT limbs. Limb i uses modulus
q_i = FIRST_MOD + i, and every operand word must be below q_i. With A_d, B_d
the operand limbs of term d (slot SLOT_A + d*LIMB_COUNT + i and
SLOT_B + d*LIMB_COUNT + i) and j the word index, the results are listed
below.

.. list-table:: Vector operations
   :header-rows: 1

   * - Opcode
     - Result word j of limb i
     - Multiplier
   * - VMU_ADD
     - ``OUT = (A_0 + B_0) mod q_i``
     - none
   * - VMU_SUB
     - ``OUT = (A_0 - B_0) mod q_i``
     - none
   * - VMU_MUL
     - ``OUT = A_0 * B_0 mod q_i``
     - Barrett
   * - VMU_MULC
     - ``OUT = A_0 * c_i mod q_i``
     - Shoup, companion ``c'_i``
   * - VMU_MAC
     - ``OUT = sum over d < D of A_d * B_d mod q_i``
     - Barrett
   * - VMU_MAC_KEY
     - ``OUT = sum over d < D of A_d * K0_(i,d) mod q_i`` and
       ``OUT2 = sum over d < D of A_d * K1_(i,d) mod q_i``
     - Barrett

Every result word is below q_i. Result row r of a limb depends only on row
r of its operands, and every operand row is read before the result row is
written, so a result range may equal an operand range. A result range that
overlaps an operand range in any other way gives unspecified results. The
constants of VMU_MULC come from a constant block of 2*LIMB_COUNT words,
``c_i`` at word 2i and ``c'_i = floor(c_i * 2^32 / q_i)`` at word 2i+1, with
every ``c_i`` below q_i. Limbs finish in increasing order. The products of
VMU_MAC and VMU_MAC_KEY are accumulated across terms in the lane registers
and each result row is written once.

The vector unit reports a step's start at the first read of its first limb.
It sends the step's key or constant request earlier, when it takes the step
for limb set-up, so the first key bursts or the constants can arrive while
earlier limbs still run.

The one-operand and constant forms (VMU_MULC) process 128 words per cycle,
the two-operand forms 64, and VMU_MAC_KEY one key burst per three cycles
(three row reads), once the pipeline is full. The unit stalls only on its
scratchpad grant or on a key burst that has not landed.

Every operand row is read as one aligned 128-word row. Result rows of
VMU_MULC are written whole. Result rows of the other forms are written as two
half rows of 64 banks each, or whole while result rows queue up, so that load
beats find half of the write banks free in every cycle of the key inner
product.

The DETAIL of a vector unit event holds the check source in bits 63:56 (0
modulus lookup, 1 scratchpad read, 2 add or subtract, 3 multiply, 4
accumulate, 5 write) and the row of the limb (word index divided by 128) in
bits 8:0, or the modulus index for MOD_DED.

Key material and the key ring
-----------------------------

The key material of a VMU_MAC_KEY step holds one key limb per result limb.
Key limb i lies at ``SRC_ADDR + i*(8*N*D + 1024)`` and is N/128 * D bursts
long, burst ``c*D + d`` holding words 128c to 128c+127 of K0_(i,d) in its
words 0 to 127 and the same words of K1_(i,d) in its words 128 to 255. Its
trailer is at offset ``8*N*D`` from the key limb, with the checksum taken
over the 2*N*D words of the key limb in memory order, MOD_INDEX
FIRST_MOD + i and LOG_N of the job. The load engine checks every key word
below q_i and the trailer like a limb trailer (causes LOAD_RANGE, TRAILER,
LOAD_CHECKSUM), and key reads take the read error causes of a LOAD.

When the vector unit takes a VMU_MAC_KEY step for limb set-up, it sends a
``key_req_t`` to the load engine's key context, which streams the bursts of the step in order,
numbered ``b = (i*N/128 + c)*D + d``, into the key ring. Burst b lands at
region-relative word ``KEY_SLOT*N + 256*(b mod R)``, with
R = KEY_SLOTS*N/256 bursts in the ring. The load engine publishes in
``key_stat_t`` the count of bursts landed in order and the count of key
limbs whose checks passed. The vector unit reads a burst only once it has
landed, and returns it by advancing ``key_rel_t.released`` after its last
read of that burst. The load engine issues burst b only while
``b < released + R``. The unit reports result limb i finished only after
key limb i passed its checks, and holds back the release of the step's last
burst until every key limb of the step passed its checks. The key context
serves one step at a time and is free again once every burst is released and
every key limb has passed its checks, or once the job is aborted and the
stream's reads have completed, so a key stream never holds a context that a
LOAD needs.

Every read port holds at most 24 bursts of the key stream, counted from the
choice of the port in the address pipeline to the last beat of the burst, so
a port whose bursts return late stops taking new ones while the other ports
run on. Past the landed count the stream is bounded only by the ring
(``b < released + R``) and by the 256 landing slots in which the load engine
counts the beats of each burst. A burst that memory returns late therefore
holds back the other ports only once every landing slot is taken. At a fixed
read latency of 200 cycles a round trip needs about 58 bursts across the
ports. A larger window would only queue other streams' bursts behind key
bursts in memory and lengthen the drain of an abort, which is therefore at
most 96 bursts. Key trailers count towards the window of their port.

A read port that another stream uses holds at most 8 bursts of the key
stream, counted in the same way. A LOAD, constant block or descriptor fetch
uses a port while it offers a burst that the port may take, and while one of
its bursts is on the port, from the choice of the port to the release of its
tracker. The limit of 8 applies from the cycle after the port is first used,
and the key stream may fill the port to 24 again from the cycle after the
last use ends. Key bursts already on the port are not withdrawn. Memory may
return the due bursts of a port in any order, so without this limit a burst
of another stream would wait behind most of a full key window.

The landing slots are sized for memory that returns the due bursts of a port
in any order. With the window full on every port, such memory lets the
issued count run 128 or more bursts ahead of the landed count in more than
90% of the cycles of the key inner product (``make perf-keyswitch``). The 256
slots are all taken in 14% to 16% of those cycles at a fixed 200-cycle
latency, and in 27% to 36% at latencies drawn up to 200 cycles.

Key switch of 24 limbs at 2^16
------------------------------

A key switch of a 24-limb ciphertext component at N = 2^16 uses two digits
of 12 limbs and 12 special moduli, so every digit is extended to 36 limbs
(the 24 of the ciphertext and the 12 special ones) before the key inner
product. The 36 extended limbs do not fit one region beside the digits, so
software tiles them. One tile covers six extended limbs and is one job with a
64-slot region, which is the whole scratchpad at 2^16, so the tile jobs run
one at a time. The 24 ciphertext moduli and the 12 special moduli take 36
consecutive modulus indices in that order, because every step names its
moduli by the index of the first (FIRST_MOD, SRC_MOD). The slots of a tile
job are listed below.

.. list-table:: Slots of a tile job
   :header-rows: 1

   * - Slots
     - Contents
   * - 0 to 11
     - digit 0 in coefficient form (ciphertext limbs 0 to 11)
   * - 12 to 23
     - digit 1 in coefficient form (ciphertext limbs 12 to 23)
   * - 24 to 35
     - scaled sources of BCU_EXT and temporaries of the forward NTTs, used by
       one step at a time
   * - 36 to 41
     - digit 0 in the tile's six limbs, evaluation form
   * - 42 to 47
     - digit 1 in the tile's six limbs, evaluation form
   * - 48 to 53
     - first result (key half K0) of the tile's six limbs
   * - 54 to 59
     - second result (key half K1) of the tile's six limbs
   * - 60 and 61
     - key ring (KEY_SLOTS 2, 512 bursts)
   * - 62 and 63
     - unused

Ciphertext limb k is always held in slot k, also when its digit is loaded
only in part. The six tiles cover ciphertext limbs 0 to 5, 6 to 11, 12 to 17
and 18 to 23, then special limbs 0 to 5 and 6 to 11. A tile job runs these
steps in this order:

#. LOAD of digit 0, then of digit 1. A digit whose own limbs fall in the tile
   is loaded for those six limbs only, and every other digit is loaded whole.
#. For the digit whose own limbs fall in the tile, NTT_FWD of those limbs
   into its evaluation slots, with temporaries from slot 24, chained limb by
   limb on the digit's LOAD.
#. For each other digit, in digit order, BCU_EXT of its 12 limbs into its six
   evaluation slots (SRC_MOD the digit's first modulus, FIRST_MOD the
   tile's), with scaled sources in slots 24 to 35, then NTT_FWD of the six
   slots in place with temporaries from slot 24. A conversion that follows
   an NTT of the job waits for it with BARRIER, and the first conversion of
   a special tile waits for its LOAD with SYNC_WHOLE. The NTT waits for the
   whole conversion (SYNC_WHOLE), because the temporaries of its limb i are
   scaled source i, which the later result limbs of the conversion still
   read.
#. VMU_MAC_KEY over the two digits (TERMS 2, SLOT_A 36, so that A_d is in
   slots 36 + 6d) with the six key limbs of the tile (key material with
   D = 2, FIRST_MOD the tile's), results in slots 48 and 54, ring in slot 60.
   It waits with BARRIER, because it reads the evaluation slots of both
   digits.
#. STORE of each result, chained limb by limb on the key inner product.

A ciphertext tile has eight steps and a special tile nine. The results of
the special limbs are brought back to the 24 ciphertext limbs by a following
job (inverse NTT, BCU_EXT of the special limbs into the ciphertext limbs,
forward NTT, VMU_SUB and VMU_MULC by the inverse of the special modulus
product). The digits are loaded once per tile, which adds 4.5 to 6 MiB of
limb reads to the 6 MiB of key material that each tile streams.

Constant blocks
---------------

A VMU_MULC or basis conversion step fetches its constant block through the
load engine's constant context with a ``const_req_t``, sent when the step
starts and only once the unit has room for the whole block. A constant block
of W words lies at its 1 KiB aligned address, padded with zero words to
ceil(W/256) whole bursts, and is followed by a trailer beat with the
checksum over the padded words in memory order, taken modulo the q of
FIRST_MOD, with MOD_INDEX FIRST_MOD and LOG_N of the job. Constant words are
not range checked. Constant bursts may use any read port. Each port keeps
room for one burst of constant beats, and a constant data burst is issued only
to a port whose room is free, so the beats of up to four bursts are in flight
at once and every beat is accepted on arrival. The load engine delivers the
beats on ``const_beat_t`` in any order with their beat index, and pulses
``done`` once the trailer passed, after which the unit may use the
constants. The two consumers share the context in rotating order.

Automorphism
------------

An automorphism step maps each limb a, in the forward NTT's output order, to
the transform of a(X^K). With L = log N and rev_L the bit reversal of L
bits, word j of the result is

``OUT[j] = IN[rev_L((K*(2*rev_L(j)+1) mod 2N - 1)/2)]``

so every input row of 128 words goes to exactly one result row, permuted
within the row. With j = 128r + c, u = rev_(L-7)(r) and
``K*(2u+1) mod 2N = 2^(L-6)*m + 2u'+1`` (m below 128), result row r is
source row rev_(L-7)(u'), and its column c is source column
``rev_7((K*rev_7(c) + m) mod 128)``. The unit writes the rows of a limb in
the order u = 0, 1, 2 and so on, so that K*(2u+1) advances by 2K from one row
to the next. Its permutation network applies ``t -> K*t + m`` to the
bit-reversed column t = rev_7(c) in fixed levels: the scratchpad skew of the
source row, a rotation by m, the sign and the power of 5 of K modulo 128
(every odd K is +5^a or -5^a modulo 128), and the skew of the result row.
The control of every level is computed from K and the row in the unit.

The unit reads one row and writes one row per cycle once its pipeline is
full, across limbs and steps, and stalls only on its scratchpad grants. A row
is written 14 cycles after its read grant when both grants come at once.
Words are moved unchanged, so no modulus entry is read and FIRST_MOD takes
part in validation only. The result range must not overlap the input range
(rule 18), so the unit never reads a word that the step has written. A step
starts with the first row read of its first limb, and limbs finish in
increasing order.

The residue modulo 127 of every word is computed at the read and carried to
the write through a second network of 7-bit lanes. That network applies the
same permutation in the other order, the sign and the power of 5 first and
then a rotation by ``K^-1 * m mod 128``, and its selects are computed by
logic of their own. At the write the residue of every word is computed again
and compared with the residue that arrived beside it (cause RESIDUE). The
words read and the words written of each limb are summed at full width (48
bits at N = 2^16) and compared once the limb's last row is written (cause
AUT_SUM). Equal sums imply that the sum modulo q is preserved. A limb is
reported finished only after both checks passed. The faults that each check
covers are listed below.

.. list-table:: Faults seen by the automorphism checks
   :header-rows: 1

   * - Fault
     - Check
   * - a word or its residue changed between the read and the write head
     - RESIDUE
   * - words sent to wrong lanes by a select of either network, or by the
       walk or the decomposition of K of either, including permutations that
       keep the row's sum
     - RESIDUE, unless the residues of the words involved are equal
   * - a result row lost from or repeated by the output buffer
     - AUT_SUM, unless the sums of the rows involved are equal
   * - a word read with a double error
     - SPAD_DED

A wrong read or write row address, or a fault in the limb constants that
both walks start from, is seen by neither check when every row's rotation
stays right. The DETAIL of an automorphism event is listed below.

.. list-table:: DETAIL of automorphism events
   :header-rows: 1

   * - Cause
     - DETAIL
   * - SPAD_DED
     - bits 63:56 hold 1, bits 14:0 the scratchpad row read
   * - RESIDUE
     - bits 63:56 hold 2, bits 14:0 the scratchpad row written
   * - AUT_SUM
     - the sum of the words written in bits 63:32 and of the words read in
       bits 31:0, each modulo 2^32

Basis conversion
----------------

The unit forms products of limb words and 32-bit constants, accumulates them
at full width and reduces the sum once modulo the result modulus. With x_j
the source limbs, p_t the modulus of result t and C the constant block, the
operations are listed below.

.. list-table:: Basis conversion operations
   :header-rows: 1

   * - Opcode
     - Constant block
     - Result
   * - BCU_EXT
     - S + T*S words: ``s_j`` at word j, ``C[t][j]`` at word S + t*S + j
     - scaling pass ``y_j = x_j * s_j mod q_j`` into SLOT_TMP + j, then
       ``OUT_t = sum over j of y_j * C[t][j] mod p_t``
   * - BCU_LINCOMB
     - T*(S+1) words: ``C[t][j]`` at word t*(S+1) + j, addend ``A_t`` at
       word t*(S+1) + S
     - ``OUT_t = (sum over j of x_j * C[t][j] + A_t) mod p_t``
   * - BCU_RESCALE
     - 3*(L-1) words: ``v_i``, ``w_i``, ``a_i`` at words 3i, 3i+1, 3i+2
     - ``OUT_i = (x_i * v_i + r * w_i + a_i) mod q_i`` for i < L-1, with
       ``r = (x_(L-1) + h) mod q_(L-1)`` and ``h = (q_(L-1) - 1)/2``

In BCU_EXT q_j is the modulus SRC_MOD + j and every ``s_j`` must be below
q_j. Fast base extension uses ``s_j = (Q/q_j)^-1 mod q_j`` and
``C[t][j] = (Q/q_j) mod p_t``, and the result is the source value plus an
unreduced multiple of Q below S*Q. For BCU_RESCALE software writes
``v_i = q_(L-1)^-1 mod q_i``, ``w_i = q_i - v_i`` and ``a_i = h*v_i mod q_i``,
so ``OUT_i = ((x_i + h) - r) * q_(L-1)^-1 mod q_i``, the rounded quotient
of the input by q_(L-1). Result limbs finish in increasing order.

The constant block sits in a SECDED constant RAM of 4,096 words. A single
error is corrected and counted in ECC_CORR, and a double error is an
uncorrected error of the job (cause CONST_DED). The residues of the products
are accumulated beside the sum and checked against the residue of the
reduced result (cause RESIDUE). The unit forms 64 products per cycle once
its pipeline is full and stalls only on its scratchpad grant or a constant
block that has not landed.

BCU_EXT writes every scaled source before it forms a result, and a result
limb reads a scaled word only after it has been written. The scaling pass
reports no limb progress, so the watchdog budget of a BCU_EXT step must
cover S*N/64 cycles of scaling ahead of the first result limb. Source words
of BCU_EXT and BCU_RESCALE must be below their moduli, while BCU_LINCOMB
takes any 32-bit source words, constants and addends. Every result word is
below its modulus.

The unit reports a step's start with the first read of its first limb, so
time spent behind another step or waiting for the constant block does not
count against the watchdog. The block is requested when the step is taken,
and a presented request is held until it is taken, also when its job is
aborted in the meantime, in which case the block is ignored. Each constant
word is copied out of the constant RAM once, when the limb that uses it is
set up after the block has landed, so a corrected single error is counted
once per attempt. A BCU_RESCALE step reports its L - 1 result limbs and
finishes with the last of them.

The DETAIL of a basis conversion event is listed below. LIMB is the result
limb, or the source limb j for an error in the scaling pass. For BCU_EXT and
BCU_LINCOMB the term of a read is the source limb j whose word, or scaled
word, was read, also in the scaling pass. In a BCU_RESCALE read the term is
1 for the last source limb x_l and 0 for the source limb x_i of the result
limb being computed. The chunk is the word index within the limb read divided by
64. A double error in a BCU_LINCOMB source is reported for result limb 0,
its first reader.

.. list-table:: Basis conversion event detail
   :header-rows: 1

   * - Cause
     - DETAIL
   * - MOD_DED
     - modulus index in bits 5:0
   * - CONST_DED
     - word index within the block in bits 11:0
   * - SPAD_DED, RESIDUE
     - check in bits 63:56 (1 read, 2 scaling multiplier, 3 product
       residues against the sum, 4 reduction, 5 write), term in bits 21:16
       and 64-word chunk of the limb in bits 9:0


Errors
======

Detected errors
---------------

The causes are listed below. Every cause except those marked as queue or
block errors belongs to one attempt of one job.

.. list-table:: Error causes
   :header-rows: 1

   * - Code
     - Name
     - Raised by
   * - 1
     - RESIDUE
     - a modular multiply, add or subtract whose residue check failed
   * - 2
     - NTT_SUM
     - NTT sum check
   * - 3
     - AUT_SUM
     - automorphism sum check
   * - 4
     - LOAD_CHECKSUM
     - trailer checksum mismatch
   * - 5
     - LOAD_RANGE
     - a loaded word not below q
   * - 6
     - SPAD_DED
     - scratchpad double error read by a unit
   * - 7
     - SEED_DED
     - seed table double error
   * - 8, 9
     - READ_SLVERR, READ_DECERR
     - error response on R
   * - 10, 11
     - WRITE_SLVERR, WRITE_DECERR
     - error response on B
   * - 12
     - WINDOW
     - a STORE address outside the write window
   * - 13
     - DESC_CHECKSUM
     - queue error: descriptor checksum, refetches exhausted
   * - 14
     - WATCHDOG
     - a running step made no limb progress within the budget
   * - 15
     - REGION
     - a region address outside the job's region
   * - 16
     - DRAIN_TIMEOUT
     - an aborted attempt's transactions outstanding past DRAIN_TIMEOUT
   * - 17
     - LOAD_EXTENT
     - a LOAD address outside its extent
   * - 18
     - TRAILER
     - trailer modulus index or log N mismatch
   * - 19
     - SCRUB_DED
     - block error: scrub found a double error
   * - 20
     - MOD_DED
     - modulus table double error
   * - 21
     - CPL_WRITE
     - queue error: completion record writes exhausted
   * - 22
     - DESC_READ
     - queue error: descriptor read error responses, refetches exhausted
   * - 23
     - CONST_DED
     - basis conversion constant RAM double error

WATCHDOG and DRAIN_TIMEOUT are reported by the integrity unit (UNIT 9) with
STEP and LIMB zero. Queue errors are reported by the command processor
(UNIT 1) in a record without a job, with STEP, LIMB, ATTEMPTS and JOB_TAG
zero and, in both RING_INDEX and DETAIL, the ring index of the failing
descriptor (DESC_CHECKSUM, DESC_READ) or the RING_INDEX of the failing
completion record (CPL_WRITE), which is its job's descriptor ring index and
not the record's index in the completion ring. The DETAIL of
every event is a 64-bit value whose bits not named in its layout are zero.
The layouts of load and store events are given in section Errors of Internal
interfaces, those of scratchpad scrub, vector, automorphism and basis
conversion events in the sections on those units, and the others are listed
below.

.. list-table:: DETAIL of NTT, integrity, key-stream and constant-block events
   :header-rows: 1

   * - Unit
     - Cause
     - DETAIL
   * - 5 NTT
     - MOD_DED
     - modulus index in bits 5:0
   * - 5 NTT
     - SEED_DED
     - seed-table word address (``256*m + w``) in bits 13:0
   * - 5 NTT
     - SPAD_DED, RESIDUE
     - check in bits 63:56 (1 twiddle generation, 2 scratchpad read,
       3 first butterfly column, 4 second butterfly column, 5 write, 6
       multiplier of the sum check), pass in bits 15:13 and 64-word beat
       within the pass in bits 9:0, the last two zero for check 6
   * - 5 NTT
     - NTT_SUM
     - sum of the evaluation-domain words modulo q in bits 63:32, N times
       coefficient 0 modulo q in bits 31:0
   * - 9 integrity
     - WATCHDOG
     - budget that ran out (WDOG_BUDGET, or WDOG_DEFAULT when that is
       zero) in bits 31:0
   * - 9 integrity
     - DRAIN_TIMEOUT
     - cause code of the abort whose transactions were outstanding in bits
       7:0
   * - 2 load, key stream
     - READ_SLVERR, READ_DECERR, LOAD_RANGE, TRAILER, LOAD_CHECKSUM, MOD_DED
     - as for a LOAD limb, with the key limb's modulus and trailer
   * - 2 load, constant block
     - READ_SLVERR, READ_DECERR, TRAILER, LOAD_CHECKSUM, MOD_DED
     - as for a LOAD limb, with the modulus FIRST_MOD and the block's
       trailer

The pass of an NTT event counts from 0 for the pass that reads SLOT_IN, and
the beat is the number of the 64-word read beat within the pass, from 0 to
N/64-1. The order in which a pass reads its beats is not specified, so a
scratchpad double error in a given word fixes the check and the pass of its
event but not the beat.
A DRAIN_TIMEOUT record keeps the cause of the abort in DETAIL because its
own UNIT, STEP and LIMB replace those of the aborting event.

Abort, fence and retry
----------------------

On the first uncorrected error of a job attempt the job is aborted. Within 64
cycles of the error no unit starts new work for it, no new AR or AW of the
job is presented, and every W beat of the job carries WSTRB zero. LOAD_RANGE,
TRAILER and LOAD_CHECKSUM exist only once the limb has been checked, so for
these causes the 64 cycles count from the R handshake of the limb's last
beat, its trailer included, for key limbs and constant blocks alike. An AR, an
AW and a W beat per port that were already presented when the abort came may
still complete, as AXI requires; the read data is discarded and the rest of
that AW's burst goes out with WSTRB zero. An aborted job never writes outside
its own write window.

An aborted attempt ends when every unit has dropped the job and every AXI
transaction of the attempt has completed. The job is then restarted from
step 0 in the same region if its retries so far are below RETRY_LIMIT, and
RETRIES counts it, so the new attempt's first write always follows the last
write of the aborted one. Otherwise the fault of the job is decided at that
point. Its fault record is pushed and its region is freed then, and it
retires with status FAULT when its turn in the ring order of its queue
comes. A FAULT job therefore retires only after every read and write of its
last attempt has completed, and its completion record follows its writes as
an OK job's does.

If transactions of an aborted attempt are still outstanding DRAIN_TIMEOUT
cycles after the abort, the fault is decided at the timeout instead, without
retry and with cause DRAIN_TIMEOUT. The fault record, the region and the
completion record are handled as above, so the job may retire while its
transactions are outstanding. Its job-table entry is quarantined
(STATUS.QUARANTINED) until they complete or the block is reset. Until then
old writes of the job may still land in its window, also after its
completion record and after a later job has read or written the window, so
software must not give the window to another job before QUARANTINED reads
zero. Late read data of the attempt is discarded (section `Ordering`_).

The window of a FAULT job holds whichever writes of its attempts have
landed. The jobs behind a FAULT job in its queue retire after it, and other
jobs and queues are not stalled by any of this.

The watchdog counts the cycles in which a step of the job is running without
the job finishing a limb, restarting at every limb finished. A step is running
from its start until its last limb finishes, except while it waits for its
producer's next limb, so time spent queued behind other jobs does not count.
A wait for a limb past the producer's last limb counts, so a job with a step
limb-synced on a producer of fewer limbs ends FAULT with cause WATCHDOG. A
cycle in which a transfer beat of the job waits for the scratchpad does not
count, as long as the wait stays within the scratchpad's bound (section
`Job state`_). A beat presented and refused lost that cycle to another
tenant's compute request or to another job's beat, and a beat held in the
engine's buffers waits behind other jobs' beats. A beat that waits past the
bound no longer exempts the cycle, so a scratchpad that stops granting lets
the watchdog expire. Nor does a
cycle in which a STORE step of the job has its next limb ready and waits for
its turn in the store engine while the engine moves another job's data. The
engine moves another job's data when a scratchpad read grant or a W beat of
another job falls in that cycle or in the 16 cycles before it, so every
waiting job counts again when the store engine makes no progress. A job whose
steps have all finished keeps counting while the store engine still holds it
for the B responses of its writes. A response that never comes therefore
expires the watchdog, and the drain timeout then retires the job FAULT with
its entry quarantined. Reaching the budget (WDOG_BUDGET or WDOG_DEFAULT) is an
uncorrected error (cause WATCHDOG).

Fault records
-------------

The fault-record queue holds 32 records. A record is made for every job
whose fault is decided (section `Abort, fence and retry`_), every queue
error and every block error. Every record made in a cycle enters the queue
in the next cycle, so records never wait for each other. Records that enter
in the same cycle take the order job record, descriptor error, scrub error,
completion write error.
A record that finds the queue full is dropped, even if FAULT_POP removes the
head in the same cycle, and it is counted in FAULT_COUNT and sets
IRQ_STATUS.FAULT like a stored record. Of the records of one cycle that meet
fewer free places than their number, the first in that order are stored.
A FAULT_POP write to an empty queue has no effect, even if a record enters
the queue in the same cycle.

FAULT_REC0 to FAULT_REC4 show words 0 to 4 of the head record, and all
five read zero while the queue is empty. The words are listed below.

.. list-table:: Fault record
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 3:0
     - QUEUE
   * - 0
     - 4
     - HAS_JOB
   * - 0
     - 15:8
     - CAUSE
   * - 0
     - 19:16
     - UNIT (1 command, 2 load, 3 store, 4 scratchpad, 5 NTT, 6 vector,
       7 automorphism, 8 basis conversion, 9 integrity)
   * - 0
     - 23:20
     - STEP
   * - 0
     - 30:24
     - LIMB
   * - 1
     - 15:0
     - RING_INDEX
   * - 1
     - 19:16
     - ATTEMPTS (saturating at 15)
   * - 2
     - 31:0
     - JOB_TAG
   * - 3, 4
     - 63:0
     - DETAIL

Interrupt
=========

``irq_o`` is registered. It is high in cycle t+1 exactly when some bit of
IRQ_STATUS and the same bit of IRQ_ENABLE are both set in cycle t. A
hardware cause in cycle c sets its IRQ_STATUS bit at the clock edge that
ends cycle c, so the bit is set from cycle c+1 and ``irq_o`` rises in cycle
c+2 if the bit is enabled. An APB write takes effect at the clock edge that
ends its access phase, so ``irq_o`` follows a write of IRQ_STATUS or
IRQ_ENABLE two cycles after that access phase. The causes are listed below.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - Bit
     - Cycle c of the cause
   * - CPL[q]
     - the cycle in which the OKAY of queue q's completion record is taken,
       counted from its B handshake at the AXI port in section `Steps and
       progress`_, the same edge advancing CR_TAIL and DR_HEAD
   * - FAULT
     - the cycle in which a fault record enters the record queue or is
       dropped because the queue is full, one cycle before FAULT_COUNT and
       FAULT_REC0 to FAULT_REC4 show it
   * - QSTOP
     - the cycle in which a queue stop is signalled, the same edge setting
       Q_STATUS.STOPPED

Because a hardware set wins over a W1C clear at the same edge (section
`Global registers`_), a cause is never lost to a clear, and ``irq_o`` stays
high when the bit is enabled.

Ordering
========

The rules below fix the outcome wherever requests meet on one address or
resource.

.. list-table:: Ordering rules
   :header-rows: 1

   * - Where requests meet
     - Outcome
   * - two jobs writing one memory address
     - order free, except that the writes of a job with WAIT_PREV land after
       every write of the earlier jobs of its queue that did not retire with
       cause DRAIN_TIMEOUT; each job writes only inside its own window
   * - a LOAD, key stream or constant block of one job and a STORE of
       another on one address
     - order free, except that a job with WAIT_PREV reads the data written
       by the earlier jobs of its queue that did not retire with cause
       DRAIN_TIMEOUT
   * - a job's own LOAD extent, key material or constant block and its write
       window
     - not allowed; the descriptor fails validation (rules 14 and 17)
   * - a job's LOAD extent, key material, constant block or write window
       and a descriptor or completion ring
     - not checked by validation, and keeping them apart is left to
       software. Descriptor fetches and completion records are not checked
       against any job's extent or window, and they go on while a job reads
       or writes the same ring. A job's write to a descriptor between
       DR_HEAD and DR_TAIL is taken as software writing it. A write of a job
       to a completion entry of its own queue, for its own record or that of
       a later job, is replaced by the record, which follows the job's writes
       as stated below. Any other meeting of a job's data with a ring
       entry in use has no fixed order
   * - steps of one job with no declared dependency on one slot
     - order free, within the job's region only
   * - jobs on one scratchpad page
     - a page is given to no other job before its job has completed or its
       fault has been decided. No unit writes the page for the earlier job
       after that, and its late read data is discarded (row on reads of an
       aborted attempt), so a later owner reads back what its own steps
       wrote. A step that reads words that no earlier step of its attempt
       wrote gets unspecified data, also after a retry
   * - two STORE steps of one job with no declared dependency on one address
     - order free; a STORE chained on another writes each limb after the
       producer's limb, which finishes only at its last OKAY
   * - writes of an aborted attempt and of its retry on one address
     - the retry's bursts are presented only after every write of the
       aborted attempt has been acknowledged, so the retry's data lands last
   * - reads of an aborted attempt and the retry or a later owner of its
       region
     - read data still outstanding when the abort has taken effect is
       discarded, so none of it reaches the scratchpad once the retry has
       started or the region belongs to another job
   * - a job's writes and its completion record
     - the record is presented only after every write of the job has been
       acknowledged, so software that reads it finds the job's data in memory.
       A job that retires with cause DRAIN_TIMEOUT is the exception, and its
       old writes may land after the record
   * - an uncorrected error and the completion of its job
     - an error taken in or before the cycle in which the job would complete
       aborts it; every check of a limb passes before the limb finishes and
       every B is taken before the job completes, so no error of the attempt
       follows its completion
   * - STORE steps of several jobs
     - ready steps are served in rotation, one limb at a time; a step that
       waits for its producer delays no other step (section `Store steps`_)
   * - key streams or constant blocks of several steps
     - the key context serves one step at a time, the constant context its
       two consumers in rotating order (sections `Key material and the key
       ring`_ and `Constant blocks`_)
   * - DR_TAIL written while the queue runs
     - the new descriptors are eligible from the cycle after the access;
       no descriptor at or past the old tail is fetched before it
   * - software writing a descriptor between DR_HEAD and DR_TAIL
     - not allowed; the fetched contents are unspecified
   * - ring base or size written while the queue is enabled or holds jobs
     - refused with PSLVERR
   * - completion ring full
     - the queue stops retiring until CR_HEAD moves, other queues go on
   * - CR_HEAD written in the cycle the OKAY of a record is taken
     - both take effect at the same edge, CR_HEAD taking the written value
       and CR_TAIL advancing by one, and fullness in the next cycle is
       computed from the new values
   * - modulus or seed table written while a job uses the modulus
     - not allowed; results of that job are unspecified. The entries of other
       moduli may be written at any time and do not change running jobs
   * - QUEUE_FAILED cleared while a WAIT_PREV job waits
     - the bit is sampled when the job's predecessors have all retired
   * - scratchpad clients on one bank in one cycle
     - compute requests are granted first, whole, in rotating priority; a
       transfer beat takes its group when no granted compute request uses
       it; once a beat has lost seven cycles the side yields to the transfer
       client for a share of eight beats, holding back requests that fill
       the side or use that beat's group (section `Scratchpad clients`_)
   * - a scrub write-back and a client write of one word
     - the client's word is kept (section `Scratchpad regions`_)
   * - error events of several units in one cycle
     - all are taken; the one from the lowest unit number is the cause
       reported

Job lifecycle
=============

The ordering and replay rules of a job's life (entries, attempts, abort,
fence, retry, completion and retirement) were model-checked before the RTL
was written. They are stated with the models' results in the companion
document "Job Lifecycle Protocol", which is part of this specification.

Internal interfaces
===================

The structs named here are defined in ``vz_pkg``. Every interface is
synchronous to ``clk_i``. A pulse is valid for one cycle.

Dispatch and progress
---------------------

The command processor drives one ``step_cmd_t`` bus with a valid bit per
execution unit (load, store, NTT, vector, automorphism, basis conversion) and
takes a ready bit from each; a command moves when both are high, at most one
per cycle. The command carries the job entry, attempt, step index, queue, log
N, region base page and size in slots, the write window and the raw 16-word
step record. Each unit queues commands internally. The NTT, vector,
automorphism and basis conversion units each hold up to two commands in a
step queue of the same design, which is ready while an entry is free and
hands its oldest command to the unit's limb set-up. A queued command whose
entry is masked by ``abort_mask`` is dropped from the head without starting.

The store engine also drives ``store_room[j]``, one bit per entry, high
while entry j holds fewer than two STORE steps. The command processor picks a
STORE step of entry j only while the bit is high, so that a job's third
STORE never waits at the head of the command queue in front of other jobs'
steps. The store engine refuses a STORE of an entry without room.

A unit reports a step's start (``unit_prog_t.start``, once per step, when it
begins the step, which for the NTT unit is the first read of the step's first
limb and for the store engine the acceptance of the step into a record) and every limb finished (``unit_prog_t.limb``, in
increasing limb order, only after every check of the limb passed). A unit
that waits on a producer drives ``prog_query_t`` with the producer's job and
step and reads, in the same cycle, the number of producer limbs finished in
the current attempt on ``prog_count``. A step whose job is aborted is
dropped without start or limb reports.

Modulus lookups
---------------

A unit reads modulus entry ``index`` by a ``mod_rd_req_t`` pulse and gets
``mod_rd_rsp_t`` one cycle later, with ``ded`` set on an uncorrectable entry.
Lookups may be issued every cycle.

Scratchpad clients
------------------

Each side of the scratchpad (reads and writes) has an arbiter with two
kinds of clients. Compute clients present whole requests, and the transfer
client presents 16-word beats, each of which fills the 16 banks of one group
(bank bits 6:4) after the skew. The clients are listed below.

.. list-table:: Scratchpad clients
   :header-rows: 1

   * - Client
     - Read side
     - Write side
     - Grant
   * - NTT, VMU, AUT, BCU (compute clients 0 to 3)
     - request
     - request
     - ``rd_gnt``, ``wr_gnt``, one bit per request
   * - store engine
     - transfer beats
     - none
     - ``xfer_rd_gnt``, one bit per group
   * - load engine
     - none
     - transfer beats
     - ``xfer_wr_gnt``, one bit per group
   * - scrubber
     - forced or idle slot
     - write-back, last compute client
     - internal

A request is ``spad_rd_req_t`` or ``spad_wr_req_t`` with ``valid``, a
per-bank enable, a physical row per bank and, for writes, a data word per
bank. Rows and banks are computed with ``vz_skew_bank`` and ``vz_spad_row``
from the region-relative address. A transfer client enables the 16 banks of
every group it presents, with one row per group. Grants come in the same
cycle, combinationally from the requests. The valid of a request must not
depend on the grant. The valid and enables of a request, and the grant, are
therefore timed as one loop through three units, with the budgets of the
Physical Design Datasheet, section Grant Loop.

Arbitration runs in three steps in every cycle.

1. Compute requests are granted in rotating priority (least recently granted
   first). A request is granted whole when no granted request ranked above
   it shares a bank.
2. A transfer beat is granted when no granted compute request, the scrub
   write-back included, uses any bank of its group.
3. While the side is yielded, compute requests that fill every bank of the
   side are left out of step 1, and so is every other request that uses a
   group whose beat has lost seven cycles.

A side yields once a transfer beat on it has lost seven unblocked cycles in a
row. It stays yielded until the transfer client has taken eight beats on it
since the yield began, or has no beat presented, or four cycles have passed,
whichever comes first. The share is counted in beats because the beats
presented in one cycle often fall into fewer than eight groups. A request
that does not fill the side is held back only for a beat that has lost seven
cycles in its group, because a form that keeps using one group would
otherwise hold that group's beats, and behind them the engine's buffers, for
the length of its step. Every such beat is therefore granted in the first
yielded cycle. A yield that closed while beats were still presented is
followed by at least one unyielded cycle, and the side yields again after
that only for a beat that has lost seven cycles in a row, so no request is
held back for more than four unblocked cycles in a row. A request fills its
side when it enables all 128 banks. The AUT, the one- and two-operand VMU
reads, the one-operand VMU writes, the row reads of the key inner product
and multiply-accumulate from slots present such requests. The yield
constants are ``SpadYieldAfter`` (7), ``SpadYieldBeats`` (8) and
``SpadYieldTurns`` (4) in ``vz_pkg``.

A forced scrub slot blocks the read side for one cycle, and the clear sweep
blocks both sides. Blocked cycles count neither as lost cycles nor as yielded
cycles. The scratchpad drives ``xfer_rd_block`` high in every blocked cycle of
the read side, so that the store engine counts the waits of its beats as the
scratchpad does. A compute client keeps an ungranted request presented or replaces
it, and a request held valid is granted within NumClients+2 cycles that are
neither blocked nor cycles in which it is held back for a transfer. A
transfer client keeps a beat presented until it is granted.

The transfer clients share the yielded beats among their streams in
rotation, and within a group each presents its longest-waiting beat first,
so the beat that aged a group is the one that takes it. The store engine's
read client holds one beat per group and, when that beat is granted, refills
the group with the port offer that has waited longest in it. Offers made in
the same cycle are taken in rotating port order. The load engine's write
client holds two beats per group, presents the older one, and fills every
group with room from the beat that has waited longest in the four skid
buffers. Waits are counted in cycles up to 63, and ports whose beats tie are
visited in an order that rotates every cycle. The port visited first changes
every cycle, and the order of the ports after it is left to the design. A
port gives at most two beats in a cycle, so a group whose longest-waiting beat
sits on a port that already gives two takes none in that cycle. The beats of
a limb therefore land in any order. The store engine reads the beats of its
two open bursts per port in any order and sends W beats in burst order.

Beside the NTT both transfer clients move 64 words per cycle. The longest wait
of a transfer beat, from the cycle it is first presented to its grant and not
counting blocked cycles, is listed below. Beside any mix of compute forms a
beat loses at most SpadYieldAfter (7) cycles before its group is aged. The
next unblocked cycle is yielded unless it is the one unyielded cycle after a
yield that closed, and a yielded cycle grants every aged beat, so the wait is
at most 7 + 1 = 8 cycles. The scratchpad asserts this bound on both sides.
Beside the NTT alone no beat loses seven cycles, so the NTT is never held back
for a transfer.

.. list-table:: Longest wait of a transfer beat
   :header-rows: 1

   * - Beside
     - Store read beat
     - Load write beat
   * - NTT
     - 2 cycles at an even log N, 4 at an odd log N
     - 2 cycles at an even log N, 4 at an odd log N
   * - full-side form (AUT, VMU)
     - 7 cycles
     - 7 cycles
   * - any mix of compute forms
     - 8 cycles
     - 8 cycles

A full-side form beside a waiting transfer keeps at least seven of every
eleven unblocked cycles. When the transfer client presents all eight groups at
the yield it takes them in one cycle, so the form keeps seven cycles in eight.
Each transfer client moves at least 128 words every eleven cycles beside any
compute form. Only when requests that do not fill the side keep beats waiting
through a yield can the form lose more, and it still keeps at least one
unblocked cycle in five.

The smallest watchdog budget of a job whose transfers run beside full-side
forms follows from the counting rule. Cycles in which a beat of the job waits
for the scratchpad do not count, so the count covers the cycles in which beats
of the job are granted, at most one per beat, and the cycles in which none of
its beats has reached the engine's buffers. A limb finishes only when the
words its engine moves ahead of the limb's last beat have also passed. The
store engine holds at most two 1 KiB bursts open per port, so a STORE limb of
N words needs at most (N + 2,048)/16 counted cycles of scratchpad access. The
load engine spreads its grants over every burst it has in flight, and the
memory may return those bursts in any order, so the first limb of a LOAD can
finish only after every word in flight has landed. A LOAD step of k limbs
holds at most k(N + 16) words in flight (each limb with its 16-word trailer),
and its 64 trackers per port hold at most 65,536 words, one limb at 2^16. The
budget is listed below, where L is the longest memory latency (AR to the last
R beat of a burst, or the last W beat to B) and k is the number of limbs of
the job's largest LOAD step. The default budget of a job beside full-side
forms is the larger row, which also covers the read side alone.

.. list-table:: Smallest watchdog budget beside full-side forms
   :header-rows: 1

   * - Full side
     - Budget in cycles
     - At L = 200
   * - read side (two-operand VMU forms)
     - (N + 2,048)/16 + L + 256
     - 840 at 2^12, 4,680 at 2^16
   * - both sides (AUT, one-operand VMU forms, multiply-accumulate from slots)
     - max(N + 2,048, min(k(N + 16), 65,536))/16 + L + 256
     - 1,484 at 2^12 with k = 4, 4,680 at 2^16

Other jobs whose transfers share the yielded beats add nothing to the count,
because a beat of the job waits in a group or in the engine's buffers while
theirs are granted. Other jobs' ready STORE steps add nothing either, because
a STORE step that waits for its turn is left out of the count while the store
engine moves their data. The budget therefore does not grow with the number
of jobs storing at once.

Compute read data returns in ``spad_rd_rsp_t`` exactly ``SpadRdLatency`` (3)
cycles after the grant, per bank, with ``poison`` set on a double error.
Transfer read data returns the same way for every granted group, with
``valid`` set when any group was granted. A read granted at least
``SpadWrToRd`` (2) cycles after the grant of a write to the same word
returns the written data. Data on banks that a client was not granted is
unspecified, and poison is set only on banks it was granted.

Job state
---------

Each unit drives ``busy[j]`` while it holds any work of entry j: queued or
running steps and, for the load and store engines, AXI transactions of any
attempt. The integrity unit drives ``abort_mask[j]`` from the first
uncorrected error of the entry's attempt until the entry restarts, or, when
its fault is decided, until no unit is busy with it. A quarantined entry
therefore keeps its mask until its last transaction has completed. Units stop
starting work of a masked entry within the abort bound, drop its queued
commands and release ``busy[j]`` when it has left their pipelines.

The load and store engines each drive ``xfer_refused[j]``, set while a
transfer beat of entry j waits for the scratchpad within the scratchpad's
bound. Each engine counts the wait of every group of its client as the
scratchpad counts it: the cycles in which the beat that the group presents
was refused and the side was not blocked, from the cycle the beat was first
presented up to and including the present cycle. A group is late in a cycle
in which this count exceeds 8 (SpadYieldAfter + 1, the longest wait of a
transfer beat beside any mix of compute forms). The write side is blocked
only by the clear sweep, which ends before any job is admitted, so the load
engine counts every refused cycle. The store engine leaves out the cycles in
which ``xfer_rd_block`` is high. A beat presented in a late group and the
beats held behind it do not set the bit, as listed below.

.. list-table:: Transfer beats waiting for the scratchpad
   :header-rows: 1

   * - Engine
     - ``xfer_refused[j]`` is set in the cycle after
   * - load
     - a group head of the write client held a beat of entry j (a LOAD limb
       of the entry's context, or key material of the entry), its group was
       not granted and was not late, or a skid buffer held such a beat for a
       group that was not late
   * - store
     - a group of the read client presented a beat of a burst of entry j,
       was not granted and was not late, or a port offered a beat of entry j
       to a group that took another port's beat or none and was not late

A scratchpad that meets its bound never makes a group late, so the bit and
the budgets of section `Scratchpad clients`_ are the same as without the
count. A group that is refused for longer, for example behind an arbiter
that never grants it, stops exempting every beat in it and every beat
buffered for it, and the jobs whose beats wait only there count again. A
group without a presented beat is never late. The integrity unit takes the OR
of the two vectors and does not count a cycle in which it is set against the
watchdog of entry j. The vector is registered in the engines, so it follows
the wait by one cycle, which shifts the cycles left out of the count but not
their number.

The store engine also drives ``turn_wait[j]``. It is set two cycles after a
cycle in which a STORE step of entry j had its next limb ready and waited for
its turn while the engine moved another job's data, as section `Abort, fence
and retry`_ defines it. Completion record beats are not taken as another
job's data. The integrity unit does not count a cycle in which
``turn_wait[j]`` is set against the watchdog of entry j.

The command processor pulses ``job_start_t`` when an attempt starts (entry,
attempt, queue, ring index, tag, watchdog budget), drives ``job_active[j]``
while a step of the entry has started and not finished, or while every step
has finished and the store engine's ``busy[j]`` is high, and pulses
``job_progress[j]`` on every limb finished. When every step has finished and
the store engine's ``busy[j]`` is low, it sends ``close_req_t``; the integrity
unit answers ``close_rsp_t`` in the next cycle, with ``ok`` only if no
uncorrected error of that attempt was taken on or before the request cycle.
The integrity unit pulses ``retry_t`` to restart an aborted entry from step 0
with the next attempt number, or ``job_fault_t`` to decide its fault, and
does either only once no unit is busy with the entry. The one exception is
``job_fault_t`` with ``quarantine``, which is pulsed when the drain timeout
expires. The job's region is freed and its fault record pushed on
``job_fault_t``. An entry is reused only when it has retired and no unit is
busy with it.

Errors
------

Each unit drives one ``err_event_t`` port and reports only the first error of
each job attempt; errors without a job clear ``has_job``. Only the command
processor and the scratchpad raise errors without a job. The command
processor drives two ports, one for descriptor errors (DESC_CHECKSUM,
DESC_READ) and one for completion write errors (CPL_WRITE), because the two
can occur in the same cycle. The scratchpad's port carries its scrub double
errors. Events whose
attempt is not the entry's current attempt are dropped by the integrity unit.
A unit whose modulus lookup returns ``ded`` raises MOD_DED for the job of
that limb, with the modulus index in DETAIL bits 5:0. The DETAIL of load
and store events is listed below. Addresses in card memory are byte
addresses. The region word address is relative to the job's region and is
the first word of the granule that failed the check, so with GRANULE 0 it is
the first word of the limb. EXOKAY on B or R is taken as SLVERR. The DETAIL
of the other units' events is listed in section `Detected errors`_.

.. list-table:: DETAIL of load and store events
   :header-rows: 1

   * - Unit
     - Cause
     - DETAIL
   * - 2 load
     - READ_SLVERR, READ_DECERR
     - address of the read beat with the error response
   * - 2 load
     - LOAD_EXTENT
     - address of the burst, given in full, so a burst at or past 2^48
       reports bit 48 and above
   * - 2 load, 3 store
     - REGION
     - region word address of the granule, given in full as
       (REG_BASE + index) * 256 without truncation
   * - 2 load
     - LOAD_CHECKSUM
     - computed checksum in bits 63:32, trailer CHECKSUM in bits 31:0
   * - 2 load
     - TRAILER
     - expected LOG_N and MOD_INDEX in bits 63:32 and trailer word 1 in bits
       31:0, both in the layout of trailer word 1
   * - 2 load
     - LOAD_RANGE
     - q of the limb
   * - 2 load, 3 store
     - MOD_DED
     - modulus index in bits 5:0
   * - 3 store
     - WINDOW, WRITE_SLVERR, WRITE_DECERR
     - address of the burst
   * - 3 store
     - SPAD_DED
     - address of the W beat sent with WSTRB zero

The attempt number carried by commands and events is a per-entry counter
that advances at every attempt start, the first attempt of a new owner
included, so no filter or event of an entry's previous owner ever matches
its current attempt. ATTEMPTS in the completion and fault records counts the
attempts of the job itself.
The store engine releases ``busy[j]`` only after any B error of the entry has
been reported. Correctable ECC errors are counted through ``ecc_corr`` (the
number corrected in the cycle, per source).

Descriptor and completion traffic
---------------------------------

The command processor requests a descriptor fetch with ``desc_req_t``
(fetch slot 0 to 3 and address) under valid and ready. The load engine
returns the 16 beats on ``desc_beat_t`` in order, with ``err`` set on a beat
that had an error response, and the command processor takes every beat
without backpressure. Completion records go to the store engine as
``cpl_req_t`` under valid and ready, at most one outstanding per queue, and
its B response comes back as ``cpl_rsp_t`` with ``ok`` for OKAY.

Key stream and constant traffic
-------------------------------

The vector unit starts a key stream with ``key_req_t`` under valid and
ready; ready is high while the key context is free. ``key_stat_t`` is valid
while the stream of that job and attempt is open, with ``landed`` counting
bursts written into the ring in order and ``checked`` counting key limbs
whose checks passed. The vector unit drives ``key_rel_t.released``, a count
that is zero when the request is taken and never exceeds ``landed``. The
stream closes when ``released`` reaches the step's burst count and
``checked`` the step's limb count, or when the job is aborted, and the load
engine then drops ``valid``. Ready rises again once the reads of the stream
have completed, so a retried attempt waits for the reads of the aborted
one.

Each constant consumer (index 0 the vector unit, 1 the basis conversion
unit) sends ``const_req_t`` under valid and ready, with the burst count of
the padded block. Beats come back on that consumer's ``const_beat_t`` with
the beat index within the block, at most one per cycle and without
backpressure, followed by one ``done`` pulse once the trailer passed. An
error of the block is reported by the load engine for the job, and no
``done`` follows. A beat whose read returned an error response is not
delivered. Key and constant events carry the entry and attempt, and a unit
ignores beats and counts of any other attempt. Errors of a key stream or a
constant block are load events (unit 2) whose STEP is the consuming step and
whose LIMB is the key limb, or 0 for a constant block.

Every read port has 64 trackers, one per AXI ID. The LOAD streams and the
key stream leave two trackers of every port free, which only descriptor
fetches and constant bursts may take, so neither ever waits for a port that
the other streams have filled. The address pipeline chooses a stream and a
port together and only where the port will take the burst, counting the
bursts already in the pipeline, so a stream that is held by its window, its
trackers or a busy AR channel never keeps the pipeline from issuing another
stream's burst in the same cycle. Data bursts of limbs, keys and constants
rotate over the ports apart from trailers and descriptor bursts.

Seed writes
-----------

SEED_DATA writes reach the NTT unit as ``seed_wr_t`` pulses, and the NTT
unit writes the table one cycle after the pulse. The NTT unit
reports a seed-table double error with ``seed_ded_t``, and the command
processor clears VALID of that modulus.
