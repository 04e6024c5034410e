Bludenz-HN interface specification
==================================

Bludenz-HN is one home-node slice of a 64-agent coherent mesh. Sixteen slices
share the physical address space by an address hash, and each slice is the home
of the lines that hash to it. The slice keeps an inclusive sparse snoop filter
of the lines that the agents cache, orders every request to a line, reads and
writes memory through one AXI4 master, serves non-caching I/O masters through
one AXI4 slave and is configured over APB. Each agent is a core with a private
cache of 64-byte lines running MESI.

This document defines everything that can be seen at the ports and registers.
A reference model and the tests are written from it alone. Where the RTL and
this document disagree, this document decides which one is fixed.

Sizes
-----

The slice is built at two sizes from one parameter set. The full size is the
size that is shipped. ``make synth`` synthesizes it, and the unit tests and
``make test-top`` simulate it. The layout size is selected by the define
``BZ_SIZE_LAYOUT``. ``make pnr`` lays it out and ``make synth-layout``
synthesizes it. It is simulated by ``make test-top-layout``,
``make test-sf-layout`` and the second build of ``make test-ctrl``, and its
netlist by ``make gate`` and ``make gate-top``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - parameter
     - full size
     - layout size
   * - filter sets x ways
     - 4096 x 16
     - 256 x 16
   * - filter banks
     - 16
     - 1
   * - tag bits, entry bits
     - 24, 50
     - 28, 54
   * - transaction trackers
     - 64
     - 16
   * - recall entries
     - 8
     - 8
   * - request buffer entries
     - 96
     - 96
   * - data buffer lines
     - 32
     - 32
   * - home ID (HID) and AXI master ID bits
     - 7
     - 5

A home ID names the unit that owns a transaction inside the slice. Trackers
have HIDs 0 to 63 and recall entries 64 to 71 at full size. At layout size
trackers have HIDs 0 to 15 and recall entries 16 to 23. Mesh flits always
carry the HID in a 7-bit field, zero-extended at layout size.

Ports
-----

All ports are synchronous to ``clk``. The slice has one clock domain and one
reset. The target clock is 533 MHz (1.876 ns).

The registers that drive and capture the ports outside the slice are on the
same balanced clock tree as those inside it. The path outside the slice from
such a register to an input, or from an output to such a register, takes at
most 30% of the period and at least 5% of it. Inside the slice the same budget
applies at every port between units, and the layout of a unit times it from
the clock arrival at its own earliest register rather than from an ideal edge
(``doc/layout.rst``, Constraints).

Clock, reset and strap
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock, rising edge
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low, reset of the whole coherence domain
   * - ``slice_id``
     - in
     - 4
     - slice number strap, held constant from reset
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any unmasked interrupt status bit is set

Mesh channels
~~~~~~~~~~~~~

Each channel carries one flit per cycle at most. A flit is transferred in every
cycle that its valid is high. The credit signal goes the other way and returns
one credit in every cycle that it is high.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - port
     - dir
     - width
     - description
   * - ``s_req_valid``
     - in
     - 1
     - request flit valid, agent to home
   * - ``s_req_flit``
     - in
     - 66
     - request flit
   * - ``s_req_credit``
     - out
     - 1
     - request link credit returned to the mesh
   * - ``s_rsp_valid``
     - in
     - 1
     - response flit valid, agent to home
   * - ``s_rsp_flit``
     - in
     - 30
     - response flit
   * - ``s_rsp_credit``
     - out
     - 1
     - response link credit returned to the mesh
   * - ``s_dat_valid``
     - in
     - 1
     - data flit valid, agent to home
   * - ``s_dat_flit``
     - in
     - 280
     - data flit
   * - ``s_dat_credit``
     - out
     - 1
     - data link credit returned to the mesh
   * - ``m_snp_valid``
     - out
     - 1
     - snoop flit valid, home to agent
   * - ``m_snp_flit``
     - out
     - 66
     - snoop flit
   * - ``m_snp_credit``
     - in
     - 1
     - snoop link credit from the mesh
   * - ``m_rsp_valid``
     - out
     - 1
     - response flit valid, home to agent
   * - ``m_rsp_flit``
     - out
     - 30
     - response flit
   * - ``m_rsp_credit``
     - in
     - 1
     - response link credit from the mesh
   * - ``m_dat_valid``
     - out
     - 1
     - data flit valid, home to agent
   * - ``m_dat_flit``
     - out
     - 280
     - data flit
   * - ``m_dat_credit``
     - in
     - 1
     - data link credit from the mesh

AXI4 master
~~~~~~~~~~~

The master is the memory port. Its ID is the HID of the tracker or recall
entry that issues the access, so the ID width is 7 bits at full size and 5 bits
at layout size (``N`` below). Addresses are 46 bits and data 256 bits.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - port
     - dir
     - width
     - description
   * - ``m_axi_awid``
     - out
     - N
     - write ID, the HID of the writer
   * - ``m_axi_awaddr``
     - out
     - 46
     - line address followed by six zero bits
   * - ``m_axi_awlen``
     - out
     - 8
     - always 1 (two beats)
   * - ``m_axi_awsize``
     - out
     - 3
     - always 5 (32 bytes)
   * - ``m_axi_awburst``
     - out
     - 2
     - always INCR
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - write address handshake
   * - ``m_axi_wdata``
     - out
     - 256
     - write data, beat 0 holds bytes 0 to 31 of the line
   * - ``m_axi_wstrb``
     - out
     - 32
     - byte strobes, all ones except for an I/O partial write
   * - ``m_axi_wlast``
     - out
     - 1
     - high on beat 1
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - write data handshake
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - N, 2
     - write response ID and status
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     - write response handshake
   * - ``m_axi_arid``
     - out
     - N
     - read ID, the HID of the reader
   * - ``m_axi_araddr``
     - out
     - 46
     - line address followed by six zero bits
   * - ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 8, 3, 2
     - always 1, 5 and INCR
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1, 1
     - read address handshake
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - N, 256, 2, 1
     - read data beat
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1, 1
     - read data handshake

AXI4 slave
~~~~~~~~~~

The slave is the I/O port for non-caching masters. Its ID is 4 bits wide.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - port
     - dir
     - width
     - description
   * - ``s_axi_awid``, ``s_axi_awaddr``
     - in
     - 4, 46
     - write ID and byte address
   * - ``s_axi_awlen``, ``s_axi_awsize``, ``s_axi_awburst``
     - in
     - 8, 3, 2
     - burst length, beat size and type
   * - ``s_axi_awvalid``, ``s_axi_awready``
     - in, out
     - 1, 1
     - write address handshake
   * - ``s_axi_wdata``, ``s_axi_wstrb``, ``s_axi_wlast``
     - in
     - 256, 32, 1
     - write data beat
   * - ``s_axi_wvalid``, ``s_axi_wready``
     - in, out
     - 1, 1
     - write data handshake
   * - ``s_axi_bid``, ``s_axi_bresp``
     - out
     - 4, 2
     - write response, OKAY or SLVERR
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - out, in
     - 1, 1
     - write response handshake
   * - ``s_axi_arid``, ``s_axi_araddr``
     - in
     - 4, 46
     - read ID and byte address
   * - ``s_axi_arlen``, ``s_axi_arsize``, ``s_axi_arburst``
     - in
     - 8, 3, 2
     - burst length, beat size and type
   * - ``s_axi_arvalid``, ``s_axi_arready``
     - in, out
     - 1, 1
     - read address handshake
   * - ``s_axi_rid``, ``s_axi_rdata``, ``s_axi_rresp``, ``s_axi_rlast``
     - out
     - 4, 256, 2, 1
     - read data beat
   * - ``s_axi_rvalid``, ``s_axi_rready``
     - out, in
     - 1, 1
     - read data handshake

APB
~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - port
     - dir
     - width
     - description
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1, 1, 1
     - APB control
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_prdata``
     - out
     - 32
     - read data
   * - ``s_apb_pready``
     - out
     - 1
     - high in the access phase of every transfer once reset has ended
   * - ``s_apb_pslverr``
     - out
     - 1
     - high for an address that maps no register

Every APB transfer completes in its first access phase, without wait states.

Mesh link
---------

The mesh has four channel types: request (REQ, agent to home), snoop (SNP, home
to agent), response (RSP, both ways) and data (DAT, both ways). There is no
ordering between channels, and the mesh can also deliver the flits of one
channel in a different order from the one in which they were sent. Neither side
relies on any delivery order.

Every channel is flow-controlled by link credits. A sender keeps a credit
counter per channel, which is zero after reset. A credit pulse adds one to the
counter, and each flit sent takes one. A flit is sent only when the counter is
above zero, and a flit received without a credit is a violation of the link
rules whose effect is undefined.

.. list-table:: Link credits
   :header-rows: 1
   :widths: 30 70

   * - direction
     - rule
   * - inbound REQ, RSP, DAT
     - The home buffers 8 REQ, 8 RSP and 4 DAT flits. After the filter
       initialization has ended it gives these credits by one pulse per cycle
       on each channel, and then returns one credit for each flit it consumes.
   * - outbound SNP, RSP, DAT
     - The home counters start at zero. The mesh gives credits by pulses and
       never has more than 15 credits outstanding on one channel.

Inbound responses and data are consumed without waiting for any request, so an
inbound RSP or DAT credit always returns within a bounded number of cycles.

Flit formats
------------

Fields are listed from bit 0. A bit not named in a table is reserved, is sent as
zero and is ignored on receipt. A field that an opcode does not use is also sent
as zero.

Request flit (REQ, 66 bits)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - bits
     - field
     - meaning
   * - [3:0]
     - op
     - request opcode
   * - [9:4]
     - src
     - requesting agent, 0 to 63
   * - [13:10]
     - txn
     - the agent's own transaction number, returned in every message to it
   * - [59:14]
     - addr
     - physical address, 46 bits. The line address LA is bits [59:20] and the
       byte offset in the line is bits [19:14]
   * - [60]
     - shared
     - 1 if the request uses a shared request credit, 0 if it uses the
       reserved one
   * - [61]
     - more
     - 1 if the agent has further requests waiting for a credit
   * - [64:62]
     - aop
     - atomic operation (Atomic) or sync operation (Sync)
   * - [65]
     - asize
     - operand size, 0 for 32 bits and 1 for 64 bits (Atomic and Sync)

The byte offset is used only by Atomic and Sync. It is ignored by every other
request.

.. list-table:: Request opcodes
   :header-rows: 1
   :widths: 10 20 70

   * - op
     - name
     - meaning
   * - 0
     - ReadShared
     - read for a shared copy, an exclusive copy may be granted
   * - 1
     - ReadUnique
     - read for a unique copy
   * - 2
     - Upgrade
     - the requester holds a shared copy and asks for ownership without data
   * - 3
     - ReadOnce
     - read of a copy that is not kept (no allocation at the agent)
   * - 4
     - WriteBack
     - write back a modified line, the requester keeps no copy
   * - 5
     - Evict
     - clean eviction of an exclusive or shared line
   * - 6
     - Atomic
     - atomic operation performed at the home
   * - 7
     - Sync
     - operation on a synchronization word (see Synchronization words)
   * - 8 to 15
     - unknown
     - completed with an error response

Opcodes 8 to 12 are used inside the slice for I/O reads, I/O full writes, I/O
partial writes, drain requests and sync cancels. Received from the mesh they
are unknown.

