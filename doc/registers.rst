Register map
============

The hypervisor reaches the block through its APB4 register port (16-bit
addresses, 32-bit data). Every register is one 32-bit word at an offset that
is a multiple of four. Address bits 1 and 0 are ignored. A write always
replaces the whole word, so PSTRB and PPROT are not used. Reserved bits read
as zero and are ignored on writes.

Every access takes at least two wait states: PREADY rises in the third cycle
of the access phase. After the sweep, every access completes after exactly
two wait states, refused ones included, except a table access that reaches
the table and a ``SNAP`` read, which take longer (see `Wait states`_). An
access to an offset that holds no register, or a write that breaks a rule,
completes with PSLVERR, changes nothing and is logged as an ``ErrRegister``
event (see `Refused accesses`_). The C header
``sw/rl_llc_regs.h`` gives every offset below, and a mask and a shift for
every field.

Summary
-------

.. list-table:: Registers
   :header-rows: 1
   :widths: 12 18 8 14 48

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0000
     - ``ID``
     - RO
     - 0x524C0100
     - identification and register map version
   * - 0x0004
     - ``CFG_SETS``
     - RO
     - build
     - LLC and filter sets
   * - 0x0008
     - ``CFG_WAYS``
     - RO
     - build
     - ways, sets per block, ways per column
   * - 0x000C
     - ``CFG_DOMAINS``
     - RO
     - build
     - domains, resident slots, cores, trackers
   * - 0x0010
     - ``CFG_WINDOW``
     - RO
     - build
     - migration slots of an LLC and a filter window
   * - 0x0014
     - ``CFG_BUFFERS``
     - RO
     - build
     - eviction buffer, back-invalidation entries, command queue depth
   * - 0x0020
     - ``STATUS``
     - RO
     - 0
     - initialization, migration engine and command queue state
   * - 0x0024
     - ``HOLD``
     - RO
     - 0
     - hold time of the last migration window
   * - 0x0030
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt status
   * - 0x0034
     - ``IRQ_ENABLE``
     - RW
     - 0
     - interrupt enable
   * - 0x0040
     - ``TBL_INDEX``
     - RW
     - 0
     - table, slot, chunk and column of a table access; a write starts a read
   * - 0x0044
     - ``TBL_DATA``
     - RW
     - 0
     - data of a table access; a write starts a write
   * - 0x0050
     - ``CMD_CTRL``
     - RW
     - 0
     - command kind, array, domain and owner fields; a write pushes the command
   * - 0x0054
     - ``CMD_SRC``
     - RW
     - 0
     - source block and logical chunk of the next command
   * - 0x0058
     - ``CMD_DST``
     - RW
     - 0
     - destination block of the next command
   * - 0x005C
     - ``CMD_STATUS``
     - RO
     - 0
     - queue and result counts, next command tag
   * - 0x0060
     - ``CMD_RESULT``
     - RO
     - 0
     - oldest command result; a read removes it
   * - 0x0070
     - ``PROF_CTRL``
     - RW
     - 0
     - profiling enable
   * - 0x0074
     - ``PROF_INTERVAL``
     - RW
     - 0x00100000
     - profiling interval in cycles
   * - 0x0078
     - ``PROF_STATUS``
     - RO
     - 0
     - number of intervals ended
   * - 0x0080
     - ``ERR_MASK``
     - RW
     - 0x000007FF
     - error kinds that raise the error interrupt
   * - 0x0100 + 0x10 k
     - ``ERR_COUNT[k]``
     - RW
     - 0
     - events of error kind k; a write clears the count and the log
   * - 0x0104 + 0x10 k
     - ``ERR_INFO[k]``
     - RO
     - 0
     - domain, set and way of the first event of kind k
   * - 0x0108 + 0x10 k
     - ``ERR_ADDR_LO[k]``
     - RO
     - 0
     - line address bits 31 to 0 of the first event of kind k
   * - 0x010C + 0x10 k
     - ``ERR_ADDR_HI[k]``
     - RO
     - 0
     - line address bits 41 to 32 of the first event of kind k
   * - 0x0400 + 4 d
     - ``BUDGET[d]``
     - RW
     - 0
     - resize budget of domain d
   * - 0x0600 + 4 d
     - ``RESERVE[d]``
     - RW
     - 0
     - tracker reservation of domain d
   * - 0x1000 + 0x40 d + 4 c
     - ``SNAP[d][c]``
     - RO
     - 0
     - snapshot counter c of domain d

