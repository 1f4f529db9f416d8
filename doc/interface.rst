Interface specification
=======================

Rurutu-LLC is one slice of a shared last-level cache (LLC) and its snoop
filter. Cores reach it through six links of the mesh, it reads and writes
memory through an AXI4 manager port, and the hypervisor sets it up through an
APB4 register port. Both arrays are divided among security domains in blocks
of 16 sets by 4 ways. A domain sees only its own blocks, and a migration
engine moves a domain's lines between blocks in a window of fixed length when
the hypervisor resizes a partition. The partitioning follows "ElaCache:
Fine-Grain Dynamic Partitioning of LLCs and Coherence Directories in
Multiprocessors" (sections 4.2, 4.5 and 5).

This document gives everything that can be seen at the block's ports and
registers. You can write a reference model and tests from it without reading
the RTL. The microarchitecture description (``microarchitecture.rst``) explains
how the block is built inside. Where the two disagree, this document decides.

Builds
------

All sizes come from the configuration parameter ``Cfg``
(``rl_pkg::rl_cfg_t``). Three instances are defined for the builds below. The
proof build is used by the formal proofs only. Two more instances
(``RlCfgLayoutSmall``, ``RlCfgLayoutLarge``) serve only the unit layouts of
the tag pipeline and differ from their builds in the set counts alone (see the
Layout guide).

.. list-table:: Build sizes
   :header-rows: 1

   * - Quantity
     - Large (``RlCfgLarge``)
     - Small (``RlCfgSmall``)
     - Proof (``RlCfgProof``)
   * - LLC capacity, sets x ways
     - 2 MB, 2048 x 16
     - 512 KB, 512 x 16
     - 2 KB, 8 x 4
   * - Block, sets x ways
     - 16 x 4
     - 16 x 4
     - 2 x 2
   * - LLC chunks, columns, blocks
     - 128, 4, 512
     - 32, 4, 128
     - 4, 2, 8
   * - Filter sets x ways
     - 2048 x 16
     - 1024 x 16
     - 8 x 4
   * - Filter chunks, columns, blocks
     - 128, 4, 512
     - 64, 4, 256
     - 4, 2, 8
   * - Domain IDs
     - 64
     - 16
     - 2
   * - Resident map slots
     - 16
     - 8
     - 2
   * - Cores (sharer vector width)
     - 32
     - 8
     - 2
   * - Trackers
     - 48
     - 48
     - 4
   * - Request queue entries
     - 16
     - 16
     - 4
   * - Eviction buffer, write-back buffer
     - 64, 16
     - 64, 16
     - 8, 2
   * - Back-invalidation entries, shared + migration reserve
     - 16 + 64
     - 16 + 64
     - 2 + 8

Lines are 64 bytes. The line address is PA[47:6]. Each array splits its set
index into a logical chunk number (upper bits) and a chunk offset (lower bits).
The map of the requesting domain translates the logical chunk number into a
physical chunk number, and the physical set is the physical chunk number
followed by the chunk offset. The stored tag includes the logical chunk number,
so several logical chunks can share one physical chunk.

.. list-table:: Address fields
   :header-rows: 1

   * - Build and array
     - Set index
     - Logical chunk
     - Chunk offset
     - Tag
   * - Large, LLC and filter
     - PA[16:6]
     - PA[16:10]
     - PA[9:6]
     - PA[47:17]
   * - Small, LLC
     - PA[14:6]
     - PA[14:10]
     - PA[9:6]
     - PA[47:15]
   * - Small, filter
     - PA[15:6]
     - PA[15:10]
     - PA[9:6]
     - PA[47:16]
   * - Proof, LLC and filter
     - PA[8:6]
     - PA[8:7]
     - PA[6]
     - PA[47:9]

Fields in ``rl_pkg`` are sized for the large build.

Ports
-----

The block has one clock ``clk_i`` (333 MHz) and one active-low asynchronous
reset ``rst_ni``. All ports are synchronous to ``clk_i``. The mesh, AXI and APB
types are type parameters, and their defaults are the types of ``rl_pkg``.

.. list-table:: Parameters of ``rl_llc_top``
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``Cfg``
     - ``rl_pkg::RlCfgLarge``
     - build sizes
   * - ``req_flit_t``
     - ``rl_pkg::mesh_req_t``
     - request flit
   * - ``snp_flit_t``
     - ``rl_pkg::mesh_snp_t``
     - snoop flit
   * - ``cmp_flit_t``
     - ``rl_pkg::mesh_cmp_out_t``
     - outbound completion flit
   * - ``rsp_flit_t``
     - ``rl_pkg::mesh_cmp_in_t``
     - inbound completion flit (snoop response, CompAck)
   * - ``din_flit_t``
     - ``rl_pkg::mesh_dat_in_t``
     - inbound data beat
   * - ``dout_flit_t``
     - ``rl_pkg::mesh_dat_out_t``
     - outbound data beat
   * - ``axi_req_t``, ``axi_rsp_t``
     - ``rl_pkg::axi_req_t``, ``rl_pkg::axi_rsp_t``
     - AXI4 manager channels
   * - ``apb_req_t``, ``apb_rsp_t``
     - ``rl_pkg::apb_req_t``, ``rl_pkg::apb_rsp_t``
     - APB4 register port

.. list-table:: Ports of ``rl_llc_top``
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - logic
     - clock
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low
   * - ``req_valid_i``, ``req_flit_i``
     - in
     - logic, ``req_flit_t``
     - request link
   * - ``req_credit_o``
     - out
     - logic
     - request credit, one pulse a credit
   * - ``snp_valid_o``, ``snp_flit_o``
     - out
     - logic, ``snp_flit_t``
     - snoop link
   * - ``snp_credit_i``
     - in
     - logic
     - snoop credit from the mesh
   * - ``cmp_valid_o``, ``cmp_flit_o``
     - out
     - logic, ``cmp_flit_t``
     - outbound completion link
   * - ``cmp_credit_i``
     - in
     - logic
     - completion credit from the mesh
   * - ``rsp_valid_i``, ``rsp_flit_i``
     - in
     - logic, ``rsp_flit_t``
     - inbound completion link
   * - ``rsp_credit_o``
     - out
     - logic
     - inbound completion credit
   * - ``din_valid_i``, ``din_flit_i``
     - in
     - logic, ``din_flit_t``
     - inbound data link
   * - ``din_credit_o``
     - out
     - logic
     - inbound data credit, one a beat
   * - ``dout_valid_o``, ``dout_flit_o``
     - out
     - logic, ``dout_flit_t``
     - outbound data link
   * - ``dout_credit_i``
     - in
     - logic
     - outbound data credit from the mesh, one a beat
   * - ``axi_req_o``
     - out
     - ``axi_req_t``
     - AXI4 manager requests (AW, W, AR, BREADY, RREADY)
   * - ``axi_rsp_i``
     - in
     - ``axi_rsp_t``
     - AXI4 responses (AWREADY, WREADY, B, ARREADY, R)
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - APB4 requester signals (see `Register port`_)
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - PREADY, PRDATA, PSLVERR
   * - ``irq_o``
     - out
     - logic
     - level interrupt
   * - ``obs_o``
     - out
     - ``rl_pkg::obs_t``
     - observation port for testbenches and performance monitors

The observation port carries no function. It shows when an operation enters
the tag pipeline and when a migration holds its blocks, so that you can
measure the fixed latencies of this document at the ports. Every field is
registered, so it is seen on the port one cycle after the cycle that it
describes. The meanings below name the described cycle.