.. list-table:: Atomic operations (aop)
   :header-rows: 1
   :widths: 10 15 75

   * - aop
     - name
     - new value stored
   * - 0
     - ADD
     - old + operand, modulo 2 to the power of the size
   * - 1
     - SMIN
     - signed minimum of old and operand
   * - 2
     - SMAX
     - signed maximum of old and operand
   * - 3
     - UMIN
     - unsigned minimum of old and operand
   * - 4
     - UMAX
     - unsigned maximum of old and operand
   * - 5
     - SWAP
     - operand
   * - 6
     - CAS
     - operand if old equals the compare value, otherwise old
   * - 7
     - unknown
     - completed with an error response

.. list-table:: Sync operations (aop of a Sync request)
   :header-rows: 1
   :widths: 10 15 75

   * - aop
     - name
     - operation
   * - 0
     - SyncRead
     - read the value of a full word, or wait for one
   * - 1
     - SyncTake
     - read the value of a full word and set it empty, or wait for one
   * - 2
     - SyncWrite
     - store a value into an empty word and set it full
   * - 3
     - SyncClear
     - set a word empty
   * - 4 to 7
     - unknown
     - completed with an error response

Snoop flit (SNP, 66 bits)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - bits
     - field
     - meaning
   * - [2:0]
     - op
     - snoop opcode
   * - [8:3]
     - tgt
     - snooped agent
   * - [15:9]
     - hid
     - HID of the tracker or recall entry that sent the snoop
   * - [55:16]
     - la
     - line address
   * - [61:56]
     - fwd_tgt
     - requester to which a forward sends its data (forwards only)
   * - [65:62]
     - fwd_txn
     - requester's txn, copied into the forwarded data (forwards only)

.. list-table:: Snoop opcodes
   :header-rows: 1
   :widths: 10 18 72

   * - op
     - name
     - meaning
   * - 0
     - SnpFwdShared
     - send a shared copy to the requester and keep a shared copy
   * - 1
     - SnpFwdUnique
     - send the line and ownership to the requester and invalidate
   * - 2
     - SnpFwdOnce
     - send a copy to the requester and keep the current state
   * - 3
     - SnpInv
     - invalidate, dirty data to the home
   * - 4
     - SnpCopy
     - send a copy to the home and keep the current state
   * - 5
     - SnpRecall
     - invalidate, dirty data to the home (the agent treats it as SnpInv)
   * - 6, 7
     - reserved
     - never sent

Response flit (RSP, 30 bits)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - bits
     - field
     - meaning
   * - [2:0]
     - op
     - response opcode
   * - [8:3]
     - node
     - the agent at the far end, the source of an inbound and the
       destination of an outbound response
   * - [15:9]
     - hid
     - HID of the transaction
   * - [19:16]
     - txn
     - requester's txn
   * - [20]
     - err
     - the request completed with an error and had no effect
   * - [21]
     - rcred
     - the agent's reserved request credit is returned
   * - [22]
     - grant
     - one shared request credit is granted
   * - [23]
     - kept, deferred
     - in a SnpResp (kept), the snooped agent still holds a copy. In a Comp
       (deferred), the sync read was deferred
   * - [24]
     - data_home
     - the snooped agent sends a SnpData line to the home
   * - [25]
     - fwded
     - the snooped agent sent CompData to the requester
   * - [26]
     - wbb
     - the snoop was answered from the agent's write-back buffer
   * - [29:27]
     - count
     - number of shared credits returned, 1 to 4

.. list-table:: Response opcodes and their fields
   :header-rows: 1
   :widths: 8 16 14 62

   * - op
     - name
     - direction
     - fields used
   * - 0
     - SnpResp
     - agent to home
     - node, hid (of the snoop), kept, data_home, fwded, wbb
   * - 1
     - CompAck
     - agent to home
     - node, hid (of the transaction)
   * - 2
     - CreditReturn
     - agent to home
     - node, count
   * - 3
     - reserved
     -
     -
   * - 4
     - Comp
     - home to agent
     - node, hid, txn, err, rcred, deferred (Sync only)
   * - 5
     - SendData
     - home to agent
     - node, hid, txn
   * - 6
     - Credit
     - home to agent
     - node, rcred, grant
   * - 7
     - reserved
     -
     -

The hid of a Comp that owes no CompAck has no meaning, and agents ignore it.

Data flit (DAT, 280 bits)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - bits
     - field
     - meaning
   * - [1:0]
     - op
     - data opcode
   * - [7:2]
     - node
     - the agent at the far end, the source of data to the home and the
       destination of CompData
   * - [14:8]
     - hid
     - HID of the transaction or snoop, 0x7F for a sync value
   * - [18:15]
     - txn
     - requester's txn (CompData only)
   * - [19]
     - beat
     - 0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63
   * - [20]
     - last
     - 1 on the beat with the highest index of the message, beat 1 of a line
       and beat 0 of a single-beat flit
   * - [22:21]
     - state
     - granted state (CompData only)
   * - [23]
     - err
     - the data came from a failed memory read (CompData only)
   * - [279:24]
     - data
     - 32 bytes, byte 0 in bits [31:24]

.. list-table:: Data opcodes
   :header-rows: 1
   :widths: 8 16 20 56

   * - op
     - name
     - direction
     - use
   * - 0
     - CompData
     - home or owner to requester
     - line data for a read, the old value of an atomic, or a sync value
   * - 1
     - SnpData
     - agent to home
     - line data answering a snoop
   * - 2
     - WbData
     - agent to home
     - line data answering SendData for a WriteBack
   * - 3
     - AtomicData
     - agent to home
     - one beat with the atomic operand and compare value, or the value of a
       SyncWrite

A line takes two flits, beat 0 and beat 1, which may arrive in either order.
The flit with last = 1 is therefore not always the one that arrives last, and
the home never relies on the arrival order of beats. AtomicData, the atomic
result and a sync value are single flits with beat 0 and last 1.
CompData sent by an owner to a requester passes through the mesh and never
reaches the home.

.. list-table:: Granted states (CompData state)
   :header-rows: 1
   :widths: 10 12 78

   * - state
     - name
     - agent state after the fill
   * - 0
     - Copy
     - no allocation (ReadOnce, atomic results and sync values)
   * - 1
     - S
     - shared
   * - 2
     - E
     - exclusive clean
   * - 3
     - M
     - modified, only from an owner answering SnpFwdUnique

Addresses
---------

A physical address PA has 46 bits and a line 64 bytes, so the line address is
LA = PA[45:6], 40 bits. The slice of a line is the XOR of the ten 4-bit groups
of LA::

   slice(LA) = LA[3:0] ^ LA[7:4] ^ LA[11:8] ^ ... ^ LA[39:36]

A request whose slice is not the ``slice_id`` strap is a wrong-slice error.
Inside the slice a line is named by its slice address SLA = LA[39:4]
(``slice_addr`` in the RTL), and LA[3:0] is rebuilt from the strap and the XOR
of the nine groups of SLA.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - size
     - set index
     - bank
     - tag
     - tag bits
   * - full
     - LA[15:4]
     - LA[7:4]
     - LA[39:16]
     - 24
   * - layout
     - LA[11:4]
     - (one bank)
     - LA[39:12]
     - 28

