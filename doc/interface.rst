Serchio-HNF interface specification
===================================

Serchio-HNF is the home node of one slice of the system-level cache. It owns a 2 MiB SLC slice
(2,048 sets, 16 ways, 64-byte lines) and a snoop filter of 4,096 sets by 16 ways that tracks 32
clusters. Every coherent request for a line of the slice arrives on the mesh request channel, is
ordered behind earlier requests for the same line, and is served from the SLC, from a cluster or
from one of eight memory nodes. The node is the point of serialization and the point of coherence
for its lines.

A reference model can be written from this page alone. Widths and codes are those of the package
``shn_pkg``, which the RTL and the testbench both read, and a package constant named here (for
example ``REQ_RX_DEPTH``) has the package's value.

Conventions
-----------

A *line* is 64 bytes, and the line address is PA[47:6], 42 bits. Every request except the atomics
works on the whole line of its ``addr`` and ignores PA[5:0]. A *cluster* is a requester with node
ID 0 to 31, and its ID is also its bit in the snoop filter presence vector. An *I/O requester* has a node ID from 32 to 63. *R* is the requester of the
request being described. A flit field is written ``flit.field``. Cycles are cycles of ``clk_i``.
"Sends" means that the flit is placed in the outbound channel, which may delay it for credits.

Ports
-----

The node has one clock and one active-low reset. Every port below belongs to module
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
     - Active-low reset. May fall and rise at any time. The node takes it and leaves it at
       rising edges of ``clk_i`` (see Reset).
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
     - Link up. Low in reset and until array initialization is done, then high until the next
       reset, except while the channel starts afresh after a link drop of its partner (see
       Links).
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
   * - ``<ch>_txact_o``
     - out
     - 1
     - Sender active. Low while the node is in reset and in the first cycle after it. The
       receiver keeps its link-up low while this is low.
   * - ``<ch>_lnkup_i``
     - in
     - 1
     - Link up, driven by the receiver. While low the node sends nothing on the channel and its
       credit counter is held at zero. A flit that would leave in the cycle in which link-up
       falls is held off the port and lost with the link. A fall while ``clk_i`` is stopped is
       kept (see Links).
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
     - Low while the node is in reset and in the first cycle after it. High in every access
       cycle after that, so transfers have no wait states.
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
     - Q-channel quiescence request, active low. Asynchronous to ``clk_i``.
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
     - High while any inbound ``flitpend_i`` is high (combinational), and in each cycle after one in which a receive buffer held a flit or a tracker was busy.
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
8 credits per memory node. The node's sender-active output ``<ch>_txact_o`` falls at the edge at
which the node takes a reset, and the receiver then drops its link-up and forgets its credits. It raises link-up again
only after ``<ch>_txact_o`` is high, so the full set of credits always reaches a node that is out
of reset. Because each end clears its count when link-up is low, a reset of either end in
mid-traffic cannot leave the two ends with different counts. Flits that were in
flight when link-up fell are lost, and the sender must not count on them. The node drops such a
flit even when link-up has risen again by the time it would leave, because its credit belonged
to the old link.

A flit that arrives on an inbound channel while the node's link-up is low, or without a credit, is
dropped and recorded as a protocol error (code 5).

