Serchio-HNF interface specification
===================================

Serchio-HNF is the home node of one slice of the system-level cache. It owns a 2 MiB SLC slice
(2,048 sets, 16 ways, 64-byte lines) and a snoop filter of 4,096 sets by 16 ways that tracks 32
clusters. Every coherent request for a line of the slice arrives on the mesh request channel, is
ordered behind earlier requests for the same line, and is served from the SLC, from a cluster or
from one of eight memory nodes. The node is the point of serialization and the point of coherence
for its lines.

This page describes what can be seen at the ports and in the registers: signals, flits,
encodings, what the node does for each request in each state, where ordering is fixed and where it
is free, the array contents after each step, reset, power and the register map. A reference model
is written from this page alone. Widths and codes are the ones of the package ``shn_pkg``, which
the RTL and the testbench both read. Where this page names a package constant (for example
``REQ_RX_DEPTH``) the value is the package's.

Conventions
-----------

A *line* is 64 bytes, addressed by PA[47:6]. The line address ``line`` is PA[47:6], 42 bits. A
*cluster* is a requester with node ID 0 to 31, and its ID is also its bit in the snoop filter
presence vector. An *I/O requester* has a node ID from 32 to 63. *R* is the requester of the
request being described. A flit field is written ``flit.field``. Cycles are cycles of ``clk_i``.
"Sends" means that the flit is placed in the outbound channel, which may delay it for credits.

Ports
-----

The node has one clock and one active-low asynchronous reset. Every port below belongs to module
``shn_hnf_top``.

.. list-table:: Clock, reset and straps
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - The only clock, 400 MHz at the target corner.
   * - ``rst_ni``
     - in
     - 1
     - Active-low reset. Asserted asynchronously, released synchronously inside the node.
   * - ``test_en_i``
     - in
     - 1
     - Forces every unit clock gate open. Tied low in functional use.
   * - ``node_id_i``
     - in
     - 7
     - The node's own ID. Used as ``src_id`` of every flit the node sends, as ``home_nid`` of
       CompData and as ``tgt_id`` expected on inbound flits. Must be stable while out of reset.

The mesh side has three inbound channels (REQ, RSP, DAT) and three outbound channels (RSP, SNP,
DAT). The memory side has one outbound request channel, one outbound data channel and two inbound
channels (RSP, DAT). Each inbound channel ``<ch>`` has the signals below.

.. list-table:: Inbound channel signals (``req``, ``rsp_in``, ``dat_in``, ``mem_rsp_in``, ``mem_dat_in``)
   :header-rows: 1
   :widths: 26 8 16 50

   * - Port
     - Dir
     - Width
     - Description
   * - ``<ch>_lnkup_o``
     - out
     - 1
     - Link up. Low in reset (it drops asynchronously with ``rst_ni``) and until array
       initialization is done, then high until the next reset.
   * - ``<ch>_flitpend_i``
     - in
     - 1
     - Flit pending. Raised by the sender at least one cycle before ``flitv`` and held while it
       holds a flit for a stopped node.
   * - ``<ch>_flitv_i``
     - in
     - 1
     - Flit valid. The flit is taken in this cycle. The sender must hold a link credit.
   * - ``<ch>_flit_i``
     - in
     - flit
     - ``shn_req_flit_t`` (REQ), ``shn_rsp_flit_t`` (RSP) or ``shn_dat_flit_t`` (DAT).
   * - ``<ch>_lcrdv_o``
     - out
     - 1
     - One link credit returned to the sender per cycle in which it is high.