The AXI master always addresses a whole line as ``{LA, 6'b0}``.

Request credits
---------------

Requests are flow-controlled end to end so that every request that reaches the
home has a buffer entry and none is ever retried. The request buffer has 96
entries. Entries 0 to 63 are reserved, one per agent (entry i for agent i),
entries 64 to 71 belong to the I/O port and entries 72 to 95 form a shared pool
of 24.

Every agent holds its reserved credit from the end of reset without any message.
A request sent on the reserved credit has shared = 0 and occupies the agent's
reserved entry. A request sent on a shared credit has shared = 1 and occupies a
pool entry. A request holds its entry until its transaction is complete.

Requests enter the buffer from three sources, the mesh, the I/O port and the
drain engine, at most one request per cycle. The sources are taken round robin,
with the mesh first after reset. A source that keeps a request waiting and has
a free entry for it is taken within three cycles.

The home grants shared credits one at a time, each with a Credit response with
grant = 1. Grants go round robin among the agents whose most recent request had
more = 1 and that have not sent a CreditReturn since that request. When a
CreditReturn of an agent reaches ``s_rsp`` in the same cycle as a request of
that agent with more = 1 reaches ``s_req``, or later but before the agent has
received a response to that request, either can be taken first, so whether the
agent stays eligible is then not specified. A grant is made only while the pool has a free
entry that is not already granted and only to an agent that holds fewer than
four shared credits. While a drain request waits for a pool entry, the last
free entry is kept for it and no grant takes it.
An agent holds a shared credit from its grant until the request that used it
completes, or until the agent returns it unused. A shared credit is used once.
When its request completes, the entry returns to the pool and not to the agent.
A request that ends with a Comp and owes no CompAck gives up its entry just
before that Comp is sent, so a Credit that grants the entry again can leave the
home ahead of the Comp.
An agent that has unused shared credits and no request waiting returns them
with a CreditReturn response (count = number returned). An agent never returns
more shared credits than it holds unused.

The reserved credit returns to its agent when the reserved-entry request
completes. It is carried with rcred = 1 in the home's Comp when that Comp ends
the transaction with no CompAck owed. Otherwise it is carried by a Credit
response with rcred = 1, sent after the CompAck arrives or, for a WriteBack
with data, after the data has been accepted by the memory port. A Credit
response may carry rcred = 1 and grant = 1 together. A request that completes
on a shared credit never returns anything with rcred.

Snoop filter
------------

The filter holds one entry for every line that any agent may hold. It has 4096
sets of 16 ways at full size. An entry holds a tag, a 2-bit state and a 17-bit
sharer field. The filter is inclusive, so a line evicted from the filter is
first recalled from every agent that holds it.

.. list-table:: Filter states
   :header-rows: 1
   :widths: 10 18 72

   * - state
     - name
     - sharer field
   * - 0
     - Invalid
     - unused, zero
   * - 1
     - Unique
     - [5:0] owner, which holds the line in E or M (the home cannot tell which)
   * - 2
     - SharedPtr
     - [5:0] first pointer, always valid, [11:6] second pointer, [12] second
       pointer valid
   * - 3
     - SharedCoarse
     - [15:0] group vector, bit g set when any of agents 4g to 4g+3 may hold a
       shared copy

Group g is agents 4g to 4g+3. It is also the cluster named by bit g of the
drain mask. Bits of the sharer field that a state does not use are zero.

Sharer updates
~~~~~~~~~~~~~~

The state after each transaction is written by the filter lookup of that
transaction, so it holds while the transaction is still running. Adding a
sharer R works as follows:

* Unique O becomes SharedPtr {O, R}.
* SharedPtr with one pointer P (P not R) becomes SharedPtr {P, R}.
* SharedPtr {P, Q} with R not among them becomes SharedCoarse with the groups of
  P, Q and R marked. A third sharer always converts the entry.
* SharedCoarse gets the group of R marked.
* A sharer already listed leaves the entry unchanged.

An agent is removed only where the entry names it precisely. Unique naming the
agent becomes Invalid. SharedPtr with the agent as its only pointer becomes
Invalid. SharedPtr {P, A} becomes SharedPtr {P}, held in the first pointer. The
order of two pointers is not visible at the ports. A SharedCoarse entry and an
entry that does not name the agent stay unchanged. Removals are made for Evict,
for a WriteBack that finds the agent no longer owner, and for a snoop answered
from a write-back buffer.

Snoop expansion
~~~~~~~~~~~~~~~

An invalidation of a SharedPtr entry snoops every pointer except the requester.
An invalidation of a SharedCoarse entry snoops every agent of every marked
group except the requester, including agents that hold no copy. Every snoop is
answered by exactly one SnpResp, and the home counts one ack per snoop sent.
The snoops of one transaction may be sent in any order, at most one per cycle,
and never more than one snoop per line is outstanding toward one agent.

Replacement
~~~~~~~~~~~

A lookup that must allocate an entry chooses its way among the ways of the set
that no transaction or recall is using. A transaction uses the way of its
entry from its lookup until it ends, except an Evict or a WriteBack, which
makes its whole change to the entry in its lookup and uses the way only there.
A way that such a lookup leaves valid can therefore be chosen by the next
lookup of the set. It takes an Invalid way if there is
one, then a single-holder way (Unique, or SharedPtr with one pointer), then any
way. Within each class the tree pseudo-LRU order decides. The tree has 15 node
bits. Node 0 is the root and node n has children 2n+1 and 2n+2. The leaves,
left to right, are ways 0 to 15. The search starts at the root and at each node
goes to child 2n+1+b, where b is the node bit, unless that subtree holds no
eligible way, in which case it goes to the other child. A lookup that hits or
allocates a way sets every node bit on the way's path to point away from it.
Every request lookup that hits an entry or allocates one updates the tree,
WriteBack and Evict included. The removal made for a snoop answered from a
write-back buffer and scrub accesses leave the tree unchanged. All node bits
are zero after initialization. Because busy ways are excluded, the chosen way
depends on timing. A lookup that allocates also leaves out the way that a
lookup of the same set one cycle behind it hits, and chooses by the tree as it
was before that hit. No other spacing of two lookups does this. The spacing is
that of the filter pipeline, so the two requests may reach the request port
any number of cycles apart. A reference model predicts the chosen way exactly
only when no way of the set is busy and no hit of the set follows the lookup
by one cycle, and otherwise checks that the chosen way was eligible.

A valid victim is handed to one of the eight recall entries. A recall starts
only on a line that no transaction holds, other than an Evict or WriteBack
past its lookup, because busy ways are never chosen, and the victim's entry
leaves the filter when the recall starts. Such an Evict or WriteBack has made
its change and only sends its Comp while the recall runs, and its agent
answers the recall's snoop as having no copy (see Snoop responses). The recall
entry sends SnpRecall to every holder named by the victim entry (for a coarse
entry, every agent of every marked group), writes returned dirty data to memory
and finishes when every SnpResp has arrived and the write has been accepted by
the memory port. A request for the victim line waits until the recall has
finished and then runs as if the line had never been cached.

Accesses to one set are applied one at a time in the order of their lookups,
whatever their spacing in the pipeline, so every lookup sees the effect of
every earlier one, except for that victim choice (Replacement). A lookup that
misses reads memory only once a way is certain to be available for it,
counting the ways that other accesses of the same set in the pipeline may
take.

Error-correcting code
~~~~~~~~~~~~~~~~~~~~~

Every entry is protected by a single-error-correcting, double-error-detecting
code. The data word d has 43 bits at full size and 47 bits at layout size::

   d = {tag, state, sharers}   sharers d[16:0], state d[18:17], tag above

The code is an extended Hamming code. Number the Hamming positions from 1 to 49
at full size (1 to 53 at layout size). The check bits c0 to c5 sit at positions
1, 2, 4, 8, 16 and 32. The data bits fill the other positions in ascending
order, d[0] at position 3, d[1] at 5, d[2] at 6, d[3] at 7, d[4] at 9 and so on,
d[42] at 49 (d[46] at 53 at layout size). Check bit ci is the XOR of the data
bits whose position has bit i set. Check bit c6 is the XOR of all data bits and
c0 to c5, so the whole word has even parity. The stored entry is
``{c6, c5, c4, c3, c2, c1, c0, d}``, 50 bits at full size and 54 bits at layout
size. An all-zero entry is a valid Invalid entry.

On a read the syndrome s has bit i equal to ci XOR the check bit recomputed
from the stored data, and p is the XOR of all stored bits.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - syndrome
     - outcome
   * - s = 0, p = 0
     - no error
   * - p = 1, s names a position of the word or is zero
     - single-bit error at position s (s = 0 means c6), corrected
   * - p = 1, s beyond the last position
     - double-bit error
   * - s not 0, p = 0
     - double-bit error

A single-bit error is corrected, the corrected row is written back and the
access runs again. It is counted and logged, and it changes nothing else that
the ports can see except latency. A double-bit error is logged with its set and
way and raises the fatal interrupt. The entry is rewritten as Invalid with
correct check bits and the access continues as if it had missed, so the
coherence of that line is lost and software is told. A scrub or walk read that
finds a double-bit error rewrites the entry as Invalid in the same way, also
when a live transaction holds its way. That transaction runs on as its own
lookup decided, and the way stays out of victim choice until it ends. The next
lookup of the line then misses.

A background scrub, enabled in ``SCRUB_CTRL``, reads one set at a time in set
order, corrects and logs as above, and writes back only rows that had an
error.

Scrub reads and the reads of the drain walk are background reads. A background
read takes a pipeline slot for which no lookup is offered. A background read
that is due and has found no such slot for 16 cycles takes the next slot whose
filter bank is not being written, and the lookup offered in that cycle is
delayed by one cycle. A due background read therefore starts within 20 cycles
even when a lookup is offered in every cycle. When a scrub read and a walk read
are both due they take turns, so each starts within 40 cycles. A walk read is due
from the start of the walk until its last set has been read, except while an
entry it has found waits to be entered as a drain request.

A background read takes its place among the accesses of its set in the cycle
in which it starts. It never hits, allocates or changes the pseudo-LRU tree. A
background read that finds an error logs it and writes back the newest row of
its set with the error corrected, so it never undoes the change of an access
that started before it, and every access that starts after it finds the
corrected row. A scrub read finds the corrections of every access of its set
that started before it, so an error that a lookup has corrected is not counted
again. A walk read finds the entries as left by the accesses of its set
that started at least three cycles before it, and can miss the change of one
that started one or two cycles before it. From the start of the walk no lookup
can add a masked agent to an entry, so a change that is missed can only have
removed one, and the drain request that follows from it has no effect.

Transactions
------------

A transaction starts when its request is taken from the head of its line's wait
chain and ends when its last message has arrived. The table gives the home
action for each request and the filter state at its lookup. R is the requester
and O the owner named by a Unique entry.

.. list-table::
   :header-rows: 1
   :widths: 14 18 44 24

   * - request
     - state at lookup
     - home action
     - filter after
   * - ReadShared
     - Invalid
     - memory read, CompData E
     - Unique R
   * - ReadShared
     - SharedPtr or SharedCoarse
     - memory read, CompData S
     - R added
   * - ReadShared
     - Unique O, O not R
     - SnpFwdShared to O, which sends CompData S to R
     - SharedPtr {O, R}
   * - ReadShared
     - Unique R
     - memory read, CompData E
     - Unique R
   * - ReadUnique
     - Invalid or Unique R
     - memory read, CompData E
     - Unique R
   * - ReadUnique
     - SharedPtr or SharedCoarse
     - SnpInv to every other holder, memory read, CompData E after every ack
     - Unique R
   * - ReadUnique
     - Unique O, O not R
     - SnpFwdUnique to O, which sends CompData E or M to R and invalidates
     - Unique R
   * - Upgrade
     - SharedPtr naming R
     - SnpInv to the other pointer if any, Comp after every ack
     - Unique R
   * - Upgrade
     - any other
     - handled as ReadUnique, with CompData
     - Unique R
   * - ReadOnce
     - Unique O, O not R
     - SnpFwdOnce to O, which sends CompData Copy to R and keeps its state
     - unchanged
   * - ReadOnce
     - any other
     - memory read, CompData Copy
     - unchanged
   * - WriteBack
     - Unique R
     - SendData, then WbData from R is written to memory
     - Invalid
   * - WriteBack
     - any other
     - Comp, no data
     - R removed where precise
   * - Evict
     - any
     - Comp
     - R removed where precise
   * - Atomic
     - any
     - SendData, SnpRecall to every holder, memory read unless dirty data
       came back, operation, memory write, CompData Copy with the old value
     - Invalid
   * - Sync
     - any
     - SendData for a SyncWrite, SnpRecall to every holder, memory read
       unless dirty data came back, word operation, memory write when the
       word changed or dirty data came back, Comp (see Synchronization words)
     - Invalid
   * - I/O read
     - Unique O
     - SnpCopy to O, which keeps its state, data from O to the I/O master
       (memory read if O had no copy)
     - unchanged
   * - I/O read
     - any other
     - memory read
     - unchanged
   * - I/O full write
     - any
     - SnpInv to every holder, memory write of the I/O data
     - Invalid
   * - I/O partial write
     - Unique O
     - SnpInv to O, merge of the I/O bytes into the returned dirty line, full
       memory write (strobed write if O returned no data)
     - Invalid
   * - I/O partial write
     - any other
     - SnpInv to every holder, strobed memory write
     - Invalid
   * - drain
     - names an agent of the drain mask
     - SnpRecall to every masked holder, dirty data to memory
     - masked agents removed
   * - sync cancel
     - any
     - SnpRecall to every holder, memory read unless dirty data came back,
       cancel of one deferred read, memory write when the word changed or
       dirty data came back
     - Invalid
   * - victim recall
     - (the evicted entry)
     - SnpRecall to every holder, dirty data to memory
     - (way reused)

"Every other holder" excludes R. SnpRecall is sent only by recall entries,
atomics, sync operations, sync cancels and drain requests, and every other
invalidation is SnpInv. "R added"
follows the sharer updates above. When an invalidation goes to a Unique owner
that answers with dirty data, the home writes that data to memory, merged with
the I/O bytes for an I/O partial write. For an I/O full write, which replaces
every byte, the returned data is discarded. For a drain request the masked
agents are removed from a Unique or SharedPtr entry, and the masked groups are
cleared from a SharedCoarse entry, whose every agent was snooped. An entry left
with no holder becomes Invalid.

A transaction that answers from memory sends its CompData only after every
SnpResp it is owed has arrived, together with every SnpData line that a
SnpResp announced with data_home = 1.

The rows for a read that finds its own requester as Unique R are never reached
while agents keep the rule of one outstanding request per line. An agent sends
a read only from I, and an agent in I stays named as Unique owner only while
its own WriteBack or Evict of the line is outstanding. The rows remain as a
safe answer.

Message sequences
~~~~~~~~~~~~~~~~~

The sequences below give every message in the order of its causes. Messages in
one step may be sent and arrive in any order.

Read from memory (ReadShared, ReadUnique, ReadOnce, Upgrade handled as
ReadUnique):

1. R sends the request.
2. The home sends SnpInv to each other holder where the table says so and
   issues an AXI read.
3. Each snooped agent sends SnpResp, and SnpData if it held the line modified.
4. The home sends CompData, two beats with R's txn and the tracker's HID.
5. R sends CompAck after both beats have arrived.
6. For a reserved-credit request the home sends Credit with rcred = 1.

Forward (ReadShared, ReadUnique or ReadOnce to a line Unique at O):

1. R sends the request.
2. The home sends SnpFwdShared, SnpFwdUnique or SnpFwdOnce to O with fwd_tgt = R
   and fwd_txn = R's txn.
3. O sends CompData to R with the snoop's HID and fwd_txn, and SnpResp with
   fwded = 1 to the home. After SnpFwdShared from M, or after any snoop
   answered from the write-back buffer except SnpFwdUnique, O also sends
   SnpData to the home, which writes it to memory.
4. If O answers fwded = 0, the home reads memory and sends CompData itself,
   with state S for ReadShared, E for ReadUnique and Copy for ReadOnce.
5. R sends CompAck to the home after both beats have arrived.
6. The transaction ends when the SnpResp, the CompAck and any SnpData write have
   arrived and been accepted. A reserved-credit request then gets Credit with
   rcred = 1.

Upgrade on a SharedPtr entry naming R:

1. The home sends SnpInv to the other pointer, if any.
2. After every SnpResp the home sends Comp with rcred = 0.
3. R sends CompAck, and a reserved-credit request then gets Credit with
   rcred = 1.

WriteBack from the owner:

1. R sends WriteBack and keeps the data in its write-back buffer.
2. The home sends SendData.
3. R sends WbData, two beats with the HID of SendData, and frees its
   write-back buffer.
4. The home writes the line to memory. Once the memory port has accepted the
   write, a reserved-credit request gets Credit with rcred = 1.

WriteBack that finds R no longer owner, Evict, and every request completed with
an error: the home sends Comp, with rcred = 1 for a reserved-credit request.
No CompAck follows.

Atomic:

1. R sends Atomic with aop, asize and the byte offset.
2. The home sends SendData to R and SnpRecall to every holder, R included if
   it holds the line.
3. R sends AtomicData. Holders send SnpResp, and SnpData if modified.
4. Once every holder has answered, the home reads memory unless a holder
   returned dirty data.
5. The home performs the operation and writes the whole line to memory, also
   when a compare-swap fails.
6. The home sends one CompData flit, state Copy, beat 0, last 1, with the old
   value zero-extended in bits [63:0] of the data field (bytes 0 to 7 of the
   beat).
7. R sends CompAck, and a reserved-credit request then gets Credit with
   rcred = 1.

Agent obligations
-----------------

The home relies on these rules. The testbench agents follow them, and a
reference model may check them.

* An agent answers every snoop without waiting for any of its own outstanding
  requests, including requests for the same line.
* An agent has at most one outstanding request per line and at most 16
  outstanding requests in all, each with its own txn. A WriteBack or Evict is
  outstanding until its Comp or SendData arrives, and no request for the line
  is sent before then.
* An agent sends a request only when it holds a credit for it.
* An agent sends WriteBack only for a line in M and Evict only for a line in E
  or S, and holds no copy after sending either. A line in S may also be dropped
  silently.
* An agent sends Upgrade only while it holds the line in S and never drops that
  copy silently while the Upgrade is outstanding. It accepts CompData in place
  of Comp for its Upgrade.
* An agent sends CompAck for every CompData after both beats (one for an atomic
  result) have arrived, and for the Comp of an Upgrade. No other Comp is
  acknowledged, and a sync value (hid 0x7F) is never acknowledged.

Snoop responses
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 10 9 7 10 8 42

   * - snoop
     - held
     - after
     - kept
     - data_home
     - fwded
     - data sent
   * - SnpFwdShared
     - E
     - S
     - 1
     - 0
     - 1
     - CompData S to requester
   * - SnpFwdShared
     - M
     - S
     - 1
     - 1
     - 1
     - CompData S to requester, SnpData to home
   * - SnpFwdUnique
     - E
     - I
     - 0
     - 0
     - 1
     - CompData E to requester
   * - SnpFwdUnique
     - M
     - I
     - 0
     - 0
     - 1
     - CompData M to requester
   * - SnpFwdOnce
     - E or M
     - same
     - 1
     - 0
     - 1
     - CompData Copy to requester
   * - SnpInv, SnpRecall
     - S or E
     - I
     - 0
     - 0
     - 0
     - none
   * - SnpInv, SnpRecall
     - M
     - I
     - 0
     - 1
     - 0
     - SnpData to home
   * - SnpCopy
     - E or M
     - same
     - 1
     - 1
     - 0
     - SnpData to home
   * - any
     - no copy
     - I
     - 0
     - 0
     - 0
     - none

wbb is 0 in every row above. "No copy" covers a line that is invalid, a line
whose Evict is in flight and a write-back buffer that has already been
surrendered. Forwards and SnpCopy go only to the owner named by a Unique entry,
so they never reach an agent that holds the line in S. After the Comp of an
Upgrade the agent holds the line in E.

Write-back buffer
~~~~~~~~~~~~~~~~~

After sending WriteBack an agent keeps the line's data in a write-back buffer
until the WriteBack receives Comp or SendData. The first snoop for that line
that meets the buffer is answered from it with wbb = 1, kept = 0, and the data
is surrendered.

.. list-table::
   :header-rows: 1
   :widths: 24 10 10 56

   * - snoop meeting the buffer
     - data_home
     - fwded
     - data sent
   * - SnpFwdShared
     - 1
     - 1
     - CompData S to requester, SnpData to home
   * - SnpFwdOnce
     - 1
     - 1
     - CompData Copy to requester, SnpData to home
   * - SnpFwdUnique
     - 0
     - 1
     - CompData M to requester, ownership passes with it
   * - SnpInv, SnpRecall, SnpCopy
     - 1
     - 0
     - SnpData to home

Every later snoop before the WriteBack completes is answered as no copy. The
home writes every SnpData to memory except the answer to SnpCopy with wbb = 0,
whose owner keeps its modified line. After a wbb = 1 answer the home removes
the agent from the filter where precise and records the agent and the line
until a request of that agent for that line is looked up. A WriteBack whose
line is recorded for its agent completes with Comp and no data, whatever the
filter entry holds. An entry that a miscorrection (see ECC_INJ) has made name
the agent as owner again is then written Invalid. The home keeps five such
records per agent, one for each credit that an agent can hold (its reserved
credit and four shared credits). A wbb = 1 answer can reach the home after the
WriteBack has been looked up only when an ECC error has removed the agent from
the entry and a later snoop overtakes the WriteBack's Comp. Its record stays
until the agent's next request for the line, and a wbb = 1 answer that finds
the five records of its agent in use is not recorded. While a WriteBack that
found its agent owner waits for its WbData, the home sends no recall snoop for
its line, also when a miscorrected entry names the line again. SendData for a
surrendered buffer must never happen, and an agent that receives one reports a
protocol error.

For a forward answered with wbb = 1 the removal leaves these entries:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - forward
     - filter after the answer
   * - SnpFwdShared
     - SharedPtr {R}, the requester's pointer alone
   * - SnpFwdOnce
     - Invalid
   * - SnpFwdUnique
     - Unique R, unchanged

The home sends no snoop for a line to an agent before that agent has
acknowledged the data or Comp that made it a holder, because the transaction
holds the line until its CompAck. A snoop therefore never overtakes the fill it
refers to, and an agent never has to hold a snoop back.

I/O port
--------

The AXI4 slave serves non-caching masters. Every access is coherent with the
agents' caches. A burst is served when it stays inside one 64-byte line and has
a beat size of at most 32 bytes. It must be INCR, or WRAP with its wrap region
(beat size times beat count) inside the line, which holds for every legal WRAP
of at most 64 bytes. A WRAP burst is served like an INCR burst in its wrapping
address order. Narrow and unaligned transfers follow the AXI4 rules. Every
other burst is answered with SLVERR and has no effect:

* a FIXED burst or the reserved burst type,
* a beat size above 32 bytes,
* an INCR burst that crosses a line,
* a WRAP burst that is not legal AXI4 (length other than 2, 4, 8 or 16 beats,
  or an address not aligned to the beat size) or whose wrap region is larger
  than a line,
* an address whose line hashes to another slice (see Addresses).

Such a write has its W beats accepted and dropped. Such a read returns all its
beats with SLVERR and zero data. Both take their turn in the order of their ID
like any other burst, and neither enters the request buffer.

The port owns request-buffer entries 64 to 71, shared by reads and writes, and
eight data-buffer lines set aside for writes. The slave ready signals rise as
Reset and initialization states.

Writes
~~~~~~

1. An AW is accepted when one of the eight write slots is free. A slot is taken
   in AW order across all IDs, also by a write with an error, and is held until
   the write's B response is presented. Slot s names set-aside data-buffer line
   24 + s.
2. W beats are accepted only for an accepted AW and go to its line in AW order,
   each under its strobes and on the byte lanes of its address. The beat count
   comes from AWLEN, and WLAST is not used.
3. A write enters the request buffer only when all its data is in its line,
   an I/O request-buffer entry is free and the previous write of the same AWID
   has acquired its line (holds a tracker and has passed its filter lookup).
4. A write is full when its strobes cover all 64 bytes and partial otherwise.
   It runs as an I/O full or partial write transaction.
5. A write commits when its data has been accepted by the memory port. It
   commits only after the previous write of its AWID has committed. It then
   releases its line, its set-aside data-buffer line and its request-buffer
   entry, and its B response is sent with OKAY.

A write with an error commits, without any effect, once its W beats have been
accepted and the previous write of its AWID has committed. Its SLVERR response
is therefore sent in order after the responses of the earlier writes of its
AWID. B responses of different AWIDs are sent in any order.

A write is visible to every later access at the home from its commit. Writes
with one AWID become visible in AW order. The memory port can issue the line's
AXI write after the B response, so the memory contents at the B response are
not defined. A write's memory error (BRESP from
the master port) is logged and does not change its OKAY response.