The error kind k runs from 0 to 10 and the counter c from 0 to 9. The domain d
runs from 0 to one less than the build's domain count (63 in the large build,
15 in the small build).

Identification and build
------------------------

``ID`` reads 0x524C0100: bits 31 to 16 hold 0x524C, bits 15 to 8 the major
and bits 7 to 0 the minor version of this register map. The ``CFG_*``
registers give the sizes of the build, so that one driver can serve both.

.. list-table:: Build registers
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Large
     - Small
   * - ``CFG_SETS``
     - 15:0
     - ``LLC_SETS``
     - 2048
     - 512
   * -
     - 31:16
     - ``SF_SETS``
     - 2048
     - 1024
   * - ``CFG_WAYS``
     - 7:0
     - ``LLC_WAYS``
     - 16
     - 16
   * -
     - 15:8
     - ``SF_WAYS``
     - 16
     - 16
   * -
     - 23:16
     - ``BLOCK_SETS``
     - 16
     - 16
   * -
     - 31:24
     - ``COLUMN_WAYS``
     - 4
     - 4
   * - ``CFG_DOMAINS``
     - 7:0
     - ``DOMAINS``
     - 64
     - 16
   * -
     - 15:8
     - ``SLOTS``
     - 16
     - 8
   * -
     - 23:16
     - ``CORES``
     - 32
     - 8
   * -
     - 31:24
     - ``TRACKERS``
     - 48
     - 48
   * - ``CFG_WINDOW``
     - 15:0
     - ``LLC_SLOTS``
     - 162
     - 162
   * -
     - 31:16
     - ``SF_SLOTS``
     - 66
     - 66
   * - ``CFG_BUFFERS``
     - 7:0
     - ``EVICT_ENTRIES``
     - 64
     - 64
   * -
     - 15:8
     - ``BINV_SHARED``
     - 16
     - 16
   * -
     - 23:16
     - ``BINV_RESERVE``
     - 64
     - 64
   * -
     - 31:24
     - ``CMD_QUEUE``
     - 8
     - 8

The hold time of a window is eight cycles times ``LLC_SLOTS`` or ``SF_SLOTS``.

Status and hold time
--------------------

.. list-table:: ``STATUS`` and ``HOLD``
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``STATUS``
     - 0
     - ``INIT_DONE``
     - the initialization sweep has finished
   * -
     - 1
     - ``MIG_BUSY``
     - the migration engine is checking, waiting for or running a command
   * -
     - 2
     - ``WINDOW_ACTIVE``
     - a migration window runs, from its close slot to the end of its commit
       slot's frame
   * -
     - 3
     - ``CMD_FULL``
     - the command queue holds eight commands
   * -
     - 4
     - ``RESULT_VALID``
     - ``CMD_RESULT`` holds a result
   * - ``HOLD``
     - 15:0
     - ``CYCLES``
     - length in cycles of the last window, counted from its close slot to the
       end of its commit slot's frame

``HOLD`` changes only when a window ends. A MIGRATE's result is posted at its
commit slot, before its hold ends, so read ``HOLD`` after ``WINDOW_ACTIVE``
has cleared. A rejected command, an owner write and FLUSH_DOMAIN leave it as
it was. For every accepted MIGRATE it reads 1,296
after an LLC window and 528 after a filter window, in both builds.

Interrupts
----------