.. list-table:: Outbound channel signals (``rsp_out``, ``snp_out``, ``dat_out``, ``mem_req``, ``mem_dat_out``)
   :header-rows: 1
   :widths: 26 8 16 50

   * - Port
     - Dir
     - Width
     - Description
   * - ``<ch>_lnkup_i``
     - in
     - 1
     - Link up, driven by the receiver. While low the node sends nothing on the channel and its
       credit counter is held at zero.
   * - ``<ch>_lcrdv_i``
     - in
     - 1 (8 on ``mem_req``)
     - One credit a cycle from the receiver. ``mem_req_lcrdv_i[n]`` is the credit of memory node
       *n*. ``mem_dat_out`` has no credit input.
   * - ``<ch>_flitpend_o``
     - out
     - 1
     - High while the node has a flit waiting for the channel or is sending one.
   * - ``<ch>_flitv_o``
     - out
     - 1
     - Flit valid, one flit a cycle at most.
   * - ``<ch>_flit_o``
     - out
     - flit
     - ``shn_rsp_flit_t``, ``shn_snp_flit_t``, ``shn_dat_flit_t`` or ``shn_req_flit_t``
       (``mem_req``).

.. list-table:: APB4 configuration port
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control. A transfer is a setup cycle followed by one or more access cycles.
   * - ``paddr_i``
     - in
     - 16
     - Byte address. Bits [1:0] are ignored.
   * - ``pwdata_i``, ``pstrb_i``
     - in
     - 32, 4
     - Write data and byte strobes. Every write honours the strobes.
   * - ``pprot_i``
     - in
     - 3
     - Ignored. Every access is allowed.
   * - ``pready_o``
     - out
     - 1
     - Low in reset. High in every access cycle after reset, so transfers have no wait states.
   * - ``prdata_o``
     - out
     - 32
     - Read data, valid in the access cycle of a read. Zero for an unmapped address.
   * - ``pslverr_o``
     - out
     - 1
     - High in the access cycle of a transfer to an unmapped address. Such a write changes
       nothing.

.. list-table:: Power, interrupts and RAM power states
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``qreqn_i``
     - in
     - 1
     - Q-channel quiescence request, active low.
   * - ``qacceptn_o``
     - out
     - 1
     - Q-channel accept, active low. Low while the node is stopped.
   * - ``qdeny_o``
     - out
     - 1
     - Q-channel deny.
   * - ``qactive_o``
     - out
     - 1
     - High while the node has work or any inbound ``flitpend_i`` is high.
   * - ``irq_err_o``
     - out
     - 1
     - Error interrupt, level. High while ``IRQ_STATUS`` and ``IRQ_ENABLE`` share a set error bit.
   * - ``irq_evt_o``
     - out
     - 1
     - Event-counter overflow interrupt, level, likewise for the overflow bits.
   * - ``sram_pwr_o``
     - out
     - 7 x 2
     - ``shn_pwr_e`` per RAM group: 0 to 3 are the data-way groups, 4 the SLC tags, 5 the snoop
       filter, 6 the line buffers (``RG_*`` in the package). ON = 0, RETAIN = 1, OFF = 2.

Links
-----

Every channel carries one flit per cycle at most and is flow-controlled by link credits. A sender
may assert ``flitv`` only while it holds a credit, and it spends the credit with the flit. A
receiver returns one credit per cycle in which ``lcrdv`` is high. There is no other handshake: a
flit sent with a credit is always taken.

Link-up is per channel and belongs to the receiver. While a receiver's link-up is low the sender
sends nothing and both ends forget every credit. After link-up rises the receiver issues its full
set of credits, one per cycle, and from then on returns one credit per freed buffer entry. The
node's inbound channels each issue 8 credits (``REQ_RX_DEPTH``, ``RSP_RX_DEPTH``,
``DAT_RX_DEPTH``, ``MEM_RSP_RX_DEPTH``, ``MEM_DAT_RX_DEPTH``). A receiver of one of the node's
outbound channels must issue exactly 8 credits after its link-up rises, and on ``mem_req`` exactly
8 credits per memory node. Because each end clears its count when link-up is low, a reset of
either end in mid-traffic cannot leave the two ends with different counts. Flits that were in
flight when link-up fell are lost, and the sender must not count on them.

A flit that arrives on an inbound channel while the node's link-up is low, or without a credit, is
dropped and recorded as a protocol error (code 5).