**Timing.** Every link signal, in both directions, changes only just after a rising edge of
``clk_i``, also when either end resets. The receiver then samples a settled value at the next edge,
which matters because each end decodes a signal such as ``flitv`` in several registers (a receive
buffer's count and its write pointer, for example). The node keeps this rule on its outputs. They
come from registers on ``clk_i``, or from logic of those registers and of the partner's link
signals, and at a reset they fall at the edge at which the node takes it (see Reset). A partner
must keep the same rule. A partner with an asynchronous reset must therefore pass the assertion
of its reset through a synchronizer before it reaches the registers behind its link outputs, as
the node does.

The Q-channel controller may stop ``clk_i`` while the node is stopped. ``clk_i`` is then gated
from the clock of the link partners, which keeps running, and it restarts at a rising edge of
that clock. While ``clk_i`` is stopped the partners still change their signals only just after
rising edges of that clock, and only their link-ups and ``flitpend_i`` may change, because a
stopped node is owed no credit and is sent no flit. A link-up that falls while ``clk_i`` is
stopped is kept by the node even if it rises again before the clock restarts, and the node takes
the stretch in which ``clk_i`` was stopped as the cycle of the fall. For example, if the memory
partner lowers and raises its link-ups while ``clk_i`` is stopped, ``mem_rsp_in_lnkup_o`` and
``mem_dat_in_lnkup_o`` are low in the first cycle after ``clk_i`` restarts and high again from
the second, and the memory channels start again with fresh credits.

The memory request channel has one credit counter per memory node, indexed by ``tgt_id``. A write
request's credit also covers its two data beats on ``mem_dat_out``. The memory node reserves room
for the beats when it returns the credit, so ``mem_dat_out`` has no credits. The node sends the
two beats after the request, beat 0 first, and never interleaves beats of different writes.

Flit-pending is a promise to the power controller. A sender raises ``flitpend_i`` at least one
cycle before it asserts ``flitv_i``, and keeps it high for as long as it holds a flit that it may
not send because the node is stopped. The node's ``flitpend_o`` outputs follow the same rule: each
is high in the cycle before every flit and beside it, and while a flit waits for the channel.

On ``mem_req`` and ``mem_dat_out``, flit-pending comes from a register. On ``mem_req`` it rises
the cycle after a request starts to wait for its memory node, which is still a cycle before the
earliest flit, because a request leaves two cycles after it is picked. On ``mem_dat_out`` a write
beat is sent only once flit-pending is up, so the first beat after a cycle with no beat waiting
leaves one cycle later than on the other channels, and the beats behind it follow one a cycle.

**Link drops.** The node has two link partners, and each of them is one side of the node. The
mesh drives the link-ups of ``rsp_out``, ``snp_out`` and ``dat_out`` and sends on ``req``,
``rsp_in`` and ``dat_in``. The memory partner, behind which sit the eight memory nodes, drives
the link-ups of ``mem_req`` and ``mem_dat_out`` and sends on ``mem_rsp_in`` and ``mem_dat_in``.
A side is up in every cycle in which all of its outbound link-ups are high. It falls in cycle *f*
when it was up in cycle *f* - 1 and is not up in cycle *f*, and it stays down until all of them
are high again. The node takes a fall as a reset of the partner. A partner should lower all of
its link-ups in the same cycle. If it lowers them over several cycles, only the first cycle is a
fall, and the channels whose link-up is still high go on sending.

Because the partner has forgotten the credits it held, the node lowers the partner's inbound
link-ups in cycle *f* + 1 and gives them a fresh start. The flits already in those receive buffers
are kept and served as usual, and a flit that arrives while the link-up is low is dropped and
recorded as above. Each inbound link-up rises again in the cycle after the first cycle in which
the side is up and the channel's receive buffer is empty, and the channel then returns its 8
credits, one per cycle, as after reset. This happens after every fall, also while the node is
stopped, so a partner that resets while idle leaves the node working. For example, if the memory
partner lowers both of its link-ups in cycle 100 and raises them in cycle 110 while
``mem_dat_in`` still holds two beats, ``mem_rsp_in_lnkup_o`` and ``mem_dat_in_lnkup_o`` are low
from cycle 101, and each is high again in the cycle after its buffer is first empty with the side
up, cycle 111 at the earliest.

The partner has also lost whatever the node had sent it. At a fall the node takes stock of the
work that it had outstanding with that partner, and if there is any it makes one link-drop record
(see Errors). A fall with nothing outstanding is normal and leaves no trace. The mesh side is
counted at the end of cycle *f*. The memory side is counted once the node has taken every flit
that was in the memory receive buffers at the end of cycle *f*, so that answers which arrived in
time are used first. A request picked after cycle *f* is not counted.

.. list-table:: Work outstanding at a fall
   :header-rows: 1
   :widths: 18 82

   * - Side
     - Outstanding work
   * - Memory
     - A read to memory node *n* that was picked by cycle *f* and whose second CompData beat had
       not arrived by cycle *f*. A DMT read to node *n* that was picked by cycle *f* and whose
       tracker has not retired when the side is counted, because the node cannot see whether
       memory sent the data before it reset. A write to node *n* that was picked by cycle *f* and
       whose Comp had not arrived by cycle *f*.
   * - Mesh
     - A live tracker other than a flush tracker. A flit waiting for ``rsp_out``, ``snp_out`` or
       ``dat_out``. A flit sent on one of them since its link-up last rose, unless all 8 of the
       channel's credits were back by cycle *f* - 1.

Requests waiting for a memory credit that had not been picked are not outstanding. They wait for
the new link's credits and go out as usual.

At the ports this reads as follows. A memory request is picked, and spends its credit, two cycles
before its flit leaves. When ``mem_req`` falls, a request picked in cycle *f* - 2, *f* - 1 or *f*
is dropped before the port, because its credit belonged to the old link, and it still counts. The
node does not try again, so such a request is lost as if the partner had dropped it. A testbench
cannot see its memory node. It knows of it only because ``mem_req_flitpend_o`` is high in one of
the cycles *f* - 1 to *f* + 1, and it must then accept one memory node and one ``READ`` or
``WRITE`` flag in the record that it cannot predict. When the memory side falls, every write beat
of a write picked by cycle *f* that is not on ``mem_dat_out_flitv_o`` by cycle *f* - 1 is
dropped, also after ``mem_dat_out`` is up again. A flit waits for a mesh channel when its
``flitpend_o`` is high in cycle *f* + 1. A credit that arrives on a mesh channel in cycle *f*
does not count.

A tracker is live from the cycle after its request leaves the REQ buffer until it retires, and the
node gives no bound on its retirement after its last message at the ports (see Locks). A model
sees neither point exactly. For a fall of the mesh side after a request's arrival or a
transaction's last message, while ``qactive_o`` still shows a busy tracker, it must accept a record for that work or none, and
likewise for a DMT read on the memory side.

The lost requests get no answer, so their trackers, write-back queue entries and line buffers stay
busy for ever, and later requests for their lines wait behind them. The rest of the node goes on
only while the lost work leaves it what other work needs. A pass that needs a write-back queue
entry replays while one entry or none is free, a pass that needs a line buffer replays while none
is free, and new requests get RetryAck while no tracker is free. An SF set whose victim is the
line of a lost tracker stops allocating. For example, a memory partner that resets with 15 writes
outstanding stops every dirty eviction, write miss, CMO and flush of the node. Answers that were
already in a receive buffer are used as usual, so a request counted in the record can still
complete. The node is not idle again, and the Q-channel denies every quiescence request. Only a
reset of the node (``rst_ni``) clears this.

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
     - Non-data error. Unmapped address, illegal atomic or memory error on a write. No data was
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

Identifiers
-----------

The node gives every accepted request a tracker, numbered 0 to 63. The tracker number is the
``dbid`` the node hands out and the ``txn_id`` of its snoops and of its memory reads. Which free
tracker a request gets is up to the node, so a model must accept any number that no live
transaction of the node uses. Trackers 60 to 63 are the reserved ones.

.. list-table:: Identifier fields of each flit kind
   :header-rows: 1
   :widths: 28 14 14 14 30

   * - Flit
     - ``tgt_id``
     - ``txn_id``
     - ``dbid``
     - Other
   * - Node to requester: Comp, DBIDResp, CompDBIDResp, CompData, RetryAck
     - R
     - R's ``txn_id``
     - tracker (0 in RetryAck)
     - CompData ``home_nid`` = node
   * - Node to requester: PCrdGrant
     - R
     - 0
     - 0
     - ``pcrd_type``
   * - Requester to node: CompAck, write data, copy-back data
     - node
     - ``dbid`` received
     - 0
     -
   * - Node to cluster: snoop
     - cluster
     - tracker
     -
     - ``fwd_nid``, ``fwd_txn_id`` = R and R's ``txn_id`` in forwarding snoops
   * - Cluster to node: SnpResp, SnpRespFwded, SnpRespData, SnpRespDataFwded
     - node
     - snoop ``txn_id``
     - 0
     -
   * - Forwarding cluster to R: CompData
     - ``fwd_nid``
     - ``fwd_txn_id``
     - snoop ``txn_id``
     - ``home_nid`` = node
   * - Node to memory: read
     - memory node 0 to 7
     - tracker
     -
     - ``return_nid``, ``return_txn_id`` = R and R's ``txn_id`` (direct), or node and tracker
   * - Node to memory: write and its data
     - memory node 0 to 7
     - 64 + write-back queue entry (0x40 to 0x4F)
     -
     -
   * - Memory to R or node: CompData
     - ``return_nid``
     - ``return_txn_id``
     - read ``txn_id``
     - ``home_nid`` = node. ``src_id`` is ignored.
   * - Memory to node: Comp, ReadReceipt
     - node
     - request ``txn_id``
     -
     - ``src_id`` is ignored.

A mesh RSP or DAT flit whose ``txn_id`` names no live tracker (a tracker that is not live, or a
``txn_id`` of 64 or more) is dropped and recorded as a protocol error (code 3). A flit for a live
tracker that does not expect it at that point is dropped and recorded with code 2. This covers an
opcode the tracker does not wait for, a write data beat that the tracker already has, and a snoop
answer from a cluster that owes none. A dropped data beat never changes a line buffer, and every
dropped flit makes its own report. For example, NonCopyBackWrData with the ``txn_id`` of a
tracker that waits only for SnpRespData makes two code 2 reports, one for each beat, and the snoop
data is used as if the beats had never come. Unexpected memory flits are memory errors (see
Errors).

Transactions
------------

Each request opens one transaction, and the table gives its messages. The node sends a response
only after it has every input that the response depends on. CompAck follows every CompData and
the Comp of CleanUnique and MakeUnique, and it follows nothing else. The tracker retires once
every message of the transaction has been received or sent, its snoops are answered, and its
memory writes are handed to the write-back queue. A later request for the same line starts only
after that.

.. list-table:: Message sequences
   :header-rows: 1
   :widths: 30 70

   * - Request
     - Messages
   * - ReadShared, ReadClean, ReadOnce, ReadNoSnp, ReadUnique
     - Node, memory node or forwarding cluster sends CompData (two beats) to R. R sends CompAck.
   * - CleanUnique, MakeUnique
     - Node sends Comp with the granted state in ``resp``. R sends CompAck.
   * - Evict
     - Node sends Comp (state I).
   * - WriteBackFull, WriteBackPtl, WriteCleanFull, WriteEvictFull
     - Node sends CompDBIDResp. R sends CopyBackWrData (two beats) with its line state at that
       moment in ``resp``.
   * - WriteUnique*, WriteNoSnp*
     - Node sends DBIDResp. R sends NonCopyBackWrData (two beats), or WriteDataCancel (two beats)
       for a partial write. Node sends Comp when the write is placed.
   * - Stashing writes
     - As WriteUnique*, and the target cluster gets SnpStash, answers SnpResp, and on acceptance
       gets CompData (UD) and sends CompAck. Comp to R follows the target's answer.
   * - CleanShared, CleanInvalid, MakeInvalid
     - Node sends Comp once memory holds the result.
   * - AtomicStore
     - Node sends DBIDResp. R sends NonCopyBackWrData (two beats). Node sends Comp.
   * - AtomicLoad, AtomicSwap, AtomicCompare
     - Node sends DBIDResp. R sends NonCopyBackWrData (two beats). Node sends CompData with the
       old line. R sends CompAck.

A copy-back response carries ``resp`` state I and ``resp_err`` OK. Comp for writes, CMOs and
AtomicStore carries state I. A requester may send write data only after DBIDResp or CompDBIDResp,
and must send both beats.

Retry and protocol credits
--------------------------

A request is decoded when it reaches the head of the REQ buffer. A request with ``allow_retry`` = 1
takes a free tracker of its type. General requests use trackers 0 to 59. Copy-backs use a
reserved tracker (60 to 63) if one is free and a general one otherwise. Trackers held for a
granted credit are not free. With no tracker of its type free, the node sends RetryAck
(``pcrd_type`` = the request's type, ``qos`` = the request's QoS) and counts the requester as a
waiter of that QoS class and type in the retry table. The table has 32 entries, and each counts
the waiters of one requester, QoS class and type. A request that would need a new entry while all
32 are taken gets no RetryAck. It waits at the head of the buffer, and the next tracker of its
type that becomes free goes to it, ahead of any PCrdGrant. Requests behind it wait too.

When a tracker becomes free it goes, in this order, to a back-invalidation that waits for one, to
a PCrdGrant, and to a new request. A grant goes to the waiter chosen as follows, among the
waiters whose type can use the free tracker (reserved trackers serve copy-back waiters only):

1. A waiter whose entry has not been granted for more than ``STARVE_THRESH`` cycles since its
   first count or its last grant goes first, the longest-waiting first.
2. Otherwise the highest QoS class with a waiter.
3. Within that class, the waiter entry whose first count or last grant is the oldest, so
   requesters of one class take turns.

A further count of an entry changes neither its place in this order nor its starvation wait. A
waiter can be granted from the cycle after the one in which it is counted, and its starvation wait
counts from that cycle too. Each grant is chosen with the effect of every earlier grant
already applied (the waiter's count, its turn within its class and its starvation wait), so the
order above holds grant by grant, also on back-to-back grants.

The node holds the tracker and sends PCrdGrant to the waiter with the waiter's QoS and type. A
PCrdGrant never overtakes the RetryAck it answers. The requester then sends the request again with
``allow_retry`` = 0 and ``pcrd_type`` set to the granted type, and it takes a held tracker of that
type. Held trackers count as busy. A request with ``allow_retry`` = 0 for which no tracker of its
type is held is out of protocol. The node then makes it wait at the head of the buffer for a free
tracker.

Coherence state
---------------

The node keeps three kinds of state per line: the SF entry, the SLC entry with its data, and the
exclusive monitors. Memory holds every line that neither a cluster nor the SLC holds dirty.

An SF entry has a tag, a 32-bit presence vector, a unique flag and an NRU bit. The presence vector
is a superset of the clusters that hold the line, never a subset. The unique flag is set only with
exactly one presence bit, and then that cluster may hold the line in UC or UD. With the unique
flag clear every holder is SC. Clusters drop SC and UC lines without telling the node, so a
present cluster may answer a snoop in state I. A cluster that holds a line is always present in
its SF entry, except while an invalidating snoop to it is on its way.

An SLC entry has a tag, a valid bit, a dirty bit, the partition ID of the request that allocated
it, and a 2-bit RRIP value. The SLC is a victim cache. It is filled by copy-backs, by dirty snoop
data that the node takes over, by the result of an atomic, by a declined stash and, when enabled,
by instruction reads. An ordinary read that misses does not allocate. The SLC can hold a line at
the same time as a cluster that the SF shows as unique (after WriteCleanFull, or a stash that was
declined while the entry names the target). The node then never serves the line from the SLC
without snooping that cluster first.

The deciding pass of a request writes the final SF entry at once, with the unique flag exactly as
it will be granted and a presence vector that covers every snoop outcome. No later pass narrows it
for the same request. An entry whose presence vector becomes empty is invalidated.

Terms used in the tables:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Term
     - Meaning
   * - SF none
     - No cluster other than R is present: there is no entry, or the entry shows R alone.
   * - SF shared
     - Some cluster other than R is present and the unique flag is clear.
   * - SF unique U
     - Exactly one cluster U other than R is present and the unique flag is set.
   * - SLC miss, hit C, hit D
     - The line is not in the SLC, is there clean, or is there dirty.
   * - memory
     - A memory read. By direct memory transfer (DMT) when ``CTRL.DMT_EN`` is set and the read
       does not fill the SLC: the memory node sends CompData straight to R. Otherwise the data
       comes to a line buffer and the node sends CompData.
   * - home data
     - The SLC line if hit (C or D), else memory. The fallback of every snoop that brings no
       data.
   * - keep dirty
     - Dirty data the node takes over: written into the SLC line if hit (dirty set), else
       allocated as a dirty line (see Replacement), else written to memory when no way is a
       candidate.
   * - drop SLC
     - The SLC line, if any, is invalidated. A dirty line is written to memory first.
   * - discard SLC
     - The SLC line, if any, is invalidated without a memory write.
   * - others
     - Every cluster present in the SF entry except R.
   * - all present
     - Every cluster present in the SF entry, R included.

Requests from I/O requesters never set presence bits. ReadShared, ReadClean and ReadUnique from an
I/O requester are served as ReadOnce. CleanUnique, MakeUnique, Evict and the copy-backs from an
I/O requester are out of protocol (see Errors).

Snoop answers
-------------

A cluster answers every snoop with exactly one SnpResp, SnpRespFwded, SnpRespData (two beats) or
SnpRespDataFwded (two beats), also while it has a request outstanding for the line. The answer
carries the snoop's ``txn_id``, ``resp`` holds the cluster's state after the snoop, and data
always comes with every byte enable set. A forwarded CompData goes to ``fwd_nid`` with
``txn_id`` = ``fwd_txn_id``, ``dbid`` = the snoop's ``txn_id`` and ``home_nid`` = node.

.. list-table:: Snoop answers by the cluster's state (``pd`` is ``pass_dirty``)
   :header-rows: 1
   :widths: 18 20 20 22 20

   * - Snoop
     - UD
     - UC
     - SC
     - I
   * - SnpShared, SnpClean
     - SnpRespData SC, pd 1
     - SnpRespData SC
     - SnpResp SC
     - SnpResp I
   * - SnpOnce
     - SnpRespData UD, keeps UD
     - SnpRespData UC, keeps UC
     - SnpResp SC
     - SnpResp I
   * - SnpUnique
     - SnpRespData I, pd 1
     - SnpRespData I or SnpResp I
     - SnpResp I
     - SnpResp I
   * - SnpCleanShared
     - SnpRespData UC, pd 1
     - SnpResp UC
     - SnpResp SC
     - SnpResp I
   * - SnpCleanInvalid
     - SnpRespData I, pd 1
     - SnpResp I
     - SnpResp I
     - SnpResp I
   * - SnpMakeInvalid
     - SnpResp I, data discarded
     - SnpResp I
     - SnpResp I
     - SnpResp I
   * - SnpSharedFwd
     - CompData SC to R, SnpRespDataFwded SC, pd 1, ``fwd_state`` SC
     - CompData SC to R, SnpRespFwded SC, ``fwd_state`` SC
     - SnpResp SC
     - SnpResp I
   * - SnpUniqueFwd
     - CompData UD to R, SnpRespFwded I, ``fwd_state`` UD
     - CompData UC to R, SnpRespFwded I, ``fwd_state`` UC
     - SnpResp I
     - SnpResp I
   * - SnpStash
     - n/a
     - n/a
     - n/a
     - SnpResp UD to accept, SnpResp I to decline

``pd`` is 0 where the table does not give it. A stash target may accept only when it holds the
line in I and has no request outstanding for it, and it declines otherwise. The node takes any of
these answers from any present cluster, because the SF may show a cluster that has since dropped
the line.

Reads
-----

ReadShared and ReadClean
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ReadShared and ReadClean from cluster R (not exclusive)
   :header-rows: 1
   :widths: 12 10 22 24 18 14

   * - SF
     - SLC
     - Snoops
     - CompData to R
     - SF after
     - SLC after
   * - none
     - miss
     - none
     - memory. UC for ReadShared, SC for ReadClean and for an instruction fill.
     - R present, unique iff UC
     - unchanged, or filled clean (instruction fill)
   * - none
     - hit C or D
     - none
     - SC from the SLC
     - R added, unique clear
     - RRIP 0
   * - shared
     - miss
     - none
     - SC from memory
     - R added
     - unchanged, or instruction fill
   * - shared
     - hit C or D
     - none
     - SC from the SLC
     - R added
     - RRIP 0
   * - unique U
     - any
     - SnpSharedFwd to U (DCT) or SnpShared to U
     - see the snoop outcome table
     - {U, R}, unique clear
     - see the snoop outcome table

An instruction fill happens when ``instr`` = 1, ``CTRL.INSTR_ALLOC_EN`` is set and the SLC misses
with no other holder unique. The node then reads memory into a line buffer (never by DMT) and sends
CompData from the buffer. The grant is SC because the SLC keeps a copy. The deciding pass allocates
no way. Once CompData has been sent, a completing pass allocates the line clean with RRIP 2 among
the candidates of that cycle (see Replacement) and the data is written into the way. With no
candidate way the line is not allocated and the read is otherwise the same. Data that came back with
an error takes no completing pass and is not allocated.

.. list-table:: Snoop outcome for ReadShared and ReadClean with a unique holder U
   :header-rows: 1
   :widths: 30 34 36

   * - U answers
     - CompData to R
     - Node keeps
   * - SnpRespFwded (U was UC, now SC)
     - SC from U, sent by U
     - nothing
   * - SnpRespDataFwded, ``pass_dirty`` (U was UD, now SC)
     - SC from U, sent by U
     - keep dirty (the snoop data)
   * - SnpRespData SC, ``pass_dirty`` = 0 (U was UC)
     - SC from the snoop data
     - nothing
   * - SnpRespData SC, ``pass_dirty`` = 1 (U was UD)
     - SC from the snoop data
     - keep dirty
   * - SnpResp I or SC (no data)
     - SC from home data (DMT allowed)
     - nothing

The forwarding form is used when ``CTRL.DCT_EN`` is set and the read is not exclusive, because
forwarded data cannot carry EXOK. R acknowledges forwarded CompData to the node as usual.

Exclusive ReadShared and ReadClean (``excl`` = 1 from a cluster) behave as above with the plain
SnpShared, set R's exclusive monitor to the line, and carry ``resp_err`` = EXOK on both beats of
CompData, also when the data comes from memory by DMT. After a memory error on one beat of data
read into the node, that beat carries the error and the other OK, and R's monitor is set as usual.

ReadOnce and ReadNoSnp
~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ReadOnce and ReadNoSnp from any requester R
   :header-rows: 1
   :widths: 14 12 22 26 12 14

   * - Request
     - SF
     - Snoops
     - CompData to R
     - SF after
     - SLC after
   * - ReadOnce
     - unique U
     - SnpOnce to U
     - I, from the snoop data, or from home data if U sends none
     - unchanged
     - unchanged
   * - ReadOnce
     - none or shared
     - none
     - I, from the SLC if hit, else memory
     - unchanged
     - RRIP 0 if hit
   * - ReadNoSnp
     - any
     - none
     - I, from the SLC if hit, else memory
     - unchanged
     - RRIP 0 if hit

ReadNoSnp does not look at the SF, so it returns stale data for a line that a cluster holds
dirty. That is the requester's choice.

ReadUnique
~~~~~~~~~~

.. list-table:: ReadUnique from cluster R
   :header-rows: 1
   :widths: 12 10 26 30 22

   * - SF
     - SLC
     - Snoops
     - CompData to R
     - SLC after
   * - none
     - miss
     - none
     - UC from memory
     - unchanged
   * - none
     - hit C
     - none
     - UC from the SLC
     - discard SLC
   * - none
     - hit D
     - none
     - UD from the SLC
     - discard SLC
   * - shared
     - any
     - SnpUnique to others
     - after every answer: UD from snoop data with ``pass_dirty``, UC from clean snoop data,
       else UD from SLC hit D, UC from SLC hit C, UC from memory
     - drop SLC if the data came from a snoop, else discard SLC
   * - unique U
     - any
     - SnpUniqueFwd to U (DCT), else SnpUnique to U
     - forwarded by U, else as in the row above
     - drop SLC if U forwarded or sent data, else discard SLC

The SF entry after ReadUnique is R alone with the unique flag set, and every exclusive monitor on
the line except R's own is cleared. CompData is sent only after every snooped cluster has
answered. The node never gets the data of a forwarded ReadUnique.

Dataless requests
-----------------

.. list-table:: CleanUnique, MakeUnique and Evict from cluster R
   :header-rows: 1
   :widths: 16 22 20 16 14 12

   * - Request and case
     - Snoops
     - Response to R
     - SF after
     - SLC after
     - Monitors
   * - CleanUnique, R not present
     - none
     - Comp I
     - unchanged
     - unchanged
     - unchanged
   * - CleanUnique, exclusive, R's monitor does not hold the line
     - none
     - Comp SC, ``resp_err`` OK
     - unchanged
     - unchanged
     - unchanged
   * - CleanUnique, other cases
     - SnpCleanInvalid to others
     - Comp UC after every answer, EXOK if exclusive
     - R alone, unique
     - drop SLC
     - every monitor on the line cleared
   * - MakeUnique
     - SnpMakeInvalid to others
     - Comp UC after every answer
     - R alone, unique (allocated if missing)
     - discard SLC
     - all but R's cleared
   * - Evict, R present
     - none
     - Comp I
     - R removed, unique cleared if R was unique
     - unchanged
     - unchanged
   * - Evict, R not present
     - none
     - Comp I
     - unchanged
     - unchanged
     - unchanged

Comp I to a CleanUnique tells R that it lost the line to an earlier snoop. R must not write the
line and must ask again with a read. Dirty data returned to SnpCleanInvalid is written to memory.
SnpMakeInvalid never returns data, whatever the cluster held, because the requester will write the
whole line.

Copy-backs
----------

A copy-back takes one pipeline pass in the usual case. Its deciding pass sends CompDBIDResp and
already places the line as if the data will arrive in the state that the request implies: dirty
for WriteBackFull and WriteCleanFull, clean for WriteEvictFull. When the data arrives in that
state it is only written where the deciding pass put it. The data is valid when its ``resp``
state is not I, and dirty when the state is UD or ``pass_dirty`` is set.

.. list-table:: Deciding pass of a full copy-back from cluster R
   :header-rows: 1
   :widths: 18 30 26 26

   * - Request
     - SLC
     - Memory
     - SF after
   * - WriteBackFull
     - hit: the way is kept for the data and the dirty bit set. Miss: a way is allocated for the
       line, dirty, RRIP 2 (see Replacement).
     - with no candidate way the data will be written to memory
     - R removed, unique cleared
   * - WriteEvictFull
     - hit: the way is kept for the data, the line unchanged. Miss: a way is allocated for the
       line, clean, RRIP 2.
     - nothing (with no candidate way the clean data will be dropped)
     - R removed, unique cleared
   * - WriteCleanFull
     - as WriteBackFull
     - as WriteBackFull
     - unchanged (R keeps the line in UC)

The victim of an allocation is evicted at the deciding pass (written to memory if dirty), whatever
the data later brings. When the data arrives:

* valid, with the implied dirtiness: it is written into the kept or allocated way, or to memory
  when the deciding pass found no way. Clean data for a WriteEvictFull that hit a dirty line is
  not written, because the SLC line is as new as the data.
* valid, dirty where clean was implied (WriteEvictFull): the line is placed as for WriteBackFull,
  so a hit or allocated line becomes dirty, and with no way the data goes to memory.
* valid, clean where dirty was implied (WriteBackFull, WriteCleanFull): the data is written into
  the way, and the line's dirty bit takes the value it had before the deciding pass (clear for an
  allocated way). With no way the data is dropped.
* state I, which means that the cluster lost the line to an earlier snoop: the data is dropped,
  an allocated way is invalidated and a hit line's dirty bit takes the value it had before the
  deciding pass. No memory write is made for it. The SF entry is not restored, because R could
  only have lost the line to a snoop that already removed it.

The last three cases take a completing pass. A WriteBackPtl always takes one: its deciding pass
sends CompDBIDResp and removes R from the SF entry, and the completing pass merges the valid bytes
(``be``) into the SLC line on a hit (dirty set, RRIP kept) or, on a miss, writes the data to memory
with its byte enables and allocates nothing. Data in state I changes nothing.

Full copy-backs must carry every byte enable. An update of a line already in the SLC keeps its
RRIP value. A cluster with a copy-back outstanding answers snoops from its current state and keeps
its data until CompDBIDResp arrives, then sends the data with the state it has at that moment.

For example, WriteBackFull of line L from cluster 3 misses in a set whose candidates are all valid.
The deciding pass takes way 6, whose victim V is dirty, writes L's tag there as dirty with RRIP 2,
removes cluster 3 from L's SF entry and queues V's write-back. The data arrives as UD and is
written into way 6. Had it arrived in state I, a completing pass would have invalidated way 6, and
V would still have been written back.

Writes
------

WriteUnique and WriteNoSnp
~~~~~~~~~~~~~~~~~~~~~~~~~~

The deciding pass sends DBIDResp and the snoops, and decides where the write goes: on an SLC hit
the way is kept for it and the line marked dirty, and on a miss a write to memory is queued. Once
every snoop is answered and the data is in, the node places the write without another pass:

1. The old line is the dirty snoop data if a snoop returned any, else the SLC line if hit.
2. The new line is the old line with the written bytes (``be``) replaced. Poison stays per
   64-bit word: a word of the new line is poisoned if the write data's word is poisoned and has
   a byte written, or if it keeps a byte of a poisoned old word. A word whose eight bytes are all
   written therefore takes only the write data's poison bit.
3. If the SLC holds the line, the new line is written into it. Otherwise a full line (a full
   write, or a partial write merged into snoop data) is written to memory, and a partial write
   with no old line goes to memory with its own byte enables, as a partial write.
4. Comp is sent to R once the line is written into the SLC or the memory write is queued.

.. list-table:: WriteUnique and WriteNoSnp from any requester R
   :header-rows: 1
   :widths: 22 30 24 24

   * - Request
     - Snoops
     - SF after
     - Monitors
   * - WriteUniqueFull
     - SnpMakeInvalid to all present
     - invalidated
     - all but R's cleared
   * - WriteUniquePtl
     - SnpCleanInvalid to all present
     - invalidated
     - all but R's cleared
   * - WriteNoSnpFull, WriteNoSnpPtl
     - none
     - unchanged
     - all but R's cleared

A partial write may send WriteDataCancel instead of data. Nothing of it is then written, and a
completing pass sets the SLC line's dirty bit back to its value before the deciding pass. Dirty
snoop data that came back is written into the SLC line on a hit (dirty set) and to memory on a
miss. Comp is sent as usual. A WriteNoSnp to a line that a
cluster holds is the requester's choice, as for ReadNoSnp.

Stashing writes
~~~~~~~~~~~~~~~

WriteUniqueFullStash and WriteUniquePtlStash from an I/O requester R with ``stash_valid`` = 1 and
``stash_nid`` = T, a cluster (0 to 31), offer the written line to T. With ``stash_valid`` = 0 or a
``stash_nid`` of 32 or more they are plain WriteUniqueFull and WriteUniquePtl.

1. The deciding pass sends DBIDResp, SnpMakeInvalid (full) or SnpCleanInvalid (partial) to all
   present clusters, T included, writes the SF entry as T alone with the unique flag set
   (allocating it if needed), and clears every monitor on the line.
2. Once the snoops are answered and the data is in, the node builds the new line in a line
   buffer. The old line for a partial write is the dirty snoop data, else the SLC line, else the
   line read from memory. The SLC line, if any, is left in place until T answers. Because memory
   data cannot merge under write data that is already in, a partial write that needs the memory
   line gets DBIDResp only once that line is in the buffer.
3. The node sends SnpStash to T (``txn_id`` = tracker).
4. T answers SnpResp with ``resp`` state UD to accept or I to decline (see Snoop answers). Any
   other answer (data, SnpRespFwded, or state SC or UC) is dropped as a protocol error (code 2),
   and the node goes on waiting for T's answer.
5. Accept: the node sends CompData UD (``txn_id`` = ``dbid`` = tracker) to T, which answers
   CompAck with ``txn_id`` = tracker. T tells this CompData from that of its own requests by
   ``home_nid`` and ``dbid``, which name the node and tracker of the SnpStash.
   Each beat carries ``resp_err`` OK unless its old line came
   with an error (see Errors). The SLC line, if any, is then discarded.
   Decline: the node keeps the new line (keep dirty). It is written into the SLC line on a hit
   (dirty set, RRIP unchanged), else allocated as a dirty line with RRIP 2, else written to memory.
6. The node sends Comp to R after T's answer, and after a decline once the line is placed.

After a decline the node clears T's presence bit, and the entry is invalidated if that leaves
it empty. Keeping T as the unique holder would be allowed by the superset rule alone, but the
message model found that it lets a CleanUnique from T, queued behind the stash, be granted UC
without data for a line T no longer holds (``dv/tests/cases/murphi_stash_decline_clean_unique.yaml``).
A declined stash never loses data.

A WriteUniquePtlStash whose data is WriteDataCancel is not offered. Dirty snoop data is kept (keep
dirty), T's presence bit is cleared as after a decline, and R gets Comp. If its old-line read
returns NDERR on both beats or is unmapped, R gets Comp NDERR. A WriteUniquePtlStash
whose old line must come from an unmapped address is not offered either (see Errors).

Cache maintenance
-----------------

.. list-table:: CMOs from any requester R
   :header-rows: 1
   :widths: 16 26 30 16 12

   * - Request
     - Snoops
     - SLC
     - SF after
     - Comp
   * - CleanShared
     - SnpCleanShared to the present cluster if the unique flag is set (R included)
     - a dirty line is written to memory and becomes clean
     - unchanged
     - after the memory writes complete
   * - CleanInvalid
     - SnpCleanInvalid to all present
     - drop SLC
     - invalidated
     - after the memory writes complete
   * - MakeInvalid
     - SnpMakeInvalid to all present
     - discard SLC
     - invalidated
     - after every answer

Dirty snoop data returned to a CMO is written to memory. For CleanShared it also replaces the
data of the SLC line if the SLC holds the line, which stays clean, because a copy left by
WriteCleanFull is older than the holder's data
(``dv/tests/cases/murphi_write_clean_clean_shared.yaml``). A CleanInvalid that gets dirty snoop
data discards the SLC line instead of dropping it, for the same reason, so memory sees one write
of the line. "Complete" means that memory has
answered Comp for every write the CMO caused.
CMOs do not change the exclusive monitors.

Atomics
-------

Atomics run at the node on two line buffers, one for the old line and one for the operand. A legal
atomic takes both together before its deciding pass, and never holds one while it waits for the
other. If that pass replays, it gives both back and takes them again together (see Locks). The
deciding pass sends DBIDResp and SnpUnique to all present clusters, invalidates the SF entry and
clears every monitor on the line except R's. Once every snoop is answered and the operand data is
in, the node takes the old line from the dirty or clean snoop data, else from the SLC, else
from memory (a read to the node). It computes the new line, which is then written into the SLC line
if hit (dirty set, RRIP unchanged), else allocated as a dirty line, else written to memory.
AtomicStore gets Comp. The others get CompData with the whole old line (both beats, every byte
enable set, state I, ``resp_err`` OK) and send CompAck. The response is sent once the new line is
in the SLC or its memory write is queued, so an unmapped address shows as NDERR in it (see Errors).

.. list-table:: Atomic operands
   :header-rows: 1
   :widths: 18 16 66

   * - Request
     - ``size``
     - Operation on the *n* = 2^size bytes at ``addr`` (aligned to *n*)
   * - AtomicStore, AtomicLoad
     - 0 to 3
     - ``atomic_op`` with operand *d* from the write data at the same bytes
   * - AtomicSwap
     - 0 to 3
     - the bytes are replaced by the write data at the same bytes
   * - AtomicCompare
     - 1 to 5
     - *n* is the compare and swap data together. With *h* = *n*/2 and ``addr`` aligned to
       *h*, the *h* bytes at ``addr`` are compared with the write data at the same bytes, and if
       equal they are replaced by the write data in the other half of the *n*-aligned window
       that holds ``addr``.

For example, a 16-byte compare-and-swap (``size`` = 5, *h* = 16) at ``addr`` = 0x1030 compares
bytes 0x30 to 0x3F of the line with the write data at bytes 0x30 to 0x3F, and the swap value is
the write data at bytes 0x20 to 0x2F. Values are little-endian. The write data beats carry every
operand byte at its own line offset and the byte enables of those bytes. A size or alignment
outside the table, or an ``atomic_op`` of 8 or more, is a protocol error (code 6). The node still
sends DBIDResp and takes the data, but it sends no snoop and changes no SF entry, SLC line, memory
line or monitor. AtomicStore gets Comp and the others get CompData with zero data, each with
``resp_err`` NDERR.

The memory read for the old line may be sent before the operand data arrives, once the deciding
pass has found an SLC miss. Its data is then used only if no snoop returns data.

Poison follows the words. The new line keeps the old line's poison bits and also poisons every
64-bit word that holds an operand byte whose write data word was poisoned. The data bytes of a
poisoned word are not defined. CompData carries the old line with its poison bits, and a
double-bit error found in the SLC on the way sets ``resp_err`` DERR on its beat as for a read.
When the memory read of the old line returns DERR or NDERR, the atomic is not performed and
nothing is written. CompData then carries the memory data and ``resp_err`` of each beat (zero
data on an NDERR beat, and the memory data with ``resp_err`` OK on a beat without error). Comp of
an AtomicStore carries NDERR when both beats had NDERR, and DERR when any other beat had an
error. The memory-error record is made as for any read.

Exclusive monitors
------------------

Each cluster has one exclusive monitor that holds at most one line. An exclusive ReadShared or
ReadClean sets R's monitor to the line and replaces what it held. An exclusive CleanUnique passes
only when R is present and its monitor holds the line. The tables above say which requests clear
monitors. The ``excl`` bit of any other opcode, and of any request from an I/O requester, is
ignored (``resp_err`` OK, no monitor). After reset every monitor is empty.

A ReadShared from a cluster that is granted UC clears every monitor on the line except R's,
because R can then write the line without asking the node again. Without this, a cluster that
lost the line to a back-invalidation or an Evict during its exclusive sequence would keep its
monitor while another cluster read the line as UC and wrote it, and its exclusive CleanUnique
would still pass (``dv/tests/cases/murphi_unique_grant_monitor.yaml``). Other reads without
``excl``, Evict, the copy-backs, CMOs, back-invalidations, illegal atomics and a CleanUnique that
does not pass leave every monitor as it was. A monitor is read and changed at the
deciding pass of each request, so requests to one line see the monitors in the order of the hazard
chain. As a result an exclusive CleanUnique passes only if no other requester has written the line
since R's exclusive read. The requester's own writes (its stores while unique, its ReadUnique,
MakeUnique, WriteUnique, WriteNoSnp or atomic) keep R's own monitor, so R's next exclusive
CleanUnique can still pass. The message model checks this property.

For example, clusters 1 and 2 both hold line A in SC after exclusive ReadClean. An I/O requester's
AtomicStore to A clears both monitors and snoops both clusters out. After plain ReadClean both are
SC again, and both exclusive CleanUniques get Comp SC with ``resp_err`` OK. Had cluster 1 sent the
AtomicStore itself, its own CleanUnique would pass with EXOK and cluster 2's would not.

Back-invalidation
-----------------

A request that needs a new SF entry in a full set takes a victim entry (see Replacement). The
victim's tag, presence vector and unique flag move to a back-invalidation, which takes any free
tracker (reserved ones included) ahead of any PCrdGrant, and the new entry takes the way in the
same pass. If no tracker is free the pass replays. The back-invalidation sends SnpCleanInvalid to
every cluster present in the victim entry. Returned dirty data is written into the SLC line if the
SLC holds the victim line (dirty set, RRIP kept), and to memory otherwise. Clean data is dropped.
A request for the victim line that arrives meanwhile waits behind it. Dirty data bound for
memory waits until memory has answered Comp for an earlier write of the line (the write-back of
the SLC copy as a victim, for example), so that memory keeps the cluster's data. An error Comp
(NDERR or DERR) ends the wait as a normal one does.

The SLC update matters after WriteCleanFull, which leaves an SLC copy beside a unique holder. If
the holder then writes the line and the back-invalidation sent its data to memory only, the older
SLC copy would serve the next read (``dv/tests/cases/murphi_write_clean_back_invalidation.yaml``).

Arrays and replacement
----------------------

Both arrays index their sets with a hash of the line address, and the tag keeps every line bit
above the index, so the line of an entry is rebuilt from its set and tag. The hashes are the XOR of
consecutive index-wide chunks of the line address, starting at bit 0 (``shn_slc_set`` and
``shn_sf_set`` in the package).

.. list-table:: Set index and tag
   :header-rows: 1
   :widths: 20 44 36

   * - Array
     - Set index
     - Tag
   * - SLC, 2,048 sets
     - PA[16:6] ^ PA[27:17] ^ PA[38:28] ^ {2'b0, PA[47:39]}
     - PA[47:17], 31 bits
   * - SF, 4,096 sets
     - PA[17:6] ^ PA[29:18] ^ PA[41:30] ^ {6'b0, PA[47:42]}
     - PA[47:18], 30 bits
   * - SLC, reduced (64 sets)
     - XOR of 6-bit chunks of PA[47:6]
     - PA[47:12]
   * - SF, reduced (128 sets)
     - XOR of 7-bit chunks of PA[47:6]
     - PA[47:13]

For example, line address 0x0000_0000_1234 (PA 0x48D00) has SLC set 0x234 ^ 0x002 = 0x236 and SF
set 0x234 ^ 0x001 = 0x235. The reduced sizes are built with ``SHN_SMALL_ARRAYS`` for the layout
run and keep every other rule.

**SLC replacement.** Each entry has a 2-bit RRIP value. An allocated line starts at 2, and a read
whose deciding pass serves it from the SLC sets its line to 0. Other updates of a line in place
keep the value. To allocate, the node first forms the candidate ways:

1. ways whose bit is set in the way mask of the request's partition,
2. in a way group that is on and not closing,
3. not locked by another tracker,
4. and, if the partition's occupancy has reached its capacity limit, only ways that hold a valid
   line of the same partition.

The lowest-numbered invalid candidate is taken if there is one. Otherwise every valid candidate is
aged by the same amount until the oldest reaches 3, the aged values are written back, and the
lowest-numbered candidate at 3 is the victim. With no candidate the line is not allocated, and
its data goes to memory if dirty. A valid victim is evicted: written to memory if dirty, and its
partition's occupancy falls by one. For example, candidates with RRIP values {1, 2, 0, 2} in ways
4 to 7 age by one to {2, 3, 1, 3}, and way 5 is the victim.

**SF replacement.** A request that needs a new entry takes the lowest-numbered invalid way of its
set, also when a tracker still locks that way (a CleanInvalid that invalidated the entry and waits
for memory, for example). Locks matter only in a full set. There the victim is the lowest-numbered
way that no tracker locks and whose NRU bit is clear, or the lowest-numbered unlocked way if every
unlocked way has its NRU bit set. If every way of a full set is locked, the pass replays. A
deciding pass that finds the line in the SF, or allocates an entry for it, sets the entry's NRU
bit unless it invalidates the entry. When that leaves every valid entry of the set with the bit
set, every other entry's bit is cleared. A new entry starts with the bit set, and an invalid
entry has it clear.

**Locks.** A tracker locks the SLC and SF ways that its passes use or allocate, and it holds every
lock until it retires. A completing pass keeps the locks of the deciding pass and adds the way that
it writes or allocates. That way needs the lock as much as a deciding pass's way does, because the
data array writes the line after the pass, and no victim choice, scrub step or flush may act on the
way before the tracker is done with it. A pass that drops its SLC line unread (MakeUnique,
MakeInvalid) does not lock that way, while one that drops it after reading or snooping keeps the
way locked even though the way is now invalid. In the table, the hit way is the way in which the
pass finds its line, and the SF entry is the way of the line's entry, found or allocated.

These requests take one completing pass each, which ``EVT_PIPE_COMPLETE`` counts:

* ReadShared and ReadClean from a cluster that find a unique holder, and an instruction fill whose
  memory data came back without an error,
* ReadUnique that snoops while the SLC line is dirty, and ReadUnique whose snoop returns dirty data,
* CleanUnique granted UC while the SLC line is dirty, whether or not it snoops, and CleanUnique
  whose snoop returns dirty data,
* a full copy-back in the last three cases of Copy-backs, and every WriteBackPtl,
* every stashing write, and every partial write answered with WriteDataCancel,
* CleanInvalid with present clusters and a dirty SLC line, and CleanShared or CleanInvalid that
  gets dirty snoop data,
* every legal atomic, except one whose memory read of the old line returns an error or is
  unmapped.

Other requests take none. A back-invalidation that gets dirty data takes one pass, which counts
as a completing pass, and one without dirty data takes no pass.

.. list-table:: Ways locked by each pass
   :header-rows: 1
   :widths: 22 22 14 10 10 22

   * - Pass
     - SLC way locked
     - SF way locked
     - From
     - Until
     - Notes
   * - ReadShared, ReadClean, deciding
     - hit way
     - SF entry
     - deciding pass
     - retirement
     - Also with ``excl``. A miss locks no SLC way, also for an instruction read that fills.
   * - ReadShared, ReadClean, completing
     - adds the way that takes dirty snoop data or an instruction fill
     - as deciding
     - completing pass
     - retirement
     - On a miss the way is newly allocated. An instruction fill chooses its way only here.
   * - ReadOnce, deciding
     - hit way
     - SF entry if found
     - deciding pass
     - retirement
     - Also for reads from an I/O requester that are served as ReadOnce. No completing pass.
   * - ReadNoSnp, deciding
     - hit way
     - none
     - deciding pass
     - retirement
     - The SF is not read.
   * - ReadUnique, deciding
     - hit way
     - SF entry
     - deciding pass
     - retirement
     - Also when the line is discarded in this pass.
   * - CleanUnique granted UC, deciding
     - hit way
     - SF entry
     - deciding pass
     - retirement
     - Also with ``excl``, and also when the line is discarded in this pass.
   * - CleanUnique answered Comp I or Comp SC
     - none
     - SF entry if found
     - deciding pass
     - retirement
     - The SLC line is left alone.
   * - MakeUnique
     - none
     - SF entry
     - deciding pass
     - retirement
     - The SLC line is discarded unread.
   * - Evict
     - none
     - SF entry if found
     - deciding pass
     - retirement
     -
   * - WriteBackFull, WriteCleanFull, WriteEvictFull, deciding
     - hit way, or the allocated way
     - SF entry if found
     - deciding pass
     - retirement
     - The SF way is locked also when R is not present and when the entry is unchanged
       (WriteCleanFull). With no candidate way no SLC way is locked.
   * - WriteBackPtl, deciding
     - hit way
     - SF entry if found
     - deciding pass
     - retirement
     - The way stays locked for the merge, so a flush cannot write the line back between the
       two passes.
   * - WriteBackPtl, completing
     - as deciding
     - as deciding
     - deciding pass
     - retirement
     - The merged bytes go into the locked way. A miss, or data in state I, locks no SLC way.
   * - WriteUnique, WriteNoSnp, deciding
     - hit way
     - SF entry if found, for WriteUnique only
     - deciding pass
     - retirement
     - Full and partial forms alike.
   * - Stashing write, deciding
     - hit way
     - SF entry
     - deciding pass
     - retirement
     - The entry names T alone from this pass.
   * - Stashing write, completing
     - adds the allocated way when a decline keeps a line that missed
     - as deciding
     - completing pass
     - retirement
     - The SF way stays locked after the decline has cleared T's presence bit.
   * - CleanShared, CleanInvalid, deciding
     - hit way
     - SF entry if found
     - deciding pass
     - retirement
     - Also when CleanInvalid discards the line in this pass.
   * - MakeInvalid
     - none
     - SF entry if found
     - deciding pass
     - retirement
     - The SLC line is discarded unread.
   * - Atomic, deciding
     - hit way
     - SF entry if found
     - deciding pass
     - retirement
     - An atomic with an illegal size, alignment or operation locks no way.
   * - Atomic, completing
     - adds the allocated way when the result misses
     - as deciding
     - completing pass
     - retirement
     -
   * - Completing pass of ReadUnique, CleanUnique, a full copy-back, WriteUnique, WriteNoSnp,
       CleanShared or CleanInvalid
     - as deciding
     - as deciding
     - deciding pass
     - retirement
     - The pass writes, drops or restores the line only in a way that is locked already.
   * - Back-invalidation, completing
     - hit way that takes dirty data
     - none
     - completing pass
     - retirement
     - There is no deciding pass. The victim entry's way holds the new entry, which the tracker
       that took it locks.
   * - Flush tracker's pass
     - the dirty way that it writes back
     - none
     - its pass
     - retirement
     -
   * - Flush pass, scrub pass
     - none
     - none
     -
     -
     - They hold no tracker. They skip locked ways, and a locked way of the group leaves a flushed
       set unfinished.
   * - Any pass that replays
     - none added
     - none added
     -
     -
     - The tracker keeps the locks it already holds.

A pass compares locks when it enters the pipeline, three cycles before its result is taken, so a
tracker that retires in those three cycles still locks its ways for that pass. A pass waits to
enter while an older pass of the same SLC set is in the pipeline, and a tracker's pass also waits
behind an older tracker pass of the same SF set. A lock is therefore in place for every later pass
of that set, where the set is each array's own. A locked way is never an SLC victim, never the
victim of a full SF set, never scrubbed and never flushed.

An SLC or SF victim whose line is the line of a live tracker that was allocated before the request
or has had its deciding pass is not taken either. A deciding pass then replays. A completing pass
does not replay on an SLC victim held in this way. It allocates nothing, as if no way were a
candidate, so an instruction fill is not allocated, and dirty data that the node keeps (the snoop
data of a read, the line of a declined stash, the result of an atomic) goes to memory. A
completing pass never needs an SF victim. A back-invalidation and a flush tracker count as having
had their deciding pass from their allocation. A pass compares its victim lines one cycle before
its result is taken, so a tracker that retires in that cycle still holds its line for that pass,
while one that retired earlier does not. A victim whose
line belongs only to younger trackers without their deciding pass is taken. For an SLC victim
their passes then miss the SLC. For an SF victim the back-invalidation goes first: it is placed
ahead of those trackers, which keep their order behind it and act only once it has retired, so
their deciding passes miss the SF. A pass of theirs that was already on its way to the pipeline is
replayed. A request that is still in the REQ buffer holds no tracker, so its line can be taken, and
the request then waits behind the back-invalidation. A request that arrived before the deciding
one, and was not retried, already holds a tracker.

This keeps the node moving. A tracker that has had its deciding pass waits only for messages, the
data array, the write-back queue and line buffers, and never for another tracker's line, because its
completing pass takes no held victim. A tracker holds line buffers only from the grant before its
deciding pass, while that pass waits to be issued (for a bounded number of issues, see Ordering) and
runs, and after the pass has decided. A deciding pass that replays, for whatever reason, gives every
buffer of its tracker back (they are empty, because data comes only after the deciding pass), and
the tracker takes them again before it asks for its next pass. A completing pass keeps its buffers
when it replays. A snoop or memory read that brings data to the node is sent only once its buffer is
held. So no tracker holds a buffer while it waits for another tracker, every buffer is freed within
a bounded time unless a requester, a cluster or memory withholds an answer, and a tracker that waits
for a buffer, before or after its deciding pass, gets one in its turn (see Ordering). A tracker that
has had its deciding pass therefore retires, and it frees its ways, its line and its line buffers.
The oldest live tracker can replay on ways and lines held by such trackers and on resources that
they hold (line buffers, write-back queue entries, free trackers for a back-invalidation), and each
of these is freed as they retire.

For example, an AtomicStore to line X waits for its pair of buffers while 31 WriteBackFull
requests to other lines of X's SLC set hold a buffer each, and X is the victim that each of their
deciding passes chooses. Each of those passes replays because X is the line of the older atomic,
and gives its buffer back. The atomic reserves the pool on its turn, gets its pair once two
buffers are free and goes on, while the write-backs take buffers again and replay until it has
retired. Likewise an AtomicStore waiting for its buffers while 32 instruction fills hold every
buffer gets them once the fills complete, also when each fill's victim is the line that the
atomic's tracker holds, because those fills then allocate nothing.

Locks depend on timing, so a model predicts the victim by applying the rules above with some
subset of the ways that other live trackers may lock left out, and accepts the node's choice if one
such subset gives it. A way that a completing pass locks may be locked from the time the inputs of
that pass are in (write data, snoop answers or memory data) until the tracker retires. The node
gives no bound on the time from a tracker's last message or completing pass to its retirement,
because the data-array and write-back queue steps in between wait on other traffic. A model that
sees only the ports must therefore take every lock of a tracker as possible until it sees the
tracker retire. The testbench sees retirement through its pass monitor (*Serchio-HNF design*,
Testbench), and without it the victim check accepts more than the node can do. Apart from
the order of passes below, replays change only the timing.

**Order of passes.** The ports do not show in which order the deciding passes of requests for
different lines run while the requests are in the node together, and a replay can change that
order. In one SF set the order decides which way each new entry takes and which NRU bits are set,
so where an entry sits in its set is free as seen from the ports. A model therefore compares each
set's entries by tag, presence vector and unique flag, in any way. It takes an NRU bit as open
where the request that last set it was in the node together with the request that last cleared
the set's bits, or with the deciding request. It accepts a victim that is not surely locked and
whose bit may be clear, or any such victim when every unlocked entry's bit may be set. For
example, two ReadShared requests for new lines A and B of a set with free ways 3 and 5 can leave
A in way 3 and B in way 5, or the other way round, whatever the order in which they arrived.

Partitions
----------

Each of the 64 partitions has a way mask (16 bits), a capacity limit in lines, a memory bandwidth
limit and an occupancy count. The occupancy counts the valid SLC lines that carry the partition's
ID. It rises by one for each allocation and falls by one for each eviction or invalidation of
such a line. The bandwidth limit is the number of memory requests the partition may send in each
window of ``BW_WINDOW`` cycles. The window counts the partition unit's clock cycles, so it pauses
while that clock is gated and a stopped node does not close it. A partition over its limit yields
to the others at the memory request arbiter, which changes only timing. A limit of 0 means no limit. After reset every entry
has way mask 0xFFFF, capacity limit equal to the number of SLC lines (32,768, or 1,024 at the
reduced size), bandwidth limit 0 and occupancy 0.

Memory port
-----------

The memory map has eight regions (``MMAP_*`` registers). A region matches when it is valid and
``BASE`` <= PA[47:12] <= ``LIMIT``, so regions are whole 4 KiB pages and ``LIMIT`` is the last
page of the region. The lowest-numbered matching region is used. In that region the memory node is

  node = (``FIRST_NODE`` + ((PA >> (8 + ``GRANULE``)) mod 2^``NODE_CNT``)) mod 8

so consecutive granules of 2^(8 + ``GRANULE``) bytes (256 B to 4 KiB) go round the
2^``NODE_CNT`` nodes (1, 2, 4 or 8). An address that matches no region is unmapped (see Errors).
After reset region 0 maps every address to memory node 0, with ``MMAP_BASE_LO`` and
``MMAP_BASE_HI`` 0, ``MMAP_LIMIT_LO`` 0xFFFFF000, ``MMAP_LIMIT_HI`` 0xFFFF and ``MMAP_CTRL`` 0x1.
Every register of regions 1 to 7 resets to 0.

.. list-table:: Requests the node sends on ``mem_req``
   :header-rows: 1
   :widths: 20 20 60

   * - Purpose
     - Opcode
     - Memory node's answer
   * - Read by DMT, grant I
     - ReadNoSnp
     - CompData to ``return_nid``, ``resp`` = I
   * - Read by DMT, grant SC
     - ReadClean
     - CompData to ``return_nid``, ``resp`` = SC
   * - Read by DMT, grant UC
     - ReadUnique
     - CompData to ``return_nid``, ``resp`` = UC
   * - Read to the node
     - ReadNoSnp
     - CompData to the node, ``resp`` = I
   * - Full line write
     - WriteNoSnpFull
     - Comp once the line is written
   * - Partial write
     - WriteNoSnpPtl
     - Comp once the enabled bytes are written

Every memory request has ``addr`` = the line address with PA[5:0] = 0 and ``size`` = 6. A read
carries its request's ``qos`` and ``part_id``. A write carries the ``qos`` of the tracker whose pass
queued it (the evicting request for a victim, 15 for a back-invalidation or a flush tracker). A
write of a victim carries the ``part_id`` of the victim's SLC entry, any other write queued by a
pass that finds its line in the SLC carries the ``part_id`` of that entry, and a write that misses
the SLC carries its request's ``part_id`` (0 for a back-invalidation). Reads also carry
``return_nid`` and ``return_txn_id`` (see Identifiers), every other field is 0, and memory nodes
never answer RetryAck. A DMT read for an exclusive request has ``excl`` = 1, and the memory node
then answers with ``resp_err`` = EXOK. Memory read data carries its poison bits, and a memory node
reports an error in ``resp_err`` (DERR on a beat, NDERR for the whole access). A memory node may
send ReadReceipt, which the node ignores. The memory node returns CompData beats with every byte
enable set.

Every write to memory goes through the write-back queue (16 entries): SLC victims, flushes,
back-invalidation data, dirty snoop data without a way, and writes that miss the SLC. The entry
is taken by the deciding or completing pass that decides the write, before the data has left the
data array or line buffer, and it is freed when memory answers Comp, with any ``resp_err``. Write
data beats follow their request on ``mem_dat_out`` with ``txn_id`` = 64 + entry. Both beats of a
WriteNoSnpFull have every byte enable set, and the beats of a WriteNoSnpPtl carry the byte enables
of the written bytes.

The last free entry is kept for back-invalidation data. Any other pass that needs an entry replays
while one entry or none is free. A back-invalidation replays when none is free, or when one is free
while any back-invalidation waits and the turn is not its own (see Ordering). A back-invalidation that has
waited for an earlier write of its line would otherwise lose each freed entry to passes that are
already in the pipeline. A back-invalidation that replays for want of an entry is not issued again
until the queue frees an entry or the turn passes to it, so waiting back-invalidations leave the
pipeline to other trackers while memory holds write credit back.

Ordering
--------

Requests for one line are served one at a time in the order in which the node takes them from the
REQ buffer. A retried request takes its place when it is sent again. Requests for different lines
may complete in any order. A requester may have several requests outstanding, but at most one per
line. The table gives the outcome wherever requests can meet on a line or a shared resource.

.. list-table:: Where requests meet
   :header-rows: 1
   :widths: 26 74

   * - Meeting point
     - Outcome
   * - One line
     - Strict arrival order. A request acts only after every earlier request for the line has
       retired, so it sees their final SF, SLC and memory state.
   * - Back-invalidation and a request for the victim line
     - The back-invalidation goes first. The request then misses the SF.
   * - Tracker pool
     - A freed tracker goes to a back-invalidation or flush tracker that the pipeline asks for,
       then a PCrdGrant, then a new request. Which free tracker is taken is free.
   * - Retry and credit grant
     - As in Retry and protocol credits. A new request that meets waiters and no free tracker
       gets RetryAck even if it has a higher QoS than the waiters.
   * - Pipeline passes
     - Completing passes are issued first, oldest tracker first, then passes of flush trackers
       in the same way, then replays and first passes together. These take turns: the oldest
       tracker that asks, then the next one in a round robin over tracker numbers, and so on.
       So the oldest tracker's pass goes within two issues, and every other pass that asks
       within two issues for each tracker that asks. For example, if tracker 4 arrived before
       trackers 7 and 14 and their passes replay on its line as their SF victim, the first pass
       of tracker 4 goes ahead of their second replays at the latest. If trackers 7 and 14
       replay on the line of an older tracker that waits for a line buffer, which tracker 20
       holds until its first pass, that pass still goes within two issues of each of them.
   * - Line buffers (32)
     - A tracker that needs a buffer when none is free waits, and waiting trackers get buffers
       round robin. An atomic whose turn comes while fewer than two buffers are free keeps its
       turn, and no other tracker gets a buffer until it has both or a back-invalidation displaces
       it. A tracker whose deciding pass replays gives its buffers back at once and then waits for
       them again like any other (see Locks).
   * - Write-back queue
     - A request whose line has an entry waits until memory has answered Comp for it, so no read
       or later write overtakes a write-back. A pass, a flush pass included, takes an entry only
       when a line buffer for the data is already allocated, and one that finds the queue full
       replays. The queue drains on its own.
   * - Last free write-back queue entry
     - A back-invalidation whose completing pass finds no entry it may take sleeps and waits for
       a turn. While any back-invalidation waits, the last free entry goes only to the one whose
       turn it is. A back-invalidation that starts to wait while none waits holds the turn at once.
       The turn passes to the waiting tracker with the next higher number after the
       holder, wrapping round to the lowest. It ends in the cycle after the holder takes an entry,
       in turn or, while two or more entries are free, out of turn. At most 63 turns therefore
       come before a waiting back-invalidation's own.

       Every freed entry wakes every waiting back-invalidation, and the start of a turn wakes its
       holder. Once the memory side returns write credit, each turn ends within 80 cycles in which
       the queue has a free entry, and every waiting back-invalidation takes an entry within
       5,120 such cycles. Cycles in which every entry is taken are not counted, because only a
       Comp from memory can end them. The 80 cycles allow one issue cycle for each of the other
       63 trackers that the same release woke, which go first when they are older, and 16 cycles
       for the wake and the pipeline. For example, if memory answers one write while trackers 5,
       40 and 12 wait and the turn last went to tracker 20, the freed entry goes to tracker 40
       within 80 cycles, and the next two go to trackers 5 and 12 in that order. Passes of other
       trackers, such as reads of other memory nodes, are not held up by the waiting
       back-invalidations, because a sleeping tracker does not ask for a pass. Passes of other
       kinds that replay for want of an entry still ask again at once and are issued first when
       they are older. The bound assumes that they leave the holder's pass an issue slot.
   * - Data-array RAMs
     - Each RAM serves its own commands in pass order, and a hit to an idle RAM does not wait
       for a busy one. CompData of two transactions may therefore leave in either order, also
       for two hits.

       Each RAM counts the cycles in which a hit of it waits. A hit that does not start in the
       cycle in which the data array takes it waits from the next cycle. When a hit of the RAM
       starts in cycle s, the hits of the RAM still waiting are counted again from cycle s + 2.
       From the second cycle after the 32nd counted cycle until a hit of the RAM starts, that
       cycle included, the RAM is held in every cycle in which the hit path has room for a
       line. This is from cycle a + 34 for a hit taken in cycle a, and from cycle s + 35 after a
       start in cycle s. A held RAM starts no fill write and no line read. While any RAM is
       held, only hits of held RAMs start, and of these the oldest whose RAM is free goes first.
       A hit of a RAM that is not held therefore waits even when it is older.

       The hit path has room for a line when its output buffer (6 beats) and its fix-up queue
       (4 beats) can each take two more beats, counting in each the beats read from a RAM that
       have not reached it yet. A hit or a line read starts in the cycle before its RAM receives
       the read of beat 0, and a fill write in the cycle before its first line-buffer read. For
       example, a hit taken in cycle 100 behind a stream of fills holds its RAM from cycle 134
       while the hit path has room. If it starts in cycle 138 and a second hit of the RAM starts
       in cycle 140, a third hit that waited behind both holds the RAM from cycle 175.
   * - Data-array ways
     - A hit and a fill never use one way at once, because the fill's way is locked and a locked
       way is never a victim. Scrub and flush skip locked ways.
   * - SLC and SF victims
     - Never a locked way, and never the line of a live tracker, except a victim whose line only
       younger trackers without their deciding pass hold (see Locks). An SF victim's
       back-invalidation then goes ahead of those trackers.
   * - Way-group power-down
     - No fill is allocated in a group from the cycle ``OFF_REQ`` is set. A pass whose victim
       is in a group that closed after the victim was chosen replays. An instruction fill that
       waits on memory when the group closes therefore lands in a group that is ON, or in no
       way. A copy-back or write whose deciding pass allocated a way before the group closed
       finishes before the flush reaches its set, and the flush writes it back if dirty. Hits on
       lines of a closing group proceed.
   * - Copy-back and snoop on one line
     - The snoop is answered from the cluster's state at that time, the copy-back data then
       carries state I and changes nothing.
   * - APB write to a live table
     - A register takes its new value at the end of the access cycle and units use it from the
       next cycle. A request keeps what its deciding pass decided (DMT, DCT, whether an
       instruction read fills, victim), and an instruction fill's completing pass chooses its
       way with the tables of its own cycle. A way mask or capacity change affects later
       victim choices only and moves no line. A memory-map region must not be changed while
       requests to it are in flight, and if it is, each such request uses the old or the new
       region. A partition write and an occupancy change in one cycle both take effect.
   * - Responses of one transaction
     - DBIDResp comes before Comp. The two beats of CompData may come in either order. There is
       no order between the node's RSP, SNP and DAT channels, or between a CompData sent by
       a memory node or cluster and later flits from the node.
   * - Error record or status clear and a new report in one cycle
     - The report wins: the record is captured, and the status bit stays set.
   * - Counter write and an event in one cycle
     - The write wins, and the event is not counted. Likewise a write to ``ERR_COUNT`` in the
       cycle in which a report reaches the record clears it, and that report is not counted.

Errors
------

**SLC data errors.** Every 64-bit word in the data array has SECDED check bits and a poison bit.
A single-bit error is corrected before the data is used, the corrected word is written back, and
a corrected-error record is made. A double-bit error sets the word's poison bit in the outgoing
data and in the array, sets ``resp_err`` = DERR on that beat of a CompData, and makes an
uncorrected-error record. The record address is the byte address of the lowest failing word
(line address, beat and word), and the info field holds that word's syndrome. A scrub step puts
{set, way, beat, word, 3'b000} in the address field instead of the line address. A poisoned word
stays poisoned wherever it goes (SLC, memory, requester) until it is overwritten, and a later
read of it carries the poison bit with ``resp_err`` OK.

**Unmapped addresses.** The memory map is consulted only when memory must be read or written.
A read whose data must come from memory gets CompData with zero data and ``resp_err`` = NDERR on
both beats and still expects CompAck. A write, atomic or CMO whose own memory access is unmapped
changes nothing in memory and gets ``resp_err`` = NDERR in its Comp or CompData. A write-back of a
victim or of back-invalidation data to an unmapped address is dropped, and the request whose SLC
fill evicted the victim gets the response it would get with the victim mapped. For example, an
AtomicLoad to a mapped line that evicts a dirty unmapped line still gets CompData with its old
line and ``resp_err`` OK. Each case makes an unmapped-address record with the line address, and
info bits [5:0] hold the tracker index, which a model need not predict.

A WriteUniquePtlStash that misses in the SLC and gets no dirty snoop data reads its old line from
memory, as in Stashing writes. If that line is unmapped, the read makes the only record. The write
data is not merged and the line is not offered, so nothing is written anywhere. T's presence bit is
cleared as after a decline, and R gets Comp with NDERR. For example, a WriteUniquePtlStash to an
unmapped line that no cluster and no SLC way holds gives one record and Comp NDERR, and T sees no
SnpStash.

**Memory errors.** The memory side makes memory-error records. Info bits [7:6] give the case and
bits [5:0] an index:

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - [7:6]
     - Case
     - Address, info [5:0]
   * - 0
     - CompData to the node with ``resp_err`` DERR or NDERR
     - line address, tracker index
   * - 1
     - Comp for a write with ``resp_err`` DERR or NDERR
     - line address, write-back queue entry
   * - 2
     - memory RSP flit that no outstanding memory request expects
     - 0, ``txn_id[5:0]``
   * - 3
     - memory DAT flit that no outstanding read expects
     - 0, ``txn_id[5:0]``

Read data that memory returns to the node with an error goes to the requester beat by beat, as
for an atomic's old line. Each beat of the CompData carries its own ``resp_err``. A beat without
an error carries the memory data with OK, a DERR beat carries the memory data and its poison bits,
and an NDERR beat carries zero data. For example, a read answered OK on beat 0 and NDERR on beat 1
gets the memory data with OK on beat 0 and zero data with NDERR on beat 1. Such a line is not
filled into the SLC. An allocating instruction read chooses its way only once good data is in, so
after an error it leaves the set as it was, with no victim taken, and the next read of the line
goes to memory again. One memory-error record (case 0) is made for the read. The node does not see
DMT data, so errors in it are the requester's. A partial stash whose old line comes back NDERR on
both beats is not offered and gets Comp NDERR, as for an unmapped line.

A partial stash whose memory line comes back with an error on one beat only is offered, and R
gets Comp OK, because the written bytes still reach T. If the beat whose memory data came with an
error holds written bytes, but not every byte of it is written, it goes to T with ``resp_err``
DERR. Its unwritten bytes carry the memory data and its poison after a DERR answer, and zero
bytes in poisoned words after an NDERR answer. A beat whose every byte is written goes with OK,
and a beat without written bytes goes to T as memory answered it. For example, byte enables on
bytes 0 to 15 and 32 to 47 with memory answering OK on beat 0 and NDERR on beat 1 give T the
merged beat 0 with OK, and beat 1 with DERR, the written bytes 32 to 47, and bytes 48 to 63 zero in
poisoned words 6 and 7.

When T declines such a stash, the kept line holds what T would have got, except that a beat
without written bytes that memory answered NDERR is held as zero data in poisoned words. The
missing data is therefore never placed in the SLC or written to memory as good data. For example,
byte enables on bytes 0 to 15 only, with the same memory answers and a decline, leave beat 1 of the
kept line zero in poisoned words 4 to 7, and a later ReadOnce gets that beat with all four poison
bits set and ``resp_err`` OK.

A CleanShared or CleanInvalid waits for memory's Comp of each write it causes, and its own Comp
carries DERR if any of those Comps carried DERR, else NDERR if any carried NDERR. Other writes get
their Comp before memory answers, so a write error on them is a record only. The unexpected memory
flits of cases 2 and 3 are dropped.

**Protocol errors.** The node drops what it did not expect and makes a protocol-error record with
the code below in info bits [3:0]. A dropped request gets no answer, so its requester must not
wait for one, and the request's REQ buffer entry is freed as usual.

.. list-table:: Protocol error codes
   :header-rows: 1
   :widths: 8 42 50

   * - Code
     - Case
     - Action
   * - 1
     - Illegal request opcode
     - Dropped without an answer, no other change
   * - 2
     - Response or data that the tracker does not expect
     - Dropped
   * - 3
     - Mesh response or data for no live tracker
     - Dropped
   * - 4
     - CleanUnique, MakeUnique, Evict or a copy-back from an I/O requester
     - Dropped without an answer, no other change
   * - 5
     - Flit without a credit, or while link-up is low
     - Dropped
   * - 6
     - Atomic with an illegal size, alignment or operation
     - As in Atomics

**Link drops.** A fall of a side with work outstanding (see Links) makes a link-drop record. Each
fall of a side makes its own report, so the two sides falling in the same cycle make two reports,
the memory side's first. Info bits [4:0] name the side's channels whose link-up was low in the
cycle of the fall, and bits [7:5] say what was outstanding. Address bits [7:0] of a memory side
report hold one bit per memory node with a read or write outstanding. Every other address bit is
0, and so is the whole address of a mesh side report.

.. list-table:: Link-drop info
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Name
     - Set when
   * - 0
     - ``RSP_OUT``
     - a mesh side report, and ``rsp_out`` was low in the cycle of the fall
   * - 1
     - ``SNP_OUT``
     - a mesh side report, and ``snp_out`` was low then
   * - 2
     - ``DAT_OUT``
     - a mesh side report, and ``dat_out`` was low then
   * - 3
     - ``MEM_REQ``
     - a memory side report, and ``mem_req`` was low then
   * - 4
     - ``MEM_DAT_OUT``
     - a memory side report, and ``mem_dat_out`` was low then
   * - 5
     - ``READ``
     - a memory side report, and a read (DMT reads included) was outstanding
   * - 6
     - ``WRITE``
     - a memory side report, and a write was outstanding
   * - 7
     - ``TRACKER``
     - a mesh side report, and a tracker was live. Without this bit only flits were outstanding.

A lost request stays outstanding, so every later fall of its side is reported again, and because
it keeps its tracker live, every later fall of the mesh side is reported too. For example, if
memory nodes 2 and 5 each have a read in flight and the memory partner lowers both of its
link-ups in one cycle, the record has info 0x38 and address 0x24. If the mesh later lowers only
``snp_out``, the second report sets ``OVERFLOW``. Had software cleared ``VALID`` in between, the
record would instead hold info 0x82 and address 0. A stopped node has no work outstanding, so a
fall while the node is stopped is never reported.

A mesh side report reaches the record and ``IRQ_STATUS.ERR[5]`` within five cycles of the fall. A
memory side report does so within five cycles of the later of the fall and the cycle in which the
node takes the last flit that was in the memory receive buffers at the fall. A report that meets
the other side's report in the same cycle waits one more cycle.

Every error report sets its kind's bit in ``IRQ_STATUS``. The first report of a kind fills the
kind's record, later ones count and set its overflow flag (see Registers). Protocol errors that
arrive in the same cycle are counted one a cycle, so ``ERR_COUNT`` can trail them by a few cycles.

Reset
-----

``rst_ni`` resets the whole node, which has one clock domain. The node takes the reset and leaves
it at rising edges of ``clk_i``. While the node is in reset, and while it initializes its arrays
afterwards, the link-ups stay low and no credit is returned: every ``*_lnkup_o`` is low, no flit is
sent, ``qacceptn_o`` is high and ``qdeny_o`` and ``qactive_o`` are low. ``pready_o`` is low only
while the node is in reset and in the first cycle after it.

After the reset ends the node writes every SLC tag and SF row to invalid, one row per bank a
cycle, which takes 256 cycles at full size and 8 at the reduced size. With the first cycle after
reset (see below) as cycle 0, ``STATUS.INIT_DONE`` reads 1 from cycle 256 (8 at the reduced size),
and ``qactive_o`` follows ``flitpend_i`` from the same cycle. Every inbound link-up is first high
in cycle 257 (9), and each inbound channel returns its 8 credits, one per cycle, from that cycle.
The first request can therefore arrive a few cycles after link-up rises. Data-array and
line-buffer contents are not initialized and are never read before they are written.

Inside the node ``rst_ni`` clears a capture register, and two register stages pass the capture
on. The timing is as follows.

.. list-table:: Reset timing
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Rising edge of ``clk_i`` at which the node acts on it
   * - ``rst_ni`` falls
     - The second edge after the fall, or the third if ``rst_ni`` falls within the setup window
       of the first. The node takes the reset there.
   * - ``rst_ni`` rises
     - The third edge after the rise, or the fourth if ``rst_ni`` rises within the recovery
       window of the first, but never before the second edge after the one at which the node took
       the reset. The reset ends there, and the first cycle after reset is the cycle that starts
       at that edge.
   * - ``rst_ni`` pulses low while ``clk_i`` is stopped
     - The node takes the reset at the second edge after ``clk_i`` restarts, and the reset ends
       at the fourth.

The reset lasts at least two cycles, however short the pulse. A pulse must still be as wide as
the minimum pulse width of the capture register's clear pin in the cell library. Until the edge at
which the node takes the reset it runs as usual, and a flit or credit that it launched at an
earlier edge is sent and counts as usual. At that edge every output takes its reset value, so the
partners see the link-ups and sender-active outputs fall there.

At power-on every output of the node is unknown until it has taken its first reset, at the edge
that the table gives for the first fall of ``rst_ni``. ``rst_ni`` must therefore be low or pulse
low after power comes up, and the partners and the Q-channel controller must not act on the
node's outputs before that edge.

The APB port works from the first cycle after reset: a transfer whose setup cycle is the first
cycle after reset completes in its access cycle without wait states, with the register's reset
value for a read. An inbound flit sent in the first cycle after reset is dropped, because link-up
is still low, and recorded (code 5). Every ``<ch>_txact_o`` rises at the edge that ends the first
cycle after reset. On an outbound channel the node sends nothing until the receiver's link-up is
high and it has credits.

The Q-channel controller is reset with the node and raises ``qreqn_i`` while the node is in reset.
A handshake under way when ``rst_ni`` falls may still be answered before the reset edge. At that
edge ``qacceptn_o`` returns high and ``qdeny_o`` low, every unit clock enable opens and the RAM
groups return to ON, so a controller that had stopped the node must take it as running from then
on.

A reset in mid-traffic loses every transaction, the SLC contents (dirty lines included), the SF,
the monitors and the records. The link partners see link-up fall, forget their credits and
in-flight flits, and must not expect answers to requests sent before. Memory keeps what it had.

A reset is also the only way out of a link drop with work outstanding (see Links). The lost requests
hold their trackers and write-back queue entries until the node takes a reset, and the reset clears
them with everything else, the link-drop record included, so software should read the record first.
After the reset the node runs as after any other reset. It sends on a channel again once the
receiver's link-up is high and its credits have come. A side that is still down when the reset ends
counts as not yet up, so its inbound link-ups rise after array initialization as usual, and its own
link-ups rising later are no fall.

Power
-----

**Clock enables.** Each unit has its own clock gate, whose enable comes from a register. The
enable is high in every cycle in which the unit is busy or has a valid input, it may open one
cycle early or while a unit that feeds it is working, and it stays high for ``CTRL.CG_HOLD`` more
cycles (0 to 15). The configuration unit's clock may stay off in the setup cycle of an APB
transfer, which needs no clock edge. An event counter that counts ``EVT_CYCLES`` keeps the
configuration unit's clock on.

The node is idle from the first cycle in which no tracker is busy or held for a granted credit,
no ``flitpend_i`` is high, no flit is in an inbound buffer or an outbound register, every outbound
credit counter is at its full value, the write-back queue is empty, and no array initialization,
scrub step, flush walk or way-group transition is in progress. Every enable is low within 32 cycles after the node
becomes idle, for any ``CG_HOLD``, except the configuration unit's while an event counter counts
``EVT_CYCLES``. Work that a request leaves in the node keeps its tracker busy, so it comes before
idle. For example, 16 partial writes that hit the SLC keep their trackers and the data array busy
after the last write data has arrived, each with an old-line read and a merged-line write.

The link buffers, credit counters, power controller and scrub timer run on the free-running
clock.

**Patrol scrub.** With ``CTRL.SCRUB_EN`` set the scrubber starts a step once ``SCRUB_INTERVAL``
cycles (0 acts as 1) have passed since the previous step ended, counting only cycles in which the
node is not stopped. The steps walk the SLC sets in order and wrap. A step reads and rewrites every
valid, unlocked way of its set in the groups that are ON and open or closing (a group that is OFF
or powering up is skipped), corrects single-bit errors and poisons double-bit ones, with records
as above. A step counts as activity, so the clock enables fall between steps as after any other
work. Flush and scrub passes yield to
tracker passes, except that one that has waited ``FLUSH_RATE`` cycles takes the next slot. A value
of 0 turns this guarantee off.

**Q-channel.** The node follows the usual four-phase handshake, and it starts in the run state
with ``qacceptn_o`` high. ``qreqn_i`` may change at any time, because it passes through a
two-stage synchronizer. The node sees a change at the second rising edge of ``clk_i`` after it and
answers at the next edge, so ``qacceptn_o`` or ``qdeny_o`` changes two or three cycles after
``qreqn_i``. Both come straight from registers.

1. The controller lowers ``qreqn_i``.
2. The node denies (raises ``qdeny_o``) if any deny condition holds in the cycle it sees the
   request, and otherwise accepts: it closes every unit clock, puts every RAM group that is not
   OFF in RETAIN and lowers ``qacceptn_o``. The node is then stopped.
3. After a deny the controller raises ``qreqn_i`` and the node lowers ``qdeny_o``. After an
   accept the controller raises ``qreqn_i`` when it wants the node back, and the node returns
   its RAM groups to ON and raises ``qacceptn_o``.

The deny conditions are: a tracker busy or held for a granted credit, a flit in any inbound buffer,
a write-back queue entry, an outbound credit counter below its full value (8) or a flit in an
outbound register, array initialization, a flush walk or way-group transition, a scrub step in
flight, and any unit that is busy or has a valid input. An event counter that counts ``EVT_CYCLES``
does not make the configuration unit busy for this purpose, and it does not count while the node is
stopped. Nothing moves in a stopped node: the scrub timer, the flush walk and way-group transitions
wait until it runs again. ``qactive_o`` is the OR of every inbound ``flitpend_i``, of any flit held
in a receive buffer and of any busy tracker. It is combinational from the flit-pending inputs so
that the controller can wake the node, also while it has stopped ``clk_i``. The buffer and tracker
terms are registered on the free-running clock, so they raise ``qactive_o`` at the first rising edge
of ``clk_i`` after a cycle in which they hold and keep it high until the first edge after a cycle in
which neither holds. A sender must not send to a stopped node and must hold ``flitpend_i`` high
while it has a flit for it. A flit that arrives anyway is kept, raises ``qactive_o`` and is served
after the node runs again. The APB port stays usable while the node is stopped, partition-table
writes included, and an access neither wakes the node nor raises ``qactive_o``.

**Way-group power-down.** The 16 data ways form four groups (ways 4g to 4g+3). Setting
``WAYGRP_CTRL.OFF_REQ[g]`` powers group *g* down:

1. The group closes to allocation at once, and ``WAYGRP_STATUS.BUSY[g]`` rises.
2. The node waits until no tracker holds a way of the group.
3. The flush walk sends passes set by set. A flush pass invalidates one clean, unlocked way of
   the group and hands one dirty, unlocked way to a flush tracker. A set with a locked way of the
   group, or with a valid way left, is not flushed whole and gets another pass, and the walk goes
   on until every set has been flushed whole.
4. The group goes OFF only when every set was flushed whole, no tracker holds a way in it, no
   write-back queue entry still has its data in the group, and no data-array operation on it is
   pending. ``sram_pwr_o[g]`` becomes OFF, ``WAYGRP_STATUS.OFF[g]`` rises and ``BUSY[g]`` falls.

A flush tracker writes back one dirty line. The flush pass allocates it only when its line has no
live tracker and a tracker is free, and otherwise leaves the dirty way for a later pass of the
set. It takes a free tracker in the same way as a back-invalidation, so a request that arrives
while flush trackers hold the last free trackers gets RetryAck. It holds the line like any tracker
of it, so a request for the line waits behind it, and it counts as having had its deciding pass
from its allocation. Its one pass locks the way, reads the line into a line buffer, invalidates
the way and hands the write to the write-back queue. The tracker retires once the queue has the
write, without waiting for memory's Comp.

Clearing ``OFF_REQ[g]`` of a group that is OFF powers it up: ``BUSY[g]`` rises,
``sram_pwr_o[g]`` becomes ON, and after ``PWR_UP_DELAY`` cycles the group opens for allocation
with every way invalid, and ``OFF[g]`` and ``BUSY[g]`` fall. Clearing ``OFF_REQ[g]`` before the
group is OFF stops the power-down, and the lines already flushed stay invalid. The walk issues no
further pass of the group but the one it is already offering to the pipeline, and the group opens
in the cycle after the later of the first cycle that uses the cleared ``OFF_REQ`` and the cycle in
which the group's last flush pass writes its tag row (three cycles after the pipeline takes it). A
pass can allocate in the group if it chooses its victim, two cycles before its result is taken, in
that cycle or later. For example, a write whose access cycle is cycle 100 opens a group with no
flush pass in flight in cycle 102, so the first pass that can fill the group has its result taken
in cycle 104. If the pipeline took the group's last flush pass in cycle 101, the group opens in
cycle 105. Setting ``OFF_REQ[g]`` during a power-up
takes effect when the power-up ends. One group is flushed at a time, the lowest-numbered waiting
group first. Lines flushed by the walk leave their partition's occupancy and are not counted as
SLC evictions. A group that is OFF is never accessed.

Registers
---------

The APB port decodes ``paddr_i[15:2]``. Every register is 32 bits, and bits not listed read as
zero and ignore writes. Access types: RO read-only (writes ignored without an error), RW
read/write, W1C read, write 1 to clear, WC read, any write clears. Any address not in the tables
answers ``pslverr_o``. A write honours ``pstrb_i``, so a byte lane whose strobe is low keeps its
value (and a W1C lane clears nothing).

.. list-table:: Register map
   :header-rows: 1
   :widths: 14 22 8 56

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x0000
     - ``ID``
     - RO
     - 0x53484E46
   * - 0x0004
     - ``VERSION``
     - RO
     - [15:8] major = 0, [7:0] minor = 9
   * - 0x0008
     - ``NODE``
     - RO
     - [6:0] ``node_id_i``
   * - 0x000C
     - ``SIZES``
     - RO
     - [4:0] SLC set-index bits (11, or 6 reduced), [12:8] SF set-index bits (12, or 7),
       [20:16] SLC ways (16), [30:24] trackers (64)
   * - 0x0010
     - ``CTRL``
     - RW
     - see below
   * - 0x0014
     - ``SCRUB_INTERVAL``
     - RW
     - [15:0] cycles between scrub steps, reset 0x1000
   * - 0x0018
     - ``STARVE_THRESH``
     - RW
     - [15:0] retry starvation threshold in cycles, reset 0x0100
   * - 0x001C
     - ``FLUSH_RATE``
     - RW
     - [7:0] cycles a flush or scrub pass waits at most for the pipeline (0: no limit), reset
       0x10
   * - 0x0020
     - ``BW_WINDOW``
     - RW
     - [15:0] bandwidth window in cycles (0 acts as 1), reset 0x0400
   * - 0x0024
     - ``PWR_UP_DELAY``
     - RW
     - [15:0] way-group power-up delay in cycles, reset 0x0040
   * - 0x0028
     - ``WAYGRP_CTRL``
     - RW
     - [3:0] ``OFF_REQ``, one bit per way group, reset 0
   * - 0x002C
     - ``WAYGRP_STATUS``
     - RO
     - [3:0] ``OFF``, group is powered down. [7:4] ``BUSY``, a power-down or power-up is in
       progress.
   * - 0x0030
     - ``STATUS``
     - RO
     - [0] ``INIT_DONE``, array initialization after reset is over
   * - 0x0100 + 0x20 r
     - ``MMAP_BASE_LO`` r
     - RW
     - [31:12] base PA[31:12] of region r (0 to 7). Reset values are given in Memory port.
   * - 0x0104 + 0x20 r
     - ``MMAP_BASE_HI`` r
     - RW
     - [15:0] base PA[47:32]
   * - 0x0108 + 0x20 r
     - ``MMAP_LIMIT_LO`` r
     - RW
     - [31:12] limit PA[31:12], the last 4 KiB page of the region
   * - 0x010C + 0x20 r
     - ``MMAP_LIMIT_HI`` r
     - RW
     - [15:0] limit PA[47:32]
   * - 0x0110 + 0x20 r
     - ``MMAP_CTRL`` r
     - RW
     - [0] ``VALID``, [6:4] ``FIRST_NODE``, [9:8] ``NODE_CNT`` (log2 of 1, 2, 4 or 8 nodes),
       [14:12] ``GRANULE`` (log2 of the granule over 256 B, 0 to 4). A write of 5 to 7 stores 4.
   * - 0x0200
     - ``PART_SEL``
     - RW
     - [5:0] partition entry shown in the window below, reset 0
   * - 0x0204
     - ``PART_WAY_MASK``
     - RW
     - [15:0] way mask of the selected partition
   * - 0x0208
     - ``PART_CAP_LIMIT``
     - RW
     - [31:0] capacity limit in lines of the selected partition
   * - 0x020C
     - ``PART_BW_LIMIT``
     - RW
     - [31:0] memory requests per bandwidth window, 0 for no limit
   * - 0x0210
     - ``PART_OCCUPANCY``
     - RO
     - [31:0] valid SLC lines of the selected partition
   * - 0x0300 + 0x20 k
     - ``ERR_STATUS`` k
     - W1C
     - [0] ``VALID``, the record holds an error. [1] ``OVERFLOW``, another error of the kind
       came while ``VALID`` was set.
   * - 0x0304 + 0x20 k
     - ``ERR_COUNT`` k
     - WC
     - [15:0] errors of the kind reported, saturating at 0xFFFF
   * - 0x0308 + 0x20 k
     - ``ERR_ADDR_LO`` k
     - RO
     - [31:0] address bits [31:0] of the recorded error (for a link drop, [7:0] the memory nodes
       and 0 above)
   * - 0x030C + 0x20 k
     - ``ERR_ADDR_HI`` k
     - RO
     - [15:0] address bits [47:32]
   * - 0x0310 + 0x20 k
     - ``ERR_INFO`` k
     - RO
     - [7:0] syndrome, protocol error code, opcode, memory answer or link drop (see Errors)
   * - 0x0400
     - ``IRQ_STATUS``
     - W1C
     - [5:0] ``ERR``, an error of kind k was reported. [15:8] ``EVT_OVF``, counter c wrapped.
   * - 0x0404
     - ``IRQ_ENABLE``
     - RW
     - Same layout, reset 0x0000003E (every error kind but corrected errors)
   * - 0x0500 + 8 c
     - ``EVT_SEL`` c
     - RW
     - [5:0] event counted by counter c (0 to 7), from the event table, reset 0
   * - 0x0504 + 8 c
     - ``EVT_CNT`` c
     - RW
     - [31:0] count, reset 0

Reset values are zero where none is given. Error kinds k are 0 corrected SLC error, 1
uncorrected SLC error, 2 protocol error, 3 unmapped address, 4 memory error response, 5 link
drop (``shn_err_kind_e``). The register header ``include/shn_hnf_regs.h`` has the same offsets and
masks.

.. list-table:: ``CTRL`` fields
   :header-rows: 1
   :widths: 12 22 10 56

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [0]
     - ``DMT_EN``
     - 1
     - Reads from memory go by direct memory transfer.
   * - [1]
     - ``DCT_EN``
     - 1
     - Reads with a unique holder use forwarding snoops.
   * - [2]
     - ``INSTR_ALLOC_EN``
     - 0
     - Instruction reads that miss allocate in the SLC.
   * - [3]
     - ``SCRUB_EN``
     - 0
     - The patrol scrubber runs.
   * - [11:8]
     - ``CG_HOLD``
     - 4
     - Idle cycles a unit clock stays enabled.

**Partition window.** ``PART_SEL`` selects an entry, and the next four registers read it and
write it. A write to ``PART_WAY_MASK``, ``PART_CAP_LIMIT`` or ``PART_BW_LIMIT`` updates that field
of the selected entry (merged with the current value under the byte strobes) from the next cycle.
The partitioning unit holds the entries and their reset values (see Partitions).

**Error records.** A record captures the first report of its kind while ``VALID`` is clear:
address and info are stored and ``VALID`` is set. A report while ``VALID`` is set only sets
``OVERFLOW``. Every report adds one to ``ERR_COUNT`` and sets ``IRQ_STATUS.ERR[k]``. Clearing
``VALID`` re-arms the record, and ``ERR_ADDR`` and ``ERR_INFO`` keep their values until the
next report fills it. Reports reach the records a few cycles after the event, and at most
one report of each kind reaches its record per cycle.

**Interrupts.** ``irq_err_o`` is high while ``IRQ_STATUS[5:0] & IRQ_ENABLE[5:0]`` is not zero, and
``irq_evt_o`` while ``IRQ_STATUS[15:8] & IRQ_ENABLE[15:8]`` is not zero. Both are levels that
fall when software clears the status bits.

**Event counters.** Counter c adds one for each cycle in which its selected event occurs, a few
cycles after the event (two cycles after it reaches the configuration unit). ``EVT_CYCLES`` is
the exception, because each running cycle is counted at the edge that ends it. A count that wraps
from 0xFFFFFFFF to 0 sets ``IRQ_STATUS.EVT_OVF[c]``.
A select value of 0 or of 25 and above counts nothing. Software may write a count, for example
0xFFFFFFF0 to see an overflow soon.

.. list-table:: Events, ``shn_evt_e``
   :header-rows: 1
   :widths: 8 24 68

   * - Code
     - Event
     - Counted once per
   * - 0
     - ``EVT_NONE``
     - never
   * - 1
     - ``EVT_SLC_HIT``
     - deciding pass of a request that finds its line in the SLC
   * - 2
     - ``EVT_SLC_MISS``
     - deciding pass of a request that does not
   * - 3
     - ``EVT_SLC_READ_HIT``
     - as ``EVT_SLC_HIT``, for ReadShared, ReadClean, ReadOnce, ReadNoSnp and ReadUnique only
   * - 4
     - ``EVT_SLC_READ_MISS``
     - as ``EVT_SLC_MISS``, for the same reads
   * - 5
     - ``EVT_SLC_FILL``
     - line allocated in an SLC way
   * - 6
     - ``EVT_SLC_EVICT``
     - valid line displaced by an allocation
   * - 7
     - ``EVT_SF_ALLOC``
     - SF entry allocated
   * - 8
     - ``EVT_SF_BACK_INV``
     - back-invalidation started
   * - 9
     - ``EVT_SNP_SENT``
     - snoop flit sent
   * - 10
     - ``EVT_RETRY``
     - RetryAck decided
   * - 11
     - ``EVT_PCRD_GRANT``
     - PCrdGrant decided
   * - 12
     - ``EVT_MEM_READ``
     - memory read request sent
   * - 13
     - ``EVT_MEM_WRITE``
     - memory write request sent
   * - 14
     - ``EVT_ECC_CE``
     - corrected-error report (the reports that ``ERR_COUNT`` 0 counts)
   * - 15
     - ``EVT_ECC_UE``
     - uncorrected-error report
   * - 16
     - ``EVT_TRK_ALLOC``
     - tracker allocated, to a request (a resent request when it takes its held tracker), a
       back-invalidation or a flush tracker
   * - 17
     - ``EVT_TRK_OCCUPANCY``
     - cycle in which at least one tracker is busy
   * - 18
     - ``EVT_PIPE_PASS``
     - tag-pipeline pass, replays included
   * - 19
     - ``EVT_PIPE_REPLAY``
     - pass that replays
   * - 20
     - ``EVT_SET_STALL``
     - cycle in which a pass waits behind an older pass to the same set
   * - 21
     - ``EVT_DMT``
     - memory read sent by direct memory transfer
   * - 22
     - ``EVT_DCT``
     - forwarding snoop sent
   * - 23
     - ``EVT_CYCLES``
     - cycle
   * - 24
     - ``EVT_PIPE_COMPLETE``
     - completing pass of a tracker that has already had its deciding pass, replays excluded (see
       Locks)