``irq_o`` is high while any bit of ``IRQ_STATUS`` is set and its bit in
``IRQ_ENABLE`` is set. You clear a status bit by writing one to it. If the
event that sets a bit happens in the same cycle as your clear, the bit stays
set.

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE``
   :header-rows: 1

   * - Bit
     - Field
     - Set when
   * - 0
     - ``CMD_DONE``
     - a command result enters the result FIFO, whether the command committed
       or was rejected
   * - 1
     - ``PROF_INTERVAL``
     - a profiling interval ends and the snapshot is ready
   * - 2
     - ``ERROR``
     - an error event of a kind enabled in ``ERR_MASK`` is logged

Table access
------------

The CAM, the two chunk maps and the two owner tables are read and written
indirectly through ``TBL_INDEX`` and ``TBL_DATA``. To read an entry, write its
table, slot, chunk and column to ``TBL_INDEX``. The write completes once the
entry has been read, and ``TBL_DATA`` then holds it. To write an entry, set
``TBL_INDEX`` as for a read (which also reads the old entry), then write the
new entry to ``TBL_DATA``. The write completes once the table has taken or
refused it, and a refusal completes with PSLVERR. After a write that reached
the table, whether taken or refused, ``TBL_DATA`` reads back the data you
wrote.

.. list-table:: ``TBL_INDEX``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``SEL``
     - table: 0 CAM, 1 LLC map, 2 filter map, 3 LLC owner, 4 filter owner
   * - 7:4
     - ``SLOT``
     - resident slot (CAM and maps)
   * - 14:8
     - ``INDEX``
     - logical chunk (maps) or physical chunk (owners)
   * - 17:16
     - ``COLUMN``
     - column (owners)

.. list-table:: ``TBL_DATA`` formats (bits 15:0)
   :header-rows: 1

   * - Table
     - Read
     - Write
   * - CAM
     - bit 6 valid, bits 5:0 domain
     - as read. Refused if the slot is out of range, or the entry is valid and
       its domain is out of range or valid in another slot.
   * - LLC map, filter map
     - bit 9 valid, bits 8:7 profile group (counted only from the LLC map),
       bits 6:0 physical chunk
     - as read, with bits 15:10 naming the domain that you are restoring.
       Refused if the slot's CAM entry is valid, the slot or chunk is out of
       range, or the entry is valid and the domain owns no column of its
       physical chunk in that array.
   * - LLC owner, filter owner
     - bit 6 free, bits 5:0 domain
     - as read. Refused if ``INDEX`` is at or above the build's chunk count of
       that array, if ``COLUMN`` is at or above its column count, if bit 6 is
       clear and the domain is at or above the build's domain count
       (``CFG_DOMAINS.DOMAINS``), or if the block holds a line (its occupancy
       bit is set).

A map entry can be written only while its slot is not resident. You restore a
domain by writing its map entries first and its CAM entry last. An owner write
takes two migration slots: the first closes the block to allocation, and one
frame later the second writes the owner if the block is still empty and
reopens it. An owner write waits while a command runs.

The register port checks the block and the domain of an owner write before
the write reaches the table. The block is out of range when ``INDEX`` is at or
above the chunk count of the array that ``SEL`` names, or ``COLUMN`` is at or
above its column count. The chunk count is ``CFG_SETS.LLC_SETS`` or
``CFG_SETS.SF_SETS`` divided by ``CFG_WAYS.BLOCK_SETS``, and the column count
is ``CFG_WAYS.LLC_WAYS`` or ``CFG_WAYS.SF_WAYS`` divided by
``CFG_WAYS.COLUMN_WAYS``.

.. list-table:: Owner table sizes
   :header-rows: 1

   * - Build
     - LLC chunks
     - Filter chunks
     - Columns of each array
   * - large
     - 128 (0 to 127)
     - 128 (0 to 127)
     - 4
   * - small
     - 32 (0 to 31)
     - 64 (0 to 63)
     - 4

The 7-bit ``INDEX`` and 2-bit ``COLUMN`` fields name no block past the large
build, so only the small build refuses owner writes for their block. A block
out of range is refused whatever the entry holds, a free entry included. A
free entry (bit 6 set) in range is never refused for its domain bits, which
are stored as written.