The memory request channel has one credit counter per memory node, indexed by ``tgt_id``. A write
request's credit also covers its two data beats on ``mem_dat_out``. The memory node reserves room
for the beats when it returns the credit, so ``mem_dat_out`` has no credits. The node sends the
two beats after the request, in order, and never interleaves beats of different writes.

Flit-pending is a promise to the power controller. A sender raises ``flitpend_i`` at least one
cycle before it asserts ``flitv_i``, and keeps it high for as long as it holds a flit that it may
not send because the node is stopped. The node's ``flitpend_o`` outputs are high while it has a
flit waiting for an outbound channel.

Flits
-----

Flits are packed structs. The first field declared in the package is the most significant, so the
bit positions below follow from the declarations. Multi-bit fields are little-endian inside the
flit, with bit 0 of a field at the lowest bit position of its range.

.. list-table:: REQ flit, ``shn_req_flit_t``, 122 bits
   :header-rows: 1
   :widths: 18 8 12 62

   * - Field
     - Width
     - Bits
     - Meaning
   * - ``qos``
     - 4
     - [121:118]
     - QoS class, 15 highest.
   * - ``tgt_id``
     - 7
     - [117:111]
     - Target. The node's ID on the mesh, the memory node number 0 to 7 on ``mem_req``.
   * - ``src_id``
     - 7
     - [110:104]
     - Requester ID.
   * - ``txn_id``
     - 8
     - [103:96]
     - Requester's transaction ID. Unique per requester among its outstanding requests.
   * - ``return_nid``
     - 7
     - [95:89]
     - On ``mem_req`` only: where the memory node sends read data.
   * - ``return_txn_id``
     - 8
     - [88:81]
     - On ``mem_req`` only: ``txn_id`` of that read data.
   * - ``opcode``
     - 6
     - [80:75]
     - ``shn_req_op_e``.
   * - ``size``
     - 3
     - [74:72]
     - log2 of the access size in bytes, for atomics. Other requests move whole lines and ignore
       it.
   * - ``addr``
     - 48
     - [71:24]
     - Byte address.
   * - ``allow_retry``
     - 1
     - [23]
     - 1: the node may answer RetryAck. 0: the request uses a granted protocol credit.
   * - ``pcrd_type``
     - 2
     - [22:21]
     - Credit type of a request sent with ``allow_retry`` = 0.
   * - ``excl``
     - 1
     - [20]
     - Exclusive access.
   * - ``instr``
     - 1
     - [19]
     - Instruction fetch.
   * - ``stash_valid``
     - 1
     - [18]
     - ``stash_nid`` names a stash target.
   * - ``stash_nid``
     - 7
     - [17:11]
     - Stash target cluster.
   * - ``part_id``
     - 6
     - [10:5]
     - Partition ID.
   * - ``atomic_op``
     - 4
     - [4:1]
     - ``shn_atomic_op_e`` for AtomicStore and AtomicLoad.
   * - ``exp_comp_ack``
     - 1
     - [0]
     - Carried but ignored. Whether CompAck follows is fixed per opcode (see Transactions).

.. list-table:: RSP flit, ``shn_rsp_flit_t``, 48 bits
   :header-rows: 1
   :widths: 18 8 12 62

   * - Field
     - Width
     - Bits
     - Meaning
   * - ``qos``
     - 4
     - [47:44]
     - QoS, copied from the request the response belongs to.
   * - ``tgt_id``
     - 7
     - [43:37]
     - Destination.
   * - ``src_id``
     - 7
     - [36:30]
     - Sender.
   * - ``txn_id``
     - 8
     - [29:22]
     - Transaction the response belongs to (see Identifiers).
   * - ``opcode``
     - 4
     - [21:18]
     - ``shn_rsp_op_e``.
   * - ``resp_err``
     - 2
     - [17:16]
     - ``shn_resp_err_e``.
   * - ``resp``
     - 3
     - [15:13]
     - ``shn_resp_t``: bit 15 ``pass_dirty``, bits [14:13] state.
   * - ``fwd_state``
     - 3
     - [12:10]
     - ``shn_resp_t`` of the forwarded copy, in SnpRespFwded.
   * - ``dbid``
     - 8
     - [9:2]
     - Data buffer ID given by the node (the tracker index).
   * - ``pcrd_type``
     - 2
     - [1:0]
     - Credit type, in RetryAck and PCrdGrant.

