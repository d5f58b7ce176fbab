Registers
---------

The hub decodes a 16-bit APB4 space with 32-bit registers. Every register is at a multiple of 4. The hub's own registers are read-only except the error status, and each core has a counter bank with writable counters and control registers. The hub samples the address and builds its answer during the setup phase, so a transfer to a hub register completes in its first access cycle with no wait state. A transfer to a counter bank takes one wait state, because the hub forwards it to the bank of that core and returns the bank's answer of the next cycle. PPROT is accepted and ignored.

A write changes only the byte lanes whose PSTRB bit is 1, and the other lanes keep their value. A write with every PSTRB bit clear changes nothing, and it completes with the same wait states and PSLVERR as any other write to that offset. Bits that a register does not implement are ignored whatever their strobe.

.. list-table:: Register map
   :header-rows: 1
   :widths: 18 22 10 50

   * - Offset
     - Name
     - Access
     - Reset value
   * - 0x0000
     - ``ID``
     - RO
     - 0x5A54_0102
   * - 0x0004
     - ``CONFIG``
     - RO
     - the build parameters
   * - 0x0008
     - ``BCAST_STATUS``
     - RO
     - 0x0000_0000
   * - 0x000C
     - ``ERROR_STATUS``
     - W1C
     - 0x0000_0000
   * - 0x0100 + 4 x c
     - ``CORE_STATUS[c]``, c < CORES
     - RO
     - follows the core
   * - 0x1000 + 0x100 x c
     - counter bank of core c, c < CORES
     - see `Counter banks`_
     - see `Counter banks`_

Identification
~~~~~~~~~~~~~~

``ID`` holds a constant that tells you the block is present, and its version. Minor version 1 is
the first to translate 64 KiB pages (Svnapot), and minor version 2 the first to update A and D in
hardware (Svadu), so software can read it to tell whether the block handles NAPOT PTEs and whether
it may set menvcfg.ADUE.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Value
   * - 31:16
     - ``PART``
     - 0x5A54
   * - 15:8
     - ``MAJOR``
     - 1
   * - 7:0
     - ``MINOR``
     - 2

``CONFIG`` reports the parameters the cluster was built with. Unused bits read 0.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Value
   * - 3:0
     - ``CORES``
     - number of cores, 1 to 8
   * - 15:8
     - ``DTLB_ENTRIES``
     - L1 DTLB entries, 16 to 64
   * - 19:16
     - ``WALK_CTX``
     - walker contexts, 2 to 8
   * - 29:24
     - ``SQ_DEPTH``
     - sleep queue depth, 4 to 32

Broadcast status
~~~~~~~~~~~~~~~~

``BCAST_STATUS`` shows the broadcast the hub is serving and the requests waiting behind it. The hub serves one broadcast at a time, and the order in which it starts them is the global order of shootdowns.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``BUSY``
     - a broadcast is in service
   * - 1
     - ``ORPHAN``
     - the issuer of the broadcast in service was reset after it was accepted, so its sync done will not be sent.
       When ``BUSY`` is 0 it describes the broadcast served last, as ``ISSUER`` does, until the next one
       starts (0 after reset).
   * - 6:4
     - ``ISSUER``
     - core whose broadcast is in service, or was served last when ``BUSY`` is 0 (0 after reset)
   * - 23:16
     - ``QUEUED``
     - one bit per core with a broadcast accepted and not yet in service

Error status
~~~~~~~~~~~~

``ERROR_STATUS`` has one sticky ``DISCARD`` bit per core in bits CORES-1:0. The bit is set when that core's AXI guard reports that it discarded an R or B beat of a read or an atomic issued before a slice reset. You clear a bit by writing 1 to it, and the same write sends a clear pulse to the guard of that core. Writing 0 leaves a bit unchanged, and the write only takes effect when PSTRB[0] is 1. A discard reported in the cycle in which the write completes, or in the next cycle, is cleared by that write. Bits above CORES-1 read 0 and ignore writes.

Per-core status
~~~~~~~~~~~~~~~

``CORE_STATUS[c]`` shows what the hub knows of core c. An offset for a core at or above CORES answers PSLVERR. The queue fields read 0 while the core is ASLEEP_OFF, because its queue is discarded then.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``STATE``
     - power state: 0 AWAKE, 1 DRAINING, 2 ASLEEP_RET, 3 ASLEEP_OFF, 4 REPLAY
   * - 4
     - ``IDLE``
     - the slice reports idle (see `Slice status`_), and the core's AXI guard holds no AW or W
       beat and waits for no R or B of an atomic, an atomic sent before a slice reset included.
       A drain waits for both, so the power agent never refuses sleep for a busy slice or an
       outstanding atomic while ``IDLE`` reads 1. It reads 0 while the slice's outputs are
       clamped.
   * - 5
     - ``QUEUED``
     - the core has a broadcast accepted and not yet in service
   * - 6
     - ``ACK_PENDING``
     - a fence was delivered to the core and its acknowledgment has not arrived
   * - 13:8
     - ``SQ_COUNT``
     - fences held in the core's sleep queue, 0 to ``SQ_DEPTH``
   * - 16
     - ``MARKER``
     - the sleep queue overflowed and holds the flush-all marker, which is cleared when it is
       replayed or when the core wakes from OFF
   * - 31:24
     - ``OVERFLOWS``
     - sleep queue overflows of the core since ``rst_n``, saturating at 255