Reads
~~~~~

An AR is accepted when one of the eight read slots is free and an I/O
request-buffer entry is free, and the read is offered to the request buffer at
once, so reads of one ARID enter the request buffer in AR order. It runs as an
I/O read transaction. A read with an error takes a read slot
but no request-buffer entry. A read slot is freed when the port starts to send
the read's burst, so with RREADY low more reads than slots can be accepted.
How many is not specified. A write that waits for an entry keeps the last free
entry from new reads, except directly after another write has entered, so
reads and writes take entries in turn.

Read data is returned in AR order per ARID, and reads of different IDs return
in any order. The beats of one burst are sent together, never interleaved with
another burst. Each beat carries the 32-byte half-line that holds its address,
so the bytes of a narrow beat are on their own lanes. A read whose memory read
failed returns SLVERR on every beat.

The port holds back pressure on B and R inside its own slots. While BREADY or
RREADY is low, the slice completes every transaction already entered, and new
AW or AR handshakes stop once the write or read slots are full.

Atomics
-------

An atomic operates on the 32-bit or 64-bit little-endian value at the byte
offset of its address, which must be a multiple of the operand size. A
misaligned atomic or aop 7 completes with Comp, err = 1 and no effect, and no
SendData is sent. AtomicData carries the operand in bits [63:0] of its data
field and the compare value in bits [127:64]. For a 32-bit operation only bits
[31:0] and [95:64] are used. The result is the old value, zero-extended to 64
bits. After an atomic the line is Invalid in the filter and in every agent.