.. list-table:: SNP flit, ``shn_snp_flit_t``, 88 bits
   :header-rows: 1
   :widths: 18 8 12 62

   * - Field
     - Width
     - Bits
     - Meaning
   * - ``qos``
     - 4
     - [87:84]
     - QoS of the request that caused the snoop, 15 for back-invalidations.
   * - ``tgt_id``
     - 7
     - [83:77]
     - Snooped cluster.
   * - ``src_id``
     - 7
     - [76:70]
     - The node.
   * - ``txn_id``
     - 8
     - [69:62]
     - Tracker index. The snoop response carries it back.
   * - ``fwd_nid``
     - 7
     - [61:55]
     - Forwarding snoops: the requester that receives the CompData.
   * - ``fwd_txn_id``
     - 8
     - [54:47]
     - Forwarding snoops: the requester's ``txn_id``.
   * - ``opcode``
     - 4
     - [46:43]
     - ``shn_snp_op_e``.
   * - ``addr``
     - 42
     - [42:1]
     - Line address PA[47:6].
   * - ``ret_to_src``
     - 1
     - [0]
     - Always 0.

.. list-table:: DAT flit, ``shn_dat_flit_t``, 345 bits
   :header-rows: 1
   :widths: 18 8 12 62

   * - Field
     - Width
     - Bits
     - Meaning
   * - ``qos``
     - 4
     - [344:341]
     - QoS.
   * - ``tgt_id``
     - 7
     - [340:334]
     - Destination.
   * - ``src_id``
     - 7
     - [333:327]
     - Sender.
   * - ``txn_id``
     - 8
     - [326:319]
     - Transaction (see Identifiers).
   * - ``home_nid``
     - 7
     - [318:312]
     - In CompData: the home node, to which CompAck is sent.
   * - ``opcode``
     - 3
     - [311:309]
     - ``shn_dat_op_e``.
   * - ``resp_err``
     - 2
     - [308:307]
     - Per beat.
   * - ``resp``
     - 3
     - [306:304]
     - ``shn_resp_t``. In CompData the granted state, in snoop data the snooped cluster's state
       after the snoop, in CopyBackWrData the writer's state when it sent the data.
   * - ``fwd_state``
     - 3
     - [303:301]
     - In SnpRespDataFwded: the state forwarded to the requester.
   * - ``dbid``
     - 8
     - [300:293]
     - In CompData: the tracker index, which the requester returns as CompAck ``txn_id``.
   * - ``data_id``
     - 1
     - [292]
     - Beat number. Beat 0 carries line bytes 0 to 31, beat 1 bytes 32 to 63.
   * - ``be``
     - 32
     - [291:260]
     - Byte enables, bit *i* for byte *i* of the beat.
   * - ``data``
     - 256
     - [259:4]
     - Data, byte *i* of the beat at bits [8i+7:8i] of the field.
   * - ``poison``
     - 4
     - [3:0]
     - Bit *w* marks 64-bit word *w* of the beat (bytes 8w to 8w+7) as poisoned.

Every line transfer is two DAT flits, one per beat. The order of the two beats is free in both
directions, and they may be separated by other flits on the channel.

Encodings
---------

