Registers
---------

The hub decodes a 16-bit APB4 space with 32-bit registers. Every register is at a multiple of 4, and every register except the error status is read-only. The hub samples the address and builds its answer during the setup phase, so a transfer completes in its first access cycle with no wait state. PPROT is accepted and ignored.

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
     - 0x5A54_0100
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
     - counter bank of core c, c < 8
     - reserved
     - every access answers PSLVERR

Identification
~~~~~~~~~~~~~~

``ID`` holds a constant that tells you the block is present, and its version.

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
     - 0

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
     - the issuer of the broadcast in service was reset after it was accepted, so its sync done will not be sent
   * - 6:4
     - ``ISSUER``
     - core whose broadcast is in service, or was served last when ``BUSY`` is 0 (0 after reset)
   * - 23:16
     - ``QUEUED``
     - one bit per core with a broadcast accepted and not yet in service

Error status
~~~~~~~~~~~~

``ERROR_STATUS`` has one sticky ``DISCARD`` bit per core in bits CORES-1:0. The bit is set when that core's AXI guard reports that it discarded read data of a walk issued before a slice reset. You clear a bit by writing 1 to it, and the same write sends a clear pulse to the guard of that core. Writing 0 leaves a bit unchanged, and the write only takes effect when PSTRB[0] is 1. A discard reported in the cycle in which the write completes, or in the next cycle, is cleared by that write. Bits above CORES-1 read 0 and ignore writes.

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
     - the slice reports idle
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

Errors and wait states
~~~~~~~~~~~~~~~~~~~~~~

The hub answers PSLVERR, and the transfer changes nothing, in these cases:

- the offset is not in the register map, which includes offsets that are not a multiple of 4,
- the offset is in a reserved counter bank (0x1000 to 0x17FF),
- the offset is ``CORE_STATUS[c]`` with c at or above CORES,
- the transfer writes a read-only register.

PRDATA reads 0 on an error and on every write. PREADY is low while the hub is in reset, so no transfer completes then. When the hub leaves reset in the middle of a transfer, that transfer completes with one wait state, and every other transfer completes with none.