The memory read of an atomic is issued only after every SnpResp of its
SnpRecalls has arrived, and only when none of them announced dirty data. An
atomic that gets dirty data therefore never reads memory, and the operation
uses the dirty line. The read is not ordered against SendData, so with no
holder it can reach the memory port first. It does not wait for AtomicData and
can complete, or fail, before AtomicData arrives. CompData is sent only after
AtomicData has arrived, also when the read failed, so that a late AtomicData
never meets a later transaction with the same HID. An atomic whose read fails
returns CompData with err = 1 and zero in its data field and leaves memory
unchanged.

Synchronization words
---------------------

A synchronization word is a naturally aligned 64-bit word of ordinary memory
whose bit 63 is its full flag. Software places such words anywhere in memory
and reaches them through the four Sync operations only. A SyncRead or SyncTake
of an empty word is deferred, and the home keeps the deferred read until a
SyncWrite fills the word. Nothing in the slice is sized by the number of words
in use.

.. list-table:: Word format
   :header-rows: 1
   :widths: 16 14 70

   * - word
     - bits
     - contents
   * - full
     - [63]
     - 1
   * - full
     - [62:0]
     - value
   * - empty
     - [63]
     - 0
   * - empty
     - [12]
     - WAITERS, the word has a list of deferred reads
   * - empty
     - [11:6]
     - TAIL, agent of the last deferred read (when WAITERS = 1)
   * - empty
     - [5:0]
     - HEAD, agent of the first deferred read (when WAITERS = 1)

The home writes every other bit of an empty word as zero, so zero-filled memory
holds empty words with no waiters. The word is little-endian in bytes 8i to
8i + 7 of its line, where i = offset[5:3] is its word index. A Sync request
must have asize = 1 and offset[2:0] = 0.

Operations
~~~~~~~~~~

Every Sync operation runs as one transaction in the order of its line, like an
atomic. The home sends SnpRecall to every holder of the line, the requester
included, reads memory unless a holder returned dirty data, performs the word
operation and then writes the whole line to memory if the word changed or a
holder returned dirty data. This holds also when the operation is refused or
finds a list error after the recall, so a recalled dirty line is never dropped.
An agent may send a Sync operation for a line that it holds, and its copy is
recalled like any other. The line is Invalid in the filter afterwards. A
SyncWrite also gets SendData and sends its value in bits [62:0] of the data
field of an AtomicData flit. The other bits of the flit's data field are
ignored.

.. list-table:: Word operations
   :header-rows: 1
   :widths: 14 38 48

   * - operation
     - word full
     - word empty
   * - SyncRead
     - value to the requester, word unchanged
     - read deferred
   * - SyncTake
     - value to the requester, word set to zero
     - read deferred
   * - SyncWrite
     - refused, word unchanged
     - with WAITERS = 0, word set full with the value. With WAITERS = 1, the
       value is handed to the waiters (Resume)
   * - SyncClear
     - word set to zero
     - set to zero if WAITERS = 1 and the HEAD entry is not valid or names
       another word, otherwise unchanged

SyncRead and SyncTake are the sync reads. A sync read is refused instead when
the requester's table entry is already valid, or while a drain is active and
the requester is an agent of the drain mask (see Drain).

Deferred-read table
~~~~~~~~~~~~~~~~~~~

The slice keeps one table entry per agent for the deferred reads. An entry
holds a valid bit, a take flag, the read's txn, its line and word index, and
the previous and next agent of the word's list. The list of a word links its
deferred reads in home order, and its head and tail agents are kept in the
word itself. An entry is valid from the deferral of its read until the read
is resumed or cancelled. Reset clears every entry.

An entry names a word when it is valid and holds that word's line and word
index. The list of a word is sound when its HEAD entry names the word and
every entry after the head names the word and has as its previous agent the
entry before it, up to the TAIL entry. The previous link of the head entry is
never used.

Deferral
~~~~~~~~

A sync read R that finds its word empty is deferred as follows.

* With WAITERS = 0, the entry of R is written and the word becomes WAITERS = 1,
  HEAD = TAIL = R.
* With WAITERS = 1, the TAIL entry is checked. If it names the word, R is
  linked behind it and TAIL becomes R.
* If the TAIL entry does not name the word, the word becomes a new list holding
  R alone (WAITERS = 1, HEAD = TAIL = R) and a sync error is logged.

The TAIL entry is checked before the entry of R is written, so a TAIL that
names R fails the check. In each of these cases the transaction then ends with
Comp, err = 0 and deferred = 1. Its request buffer entry, tracker and line are
free from then on, so a deferred read holds no request resource and can wait
without bound.

Resume
~~~~~~

A SyncWrite that finds WAITERS = 1 walks the list from HEAD. Each entry on the
way is checked as the list is defined to be sound. An entry that passes gets
its value CompData, with its own txn, and is cleared. The walk stops in one of
three places:

* After the first SyncTake, which consumes the value. The word becomes zero if
  that entry was the TAIL, and otherwise WAITERS = 1 with HEAD = the take's
  next agent and TAIL unchanged.
* After the TAIL entry when no SyncTake was reached. The word becomes full with
  the value.
* At an entry that fails the check, or after 64 entries without reaching the
  TAIL. The word is then written as if the list had ended before that entry
  (full with the value when no SyncTake was reached) and a sync error is
  logged.

A resumed read is ordered directly after the SyncWrite that resumed it, in list
order. The SyncWrite's Comp follows its word write, and the resume flits can
leave before or after it.

Cancel
~~~~~~

A drain cancels the deferred reads of the agents in its mask by internal sync
cancel requests (see Drain), one per valid entry. A cancel runs as a
transaction on the line held in the entry. If the entry is no longer valid or
names another line, the cancel has no effect. Otherwise the entry is always
cleared and its agent gets CompData with err = 1. The entry's links pass the
check when all of the following hold:

* the word is empty with WAITERS = 1,
* the entry is the HEAD, or its previous entry names the word and has the
  entry as its next agent,
* the entry is the TAIL, or its next entry names the word and has the entry as
  its previous agent.

If the memory read succeeded and the links pass the check, the entry is
unlinked and the word's HEAD, TAIL or WAITERS and the neighbours' links are
repaired. An unlink changes the word, so the line is written. Otherwise, which
includes a full word and a word with WAITERS = 0, a sync error is logged and
the word is not changed. A cancel without effect logs nothing, but its line is
still written if a holder returned dirty data.

Completion
~~~~~~~~~~

Every Sync operation gets exactly one Comp, which returns its request credit
like the Comp of any request that owes no CompAck. A Comp with err = 1 means
that the operation was refused or failed and had no effect on the word. A sync
read whose Comp has err = 0 also gets exactly one value CompData. It is sent at
once when the word is full, on resume, or with err = 1 after a failed memory
read or a cancel. The Comp and the CompData of one read can arrive in either
order, because they travel on different channels and a resume or a cancel can
overtake the Comp of its deferral. No Sync message owes a CompAck.

.. list-table:: Sync value (CompData)
   :header-rows: 1
   :widths: 20 80

   * - field
     - value
   * - node, txn
     - the reading agent and the txn of its sync read
   * - hid
     - 0x7F
   * - beat, last, state
     - 0, 1, Copy
   * - err
     - 1 after a failed memory read or a cancel
   * - data
     - the value in bits [62:0], every other bit zero. All zero when err = 1

.. list-table:: Outcomes
   :header-rows: 1
   :widths: 34 22 22 22

   * - case
     - Comp
     - value CompData
     - word
   * - sync read of a full word
     - err = 0
     - err = 0, value
     - unchanged, or zero for SyncTake
   * - sync read of an empty word
     - err = 0, deferred = 1
     - on resume or cancel
     - read added to the list
   * - SyncWrite, empty word
     - err = 0
     - one to each resumed read
     - full, or the rest of the list
   * - SyncClear
     - err = 0
     - none
     - as the word operations table says
   * - refused (SyncWrite to a full word, sync read with a valid entry or
       from a drained agent)
     - err = 1
     - none
     - unchanged
   * - memory read failed, sync read
     - err = 0
     - err = 1
     - unchanged
   * - memory read failed, SyncWrite or SyncClear
     - err = 1
     - none
     - unchanged
   * - aop 4 to 7, asize = 0, offset[2:0] not 0, another slice
     - err = 1 (causes 1 to 3)
     - none
     - not read

A refused operation and a failed memory read change no word. A failed memory
read also writes nothing, because the read is made only when no holder
returned dirty data. Refusals are counted by event 0x1C and do not set
INT_STATUS.REQ_ERR or PERR_LOG. Request errors of causes 1 to 3 are handled
as for every request.

Message sequences
~~~~~~~~~~~~~~~~~

SyncRead or SyncTake:

1. R sends Sync with its aop, asize = 1 and the word's offset.
2. The home sends SnpRecall to every holder of the line, R included if it holds
   it. Holders send SnpResp, and SnpData if modified.
3. Once every holder has answered, the home reads memory unless a holder
   returned dirty data, and performs the word operation.
4. For a full word the home sends the value CompData.
5. The home writes the line to memory if the word changed or dirty data came
   back, and sends Comp with rcred as usual, and deferred = 1 if the read was
   deferred.
6. A deferred read gets its value CompData later, from the SyncWrite that
   resumes it or from a cancel.

SyncWrite:

1. R sends Sync with aop 2.
2. The home sends SendData to R and SnpRecall to every holder.
3. R sends AtomicData with the value. Holders answer as above.
4. The home reads memory unless dirty data came back and performs the word
   operation, sending one CompData to each resumed read.
5. The home writes the line and sends Comp.

SyncClear: as SyncWrite without SendData and AtomicData, and with no CompData.

Agent obligations
~~~~~~~~~~~~~~~~~

* An agent has at most one sync read outstanding. A sync read is outstanding
  from its request until both its Comp and its value CompData have arrived, or
  until its Comp with err = 1 has arrived.
* A sync read counts as an outstanding request for its line as long as it is
  outstanding, also while it is deferred.
* SyncWrite and SyncClear are outstanding until their Comp arrives.
* An agent matches a sync value by its txn and sends no CompAck for it or for
  any Comp of a Sync operation.
* Ordinary stores, I/O writes and atomics must not change a sync word while it
  holds a list. Such a change corrupts the list (see Errors of the list).

Errors of the list
~~~~~~~~~~~~~~~~~~

A list is corrupted when an ordinary store, I/O write or atomic changes an empty
word that holds a list, and after a reset, which clears every entry but leaves
the words in memory as they were. The home never hangs on a corrupted list and
never changes another word because of one. Every case below logs the word in
SYNC_ERR_LOG and sets INT_STATUS.SYNC_ERR.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - cause
     - case
   * - 1
     - deferral whose TAIL entry does not name the word (a new list is started)
   * - 2
     - resume walk stopped at an entry that does not pass the check
   * - 3
     - resume walk stopped after 64 entries without reaching the TAIL
   * - 4
     - cancel whose links do not check (entry cleared, word unchanged)
   * - 5
     - cancel whose memory read failed (entry cleared, word unchanged)

The entries left behind on a list that the home has given up stay valid until
a drain of their cluster cancels them, and the sync reads of their agents are
refused meanwhile. This happens to the entries behind the failing entry of a
walk, to the old list of a word whose TAIL check failed at a deferral, to the
list of a word that SyncClear sets to zero, and to the entries behind a cancel
whose memory read failed, because the word still names the cleared entry and
the next walk stops there.