.. list-table:: Request opcodes, ``shn_req_op_e``
   :header-rows: 1
   :widths: 12 30 18 40

   * - Code
     - Name
     - Credit type
     - Sent by
   * - 0x00
     - LCrdReturn
     - n/a
     - Never sent. The node treats it as an illegal opcode.
   * - 0x01
     - ReadShared
     - general
     - clusters
   * - 0x02
     - ReadClean
     - general
     - clusters
   * - 0x03
     - ReadOnce
     - general
     - any
   * - 0x04
     - ReadNoSnp
     - general
     - any, and the node to memory
   * - 0x05
     - ReadUnique
     - general
     - clusters
   * - 0x06
     - CleanShared
     - general
     - any
   * - 0x07
     - CleanInvalid
     - general
     - any
   * - 0x08
     - MakeInvalid
     - general
     - any
   * - 0x09
     - CleanUnique
     - general
     - clusters
   * - 0x0A
     - MakeUnique
     - general
     - clusters
   * - 0x0B
     - Evict
     - copy-back
     - clusters
   * - 0x0C
     - WriteEvictFull
     - copy-back
     - clusters
   * - 0x0D
     - WriteCleanFull
     - copy-back
     - clusters
   * - 0x0E
     - WriteBackFull
     - copy-back
     - clusters
   * - 0x0F
     - WriteBackPtl
     - copy-back
     - clusters
   * - 0x10
     - WriteUniqueFull
     - general
     - any
   * - 0x11
     - WriteUniquePtl
     - general
     - any
   * - 0x12
     - WriteUniqueFullStash
     - general
     - I/O requesters
   * - 0x13
     - WriteUniquePtlStash
     - general
     - I/O requesters
   * - 0x14
     - WriteNoSnpFull
     - general
     - any, and the node to memory
   * - 0x15
     - WriteNoSnpPtl
     - general
     - any, and the node to memory
   * - 0x18
     - AtomicStore
     - general
     - any
   * - 0x19
     - AtomicLoad
     - general
     - any
   * - 0x1A
     - AtomicSwap
     - general
     - any
   * - 0x1B
     - AtomicCompare
     - general
     - any

Every other code is illegal (see Errors). The node sends only ReadNoSnp, ReadClean, ReadUnique,
WriteNoSnpFull and WriteNoSnpPtl on ``mem_req``.

.. list-table:: Response opcodes, ``shn_rsp_op_e``
   :header-rows: 1
   :widths: 12 22 66

   * - Code
     - Name
     - Use
   * - 0x0
     - LCrdReturn
     - Never sent. Dropped with a protocol error.
   * - 0x1
     - SnpResp
     - Cluster to node, snoop answer without data.
   * - 0x2
     - CompAck
     - Requester to node, after CompData or after Comp of CleanUnique or MakeUnique.
   * - 0x3
     - RetryAck
     - Node to requester, the request was not taken.
   * - 0x4
     - Comp
     - Node to requester, and memory to node for writes.
   * - 0x5
     - CompDBIDResp
     - Node to requester of a copy-back.
   * - 0x6
     - DBIDResp
     - Node to requester of a write or atomic, the data may be sent.
   * - 0x7
     - PCrdGrant
     - Node to requester, one protocol credit.
   * - 0x8
     - ReadReceipt
     - Memory to node, optional. The node accepts and ignores it.
   * - 0x9
     - SnpRespFwded
     - Cluster to node, the snoop was answered by forwarding CompData.

.. list-table:: Snoop opcodes, ``shn_snp_op_e``
   :header-rows: 1
   :widths: 12 22 66

   * - Code
     - Name
     - Sent for
   * - 0x1
     - SnpShared
     - Reads that find a unique holder, without forwarding.
   * - 0x2
     - SnpClean
     - Not sent by this node. A cluster answers it like SnpShared.
   * - 0x3
     - SnpOnce
     - ReadOnce that finds a unique holder.
   * - 0x4
     - SnpUnique
     - ReadUnique and atomics, to every other present cluster.
   * - 0x5
     - SnpCleanShared
     - CleanShared, to a unique holder.
   * - 0x6
     - SnpCleanInvalid
     - CleanUnique, CleanInvalid, WriteUniquePtl and back-invalidations.
   * - 0x7
     - SnpMakeInvalid
     - MakeUnique, MakeInvalid, WriteUniqueFull and the stashing writes.
   * - 0x8
     - SnpSharedFwd
     - Non-exclusive ReadShared and ReadClean with DCT.
   * - 0x9
     - SnpUniqueFwd
     - ReadUnique with DCT.
   * - 0xA
     - SnpStash
     - The stash offer after a stashing write.

