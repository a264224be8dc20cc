=====================
Appleby-LLC interface
=====================

Appleby-LLC is the shared last-level cache of a 32-hart RISC-V chip and the
home agent of its coherent protocol. It is built of slices, 8 by default, and
every 64-byte line of the 48-bit physical address space has exactly one home
slice. A slice is 16-way set-associative, inclusive of the harts' private
caches, and keeps a 32-bit sharer vector with every line, so it knows each
private copy. The private caches are MESI. The home keeps its own five states
per line (I, S, E, O and M) and forwards a read of an exclusive line from the
owner to the reader, keeping a copy of the data, so dirty data stays on chip
until the slice evicts it.

Each slice has one endpoint of the chip's mesh with request, snoop, response
and data channels, and its own AXI4 master to memory. One APB4 port serves the
registers of the whole cache. Everything runs on one clock near 480 MHz with
one active-low reset.

Three features are specific to this cache:

* Partitioning. Every hart belongs to one of 8 partitions, set over APB, and
  has a 16-bit way mask in each slice, set by a message from the hart. Hits
  may use any way, but a fill allocates only within the mask of the hart it is
  made for. Each partition may hold at most its quota of a slice's 48
  request trackers, so one stream cannot starve the others.
* Stash. A hart can push a full line to another hart. The home invalidates
  every private copy, writes the line dirty into the target hart's ways and
  offers it to the target's private cache, which may accept or decline.
* Far atomics. A hart can have the home slice perform a RISC-V AMO of 4 or
  8 bytes on a line. The slice takes every private copy away, computes in its
  own copy and returns the old value, so a counter or lock shared by many
  harts stays in the slice instead of moving between private caches.

This document specifies what you see at the ports and registers of the block
(``apl_llc``) and of one slice (``apl_slice``). You can write the reference
model and the tests from it without reading the RTL. Where this document and
the RTL disagree, this document decides which one is fixed.

Configuration
=============

.. list-table:: Parameters
   :header-rows: 1
   :widths: 18 22 60

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_SLICES``
     - 8
     - Number of slices, 2, 4 or 8. ``S`` = log2(``NUM_SLICES``)
   * - ``SETS``
     - 2,048
     - Sets per slice, a power of two. ``SET_W`` = log2(``SETS``)
   * - ``STASH_EN``
     - 1
     - Stash engine built. At 0 a Stash is answered with an error
   * - ``ECC_EN``
     - 1
     - SECDED on the directory and the data array built
   * - ``QUOTA_EN``
     - 1
     - Tracker quotas built. At 0 no request is ever refused
   * - ``AMO_EN``
     - 1
     - Atomic unit built. At 0 every Atomic is answered with an error Comp
       at decode and changes nothing
   * - ``SLICE_ID``
     - (slice only)
     - Slice number of an ``apl_slice``, 0 to ``NUM_SLICES`` - 1

The following sizes are fixed.

.. list-table:: Fixed sizes
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Value
   * - Physical address, line
     - 48 bits, 64 bytes (line address 42 bits)
   * - Ways per set
     - 16
   * - Harts, hart ID
     - 32, 5 bits
   * - Partitions
     - 8 (partition number 3 bits)
   * - Request trackers per slice
     - 48
   * - Eviction trackers per slice
     - 16
   * - Writeback buffer entries per slice
     - 16
   * - Requester transaction ID
     - 6 bits
   * - Data flit, AXI data
     - 256 bits, so a line is two beats
   * - Mesh buffer depth per inbound channel
     - 16 flits (REQ, RSP in and DAT in each)

The default build is 8 slices of 2 MiB (16 MiB in all). Tests run the test
configuration: 2 slices of 256 KiB (``NUM_SLICES`` = 2, ``SETS`` = 256) and
8 harts with IDs 0, 5, 9, 14, 18, 23, 27 and 31, so both ends of the sharer
vector are used. The RTL always has 32 hart IDs. CI also builds and tests
``STASH_EN`` = ``ECC_EN`` = ``QUOTA_EN`` = ``AMO_EN`` = 0. Bits 0 to 3 of
``OPTIONS`` show which options a build has (see `Registers`_).

Ports
=====

apl_llc
-------

Per-slice ports are flattened. Slice ``s`` uses bit ``s`` of a one-bit port
and bits ``[s*W +: W]`` of a port of width ``NUM_SLICES*W``.

.. list-table:: Ports of apl_llc
   :header-rows: 1
   :widths: 24 8 26 42

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Reset, active low, asserted asynchronously
   * - ``req_valid_i``
     - in
     - ``NUM_SLICES``
     - REQ flit valid
   * - ``req_flit_i``
     - in
     - ``NUM_SLICES`` x 91
     - REQ flit
   * - ``req_crd_o``
     - out
     - ``NUM_SLICES``
     - REQ credit return, one credit per cycle high
   * - ``rspi_valid_i``
     - in
     - ``NUM_SLICES``
     - RSP in flit valid
   * - ``rspi_flit_i``
     - in
     - ``NUM_SLICES`` x 15
     - RSP in flit
   * - ``rspi_crd_o``
     - out
     - ``NUM_SLICES``
     - RSP in credit return
   * - ``dati_valid_i``
     - in
     - ``NUM_SLICES``
     - DAT in flit valid
   * - ``dati_flit_i``
     - in
     - ``NUM_SLICES`` x 272
     - DAT in flit
   * - ``dati_crd_o``
     - out
     - ``NUM_SLICES``
     - DAT in credit return
   * - ``snp_valid_o``
     - out
     - ``NUM_SLICES``
     - SNP flit valid
   * - ``snp_flit_o``
     - out
     - ``NUM_SLICES`` x 67
     - SNP flit
   * - ``snp_crd_i``
     - in
     - ``NUM_SLICES``
     - SNP credit return from the mesh
   * - ``rspo_valid_o``
     - out
     - ``NUM_SLICES``
     - RSP out flit valid
   * - ``rspo_flit_o``
     - out
     - ``NUM_SLICES`` x 22
     - RSP out flit
   * - ``rspo_crd_i``
     - in
     - ``NUM_SLICES``
     - RSP out credit return
   * - ``dato_valid_o``
     - out
     - ``NUM_SLICES``
     - DAT out flit valid
   * - ``dato_flit_o``
     - out
     - ``NUM_SLICES`` x 278
     - DAT out flit
   * - ``dato_crd_i``
     - in
     - ``NUM_SLICES``
     - DAT out credit return
   * - ``link_up_o``
     - out
     - ``NUM_SLICES``
     - The slice has started to return credits (see `Reset and link-up`_)
   * - ``m_axi_awid``
     - out
     - ``NUM_SLICES`` x 4
     - AXI write address ID, the writeback buffer entry
   * - ``m_axi_awaddr``
     - out
     - ``NUM_SLICES`` x 48
     - AXI write address, line aligned
   * - ``m_axi_awlen``
     - out
     - ``NUM_SLICES`` x 8
     - Always 1 (two beats)
   * - ``m_axi_awsize``
     - out
     - ``NUM_SLICES`` x 3
     - Always 5 (32 bytes)
   * - ``m_axi_awburst``
     - out
     - ``NUM_SLICES`` x 2
     - Always INCR (1)
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - ``NUM_SLICES`` each
     - AXI write address handshake
   * - ``m_axi_wdata``
     - out
     - ``NUM_SLICES`` x 256
     - AXI write data
   * - ``m_axi_wstrb``
     - out
     - ``NUM_SLICES`` x 32
     - Always all ones
   * - ``m_axi_wlast``
     - out
     - ``NUM_SLICES``
     - High on the second beat
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - ``NUM_SLICES`` each
     - AXI write data handshake
   * - ``m_axi_bid``
     - in
     - ``NUM_SLICES`` x 4
     - AXI write response ID
   * - ``m_axi_bresp``
     - in
     - ``NUM_SLICES`` x 2
     - AXI write response
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - ``NUM_SLICES`` each
     - AXI write response handshake
   * - ``m_axi_arid``
     - out
     - ``NUM_SLICES`` x 6
     - AXI read address ID, the request tracker (0 to 47)
   * - ``m_axi_araddr``
     - out
     - ``NUM_SLICES`` x 48
     - AXI read address, line aligned
   * - ``m_axi_arlen``
     - out
     - ``NUM_SLICES`` x 8
     - Always 1 (two beats)
   * - ``m_axi_arsize``
     - out
     - ``NUM_SLICES`` x 3
     - Always 5 (32 bytes)
   * - ``m_axi_arburst``
     - out
     - ``NUM_SLICES`` x 2
     - Always INCR (1)
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - ``NUM_SLICES`` each
     - AXI read address handshake
   * - ``m_axi_rid``
     - in
     - ``NUM_SLICES`` x 6
     - AXI read data ID
   * - ``m_axi_rdata``
     - in
     - ``NUM_SLICES`` x 256
     - AXI read data
   * - ``m_axi_rresp``
     - in
     - ``NUM_SLICES`` x 2
     - AXI read response
   * - ``m_axi_rlast``
     - in
     - ``NUM_SLICES``
     - AXI last read beat
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - ``NUM_SLICES`` each
     - AXI read data handshake
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 16
     - APB byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - APB write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - APB write strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - APB read data
   * - ``s_apb_pready``
     - out
     - 1
     - APB ready
   * - ``s_apb_pslverr``
     - out
     - 1
     - APB error
   * - ``irq_o``
     - out
     - 1
     - Interrupt, a level, high while an enabled slice has an error logged
       (see `Error log and interrupt`_)

The AXI port has no lock, cache, protection, QoS, region or user signals. The
testbench ties the memory model's inputs for them to their AXI4 defaults.

apl_slice
---------

``apl_slice`` has the parameters ``NUM_SLICES``, ``SETS``, ``SLICE_ID``,
``STASH_EN``, ``ECC_EN``, ``QUOTA_EN`` and ``AMO_EN``. Its mesh, ``link_up_o``
and AXI ports have the names and per-slice widths of the ``apl_llc`` ports
above, without the ``NUM_SLICES`` factor. A slice testbench drives the
following ports besides them.

.. list-table:: Other ports of apl_slice
   :header-rows: 1
   :widths: 24 8 14 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_async_n``
     - in
     - 1
     - Reset, active low, asserted and released asynchronously (the
       ``apl_llc`` port ``rst_n``)
   * - ``rst_meta_n``
     - in
     - 1
     - First stage of the reset release, active low, released synchronously
       to ``clk``. The slice registers it once more and releases its logic
       one clock edge later
   * - ``cfg_hart_part_i``
     - in
     - 96
     - Partition of each hart, bits ``[3*h +: 3]`` for hart ``h``
   * - ``cfg_quota_i``
     - in
     - 48
     - Tracker quota of each partition, bits ``[6*p +: 6]`` for partition
       ``p``, 1 to 48

The partition flush walk of a slice is started and watched through the ports
below, which ``apl_llc`` drives from ``FLUSH_CTRL_s`` and reads into
``FLUSH_STATUS_s``.

.. list-table:: Partition flush ports of apl_slice
   :header-rows: 1
   :widths: 24 8 14 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``flush_start_i``
     - in
     - 1
     - One-cycle pulse that starts a walk. Must be low while
       ``flush_busy_o`` is high
   * - ``flush_flush_i``
     - in
     - 1
     - 1 = flush (write back and invalidate), 0 = clean (write back and
       keep)
   * - ``flush_by_part_i``
     - in
     - 1
     - 1 = lines whose stored partition is ``flush_part_i``, in any way.
       0 = every valid line in the ways of ``flush_ways_i``
   * - ``flush_part_i``
     - in
     - 3
     - Partition of a walk by partition
   * - ``flush_ways_i``
     - in
     - 16
     - Ways of a walk by way
   * - ``flush_busy_o``
     - out
     - 1
     - A walk is in progress
   * - ``flush_done_o``
     - out
     - 1
     - One-cycle pulse when the walk ends

The fields must stay stable from the start pulse to the done pulse.

The other ports between a slice and ``apl_regs`` carry counter events, error
reports, error injection, and the contents and clearing of the fence and
poisoned-line tables. Their formats are internal to ``apl_llc``, and a slice
testbench ties their inputs (``inj_*``, ``fence_clear_*`` and
``poison_clear_*``) to zero.

Address fold
============

A requester picks the home slice of byte address ``A`` from its line address
``L`` = ``A[47:6]``. ``L`` is cut into ``S``-bit chunks from bit 0 upward
(chunk ``i`` is ``L[S*i +: S]``, and the top chunk is padded with zeros). The
home slice is the XOR of all chunks. With 2 slices this is the parity of
``L``.

A slice stores only the set and the tag of a line:

* the set is ``L[S+SET_W-1:S]``,
* the tag is ``L[41:S+SET_W]``.