Counter banks
~~~~~~~~~~~~~

Each core has a bank of 48-bit event counters and the settings of its prefetcher. The banks are in
the always-on region, so they keep their values while the core sleeps, and only ``rst_n`` resets
them. The table gives offsets within the bank of core c, which starts at 0x1000 + 0x100 x c.

.. list-table:: Counter bank map
   :header-rows: 1
   :widths: 16 26 10 48

   * - Offset
     - Name
     - Access
     - Reset value
   * - 0x00 + 8 x n
     - ``COUNTER_LO[n]``, n < 16
     - RW
     - 0x0000_0000
   * - 0x04 + 8 x n
     - ``COUNTER_HI[n]``, n < 16
     - RW
     - 0x0000_0000
   * - 0x80
     - ``CTRL``
     - RW
     - 0x0000_0101
   * - 0x84
     - ``PREF_THRESHOLD``
     - RW
     - 0x0007_C040
   * - 0x88
     - ``PREF_INTERVAL``
     - RW
     - 0x0000_0400
   * - 0x8C
     - ``PREF_STATUS``
     - RO
     - 0x0000_0000

``COUNTER_LO[n]`` holds bits 31:0 of counter n and ``COUNTER_HI[n]`` holds bits 47:32 in its bits
15:0, with bits 31:16 reading 0. To read a counter without tearing, you read ``COUNTER_LO[n]`` and
then ``COUNTER_HI[n]``. The read of ``COUNTER_LO[n]`` copies bits 47:32 of that counter, as they
were in the same cycle, into a holding register. A read of ``COUNTER_HI[n]`` returns the holding
register when the last read of a ``COUNTER_LO`` register was of counter n, and the counter's own
bits 47:32 otherwise. A clear or a write of any ``COUNTER_LO`` register empties the holding
register. A counter wraps to 0 after 2\ :sup:`48` - 1.

A pair read across a carry therefore returns the value the counter had when ``COUNTER_LO[n]`` was
read. For example, a counter at 0x0007_FFFF_FFFE whose lower half is read and which then counts
four events reads 0x0000_0007 in ``COUNTER_HI[n]``, and a new pair reads 0x0008_0000_0002.

You can write every counter, to preload or clear it. To load all 48 bits, you write
``COUNTER_HI[n]`` and then ``COUNTER_LO[n]``. The write of ``COUNTER_HI[n]`` does not change the
counter. Its bits 15:0 are held in a pending register of the bank, and the write of
``COUNTER_LO[n]`` loads the counter with the pending bits 47:32 and its own bits 31:0 in one cycle,
so a carry out of the lower half between the two writes is not lost. An event in the cycle of that
write counts on top of the written value. The rules for the pending register are these:

- A write of ``COUNTER_LO[n]`` with no pending value for counter n keeps the counter's bits 47:32.
- A write of ``COUNTER_LO[n]`` that takes the pending value empties the pending register.
- A lane of ``COUNTER_LO[n]`` whose PSTRB bit is 0 keeps the counter's bits of that lane.
- A lane of ``COUNTER_HI[n]`` whose PSTRB bit is 0 keeps the pending value's bits when it holds
  counter n, and takes the counter's own bits otherwise.
- A write of ``COUNTER_HI`` of another counter replaces the pending value, and a write of
  ``COUNTER_LO`` of another counter leaves it pending.
- A clear empties the pending register. A read never returns the pending value.

.. list-table:: Counters
   :header-rows: 1
   :widths: 8 24 68

   * - n
     - Counter
     - Counts
   * - 0
     - ``DEMAND_WALKS``
     - walks accepted by the walker as demand walks
   * - 1
     - ``PREFETCH_WALKS``
     - walks accepted by the walker as prefetch walks
   * - 2
     - ``DEMAND_READS``
     - AR handshakes of demand walks
   * - 3
     - ``PREFETCH_READS``
     - AR handshakes of prefetch walks
   * - 4 to 7
     - ``LEVEL0_CYCLES`` to ``LEVEL3_CYCLES``
     - cycles at prefetch throttle level n - 4, as the slice reports it
   * - 8
     - ``SQ_OVERFLOWS``
     - appends to the core's full sleep queue that collapsed it to the flush-all marker
   * - 9
     - ``DTLB_MISSES``
     - DTLB miss-queue entries opened
   * - 10
     - ``ITLB_MISSES``
     - ITLB miss-queue entries opened for fetches, next-page hints excluded
   * - 11
     - ``L2_MISSES``
     - L2 TLB demand misses that took an MSHR, next-page hints excluded
   * - 12
     - ``FENCES``
     - fences executed by the slice, local and delivered
   * - 13
     - ``WALKS_KILLED``
     - fence starts that killed at least one walk, the flush-all of a wake among them. The release of
       prefetch walks by a drain is not counted.
   * - 14
     - ``ATOMICS``
     - AtomicCompare transactions that the walker sent to set A or D in a PTE
   * - 15
     - ``ATOMIC_MISMATCHES``
     - AtomicCompare transactions whose old value differed from the compare value, so that the
       walker read the PTE again. Every mismatch counts, also when two atomics end with a
       mismatch in the same cycle.