An owner write refused for its block or its domain completes with PSLVERR
whatever the migration engine is doing. It takes no migration slot, closes no
block, changes no table entry, leaves ``TBL_DATA`` unchanged and is logged as
an ``ErrRegister`` event at the offset of ``TBL_DATA``. Note that the
``TBL_INDEX`` write that named a block out of range was itself refused,
because the owner table refuses the read, but ``TBL_INDEX`` keeps the index,
so the owner write that follows reaches the register port's check.

Migration commands
------------------

A command is built in three registers. Write ``CMD_SRC`` and ``CMD_DST``
first. The write to ``CMD_CTRL`` pushes the command, with the current values
of ``CMD_SRC`` and ``CMD_DST``, into the 8-entry command queue and gives it
the tag shown in ``CMD_STATUS.NEXT_TAG``. The push is refused with PSLVERR if
the queue is full or ``KIND`` is 3. The engine runs commands one at a time, in
queue order, and each one leaves exactly one result in the 8-entry result
FIFO. A command leaves the queue only when the result FIFO has room for its
result.

.. list-table:: ``CMD_CTRL``, ``CMD_SRC`` and ``CMD_DST``
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``CMD_CTRL``
     - 1:0
     - ``KIND``
     - 0 MIGRATE, 1 MIGRATE with release, 2 FLUSH_DOMAIN
   * -
     - 2
     - ``SF``
     - 0 LLC, 1 filter (MIGRATE only)
   * -
     - 3
     - ``FREE_SRC``
     - with release, free the source block at the commit
   * -
     - 13:8
     - ``DOMAIN``
     - domain of the command
   * -
     - 21:16
     - ``NEW_OWNER``
     - with release and ``FREE_SRC`` clear, the source block's next owner
   * -
     - 25:24
     - ``GROUP``
     - profile group of the new map entry
   * - ``CMD_SRC``
     - 6:0
     - ``CHUNK``
     - source physical chunk
   * -
     - 9:8
     - ``COLUMN``
     - source column
   * -
     - 22:16
     - ``LCHUNK``
     - logical chunk to move
   * - ``CMD_DST``
     - 6:0
     - ``CHUNK``
     - destination physical chunk
   * -
     - 9:8
     - ``COLUMN``
     - destination column

.. list-table:: ``CMD_STATUS`` and ``CMD_RESULT``
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``CMD_STATUS``
     - 3:0
     - ``QUEUED``
     - commands in the queue, not counting the one that runs
   * -
     - 11:8
     - ``RESULTS``
     - results in the result FIFO
   * -
     - 23:16
     - ``NEXT_TAG``
     - tag that the next pushed command gets (it counts pushes modulo 256)
   * - ``CMD_RESULT``
     - 2:0
     - ``STATUS``
     - ``cmd_status_e``: 0 ok, 1 rule, 2 budget, 3 owner, 4 slot, 5 columns
   * -
     - 5:4
     - ``KIND``
     - kind of the command
   * -
     - 13:8
     - ``DOMAIN``
     - domain of the command
   * -
     - 23:16
     - ``TAG``
     - tag of the command
   * -
     - 31
     - ``VALID``
     - the other fields hold a result

A read of ``CMD_RESULT`` with ``VALID`` set removes that result from the FIFO.
A read with ``VALID`` clear returns zero and changes nothing. The checks that
give each status, and their order, are those of the interface specification
(section Migration and maintenance). The budget check is made in the cycle
before the command at the head of the queue is offered to the engine or
rejected, so a budget that you raise before then counts. A command already
offered keeps its offer if you then lower its domain's budget.

Budgets and reservations
------------------------

.. list-table:: ``BUDGET[d]`` and ``RESERVE[d]``
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``BUDGET[d]``
     - 15:0
     - ``UNITS``
     - resize budget of domain d. Each MIGRATE that commits takes one unit. A
       MIGRATE for a domain whose budget is zero completes with status 2 and
       changes nothing.
   * - ``RESERVE[d]``
     - 5:0
     - ``TRACKERS``
     - trackers reserved for domain d