.. list-table:: Observation port (``rl_pkg::obs_t``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``issue_valid``
     - an operation enters the tag pipeline in this cycle
   * - ``issue_first``
     - the operation is a pass of a core request that has not yet had its
       lookup (see `Read-hit latency`_)
   * - ``issue_kind``, ``issue_req``
     - pass kind (``pipe_kind_e``) and request opcode
   * - ``issue_core``, ``issue_txn``, ``issue_domain``
     - requester of that core request
   * - ``llc_blocks_closed``
     - an LLC migration window is running (see `Hold time`_)
   * - ``sf_blocks_closed``
     - a filter migration window is running
   * - ``llc_any_closed``, ``sf_any_closed``
     - some block of that array is closed, by a migration window or by the
       first phase of an owner write

Mesh links
----------

The six links are point-to-point between the block and its mesh stop. Each
has a valid bit and a flit, and the receiver hands out credits with one-cycle
pulses, one credit a pulse. A sender may send a flit only while it holds a
credit for that link, and each flit it sends uses one credit. Data links
count credits in beats.

.. list-table:: Links and credits
   :header-rows: 1

   * - Link
     - Direction
     - Carries
     - Credits
   * - request
     - in
     - RD_SHARED, RD_UNIQUE, UPGRADE, WRITEBACK
     - 16 from the block (the request queue depth), returned when a request
       leaves the queue
   * - snoop
     - out
     - SNP_SHARED, SNP_INV, BACK_INV
     - from the mesh, at most 31 outstanding
   * - completion out
     - out
     - GRANT (dataless), WB_PULL, WB_DONE, ERROR
     - from the mesh, at most 31 outstanding
   * - completion in
     - in
     - NO_COPY, SHARED, DATA (snoop responses), COMP_ACK
     - 8 from the block, returned when a flit is consumed
   * - data in
     - in
     - write-back data and snoop data, two beats a line
     - 4 beats from the block, returned as each beat is stored
   * - data out
     - out
     - read data with its grant, two beats a line
     - from the mesh, at most 31 outstanding

After reset and after the initialization sweep, the block hands out its
inbound credits with one pulse a cycle on each link. It starts with no
outbound credits, and the mesh stop hands them out after its own reset. A flit
sent without a credit is a protocol error, and the block's behaviour after one
is not defined.

The throughput targets assume that the mesh stop hands out at least 11 + d
data-out credits, where d is the number of cycles from a beat leaving the
block to its credit coming back. A read holds two credits from its issue
until its beats leave, so fewer credits cap the read rate below the link's.
They also assume that the data-in credit loop, from a beat on the link to the
next beat sent with the credit that it frees, is at most 4 cycles. The block
returns the credit 2 cycles after the beat, so the mesh stop must use it
within 2 cycles. With the 4 data-in credits, a longer loop caps the
write-back rate below the target.

The mesh stop must return outbound credits without waiting for the block to
accept a request. In the same way, a core must sink snoops, completions and
data without waiting for its own requests to complete. The block relies on
this to avoid deadlock.

Flit fields
~~~~~~~~~~~

Each table lists the fields of a packed struct from the most significant
bit down.

.. list-table:: Request flit (``mesh_req_t``, 63 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 62:61
     - ``req_op_e``
   * - ``addr``
     - 60:19
     - line address, PA[47:6]
   * - ``domain``
     - 18:13
     - domain ID of the requester
   * - ``core``
     - 12:8
     - requesting core
   * - ``txn``
     - 7:0
     - transaction ID chosen by the core, returned in its completion or data

.. list-table:: Snoop flit (``mesh_snp_t``, 57 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 56:55
     - ``snp_op_e``
   * - ``addr``
     - 54:13
     - line address
   * - ``core``
     - 12:8
     - core that is snooped
   * - ``home_id``
     - 7:0
     - home agent that waits for the answer

.. list-table:: Outbound completion flit (``mesh_cmp_out_t``, 25 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 24:23
     - ``cmp_op_e``
   * - ``core``
     - 22:18
     - destination core (the requester)
   * - ``txn``
     - 17:10
     - the request's transaction ID
   * - ``state``
     - 9:8
     - granted state (``mesi_e``), M for a dataless grant, I otherwise
   * - ``home_id``
     - 7:0
     - home agent to which WB_PULL data or COMP_ACK is sent

.. list-table:: Inbound completion flit (``mesh_cmp_in_t``, 16 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 15:14
     - ``rsp_op_e``
   * - ``core``
     - 13:9
     - core that answers
   * - ``home_id``
     - 8:1
     - ``home_id`` of the snoop, grant or data flit being answered
   * - ``keep_shared``
     - 0
     - with DATA, the core keeps a shared copy

.. list-table:: Inbound data beat (``mesh_dat_in_t``, 270 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``home_id``
     - 269:262
     - ``home_id`` of the WB_PULL or snoop that asked for the data
   * - ``core``
     - 261:257
     - core that sends
   * - ``beat``
     - 256
     - 0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63
   * - ``data``
     - 255:0
     - 32 bytes, byte 0 in bits 7:0

.. list-table:: Outbound data beat (``mesh_dat_out_t``, 281 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``core``
     - 280:276
     - destination core (the requester)
   * - ``txn``
     - 275:268
     - the request's transaction ID
   * - ``state``
     - 267:266
     - granted state, S, E or M
   * - ``home_id``
     - 265:258
     - tracker to which COMP_ACK is sent
   * - ``beat``
     - 257
     - beat number
   * - ``poison``
     - 256
     - the line holds data that could not be corrected
   * - ``data``
     - 255:0
     - 32 bytes

.. list-table:: Opcodes
   :header-rows: 1

   * - Type
     - Code
     - Name
     - Meaning
   * - ``req_op_e``
     - 0
     - RD_SHARED
     - read for a shared or exclusive copy
   * -
     - 1
     - RD_UNIQUE
     - read for a modified copy
   * -
     - 2
     - UPGRADE
     - a sharer asks for write permission
   * -
     - 3
     - WRITEBACK
     - a core offers a modified line
   * - ``snp_op_e``
     - 0
     - SNP_SHARED
     - keep at most a shared copy, return dirty data
   * -
     - 1
     - SNP_INV
     - invalidate, return dirty data
   * -
     - 2
     - BACK_INV
     - invalidate because the filter dropped the entry, return dirty data
   * - ``cmp_op_e``
     - 0
     - GRANT
     - dataless grant of M to an UPGRADE
   * -
     - 1
     - WB_PULL
     - send the write-back data now
   * -
     - 2
     - WB_DONE
     - the write-back is complete
   * -
     - 3
     - ERROR
     - the request was refused and changed nothing
   * - ``rsp_op_e``
     - 0
     - NO_COPY
     - the core now holds no copy
   * -
     - 1
     - SHARED
     - the core keeps a clean shared copy, no data
   * -
     - 2
     - DATA
     - dirty data, sent on the data-in link
   * -
     - 3
     - COMP_ACK
     - the core has taken its grant
   * - ``mesi_e``
     - 0, 1, 2, 3
     - I, S, E, M
     - cache states

Transfer rules
~~~~~~~~~~~~~~

* A core may have at most one request outstanding per line, WRITEBACK
  included. A request is outstanding until its data grant, GRANT, ERROR or
  WB_DONE arrives. Its ``txn`` must differ from that of any other
  outstanding request of the same core.
* The block sends the two beats of a line on the data-out link in
  consecutive cycles, beat 0 first. Both beats carry the same ``core``,
  ``txn``, ``state``, ``home_id`` and ``poison``. It starts a line only while
  it holds two data-out credits.
* A line that no read booked (a memory fill on its way to the requester)
  starts at most 9 cycles after the block has it ready, counted from the
  first cycle in which the block holds two data-out credits beyond the two of
  each read already issued. Seen at the ports, this is at most 11 cycles from
  the credit return that completes those credits to beat 0 of the line,
  because a returned credit counts from the cycle after it arrives and beat 0
  leaves one cycle after the line starts. While such a line waits, the block
  issues a read
  only when the line's two link cycles lie free ahead of that read's, so read
  hits of any domain delay the line but never hold it back.
* Data is sent on the data-in link only in answer to WB_PULL or for a DATA
  response, two beats for each, with the ``home_id`` of the message it
  answers. Beat 0 of a line must come before its beat 1, and beats of
  different lines may interleave. The two beats of a DATA answer can come
  before, with or after its DATA flit, because the block collects the flit
  and the beats independently.
* A ``home_id`` with bit 7 clear names a tracker by its number. One with bit
  7 set names a back-invalidation entry, whose number is in bits 6:0 (shared
  entries first, then the migration reserve). A core copies ``home_id``
  unchanged into its answer.
* Upper bits of ``core`` beyond the build's range must be zero. A request
  whose domain ID is outside the build's range is treated as a request from a
  domain that has no resident slot.

Coherence
---------

The block keeps MESI coherence for the cores' private caches. The LLC is not
inclusive. An LLC line holds its tag, logical chunk number, a valid bit and a
dirty bit. The filter holds one entry for each line that a private cache may
hold, with a state (shared or exclusive) and a sharer vector. A core drops
clean lines (S or E) silently, so an entry can list cores that no longer hold
the line. A core may also write an E line and hold it in M without a message.
A core leaves M only through WRITEBACK or by answering a snoop with
DATA.

A request looks up the LLC and the filter of its own domain together. In
the tables below, *r* is the requester and *others* are the cores other than
*r* that the filter entry lists. The requester's own bit in an entry does not
count as another holder.

.. list-table:: Reads and upgrades
   :header-rows: 1

   * - Request
     - Filter entry
     - Snoops sent
     - Data and grant to *r*
     - Filter afterwards
   * - RD_SHARED
     - none, or lists only *r*
     - none
     - LLC or memory, grant E
     - exclusive, *r*
   * - RD_SHARED
     - shared, others listed
     - none
     - LLC or memory, grant S
     - shared, *r* added
   * - RD_SHARED
     - exclusive, owner *o* other than *r*
     - SNP_SHARED to *o*
     - *o*'s data if it answers DATA (also written into the LLC as dirty),
       otherwise LLC or memory, grant S
     - shared, *o* and *r* (whatever *o* answered)
   * - RD_UNIQUE
     - none, or lists only *r*
     - none
     - LLC or memory, grant M
     - exclusive, *r*
   * - RD_UNIQUE
     - others listed (shared or exclusive)
     - SNP_INV to each of the others
     - after all answers, the DATA of an answer if one came (not written into
       the LLC), otherwise LLC or memory, grant M
     - exclusive, *r*
   * - UPGRADE
     - lists *r* (shared or exclusive)
     - SNP_INV to each of the others, if any
     - after all answers, GRANT with state M on the completion link, no data
     - exclusive, *r*
   * - UPGRADE
     - none, or does not list *r*
     - as RD_UNIQUE
     - as RD_UNIQUE, data with grant M
     - exclusive, *r*

"LLC or memory" means the LLC's copy on a hit. A read hit leaves the LLC line
as it was, valid and with its dirty bit unchanged, whatever state it grants.
On a miss the block reads the line from memory, sends it to the requester and
places it in the LLC as a clean line (see `Fills and allocation`_). The data of a read grant travels on
the data-out link with the granted state. The requester answers each grant,
with data or without, by COMP_ACK on the completion-in link with the grant's
``home_id``. ERROR, WB_PULL and WB_DONE get no COMP_ACK.

The block pulls the data of a WRITEBACK before it looks up the line. When the
request has its tracker and no back-invalidation entry of its line is active
(see `Per-address order`_), the block sends WB_PULL and waits for both data
beats. The lookup that follows decides what happens to the data, and the same
pass writes the tag, the filter entry and the data. The outcome therefore
depends only on the filter entry at that lookup, not on when WB_PULL was sent.

.. list-table:: Write-backs
   :header-rows: 1

   * - Filter entry at the lookup
     - Messages
     - Data
     - Filter afterwards
   * - exclusive, owner *r*
     - WB_PULL, two data beats from *r*, then WB_DONE
     - written into the LLC as dirty, placed on a miss
     - entry removed
   * - any other (none, shared, or another owner)
     - WB_PULL, two data beats from *r*, then WB_DONE
     - discarded, because a snoop already took the line
     - unchanged
   * - any, request refused (see `Error completions`_)
     - WB_PULL, two data beats from *r*, then ERROR
     - discarded
     - unchanged

WB_DONE is sent after the data has been written into the LLC (directly or
through the data array's write queue) or handed to the write-back buffer. A
core may free its write-back buffer entry when WB_DONE or ERROR arrives.

.. list-table:: Message sequences
   :header-rows: 1

   * - Flow
     - Messages, in order
   * - read served from the LLC or memory
     - data-out beats 0 and 1 with the grant, then COMP_ACK from *r*
   * - read that snoops first
     - one snoop to each core to be snooped, one answer from each (a DATA
       answer with two data-in beats), data-out beats 0 and 1 with the
       grant, then COMP_ACK from *r*
   * - UPGRADE from a listed core
     - SNP_INV to each other listed core and one answer from each, GRANT,
       then COMP_ACK from *r*
   * - WRITEBACK
     - WB_PULL, two data-in beats from *r*, then WB_DONE
   * - refused RD_SHARED, RD_UNIQUE or UPGRADE
     - ERROR only, or, after a flush's close, the snoops already sent and
       their answers, then ERROR (see `FLUSH_DOMAIN`_)
   * - refused WRITEBACK
     - WB_PULL, two data-in beats from *r*, then ERROR
   * - filter victim or displaced filter entry
     - BACK_INV to each listed core and one answer from each (a DATA answer
       with two data-in beats)

Snoops of one round may be sent in any order, and their answers may come back
in any order.

Invalidation time
~~~~~~~~~~~~~~~~~

A tracker sends the snoops of one round at one every other cycle while the
snoop link has credits, so an UPGRADE or RD_UNIQUE of a line that many cores
hold spends two cycles on each core that it snoops. On an otherwise idle
block, with the mesh stop holding back no credit and each snooped core
answering d cycles after its snoop was on the snoop link, the steps of such a
request take at most the cycles below.

.. list-table:: Steps of an invalidation
   :header-rows: 1

   * - Step
     - Cycles at most
   * - from the request's flit on the request link to the issue of its first
       pass (see `Read-hit latency`_ for the issue)
     - 8
   * - from that issue to the first snoop on the snoop link
     - 12
   * - from one snoop of the round to the next
     - 2
   * - from the last snoop to its answer on the completion-in link
     - d
   * - from the last answer to the GRANT on the completion link, or to beat 0
       of the data from the LLC
     - 16

For k snooped cores the grant therefore follows the request within
T = 36 + 2 (k - 1) + d cycles. A line that every core holds S gives k = 31 on
the large build and k = 7 on the small build, and a core that answers in the
cycle after its snoop gives d = 1. The measured figures below were printed by
``invalidate_all_sharers`` (``make test``).

.. list-table:: Invalidation of a line that every core holds
   :header-rows: 1

   * - Build
     - k
     - T with d = 1
     - UPGRADE, measured
     - RD_UNIQUE, measured
   * - large
     - 31
     - 97
     - 88
     - 87
   * - small
     - 7
     - 49
     - 39
     - 40

Snoop answers
~~~~~~~~~~~~~

A core answers each snoop once, from its state at the time, and without
waiting for its own outstanding request. Where the table gives a choice, the
block accepts either answer.

.. list-table:: Answers expected from a core
   :header-rows: 1

   * - Core holds
     - SNP_SHARED
     - SNP_INV or BACK_INV
   * - no copy
     - NO_COPY
     - NO_COPY
   * - S or E
     - SHARED and keeps S, or NO_COPY after dropping the line
     - NO_COPY, line dropped
   * - M
     - DATA with two beats, ``keep_shared`` 1 and keeps S, or ``keep_shared`` 0
       and drops the line
     - DATA with two beats, ``keep_shared`` 0, line dropped
   * - a WRITEBACK of the line not yet snooped
     - DATA with two beats from the write-back buffer, ``keep_shared`` 0
     - the same
   * - a WRITEBACK of the line already snooped once
     - NO_COPY
     - NO_COPY

A core whose write-back was snooped still answers the later WB_PULL with two
beats, and the block discards them. Answering WB_PULL does not count as being
snooped. Until WB_DONE or ERROR arrives, the core answers a snoop of the line
from its write-back buffer as the table gives, whether or not it has already
sent the pulled beats. A core that loses its shared copy to a snoop while its
UPGRADE is outstanding must accept a data grant M for that UPGRADE. A core
must not drop a line silently while it has a request outstanding for that
line. SHARED in answer to SNP_INV or BACK_INV, ``keep_shared`` 1 with SNP_INV
or BACK_INV, DATA from two cores for one snoop round, and any message that no
agent of the block waits for are protocol errors. The testbench's core models must not send them.

Per-address order
~~~~~~~~~~~~~~~~~

The block orders requests by line address, whatever their domain. A request
whose line has an active tracker or an active back-invalidation entry waits,
and requests that wait for one line run in the order in which they arrived on
the request link. Requests to different lines may be served in any order.

For this order, a tracker holds its line from its allocation until its
requester's COMP_ACK has arrived and each write of the line that it started
is done. A fill that waits for a closed block counts as such a write until
its pass has placed or dropped the line. A write-back's tracker holds its line
until it has sent WB_DONE or ERROR. A refused request's tracker holds its line
until it has sent ERROR.
Because of this, the block never sends a snoop of a line to a core while a
grant of that line to that core is on its way, and a core has at most one
snoop of a line outstanding from any one home agent.

A tracker has made its first pass when a pass of its request has left the
tag pipeline without being turned back (by a closed block, for want of a way
or a buffer, or because a back-invalidation entry of its line was made after
its order check and more than one cycle before the pass was issued). A
back-invalidation entry whose line has an active tracker
that has made its first pass sends its BACK_INV snoops only after that tracker
has finished. This holds also while a later pass of the tracker waits for a
filter way or a free back-invalidation entry, so the request's later passes
and its grant go before the BACK_INV snoops, and a BACK_INV never overtakes a
grant of the same line. A tracker that has not made its first pass waits
behind the entry instead, because waiting for it would deadlock. An entry made
while another entry of its line is active sends its BACK_INV snoops only after
that entry is free. A WRITEBACK waits behind an active entry of
its line before its WB_PULL is sent. Once pulled, it does not hold back a
BACK_INV until its one pass has been made, so the core can get BACK_INV while
its pulled write-back is outstanding. The write-back's pass is then turned
back and waits behind that entry.

Trackers and reservations
~~~~~~~~~~~~~~~~~~~~~~~~~

A request leaves the request queue when it gets a tracker, and its request
credit is then returned. One request gets a tracker in a cycle at most. Each
domain has a tracker reservation
(``RESERVE[d]``). The sum of the reservations
cannot exceed the number of trackers. A domain can take a tracker while it
holds fewer than its reservation, or while the number of free trackers is
greater than the sum of the other domains' unused reservations. The queue is
read oldest eligible request first, so a domain at its limit does not block
another domain's requests. The queue hands out one tracker a cycle, to its
oldest eligible request, as long as a request is eligible and a tracker is
free. While every write keeps the sum of the reservations at or below the
tracker count, a domain that holds fewer trackers than its reservation always
finds one free, however the other domains' reservations are lowered and
raised.

A write of ``RESERVE[d]`` that lowers the reservation, or that raises it
while the free trackers beyond the unused reservations cover the raise (see
the rules below), takes effect within 8 cycles. If you count the
cycle in which PREADY of the write is high as cycle 0, the oldest waiting
request that the new value lets take a free tracker gets one, and has its
request credit returned, by cycle 8, provided domain d takes no tracker in
those cycles. A raise lets domain d's own waiting requests in, and a lowering
lets the other domains take the trackers that it held back.
``reservation_change_latency`` (``make test``) measured 6 cycles from PREADY
to the credit for a raise, with the read sent after PREADY because no request
can wait for a raise that the free trackers cover, and 5 cycles for a
lowering, on both builds.

The block keeps at least as many trackers free as the domains' unused
reservations add up to, so a domain that holds fewer than its reservation
always finds a free tracker. Only the request queue's order can delay it.

A ``RESERVE`` write takes effect in the home engine three cycles after the
register changes at the earliest, and the reservations in use follow these
rules:

* A decrease takes effect before any increase. No increase takes effect while
  a register is below the reservation in use for its domain.
* An increase takes effect only when the free trackers beyond the unused
  reservations are at least as many as it adds to them. From the cycle after
  the write until it takes effect, no domain takes a tracker beyond its
  reservation, so the increase waits at most until the trackers that domains
  hold beyond their reservations have retired.
* A register written again before its change has taken effect takes effect
  with its last value.
* A domain whose reservation is lowered below the trackers it holds keeps them
  until they retire. Those trackers then count as trackers beyond its
  reservation.

The reservations in use therefore never add up to more than the tracker count,
and a domain whose reservation does not change keeps its guarantee while other
domains' reservations are lowered and raised.

Fills and allocation
~~~~~~~~~~~~~~~~~~~~

The LLC takes a line in these cases:

* a memory fill of RD_SHARED, RD_UNIQUE or UPGRADE, as a clean line,
* dirty data that answers a SNP_SHARED, as a dirty line,
* the data of a WRITEBACK from the owner, as a dirty line.

A pass that can place a line in the LLC (a memory fill, the data of a
WRITEBACK and dirty data that answers a SNP_SHARED) is issued only when the
block has booked room for a dirty victim in the write-back buffer and in the
data array's write queue. Once issued, it never waits for either of them.
A pass whose block is closed by a migration or an owner write waits in its
tracker, keeps its line and is passed again when the block reopens.

A memory fill is sent to the requester at once. The LLC then keeps it in
every case but these:

* the domain is being flushed,
* the line came with an AXI error,
* the domain has lost its slot, its map entry or its columns of the line's
  chunk since the read looked up the line,
* every way of the domain's columns of the set holds an uncorrectable entry.

Dirty data that answers a BACK_INV is written into the LLC only if the LLC
holds the line, and is written to memory otherwise. A line is placed only in
a column that the domain owns. A dirty LLC victim is written to memory, and a
clean victim is dropped. A filter victim is removed at once, and its line
gets BACK_INV snoops to all listed cores.

The victim is an invalid way of the domain's owned columns of the set if one
exists (the lowest such way). Otherwise each owned column offers one way from
its own pseudo-LRU state and the domain's own 16-bit LFSR chooses among the
offers. A way holding an uncorrectable entry is not chosen, and neither is a
filter entry whose line has an active tracker. A filter lookup that finds no
other way is turned back until a tracker retires. An LLC way whose data write
is still queued can be chosen, and its victim data is then taken from the
write queue. The LLC victim therefore depends only on the domain's own
entries, replacement state and LFSR, not on when earlier writes drain or how
far apart the domain's operations enter the pipeline. Which valid way is
chosen is not part of this specification. A reference model must accept any
owned, eligible way, and it can predict a hit exactly only where no eviction
in that set could have happened.

Read-hit latency
----------------

A read hit returns its first data beat exactly 9 cycles after it is issued
into the tag pipeline, for any domain, under any traffic, and whether or not
a migration is running. If the request is issued in cycle *t*, beat 0 is on
the data-out link in cycle *t* + 9 and beat 1 in cycle *t* + 10.

Issue is the cycle before the one in which ``obs_o.issue_valid`` and
``obs_o.issue_first`` are both high with the request's ``core`` and ``txn``. A
request can be issued more than once, because a pass can be returned to its
tracker and issued again. Each such issue is shown the same way, and the
latency counts from the issue whose pass hits. A pass of a read whose line is
in the LLC is returned only in these cases:

* the domain's LLC or filter block of the line's chunk is closed, by a
  migration window of the domain or by an owner write of one of the domain's
  blocks in that chunk (``obs_o.llc_any_closed`` or ``sf_any_closed`` is
  high),
* a back-invalidation entry of the line was created after the request's
  order check (its BACK_INV snoops follow on the snoop link).

In every other case the pass returns its data at the fixed latency, sends its
snoops first (no data from that pass), or completes with ERROR.

A read hit is the first pass of RD_SHARED, RD_UNIQUE or an UPGRADE handled as
RD_UNIQUE, whose line is in the LLC and whose row of the coherence table sends
no snoop. The same timing holds for a read pass that follows its snoops and
finds the line in the LLC, counted from that pass's issue, which the
observation port shows with ``issue_first`` low. The block books two
data-out credits and the two link cycles for a read before it issues it,
so neither credits nor other traffic can delay the data once it is issued. A
read hit returns its data even when its filter update must wait for a free
back-invalidation entry, and its tracker makes that update in a later pass.

Partitioning
------------

Each request carries a domain ID. Translation takes these steps, for the LLC
and the filter at the same time:

#. The domain CAM finds the resident slot that holds the domain ID.
#. The slot's chunk map gives, for the logical chunk number, a valid bit, a
   2-bit profile group and a physical chunk number. The LLC and the filter
   have a map each, indexed by their own logical chunk bits.
#. The owner table's row for the physical chunk gives the owner of each
   column. The domain's owned columns are the only ones compared, chosen as
   victims or updated.

A hit needs the tag, the logical chunk number and the valid bit to match in
an owned column. No access by one domain reads or changes the replacement
state, LFSR, entries or counters that another domain uses.

.. list-table:: Translation tables as software sees them
   :header-rows: 1

   * - Table
     - Entries (large build)
     - Entry fields
     - Reset value
   * - domain CAM
     - 16 slots
     - valid, domain ID (6 bits)
     - invalid
   * - LLC chunk map, filter chunk map
     - 16 slots x 128 logical chunks each
     - valid, profile group (2 bits), physical chunk (7 bits)
     - invalid (by the initialization sweep)
   * - LLC owner table, filter owner table
     - 128 chunks x 4 columns each
     - free, domain ID (6 bits)
     - free
   * - occupancy
     - one bit a block of each array
     - set when a line is placed in the block
     - clear

A block that a release or FLUSH_DOMAIN frees reads as free with domain 0
(0x40).

You read and write these tables through ``TBL_INDEX`` and ``TBL_DATA`` (see Table access in the
register map). A change to them takes effect in one cycle, so a lookup sees
a table wholly before or wholly after a change.

Rules for table writes
~~~~~~~~~~~~~~~~~~~~~~

Table access in the register map gives the conditions under which a table write is refused.
They rest on these rules:

* A live domain's map changes only through migration commits. You restore a
  map on a context switch while the slot's CAM entry is invalid, and you give
  the domain that you are restoring, so that the block can check that the
  domain owns a column of each mapped chunk.
* An owner entry that is not free names a domain of the build. The CAM takes
  no other domain, so a block given to one could never be used.
* An owner write needs an empty block. The occupancy bit is set when a line
  is placed in the block, and it is cleared only by a migration that releases
  the block or by FLUSH_DOMAIN. A block that once held a line therefore stays
  occupied after its lines are evicted.
* An owner write closes the block for at least one frame before it checks the
  occupancy bit. A lookup of the owning domain that needs the block in that
  time is turned back and issued again.

Error completions
~~~~~~~~~~~~~~~~~

A request is answered with ERROR on the completion link, and changes no cache,
filter, replacement, table or counter state, in the cases below. Each one is
logged.

.. list-table:: Requests answered with ERROR
   :header-rows: 1

   * - Cause
     - Requests
   * - the domain has no resident slot
     - all requests, WRITEBACK included
   * - the domain's map entry for the line is invalid, in the LLC or the filter
     - all requests
   * - the domain owns no column of the mapped physical chunk, in the LLC or
       the filter
     - all requests
   * - the domain is being flushed (FLUSH_DOMAIN)
     - RD_SHARED, RD_UNIQUE, UPGRADE
   * - the domain's uncorrectable mark is set for the line's chunk offset and
       the request misses in that array
     - RD_SHARED, RD_UNIQUE, UPGRADE, and WRITEBACK for a filter mark (see
       `Errors and ECC`_)

The first three are the partitioning errors. A read or upgrade refused
because its domain is being flushed gets its ERROR after the snoops that it
had already sent have been answered. A WRITEBACK is refused only at
its lookup, after its data has been pulled. It gets WB_PULL, sends its two
beats, and then gets ERROR, and its data is lost. The block logs the domain
and the line address, so that software can see the loss. You avoid it by
writing back a domain's private caches before you release its slot (see
`Software rules`_).

Memory port
-----------

The memory port is an AXI4 manager with 48-bit addresses, 256-bit data and
6-bit IDs. Each transaction moves one line.

.. list-table:: AXI4 request fields used by the block
   :header-rows: 1

   * - Signal
     - Value
   * - AxADDR
     - line address with bits 5:0 zero
   * - AxLEN
     - 1 (two beats)
   * - AxSIZE
     - 5 (32 bytes)
   * - AxBURST
     - INCR
   * - AxLOCK
     - 0
   * - AxCACHE
     - 0011 (normal, non-cacheable, bufferable)
   * - AxPROT
     - 010 (unprivileged, non-secure, data)
   * - AxQOS
     - 0
   * - WSTRB
     - all ones
   * - WLAST
     - set on beat 1

Beat 0 carries bytes 0 to 31 of the line. A read uses the number of its tracker
as its ID, and a write the number of its write-back buffer entry, so each ID
has at most one transaction outstanding. The memory may reorder responses of
different IDs and may interleave the read beats of different IDs. The block
holds RREADY and BREADY low until the first rising edge of ``clk_i`` with
``rst_ni`` high, and high from then on. The memory may apply any backpressure
on AW, W and AR, and it may take write data before or after its address.

The block reads a line when a read misses in the LLC and no core supplies the
data. It writes a line for a dirty LLC victim, a dirty line displaced by a
migration or swept by FLUSH_DOMAIN, dirty back-invalidation data that the LLC
does not hold, and write-back or snoop data that the LLC does not take (the
domain is being flushed, or the data misses at an LLC-marked offset).

Transactions of one line never overlap at the port. A read of a line is
issued only after all earlier writes of it have their write responses. A second
write of a line is issued only after the first has its write response. Writes
of one line reach the port in the order in which the block accepted their
data.

An error response (RRESP or BRESP other than OKAY) is logged with the line
address. A read error poisons the line. The requester gets the data with
``poison`` set, and the LLC does not keep the line. A write error is not
retried, and the memory's copy of the line is then unknown.

Migration and maintenance
-------------------------

The hypervisor pushes commands into the command queue through the register
port (see `Migration commands`_ for the fields). Commands run one at a time,
in queue order, and each gets one result.

.. list-table:: Commands
   :header-rows: 1

   * - Command
     - Effect
   * - MIGRATE
     - moves the domain's lines of ``lchunk`` from the source block to the
       destination block at the same chunk offsets, then writes the map entry
       {valid, ``group``, ``dst_chunk``} for ``lchunk`` if the domain is
       resident
   * - MIGRATE with release
     - as MIGRATE, and all other lines of the source block are displaced, so
       that at the commit the source block is freed or given to
       ``src_new_owner`` and its occupancy bit is cleared
   * - FLUSH_DOMAIN
     - writes back and drops all lines of the domain in both arrays,
       back-invalidates its filter entries, frees its blocks and makes it
       non-resident

Checks
~~~~~~

All checks are made before any block closes, so a command that passes its
checks always commits. A command that fails a check changes nothing and
completes with the first failing status in this list.

.. list-table:: Command checks in order, and their statuses (``cmd_status_e``)
   :header-rows: 1

   * - Order
     - Status
     - Code
     - The command is rejected when
   * - 1
     - ``CmdErrBudget``
     - 2
     - a MIGRATE names a domain whose resize budget is zero
   * - 2
     - ``CmdErrRule``
     - 1
     - the domain, a chunk, a column or ``src_new_owner`` (with release and
       ``free_src`` clear) is out of the build's range
   * - 3
     - ``CmdErrSlot``
     - 4
     - a filter MIGRATE or a FLUSH_DOMAIN names a domain that is not resident
   * - 4
     - ``CmdErrOwner``
     - 3
     - the source or the destination block is not owned by the domain
   * - 5
     - ``CmdErrRule``
     - 1
     - source and destination are the same block
   * - 6
     - ``CmdErrColumns``
     - 5
     - the destination is in another chunk and the domain owns another column
       of the source chunk besides the source block
   * - 7
     - ``CmdErrRule``
     - 1
     - the domain is resident and its map entry for ``lchunk`` is not valid
       or does not point to the source chunk
   * -
     - ``CmdOk``
     - 0
     - the command ran and committed

A MIGRATE that names a domain past the build fails check 2. FLUSH_DOMAIN is
checked only against steps 2 and 3. Each MIGRATE that commits
takes one unit from the domain's resize budget (``BUDGET[d]``), and
FLUSH_DOMAIN costs nothing. The budget is zero after reset, so no MIGRATE runs
until you set one. An LLC MIGRATE for a domain that is not resident moves the
lines and changes owners but writes no map entry. You then update your saved
copy of that domain's map.

Window
~~~~~~

An accepted MIGRATE waits, with both blocks open, until the eviction buffer is
empty and the back-invalidation entries reserved for migrations are all
free. Normal filter victims do not use that reserve. The migration then runs
a fixed schedule in the tag pipeline's migration slot (the last cycle of each
8-cycle frame), which is the same whatever the blocks hold:

#. The close slot closes both blocks at once, with no drain of the domain's
   operations in flight. From then on, any pass of the domain that looks up
   either block is returned to its tracker and issued again after the commit.
   Passes issued before the close slot have left the pipeline before the
   first row read.
#. For each chunk offset, the LLC schedule reads the source row and the
   destination row, and then gives each of the four ways of the source block
   two slots (read the line through the corrector and invalidate it, then
   write it into the destination). The filter schedule takes four slots an
   offset (two row reads and two row writes).
#. The commit slot writes the map entry, the owners and the occupancy bits
   together and opens both blocks.

A line of ``lchunk`` in the source block moves to an invalid way of the
destination block at the same offset and sets the destination block's
occupancy bit. A line that finds no invalid way there
is displaced. A displaced dirty line goes to the eviction buffer, and a clean
one is dropped. With release, the other lines of the source block are
displaced too. Displaced filter entries take reserved back-invalidation
entries, and their cores get BACK_INV snoops. A moved line is written
corrected at the destination, and a poisoned line stays poisoned. The
eviction buffer drains to memory while the window runs and after it, and the
window never waits on memory.

Each row read of a window checks the four ways of its block, and each error
that it finds is logged with the command's domain, the set and the way, and
with line address zero. A row read that finds an uncorrectable entry also
sets the domain's uncorrectable mark. An LLC row read writes a correctable
tag back corrected. A filter row read writes nothing back, and the moved copy
of a correctable filter entry is written corrected. A data error that a move
read finds is logged in the same way, with line address zero. An
uncorrectable entry is never moved:

* In a MIGRATE without release it stays where it is in the source block.
* In a MIGRATE with release and in the sweeps of FLUSH_DOMAIN it is
  invalidated. The line that an uncorrectable LLC tag may have held is not
  written to memory, and the cores that an uncorrectable filter entry may have
  listed get no BACK_INV, because the entry's address is unknown. The log
  entry of the row read that found it records this loss.

Hold time
~~~~~~~~~

The hold time of a migration is 8 cycles times the number of migration slots
in its schedule. It does not depend on the blocks' contents, on the domain's
traffic or on any other domain's traffic.

.. list-table:: Window length
   :header-rows: 1

   * - Build
     - LLC slots
     - LLC hold time (cycles)
     - Filter slots
     - Filter hold time (cycles)
   * - large, small
     - 1 + 16 x (2 + 2 x 4) + 1 = 162
     - 1,296
     - 1 + 16 x 4 + 1 = 66
     - 528
   * - proof
     - 1 + 2 x (2 + 2 x 2) + 1 = 14
     - 112
     - 1 + 2 x 4 + 1 = 10
     - 80

``obs_o.llc_blocks_closed`` (or ``sf_blocks_closed`` for a filter command)
rises two cycles after the close slot and falls two cycles after the first
migration slot that follows the commit slot, because the port is registered.
For each accepted command it is high for exactly the hold time above, in one
run of consecutive cycles. A command is checked only after the previous
command's hold has ended, so the runs of two commands never join, even with a
filter command right behind an LLC one. It does not rise for a rejected
command, for an owner write or for FLUSH_DOMAIN. ``HOLD`` reports the hold
time of the last window.

FLUSH_DOMAIN
~~~~~~~~~~~~

FLUSH_DOMAIN takes a time that depends on the domain's blocks and on the work
that it had in flight when it was closed, but not on what the domain sends
afterwards. It runs these steps:

#. It closes the domain to allocation. From then on, the domain's reads and
   upgrades complete with ERROR. A read or upgrade that sent its snoops
   before the close gets ERROR at its next pass, unless a snooped core
   answered DATA. It is then granted with that data (S for RD_SHARED, M
   otherwise), and an RD_SHARED's data is written in place on an LLC hit and
   to memory otherwise. Its write-backs are pulled, written in place on an
   LLC hit, and otherwise written to memory without allocating.
#. Two frames after the close slot, when the close has settled, it notes
   every active tracker of the domain and waits until each of them has
   retired. A tracker that the domain gets later sees the closed domain in
   every pass, so it is answered as in step 1 and is not waited for. A noted
   read hit whose filter update was deferred makes that update before it
   retires.
#. It back-invalidates all filter entries of the domain and waits for the last
   answer. Each entry's BACK_INV snoops go to the cores that it listed when
   the flush read it, so a core whose WRITEBACK of the line completed since
   then gets one and answers NO_COPY. Dirty data is written into the LLC if
   the LLC holds the line, and to memory otherwise.
#. It sweeps the domain's LLC blocks one at a time. Every valid line, clean or
   dirty, is written to memory through the eviction buffer and invalidated.
   The swept block stays open, so a write-back that updates a line in place
   during the sweep is not lost.
#. It frees all blocks of the domain in both arrays, clears their occupancy
   bits, clears the domain's CAM entry and clears its uncorrectable marks.

After it, the domain is not resident, so its requests complete with ERROR
until you make it resident again. A WRITEBACK whose first pass comes after the
CAM entry is cleared completes with ERROR and is logged as
``ErrWbNonResident``, even when the flush's BACK_INV has already taken the
line's data from the core's write-back buffer.

The flush time, from the cycle in which the command leaves the queue to the
cycle in which its result is posted, is at most

   T = 64 + 4 x (F + L) + 547 x n\ :sub:`f` + 1,315 x n\ :sub:`l` + W

.. list-table:: Terms of the flush time
   :header-rows: 1

   * - Term
     - Meaning
   * - F, L
     - filter and LLC chunks of the build (128 and 128 large, 64 and 32 small)
   * - n\ :sub:`f`, n\ :sub:`l`
     - filter and LLC blocks that the domain owns
   * - 547, 1,315
     - for each block, its sweep window (528 or 1,296 cycles) with the
       alignment to the migration slot, the scan steps and the free slot
   * - W
     - the waits on work in flight: the eviction buffer and the migration
       reserve before the command starts (as for every command), the noted
       trackers, the BACK_INV answers before each filter block and after the
       last one, and the eviction buffer's writes to memory before each LLC
       block. Each pass of a noted tracker takes at most the pass-issue term
       of its kind below (1,179 cycles for the first pass of a read, 5,221
       for a fill, snoop-data or WRITEBACK pass), counted as at the
       observation port (below).

Each wait in W ends when work that existed at the close is done. It depends on
the answers of memory and of the domain's cores, and on the shared
back-invalidation entries. A noted tracker whose filter update was deferred
(see `Read-hit latency`_) waits for a free entry among the 16 shared
back-invalidation entries, which other domains' filter victims hold until
their own cores answer. A flush of a domain whose read hit deferred its filter
update can therefore last as long as other domains' cores take to answer their
BACK_INV snoops. Requests that arrive after the close can only compete with
the noted trackers for shared resources. The outbound completion link, the
memory read requests and the write-back buffer are granted round-robin among
the trackers, so each grant of these that a noted tracker needs waits behind
at most one grant of each other tracker, however many requests the domain
sends. Each pass of a noted tracker issues within the term of its kind in the
table below, whatever the domain sends, unless an older overtaken pass keeps
it back. That pass can belong to another domain, and its own wait then adds to
W.

A tracker pass is ready from the cycle in which its tracker asks to issue it.
Its resources are room in the write-back buffer and the write queue if it
books room, and two free data-out credits if it books data-out cycles. While
it waits, count the issue slots (cycles in which the tag pipeline takes a home
operation) in which it has its resources. Leave out the slots in which it is
held after a pass of its own domain, and those in which it is kept back by an
older pass that younger passes have overtaken K times while that older pass is
held or lacks its resources. Those slots count toward the older pass's own
wait, so a pass kept back in this way can wait for that pass as well. In the
remaining slots the other trackers and the back-invalidation passes that
became ready after it are granted at most (N - 1) + (K + 1) passes in total,
with N = 48 trackers and K = N - 1 = 47. That is 95 grants: at most one pass
of each other tracker that was already waiting, and at most K + 1 passes that
became ready after it. The pass issues within 2 x (N + K + 1) + 1 = 193 slots
in which it has its resources, held slots included. The bound has no
exceptions.

.. list-table:: Pass-issue terms (cycles from ready to issue)
   :header-rows: 1

   * - Pass
     - Term
     - Derivation
   * - books neither data-out cycles nor room (filter update, RD_UNIQUE
       snoop data)
     - 229
     - 193 slots, the migration slot in every frame (193 x 8 / 7, rounded
       up to 221) and one frame
   * - books data-out cycles (first pass of a read or upgrade)
     - 229 + 95 x 10 = 1,179
     - and at most 95 lines forwarded outside a booking meanwhile, each of
       which can refuse bookings for its own wait of 9 cycles (see
       `Transfer rules`_) and the cycle after it
   * - books room (fill, WRITEBACK's pass, RD_SHARED snoop data)
     - 229 + 96 x 52 = 5,221
     - and at most 96 intervals without write-queue room, one open when the
       pass becomes ready and one after each of the 95 grants that the wait
       allows, each ended within 52 cycles by the write queue's age limit
       of 32 cycles and its bubble (a room booking of another domain that
       issues while the pass is held after its own domain's tracker pass
       counts with that grant, because it can issue only if that grant
       left room, so the two open at most one interval)

The term of a pass that books room assumes that the write-back buffer is not
full. While it is, the pass also waits for memory's write responses, which
free its entries.

At the observation port a pass appears within its term of the cycle in which
it became ready. If an older overtaken pass kept it back, its term counts
from the cycle in which the last such pass issued instead. A pass that books
data-out cycles also waits in the cycles in which the block lacks its two
data-out credits, which the terms leave out. The ports do not show the
block's room or data-out credits, so a check of the grant count that counts
every slot is stricter than the bound.

Profile counts
--------------

Each domain has ten counters: accesses and misses over all its lookups, and
accesses and misses for each of the four profile groups. The group is the one
in the LLC map entry that the lookup used. The group field of a filter map
entry is stored and read back but counts nothing. Each RD_SHARED, RD_UNIQUE, UPGRADE and
WRITEBACK is counted once as an access, on its first pass that is neither
turned back nor answered with ERROR. It is counted as a miss when that pass
misses in the LLC. Later passes of the same request are not counted, and no
request is lost or counted twice across the end of an interval (see
`Profiling`_ for the interval and the snapshots).

Errors and ECC
--------------

LLC tags, filter entries and data are protected by SECDED codes. Data uses a
(72,64) code on each 64-bit word. Errors are looked for only in ways that the
looking-up domain owns, so a lookup never reports or repairs another domain's
entries.

.. list-table:: ECC policy
   :header-rows: 1

   * - Event
     - What the block does
     - Log kind
   * - correctable LLC tag or filter entry
     - uses the corrected entry and writes it back in the same pass
     - ``ErrTagCorrected``, ``ErrSfCorrected``
   * - uncorrectable LLC tag or filter entry
     - the way never hits and is never a victim. The domain's mark for that
       array and chunk offset is set. The way is invalidated when its block
       changes owner, or by a window with release or a flush sweep (see
       `Window`_).
     - ``ErrTagUncorrected``, ``ErrSfUncorrected``
   * - correctable data word
     - returns the corrected line and writes it back corrected through the
       write queue
     - ``ErrDataCorrected``
   * - uncorrectable data word
     - returns the line with ``poison`` set on both beats. The line stays
       poisoned when it is moved.
     - ``ErrDataUncorrected``
   * - poisoned dirty line written to memory
     - writes the data as it is, because AXI carries no poison
     - ``ErrPoisonToMemory``
   * - AXI error response
     - see `Memory port`_
     - ``ErrAxiResponse``

The uncorrectable mark is kept for each array, domain and chunk offset. It is
set by any lookup or window row read that finds an uncorrectable entry in a way
that the domain owns. While it is set, the domain's reads that miss in that
array at that chunk offset, in any chunk, complete with ERROR. The entry that
was lost may have held the only current copy of a line or the list of its
sharers, so memory may be stale for that line. A WRITEBACK from the owner is
accepted at an LLC-marked offset, because the core holds the newest data. It is
written in place on an LLC hit and to memory, without allocating, on a miss.
Dirty data that answers a SNP_SHARED is handled in the same way when the mark
is set after the read's first pass. A read whose data has already been sent
when its filter entry is written (after dirty data from a snooped owner, or
after an LLC hit that found no filter way) and that then misses in the filter
at a filter-marked offset completes without a filter entry. The requester's
copy is then not listed, as with a lost entry. The read does not wait for a
way, because only a command can invalidate an uncorrectable entry. A WRITEBACK that misses in the filter at a
filter-marked offset has its pulled data dropped and completes with ERROR,
because the block cannot tell whether the core still owns the line, and the
loss is logged with the line address.
Only FLUSH_DOMAIN clears the mark.

Each error event is counted and logged with its kind, domain, set, way and
line address where they apply (see `Error logs`_). A lookup logs a corrected
tag or filter entry with that entry's own line, which can differ from the
line that the request looks for. An uncorrectable entry's line is unknown, so
its log holds line address zero. Events of other kinds are
logged the same way:

.. list-table:: Other logged events
   :header-rows: 1

   * - Log kind
     - Event
   * - ``ErrWbNonResident``
     - a WRITEBACK from a domain without a resident slot was refused
   * - ``ErrRequest``
     - another request answered with ERROR
   * - ``ErrRegister``
     - a register access refused with PSLVERR, or a command rejected by a check

Reset and initialization
------------------------

``rst_ni`` may be asserted at any time and must be released synchronously to
``clk_i``. Reset clears all control state. RAM contents are not reset. While
``rst_ni`` is low, all valid and credit outputs, RREADY, BREADY, PREADY and
``irq_o`` are low.

After reset the block sweeps all tag, filter, replacement, chunk map and
profile counter rows to their initial values, one row a cycle and all arrays
at once. The sweep takes as many cycles as the deepest array has rows. If you
count the first rising edge of ``clk_i`` with ``rst_ni`` high as edge 1, the
sweep of *N* rows ends at edge *N*, and each inbound link's first credit pulse
follows at edge *N* + 1.

.. list-table:: Initialization sweep
   :header-rows: 1

   * - Build
     - Deepest arrays
     - Sweep (cycles)
   * - large
     - LLC tags, filter, chunk maps (2,048 rows)
     - 2,048
   * - small
     - filter (1,024 rows)
     - 1,024
   * - proof
     - LLC tags, filter, chunk maps (8 rows)
     - 8

No port accepts a transfer while the logic behind it is in reset or
initializing. The inbound mesh links give no credit until the sweep has
finished, and then hand out their full credit counts, one pulse a cycle on
consecutive cycles. Register accesses that need the tables, the command queue
or the snapshots wait with PREADY low until then (see `Wait states`_). The
block issues no AXI transaction and no snoop, completion or data flit before it
has received a request.

The block has one clock and one reset, so a reset of the block is a reset of
all of it. A reset in mid-traffic drops everything in flight, as a power-on
reset does.

.. list-table:: What a reset of the block does at each port
   :header-rows: 1

   * - Port
     - Effect
   * - inbound mesh links
     - all accepted requests, responses and data beats are forgotten. A message
       cut by reset (one beat of a line) is dropped. Credits that the mesh
       stop holds are void, and the block hands out a full set again after the
       sweep.
   * - outbound mesh links
     - the block's credits are cleared. A data line cut after beat 0 is never
       completed. Snoops and completions that were due are never sent.
   * - AXI
     - outstanding reads and writes are abandoned, and a write burst may be
       cut between its beats. The block may reuse any ID after reset.
   * - APB
     - an access whose setup phase was sampled before edge 1 completes at
       edge 2 with PSLVERR, changes nothing and is logged as an
       ``ErrRegister`` event with its offset. Writes accepted before reset
       are lost with the rest of the control state.
   * - ``irq_o``
     - low, and all status bits and logs are cleared

For this reason the mesh stop and the memory controller's AXI port must be
reset together with the block. Otherwise the mesh stop keeps credits and half
messages that the block no longer knows, and the memory controller returns
responses to IDs that the block has reused. The contents of the LLC and the
filter are lost, including dirty lines, so the cores' private caches must be
reset or invalidated with the block. If the data must survive, flush all
domains before you reset the block.

Software rules
--------------

The block keeps isolation whatever software does, but the data of a domain
stays correct only if the hypervisor keeps these rules:

#. Restore a map exactly as you saved it, updated by any LLC migrations that
   you ran for the domain while it was not resident. A map that differs leaves
   lines unreachable. Before you write a valid CAM entry for a slot, restore
   both of the slot's maps for the new domain. After a FLUSH_DOMAIN, restore
   them again before you make the domain resident, in the slot that it held
   too. Every entry that is valid when the CAM entry is written must have
   been written with that domain as the restore domain since the slot last
   held another domain and since the domain's last flush. An entry left
   valid from before must be written again, as invalid if the domain does not
   map that chunk. The flush frees every block of the domain, so an entry
   restored before the flush ended can point to a chunk that the domain no
   longer owns, and its requests there complete with ERROR. The block checks
   each restore against the owner table but does not check the CAM write
   against the maps.
#. Before you release a domain's slot, wait until all of its requests have
   completed, write back its private caches and wait for all WB_DONE
   completions. A read still in flight when its slot is released can be
   granted without a filter entry for its requester. A WRITEBACK from a
   domain that is not resident is refused and its data is lost.
#. Before you migrate a logical chunk to another chunk, gather the domain's
   columns of the source chunk into one block. Use one MIGRATE inside the
   chunk for each logical chunk mapped there, the last one with release, so
   that the emptied column is freed. A logical chunk's lines can sit in any
   column that the domain owns in its chunk, and a migration to another chunk
   moves only those of the source block.
#. Do not take away a domain's last column of a chunk that one of its map
   entries points to, from the time you restore the entry until the domain
   leaves its slot. This covers owner writes and MIGRATE with release whose
   source chunk other map entries of the domain still point to. If you break
   the rule, the domain's requests to that chunk complete with ERROR.
#. Give a block to a domain by an owner write only while the block is empty.
   Before a migration into a block, the block must be owned by the domain.
#. Keep each physical line in one domain. Domains share no memory, and before
   memory passes to another domain, flush the old domain's lines.
#. Keep the sum of the tracker reservations at or below the number of
   trackers. A write that exceeds it is refused.

Requests that meet
------------------

This table gives the outcome wherever requests can meet on one address or one
resource. Where it says the order is free, either order is correct and a
reference model must accept both.

.. list-table:: Outcomes of concurrent requests
   :header-rows: 1

   * - Case
     - Outcome
   * - two requests to one line
     - served one at a time in arrival order on the request link. The second
       starts after the first's tracker has finished (see `Per-address
       order`_).
   * - requests to different lines
     - order free
   * - a snoop against a core's WRITEBACK of the same line
     - whichever request reached the block first is served first. If the read
       came first, the core answers its snoop from the write-back buffer
       (DATA, ``keep_shared`` 0), and the later WRITEBACK finds the core no
       longer the owner, so its data is pulled and discarded. If the
       WRITEBACK came first, its data reaches the LLC and the read is served
       from there.
   * - a back-invalidation against a WRITEBACK of the same line that has
       been pulled but has not yet looked up the line
     - the BACK_INV snoop is sent without waiting for the write-back. The
       core answers DATA from its write-back buffer, and that data is written
       into the LLC on a hit and to memory otherwise. The write-back waits
       behind the entry, then finds no filter entry and is discarded with
       WB_DONE. At a filter-marked offset it gets ERROR instead, as
       `Errors and ECC`_ gives, because the block cannot tell this case
       from a lost entry.
   * - BACK_INV against an UPGRADE of the same line
     - the UPGRADE waits behind the back-invalidation entry. The core answers
       BACK_INV with NO_COPY, and the UPGRADE then finds the core not listed
       and is handled as RD_UNIQUE, so the core receives data with grant M.
   * - a request against a migration window on its block
     - a pass that looks up a closed block is issued again after the commit
       and then uses the new map. Passes that looked up before the close slot
       complete normally. A fill for a closed block goes to the requester at
       once and is placed in the LLC after the commit. Write-back and
       back-invalidation data for a closed block wait until the commit. A
       WRITEBACK turned back this way keeps the data that it pulled and is
       not pulled again. A pass turned back by an owner write is
       issued again when the owner write reopens the block. Data and states
       are as if the request had arrived after the commit, except for a
       request that sent its snoops before the close. It keeps their outcome
       and is granted after the commit. The BACK_INV round of its line's
       displaced entry follows its completion and goes to the cores that the
       entry listed at the close.
   * - a request of another domain during a window
     - not affected, because only the migrating domain owns the two blocks
   * - a register-port table access against a migration
     - served or held as `Wait states`_ gives. Each access sees the tables
       wholly before or wholly after the commit.
   * - a fill against a later request to the same line
     - the later request waits for the fill's tracker and then hits the filled
       line if the LLC kept it (see `Fills and allocation`_)
   * - a fill against a later request to another line of the set
     - order free
   * - the write queue against reads
     - a read of a line with a queued write returns the queued data. A newer
       write of a line cancels an older queued write of it. A migration's
       source read takes the queued write of that way and cancels it.
   * - an owner write against an allocation in flight
     - the owner write closes the block first and checks occupancy at least a
       frame later, after all passes that read the old owner have written. If
       a line was placed, the write is refused with PSLVERR.
   * - a command against another command
     - run one at a time in queue order
   * - a CAM write against requests of that domain in flight
     - passes that read the CAM before the write use the old entry, later
       passes the new one
   * - the end of a profiling interval against lookups
     - each lookup is counted in one interval only
   * - memory reads and writes of one line
     - never overlap (see `Memory port`_)

Limits of isolation
-------------------

The lookup path is isolated. Given the same sequence of a domain's operations
entering the tag pipeline, its hits, misses, LLC victims, data and window
lengths are the same whatever other domains do. In particular, whether a
memory fill is kept, and which victim it takes, depend only on the domain's
own state and operations. When an operation enters the pipeline can still
depend on other domains, because they share these resources:

* the request queue and its credits,
* the tag pipeline's issue slots, granted oldest pass first within the wait
  bound of `FLUSH_DOMAIN`_. A pass is never issued in the cycle right after a
  pass of its own domain, and that cycle goes to a pass of another domain,
* the shared pool of trackers beyond each domain's reservation, which is
  closed while a raised reservation waits for free trackers,
* the write-back buffer and the data array's write queue,
* the 16 shared back-invalidation entries, which a read hit needs for a
  deferred filter update and which a flush of its domain then waits for,
* the mesh links, their credits and the data-out link bookings,
* the AXI port and the memory behind it,
* the command queue, the eviction buffer and the back-invalidation reserve,
  which decide when a migration can start (not how long it holds its blocks).

This port and resource contention is a known limit of non-interference. The
write-back buffer and the write queue only delay the issue of a pass that can
place a line (see `Fills and allocation`_). They never decide whether the
line is kept or which victim it takes.

Two of these resources can still change an outcome for a domain:

* A pass that needs a valid filter victim and finds all 16 shared
  back-invalidation entries busy is turned back and issued again. The
  domain's later passes to the same filter set can take their victims in the
  meantime, so which filter entries the domain loses, and which of its cores
  get BACK_INV, can depend on another domain's filter misses.
* A read hit whose data word had a correctable error writes the corrected
  line back only while the write queue has room to spare. Whether the
  domain's next read of that line logs the error again can therefore depend
  on another domain's traffic. The data returned is the same either way.

A migration window of the domain itself can also end with different lines in
the LLC. A fill that lands before the close slot is placed and may then be
displaced by the window, while a fill that meets the closed block is placed
after the commit, possibly over another of the domain's lines. Which of the
two happens to a fill in flight at the close depends on memory latency and
issue arbitration, which other domains load.

Performance targets
-------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Value
   * - read-hit latency, issue to first beat
     - constant (see `Read-hit latency`_)
   * - lookups, all-hit random traffic
     - 7 per 8 cycles
   * - clean read misses, 80-cycle memory
     - at least 0.4 per cycle
   * - spread of migration hold times
     - zero

The all-hit traffic is an equal mix of reads (RD_SHARED or RD_UNIQUE of lines
that no other core holds) and WRITEBACKs of lines that the requester holds
modified, all hitting in the LLC, from several domains. The block never issues
two passes of one domain in adjacent cycles, so the traffic of one domain
alone gets at most 4 lookups in 8 cycles. Read hits alone cannot pass 0.5 lookups a
cycle, because each returns two beats on one data-out link, and the
read-only figure is reported beside the target.

Register port
-------------

.. include:: registers.rst
   :start-line: 2