The slice rebuilds the low ``S`` bits as its own ``SLICE_ID`` XORed with the
fold of the chunks above chunk 0, so ``L[S-1:0]`` = ``SLICE_ID`` XOR chunk 1
XOR chunk 2 and so on. Every address that the slice puts on AXI is
``{L, 6'b0}`` rebuilt in this way.

.. list-table:: Bit ranges of the byte address
   :header-rows: 1
   :widths: 28 24 24 24

   * - Configuration
     - Slice chunk 0
     - Set
     - Tag
   * - Default (8 slices, 2,048 sets)
     - ``A[8:6]``
     - ``A[19:9]`` (11 bits)
     - ``A[47:20]`` (28 bits)
   * - Test (2 slices, 256 sets)
     - ``A[6]``
     - ``A[14:7]`` (8 bits)
     - ``A[47:15]`` (33 bits)

Example with 8 slices. Take ``A`` = 0x0000_1234_5678, so ``L`` = 0x48D159
(the byte offset 0x38 is dropped). From bit 0 upward its 3-bit chunks are 1,
3, 5, 0, 5, 1, 2 and 2, and the chunks above are zero. Their XOR is 3, so the
line lives in slice 3. The set is ``L[13:3]`` = 0x22B (555) and the tag is
``L[41:14]`` = 0x123. To rebuild the address, slice 3 folds the chunks above
chunk 0 (3 XOR 5 XOR 0 XOR 5 XOR 1 XOR 2 XOR 2 = 2) and gets ``L[2:0]`` = 3
XOR 2 = 1, which matches.

Example with 2 slices. The same address has 10 bits set in ``L``, an even
number, so it lives in slice 0. The set is ``L[8:1]`` = 0xAC (172) and the
tag is ``L[41:9]`` = 0x2468. ``L[41:1]`` has 9 bits set, so slice 0 rebuilds
``L[0]`` = 0 XOR 1 = 1, which matches.

.. list-table:: More examples
   :header-rows: 1
   :widths: 25 25 25 25

   * - Address
     - ``L``
     - 8 slices: slice, set, tag
     - 2 slices: slice, set, tag
   * - 0x0000_0000_0040
     - 0x1
     - 1, 0x0, 0x0
     - 1, 0x00, 0x0
   * - 0x0000_0000_01C0
     - 0x7
     - 7, 0x0, 0x0
     - 1, 0x03, 0x0
   * - 0x0000_0000_0200
     - 0x8
     - 1, 0x1, 0x0
     - 1, 0x04, 0x0
   * - 0x0000_0000_8000
     - 0x200
     - 1, 0x40, 0x0
     - 1, 0x00, 0x1
   * - 0xFFFF_FFFF_FFC0
     - 0x3FF_FFFF_FFFF
     - 0, 0x7FF, 0xFFF_FFFF
     - 0, 0xFF, 0x1_FFFF_FFFF

The mesh must deliver a request to the home slice of its line. A slice does
not check this, and the outcome of a request sent to another slice is not
specified.

Reset and link-up
=================

The block has one clock and one reset, so no part of it can be reset alone.
The mesh endpoint models, the harts' private caches and the AXI interface of
the memory model are reset together with the block. A reset discards every
line in the slices, every transaction, every flit in flight and every credit.
Dirty data held in the slices or the private caches is lost. The memory model
keeps its contents, but a line whose write was under way when reset was
asserted holds unknown data until it is next written.

``rst_n`` is asserted asynchronously. ``apl_llc`` releases its internal reset
at the second rising edge of ``clk`` at which ``rst_n`` is high, and the block
is in reset until then. The release passes two register stages: the first in
``apl_llc``, and the second in each slice and in the register block, each of
which drives the reset of its own unit alone. Every unit leaves reset at the
same edge. While the block is in reset:

* every inbound flit is ignored and no credit is returned,
* no flit is sent and every ``link_up_o`` bit is low,
* ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_rready``
  and ``m_axi_bready`` are low,
* ``s_apb_pready`` is low, so an APB transfer that has started waits.

The APB slave answers from the first cycle after reset. The testbench may start
an APB transfer in the first cycle in which ``rst_n`` is high, and the block
completes it normally once it has left reset. A transfer that began in reset
completes with ``PREADY`` in the second cycle after reset. After reset every
register holds its reset value and every hart's way mask is 0xFFFF in every
slice.

After reset each slice writes every directory row invalid, one set per cycle.
Only then does it return its inbound credits: 16 on each of REQ, RSP in and
DAT in, one per cycle per channel, starting in the same cycle on all three.
``link_up_o`` rises in the cycle of the first of these credits and stays high
until the next reset. It rises no later than 2 x ``SETS`` + 64 cycles after
the block leaves reset. Before ``link_up_o`` rises the mesh holds no credit, so
nothing can be sent to the slice.

Both ends of every channel hold zero credits after reset. The mesh may return
credits for SNP, RSP out and DAT out from the first cycle after reset, and may
hold at most 63 of a channel's credits unreturned at the slice at any time. A
slice sends nothing on a channel until it holds a credit for it.

Link layer
==========

Each channel is a valid bit and a flit. A flit is transferred in every cycle
in which its valid is high, with no ready. The sender must hold a credit for
the channel, and sending uses it up. The receiver returns one credit in each
cycle in which its credit output is high, and the sender can use it from the
next cycle. A flit sent without a credit is a protocol error, and its outcome
is not specified.

.. list-table:: Channels of a slice
   :header-rows: 1
   :widths: 14 12 14 60

   * - Channel
     - Direction
     - Flit bits
     - Messages
   * - REQ
     - in
     - 91
     - Requests from harts
   * - RSP in
     - in
     - 15
     - Snoop responses without data, CompAck, StashAccept, StashDecline
   * - DAT in
     - in
     - 272
     - Snoop responses with data, WriteData (a line or an atomic operand)
   * - SNP
     - out
     - 67
     - Snoops and StashOffer
   * - RSP out
     - out
     - 22
     - Comp, DataPull, RetryAck, CreditGrant
   * - DAT out
     - out
     - 278
     - CompData, AtomicData

The slice returns one REQ credit for every request that leaves its REQ
buffer. Requests leave the buffer one at a time, in arrival order, and a
request leaves it in its decode cycle. At most one credit is returned per
cycle on each channel, so credits owed for requests decoded while the 16
link-up credits are still going out are returned later, in order. The N-th REQ
credit after the 16 link-up credits belongs to the N-th decoded request, and
it is never returned before that decode. The slice consumes RSP in
and DAT in flits without waiting for any request, and returns their credits as
it consumes them.

A message is one flit, except that a line of data is two flits, beat 0
(bytes 0 to 31 of the line) and then beat 1 (bytes 32 to 63). The mesh keeps
the two beats of one line in order in both directions. Beats of different
lines may interleave on DAT in and on DAT out, and the slice does not
necessarily send the two beats of a line in consecutive cycles. The mesh keeps
REQ flits from one hart to one slice in order and promises no other order, so
the testbench may reorder every other message (between channels, and between
lines on one channel).

Flit formats
============

Bit 0 is the least significant bit. Every field is an unsigned number. The
``hart`` field of an inbound flit names the sending hart and that of an
outbound flit the receiving hart. A field that a message does not use (see
`Messages`_) is ignored by the receiver, and the sender may drive any value
in it.

.. list-table:: REQ flit (91 bits)
   :header-rows: 1
   :widths: 16 12 10 62

   * - Field
     - Bits
     - Width
     - Meaning
   * - op
     - [3:0]
     - 4
     - Request opcode
   * - hart
     - [8:4]
     - 5
     - Requesting hart
   * - txn
     - [14:9]
     - 6
     - Requester's transaction ID
   * - line
     - [56:15]
     - 42
     - Line address ``L``
   * - granted
     - [57]
     - 1
     - Granted resend of a refused request
   * - target
     - [62:58]
     - 5
     - Target hart of a Stash
   * - mask
     - [78:63]
     - 16
     - Way mask of a MaskUpdate, bit ``w`` allows way ``w``
   * - amo_op
     - [82:79]
     - 4
     - Operation of an Atomic
   * - amo_size
     - [84:83]
     - 2
     - Size of an Atomic, log2 of its byte count
   * - amo_offset
     - [90:85]
     - 6
     - Byte offset of an Atomic's operand within the line

.. list-table:: SNP flit (67 bits)
   :header-rows: 1
   :widths: 16 12 10 62

   * - Field
     - Bits
     - Width
     - Meaning
   * - op
     - [2:0]
     - 3
     - Snoop opcode
   * - hart
     - [7:3]
     - 5
     - Snooped hart
   * - trk
     - [13:8]
     - 6
     - Home tracker, echoed in the answer
   * - line
     - [55:14]
     - 42
     - Line address ``L``
   * - fwd_hart
     - [60:56]
     - 5
     - Requester to forward to (SnpSharedFwd, SnpUniqueFwd)
   * - fwd_txn
     - [66:61]
     - 6
     - Requester's transaction ID (SnpSharedFwd, SnpUniqueFwd)

.. list-table:: RSP in flit (15 bits)
   :header-rows: 1
   :widths: 16 12 10 62

   * - Field
     - Bits
     - Width
     - Meaning
   * - op
     - [1:0]
     - 2
     - RSP in opcode
   * - hart
     - [6:2]
     - 5
     - Answering hart
   * - trk
     - [12:7]
     - 6
     - Home tracker named by the snoop, CompData, Comp or StashOffer
   * - state
     - [13]
     - 1
     - Resulting state of a SnpResp, 0 = I, 1 = S
   * - fwd
     - [14]
     - 1
     - The hart forwarded the line to the requester

.. list-table:: DAT in flit (272 bits)
   :header-rows: 1
   :widths: 16 12 10 62

   * - Field
     - Bits
     - Width
     - Meaning
   * - op
     - [0]
     - 1
     - DAT in opcode
   * - hart
     - [5:1]
     - 5
     - Sending hart
   * - trk
     - [11:6]
     - 6
     - Home tracker named by the snoop or DataPull
   * - beat
     - [12]
     - 1
     - Beat of the line
   * - state
     - [13]
     - 1
     - Resulting state of a SnpRespData, 0 = I, 1 = S
   * - dirty
     - [14]
     - 1
     - The data is dirty (SnpRespData)
   * - fwd
     - [15]
     - 1
     - The hart forwarded the line to the requester (SnpRespData)
   * - data
     - [271:16]
     - 256
     - Data of the beat, or the operand of an Atomic in its low bits

.. list-table:: RSP out flit (22 bits)
   :header-rows: 1
   :widths: 16 12 10 62

   * - Field
     - Bits
     - Width
     - Meaning
   * - op
     - [1:0]
     - 2
     - RSP out opcode
   * - hart
     - [6:2]
     - 5
     - Receiving hart
   * - txn
     - [12:7]
     - 6
     - Transaction ID of the request answered
   * - trk
     - [18:13]
     - 6
     - Home tracker (to be named in a CompAck or WriteData)
   * - grant
     - [20:19]
     - 2
     - Granted state of a Comp for CleanUnique
   * - err
     - [21]
     - 1
     - Error response

.. list-table:: DAT out flit (278 bits)
   :header-rows: 1
   :widths: 16 12 10 62

   * - Field
     - Bits
     - Width
     - Meaning
   * - op
     - [0]
     - 1
     - DAT out opcode
   * - hart
     - [5:1]
     - 5
     - Receiving hart
   * - txn
     - [11:6]
     - 6
     - Transaction ID of the request answered
   * - trk
     - [17:12]
     - 6
     - Home tracker, to be named in the CompAck of a CompData
   * - beat
     - [18]
     - 1
     - Beat of the line (for AtomicData, the beat that holds the operand)
   * - grant
     - [20:19]
     - 2
     - Granted state
   * - err
     - [21]
     - 1
     - Error response, the beat's data is not valid
   * - data
     - [277:22]
     - 256
     - Data of the beat, or the old value of an Atomic in its low 64 bits

.. list-table:: Opcodes
   :header-rows: 1
   :widths: 16 84

   * - Channel
     - Encoding
   * - REQ
     - 0 ReadShared, 1 ReadUnique, 2 CleanUnique, 3 WriteBack, 4 EvictClean,
       5 CleanShared, 6 CleanInvalid, 7 MakeInvalid, 8 Stash, 9 MaskUpdate,
       10 Atomic, 11 to 15 not defined
   * - amo_op
     - 0 SWAP, 1 ADD, 2 AND, 3 OR, 4 XOR, 5 MIN, 6 MAX, 7 MINU, 8 MAXU,
       9 to 15 reserved
   * - amo_size
     - 2 four bytes, 3 eight bytes, 0 and 1 reserved
   * - SNP
     - 0 SnpSharedFwd, 1 SnpUniqueFwd, 2 SnpInvalid, 3 SnpClean,
       4 SnpMakeInvalid, 5 StashOffer, 6 and 7 never sent
   * - RSP in
     - 0 SnpResp, 1 CompAck, 2 StashAccept, 3 StashDecline
   * - DAT in
     - 0 SnpRespData, 1 WriteData
   * - RSP out
     - 0 Comp, 1 DataPull, 2 RetryAck, 3 CreditGrant
   * - DAT out
     - 0 CompData, 1 AtomicData
   * - grant
     - 0 none, 1 S, 2 E, 3 M

Messages
========

A hart has at most one transaction per line at a slice and numbers its
transactions with ``txn`` values that are unique among its outstanding
transactions at that slice. The slice copies ``txn`` into every response.

.. list-table:: Requests (REQ)
   :header-rows: 1
   :widths: 18 24 58

   * - Request
     - Fields used
     - Meaning and final response
   * - ReadShared
     - hart, txn, line, granted
     - Read for a copy that others may share. CompData, then the hart sends
       CompAck
   * - ReadUnique
     - hart, txn, line, granted
     - Read for the only copy, before a write. CompData, then CompAck
   * - CleanUnique
     - hart, txn, line, granted
     - Upgrade of a copy held in S. Comp with grant E or M while the hart is
       listed, otherwise served as ReadUnique. Then CompAck
   * - WriteBack
     - hart, txn, line
     - Eviction of a dirty line. DataPull and WriteData, then Comp. A stale
       WriteBack gets Comp alone. Never refused
   * - EvictClean
     - hart, txn, line
     - Eviction of a clean line. Comp. Never refused
   * - CleanShared
     - hart, txn, line, granted
     - Write dirty data to memory and keep every copy. Comp
   * - CleanInvalid
     - hart, txn, line, granted
     - Write dirty data to memory and remove every copy (flush). Comp
   * - MakeInvalid
     - hart, txn, line, granted
     - Remove every copy and discard dirty data. Comp
   * - Stash
     - hart, txn, line, granted, target
     - Push a full line to the target hart. DataPull and WriteData, then
       Comp
   * - MaskUpdate
     - hart, txn, mask
     - Set the hart's way mask in this slice. Comp, or RetryAck. The hart
       sends one to every slice. Never granted
   * - Atomic
     - hart, txn, line, granted, amo_op, amo_size, amo_offset
     - Read-modify-write of 4 or 8 bytes of the line in the slice (see
       `Atomics`_). DataPull and one WriteData flit with the operand, then
       AtomicData with the old value. No CompAck

.. list-table:: Snoops (SNP)
   :header-rows: 1
   :widths: 18 24 58

   * - Snoop
     - Fields used
     - What the hart does
   * - SnpSharedFwd
     - hart, trk, line, fwd_hart, fwd_txn
     - Send CompData S to ``fwd_hart``, keep S, return the data to the home
   * - SnpUniqueFwd
     - hart, trk, line, fwd_hart, fwd_txn
     - Send CompData E or M to ``fwd_hart`` and invalidate
   * - SnpInvalid
     - hart, trk, line
     - Invalidate and return dirty data
   * - SnpClean
     - hart, trk, line
     - Return dirty data and keep a clean copy in S
   * - SnpMakeInvalid
     - hart, trk, line
     - Invalidate and discard the data
   * - StashOffer
     - hart, trk, line
     - Accept or decline a stashed line

.. list-table:: Responses
   :header-rows: 1
   :widths: 18 12 26 44

   * - Message
     - Channel
     - Fields used
     - Meaning
   * - SnpResp
     - RSP in
     - hart, trk, state, fwd
     - Snoop answer without data
   * - SnpRespData
     - DAT in
     - hart, trk, beat, state, dirty, fwd, data
     - Snoop answer with the line. state, dirty and fwd are equal on both
       beats
   * - CompAck
     - RSP in
     - hart, trk
     - The requester has received its CompData or Comp
   * - StashAccept, StashDecline
     - RSP in
     - hart, trk
     - Answer to a StashOffer
   * - WriteData
     - DAT in
     - hart, trk, beat, data
     - The line of a WriteBack or Stash, or the operand of an Atomic in one
       flit, after DataPull
   * - Comp
     - RSP out
     - hart, txn, trk, grant, err
     - Completion. grant is E or M for CleanUnique and none otherwise. trk
       is used only for CleanUnique
   * - DataPull
     - RSP out
     - hart, txn, trk
     - Send the line of this WriteBack or Stash, or the operand of this
       Atomic, as WriteData naming ``trk``
   * - RetryAck
     - RSP out
     - hart, txn
     - The request was refused and dropped
   * - CreditGrant
     - RSP out
     - hart
     - Resend the oldest refused request to this slice with granted set
   * - CompData
     - DAT out
     - hart, txn, trk, beat, grant, err, data
     - Read data with the granted state S, E or M
   * - AtomicData
     - DAT out
     - hart, txn, trk, beat, grant, err, data
     - Final response of an Atomic, one flit with the old value. grant is
       none. Nothing follows it

A hart that forwards a line sends the requester CompData in the DAT out
format, with ``hart`` = ``fwd_hart``, ``txn`` = ``fwd_txn``, ``trk`` taken
from the snoop and ``err`` = 0. This transfer goes between harts through the
mesh and is never seen at a slice port. The CompData of an accepted StashOffer
has ``txn`` = 0, and the target matches it by ``trk``.

Home states
===========

The home keeps one of five states per line. ``R`` is the requester and
``X`` a non-empty set of sharers. A hart is *listed* when its bit is set in
the line's sharer vector.

.. list-table:: Home states
   :header-rows: 1
   :widths: 12 88

   * - State
     - Meaning
   * - I
     - The line is not in the slice and no hart holds it
   * - S{X}, S{}
     - The slice copy is clean and the listed harts share it clean. S{} has no
       sharers
   * - E{B}
     - Exactly hart B holds the line and may have dirtied it silently. The
       slice copy equals memory unless B was granted M, and then B's copy is
       the latest and B must write it back
   * - O{X}
     - The slice copy is dirty and the listed harts share it clean
   * - M{}
     - The slice copy is dirty and no hart holds the line

A grant that makes a hart the only holder of a line whose slice copy is dirty
is always M, so dirty data is never dropped on a clean eviction. A line is
resident in one way of its set in every state but I.

Reads
-----

In the tables below, the requester R is never the owner B, and R may be
listed in X only where the action says "X less R". A hart sends ReadShared
only for a line it does not hold, and ReadUnique only for a line it does not
hold or holds in S. The outcome of any other read is not specified.

.. list-table:: ReadShared from R
   :header-rows: 1
   :widths: 14 50 18 18

   * - State
     - Action
     - R gets
     - New state
   * - I
     - Memory read (or the writeback buffer), allocate a way in R's mask
     - CompData E
     - E{R}
   * - S{}
     - Data from the slice
     - CompData E
     - E{R}
   * - S{X}
     - Data from the slice
     - CompData S
     - S{X,R}
   * - E{B}
     - SnpSharedFwd to B, see `Forwarding`_
     - CompData S from B
     - O{R,B}
   * - O{X}
     - Data from the slice
     - CompData S
     - O{X,R}
   * - M{}
     - Data from the slice
     - CompData S
     - O{R}

.. list-table:: ReadUnique from R
   :header-rows: 1
   :widths: 14 50 18 18

   * - State
     - Action
     - R gets
     - New state
   * - I
     - Memory read (or the writeback buffer), allocate a way in R's mask
     - CompData E
     - E{R}
   * - S{}
     - Data from the slice
     - CompData E
     - E{R}
   * - S{X}
     - SnpInvalid to X less R, data after every answer
     - CompData E
     - E{R}
   * - E{B}
     - SnpUniqueFwd to B, see `Forwarding`_
     - CompData E or M from B
     - E{R}
   * - O{X}
     - SnpInvalid to X less R, data after every answer
     - CompData M
     - E{R}
   * - M{}
     - Data from the slice
     - CompData M
     - E{R}

A CleanUnique from a hart that is listed when the request is served is a
dataless upgrade. A CleanUnique from a hart that is not listed (its copy was
invalidated while the request was on its way) is served exactly as a
ReadUnique, with data.

.. list-table:: CleanUnique from a listed R
   :header-rows: 1
   :widths: 14 50 18 18

   * - State
     - Action
     - R gets
     - New state
   * - S{X}
     - SnpInvalid to X less R, Comp after every answer
     - Comp E
     - E{R}
   * - O{X}
     - SnpInvalid to X less R, Comp after every answer
     - Comp M
     - E{R}
   * - E{R}
     - None
     - Comp E
     - E{R}

Every read (ReadShared, ReadUnique, CleanUnique and an accepted StashOffer)
ends with a CompAck from the hart that received the data or Comp. The home
holds the line until the CompAck of that hart arrives, so it sends no later
snoop for the line before the data has reached its requester. A hart whose
answer to a snoop is I is removed from the sharer vector whatever the snoop
was.

A hit sends CompData from the slice. A miss is filled from memory, and the
fill beats go to the requester as they arrive from AXI.

Forwarding
----------

A read of an E line is forwarded by the owner B. B sets ``fwd`` in its answer
whenever it forwarded the line. The home sends data itself only when B's
answer is not forwarded.

.. list-table:: Answers to SnpSharedFwd (ReadShared from R on E{B})
   :header-rows: 1
   :widths: 28 34 16 22

   * - B's situation
     - B's answer
     - R gets
     - New state
   * - Holds the line
     - CompData S to R, SnpRespData (S, dirty as held, fwd), keeps S
     - CompData S from B
     - O{R,B}
   * - Evicting the line dirty (its WriteBack outstanding)
     - CompData S to R from its writeback buffer, SnpRespData (I, dirty,
       fwd)
     - CompData S from B
     - O{R}
   * - No copy (evicted clean)
     - SnpResp (I, not fwd)
     - CompData E from the slice
     - E{R}

.. list-table:: Answers to SnpUniqueFwd (ReadUnique or CleanUnique from R on E{B})
   :header-rows: 1
   :widths: 28 34 16 22

   * - B's situation
     - B's answer
     - R gets
     - New state
   * - Holds the line
     - CompData to R (M if B's copy is dirty, else E), invalidates,
       SnpResp (I, fwd)
     - CompData E or M from B
     - E{R}
   * - Evicting the line dirty (its WriteBack outstanding)
     - CompData M to R from its writeback buffer, SnpResp (I, fwd)
     - CompData M from B
     - E{R}
   * - No copy (evicted clean)
     - SnpResp (I, not fwd)
     - CompData E from the slice
     - E{R}

After a forwarded SnpSharedFwd the slice copy holds B's data (the deposit),
and the line is O even when B's copy was clean. The forwarding transaction
ends when both the requester's CompAck and B's answer have arrived.

Evictions by harts
------------------

A WriteBack or EvictClean is judged only when no other transaction of the
slice holds its line. If the hart is not listed then, the request is stale
and is answered with Comp alone (no DataPull), and nothing changes.

.. list-table:: WriteBack and EvictClean from a listed R
   :header-rows: 1
   :widths: 18 14 44 24

   * - Request
     - State
     - Action
     - New state
   * - WriteBack
     - E{R}
     - DataPull, WriteData into the slice, then Comp
     - M{}
   * - WriteBack
     - S{X} or O{X}
     - Comp, served as EvictClean
     - as EvictClean
   * - EvictClean
     - E{R}
     - Comp
     - S{}
   * - EvictClean
     - S{X}
     - Comp
     - S{X less R}
   * - EvictClean
     - O{R}
     - Comp
     - M{}
   * - EvictClean
     - O{X}, X larger than {R}
     - Comp
     - O{X less R}

A WriteBack never writes memory. The hart's data stays in the slice until the
slice evicts the line.

Maintenance by address
----------------------

Any hart may clean, flush or invalidate any line, whether it holds the line or
not. The Comp of these three requests is sent only after every memory write of
the line that they wait for has received its AXI write response. They wait for
the writes that they issue themselves and also for any earlier write of the
line still held in the writeback buffer or still waiting for its response, so
a Comp means that the latest data is in memory.

.. list-table:: CleanShared, CleanInvalid and MakeInvalid
   :header-rows: 1
   :widths: 14 14 48 24

   * - Request
     - State
     - Action
     - New state
   * - CleanShared
     - I or S
     - None
     - unchanged
   * - CleanShared
     - E{B}
     - SnpClean to B. Dirty data returned by B is written into the slice and
       to memory
     - S{B}, or S{} if B answers I
   * - CleanShared
     - O{X}
     - Slice copy written to memory
     - S{X}
   * - CleanShared
     - M{}
     - Slice copy written to memory
     - S{}
   * - CleanInvalid
     - I
     - None
     - I
   * - CleanInvalid
     - S{X}, S{}
     - SnpInvalid to X
     - I
   * - CleanInvalid
     - E{B}
     - SnpInvalid to B. Dirty data returned by B is written to memory
     - I
   * - CleanInvalid
     - O{X}, M{}
     - SnpInvalid to X, slice copy written to memory
     - I
   * - MakeInvalid
     - I
     - None
     - I
   * - MakeInvalid
     - S, E, O
     - SnpMakeInvalid to every listed hart, data discarded
     - I
   * - MakeInvalid
     - M{}
     - Slice copy discarded
     - I

The requester is snooped like any other listed hart. A MakeInvalid does not
stop a write of the line that was already under way, and after it a read of
the line returns what memory holds once that write has completed. CleanShared
and CleanInvalid on a line with no dirty copy write nothing.

Stash
-----

A Stash from a producer P names a line and a target hart T (T may be P). The
slice takes T's way mask and partition when it decodes the Stash, and the
Stash counts against P's partition quota. It is served in two parts, the
write and the offer, by one transaction that holds the line from decode until
the offer has ended.

The write:

#. The slice sends DataPull to P and SnpMakeInvalid to every listed hart,
   P and T included when they are listed, in any order. Every holder answers
   SnpResp (I), and dirty data of the old copies is discarded.
#. P sends the line as WriteData. The line is written into the slice in state
   M{} with RRPV 0, and its allocating partition becomes T's partition,
   whatever its placement and whatever T later answers to the offer.
#. Once the line is written and every snoop answer has arrived, P receives
   Comp. Memory is not written.

Where the line is written depends on the state found at decode:

.. list-table:: Placement of a stashed line
   :header-rows: 1
   :widths: 28 72

   * - Line found
     - Placement
   * - Not in the slice (I)
     - A way of T's mask is chosen as for a miss (see `Way masks and way
       choice`_), and its old line is evicted (see `Evictions by the slice`_)
   * - In a way within T's mask
     - Written in place
   * - In a way outside T's mask
     - A way of T's mask is chosen as for a miss and its old line is
       evicted. The line is written there, and its old way becomes invalid in
       the same directory write

A Stash that must choose a way waits as a miss does when it has no candidate
or no free writeback buffer entry, and it sends nothing, not even its DataPull
or its snoops, until it has its way.

While a Stash found outside T's mask waits for a way, it keeps its place in
the order of requests for its line, but its line's way is not busy (see `Way
masks and way choice`_). A miss or another Stash in the set can choose that way
and evict the line as any victim, with SnpInvalid to its holders and a memory
write of dirty data. When the Stash decides again, it is served from the state
that it then finds, as a Stash of a line that is not in the slice if its line
was evicted. This rule lets two Stashes whose target masks each allow only the
way that holds the other's line complete, and likewise any longer cycle of
Stashes. With the line's way busy, each would wait for the other forever.

The offer starts after P's Comp has left the slice:

#. The slice sends StashOffer to T, with the ``trk`` of the Stash.
#. On StashAccept it sends CompData S to T and waits for T's CompAck. The
   line becomes O{T}.
#. On StashDecline the line stays M{}.

Each Stash sends exactly one StashOffer. The transaction ends after the
CompAck of an accepted offer or with the StashDecline, each from T. Until
then, a later request for the line waits behind the Stash, and so does a
slice eviction of the line, except while the Stash waits for a way (see
`Ordering and conflicts`_). A hart with its own transaction on the line
outstanding declines, and a hart that stashes to itself may therefore decline
its own offer.

For the per-partition occupancy counters, a stashed line counts for T's
partition from the directory write on. A relocation counts as a drop of the
old way's line and a fill of the new way. A hit in place whose stored
partition differs from T's counts as a drop for the old partition and a fill
for T's. When one directory write both relocates a line and evicts a valid
line, the second drop reaches the counters a few cycles later, in the first
cycle in which no other line is dropped.

With ``STASH_EN`` = 0 a Stash is answered with an error Comp, with no DataPull,
and changes nothing.

Atomics
-------

An Atomic from R changes N bytes of a line in the slice, where N is 4 or 8
(``amo_size`` 2 or 3), and returns their old value. ``amo_offset`` is the byte
offset of the first of them in the line and must be a multiple of N. A valid
Atomic takes a request tracker at decode, and it counts against R's partition
quota and is refused at quota exactly as a read is (see `Trackers, retry and
credit grants`_). An Atomic with a reserved operation or size, or with a
misaligned offset, is answered at decode with an error Comp and takes no
tracker (see `Errors`_), and so is every Atomic when ``AMO_EN`` = 0.

The slice sends DataPull to R at the first pass of the Atomic through the tag
pipeline, exactly once. It does so whether the Atomic then goes on at once or
waits behind another transaction on its line, for a way or for a writeback
buffer entry. R answers with one WriteData flit that holds the operand (see
`Obligations of a private cache`_), and the slice keeps the operand until the
Atomic is served.

The line is taken as for a ReadUnique after which R holds nothing, whether or
not the operand has arrived yet. Every listed hart gets SnpInvalid, R included
when it is listed, and dirty data returned by an E owner is written into the
slice. A miss is filled as for a read (from memory, from the writeback buffer
or after a pending write of the line), allocates a way in R's mask and evicts
its victim as a read miss does (see `Evictions by the slice`_). The fill is
written into the slice only, and R receives no line data.

When the line is in the slice, every holder of the line has answered its
snoop and the operand has arrived, the slice reads the beat that holds the
addressed bytes (beat ``amo_offset[5]``), computes the new value, writes the
beat back and sends R AtomicData with the old value. The snoops of a victim
do not hold up this step, but they do hold the tracker (see `Trackers, retry
and credit grants`_). R sends no CompAck. The line ends M{}, so the slice copy
is dirty and no hart holds it.

.. list-table:: Atomic from R
   :header-rows: 1
   :widths: 14 20 34 14 18

   * - State
     - Snoops
     - Data used
     - New state
     - R gets
   * - I
     - None
     - Memory read into a way of R's mask
     - M{}
     - AtomicData
   * - I, with a write of the line in the writeback buffer or pending
     - None
     - The writeback buffer entry with no AXI read, or memory after the
       write response of the newest write of the line (see `Memory port`_)
     - M{}
     - AtomicData
   * - S{}
     - None
     - Slice copy
     - M{}
     - AtomicData
   * - S{X}
     - SnpInvalid to X
     - Slice copy, after every answer
     - M{}
     - AtomicData
   * - E{B}
     - SnpInvalid to B
     - B's data if B answers dirty (written into the slice), otherwise the
       slice copy
     - M{}
     - AtomicData
   * - O{X}
     - SnpInvalid to X
     - Slice copy, after every answer
     - M{}
     - AtomicData
   * - M{}
     - None
     - Slice copy
     - M{}
     - AtomicData

In this table X may include R and B may be R.

Byte k of a beat is carried in data bits ``[8k+7:8k]`` of its flit. The old
value is the little-endian number held in bytes ``amo_offset`` to
``amo_offset`` + N - 1 of the line, which are data bits ``[8j+8N-1:8j]`` of
the beat with j = ``amo_offset[4:0]``. The operand is data bits ``[8N-1:0]``
of the WriteData flit, and its other bits are ignored. With W = 8N, the new
value is as follows.

.. list-table:: Atomic operations
   :header-rows: 1
   :widths: 20 80

   * - ``amo_op``
     - New value
   * - SWAP
     - The operand
   * - ADD
     - Old value plus operand, modulo 2\ :sup:`W`
   * - AND, OR, XOR
     - Old value AND, OR or XOR operand, bit by bit
   * - MIN, MAX
     - The smaller or the larger of the two, both read as W-bit two's
       complement numbers
   * - MINU, MAXU
     - The smaller or the larger of the two, both read as unsigned numbers

Only the N addressed bytes change. AtomicData carries the old value in data
bits ``[63:0]`` and zero in bits ``[255:64]``. A 4-byte old value is
sign-extended from its bit 31 to 64 bits, whatever the operation. The beat
field of AtomicData is ``amo_offset[5]``, its grant is none and its ``trk`` is
the Atomic's tracker.

.. list-table:: Examples of Atomics (values in hexadecimal)
   :header-rows: 1
   :widths: 22 18 20 18 22

   * - Atomic
     - Old value
     - WriteData data bits ``[63:0]``
     - New value
     - AtomicData data bits ``[63:0]``, beat
   * - ADD, 4 bytes, offset 0x24
     - 8000_0000
     - 0000_0001_8000_0001
     - 0000_0001
     - FFFF_FFFF_8000_0000, beat 1
   * - MINU, 4 bytes, offset 0x00
     - 8000_0000
     - 0000_0000_7FFF_FFFF
     - 7FFF_FFFF
     - FFFF_FFFF_8000_0000, beat 0
   * - MIN, 8 bytes, offset 0x08
     - 0000_0000_0000_0005
     - FFFF_FFFF_FFFF_FFFE
     - FFFF_FFFF_FFFF_FFFE
     - 0000_0000_0000_0005, beat 0
   * - SWAP, 8 bytes, offset 0x38
     - 0123_4567_89AB_CDEF
     - 0000_0000_0000_0000
     - 0000_0000_0000_0000
     - 0123_4567_89AB_CDEF, beat 1

In the first example the old value is held in bytes 0x24 to 0x27 of the line,
which are data bits ``[63:32]`` of beat 1, and the operand's bits ``[63:32]``
are ignored.

The snoops of an Atomic, its DataPull, its AXI read and the traffic of its
victim come in any order. The error outcomes, each of which still waits for
the operand, are given in `Errors`_.

Evictions by the slice
----------------------

A miss that allocates a way evicts the line in it, the victim. The victim is
taken out of the slice, and every listed hart is back-invalidated, so the
cache stays inclusive.

.. list-table:: Victim handling
   :header-rows: 1
   :widths: 16 84

   * - Victim state
     - Action
   * - I
     - None
   * - S{X}
     - SnpInvalid to X
   * - E{B}
     - SnpInvalid to B. Dirty data returned by B is written to memory
   * - O{X}
     - Slice copy written to memory, SnpInvalid to X
   * - M{}
     - Slice copy written to memory

A miss issues its AXI read when it starts, also when its victim is dirty. The
slice reads a dirty victim out of the data array into the writeback buffer
while the miss's AXI read is in flight, and the data array holds every fill
beat for the way until the same beat of the victim has been read out. This
holds for a fill from memory and for a fill from the writeback buffer, which
can come within a few cycles. Inbound data for the way waits likewise: a beat
of WriteData, of snoop data that the slice keeps or of a Stash waits at the
head of the data array's DAT in queue until the victim's read-out has read
that beat, and the DAT in flits behind it wait as well. A Stash that evicts a
dirty victim sends its DataPull only once the victim's read-out job is in the
data array, and the read-out never waits for DAT in, so the hold ends once the
read-out has passed the reads ahead of it, which can take as long as those
reads wait for DAT out credits. The memory write of the victim therefore
always carries the victim's data from before the new line, never the data of
the line that replaces it. While a fill beat is held, ``RREADY`` can stay low.
The back-invalidation runs at the same time as the memory read, and an E
owner's dirty data goes to the writeback buffer and then to memory.

At the ports, the AR of the miss can come before the AW and W beats of its
victim's write, and so can its R beats and the requester's CompData. The
victim and the miss are different lines, so the rule of one AXI transaction
per line (see `Memory port`_) does not order them. The requester may also
receive its CompData before the victim's snoops have been answered.

Way masks and way choice
------------------------

Each slice keeps a 16-bit way mask for every hart, 0xFFFF after reset. A
MaskUpdate with a non-zero mask replaces it and is answered with Comp. A
MaskUpdate with a zero mask is refused with an error Comp and leaves the mask
as it was. A MaskUpdate is never refused for quota and needs no tracker. The
``granted`` bit of a MaskUpdate is ignored.

Every request takes its hart's partition and mask when it is decoded (a Stash
takes the target's), and every fill made for it uses that mask, even when a
MaskUpdate of the hart is applied while the fill is in flight. A request
decoded after a MaskUpdate uses the new mask. A hit may be in any way.

A miss chooses its way from its *candidates*: the ways allowed by its mask
that are not busy. A way is busy while a transaction that has stopped waiting
holds the line in it, as its own line or as its victim. A transaction that
still waits (behind an earlier one on its line, for a way or for a writeback
buffer entry) makes no way busy, so the line of a Stash that waits for a way
can be chosen as a victim (see `Stash`_). No other wait leaves a way free. A
miss or clean that waits for a pending write of its line (see `Memory port`_)
has already stopped waiting in this sense, so the ways of its line and of its
victim stay busy. Every way carries a 2-bit re-reference value (RRPV), and the
choice is as follows:

#. If a candidate way is invalid, the lowest-numbered invalid candidate is
   taken.
#. Otherwise, if no candidate has RRPV 3, the RRPV of every candidate is
   raised by 3 minus the largest candidate RRPV.
#. The lowest-numbered candidate with RRPV 3 is taken.

A newly filled line gets RRPV 2. A line written by a Stash, and a line that a
ReadShared, ReadUnique, CleanUnique or Atomic finds in the slice, gets RRPV 0.
Other requests leave the RRPV as it was.

When a miss has no candidate it waits. It gets no response and no error, and
it chooses again after any line of its set is released. A miss whose victim
is in E, O or M also waits while fewer than two writeback buffer entries are
free or while all 32 pending-write records are in use (see `Memory port`_). It
decides again after an entry or a record is given back. The victim choice
depends on the timing of other transactions in the set, so you can predict it
exactly only when no other transaction holds a line of that set.

Trackers, retry and credit grants
---------------------------------

Each slice has 48 request trackers and 16 eviction trackers. An EvictClean or
a WriteBack takes an eviction tracker at decode and never a request tracker.
Every other request takes a request tracker at decode, except a MaskUpdate and
a request answered with an error at decode, which take none. A tracker is
given back when its transaction ends. Trackers of both classes are looked up
by line together, so a request that finds its line held by a transaction of
either class waits behind it, and requests for one line are served in the
order in which they were decoded, whatever their class. An eviction tracker
never reads memory, chooses a victim or sends a snoop.

The ``trk`` field of a message names a tracker of either class by its index.

.. list-table:: Tracker indices
   :header-rows: 1
   :widths: 24 12 16 48

   * - Class
     - Count
     - ``trk``
     - Named by
   * - Request trackers
     - 48
     - 0 to 47
     - Snoops and their answers, CompData and CompAck, the Comp of a
       CleanUnique, StashOffer and its answer, the DataPull and WriteData of
       a Stash or an Atomic, AtomicData, and ``m_axi_arid``
   * - Eviction trackers
     - 16
     - 48 to 63
     - The DataPull of a WriteBack and the WriteData that answers it

Each partition may hold at most its quota of a slice's request trackers
(register ``QUOTA_p``). The count of a partition at a slice is the number of
request trackers held by its requests plus the request trackers reserved for
its credit grants. Eviction trackers are never counted against a partition. A
request is *refusable* unless it is an EvictClean, a WriteBack, a MaskUpdate,
a granted resend or a request answered with an error at decode. Decode of the
request at the head of the REQ buffer works as follows:

#. A refusable request whose partition is at or above its quota is answered
   with RetryAck and dropped, whether or not a tracker is free. This needs no
   free tracker, so other partitions' requests behind it keep moving.
#. A granted resend takes the request tracker reserved for its grant.
#. An EvictClean or WriteBack waits at the head until an eviction tracker is
   free and takes it. It does not wait for a request tracker, so it is decoded
   also while every request tracker is held or reserved.
#. Any other request waits at the head until a request tracker is free and not
   reserved for a grant, and takes it.

A request with an undefined opcode and an Atomic answered with an error at
decode wait for no tracker of either class. They are answered with their error
Comp as soon as the slice has room for its own responses, take no tracker, and
are never refused or counted as owed.

While the head request waits for a tracker of its class, the REQ buffer is not
drained, also when trackers of the other class are free, and no further REQ
credit is earned, but credits already owed are still returned at one a cycle.

The REQ credit of a decoded request is returned in the cycle after its decode
when no earlier REQ credit is still owed. Otherwise it follows the owed
credits in order at one a cycle (see `Link layer`_). The owed credits shrink
by one in every cycle without a decode. A request being decoded holds one of
the 16 REQ credits, so at most 15 are owed ahead of it, and its credit is
returned at most 16 cycles after its decode.

The partition is checked in every cycle in which the head request waits, so
its decode cycle is the cycle of its RetryAck decision or of its tracker
take. A tracker is held from its decode until its release. The release comes
after the last inbound message that the transaction waits for (its CompAck,
its second WriteData beat, an Atomic's operand, its last snoop answer or the
write response that a clean waits for). It comes no later than 32 cycles after
the last message of the transaction at the slice ports in either direction,
counting the snoops and answers of its victim and its AXI traffic. A read
whose data from the slice had a double-bit error is released only after its
line has been written without its requester (see `Errors`_), whether its
CompAck came before or after that write.

An Atomic releases its tracker once its beat is written, or, on an error path
that writes nothing, once its AtomicData with err is sent and any change of
the line's state that the error calls for is made (see `Errors`_). It takes no
CompAck, and its AtomicData can leave the slice before or after the release.
On every path, the error paths included, the release also waits until all of
the following have happened:

* its operand has arrived,
* the last R beat of its own AXI read has been taken, also when the error is
  known earlier (an AXI read error on beat 0, or a poisoned line found when
  the AR leaves), because ``m_axi_arid`` names the tracker,
* every snoop of its victim has been answered and the victim's dirty data has
  been collected, as for a read miss.

So an operand, an R beat or a victim's snoop answer that comes late can never
be taken for another request that reuses the tracker. An Atomic that has its
line and still waits for its operand keeps the line and its way busy, so a
hart that delays its operand delays every later request of that line.

A transaction that completes when the slice decides it (an EvictClean, a
stale WriteBack, a WriteBack served as an EvictClean, or a clean of a line
with nothing to snoop or write and no write to wait for) releases its tracker,
of either class, at that decision. Its Comp enters the queue of Comps for RSP
out in the decision cycle D, and the queue holds 4. The release then takes
effect as follows:

* Requests decoded in D+2 or later count the partition without the tracker.
* The tracker can be taken by a request decoded in D+3 or later.
* The line is free from D+1, so a request of the line that the slice decides
  from then on does not wait behind the transaction.
* The Comp leaves the slice in D+1 at the earliest.

When the Comp queue is full, the transaction keeps its tracker until its Comp
enters the queue, and the cycle in which it does takes the place of D. The
decision cycle is not visible at the ports. A request that waits at the head
of the REQ buffer only for an eviction tracker, while an EvictClean completes
in this way, is decoded in D+3 and therefore no later than 2 cycles after
that EvictClean's Comp leaves the slice.

The count and the free-list bit come back in the cycle in which the tracker's
state and its line are cleared, at the end of D+1, and not at the end of D. A
tracker therefore leaves its state, the line lookup, its partition's count and
the free list at one clock edge, and a checker can take it as held up to that
edge and as free after it. Only the tracker is held back, not the line. A later
request of the line, or a miss that evicts the line, can act from D+1, and its
snoops and memory write can reach the ports before the Comp of the
transaction decided in D, which may wait in the queue of Comps for RSP out
credits.

A WriteBack from the listed owner releases its eviction tracker after both
WriteData beats are written into the data array. With no other release in
the same cycles, the release comes 5 cycles after the write of the second
beat, W, and the tracker can be taken by a request decoded in W+7 or later.
Its Comp is sent after the write of the second beat and may leave before or
after the release. A WriteBack whose WriteData is slow therefore holds its
eviction tracker, and the line, until the second beat arrives, while requests
for other lines go on.

For an eviction tracker the bound below takes the place of the 32-cycle rule
above. The tracker is released no later than 428 counted cycles after the
last of these events at the ports:

* the decode of the EvictClean or WriteBack,
* for a WriteBack from the listed owner, the arrival of its second WriteData
  beat on DAT in,
* for an eviction that waits behind another transaction on its line, the last
  inbound message of that transaction (its CompAck, its second WriteData
  beat, its last snoop answer or the write response that it waits for).

Every cycle in which the slice holds an RSP out credit is counted. The figure
covers the arbitration between trackers for the tag pipeline, for RSP out and
for releases, and the write of the data into the data array. You see the
release through a request that waits at the head of the REQ buffer for an
eviction tracker. It takes the released tracker 2 cycles after the release,
and its REQ credit follows as described above.

With ``QUOTA_EN`` = 0 nothing is refused and no CreditGrant is ever sent.

The slice counts the refused requests that each hart owes it. A request stays
owed from its RetryAck until its granted resend is decoded. When a partition
has harts with refused requests not yet granted, its count is below its quota,
and a request tracker is free, the slice reserves that tracker and sends a
CreditGrant to one of those harts. It picks the harts of one partition in
round-robin order of hart ID, starting after the hart it granted last in that
partition (hart 0 first after reset), and each grant answers one refused
request. The order between partitions is free. At most 47 request trackers of
a slice are reserved for grants whose resends have not been decoded, over all
partitions, so one request tracker is always left for the request at the head
of the REQ buffer, which may be blocking the resends behind it. Eviction
trackers are never reserved.

A hart that owes the slice a refused request may still send it EvictClean and
WriteBack requests for lines on which it has no transaction outstanding, so
never for the line of a refused request (see `Obligations of a private
cache`_). They are decoded and answered as usual, are never counted as owed
and change neither the hart's owed count nor the order of grants.

A MaskUpdate from a hart that owes the slice a refused request is refused with
RetryAck and is not counted as owed. It earns no CreditGrant. The hart resends
it, without ``granted``, after it has resent every refused request that it
sent before the MaskUpdate (see `Obligations of a private cache`_). A zero
mask is answered with an error Comp even when the hart owes a request.

Partition flush
===============

Software can clean or flush, in one slice, every line of one partition or
every line in chosen ways. The slice walks its directory set by set, from set
0 upward, and serves each line that it selects as a CleanShared (clean) or a
CleanInvalid (flush) that it issues itself. The walk runs alongside requests
and needs no quiet period. You start a walk through ``FLUSH_CTRL_s`` at
``apl_llc`` or through the partition flush ports of ``apl_slice`` (see
`apl_slice`_).

``flush_busy_o`` rises in the cycle after the start pulse and falls in the
cycle in which ``flush_done_o`` pulses. Every start that the slice accepts is
followed by one ``flush_done_o`` pulse.

Selected lines
--------------

When the walk visits a set, it selects every way of the set that holds a line
(any state but I) and that meets the walk's condition:

* with ``flush_by_part_i`` = 1, the line's allocating partition is
  ``flush_part_i``, whatever its way. The allocating partition is the one
  stored with the line when it was filled or stashed (see `Way masks and way
  choice`_), the partition that the occupancy counters count it under.
* with ``flush_by_part_i`` = 0, the line is in a way whose bit is set in
  ``flush_ways_i``, whatever its partition.

A way whose directory entry has an uncorrectable error is never selected, and
the visit itself neither logs nor writes back a directory error. Lines that
are not selected are neither snooped nor written by the walk.

Each selected line is served exactly as a CleanShared (clean) or a
CleanInvalid (flush) of that line from a hart would be, with the snoops,
memory writes and new state given in the table of `Maintenance by address`_,
including the wait for an earlier write of the line. No Comp or other
response is sent for it. So a clean writes every dirty line of the selection
to memory, sends SnpClean to every E owner and leaves the lines valid and
clean with their holders. A flush also sends SnpInvalid to every listed hart
and leaves the lines invalid. Every line that a flush invalidates counts as a
line leaving its allocating partition for the occupancy counters. The walk's
operations are not reads and count no hit or miss. The RRPV of a cleaned line
is unchanged.

The order in which the selected lines are served is free, and the operations
of up to 8 lines can be in flight at once, so their snoops and memory writes
can interleave.

Completion
----------

``flush_done_o`` pulses once every selected line has been served, which means
that its snoops are answered and every memory write that its operation made or
waited for has received its write response. A line that was selected and that
no hart requested between the start and ``flush_done_o`` is therefore clean in
memory when ``flush_done_o`` pulses, and after a flush it is not resident in
the slice and no hart holds it. A line that the slice evicts during the walk
before its set is visited is written back by its eviction, and that write may
still be waiting for its response when ``flush_done_o`` pulses.

An AXI write error on a write of the walk is logged as for any write (see
`Errors`_), and the walk goes on and ends normally.

A walk started while the directory is still being initialized after reset
begins when the initialization ends, and it selects nothing. With no other
traffic, a walk that selects no line ends within 8 x ``SETS`` + 64 cycles of
its start. The no-hang rule of `Ordering and conflicts`_ applies to the walk
as to any transaction.

Requests during a walk
----------------------

A request for any line, selected or not, is served normally while the walk
runs. The walk's operation on a selected line is ordered with requests for
that line by the per-line serialization, as a request decoded when the walk
issues it, so a request for the line is served either wholly before or wholly
after the walk's operation. A line that is filled or refilled in a set after
the walk has visited that set can stay valid after a flush, and a line that is
written after its clean can be dirty when the walk ends. Both are correct.

A hart's CleanShared, CleanInvalid or MakeInvalid of a selected line is
therefore served wholly before or wholly after the walk's operation on it, in
the order of their decode, and the one served second finds the line as the
first left it. A clean that finds the line already clean, or a flush that
finds it already invalid, sends no snoop and makes no memory write, and the
hart still gets its Comp after every write of the line that it waits for.
Where the walk's operation and a hart's clean or flush meet on a line that the
walk selected, the line ends as the table shows, whichever is served first.
``A`` is a hart that holds the line.

.. list-table:: A walk and a hart's clean of the same line
   :header-rows: 1
   :widths: 12 16 14 40 18

   * - Walk
     - Hart's request
     - Line before
     - Messages of both, in either order
     - Line after
   * - Clean
     - CleanShared
     - E{A}
     - One SnpClean to A, and one memory write if A answers with dirty data
     - S{A}, or S{} if A answers I
   * - Clean
     - CleanShared
     - O or M
     - One memory write
     - S, with the same holders
   * - Clean
     - CleanInvalid
     - Any valid state
     - SnpClean to A when the walk is first and the line is E{A}, then
       SnpInvalid to every hart that still holds the line. One memory write
       if the line or an answer is dirty
     - I
   * - Flush
     - CleanInvalid
     - Any valid state
     - One SnpInvalid to every holder, and one memory write if the line or an
       answer is dirty
     - I
   * - Flush
     - CleanShared
     - E{A}
     - SnpClean to A and then SnpInvalid to A when the hart's request is
       first, SnpInvalid to A alone when the walk is first. One memory write
       if an answer is dirty
     - I
   * - Flush
     - CleanShared
     - O, M, S or S{}
     - SnpInvalid to every holder, and one memory write if the line is dirty
     - I

A MakeInvalid that meets a walk discards the slice's dirty data only when it
is served first. When the walk is first, the walk writes the data to memory.
The memory write, or SnpMakeInvalid in place of SnpInvalid, shows which was
served first.

Each of the walk's operations holds one of the slice's request trackers, and
its tracker counts against the line's allocating partition. A walk operation
is never refused and never gets a RetryAck. It may raise its partition's count
above the quota, and while it holds the tracker that partition's requests are
refused earlier. The walk takes only a request tracker that is free and not
reserved for a credit grant, and it waits for a writeback buffer entry as a
request does. A walk operation on a line held by an eviction tracker waits
behind it, and an EvictClean or WriteBack decoded after the walk operation
waits behind the walk operation.

The walk and requests share the tag pipeline and the request trackers, and
neither can starve the other. In the tag pipeline the walk gives way to other
operations at most 15 times in a row. For trackers the walk leaves the last
free request tracker that is not reserved for a grant to the request at the
head of the REQ buffer. The walk takes that tracker only after it has waited
15 cycles for one, and only if its previous take was not such a take. A
request tracker taken by a request other than a granted resend, or taken by
the walk while another request tracker is free, allows the next such take.
The walk holds at most 8 trackers.

Second start and reset
----------------------

The slice ignores ``flush_start_i`` while ``flush_busy_o`` is high. The
register block refuses a start while the slice's walk is busy, so a second
start never reaches the slice.

A reset during a walk ends it. ``flush_busy_o`` is low from the reset on, and
no ``flush_done_o`` follows for the walk that was running. Nothing that the
walk did is undone, so memory writes that received their response before the
reset hold the data written. As for every reset, lines held in the slice are
discarded and a write that was under way leaves its line unknown in memory
(see `Reset and link-up`_).

Obligations of a private cache
==============================

The harts' private caches are MESI. The testbench's models must keep these
rules, because the slice relies on them.

* Sink. A hart consumes SNP, RSP out and DAT out and returns their credits
  without waiting for any request of its own. It answers every snoop without
  waiting for any request of its own, also when it has a transaction on the
  snooped line outstanding, from its state at the time.
* Evictions. A hart reports every eviction: EvictClean for a clean line
  (S or E) and WriteBack for a dirty line (M). It may turn E into M silently
  and never drops a line silently. From sending a WriteBack until its Comp
  arrives, it keeps the data in its writeback buffer, answers snoops for the
  line as a hart that no longer holds it but still has the dirty data, and
  sends the data on DataPull. It frees the buffer on the Comp, with or without
  DataPull.
* One transaction per line. A hart has at most one transaction per line
  outstanding at a slice and waits for its final response (and sends its
  CompAck) before it sends another request for that line. A refused request
  stays outstanding until its granted resend completes.
* Requests. A hart sends ReadShared only for a line it does not hold,
  ReadUnique only for a line it does not hold or holds in S, CleanUnique only
  for a line it holds in S, and WriteBack only for a line it holds in M. It
  may send an Atomic for a line in any state of its own copy (I, S, E or M).
  It keeps that copy until the Atomic's SnpInvalid reaches it and answers the
  snoop as any holder does, with its dirty data when it holds the line in M.
* Atomic operand. A hart answers the DataPull of its Atomic with exactly one
  WriteData flit, with the ``trk`` of the DataPull, beat 0 and the operand in
  data bits ``[31:0]`` (4 bytes) or ``[63:0]`` (8 bytes). It sends the flit
  without waiting for any other message of the slice. A second flit for one
  DataPull is a protocol error, and its outcome is not specified.
* Atomic response. A hart expects no line data for its Atomic. Its final
  response is AtomicData, or a Comp with err when the Atomic is answered at
  decode. It sends no CompAck for either, and it holds no copy of the line
  after the AtomicData.
* CompAck. After both beats of its CompData (from the slice or forwarded) or
  after the Comp of a CleanUnique, a hart sends CompAck with the ``trk`` of
  that response. It does so also when the CompData carries the error flag.
* Snoop answers. The answers that each snoop allows are listed below. A hart
  whose answer is I keeps no copy. Any other answer is a protocol error.
* Stash offers. A hart answers a StashOffer with StashAccept or StashDecline
  without waiting for any request of its own. It must decline when it has its
  own transaction on the line outstanding (note that the Comp of its own
  Stash may arrive after the offer, so a hart that stashes to itself may
  decline), and it may decline for any other reason, for example when it has
  no room for the line. After StashAccept it installs the line in S.
* Refusal. After a RetryAck for a request other than MaskUpdate, a hart sends
  that slice no refusable request and no MaskUpdate until it has resent every
  refused request there. It may send EvictClean and WriteBack to that slice
  meanwhile, for lines on which it has no transaction outstanding. On each
  CreditGrant it resends its oldest refused request to that slice, unchanged
  except that ``granted`` is set and ``txn`` may be new. Every refused request
  is resent, and a hart sets ``granted`` only on a resend that answers a
  CreditGrant. It never sets ``granted`` on an EvictClean or WriteBack.
* Mask updates. A hart sends its MaskUpdate to every slice and sends that
  slice nothing else until the MaskUpdate's Comp or RetryAck arrives. After a
  RetryAck it resends the MaskUpdate once it has resent every refused request
  at that slice.

.. list-table:: Allowed snoop answers
   :header-rows: 1
   :widths: 18 28 54

   * - Snoop
     - Hart's situation
     - Answer
   * - SnpInvalid
     - M, or evicting dirty
     - SnpRespData (I, dirty)
   * - SnpInvalid
     - S or E, or no copy
     - SnpResp (I)
   * - SnpClean
     - M
     - SnpRespData (S, dirty), keeps S
   * - SnpClean
     - E or S
     - SnpResp (S), keeps S
   * - SnpClean
     - Evicting dirty
     - SnpRespData (I, dirty)
   * - SnpClean
     - No copy
     - SnpResp (I)
   * - SnpMakeInvalid
     - Any
     - SnpResp (I), data discarded
   * - SnpSharedFwd, SnpUniqueFwd
     - Any
     - As in `Forwarding`_
   * - StashOffer
     - Any
     - StashAccept or StashDecline

Ordering and conflicts
======================

The slice serializes requests for one line in their decode order, which is
their arrival order at the REQ port, a refused request counting at its granted
resend. This holds across both tracker classes, so an EvictClean or WriteBack
on an eviction tracker is ordered with requests, snoops, stashes and walk
operations on its line exactly as a request on a request tracker would be, and
every row below that names a WriteBack or EvictClean applies to it. A request
waits until the transaction ahead of it on the line has released its tracker,
so its first snoop, DataPull, response or AXI read comes after the last inbound
message that the one ahead waits for (see `Trackers, retry and credit
grants`_). The DataPull of an Atomic is the one exception, because it is sent
at the Atomic's first pass through the tag pipeline, also while the Atomic
waits (see `Atomics`_). Requests for different lines are served independently,
and their order is free. The table gives the outcome wherever two requests, or
a request and a snoop, meet on one line, set, tracker or buffer.

.. list-table:: Conflicts
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Two harts request one line
     - Served one after the other in decode order. Every table in this
       document applies to each in turn.
   * - A hart's request for a line crosses a snoop of that line to it
     - The hart answers from its state at the time. When its request is
       served, the home judges it by the sharer vector then: a CleanUnique
       from a hart no longer listed is a ReadUnique, and a WriteBack or
       EvictClean from a hart no longer listed is stale (Comp alone). An
       Atomic snoops whichever harts are listed then.
   * - WriteBack from B and ReadShared from R on E{B}, WriteBack first
     - DataPull to B, Comp to B, then R gets CompData S from the slice and
       the line is O{R}.
   * - The same, ReadShared first
     - B forwards CompData S from its writeback buffer and answers
       SnpRespData (I, dirty, fwd). The line is O{R}. B's WriteBack is then
       stale and gets Comp alone. In both orders R has B's data, the slice has
       it dirty, and memory is not written.
   * - WriteBack from B and ReadUnique from R on E{B}, WriteBack first
     - DataPull to B, Comp to B, then R gets CompData M from the slice and
       the line is E{R}.
   * - The same, ReadUnique first
     - B forwards CompData M from its writeback buffer and answers SnpResp
       (I, fwd). The line is E{R}, and B's WriteBack gets Comp alone. In both
       orders R holds B's data in M.
   * - EvictClean from B and a read from R on E{B}
     - EvictClean first: the line becomes S{}, and R is served as from S{}.
       Read first: B answers SnpResp (I, not fwd), R gets CompData E from the
       slice, the line is E{R}, and the EvictClean gets Comp alone.
   * - WriteBack from B crosses SnpInvalid or SnpClean (a slice eviction,
       CleanShared or CleanInvalid)
     - B answers SnpRespData (I, dirty) from its writeback buffer. The data
       is written to memory, and B's WriteBack gets Comp alone. If the
       WriteBack is served first, the line becomes M{} and the later eviction
       or clean writes it.
   * - WriteBack from B crosses SnpMakeInvalid (MakeInvalid or Stash)
     - B answers SnpResp (I) and its data is discarded. Its WriteBack gets
       Comp alone. If the WriteBack is served first, the slice copy is
       discarded or overwritten instead. Memory is not written in either
       order.
   * - CleanUnique from A meets an invalidation of A (a ReadUnique or
       CleanUnique of C on S{A,C})
     - C first: A is invalidated and its CleanUnique is served as a ReadUnique
       with data, forwarded by C if C then holds the line in E. A first: A gets
       Comp E, C is invalidated, and C's CleanUnique becomes a ReadUnique.
   * - Atomics of two harts on one line
     - Served one after the other in decode order. Each computes on the
       value that the one before it left and returns that value as its old
       value. When harts add 1 to a word that holds v, the old values
       returned are v to v + n - 1, each once, and the word ends at v + n
       after n Atomics.
   * - An Atomic of R and a ReadShared, ReadUnique or CleanUnique of A on one
       line
     - Read first: A gets the value before the Atomic and sends its CompAck,
       then the Atomic sends SnpInvalid to A, which returns its dirty data if
       it wrote the line. Atomic first: the read finds M{} and gets the new
       value, as CompData S with the line O{A} for a ReadShared, or CompData
       M with the line E{A} for a ReadUnique. A CleanUnique from A, which the
       Atomic has invalidated, is served as a ReadUnique.
   * - WriteBack from B and an Atomic of R on E{B}, WriteBack first
     - DataPull to B, Comp to B, and the line is M{}. The Atomic then
       computes on B's data without a snoop.
   * - The same, Atomic first
     - The SnpInvalid crosses the WriteBack. B answers SnpRespData (I, dirty)
       from its writeback buffer, the data is written into the slice, and the
       Atomic computes on it. B's WriteBack is then stale and gets Comp alone.
       In both orders the line ends M{} with B's data under the Atomic's
       change, and memory is not written.
   * - EvictClean from B and an Atomic of R on E{B} or S{X} with B in X
     - EvictClean first: B is removed from the holders (E{B} becomes S{}),
       and the Atomic is served from the new state. Atomic first: B answers
       SnpResp (I), and its EvictClean is stale and gets Comp alone. In both
       orders the line ends M{}.
   * - EvictClean or WriteBack from R and R's own Atomic of the line
     - R sends the Atomic only after the Comp of its eviction, so the
       eviction is always served first. R holds no copy after its AtomicData,
       so no eviction of R follows the Atomic until R has read the line again.
   * - An Atomic of R and its own SnpInvalid and DataPull
     - The two reach R in any order, and R answers each without waiting for
       the other. Its snoop answer and its operand can be in flight together.
   * - A Stash of the line and an Atomic, Stash first
     - The Atomic waits until the offer has ended, then finds O{T}
       (SnpInvalid to T) or M{} and computes on P's data. The line ends M{}.
   * - The same, Atomic first
     - The Stash finds M{} with no holder, and P's line replaces the whole
       line, the Atomic's bytes included. T gets the offer as usual. In both
       orders memory is not written.
   * - A MakeInvalid and an Atomic of one line
     - MakeInvalid first: the Atomic misses and computes on the value in
       memory. Atomic first: the MakeInvalid discards the slice copy with the
       Atomic's result, and memory keeps its older value. In both orders the
       Atomic returns the old value that it found.
   * - A CleanShared or CleanInvalid, from a hart or a walk operation, and an
       Atomic of one line
     - Clean first: the Atomic is served from the state that the clean left.
       Atomic first: the clean finds M{}, writes the line to memory and leaves
       S{} (CleanShared) or I (CleanInvalid). A walk operation counts as
       decoded when the walk issues it, so a line that an Atomic writes after
       its clean can be dirty when the walk ends.
   * - A MaskUpdate of R and an Atomic of R
     - R sends nothing else to the slice while its MaskUpdate is outstanding,
       so their order is R's. A fill of an Atomic uses the mask taken at the
       Atomic's decode.
   * - A slice eviction of X and a request for X
     - If X is chosen as a victim first, the request waits until the
       back-invalidation and the dirty data collection are done, then misses.
       If the request is served first, X is busy and is not chosen. A
       request that still waits when the victim is chosen, such as a Stash of
       X that waits for a way, does not keep X busy, and it later misses.
   * - A request for Y and a miss in the same set that might evict Y
     - Free. Y may be resident or evicted when the request is served, and
       both are allowed.
   * - Two misses in one set
     - Free. Each chooses its way when it passes the tag pipeline, and a way
       taken by the other is busy.
   * - A Stash of X found outside its target's mask waits for a way, and a
       miss in the set may use the way of X
     - The miss can evict X as any victim. The Stash then decides again as a
       Stash of a line that is not in the slice.
   * - Stashes in one set whose target masks each allow only the way that
       holds the line of another of them, in a cycle
     - The first Stash to choose a way evicts the line of a waiting Stash and
       moves its own line there. A Stash whose line was evicted is served as a
       Stash of a line that is not in the slice, in a way freed by a move.
       Every Stash completes. At least one line of the cycle is evicted, and
       which ones are depends on timing.
   * - Stash of a line held M by B (E{B}) and ReadUnique from C, ReadUnique
       first
     - C gets CompData M from B and the line is E{C}. Then the Stash
       invalidates C (data discarded), writes P's data as M{} and offers it to
       T.
   * - The same, Stash first
     - B is invalidated, the line is written M{}, P gets Comp and T the offer.
       C's ReadUnique waits until T has answered (and sent CompAck after an
       accept). It then finds O{T} (SnpInvalid to T, CompData M) or M{}
       (CompData M), and the line becomes E{C}. In both orders memory is not
       written.
   * - StashOffer to T while T has a transaction on the line
     - T declines and the line stays M{}. T's request is served after the
       Stash.
   * - MaskUpdate while the hart's fills are in flight
     - The fills use the mask taken at their decode. Requests decoded after
       the MaskUpdate use the new mask.
   * - MaskUpdate while the hart owes a refused request
     - RetryAck. The hart resends it after its granted resends, so it stays
       behind every request that the hart sent before it.
   * - Every allowed way of a set busy
     - The miss waits without a response and goes on after a line of its set
       is released. Hits in that set and requests for other lines go on.
   * - No tracker of the class that the head request needs is free
     - The REQ buffer stops draining and earns no further REQ credits, while
       credits already owed still go out at one a cycle. Requests behind the
       head wait with it, also those that need the other class. Requests are
       later served in arrival order. Snoop answers, CompAcks and data keep
       flowing.
   * - EvictClean or WriteBack at the head while every request tracker is
       held or reserved
     - Decoded as soon as an eviction tracker is free. It needs no request
       tracker, but it still waits behind any transaction that holds its
       line.
   * - Every eviction tracker held by a WriteBack waiting for its WriteData
     - Requests that need a request tracker are still decoded and served. An
       EvictClean or WriteBack that reaches the head waits until one of those
       WriteBacks releases its tracker, and the REQ buffer stops behind it.
   * - EvictClean or WriteBack from a hart that owes a refused request
     - Decoded and answered as from any hart. The owed request, its grant
       and its resend are unchanged. The eviction is never for the line of
       the owed request, so the order between the two is free.
   * - A walk operation and an EvictClean or WriteBack on one line
     - Served in decode order, the walk operation counting as decoded when
       the walk issues it. A WriteBack served second after a clean or flush
       that snooped its hart is stale and gets Comp alone.
   * - Partition at its quota
     - RetryAck at decode, later a CreditGrant, then the granted resend,
       which is never refused.
   * - Grants and a blocked head request
     - At most 47 request trackers are reserved for grants, so the request
       at the head of the REQ buffer always gets a request tracker once one
       is released, and the resends behind it follow.
   * - A miss of a line whose earlier eviction is still in the writeback
       buffer or waiting for its write response
     - Either it is filled from the writeback buffer with no AXI read, or its
       AXI read is issued after the write response of the newest write of the
       line. Both are allowed, and in both the data is the newest data of the
       line, never that of an older eviction or of another line.
   * - A Stash of a line whose earlier eviction is still in the writeback
       buffer or waiting for its write response
     - The Stash reads no memory, so it does not wait. The line is written
       M{} in the slice, and when it is evicted again its write reaches memory
       after the older write, as for any line.
   * - A clean, flush or invalidate of a line whose write is outstanding
     - Comp after that write's response.
   * - A write of a line fails, and a later write of the line is answered
       OKAY
     - Reads of the line decoded between the two responses get err, from
       memory or from the buffer. The later write takes the line out of the
       poisoned-line table when it carried sound data, and reads decoded after
       its response, or whose AR comes after it, get no err (see `Errors`_).
   * - A write of sound data of a poisoned line waits for its response, and a
       later eviction of the line carries a double-bit error
     - The line stays in the poisoned-line table after both responses, and
       reads of it get err until a Stash, a MakeInvalid or ``POISON_CLEAR``
       removes it.
   * - A Stash, a MakeInvalid or ``POISON_CLEAR`` of a poisoned line and an
       OKAY response of a write of sound data of the line
     - Either removes the line, in either order or in the same cycle. Reads
       decoded after both are served normally.
   * - Messages to one hart on different channels
     - No order. Within a transaction, DataPull comes before Comp or
       AtomicData, and the Comp of a Stash is sent before its StashOffer, but
       the mesh may deliver them in any order.

No transaction waits forever. A transaction that makes no progress for
10,000 cycles, while the testbench returns credits, memory answers within its
latency and every hart answers the DataPull of its Atomic, is a hang.

Rules settled by the model checks
=================================

The Murphi models of the protocol and of the tag pipeline (see Model checks,
Decisions) had to settle the rules below. Each of them holds at the ports.

* The slice writes a line's directory entry with its planned final state when
  it decides a request, before its snoops are answered. A hart that is being
  snooped for the line can therefore hold a copy while its sharer bit is
  already clear. Such a copy counts as known to the slice until the hart
  answers the snoop, and the inclusion check of a testbench must count it so.
* ReadUnique and CleanUnique of a line in S or O send SnpInvalid to the other
  holders, and the grant is sent only after every answer has arrived.
* A WriteBack from the listed owner gets DataPull. The slice writes the data
  and then sends Comp.
* SnpClean leaves the snooped copy in S, because a snoop answer reports only I
  or S. A CleanShared of E{B} therefore leaves S{B}, or S{} when B answers I.
* The deposit of a SnpSharedFwd always carries the line, also from a clean E
  owner, and the line becomes O.
* A Stash writes its line once its WriteData and every SnpMakeInvalid answer
  have arrived, then sends Comp to the producer and then the StashOffer. The
  producer's snoop answer and its WriteData can be in flight together.
* MakeInvalid discards dirty data. Once every holder has answered, the line's
  value is the one in memory.
* EvictClean and WriteBack are never refused and are never counted against a
  quota. Each takes an eviction tracker at decode and waits at the head of
  the REQ buffer only while no eviction tracker is free.
* A CreditGrant can reach the hart before the RetryAck of the request that it
  answers. The hart keeps the grant and makes the granted resend once it has
  the RetryAck.
* A waiting transaction makes no way busy. The line of a Stash that waits for
  a way can therefore be evicted, and the Stash decides again as a Stash of a
  line that is not in the slice. This keeps Stashes whose target masks each
  allow only the way of another one's line from waiting for each other.
* An Atomic is applied only after every holder's snoop answer has arrived and
  any dirty data in it has been written into the slice, so a hart may keep
  writing the copy it holds while its own Atomic waits, and that write is
  ordered before the Atomic.
* The DataPull of an Atomic that waits behind its own hart's earlier read of
  the line goes out before that read's CompAck, so the operand can reach the
  slice before the CompAck. The slice takes the operand of a waiting Atomic in
  either order.

Memory port
===========

Each slice has its own AXI4 master. Every burst is one line: two beats of 32
bytes, INCR, line aligned, beat 0 first, with all write strobes set. ARID is
the request tracker, so a slice has at most one read outstanding per ARID,
and AWID is the writeback buffer entry.

The slice reads memory only for a miss of ReadShared, ReadUnique, CleanUnique
or Atomic whose line it cannot take from the writeback buffer. A written
line can be taken from its entry until a later write takes that entry, which
shows at the port as an AW with the same AWID, so a miss of the line can be
filled with no AXI read even after the write's B response. When a write of a
line takes an entry, every other entry that holds the line stops forwarding
it, so a read is only ever filled from the newest write of its line. It writes
memory only when it evicts a dirty line, and for a CleanShared or
CleanInvalid of a line with dirty data, whether a hart sent it or a partition
flush issued it. A WriteBack, a Stash, an Atomic or a forwarded read never
writes memory by itself.

The slice has at most one AXI transaction per line outstanding, read or
write. A read counts from its AR handshake to its last R beat, and a write
from its AW or first W handshake to its B response. A write is *pending* from
its decision until its B response. A write of a line sends neither its AW nor
its first W beat until the B response of every older write of that line.

Every memory write holds a writeback buffer entry and a pending-write record.
A slice has 16 entries and 32 records, and a write takes one of each when it
is decided. The entry is given back when the last W beat of the write is
accepted, and the record when its B response arrives. A write cancelled
before its write address is issued gives both back at once. An entry from
which a read is being filled is not free. A write is decided only while at
least two entries are free, because the last one is kept for a read that is
filled from the buffer in the same cycle. Records are held longer than
entries. A miss that needs a write therefore waits while all 32 records wait
for B responses, even when entries are free, and it is woken when a B
response gives a record back.

The testbench's memory may take any latency, return read data in any order
between IDs, interleave the R beats of different IDs, and return write
responses in any order between IDs. It must keep AXI4 order within one ID.
The slice may drive W beats before their AW handshake and keeps W beats in AW
order, as AXI4 requires. Any RRESP or BRESP other than OKAY is an error (see
`Errors`_).

Waits for writes
----------------

A read and a clean wait for the pending writes of their line in their own
trackers. In this section an Atomic that misses counts as a read. The memory
port keeps no shared list of waiting transactions, so a transaction that waits
for a slow write never holds up, in the memory port, a transaction of another
line. It still holds its request tracker, and the
write that it waits for holds a pending-write record, so many such waits can
delay another line through the shared trackers, records and writeback buffer
entries (see `Trackers, retry and credit grants`_ and `Way masks and way
choice`_).

* A miss that cannot be filled from the writeback buffer and whose line has a
  pending write issues its AR only when no write of its line is pending.
* A CleanShared, CleanInvalid or MakeInvalid, or an operation of a partition
  flush walk, that finds a pending write of its line completes only when no
  write of its line is pending. This includes the write that the clean itself
  makes.

The slice announces every B response, with its line and its result, to every
waiting transaction. A transaction whose line matches looks up the writeback
buffer and the pending-write table again. It keeps its way, its victim and its
planned state, and it does not decide again. A read may then be filled from
the writeback buffer entry of a younger write of the line, wait again for a
younger pending write, or issue its AR. A clean waits again for a younger
pending write, or completes when none is left. A line can have several
pending writes, for example when it is refilled from the writeback buffer,
written and evicted again while older writes wait for their responses, and a
transaction waits until none is left, however many there are.

A failed write puts its line into the poisoned-line table (see `Errors`_)
no later than 7 cycles after its B response, and a read from memory checks
its line against the table, and against the line entering it in that cycle,
when its AR leaves. A read whose AR comes after a failed B response of its
line therefore gets err, whether it waited for the write or found it retired
at its lookup. A write of sound data answered OKAY takes its line out of the
table in the cycle in which a failed write would put it in, and the check at
the AR leaves out the line leaving in that cycle, so a read whose AR comes
after such a response gets no err. A clean that waits for a failed write keeps the error, still
waits for every younger write of its line, its own included, and then gets
Comp with err.

The wait is never lost. A B response that arrives in the cycle in which a
transaction looks up its line, or in any cycle between that lookup and the
start of its wait, either is already seen by the lookup, so that the write is
no longer pending, or wakes the transaction. The lookup cycle is not visible
at the ports, so a test can vary the B response around it only by its
distance from the decode, and every such distance must end with the AR or the
Comp after the response.

A read whose line has no pending write and is not in the writeback buffer
waits for nothing in the memory port but the AR channel, whether its victim
is clean or dirty and whatever other transactions wait for writes of other
lines. Its AR leaves the slice 3 cycles after the tag pipeline starts its
tracker, so no later than 16 cycles after its decode while the AR channel is
ready and no other request of the slice is being decoded or is in the tag
pipeline.

A transaction woken by a B response sends its memory job again through the
tracker issue port. With no other tracker asking for that port and the AR
channel ready, a woken read issues its AR 9 cycles after the B response. A
woken clean with nothing left to wait for then completes as a clean that
found no pending write.

The ports show the following, and no more:

* The AR of a line never comes before the B response of a write of that line
  whose AW or first W beat came earlier, which follows from the rule of one
  AXI transaction per line.
* The Comp of a clean comes after the B response of every write of its line
  whose AW or first W beat came before the Comp, except a write started by a
  later transaction of the line. A clean that the slice completes at its
  lookup, because its line has no copy to write and no write pending, frees
  its line then. While its Comp waits for an RSP out credit, a later
  transaction of the line can take the line and start a write of it, and the
  Comp does not wait for that write. Any other clean holds its line until its
  Comp, so no other transaction starts a write of the line meanwhile.
* A CleanShared or CleanInvalid gets err when a write of its line fails and
  the failed B response is taken after the clean's decode and before its
  Comp, whether the clean is then active or waits behind another transaction
  of its line. A write started by a later transaction of the line gives it no
  err, because memory held the line's data as of the clean. A MakeInvalid
  gets err only when its own lookup finds the failed write pending. A clean
  decoded no more than 7 cycles after a failed B response of its line may get
  err.
* The ports do not show which response woke a transaction, whether a read
  waited before it was filled from the writeback buffer (no AR is issued
  either way), or the cycle of a lookup.

Errors
======

The error flag (``err``) of a response marks a request that could not be
served. A read answered with an error leaves its requester without a copy
and unlisted. The requester still sends CompAck. For a CompData the flag is set on both beats,
except after an AXI read error or a double-bit error in the data read from
the slice, when it is set from the first beat with the error on (beat 0 may
have gone out clean when only beat 1 failed). A requester treats a line with
the flag on either beat as failed. The grant of a CompData with err is none
(0) when the fence rule below refuses the read, and otherwise the grant that
the read would have had without the error. Its data is not specified.

An Atomic answered with an error writes nothing into its beat. After decode
its error response is AtomicData with err, grant none and a data field of
zero, and it is sent only after the operand has arrived, on every error path.
An Atomic answered at decode gets no DataPull, so its hart sends no operand.

Every slice keeps an error log (see `Error log and interrupt`_). The kind
column gives the ``KIND`` value that an event leaves in the log. Kinds 1 to 7
exist only with ``ECC_EN`` = 1.

.. list-table:: Errors
   :header-rows: 1
   :widths: 26 58 16

   * - Event
     - Response and action
     - Log kind
   * - Undefined REQ opcode (11 to 15)
     - Comp with err at decode, no tracker, nothing changes
     - not logged
   * - Atomic with a reserved ``amo_op`` (9 to 15) or ``amo_size`` (0 or
       1), or with an ``amo_offset`` that is not a multiple of its size, and
       every Atomic with ``AMO_EN`` = 0
     - Comp with err, grant none and ``trk`` 0 at decode, as for an
       undefined opcode. It takes no tracker, is never refused and sends no
       DataPull, and nothing changes. This holds also when the hart owes a
       refused request, and the Atomic is not counted as owed
     - not logged
   * - Double-bit error in any 64-bit word of the beat that an Atomic reads
     - AtomicData with err, and the beat is not written. The line is then
       written invalid if it was I or S before the Atomic, and stays M{} if it
       was E, O or M, so later reads of the damaged word get CompData with
       err. An E line stays M{} whatever its owner answered, because the
       slice keeps no record of whether it granted the owner E or M. A clean
       E line is therefore kept with its damage and is written to memory with
       the poisoned-line mark when it is evicted. Logged with set, way and
       syndrome, as for a read
     - 2, ``DATA_UE``
   * - Single-bit error in the beat that an Atomic reads
     - Corrected. The Atomic computes on the corrected beat and writes it
       with the new bytes, so the correction reaches the array with that
       write. AtomicData has no err. Logged with set, way and syndrome, as
       for a read
     - 1, ``DATA_CE``
   * - AXI read error on the fill of an Atomic, or an Atomic's fill of a
       poisoned line
     - AtomicData with err, the line is not installed and its way is left
       invalid. A fill of a poisoned line is one that a read would get with
       err (see the row of a read of a poisoned line). An Atomic that hits a
       line of the poisoned-line table in the slice is served normally, as a
       read is. An AXI read error is logged with the line address, and a
       poisoned line is not logged again
     - 8, ``AXI_READ``, or not logged
   * - Atomic that misses every way of a set with a fenced way
     - AtomicData with err once the operand has arrived. Nothing changes, and
       the Atomic counts as a miss
     - not logged
   * - MaskUpdate with a zero mask
     - Comp with err, the mask is unchanged
     - not logged
   * - Stash with ``STASH_EN`` = 0
     - Comp with err, no DataPull, nothing changes
     - not logged
   * - AXI read error on a fill
     - CompData with err (as above), the line is not installed and its way
       is left invalid. Logged with the line address
     - 8, ``AXI_READ``
   * - AXI write error
     - Memory may now hold older data than the slice wrote, so the line
       enters the poisoned-line table unless it is there already. A
       CleanShared, CleanInvalid or MakeInvalid gets Comp with err as
       `Waits for writes`_ states. A copy that a CleanShared kept in the
       slice is not marked, and hits on it are served normally. Logged with
       the line address
     - 9, ``AXI_WRITE``
   * - AXI write error while the poisoned-line table is full
     - The line does not enter the table. A later read of it is served
       normally, from memory with the older data or from a writeback buffer
       entry that still holds the line, so you must treat this case as an
       uncontained error. Logged with the line address
     - 9, ``AXI_WRITE``
   * - Single-bit error in a data word
     - Corrected. The corrected data is used, and it is written back to the
       array only if that row of the array has not been written since the
       read that found the error, so a correction read from a dirty victim
       never lands over the line that replaces it. A beat with a double-bit
       error in another word is not written back, by the correction or by
       an Atomic, and it is logged as for its double-bit error. Logged with
       set, way and syndrome
     - 1, ``DATA_CE``
   * - Double-bit error in data on a read
     - CompData with err from the damaged beat on (as above). The requester
       installs nothing, and the slice takes it off the line by the grant
       that the CompData carries. After grant E the line is written invalid,
       because its slice copy equals memory. After grant M the line becomes
       M{} and keeps its damaged copy, which a later slice eviction,
       CleanShared or CleanInvalid writes to memory with the poisoned-line
       mark (see the row of a line read out for a memory write). After grant
       S the requester leaves the sharers, an S line left without sharers
       stays S{}, and an O line left without sharers becomes M{}. This holds
       for the target of an accepted StashOffer too.
       The read keeps its tracker, and so its line, until the line is
       written this way, so every later request of the line is served from
       the new state. Logged with set, way and syndrome
     - 2, ``DATA_UE``
   * - Single-bit error in a directory way
     - Corrected. The corrected way is used and written back. Logged with
       set, way and syndrome
     - 3, ``DIR_CE``
   * - Double-bit error in a directory way
     - The way is written invalid and entered in the slice's fence table of 4
       entries, so it is never matched or chosen as a victim until software
       clears the entry. A request that hits another way of the set is served.
       A request that misses every way of a set with a fenced way gets its
       final response with err (CompData for a read, AtomicData for an Atomic
       as above, Comp with no DataPull otherwise) and changes nothing, because
       its line may be the damaged one. This holds from the request that finds
       the error, and for a WriteBack or EvictClean too, which is not answered
       as stale. Logged with set, way and syndrome
     - 4, ``DIR_UE``
   * - Double-bit error in a directory way while the fence table is full
     - The way is written invalid and is not fenced, so it can be allocated
       again. Logged with set, way and syndrome
     - 5, ``DIR_UE_UNFENCED``
   * - Double-bit error in a line read out of the data array for a memory
       write (a dirty victim, or the slice copy of a CleanShared or
       CleanInvalid)
     - The line is written to memory as read, with any word that holds a
       single-bit error corrected, because AXI4 carries no poison.
       Its address enters the slice's poisoned-line table of 8 entries, and
       its writeback buffer entry is marked poisoned. The Comp of a
       CleanShared or CleanInvalid that wrote it carries err only after an AXI
       write error. A CleanShared keeps the damaged copy in the slice, so later
       hits on the line get CompData with err (``DATA_UE``). Logged once per
       line, with the line address
     - 6, ``POISON``
   * - The same while the poisoned-line table is full
     - Written to memory as read and its writeback buffer entry is marked
       poisoned, but the line does not enter the table. A later read filled
       from that buffer entry gets CompData with err, and a read from memory
       is served normally. Logged with the line address
     - 7, ``POISON_FULL``
   * - A read of a poisoned line
     - A ReadShared, ReadUnique or CleanUnique that fills a line held in the
       table, from memory or from any writeback buffer entry, or that fills a
       line from a poisoned buffer entry, gets CompData with err on both
       beats, and the line is not installed. Not logged again
     - not logged
   * - OKAY write response of a line in the poisoned-line table
     - The line leaves the table when the write carried sound data, because
       memory then holds the newest data. A write that carried a line read
       with a double-bit error (``POISON`` and ``POISON_FULL``) leaves it
       there, and so does a write of sound data answered while a later write
       of the line with such a line was already decided (see the text below)
     - not logged
   * - An answer (SnpResp, SnpRespData, WriteData, CompAck, StashAccept or
       StashDecline) that the tracker named in it does not wait for
     - The tracker takes a SnpResp or SnpRespData only from a hart that it
       snooped and that has not answered yet, a WriteData only from the hart
       that received its DataPull while it waits for that data, a CompAck only
       from the requester of its read or the target of its accepted
       StashOffer while it waits for the CompAck, and a StashAccept or
       StashDecline only from the target of its outstanding StashOffer. A
       SnpResp, SnpRespData or WriteData is judged in the cycle in which it
       arrives at the slice, so one that arrives before its snoop or DataPull
       has left the slice is dropped, even if it is still queued in the slice
       when they leave. A hart answers a snoop once, so of its SnpResp
       and SnpRespData to one snoop the one that arrives first is taken and
       the other is dropped. A SnpRespData arrives with its beat 0, and a
       SnpResp that arrives in the same cycle as that beat is taken. Its
       beat 1 is taken only after its beat 0 was taken, and while a tracker
       holds beat 0 of one hart's SnpRespData, the SnpRespData of any other
       hart is dropped. Any other answer is dropped and changes
       nothing (no data is written and no tracker moves on), and its credit
       is returned as usual. A dropped SnpResp or SnpRespData is logged with
       the hart and the tracker named in it, a SnpRespData once, for its
       beat 1. A dropped WriteData, CompAck,
       StashAccept or StashDecline is not logged
     - 10, ``PROTOCOL``, or not logged

A line enters the poisoned-line table from an AXI write error no later than
7 cycles after the B response is taken at the port. A read of the line
decoded after that response gets CompData with err, whether it is filled
from memory or from the buffer. A read decoded before the response gets err when it is
filled from memory, because a read from memory waits for the response (see
`Memory port`_), but it can be filled from a buffer entry without err,
because the error is not known when the slice takes the line from the entry.

A line leaves the poisoned-line table when the slice decides a Stash or a
MakeInvalid of it, or when software clears its entry (``POISON_CLEAR``). This
holds for every line in the table, whichever error put it there. The
poisoned mark of a writeback buffer entry that still holds the line is
cleared at the same time. A read decoded after the Comp of that Stash or
MakeInvalid, or after the register write, is therefore served normally,
whether it is filled from memory or from the buffer. A Stash or MakeInvalid
of a line that did not enter the table (``POISON_FULL``) clears the mark of
its buffer entry in the same way. A Stash or MakeInvalid removes only a line
that is in the table when the slice decides it. One decoded before the B
response of a failed write of its line, or in the 8 cycles after it, can
therefore leave the line in the table. A MakeInvalid whose own lookup finds
the failed write pending always leaves it there.

A memory write of a line answered OKAY also removes the line from the
table, whichever error put it there, when the write carried sound data. A
write carries damaged data when the slice read its line with a double-bit
error (``POISON`` and ``POISON_FULL``), and such a write never removes its
line, even after a Stash, a MakeInvalid or ``POISON_CLEAR`` has cleared the
mark of its buffer entry. A write of sound data never removes its line when a
later write of the line with damaged data was decided before its response,
because memory will then hold the damaged data. The line then stays in the
table, and reads of it wait for the later write or are filled from its
poisoned buffer entry.

The removal takes effect in the cycle in which a failed write answered at the
same time would enter the table, no later than 7 cycles after the B response
is taken at the port. The slice takes at most one write response a cycle, so
a removal by a good write never falls in the cycle in which a failed write's
line enters. A read from memory does not match the line leaving the table in
the cycle in which its AR leaves. At the ports this gives the following rules
for a line whose newest answered write carried sound data and got OKAY.

* A read from memory whose AR comes after that B response gets no err. Every
  read from memory of the line waits for every earlier write of it (see
  `Waits for writes`_), so the newest write answered before the AR is the one
  that decides the flag.
* A read of the line decoded after that B response gets no err, whether it is
  filled from memory or from the buffer.
* A read decoded before that B response and filled from a buffer entry of the
  line may get either flag, because its flag is taken from the table when the
  slice takes the line from the entry.

A read that waits for, or is filled from, a later write of the line that
fails or carries damaged data follows the rules above for those errors
instead. A Stash, a MakeInvalid or
``POISON_CLEAR`` that removes the line in the same cycle as a good write
removes it once, with the same outcome. A line that enters the table in the
cycle of a removal finds the table as it was before the removal, so a full
table refuses it even when the removal frees an entry.

A read filled from a writeback buffer entry takes its error flag once, before
the first beat is sent, so both beats of its CompData carry the same flag.
This also holds when the line leaves the table or the entry loses its mark
while the beats are sent.

A fenced way stays fenced until software clears its entry (``FENCE_CLEAR``).
The entry is cleared in the cycle after the write completes, and requests
decided from then on may match or allocate the way. Note that a line that was
held in a fenced way is lost. Harts that hold copies of it are not snooped,
so you must treat ``DIR_UE`` and ``DIR_UE_UNFENCED`` as uncontained errors.

One read of a directory row can find damage in several ways. Every way with
a double-bit error is written invalid. The damaged ways that are not fenced
yet enter the fence table in ascending way order, each into the lowest free
entry. When fewer entries are free than such ways, the lowest ways are
fenced and the others are written invalid unfenced. A damaged way that is
already fenced keeps its entry and counts as fenced. For example, with
entries 1 and 3 free and double-bit errors in ways 2, 7 and 9, way 2 enters
entry 1, way 7 enters entry 3 and way 9 is left unfenced.

Every damaged way of the row is one error for the log, of kind ``DIR_CE``
for a single-bit error, ``DIR_UE`` for a double-bit error in a way that is
fenced after the read, and ``DIR_UE_UNFENCED`` otherwise. The errors of one
row are reported together, in one cycle. If the log is empty, it keeps the
lowest way with a double-bit error in full, or the lowest way with a
single-bit error when no way has a double-bit error, and every other damaged
way of the row adds one to ``ERR_COUNT``. If the log already holds an error,
every damaged way adds one. In the example above, an empty log ends with
``DIR_UE`` for way 2 and ``ERR_COUNT`` = 2, and with no free entry it would
end with ``DIR_UE_UNFENCED`` for way 2 and the same count. Against an error
of another source in the same cycle, the row takes part in the rule of
`Error log and interrupt`_ with the kind of the way it would keep.

A transaction that already holds the damaged line when the error is found (a
stash waiting for the answer to its offer, a read waiting for a snoop answer,
or an Atomic waiting for its operand) is not stopped by it. It completes as
planned and its responses carry no error flag, so the target of an accepted
offer gets CompData with S and the line's data. The change that the transaction
would then make to the directory entry is dropped and the way stays invalid,
whether it was fenced or the fence table was full. Its requester can therefore
end up holding a copy that the slice does not list.

Error injection
---------------

Error injection lets you reach every ECC row of the table through the ports.
You write the bit positions to ``INJ_BITS`` and ``INJ_BIT2``, the extra ways
of a directory injection to ``INJ_WAYS``, and then write ``INJ_CTRL`` with
``ARM`` set. The slice named by ``SLICE`` then flips the chosen bits in the
next write of the chosen structure, after which the injection is disarmed.

* Directory (``TARGET`` = 0). The next directory row that the slice writes into
  its RAM, whatever its set, gets the flips in the entry of way ``WAY`` and in
  the entry of every way whose bit is set in ``INJ_WAYS`` (bit w for way w).
  Every chosen way gets the same flips, so setting bit ``WAY`` of ``INJ_WAYS``
  changes nothing, and with ``INJ_WAYS`` zero only way ``WAY`` is damaged.
  ``BIT0`` and ``BIT1`` are bit positions within the stored way entry (see the
  table below). With ``TWO`` = 0 only ``BIT0`` is flipped. A position at or
  above the entry width flips nothing. A way entry is one protected word. Note
  that a row is written to the RAM a few cycles after the request that changes
  it, and that a read of a set whose row is still waiting to be written does
  not see the flips.
* Data (``TARGET`` = 1). The next 32-byte beat that the slice writes into
  its data array for a fill or for inbound data (WriteData, or snoop data
  kept by the slice) gets the flips. The fill of an Atomic counts as a fill.
  The operand of an Atomic is never written into the array, and the write of
  an Atomic's beat never takes the flips, so the injection stays armed for
  the next write of another kind. Positions 0 to 255 are the data bits of
  the beat (bit ``i`` is bit ``i`` of the data field of its flit), and
  position 256 + 8w + k is check bit ``k`` of 64-bit word ``w`` (data bits
  64w to 64w + 63). A position at or above 288 flips nothing. Two flips give
  a double-bit error only when both are in one word, and otherwise give two
  single-bit errors.

For both structures, ``THREE`` = 1 flips ``BIT2`` as well, with or without
``TWO``. ``BIT2`` is a position like ``BIT0``. A position that is named twice
is flipped once. A third flip lets you damage two words of one data beat
differently: with ``BIT0`` and ``BIT1`` in word 0 and ``BIT2`` in word 1, the
beat holds a double-bit error in word 0 and a single-bit error in word 1.
Three flips within one protected word are beyond SECDED, and their outcome is
not specified.

The error shows when the damaged way or word is next read. A directory way is
read by the next request or update of its set, and a data word by the next read
of its beat (a hit, a victim read-out, a clean or an Atomic). The requester
whose fill wrote the damaged beat receives the clean data from memory, but an
Atomic whose own fill was damaged finds the error when it reads its beat.

.. list-table:: Stored directory way entry
   :header-rows: 1
   :widths: 24 38 38

   * - Field
     - Test build (2 slices, 256 sets)
     - Default build (8 slices, 2,048 sets)
   * - State (0 = I, 1 = S, 2 = E, 3 = O, 4 = M)
     - [2:0]
     - [2:0]
   * - Tag
     - [35:3]
     - [30:3]
   * - Sharer vector
     - [67:36]
     - [62:31]
   * - RRPV
     - [69:68]
     - [64:63]
   * - Stored partition
     - [72:70]
     - [67:65]
   * - Check bits
     - [80:73]
     - [75:68]

The check bits and the syndrome use one Hsiao code for both structures.
Number the 8-bit values of weight 3 in ascending order, then those of weight
5, then weight 7. Data bit ``i`` of a protected word (a directory way entry
without its check bits, or a 64-bit data word) has the ``i``-th of these
values as its column, and check bit ``k`` has the column ``1 << k``. Check
bit ``k`` is the parity of the data bits whose column has bit ``k`` set. The
syndrome of a read is the XOR of the columns of every flipped bit, so a
single flip gives that bit's column and two flips give a non-zero even-weight
value.

The slice takes ``INJ_BITS``, ``INJ_BIT2``, ``INJ_WAYS`` and the fields of
``INJ_CTRL`` when ``INJ_CTRL`` is written with ``ARM`` set, so a later write
of ``INJ_BITS``, ``INJ_BIT2`` or ``INJ_WAYS`` does not change an armed
injection. All three keep their values after an injection, so clear
``INJ_WAYS`` before you inject into one way again. If you arm a structure of a
slice again before its earlier injection has written, the outcome of both is
not specified. With ``ECC_EN`` = 0 the injection registers read as zero, a
write to them completes without error and changes nothing, and the ECC log
kinds never occur.

Error log and interrupt
-----------------------

Each slice has its own log. The first error reported while the log is empty
is kept in full. ``ERR_STATUS`` gets ``VALID`` and the kind, and the other
registers of the log get the fields that the table names for that kind.
Fields that the kind does not use read as zero. Every later error of that
slice only increments ``ERR_COUNT``, which saturates at 0xFFFF. When two
errors of one slice are reported in one cycle, the one with the lower kind
number is kept and the other is counted. Two dropped snoop answers reported
in one cycle are two errors of one kind, so one is kept (the SnpResp) and the
other is counted. The order of errors that happen within a few cycles of
each other is not specified.

A damaged data word is reported on every read of its beat until the beat is
written again, so one correctable error can be reported more than once (a
word read twice before its correction is written back, for example), and an
uncorrectable one is reported on every read. A damaged directory way is
reported by every request or update that reads its row before the corrected
or invalidated row is written, which is normally exactly one. Every other
row of the table is reported once per event.

To clear the log, write ``ERR_CLEAR`` with bit 0 set. ``VALID``, the kind,
every field and ``ERR_COUNT`` go to zero in the cycle after the write
completes. An error reported in that cycle becomes the new first error.

The interrupt ``irq_o`` is high while any slice ``s`` has ``VALID`` set in
its log and bit ``s`` of ``IRQ_ENABLE`` set. ``IRQ_STATUS`` shows the
``VALID`` bit of every slice's log whether or not it is enabled. ``irq_o``
follows a change of the log or of ``IRQ_ENABLE`` within 2 cycles, so it
falls no later than 2 cycles after the write to ``ERR_CLEAR`` completes.

Registers
=========

One APB4 slave serves the whole cache on the core clock. ``PADDR`` is a
16-bit byte address, and every register is 32 bits wide and word aligned.

Access rules:

* ``PADDR[1:0]`` must be 0. An access with other low bits is treated as an
  access to an unmapped address.
* A read or write of an unmapped address completes with ``PSLVERR`` high and
  ``PRDATA`` zero, and changes nothing. Every address not listed in the
  register table is unmapped.
* A write to a read-only register completes with ``PSLVERR`` high and
  changes nothing, whatever ``PSTRB`` is.
* On a writable register ``PSTRB`` works byte by byte: a byte whose strobe is
  low keeps its old value. The merged word (the old value with the strobed
  bytes replaced) is checked and stored as a whole. A write with ``PSTRB``
  all zero therefore changes nothing and completes without error.
* Reserved bits read as zero, and a write to them is ignored unless a
  register says otherwise.
* A refused write (``PSLVERR`` high) changes no register.
* ``PPROT`` is ignored.
* The registers below answer without wait states, in the first cycle of the
  access phase. Registers added later may insert wait states, so your APB
  driver must accept any number of them.

A write to ``HART_PART_n`` or ``QUOTA_p`` takes effect in every slice no later
than 4 cycles after the write completes. A request decoded within those 4
cycles may see the old or the new value.

.. list-table:: Address ranges
   :header-rows: 1
   :widths: 30 70

   * - Range
     - Contents
   * - 0x0000 to 0x00FF
     - Identification and configuration
   * - 0x0100 to 0x01FF
     - Hart-to-partition map
   * - 0x0200 to 0x02FF
     - Tracker quota per partition
   * - 0x0300 to 0x03FF
     - Interrupt enable and status
   * - 0x0400 to 0x07FF
     - Error log, 0x80 bytes per slice at 0x0400 + 0x80 x s
   * - 0x0800 to 0x08FF
     - Error injection
   * - 0x0900 to 0x09FF
     - Fence table, 0x20 bytes per slice at 0x0900 + 0x20 x s
   * - 0x0A00 to 0x0AFF
     - Partition flush controls, 0x20 bytes per slice at 0x0A00 + 0x20 x s
   * - 0x0B00 to 0x0EFF
     - Poisoned-line table, 0x80 bytes per slice at 0x0B00 + 0x80 x s
   * - 0x1000 to 0x1FFF
     - Hit, miss and occupancy counters, 0x200 bytes per slice at
       0x1000 + 0x200 x s, 0x40 bytes per partition at
       0x1000 + 0x200 x s + 0x40 x p
   * - Every other address
     - Unmapped

Per-slice ranges have room for 8 slices. The ranges of slices at or above
``NUM_SLICES`` are unmapped, and so is every address in a range that the
register table does not list.

In the register table, ``s`` is a slice, ``p`` a partition and ``e`` a table
entry. Access RO is read-only. RW is read and write. W is write-only. A W
register reads as zero, and the action of a write is taken from the merged
word, so a write with ``PSTRB`` all zero does nothing.

.. list-table:: Registers
   :header-rows: 1
   :widths: 15 15 8 14 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x41504C4C
     - [31:0] fixed identification, "APLL" in ASCII
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - [31:16] major version 1, [15:0] minor version 0. The value does not
       follow the release number
   * - 0x0008
     - ``CONFIG0``
     - RO
     - build
     - [7:0] ``NUM_SLICES``, [15:8] ways (16), [23:16] request trackers per
       slice (48), [31:24] writeback buffer entries per slice (16)
   * - 0x000C
     - ``CONFIG1``
     - RO
     - build
     - [15:0] ``SETS``, [23:16] harts (32), [31:24] partitions (8)
   * - 0x0010
     - ``OPTIONS``
     - RO
     - build
     - [0] ``STASH_EN``, [1] ``ECC_EN``, [2] ``QUOTA_EN``, [3] ``AMO_EN``,
       [31:4] reserved
   * - 0x0100 + 4n, n = 0 to 3
     - ``HART_PART_n``
     - RW
     - 0x00000000
     - For k = 0 to 7: [4k+2:4k] partition of hart 8n + k, [4k+3] reserved
   * - 0x0200 + 4p, p = 0 to 7
     - ``QUOTA_p``
     - RW
     - 0x00000030
     - [5:0] request trackers that partition p may hold in each slice, 1 to
       48, [31:6] reserved
   * - 0x0300
     - ``IRQ_STATUS``
     - RO
     - 0x00000000
     - [s] ``VALID`` of the error log of slice s, for s below
       ``NUM_SLICES``
   * - 0x0304
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - [s] slice s may drive ``irq_o``, for s below ``NUM_SLICES``. Bits
       at or above ``NUM_SLICES`` are reserved
   * - 0x0400 + 0x80s
     - ``ERR_STATUS_s``
     - RO
     - 0x00000000
     - [0] ``VALID``, a first error is logged. [7:4] ``KIND`` (see
       `Errors`_)
   * - 0x0404 + 0x80s
     - ``ERR_COUNT_s``
     - RO
     - 0x00000000
     - [15:0] errors reported after the first, saturating at 0xFFFF
   * - 0x0408 + 0x80s
     - ``ERR_LOC_s``
     - RO
     - 0x00000000
     - [15:0] ``SET``, [19:16] ``WAY`` (kinds 1 to 5). [24:20] ``HART``,
       [30:25] ``TRK`` (kind 10)
   * - 0x040C + 0x80s
     - ``ERR_ADDR_LO_s``
     - RO
     - 0x00000000
     - [31:0] bits 31 to 0 of the line's byte address, bits [5:0] zero
       (kinds 6 to 9)
   * - 0x0410 + 0x80s
     - ``ERR_ADDR_HI_s``
     - RO
     - 0x00000000
     - [15:0] bits 47 to 32 of the line's byte address (kinds 6 to 9)
   * - 0x0414 + 0x80s
     - ``ERR_SYNDROME_s``
     - RO
     - 0x00000000
     - [7:0] syndrome of the damaged way or word (kinds 1 to 5). For data,
       the word is the lowest-numbered damaged 64-bit word of the beat
   * - 0x0418 + 0x80s
     - ``ERR_CLEAR_s``
     - W
     - 0x00000000
     - [0] ``CLEAR``, write 1 to empty the log and zero its count
   * - 0x0800
     - ``INJ_CTRL``
     - RW
     - 0x00000000
     - [2:0] ``SLICE``, [4] ``TARGET`` (0 = directory, 1 = data), [5]
       ``TWO`` (flip ``BIT1`` as well), [6] ``THREE`` (flip ``BIT2`` as
       well), [11:8] ``WAY`` (directory only), [16] ``ARM``, write 1 to arm,
       reads as zero
   * - 0x0804
     - ``INJ_BITS``
     - RW
     - 0x00000000
     - [8:0] ``BIT0``, [24:16] ``BIT1``
   * - 0x0808
     - ``INJ_WAYS``
     - RW
     - 0x00000000
     - [15:0] ``WAYS``, ways damaged besides ``WAY`` (directory only)
   * - 0x080C
     - ``INJ_BIT2``
     - RW
     - 0x00000000
     - [8:0] ``BIT2``
   * - 0x0900 + 0x20s
     - ``FENCE_VALID_s``
     - RO
     - 0x00000000
     - [3:0] entry e of the fence table is in use
   * - 0x0904 + 0x20s
     - ``FENCE_CLEAR_s``
     - W
     - 0x00000000
     - [1:0] ``INDEX``, [31] ``CLEAR``, write 1 to free entry ``INDEX``
   * - 0x0910 + 0x20s + 4e, e = 0 to 3
     - ``FENCE_ENTRY_s_e``
     - RO
     - 0x00000000
     - [15:0] ``SET``, [19:16] ``WAY``, [31] ``VALID``. An entry not in use
       reads as zero
   * - 0x0A00 + 0x20s
     - ``FLUSH_CTRL_s``
     - RW
     - 0x00000000
     - [15:0] ``WAYS``, [18:16] ``PART``, [20] ``BY_PART``, [21] ``FLUSH``
       (1 = flush, 0 = clean), [31] ``START``, write 1 to start, reads as
       zero
   * - 0x0A04 + 0x20s
     - ``FLUSH_STATUS_s``
     - RO
     - 0x00000000
     - [0] ``BUSY``, [1] ``DONE``
   * - 0x0B00 + 0x80s
     - ``POISON_VALID_s``
     - RO
     - 0x00000000
     - [7:0] entry e of the poisoned-line table is in use
   * - 0x0B04 + 0x80s
     - ``POISON_CLEAR_s``
     - W
     - 0x00000000
     - [2:0] ``INDEX``, [31] ``CLEAR``, write 1 to free entry ``INDEX``
   * - 0x0B40 + 0x80s + 8e, e = 0 to 7
     - ``POISON_ADDR_LO_s_e``
     - RO
     - 0x00000000
     - [31:0] bits 31 to 0 of the line's byte address, bits [5:0] zero
   * - 0x0B44 + 0x80s + 8e, e = 0 to 7
     - ``POISON_ADDR_HI_s_e``
     - RO
     - 0x00000000
     - [15:0] bits 47 to 32 of the line's byte address
   * - 0x1000 + 0x200s + 0x40p
     - ``HIT_s_p``
     - RW
     - 0x00000000
     - [31:0] reads and Atomics of partition p that hit in slice s,
       wrapping
   * - 0x1004 + 0x200s + 0x40p
     - ``MISS_s_p``
     - RW
     - 0x00000000
     - [31:0] reads and Atomics of partition p that missed in slice s,
       wrapping
   * - 0x1008 + 0x200s + 0x40p
     - ``OCC_s_p``
     - RO
     - 0x00000000
     - [31:0] resident lines of slice s whose stored partition is p

.. list-table:: Build values of the configuration registers
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build
     - ``CONFIG0``
     - ``CONFIG1``
     - ``OPTIONS``
   * - Default (8 slices, 2,048 sets, all options)
     - 0x10301008
     - 0x08200800
     - 0x0000000F
   * - Test (2 slices, 256 sets, all options)
     - 0x10301002
     - 0x08200100
     - 0x0000000F
   * - Test with every option off
     - 0x10301002
     - 0x08200100
     - 0x00000000

``HART_PART_n``. Hart ``h`` is in register ``h / 8``, field ``h % 8``. After
reset every hart is in partition 0. Byte lane ``j`` covers harts ``8n + 2j``
and ``8n + 2j + 1``. Change a hart's partition only while it has no request
outstanding or owed at any slice. The outcome of a change at any other time is
not specified, and the testbench never makes one.

``QUOTA_p``. The same quota applies in every slice. It counts request
trackers, including those reserved for the partition's credit grants, and
never eviction trackers. The merged write value is checked as a 32-bit
unsigned number. A value of 0 or above 48, including any value
with a reserved bit set, is refused with ``PSLVERR`` and the register keeps
its old value. Lowering a quota below a partition's count takes no tracker
away, and the partition's requests are refused until its count falls below
the new quota. Raising a quota lets the slice send credit grants to the
partition's waiting harts. With ``QUOTA_EN`` = 0 the quota registers behave
in the same way but have no effect.

Interrupt and error log
-----------------------

The log and ``irq_o`` work as `Error log and interrupt`_ describes.
``IRQ_STATUS`` is a view of the logs, so you clear a bit of it by clearing
that slice's log.

Fence table
-----------

``FENCE_ENTRY_s_e`` shows the set and way of each fenced way. A write to
``FENCE_CLEAR_s`` with ``CLEAR`` set frees entry ``INDEX``, whether or not
it is in use. With ``ECC_EN`` = 0 there is no fence table, the fence
registers read as zero, and a write to ``FENCE_CLEAR_s`` completes without
error and changes nothing.

Poisoned-line table
-------------------

``POISON_ADDR_LO_s_e`` and ``POISON_ADDR_HI_s_e`` hold the byte address of
the line in entry e, and read as zero while the entry is not in use. A write
to ``POISON_CLEAR_s`` with ``CLEAR`` set frees entry ``INDEX``, and a write
of the line's sound data answered OKAY frees its entry too (see `Errors`_). A
line enters the lowest free entry. When a damaged line and a write error enter in
the same cycle, the order of their two entries is not specified. With
``ECC_EN`` = 0 only AXI write errors enter the table.

Partition flush controls
------------------------

``FLUSH_CTRL_s`` sets up and starts the partition flush walk of slice s.
With ``BY_PART`` = 1 the walk takes every line of slice s whose stored
partition is ``PART``, in any way. With ``BY_PART`` = 0 it takes every valid
line in the ways whose bits are set in ``WAYS``. A clean (``FLUSH`` = 0)
writes dirty lines back and keeps them, and a flush (``FLUSH`` = 1) writes
them back and invalidates them. The walk itself is specified in
`Partition flush`_.

A write with ``START`` set stores the merged fields and starts the walk.
``BUSY`` is set from the cycle after that write completes until the walk
ends, when ``BUSY`` falls and ``DONE`` is set. ``DONE`` stays set until the
next start. While ``BUSY`` is set every write to ``FLUSH_CTRL_s``, with
``PSTRB`` all zero too, is refused with ``PSLVERR`` and changes nothing, so
the fields stay as they were at the start. A write without ``START`` only
stores the fields.

Counters
--------

``HIT_s_p`` and ``MISS_s_p`` count the ReadShared, ReadUnique, CleanUnique and
Atomic requests of partition p (the requester's partition at decode) that slice
s serves. An Atomic answered at decode is not counted. A request is counted
once, when the slice decides it: as a hit when its line is resident in the
slice then, and as a miss otherwise. A miss answered with err because its set
holds a fenced way is a miss. A request that waits behind another transaction
on its line is counted when it is decided after the wait. Both counters are 32
bits and wrap. A write replaces the value, so you clear a counter by writing
zero. An event in the cycle of the write is lost.

``OCC_s_p`` is the number of ways of slice s that hold a line (state other than
I) whose stored partition is p. A line's stored partition is the partition of
the request that allocated it (the target's partition for a Stash) and does not
change while the line stays in its way. The count changes on every fill,
eviction, invalidation, stash allocation and relocation, and partition flush.
It is taken when the slice writes the line's directory entry, so a fill counts
from its decision, and a fill that fails with an AXI read error is taken off
again when its way is written invalid. The fill of an Atomic counts as a fill,
and a line that an Atomic writes invalid after a double-bit error in its beat,
or a read granted E after a double-bit error in its data, is taken off the
count of its stored partition. A way lost to a double-bit
directory error is taken off the count of the partition in its entry as read,
when the state in its entry as read is not I. Flips of the state or partition
field can therefore make the count wrong, so inject into other fields when you
need exact counts. Every damaged way of a row is counted, so a read that finds
double-bit errors in two ways takes both lines off at once. The counter stops
at 0 and never wraps.

Every counter shows an event no later than 8 cycles after the slice decides
it. When no transaction is in progress at slice s and 16 cycles have passed,
the sum of ``OCC_s_p`` over p equals the number of lines resident in slice
s.

Measured targets
================

Targets are measured in the test configuration at the slice ports, over a
window that leaves out the first and the last 10% of the cycles of the run
and is at least 10,000 cycles long. The testbench's memory answers every read
and every write 72 cycles after the AR or the last W handshake, and the
testbench returns every credit within a few cycles so that it does not limit
the result.

.. list-table:: Targets
   :header-rows: 1
   :widths: 20 40 28 12

   * - Target
     - Workload
     - Measure
     - Required
   * - Data path busy
     - The 8 harts read random lines of a working set of half the slices'
       capacity (8 lines in every set of every slice), resident in the
       slices, and their private caches evict clean
     - Fraction of cycles in which the slice sends a DAT out flit
     - at least 90% in each slice
   * - AXI read busy, clean
     - The harts stream reads of lines that miss, each line once, and evict
       clean
     - Fraction of cycles with ``RVALID`` and ``RREADY`` high on the slice's
       AXI port
     - at least 90%
   * - AXI read busy, dirty
     - As above, but the harts write half of the lines and write them back,
       so half of the slice's victims are dirty
     - As above
     - at least 80%
   * - Isolation hit rate
     - Hart 0 has its own partition, mask 0x000F and a working set that fits
       4 ways of every set. The other 7 harts stream with mask 0xFFF0. The
       quotas keep the REQ channel below saturation
     - Fraction of hart 0's requests that cause no AXI read
     - at least 99%
   * - Isolation latency
     - As above
     - Mean cycles from hart 0's read entering the REQ port to its second
       CompData beat leaving the DAT out port, with the streams, divided by
       the same without them
     - at most 1.2
   * - Stash
     - Ping-pong grid: a producer hart writes one half of the buffer and
       stashes every finished line to the consumer hart, while the consumer
       reads the other half. A half holds one grid of 14 symbols of 2,048
       points (1,200 data and 848 null subcarriers, 16-bit I and Q, one
       antenna), 112 KiB or 1,792 lines
     - Fraction of the consumer's reads of grid lines that cause no AXI read
       (reads that hit its own private cache after an accepted stash count)
     - at least 98%
   * - Atomic spacing
     - Contended counter: the 8 harts send Atomic ADDs to one word of one
       line, which stays resident, each hart sending its next Atomic as soon
       as the AtomicData of its previous one arrives
     - Cycles per Atomic on that line: the window's length divided by the
       number of AtomicData flits sent in it
     - reported, about 23 expected

A data path beat at the slice ports is either hit data or fill data on DAT
out, so for the hit workload the DAT out rate is the busy fraction of the
data array's read path.

The Atomic spacing has no pass mark. The design takes about 23 cycles from
the release of one Atomic's tracker to the release of the next Atomic on the
same line, because the next one passes the tag pipeline only after that
release, and the release follows the beat write, the completion and the
release port. The contended-counter test of ``make test`` reports the
measured figure. Its final value and old values are checked as in `Ordering
and conflicts`_.