A write to ``BUDGET[d]`` in the cycle in which a MIGRATE of domain d commits
wins over the charge. The reservations of all domains must not add up to more
than the build's tracker count (48). A ``RESERVE`` write that would exceed it
is refused with PSLVERR. To move reservations between domains, lower one
before you raise the other. A raise takes effect only once enough trackers are
free, as the interface specification describes under Trackers and
reservations.

Profiling
---------

Each domain has ten counters, counted in the current interval and copied to a
snapshot at its end. The counters are 32 bits wide and stop at 0xFFFFFFFF.

.. list-table:: Counter index c of ``SNAP[d][c]``
   :header-rows: 1

   * - c
     - Counter
   * - 0
     - accesses, all groups
   * - 1
     - misses, all groups
   * - 2, 4, 6, 8
     - accesses of group 0, 1, 2, 3
   * - 3, 5, 7, 9
     - misses of group 0, 1, 2, 3

.. list-table:: Profiling registers
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``PROF_CTRL``
     - 0
     - ``ENABLE``
     - count lookups and run the interval timer
   * - ``PROF_INTERVAL``
     - 31:0
     - ``CYCLES``
     - length of an interval in cycles, at least 64
   * - ``PROF_STATUS``
     - 15:0
     - ``INTERVALS``
     - intervals ended since reset, modulo 65,536

While ``ENABLE`` is set, the timer ends an interval every ``CYCLES`` cycles.
At the end of an interval the counters of the interval become the snapshot,
the counters start again from zero, ``PROF_STATUS`` counts up and
``IRQ_STATUS.PROF_INTERVAL`` is set. ``SNAP[d][c]`` reads the snapshot of the
last interval that ended, and a domain without lookups in that interval reads
zero. Read the snapshot before the next interval ends, because it is then
replaced. A new ``CYCLES`` value takes effect at the next interval. Clearing
``ENABLE`` stops counting and reloads the timer, so the next interval starts
in full when you set it again.

Error logs
----------

Each error kind has a counter and a log of its first event. The counter counts
every event of the kind, several in one cycle included, and stops at 0xFFFF.
The log keeps the first event after reset or after you cleared it. Writing any
value to ``ERR_COUNT[k]`` clears the count and the log of kind k. An event in
the cycle in which ``ERR_COUNT[k]`` is written is cleared with the rest of
kind k, though it still sets ``IRQ_STATUS.ERROR``.

.. list-table:: Error kinds (``err_kind_e``)
   :header-rows: 1

   * - k
     - Kind
   * - 0
     - ``ErrTagCorrected``
   * - 1
     - ``ErrTagUncorrected``
   * - 2
     - ``ErrSfCorrected``
   * - 3
     - ``ErrSfUncorrected``
   * - 4
     - ``ErrDataCorrected``
   * - 5
     - ``ErrDataUncorrected``
   * - 6
     - ``ErrPoisonToMemory``
   * - 7
     - ``ErrWbNonResident``
   * - 8
     - ``ErrRequest``
   * - 9
     - ``ErrAxiResponse``
   * - 10
     - ``ErrRegister``

.. list-table:: Log registers of kind k
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``ERR_COUNT[k]``
     - 15:0
     - ``COUNT``
     - events of kind k
   * - ``ERR_INFO[k]``
     - 10:0
     - ``SET``
     - physical set of the first event
   * -
     - 19:16
     - ``WAY``
     - way of the first event
   * -
     - 29:24
     - ``DOMAIN``
     - domain of the first event
   * -
     - 31
     - ``VALID``
     - the log holds an event
   * - ``ERR_ADDR_LO[k]``
     - 31:0
     - ``LINE``
     - line address (PA bits 37 to 6) of the first event
   * - ``ERR_ADDR_HI[k]``
     - 9:0
     - ``LINE``
     - line address bits 41 to 32 (PA bits 47 to 38)