Reads per walk of either class are ``DEMAND_READS`` / ``DEMAND_WALKS`` and ``PREFETCH_READS`` /
``PREFETCH_WALKS``. A slice event is counted two cycles after the slice raises it, because it is
registered in the slice and again in the always-on region. While a slice is in reset or clamped
its events read 0, so it counts nothing except cycles at level 0, which you can use as the time the
prefetcher was off. A read or an atomic counts when the walker hands its AR or AW to the AXI guard,
so one handed over in either of the two cycles before the clamp rises is not counted, although the
guard still issues it (an atomic only when it is whole, see `AXI atomics`_). A prefetch walk that
a demand miss promotes after it started stays counted as a prefetch walk.

An atomic is not a read, so it counts in ``ATOMICS`` and not in the read counters, and the read of
a PTE again after a mismatch counts as a read of its walk. A prefetch walk sends atomics only once a
demand miss has promoted it. ``ATOMIC_MISMATCHES`` / ``ATOMICS`` is the share of updates that met
another writer of the PTE. A walk that the L2 sends again for kept waiters counts in
``DEMAND_WALKS`` as a walk of its own, but not in ``L2_MISSES``, because its waiters already took
their MSHR.

An ITLB next-page hint is walked as a demand walk, so its walk and reads count in
``DEMAND_WALKS`` and ``DEMAND_READS`` but it counts in neither ``ITLB_MISSES`` nor ``L2_MISSES``.
A fetch that misses on the hinted page after the hint's request has left for the L2 merges into
the hint. It counts in ``ITLB_MISSES`` only, and the prefetcher does not see it.

.. list-table:: CTRL
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``COUNT_ENABLE``
     - 1: the counters count (reset 1)
   * - 1
     - ``CLEAR``
     - write 1 to set every counter of the bank to 0; reads 0
   * - 8
     - ``PREF_ENABLE``
     - 1: the core's prefetcher runs (reset 1)

A write to ``CTRL`` applies to events from the cycle after the bank takes it. Events of the cycle in
which a clear is taken are lost.

.. list-table:: PREF_THRESHOLD
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``ACCURACY_LOW``
     - the level drops when the interval's accuracy is below ACCURACY_LOW / 256 (reset 64)
   * - 15:8
     - ``ACCURACY_HIGH``
     - the level may rise when the accuracy is at least ACCURACY_HIGH / 256 (reset 192)
   * - 23:16
     - ``READS_HIGH``
     - a cycle counts as busy when the walker has at least this many reads outstanding (reset 7)

.. list-table:: PREF_INTERVAL and PREF_STATUS
   :header-rows: 1
   :widths: 25 20 55

   * - Register and bits
     - Field
     - Meaning
   * - ``PREF_INTERVAL`` 15:0
     - ``INTERVAL``
     - cycles in one throttle interval, 0 acting as 1 (reset 1024)
   * - ``PREF_STATUS`` 1:0
     - ``LEVEL``
     - throttle level the slice reported in the previous cycle

Unused bits read 0 and ignore writes. The prefetcher settings reach the slice two cycles after the bank takes the write, and how they are
used is described in `Prefetcher`_.

Errors and wait states
~~~~~~~~~~~~~~~~~~~~~~

The hub answers PSLVERR, and the transfer changes nothing, in these cases:

- the offset is not in the register map, which includes offsets that are not a multiple of 4,
- the offset is in the counter bank of a core at or above CORES,
- the offset is ``CORE_STATUS[c]`` with c at or above CORES,
- the offset is in a counter bank but not in its map, which includes offsets that are not a
  multiple of 4,
- the transfer writes a read-only register.

PRDATA reads 0 on an error and on every write. A counter bank answers an error with the same wait state as any other bank access, and the hub answers the bank of a missing core with none. The hub's reset is ``rst_n`` after a two-flop synchronizer, so it asserts with ``rst_n`` and ends on the second rising edge of the clock after ``rst_n`` rises. PREADY is low while the hub is in reset, so no transfer completes then, and a transfer in flight when ``rst_n`` asserts does not complete before the reset ends. If you hold such a transfer (PSEL, PENABLE and the other signals kept stable), it completes as if its setup phase were the first cycle after the reset ends, so PREADY is first high in the second cycle after the reset ends for a hub register and in the third for a counter bank, and a write takes effect on the registers as they are after the reset. A transfer whose setup phase falls while the hub is still in reset, such as one started in the first cycle after ``rst_n`` rises, is answered in the same way. Every other transfer completes with no wait state to a hub register and one to a counter bank.