Software must clear every sync word with a zero write, or with SyncClear, after
a reset and before it is used again. SyncClear serves for this because no
table entry is valid after a reset, so it sets a full word and a word with
WAITERS = 1 to zero.

Memory port
-----------

The AXI4 master reads and writes whole lines as two-beat INCR bursts of 32
bytes. Each tracker and recall entry uses its own HID as ID, and at most one
read and one write are outstanding per ID, so read data can return in any
order between IDs. At most 16 writes are outstanding at once. A read or write
of a line is not issued while a write of the same line is outstanding (AW
issued, B not yet received), so same-line read-after-write and write-after-write
hold. RREADY and BREADY can be held low, and the memory must accept that
back-pressure.

The memory port accepts a write when the write enters its table of
outstanding writes. A write whose line stays with its writer is accepted only
once the port has read both halves of the line from the data buffer. These are
the write of an I/O write's set-aside line and the write of a surrendered copy
that an I/O read then hands to the I/O port. A tracker or recall entry can end
its transaction and take a new one under the same HID as soon as its write has
been accepted, so the AXI write of a transaction can be issued, and its B
received, after the first outputs of the next transaction under that HID. The
next write under the HID is issued only after that B, so the memory writes
under one HID keep the order of their transactions.

An RRESP other than OKAY marks the data. A read for an agent then returns
CompData with err = 1 on the failing beat and every later beat of the line,
and the filter is updated as usual. A failed atomic read is described under
Atomics. A BRESP other than OKAY is logged and the transaction completes
normally.

Drain
-----

Drain removes every copy held by the agents of a set of clusters before the
cluster is powered down. Software writes the cluster mask to ``DRAIN_MASK`` and
sets ``DRAIN_CTRL.START``. The drain engine first waits until every request
that was live in the request buffer in the cycle of the START write has
completed, because such a request may still add a masked agent to the filter.
A request-buffer entry that is refilled in the cycle it frees is waited for
again. The engine then enters a sync cancel request for every agent of the
mask whose deferred-read table entry is valid, in agent order, each for the
line held in that entry (see Synchronization words). It then walks every
filter set in set order (4,096 at full size, 256 at layout size) with
background reads and, for every entry that names an agent of the mask, enters
a drain request for that line into the request buffer. An entry names a
masked agent when a pointer is one of its agents or a coarse vector marks the
group of a masked cluster. Drain requests use pool entries, and at most four
are live at once, counted from the walk finding the entry until the drain
request completes. Sync cancels use pool entries and count toward these four
in the same way, from the read of their table entry until they complete. A
drain request or sync cancel takes a free pool entry ahead of any new
shared-credit grant, so a drain always progresses while agents keep at least
20 pool entries. Both run through their line's wait chain like any request.

A drain request looks its line up like any request and updates the
pseudo-LRU tree when it hits. If the entry names a masked agent, the home sends
SnpRecall to every masked holder and removes them as the transaction table
says. If the line is missing or its entry names no masked agent, the request
completes at once with no effect. A drain request never allocates an entry.
An entry can be found twice by the walk, for example when it changes while the
walk passes its set, and the second drain request then has no effect.

The walk reads each set once from its first way and once more from the next
way after every entry it finds. A walk read is due as soon as the previous one
has started, so the background-read bound gives the length of the walk. With
the scrub disabled the walk ends at most 20 x (S + 3E) + 8 cycles after it
starts, where S is the number of sets and E the number of entries found, not
counting cycles in which a found entry waits to be entered as a drain request
and three further reads for every row with an ECC error. With the scrub enabled
the factor is 40 instead of 20.

From the START write, a ReadShared, ReadUnique or Upgrade from a masked agent
completes with Comp, err = 1 and no effect if its filter lookup is later than
the START write. A copy request accepted at ``s_req`` after the START write
always gets the error. One accepted earlier gets either outcome, and if it is
served, its line is recalled by the walk. WriteBack, Evict, ReadOnce and
Atomic from masked agents are served normally.

In the same way, a sync read from a masked agent is refused (Comp, err = 1) if
its word operation is later than the START write. A sync read accepted at
``s_req`` after the START write is always refused. One accepted earlier gets
either outcome, and if it is deferred, it is cancelled before the walk starts.
SyncWrite and SyncClear from masked agents are served normally.

``DRAIN_STATUS.DONE`` sets when the walk has finished, every drain request and
sync cancel has completed, no valid table entry of a deferred read belongs to
an agent of the mask, and every recall entry and every tracker that was live
when the walk finished has finished. A transaction whose lookup came before the
walk reached its set can still be snooping a masked agent when the walk ends,
so DONE waits for it. ``INT_STATUS.DRAIN_DONE`` sets with it. The drain stays
active, with its error responses, until software sets ``DRAIN_CTRL.STOP``. The
conditions under which START and STOP are taken are given under DRAIN_CTRL.

Ordering
--------

Wherever two requests can meet on one line or one resource the outcome is
given below, or the order is stated to be free. "Home order" is the order in
which requests of one line enter the request buffer. Every result is the one
that executing the transactions one at a time in home order would give.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - meeting
     - outcome
   * - two requests for one line
     - Served one at a time in home order. The second starts only after the
       first has completed, including its CompAck. Mesh requests enter in the
       order they were valid at ``s_req``.
   * - mesh, I/O and drain requests for one line
     - Served in home order. The order between ports is free within the
       round-robin acceptance of the request buffer and is not visible before
       a response.
   * - requests for different lines, also from one agent
     - Order free.
   * - a request for a line being recalled
     - Waits until the recall has finished, then runs as if the line were
       Invalid.
   * - I/O writes with one AWID
     - Visible in AW order. Different AWIDs are free.
   * - I/O reads with one ARID
     - Data returned in AR order. Different ARIDs are free.
   * - an I/O read and an I/O write to one line
     - Free, unless the read's AR is accepted after the write's B response,
       in which case the read sees the write.
   * - a forward meeting the owner's WriteBack
     - The owner answers from its write-back buffer (wbb = 1). For
       SnpFwdShared and SnpFwdOnce the requester gets the data and the home
       writes it to memory. For SnpFwdUnique the requester gets it in M. The
       WriteBack then completes with Comp and no data.
   * - a forward meeting the owner's Evict
     - The owner answers fwded = 0, and the home reads memory and sends
       CompData to the requester. The entry stays as the lookup wrote it, so
       after SnpFwdShared it is SharedPtr {O, R}. The Evict, which runs after
       the forward, then removes O and completes with Comp.
   * - an invalidation or recall meeting a WriteBack
     - Answered from the write-back buffer with SnpData to the home. The
       WriteBack completes with Comp and no data.
   * - a second snoop meeting a surrendered write-back buffer
     - Answered as no copy.
   * - an invalidation meeting the holder's own Upgrade
     - The holder answers at once and invalidates. Its Upgrade then runs as
       ReadUnique and receives CompData.
   * - a snoop meeting data in flight to the same agent
     - Cannot happen. A line is held until the CompAck of the transaction
       that made the agent a holder.
   * - two waiters for a filter way of one set
     - Served oldest first.
   * - waiters for filter ways of different sets
     - Free. A waiter never blocks a miss whose own set has a way for it.
   * - two waiters for a free recall entry
     - Served oldest first.
   * - shared credit requests from several agents
     - Round robin.
   * - memory writes and reads of one line
     - Same-line read-after-write and write-after-write at the AXI master.
       Different lines are free.
   * - Sync operations on one word
     - Served in home order like any requests of the line. Each sees the word
       as the one before it left it.
   * - Sync operations on two words of one line
     - Served in home order. Each changes only its own word, and every
       operation writes the whole line, so neither loses the other's change.
   * - a deferral meeting a SyncWrite of the same word
     - Home order decides. A deferral ahead of the SyncWrite is resumed by it.
       A SyncWrite ahead of the read fills the word, and the read then gets
       the value at once.
   * - a resume or cancel CompData and the Comp of the read's deferral
     - Either can arrive first at the agent.
   * - a SyncTake meeting other deferred reads
     - The reads ahead of the take in the list get the same value, the take
       consumes it, and the reads behind the take stay deferred for the next
       SyncWrite.
   * - a sync cancel meeting a resume walk of the same word
     - Home order decides. A walk ahead of the cancel resumes the read and the
       cancel has no effect. A cancel ahead of the walk unlinks the read, and
       the walk passes over it.
   * - a sync read meeting a drain START
     - Refused if its word operation is later than the START write (see Drain).
   * - an ordinary request or I/O access and a Sync operation on one line
     - Served in home order. An ordinary write of a word that holds a list
       corrupts the list (see Errors of the list).

Every accepted request completes exactly once, and no write is lost. A deferred
read is resumed or cancelled exactly once, and its agent then gets exactly one
value. A request never waits longer than the completion of the requests ahead
of it in its line's chain plus bounded waits for a tracker, a filter way, a
recall entry and memory.

Reset and initialization
------------------------

``rst_n`` is the reset of the whole coherence domain. It is also ARESETn of both
AXI interfaces and the reset of the mesh links, and the agents, the mesh and
the memory are reset with it. No transaction survives it on either side. The
slice has one clock domain, so there is no reset of part of the slice.

The reset is synchronous. In every cycle that starts at a rising edge of
``clk`` at which ``rst_n`` is sampled low, every valid and ready output, every
credit output, ``s_apb_pready`` and ``irq`` are low. This holds for a reset
that is sampled low at one edge only. A
reset in mid-traffic discards every request, snoop, response, data flit,
credit and buffered line inside the slice. Agents restart with their reserved
credit only, and the registers return to their reset values.

Number the rising edges from the first one at which ``rst_n`` is sampled high,
which is edge 0. The filter initialization then writes every row as Invalid
with valid check bits and the pseudo-LRU bits as zero, all banks in parallel,
at edges 0 to 255. Until it has ended:

* the inbound credit outputs stay low, so no mesh flit can be sent to the
  slice,
* ``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready`` stay low,
* drain and scrub cannot start,
* APB transfers complete as at any other time.

``CONFIG.INIT_DONE`` is 0 from the first edge at which ``rst_n`` is sampled low.
It is 1 from the cycle that starts at edge 255, after the last row has been
written, until the next reset. A CONFIG read whose setup phase is in that
cycle or later returns 1.

At the ports the initialization ends with the first inbound credit pulse.
``s_req_credit``, ``s_rsp_credit`` and ``s_dat_credit`` go high together in the
cycle that starts at edge 257, two cycles after INIT_DONE rises, giving the
buffer credits of the link credit table one per cycle. The mesh can send its
first flit in the cycle that starts at edge 258, which is the earliest cycle in
which the slice accepts anything on the mesh. ``s_axi_awready``,
``s_axi_wready`` and ``s_axi_arready`` rise no earlier than the cycle after the
first credit pulse, which starts at edge 258.

The first access after initialization sees an empty filter. A ReadShared to any
line then reads memory and gets CompData E.

A reset clears every entry of the deferred-read table, and no deferred read
survives it. Sync words in memory keep the lists they held, which are then
corrupted lists (see Synchronization words, Errors of the list).