Fields that do not apply to an event read zero. ``ErrRequest`` and
``ErrWbNonResident`` log the request's domain and line. ``ErrAxiResponse``
logs the line, and for a write also the domain of the line. ``SET`` and
``WAY`` read zero for these kinds. An ``ErrRegister`` event
of a refused access holds the access's register offset as its line address.
A rejected command holds the domain, the source chunk's first set and the
source column's first way. Its line address is the offset of ``CMD_CTRL``
(0x0050) for a MIGRATE rejected for its budget (check 1), and zero for a
command rejected by any later check (2 to 7). A logged event of a kind whose ``ERR_MASK`` bit is set raises
``IRQ_STATUS.ERROR``.

Wait states
-----------

PREADY stays low while an access waits for one of these:

* The initialization sweep, for writes to ``TBL_INDEX``, ``TBL_DATA`` and
  ``CMD_CTRL`` and for reads of ``SNAP``.
* The migration slot, for a table access. The tag pipeline serves one table
  access a frame (8 cycles) and an owner write takes two. While a migration
  runs, an access to the migrating domain's CAM entry, to its chunk map or to
  one of the two blocks waits until the commit. During FLUSH_DOMAIN every
  owner table access waits until the command completes. Other table accesses
  are served during a window. An owner write refused for its block or its
  domain never waits for the slot (see `Table access`_).
* The counter RAM, for a ``SNAP`` read (a few cycles, longer in the cycles
  right after an interval ends).

After the initialization sweep and while no migration command runs, a table
access other than an owner write completes after 8 to 15 wait states. The
access reaches the migration engine in the fourth cycle of its access phase,
the first migration slot after that comes 1 to 8 cycles later depending on
the frame, and PREADY rises 4 cycles after the slot. A write that the table
refuses takes the same time, a map write whose physical chunk is past the
build's chunk count included, because the table refuses it in its migration
slot. This is not the mechanism of the two wait states of an owner write
refused for its block or its domain, which the register port refuses before
the write reaches the table.

An owner write that the register port does not refuse completes after 17 to
24 wait states while no command runs. Its first slot comes 2 to 9 cycles
after it reaches the migration engine, and PREADY rises 4 cycles after its
second slot, one frame later.

Refused accesses
----------------

.. list-table:: Accesses that complete with PSLVERR
   :header-rows: 1

   * - Access
     - Refused when
   * - any read or write
     - the offset holds no register, including ``BUDGET``, ``RESERVE`` and
       ``SNAP`` of a domain past the build's count and ``SNAP`` counters 10
       to 15
   * - write to a read-only register
     - always (``ID``, ``CFG_*``, ``STATUS``, ``HOLD``, ``CMD_STATUS``,
       ``CMD_RESULT``, ``PROF_STATUS``, ``ERR_INFO``, ``ERR_ADDR_*``,
       ``SNAP``)
   * - write ``TBL_INDEX``
     - ``SEL`` is 5 to 7, or the table refuses the read (slot, chunk or
       column out of range)
   * - write ``TBL_DATA``
     - the register port or the table refuses the write (see `Table access`_),
       including an owner write to a block past the build's chunk or column
       count
   * - write ``CMD_CTRL``
     - the command queue is full, or ``KIND`` is 3
   * - write ``PROF_INTERVAL``
     - the value is below 64
   * - write ``RESERVE[d]``
     - the reservations would add up to more than the tracker count
   * - any access cut by reset
     - its setup phase was sampled before the first rising edge of
       ``clk_i`` with ``rst_ni`` high (see Reset and initialization in the
       interface specification)

A refused write changes no register, except that ``TBL_INDEX`` keeps the new
index after its read was refused and ``TBL_DATA`` keeps the data of a write
that the table refused. A ``TBL_INDEX`` write with ``SEL`` 5 to 7 leaves
``TBL_INDEX`` unchanged. Each refusal is logged as an ``ErrRegister`` event
with the offset of the access.