.. list-table:: Data opcodes, ``shn_dat_op_e``
   :header-rows: 1
   :widths: 12 26 62

   * - Code
     - Name
     - Use
   * - 0x0
     - LCrdReturn
     - Never sent. Dropped with a protocol error.
   * - 0x1
     - CompData
     - Read data to a requester (from the node, a forwarding cluster or a memory node), and read
       data from memory to the node.
   * - 0x2
     - CopyBackWrData
     - Copy-back data, requester to node.
   * - 0x3
     - NonCopyBackWrData
     - Write and atomic data, requester to node, and write data, node to memory.
   * - 0x4
     - SnpRespData
     - Snoop answer with data, cluster to node.
   * - 0x5
     - SnpRespDataFwded
     - Snoop answer with data after forwarding, cluster to node.
   * - 0x6
     - WriteDataCancel
     - A partial write is abandoned. Both beats carry it and every ``be`` is zero.

.. list-table:: Cache states in ``resp`` and ``fwd_state`` (``shn_resp_t``)
   :header-rows: 1
   :widths: 18 16 66

   * - Bits [1:0]
     - State
     - Meaning
   * - 0
     - I
     - Invalid.
   * - 1
     - SC
     - Shared clean. There is no shared-dirty state.
   * - 2
     - UC
     - Unique clean. May be written without telling the node, which makes it UD.
   * - 3
     - UD
     - Unique dirty.

Bit 2 of ``shn_resp_t`` is ``pass_dirty``. In snoop data it tells the node that the data is dirty
and that the node now owns the write-back. In CompData from the node it is always 0. A granted UD
state carries the dirtiness instead.

.. list-table:: Error codes, ``shn_resp_err_e``
   :header-rows: 1
   :widths: 12 14 74

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - Normal. Also the failure answer of an exclusive access.
   * - 1
     - EXOK
     - The exclusive access passed.
   * - 2
     - DERR
     - Data error. An uncorrectable error was found in this beat, or memory reported one.
   * - 3
     - NDERR
     - Non-data error. Unmapped address, illegal request or memory error on a write. No data was
       moved.

.. list-table:: Protocol credit types, ``shn_pcrd_e``
   :header-rows: 1
   :widths: 12 20 68

   * - Code
     - Name
     - Requests
   * - 0
     - general
     - Every request that is not a copy-back.
   * - 1
     - copy-back
     - Evict, WriteEvictFull, WriteCleanFull, WriteBackFull, WriteBackPtl.

.. list-table:: Atomic operations, ``shn_atomic_op_e`` (AtomicStore and AtomicLoad)
   :header-rows: 1
   :widths: 12 12 76

   * - Code
     - Name
     - New value from old value *m* and operand *d*
   * - 0x0
     - ADD
     - *m* + *d*, modulo 2^(8 x size)
   * - 0x1
     - CLR
     - *m* AND NOT *d*
   * - 0x2
     - EOR
     - *m* XOR *d*
   * - 0x3
     - SET
     - *m* OR *d*
   * - 0x4
     - SMAX
     - the larger as signed integers
   * - 0x5
     - SMIN
     - the smaller as signed integers
   * - 0x6
     - UMAX
     - the larger as unsigned integers
   * - 0x7
     - UMIN
     - the smaller as unsigned integers

Codes 0x8 to 0xF are illegal. Operands are little-endian.

QoS is a 4-bit class, 15 highest. It orders PCrdGrants (see Retry and protocol credits) and is
copied into every flit the node sends for the request. The partition ID selects one of 64
partition entries (see Partitions) for every SLC allocation the request makes and for the memory
bandwidth it uses.