Registers during initialization and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every register can be read and written while INIT_DONE is 0, with the usual
PREADY and PSLVERR. Three writes act on the filter and are handled as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - write before INIT_DONE is 1
     - effect
   * - ``DRAIN_CTRL.START``
     - ignored, and software must write it again once INIT_DONE reads 1. A
       drain started this early would walk rows that are still being written.
   * - ``SCRUB_CTRL.ENABLE`` = 1
     - stored and read back as 1. The first scrub read is due in the cycle in
       which INIT_DONE rises, so software can enable the scrub right after
       reset without polling CONFIG.
   * - ``ECC_INJ.ARM`` = 1
     - stored. The initialization writes are not lookups, so the injection
       is made at the first lookup after initialization that hits or
       allocates an entry.

The event counters run during initialization, so a counter set to the
clock-cycle event before INIT_DONE rises also counts the remaining
initialization cycles.

Because the registers return to their reset values, a reset stops a drain and
the scrub, disarms an injection and clears the counters. A transfer that is in
progress when ``rst_n`` is sampled low is not completed, during the reset or
after it, so the APB requester must be reset with the slice or abandon that
transfer and start it again.

Errors
------

No error may hang a transaction or lose a credit. Every error is counted by the
event counters where an event exists. A request with more than one error takes
the first cause in the order of the table. A request sent without a credit, a
CreditReturn above the unused shared credits and a flit sent without a link
credit break the agent and link rules. Their effect is undefined, and the
testbench asserts that they never happen.

.. list-table::
   :header-rows: 1
   :widths: 28 42 10 20

   * - case
     - response
     - cause
     - interrupt status
   * - request with an unknown opcode, an Atomic with aop 7 or a Sync with
       aop 4 to 7
     - Comp, err = 1, rcred as usual, no state change
     - 1
     - REQ_ERR
   * - request for another slice
     - Comp, err = 1, rcred as usual, no state change
     - 2
     - REQ_ERR
   * - misaligned atomic, or Sync with asize = 0 or offset[2:0] not zero
     - Comp, err = 1, rcred as usual, no state change
     - 3
     - REQ_ERR
   * - copy request from a drained agent
     - Comp, err = 1, rcred as usual, no state change
     - 4
     - REQ_ERR
   * - unexpected response (inbound Comp, SendData, Credit or reserved
       opcode, SnpResp or CompAck for a HID not waiting for it)
     - flit dropped
     - 5
     - PROTO_ERR
   * - unexpected data (inbound CompData, or a HID not waiting for data)
     - flit dropped
     - 6
     - PROTO_ERR
   * - I/O burst that is FIXED, too wide, crosses a line, is an illegal or
       too large WRAP, or is for another slice
     - SLVERR, no effect
     - 7
     - IO_ERR
   * - AXI master read error
     - CompData err = 1, SLVERR on the I/O read, or Comp err = 1 for a
       SyncWrite or SyncClear
     - 8
     - MEM_ERR
   * - AXI master write error
     - logged only
     - 9
     - MEM_ERR
   * - filter single-bit error
     - corrected, no visible effect
     - (ECC log)
     - ECC_SBE
   * - filter double-bit error
     - entry treated as Invalid
     - (ECC log)
     - ECC_DBE
   * - Sync refused (SyncWrite to a full word, sync read with a valid table
       entry or from a drained agent)
     - Comp, err = 1, rcred as usual, word unchanged
     - (not logged)
     - none
   * - corrupted list of a sync word
     - as given under Errors of the list
     - (sync error log)
     - SYNC_ERR

Registers
---------

The registers are 32 bits wide at word-aligned addresses. Reserved bits read
as zero and ignore writes. A read of an address that maps no register returns
zero with PSLVERR, and a write there has no effect and also gets PSLVERR.
Writes to read-only registers are ignored without an error. A read returns the
register contents of the cycle of its setup phase, one cycle before the
transfer completes. A write takes effect at the edge that completes the
transfer.

.. list-table:: Register map
   :header-rows: 1
   :widths: 12 20 10 58

   * - offset
     - name
     - access
     - description
   * - 0x000
     - ID
     - RO
     - block identifier and version, 0x425A0101
   * - 0x004
     - CONFIG
     - RO
     - strap, sizes and initialization status
   * - 0x010
     - DRAIN_MASK
     - RW
     - clusters to drain
   * - 0x014
     - DRAIN_CTRL
     - WO
     - start and stop a drain
   * - 0x018
     - DRAIN_STATUS
     - RO
     - drain progress
   * - 0x020
     - ECC_COUNT
     - RO, write clears
     - filter error counts
   * - 0x024
     - ECC_LAST
     - RO, write clears
     - last filter error
   * - 0x028
     - ECC_INJ
     - RW
     - check-bit error injection
   * - 0x030
     - PERR_LOG
     - RO, write clears
     - first request, protocol, I/O or memory error
   * - 0x034
     - PERR_ADDR_LO
     - RO
     - LA[31:0] of the logged error
   * - 0x038
     - PERR_ADDR_HI
     - RO
     - LA[39:32] of the logged error
   * - 0x040
     - INT_STATUS
     - W1C
     - interrupt status
   * - 0x044
     - INT_MASK
     - RW
     - interrupt mask
   * - 0x050
     - SCRUB_CTRL
     - RW
     - background scrub
   * - 0x054
     - SCRUB_STATUS
     - RO
     - scrub progress
   * - 0x060
     - SYNC_ERR_LOG
     - RO, write clears
     - first error of a sync word's list
   * - 0x064
     - SYNC_ERR_ADDR_LO
     - RO
     - PA[31:0] of the logged sync word
   * - 0x068
     - SYNC_ERR_ADDR_HI
     - RO
     - PA[45:32] of the logged sync word
   * - 0x100 + 0x10 n
     - EVSEL n
     - RW
     - event select of counter n, n = 0 to 7
   * - 0x104 + 0x10 n
     - CNT_LO n
     - RW
     - counter n bits [31:0]
   * - 0x108 + 0x10 n
     - CNT_HI n
     - RW
     - counter n bits [47:32]

ID (0x000)
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - bits
     - field
     - reset
     - description
   * - [7:0]
     - MINOR
     - 0x01
     - minor version
   * - [15:8]
     - MAJOR
     - 0x01
     - major version
   * - [31:16]
     - BLOCK
     - 0x425A
     - block identifier

CONFIG (0x004)
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - bits
     - field
     - reset
     - description
   * - [3:0]
     - SLICE
     - strap
     - value of ``slice_id``
   * - [11:8]
     - SET_BITS
     - 12 or 8
     - log2 of the number of filter sets
   * - [15:12]
     - TRK_BITS
     - 6 or 4
     - log2 of the number of trackers
   * - [16]
     - LAYOUT
     - 0 or 1
     - 1 in the layout-size build
   * - [31]
     - INIT_DONE
     - 0
     - filter initialization has ended. Timing as given in Reset and
       initialization.

DRAIN_MASK (0x010)
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - bits
     - field
     - reset
     - description
   * - [15:0]
     - MASK
     - 0
     - bit g selects cluster g (agents 4g to 4g+3). Writes are ignored while
       a drain is active.

DRAIN_CTRL (0x014)
~~~~~~~~~~~~~~~~~~

Reads return zero. START and STOP are each judged by their own condition in
the table. A write with both bits set therefore acts as START when no drain is
active, as STOP when DONE is 1, and otherwise has no effect.

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - bits
     - field
     - reset
     - description
   * - [0]
     - START
     - 0
     - write 1 to start a drain of the clusters in DRAIN_MASK. Ignored while a
       drain is active, before initialization has ended or with a zero mask.
   * - [1]
     - STOP
     - 0
     - write 1 to end the drain and its error responses. Ignored unless
       DRAIN_STATUS.DONE is 1.

DRAIN_STATUS (0x018)
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - bits
     - field
     - reset
     - description
   * - [0]
     - ACTIVE
     - 0
     - a drain has started and has not been stopped
   * - [1]
     - WALK
     - 0
     - the filter walk is running
   * - [2]
     - DONE
     - 0
     - the walk has finished and nothing live names a masked agent. Cleared by
       START and STOP.
   * - [27:16]
     - WALK_SET
     - 0
     - next set the walk visits

ECC_COUNT (0x020)
~~~~~~~~~~~~~~~~~

A write of any value clears both counts. An error in the cycle of the write
is counted after the clear, so that count reads 1.

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - bits
     - field
     - reset
     - description
   * - [15:0]
     - SINGLE
     - 0
     - corrected single-bit errors, saturating
   * - [31:16]
     - DOUBLE
     - 0
     - double-bit errors, saturating

ECC_LAST (0x024)
~~~~~~~~~~~~~~~~

The register records the most recent filter error. A double-bit record is not
overwritten by a single-bit error. A write of any value clears it. An error in
the cycle of the write is recorded instead, whatever the earlier record held.

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - bits
     - field
     - reset
     - description
   * - [11:0]
     - SET
     - 0
     - set of the error
   * - [19:16]
     - WAY
     - 0
     - way of the error
   * - [24]
     - DOUBLE
     - 0
     - the error was a double-bit error
   * - [31]
     - VALID
     - 0
     - an error has been recorded

ECC_INJ (0x028)
~~~~~~~~~~~~~~~

Writing ARM = 1 arms an injection. The mask is then XORed into check bits c0 to
c6 of the entry that the next lookup hits or allocates, as that entry is
written. ARM clears when the injection has been made. A lookup that hits or
allocates no entry, and scrub writes, leave the injection armed. The error is
detected by the first read of that set that starts three or more cycles after
the injecting lookup, unless an access that starts in the two cycles after it
rewrites that entry, which removes the error. A read that starts in the two
cycles after it may see the row without the error. A mask with one bit set
makes a single-bit error and a mask with two bits set a double-bit error.

A mask with three or more bits set is decoded by the syndrome table like any
stored error. It can therefore be corrected into another entry, also one that
names an agent twice or has an unused sharer bit set. The home keeps serving
such an entry, and the coherence of the lines that it names can then be lost.
A correction that gives an entry the tag of another valid entry of its set
writes that entry Invalid, so the set keeps one entry per line, and the
coherence of the line that the entry named before can be lost.

A write with ARM = 1 arms a new injection even when the injection armed before
it is made in the access phase of that write. The earlier injection uses the
earlier mask, and the new one is made on a later entry. A write with ARM = 0
does not withdraw an injection made in its access phase.

Unless ECC_INJ is written in the meantime, a read whose setup phase is in the
cycle in which the injection is made or in the cycle after it still returns
ARM = 1, and a read whose setup phase is two or more cycles after the injection
returns ARM = 0. A write of ECC_INJ whose access phase is in either of those two
cycles sets ARM to the written value, which the injection does not clear.

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - bits
     - field
     - reset
     - description
   * - [6:0]
     - MASK
     - 0
     - check bits to flip, bit i flips ci
   * - [31]
     - ARM
     - 0
     - injection armed

PERR_LOG (0x030)
~~~~~~~~~~~~~~~~

The register captures the first error while VALID is 0. Later errors set
OVERFLOW. When several errors arrive in one cycle while VALID is 0, the one
with the lowest cause code of the error table is captured and OVERFLOW is set
with it. A write of any value clears the register and both address registers,
and an error in the cycle of the write is captured as the first error after
the clear. Which fields an error fills depends on its cause, and the other
fields read 0.

.. list-table::
   :header-rows: 1
   :widths: 12 26 26 36

   * - cause
     - AGENT
     - HID
     - PERR_ADDR_LO, PERR_ADDR_HI
   * - 1 to 4
     - src of the request flit
     - 0
     - LA of the request
   * - 5, 6
     - node of the dropped flit
     - hid of the dropped flit
     - 0
   * - 7
     - 0
     - 0
     - line of the burst start address (AxADDR[45:6])
   * - 8, 9
     - 0
     - HID of the tracker or recall entry whose memory access failed
     - line of the memory access

HID reads 0 for causes 1 to 4 and 7. Causes 1 to 3 and 7 are found before a
home ID is allocated. A cause 4 request holds a tracker only until its error
response is sent, so its home ID would name a slot that may already be reused,
and the agent and address name the request instead. For causes 8 and 9 the HID
is logged, but its tracker or recall entry can already serve a newer
transaction when software reads the log, so the address is the reliable name of
the access. At layout size a memory-error HID is zero-extended.

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - bits
     - field
     - reset
     - description
   * - [3:0]
     - CAUSE
     - 0
     - cause code
   * - [9:4]
     - AGENT
     - 0
     - agent of the error, by the table above
   * - [22:16]
     - HID
     - 0
     - home ID of the error, by the table above
   * - [30]
     - OVERFLOW
     - 0
     - a further error arrived while VALID was 1
   * - [31]
     - VALID
     - 0
     - an error has been captured

INT_STATUS (0x040) and INT_MASK (0x044)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A status bit sets on its event whatever the mask and clears when 1 is written
to it. An event in the cycle of the clearing write leaves the bit set. A mask
bit of 1 keeps its status bit from raising ``irq``. ``irq`` is high in every
cycle in which INT_STATUS reads a bit as set whose INT_MASK bit is 0, and low
in every other cycle. INT_MASK resets to 0x00000001, so only corrected errors
are masked.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - bit
     - name
     - event
   * - 0
     - ECC_SBE
     - filter single-bit error corrected
   * - 1
     - ECC_DBE
     - filter double-bit error, fatal
   * - 2
     - REQ_ERR
     - request completed with an error response of causes 1 to 4
   * - 3
     - PROTO_ERR
     - response or data flit dropped
   * - 4
     - MEM_ERR
     - AXI master read or write error
   * - 5
     - IO_ERR
     - SLVERR returned on the I/O port for a bad burst
   * - 6
     - DRAIN_DONE
     - DRAIN_STATUS.DONE has set
   * - 7
     - CNT_WRAP
     - an event counter wrapped to zero
   * - 8
     - SYNC_ERR
     - an error of a sync word's list was logged (any error, also while
       SYNC_ERR_LOG.VALID is 1)

SCRUB_CTRL (0x050) and SCRUB_STATUS (0x054)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 16 10 56

   * - register, bits
     - field
     - reset
     - description
   * - SCRUB_CTRL [0]
     - ENABLE
     - 0
     - scrub runs while ENABLE is 1 and initialization has ended. A value
       written before then is stored.
   * - SCRUB_CTRL [31:16]
     - INTERVAL
     - 0
     - two scrub reads start at least INTERVAL + 1 cycles apart, so 0 lets
       the scrub take every idle slot. A scrub read is due INTERVAL + 1
       cycles after the previous one started, and the background-read bound
       of the snoop filter applies from then. The wait after a scrub read
       uses the INTERVAL in force when that read started, so a new value
       applies from the next read.
   * - SCRUB_STATUS [11:0]
     - SET
     - 0
     - next set to scrub. SET moves to the following set (set 0 after the
       last set) in the cycle after the one in which the scrub read of the
       set it shows starts.
   * - SCRUB_STATUS [31:16]
     - PASSES
     - 0
     - completed passes over all sets, saturating. PASSES increments five
       cycles after the cycle in which the scrub read of the last set
       starts.

SYNC_ERR_LOG (0x060), SYNC_ERR_ADDR_LO (0x064) and SYNC_ERR_ADDR_HI (0x068)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

SYNC_ERR_LOG captures the first error of a sync word's list while VALID is 0,
and the two address registers capture the byte address of that word. Later
errors set OVERFLOW. A write of any value to SYNC_ERR_LOG clears it and both
address registers, and an error in the cycle of the write is captured as the
first error after the clear. The cause codes are listed under Synchronization
words, Errors of the list.

.. list-table::
   :header-rows: 1
   :widths: 18 16 10 56

   * - register, bits
     - field
     - reset
     - description
   * - SYNC_ERR_LOG [2:0]
     - CAUSE
     - 0
     - cause code
   * - SYNC_ERR_LOG [30]
     - OVERFLOW
     - 0
     - a further error arrived while VALID was 1
   * - SYNC_ERR_LOG [31]
     - VALID
     - 0
     - an error has been captured
   * - SYNC_ERR_ADDR_LO [31:0]
     - ADDR
     - 0
     - PA[31:0] of the word, bits [2:0] zero
   * - SYNC_ERR_ADDR_HI [13:0]
     - ADDR
     - 0
     - PA[45:32] of the word

Event counters (0x100 to 0x178)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Eight 48-bit counters each add the number of occurrences of their selected
event in every cycle. A count shows an occurrence a few cycles after it, and
the lag is not specified. A counter wraps from 2^48 - 1 to zero and sets
INT_STATUS.CNT_WRAP. A write to CNT_LO or CNT_HI sets those bits of the counter.
In a cycle in which the counter also counts, the occurrences are added first
and the write then replaces the bits it covers, so the other bits keep any
carry of that addition.

Each counter has a holding register for bits [47:32], so that reading CNT_LO
and then CNT_HI gives one consistent value. A read of CNT_LO copies bits
[47:32] into the holding register, in the same cycle as it reads bits [31:0].
A read of CNT_HI returns the holding register if the last access to CNT_LO or
CNT_HI of that counter was a read of CNT_LO, and the live bits [47:32]
otherwise. Accesses to other registers and to EVSEL do not matter. For example,
CNT_HI read twice after one CNT_LO read returns the held bits and then the live
bits, and CNT_HI read after a write to CNT_LO or CNT_HI returns the live bits.

.. list-table::
   :header-rows: 1
   :widths: 18 16 10 56

   * - register, bits
     - field
     - reset
     - description
   * - EVSEL [7:0]
     - EVENT
     - 0
     - event code, 0 stops the counter
   * - CNT_LO [31:0]
     - COUNT
     - 0
     - counter bits [31:0]
   * - CNT_HI [15:0]
     - COUNT
     - 0
     - counter bits [47:32]

.. list-table:: Events
   :header-rows: 1
   :widths: 10 90

   * - code
     - event
   * - 0x00
     - none
   * - 0x01
     - clock cycle
   * - 0x02
     - mesh request accepted (every opcode, errors included)
   * - 0x03
     - ReadShared accepted
   * - 0x04
     - ReadUnique accepted
   * - 0x05
     - Upgrade accepted
   * - 0x06
     - ReadOnce accepted
   * - 0x07
     - WriteBack accepted
   * - 0x08
     - Evict accepted
   * - 0x09
     - Atomic accepted
   * - 0x0A
     - I/O read accepted (AR handshake)
   * - 0x0B
     - I/O write accepted (AW handshake)
   * - 0x0C
     - request appended to a wait chain behind a live request
   * - 0x0D
     - tracker allocated to a request
   * - 0x0E
     - cycle with every tracker busy
   * - 0x0F
     - filter lookup by a tracker, hit
   * - 0x10
     - filter lookup by a tracker, miss
   * - 0x11
     - victim handed to a recall entry
   * - 0x12
     - snoop sent
   * - 0x13
     - forward snoop sent
   * - 0x14
     - snoop response with wbb = 1
   * - 0x15
     - SharedPtr entry converted to SharedCoarse
   * - 0x16
     - AXI master read burst (AR handshake)
   * - 0x17
     - AXI master write burst (AW handshake)
   * - 0x18
     - CompData sent by the home, atomic results and sync values included (counted on the flit with last = 1)
   * - 0x19
     - lookup of a tracker sent back to wait for a filter way, counted each
       time, so a waiter that is woken and has to wait again counts again
   * - 0x1A
     - tracker starts waiting for a recall entry or for its line's recall
   * - 0x1B
     - shared credit granted
   * - 0x1C
     - request completed with an error response
   * - 0x1D
     - protocol error
   * - 0x1E
     - filter single-bit error
   * - 0x1F
     - filter double-bit error
   * - 0x20
     - drain request entered
   * - 0x21
     - cycle with an outbound flit held for lack of a link credit
   * - 0x22
     - Sync accepted
   * - 0x23
     - sync read deferred (counted at its word operation)
   * - 0x24
     - deferred read resumed (counted when its CompData is sent)
   * - 0x25
     - deferred read cancelled (counted when its CompData is sent)
   * - 0x26
     - error of a sync word's list logged (every error, also while
       SYNC_ERR_LOG.VALID is 1)

Codes not listed count nothing.

Event 0x0D counts every request that the request buffer dispatches to a
tracker. Mesh requests answered with an error (causes 1 to 4), I/O requests and
drain requests are included, because each of them holds a tracker until it
completes. Sync cancels count as drain requests here and in event 0x20. An I/O
burst answered with SLVERR for cause 7 never enters the request buffer and is
not counted.

Events 0x0F and 0x10 count the filter lookups that trackers make, one for each
lookup that completes. A lookup that is sent back, because it has to wait for a
way or a recall or because its row had an ECC error, counts only when it is
made again and completes. A lookup hits when its line has a valid entry after
correction, so a line whose entry had a double-bit error counts as a miss.
Sync operations and sync cancels are looked up and counted like atomics. Drain
requests and copy requests from a drained agent (cause 4) are looked up and
counted. Requests with causes 1 to 3 are not looked up and count in neither
event. A transaction whose owner answered a SnpFwdShared, SnpFwdOnce or
SnpCopy from its write-back buffer makes a second lookup that removes the owner
from the entry, and that lookup is counted as well. The other snoops leave no
owner in the entry, so an answer from the write-back buffer to them makes no
second lookup. The background reads of the scrub and of the drain walk are not
counted.

Performance targets
-------------------

Every target is measured by a test of ``make test`` at full size, except the
flip-flop count, which ``make synth`` reports, and the entry width, which
``rtl/include/bz_defs.vh`` sets and no test compares with its limit.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - target
     - limit
     - measurement conditions
   * - unloaded latency
     - at most 7 cycles
     - No other traffic, initialization ended, all link credits available and
       ``m_axi_arready`` high. Counted from the cycle the request flit is
       valid at ``s_req`` (cycle 0) to the first cycle ``m_axi_arvalid`` is
       high for a miss, or ``m_snp_valid`` is high with the forward for a line
       Unique at another agent.
   * - throughput
     - at least 0.45 lines per cycle
     - 64 agents read distinct missing lines over 20,000 cycles. The mesh model
       has a fixed latency of 10 cycles each way, and the memory model a fixed
       read latency of 100 cycles from the AR handshake to the first R beat.
       Lines delivered are CompData lines whose last beat reached an agent
       inside the window, which starts at the first request.
   * - fairness
     - no overtaking
     - All 64 agents send ReadUnique to one line. Every request completes in
       the order its flit was valid at ``s_req``, each after the CompAck of
       the one before it, and the test prints the longest wait from request
       to CompData.
   * - filter entry
     - 50 bits
     - Entry width at full size, 43 data bits and 7 check bits.
       ``make test-sf`` checks the stored check bits of every entry against
       an independent encoder.
   * - flip-flops
     - under 30,000
     - Flip-flops outside the RAM macros at full size, reported by
       ``make synth``.
