#################################
Crewel-HN Interface Specification
#################################

Crewel-HN is the coherent home node of a 16-core compute die. It decides
coherence for every cacheable line, holds a 16 MiB non-inclusive last-level
cache (LLC) in eight address-hashed slices, and records the lines held by the
private L2 caches in a snoop filter (SF) kept apart from the LLC data. Cores
attach through 16 ports of the coherent protocol of section 4, I/O agents
through two AXI4 slave ports, and memory through eight AXI4 master ports, one
per slice. An APB4 port holds the configuration and the error records and
drives one interrupt.

==========
1 Overview
==========

1.1 Figures
-----------

The figures of the full-size build (``crw_pkg::CrwCfgFull``) are listed in the
following table. A reduced build changes the array sizes, the tracker pools,
the memory limits and the snoop timeout to the values of its own configuration
struct (``CrwCfgSmall``, ``CrwCfgLayout``), and every number in this document
that derives from them scales with it.

=========================  ====================================================
Item                       Value
=========================  ====================================================
Core ports                 16, node IDs 0 to 15
I/O ports                  2, node IDs 16 and 17
Slices                     8, node IDs 24 to 31
Clock                      one clock, 400 MHz
Physical address           48 bits
Line                       64 bytes, two 256-bit beats
LLC                        16 MiB, per slice 2,048 sets of 16 ways (2 MiB)
Snoop filter               per slice 4,096 sets of 16 ways (65,536 entries)
Trackers                   48 per slice
Memory master              per slice 32 reads and 16 writes outstanding
Partitions                 8, each with a way mask and an allocation policy
=========================  ====================================================

1.2 Filter rules
----------------

The hierarchy is non-inclusive. The LLC may or may not hold a line that a core
holds, and the snoop filter alone records which cores may hold it. Following
*Inclusive, Exclusive, and Non-Inclusive Last-Level Caches*, section
"Non-inclusive: no invariant at all", the filter may over-report holders but
never under-reports them, because a missed holder gives a stale read while a
spurious one costs only a snoop. A filter eviction back-invalidates the holders
of the evicted entry, and LLC replacement is biased toward lines resident in a
private cache, as described in section "Back-invalidation is the price" of the
same document. Because a non-inclusive LLC is not a complete map of what is
cached (section "Choosing between them"), a flush walks the filter as well as
the LLC.

1.3 Performance targets
-----------------------

The targets that verification measures are given in the following table. Each
is measured at the top-level ports.

=======================  ======================================================
Target                   Definition
=======================  ======================================================
Throughput               At least 3.6 lines per cycle completed by the block
                         with 16 requesters each keeping 8 random LLC read hits
                         outstanding. The reads are ReadShared of lines that
                         the LLC holds with no owner recorded, so no snoop is
                         sent.
Read hit latency         At most 18 cycles from the cycle in which a ReadShared
                         or ReadUnique is valid on ``core_in_i`` to the cycle in
                         which its first CompData beat is valid on
                         ``core_out_o``, with no snoop and no other traffic.
Dirty forward latency    At most 30 cycles from the request to the first
                         forwarded CompData beat at the requester, not counting
                         the cycles between the snoop reaching the owner's port
                         and the owner's CompData leaving it.
Error injection          In a 200,000-cycle random run with one single-bit flip
                         per 2,000 data and tag accesses and one filter parity
                         error per 10,000 lookups, no scoreboard mismatch, every
                         error logged, and throughput at least 80% of the clean
                         run.
=======================  ======================================================

=======
2 Ports
=======

2.1 Top-level ports
-------------------

The ports of ``crw_hn`` are given in the following table. Every array has one
element per port of the configuration (``Cfg.NumCores``, ``Cfg.NumIo``,
``Cfg.NumSlices``). The struct types are type parameters of ``crw_hn`` whose
defaults come from ``crw_pkg``, and the widths are those of the defaults.

=================  ===  ==============  ======  ===============================
Port               Dir  Type            Width   Description
=================  ===  ==============  ======  ===============================
``clk``            in   logic           1       Clock
``rst_n``          in   logic           1       Asynchronous reset, active low
``core_in_i``      in   port_in_t [16]  439     Core to home, one per core port
``core_out_o``     out  port_out_t[16]  443     Home to core, one per core port
``io_axi_req_i``   in   axi_req_t [2]   453     AXI4 slave, manager side
``io_axi_rsp_o``   out  axi_rsp_t [2]   279     AXI4 slave, subordinate side
``mem_axi_req_o``  out  axi_req_t [8]   453     AXI4 master of slice *n*
``mem_axi_rsp_i``  in   axi_rsp_t [8]   279     AXI4 master of slice *n*
``apb_req_i``      in   apb_req_t       58      APB4 requester side
``apb_rsp_o``      out  apb_rsp_t       34      APB4 completer side
``irq_o``          out  logic           1       Interrupt, level, active high
=================  ===  ==============  ======  ===============================

Every packed struct places its first field at the most significant bits. The
bit ranges in the tables below are those of the packed value.

2.2 Core port structures
------------------------

A core port carries three channels in each direction and the credit returns of
the opposite channels. The core-to-home structure is given in the following
table.

==============  =========  =====  ===========  ================================
Field           Bits       Width  Type         Description
==============  =========  =====  ===========  ================================
``req_valid``   438        1      logic        REQ message valid
``req``         437:364    74     req_flit_t   REQ flit
``rsp_valid``   363        1      logic        RSP message valid
``rsp``         362:327    36     rsp_flit_t   RSP flit
``dat_valid``   326        1      logic        DAT beat valid
``dat``         325:3      323    dat_flit_t   DAT flit
``snp_credit``  2          1      logic        Returns one SNP credit
``rsp_credit``  1          1      logic        Returns one RSP credit
``dat_credit``  0          1      logic        Returns one DAT beat credit
==============  =========  =====  ===========  ================================

The home-to-core structure is given in the following table.

==============  =========  =====  ===========  ================================
Field           Bits       Width  Type         Description
==============  =========  =====  ===========  ================================
``snp_valid``   442        1      logic        SNP message valid
``snp``         441:365    77     snp_flit_t   SNP flit
``rsp_valid``   364        1      logic        RSP message valid
``rsp``         363:328    36     rsp_flit_t   RSP flit
``dat_valid``   327        1      logic        DAT beat valid
``dat``         326:4      323    dat_flit_t   DAT flit
``req_credit``  3          1      logic        Returns one REQ credit
``rsp_credit``  2          1      logic        Returns one RSP credit
``dat_credit``  1          1      logic        Returns one DAT beat credit
                                               for the home
``fwd_credit``  0          1      logic        Returns one DAT beat credit
                                               for forwarded CompData
==============  =========  =====  ===========  ================================

2.3 Flits
---------

The REQ flit is given in the following table.

===========  =======  =====  =========  =======================================
Field        Bits     Width  Type       Description
===========  =======  =====  =========  =======================================
``op``       73:70    4      req_op_e   Request opcode
``src``      69:65    5      node_id_t  Requester node ID
``txn``      64:57    8      txn_id_t   Requester transaction ID
``addr``     56:9     48     addr_t     Line address, bits 5:0 zero. For Atomic,
                                        the byte address of the operand.
``granted``  8        1      logic      Resent after Grant, always accepted
``part``     7:5      3      part_id_t  Partition ID of the requester
``atom_op``  4:1      4      atom_op_e  Atomic operation, 0 for other requests
``atom_dw``  0        1      logic      Atomic operand width, 1 for 64 bits and
                                        0 for 32 bits
===========  =======  =====  =========  =======================================

The SNP flit is given in the following table.

===========  =======  =====  =========  =======================================
Field        Bits     Width  Type       Description
===========  =======  =====  =========  =======================================
``op``       76:74    3      snp_op_e   Snoop opcode
``src``      73:69    5      node_id_t  Slice node ID of the home
``htid``     68:63    6      dbid_t     Home tracker index, returned in the
                                        answer and in a forwarded CompData
``addr``     62:15    48     addr_t     Line address, bits 5:0 zero
``copy``     14       1      logic      SnpShared only, send a copy to the home
``fwd``      13       1      logic      Forward the data to ``fwd_tgt``
``fwd_tgt``  12:8     5      node_id_t  Requester that receives forwarded data
``fwd_txn``  7:0      8      txn_id_t   Requester transaction ID for the
                                        forwarded CompData
===========  =======  =====  =========  =======================================

The RSP flit is given in the following table.

==========  =======  =====  ==========  =======================================
Field       Bits     Width  Type        Description
==========  =======  =====  ==========  =======================================
``op``      35:33    3      rsp_op_e    Response opcode
``src``     32:28    5      node_id_t   Sender node ID
``tgt``     27:23    5      node_id_t   Destination node ID
``txn``     22:15    8      txn_id_t    Requester transaction ID
``dbid``    14:9     6      dbid_t      Home index (section 3.3)
``state``   8:6      3      moesi_e     Granted state, or the snooped core's
                                        final state
``fwded``   5        1      logic       SnpResp, data forwarded to the
                                        requester
``copy``    4        1      logic       SnpResp, SnpRespData follows
``pool``    3:2      2      pool_e      Retry and Grant, tracker pool
``err``     1:0      2      resp_err_e  Error completion
==========  =======  =====  ==========  =======================================

The DAT flit carries one beat and is given in the following table.

==========  =========  =====  ==========  =====================================
Field       Bits       Width  Type        Description
==========  =========  =====  ==========  =====================================
``op``      322:321    2      dat_op_e    Data opcode
``src``     320:316    5      node_id_t   Sender node ID
``tgt``     315:311    5      node_id_t   Destination node ID
``txn``     310:303    8      txn_id_t    Requester transaction ID
``dbid``    302:297    6      dbid_t      Home index (section 3.3)
``state``   296:294    3      moesi_e     Granted state (CompData) or final
                                          state (SnpRespData)
``beat``    293        1      logic       Beat index within the line
``last``    292        1      logic       Last beat of the message
``poison``  291        1      logic       The data of this beat is poisoned
``cancel``  290        1      logic       WriteData only, data withdrawn
``err``     289:288    2      resp_err_e  Always RespOk on DAT
``be``      287:256    32     beat_be_t   Byte enables, bit *i* for byte *i*
``data``    255:0      256    beat_t      Beat data, byte *i* in bits
                                          8i+7:8i
==========  =========  =====  ==========  =====================================

2.4 Encodings
-------------

The opcode encodings are given in the following table. A value that is not
listed is undefined and is a protocol error when received (section 8).

===========  =====  =======================================================
Type         Width  Values
===========  =====  =======================================================
req_op_e     4      0 ReadShared, 1 ReadUnique, 2 CleanUnique, 3 WriteBack,
                    4 EvictClean, 5 Atomic, 6 ReadOnce, 7 WriteUniqueFull,
                    8 WriteUniquePtl
snp_op_e     3      0 SnpShared, 1 SnpUnique, 2 SnpOnce, 3 SnpInvalidate,
                    4 SnpMakeInvalid, 5 SnpClean
rsp_op_e     3      0 Comp, 1 DBID, 2 Retry, 3 Grant, 4 SnpResp, 5 CompAck
dat_op_e     2      0 CompData, 1 WriteData, 2 SnpRespData
===========  =====  =======================================================

The encodings of the other protocol fields are given in the following table.

===========  =====  =======================================================
Type         Width  Values
===========  =====  =======================================================
moesi_e      3      0 I, 1 S, 2 E, 3 O, 4 M
atom_op_e    4      0 add, 1 and, 2 or, 3 xor, 4 swap, 5 compare-swap,
                    6 signed min, 7 signed max, 8 unsigned min,
                    9 unsigned max
resp_err_e   2      0 RespOk, 1 RespErr (error completion), 2 RespPoison
                    (not used on the core ports)
pool_e       2      0 general, 1 writeback. Values 2 (victim) and 3 (I/O)
                    never appear in Retry or Grant.
===========  =====  =======================================================

2.5 AXI4 structures
-------------------

The I/O slave ports and the memory master ports use the same AXI4 structures,
with 48-bit addresses, 256-bit data, 6-bit IDs and one user bit on W and R.
The AW and AR address channel payload is given in the following table.

===========  ======  =====  ===============================================
Field        Bits    Width  AXI4 signal
===========  ======  =====  ===============================================
``id``       78:73   6      AWID, ARID
``addr``     72:25   48     AWADDR, ARADDR
``len``      24:17   8      AWLEN, ARLEN
``size``     16:14   3      AWSIZE, ARSIZE
``burst``    13:12   2      AWBURST, ARBURST (0 FIXED, 1 INCR, 2 WRAP)
``lock``     11      1      AWLOCK, ARLOCK
``cache``    10:7    4      AWCACHE, ARCACHE
``prot``     6:4     3      AWPROT, ARPROT
``qos``      3:0     4      AWQOS, ARQOS
===========  ======  =====  ===============================================

The W, B and R payloads are given in the following table. The poison bit is
``user`` on W and R.

==========  ========  =====  ====================================
Field       Bits      Width  AXI4 signal
==========  ========  =====  ====================================
W ``data``  289:34    256    WDATA
W ``strb``  33:2      32     WSTRB
W ``last``  1         1      WLAST
W ``user``  0         1      WUSER, poison of the beat
B ``id``    7:2       6      BID
B ``resp``  1:0       2      BRESP
R ``id``    265:260   6      RID
R ``data``  259:4     256    RDATA
R ``resp``  3:2       2      RRESP
R ``last``  1         1      RLAST
R ``user``  0         1      RUSER, poison of the beat
==========  ========  =====  ====================================

The manager-to-subordinate structure ``axi_req_t`` (453 bits) and the
subordinate-to-manager structure ``axi_rsp_t`` (279 bits) are given in the
following table.

============  =========  =====  =========  ===========================
Field         Bits       Width  Type       AXI4 signal
============  =========  =====  =========  ===========================
``aw_valid``  452        1      logic      AWVALID
``aw``        451:373    79     axi_ax_t   AW payload
``w_valid``   372        1      logic      WVALID
``w``         371:82     290    axi_w_t    W payload
``b_ready``   81         1      logic      BREADY
``ar_valid``  80         1      logic      ARVALID
``ar``        79:1       79     axi_ax_t   AR payload
``r_ready``   0          1      logic      RREADY
``aw_ready``  278        1      logic      AWREADY
``w_ready``   277        1      logic      WREADY
``b_valid``   276        1      logic      BVALID
``b``         275:268    8      axi_b_t    B payload
``ar_ready``  267        1      logic      ARREADY
``r_valid``   266        1      logic      RVALID
``r``         265:0      266    axi_r_t    R payload
============  =========  =====  =========  ===========================

AxREGION, AxUSER and BUSER are not present and are taken as zero. AXI4 has no
WID.

2.6 APB4 structures
-------------------

The APB4 port has a 16-bit address and 32-bit data. Its two structures are
given in the following table.

=============  =======  =====  ==========================================
Field          Bits     Width  APB4 signal
=============  =======  =====  ==========================================
``psel``       57       1      PSEL
``penable``    56       1      PENABLE
``pwrite``     55       1      PWRITE
``paddr``      54:39    16     PADDR
``pwdata``     38:7     32     PWDATA
``pstrb``      6:3      4      PSTRB
``pprot``      2:0      3      PPROT, ignored
``pready``     33       1      PREADY
``prdata``     32:1     32     PRDATA
``pslverr``    0        1      PSLVERR
=============  =======  =====  ==========================================

2.7 Clock and reset
-------------------

The block has one clock, ``clk``, and every port is synchronous to its rising
edge. ``rst_n`` is asynchronous and active low. Its assertion resets the whole
block at once, and its release is synchronized inside through two flip-flops.
While ``rst_n`` is low, and until the release has passed the synchronizer,
every valid, every credit return, PREADY and ``irq_o`` are 0. An APB
transfer whose access phase is still held when the release has passed the
synchronizer is then served as a new access, and the limit of section 7.1
counts from that cycle.

A core may return its first SNP, RSP and DAT credits in the cycle after
``rst_n`` rises. The home stages these credit bits for the depth of its
synchronizer, so none is lost, and it ignores them while ``rst_n`` is low.

After reset release every slice walks its tag and filter sets once, one set
per cycle, and writes them invalid. The home returns no credit on any core
channel until the walk of every slice is complete. The walk takes
``max(Cfg.LlcSets, Cfg.SfSets)`` cycles (4,096 in the full build), and the
first credits appear within 64 cycles after it. MNT_STATUS.INIT_DONE is set
when every slice has finished. A reset under traffic loses every transaction
in flight, so the cores, the AXI managers and the memory models must be reset
with the block.

==============================
3 Node IDs and address mapping
==============================

3.1 Node IDs
------------

Every flit carries the node ID of its sender, and RSP and DAT also carry the
node ID of the destination. The node IDs are given in the following table. IDs
18 to 23 are unused.

=========  =========================================================
Node ID    Node
=========  =========================================================
0 to 15    Core port *n* is node *n*
16, 17     I/O bridge 0 and 1
24 to 31   Slice *s* is node 24 + *s*
=========  =========================================================

3.2 Address mapping
-------------------

A line address is ``addr[47:6]``. The slice of a line is the XOR of the
fourteen 3-bit fields of ``addr[47:6]``, which is

``slice = addr[8:6] ^ addr[11:9] ^ addr[14:12] ^ ... ^ addr[47:45]``.

The fields that select a set and hold a tag are given in the following table.
Every address bit above the line offset is kept in a tag, because the hash
removes no bit.

=================  ================  =================
Array              Set index         Tag
=================  ================  =================
LLC                ``addr[16:6]``    ``addr[47:17]``
Snoop filter       ``addr[17:6]``    ``addr[47:18]``
=================  ================  =================

A beat holds 32 bytes. Beat 0 holds bytes 0 to 31 of the line and beat 1 bytes
32 to 63, and byte *i* of a beat is ``data[8i+7:8i]`` (little-endian).

3.3 Tracker indexes
-------------------

Each slice has 48 trackers and 8 CompAck-wait entries, and ``dbid`` names one
of them. The index of the tracker that serves a request appears as ``dbid`` in
every message of its transaction, except that the completion of a read and
its CompAck carry the index of the entry that holds the read until the
CompAck. The index ranges of the full build are given in the following table.

============  ===========  =============================================
Entries       Index        Holds
============  ===========  =============================================
General       0 to 31      ReadShared, ReadUnique, CleanUnique, Atomic
Writeback     32 to 39     WriteBack, EvictClean
I/O           40 to 43     Requests of I/O bridge 0 (40, 41) and 1 (42, 43)
Victim        44 to 47     Filter evictions and maintenance operations
CompAck-wait  48 to 55     Reads whose data has left, until their CompAck
Unused        56 to 63     Never sent
============  ===========  =============================================

Every build keeps the order of this table, with the pool sizes of its
configuration. In every build the trackers take indexes 0 to *T* - 1 and the
CompAck-wait entries *T* to *T* + *A* - 1, where *T* is the tracker count and
*A* is ``Cfg.AckWait``, and *T* + *A* must not exceed 64. The small simulation build
has *T* = 11 and *A* = 2 (indexes 11 and 12), and the formal build *T* = 6 and
*A* = 1 (index 6).

The filter pass of a read that ends with a CompAck reserves a free
CompAck-wait entry, and the read's CompData then carries the index of that
entry. The read frees its tracker once its data has left the slice, and the
entry keeps the line until the CompAck arrives. Three kinds of read keep their
tracker until the CompAck instead, and complete with the tracker's index: a
read whose pass finds no free entry, a read whose snoop asks an owner to
forward (the owner copies ``htid`` into the CompData), and an upgrade answered
with Comp. The requester returns the index in the ``dbid`` of its CompAck.

The home ends the read held by the entry that the CompAck's ``dbid`` names,
provided ``src`` and ``txn`` are those of the read. A CompAck that matches no
waiting read is dropped. An index is never given to another read before the
CompAck of its read has arrived, so the match is exact however many reads of
one requester and ``txn`` wait at the home.

===============
4 Core protocol
===============

4.1 Channels
------------

The core protocol has four channels. REQ runs from requester to home and SNP
from home to core. RSP and DAT run in both directions, and DAT also runs from
one core to another for direct forwarding. Messages travel between a core and
its crossbar port, which routes REQ to the slice given by the address hash and
every other message by ``tgt`` (SNP by the slice's target vector). The I/O
bridges use the same messages inside the block.

A message is one flit in one cycle with its valid bit set, except DAT, where a
message is one or two beats. There is no ready signal. The beats of a DAT
message are sent in order, beat 0 first where there are two, and the final
beat has ``last`` set. Other messages may be sent between the two beats, and
the two beats need not be in consecutive cycles. The home discards a message
whose sender is disabled between its beats (section 8.3). Messages on one
channel from one source to one destination arrive in the order sent. Messages
on different channels, or from different sources, have no order between them.

4.2 Credits
-----------

Every channel in each direction is flow-controlled by credits. The sender
holds one counter per channel, which resets to 0. A message may be sent only
while the counter is not zero, and sending it decrements the counter. DAT
credits count beats, so a two-beat message needs two credits. The receiver
returns one credit by asserting the channel's credit bit for one cycle, at
most one per channel per cycle.

A core holds two DAT counters for its crossbar port, because the port keeps
the DAT for the home apart from the CompData that the core forwards. The DAT
counter (``dat_credit``) is spent by every beat to a slice, which is
SnpRespData and WriteData. The FWD counter (``fwd_credit``) is spent by every
beat of a CompData to another port (``tgt`` below 18). A beat waits only for a
credit of its own counter, so a core sends DAT for the home while it has no
FWD credit, and the beats of the two kinds may be sent in any mix. An I/O
bridge sends only WriteData and ignores ``fwd_credit``.

After reset each receiver returns its whole buffer depth, one credit per
cycle, and then one credit per message or beat that it consumes. The home
does this only after its reset-time walk (section 2.7). A core may begin in
the cycle after ``rst_n`` rises (section 2.7). The credits that each
side returns after reset are given in the following table.

===========  ============================  ====================================
Channel      Receiver                      Credits after reset
===========  ============================  ====================================
REQ          Crossbar port (home)          4 (``Cfg.XbarReqDepth``)
RSP          Crossbar port (home)          4 (``Cfg.XbarRspDepth``)
DAT          Crossbar port (home)          8 beats (``Cfg.XbarDatDepth``)
FWD          Crossbar port of a core       4 beats (``Cfg.XbarDatDepth`` / 2,
                                           at least 2)
SNP          Core                          At least 2
RSP          Core                          At least 2
DAT          Core                          At least 4 beats
===========  ============================  ====================================

A core must count every credit that it receives and never assume more than it
has been given. Snoops, responses and data are always sunk. The home never
waits for a request to consume SNP, RSP or DAT, and a core must consume them
without waiting for any of its own requests to progress. A message that the
home drops (a rejected request, a message from a snoop-disabled core) still
returns its credit. The home sends a snoop-disabled core nothing and no longer
waits for its credits, as section 8.3 gives.

A requester that stops consuming DAT delays the CompData forwarded to it. Its
forwards keep their FWD credits until they leave the crossbar, so once they
hold every FWD credit of the owner, the owner's later forwards to any port
wait as well. They never delay the owner's SnpResp, SnpRespData or WriteData,
or any message of another core.

4.3 Requester rules
-------------------

A requester has at most one request per line outstanding. It never requests a
line while its WriteBack of that line is outstanding, and a request that is
waiting for Grant after a Retry counts as outstanding. A ``txn`` value is not
reused while a request with that value is outstanding. It becomes free after
the request's completion (section 4.5), after the CompAck for a read, and
after the WriteData for a request answered with DBID.

The home matches a CompAck to its read by the index that the read's
completion carried (section 3.3). CompAck and REQ travel on different
channels, so a request that reuses the ``txn`` of a read after its CompAck was
sent can reach the home ahead of that CompAck, and the home may then hold
several reads with the same requester and ``txn``. Each of them is held by an
index of its own, so every CompAck ends only the read it was sent for.

A request that arrives while the home holds a read (ReadShared, ReadUnique or
CleanUnique) with the same requester and ``txn`` whose completion has not been
sent in full is a protocol error (code 6, section 8.2), because the CompAck of
that read cannot have been sent. This includes a read that waits in a line
queue, has not made its pass, or is still sending its CompData or Comp. A
read whose snoop asked an owner to forward is left out until the owner's
SnpResp arrives, because the owner may already have sent the data. After a
SnpResp that reports the forward the read counts as sent, and after one that
does not, it counts as unsent until the home has sent the data. The request
is logged when it is accepted and is otherwise served as usual. A reuse after
the completion has been sent cannot be told from a legal one and is not
logged. Each slice checks only the reads that it holds, so a reuse whose
earlier read is held by another slice is not logged.

Cores send ReadShared, ReadUnique, CleanUnique, WriteBack, EvictClean and
Atomic. The I/O bridges send ReadOnce, WriteUniqueFull and WriteUniquePtl.
A request whose opcode its node does not send, and a request with an
undefined opcode, is answered with an error completion (section 4.5) and
logged as protocol error code 1. It is sent no DBID and has no other effect,
so a WriteUnique from a core is never followed by WriteData.
ReadShared and ReadUnique are sent from state I, CleanUnique from S,
WriteBack from M or O, EvictClean from E or S, and Atomic from any state.
While a CleanUnique is
outstanding or waiting for Grant the core keeps its S copy unless a snoop
removes it. ``addr[5:0]`` is ignored except for Atomic. A core sends ``part``,
its partition ID, on every request.

4.4 Beats, poison and byte enables
----------------------------------

CompData, SnpRespData and the WriteData of a WriteBack, EvictClean or
WriteUniqueFull carry the whole line in two beats with every byte enable set.
The WriteData of a WriteUniquePtl is two beats whose byte enables mark the
bytes written. The WriteData of an Atomic and the CompData that answers it
are one beat (section 4.9).

Poison is carried per beat. A receiver that stores data keeps its poison with
it, and every sender of stored data sends that poison along, so an
uncorrectable error reaches every consumer of the line. A beat read from the
LLC is poisoned when the line is, because the LLC keeps one poison bit per
line, so the home may poison both beats of a line when only one beat was
poisoned on arrival. Poison never causes an error completion.

4.5 Messages
------------

The message set is given in the following table. Every accepted request gets
exactly one completion, which is marked in the last column.

===============  ===  ====================  ==================================
Message          Ch   From, to              Completion
===============  ===  ====================  ==================================
ReadShared       REQ  core, home            CompData
ReadUnique       REQ  core, home            CompData
CleanUnique      REQ  core, home            Comp or CompData
WriteBack        REQ  core, home            DBID
EvictClean       REQ  core, home            DBID or Comp
Atomic           REQ  core, home            CompData, or Comp with RespErr
ReadOnce         REQ  bridge, home          CompData, and Comp after a
                                            forwarded CompData
WriteUniqueFull  REQ  bridge, home          Comp, after DBID
WriteUniquePtl   REQ  bridge, home          Comp, after DBID
SnpShared        SNP  home, core            Forwards, optional copy to home
SnpUnique        SNP  home, core            Forwards, invalidates the owner
SnpOnce          SNP  home, core            Forwards, owner keeps its state
SnpInvalidate    SNP  home, core            Dirty data to the home, invalidates
SnpMakeInvalid   SNP  home, core            Invalidates, dirty data discarded
SnpClean         SNP  home, core            Dirty data to the home, keeps S
Comp             RSP  home, requester       Ends the request, with a state
DBID             RSP  home, requester       Send WriteData to tracker ``dbid``
Retry            RSP  home, requester       Request dropped, Grant follows
Grant            RSP  home, core            Resend one retried request
SnpResp          RSP  core, home            Answer to every snoop
CompAck          RSP  core, home            Ends a read at the home
CompData         DAT  home or owner,        Read data with the granted state
                      requester
WriteData        DAT  requester, home       Data solicited by DBID
SnpRespData      DAT  core, home            Copy or dirty data for a snoop
===============  ===  ====================  ==================================

The field values of each RSP message are given in the following table. A
field shown as 0 is driven to 0 and ignored by the receiver. A field that a
row of this table or the next does not name is undefined and ignored by the
receiver.

=========  =========  =========  =======  ==========  ===========  ======================
Message    src        tgt        txn      dbid        state        Other
=========  =========  =========  =======  ==========  ===========  ======================
Comp       slice      requester  request  tracker     granted      ``err``
DBID       slice      requester  request  tracker     I
Retry      slice      requester  request  0           I            ``pool``
Grant      slice      core       0        0           I            ``pool``
SnpResp    core       slice      0        htid        final state  ``fwded``, ``copy``
CompAck    requester  slice      request  completion  I
=========  =========  =========  =======  ==========  ===========  ======================

The granted state of a Comp is E for an upgrade and I otherwise. An error
completion is a Comp with ``err`` = RespErr, whose ``dbid`` is undefined. The
requester treats the request as ended with the line in I. The ``dbid`` of a
CompAck is that of the completion it acknowledges, which is the index of the
entry that holds the read (section 3.3).

The field values of each DAT message are given in the following table.

=================  =========  ===========  ===========  =======  ============  ==============================
Message            src        tgt          txn          dbid     state         Other
=================  =========  ===========  ===========  =======  ============  ==============================
CompData, home     slice      requester    request      holder   granted       ``poison``
CompData, forward  owner      ``fwd_tgt``  ``fwd_txn``  htid     granted       ``poison``
WriteData          requester  slice        request      DBID     I             ``cancel``, ``poison``, ``be``
SnpRespData        core       slice        0            htid     final state   ``poison``
=================  =========  ===========  ===========  =======  ============  ==============================

The holder is the index of the entry that holds the read until its CompAck
(section 3.3). A CompData that needs no CompAck (ReadOnce, Atomic) carries the
tracker index.

4.6 Filter states
-----------------

A filter entry holds a presence set *P* of cores and an owner field. The owner
field values and what each lets a core hold are given in the following table.
A core that is present may also hold nothing, because S and E lines are
dropped silently (section 4.12). A line with no entry has an empty *P*.

==============  ================================================================
Owner field     Meaning
==============  ================================================================
none            Every present core holds S or I. The LLC or memory holds the
                current data.
unique *c*      *P* is {*c*}. Core *c* may hold M, E, S or I.
owned *c*       Core *c* may hold O, S or I, and every other present core S
                or I. Core *c* may hold the only current data.
unknown         Safe form after a parity error. *P* is every core, and any
                core may hold any state.
==============  ================================================================

Each transaction makes one pass, at which the home reads the filter and LLC
state of its line, decides, and writes the filter entry that the line will
have when the transaction completes. Later transactions to the line wait
until it completes, so this early write is not visible. Data that the home
supplies after the snoop answers, and data that reaches it from snoops or
WriteData, is placed and delivered by later steps of the same transaction,
which never change the filter entry. A core is added to
*P* only in that pass, before any data is granted to it. A core sent an
invalidating snoop is removed in the pass. Where the outcome is not known at
the pass, the entry takes the larger state. A core sent SnpShared stays
present, and an E owner forwarded without a copy stays recorded as owned.

In the flow tables below, *R* is the requester and *O* = *P* without *R*.
"LLC or memory" means the LLC when it hits and memory otherwise. An owner
recorded as *R* itself is read as none by ReadShared and ReadUnique, because
*R* holds I when it sends them.

4.7 Snoop answers
-----------------

A snooped core answers every snoop with one SnpResp. When it also sends data
to the home it sets ``copy`` in the SnpResp and sends one two-beat SnpRespData.
When it forwards data it sets ``fwded`` and sends a two-beat CompData to
``fwd_tgt`` with ``txn`` equal to ``fwd_txn``. The SnpResp ``state`` is the
core's state after the snoop. SnpShared, SnpUnique and SnpOnce are always sent
with ``fwd`` set. The other three are sent with ``fwd`` and ``copy`` clear.

The answer of a core in each state is given in the following table. "F(x)"
means CompData in state x forwarded to ``fwd_tgt``, "D" means SnpRespData to
the home, and the final state follows the arrow.

==============  ====  ===========  ===========  ===========  =======  =====
Snoop           copy  M            O            E            S        I
==============  ====  ===========  ===========  ===========  =======  =====
SnpShared       1     F(S) D ->S   F(S) D ->S   F(S) D ->S   ->S      ->I
SnpShared       0     F(S) ->O     F(S) ->O     F(S) ->S     ->S      ->I
SnpUnique       0     F(M) ->I     F(M) ->I     F(E) ->I     ->I      ->I
SnpOnce         0     F(I) ->M     F(I) ->O     F(I) ->E     ->S      ->I
SnpInvalidate   0     D ->I        D ->I        ->I          ->I      ->I
SnpMakeInvalid  0     ->I          ->I          ->I          ->I      ->I
SnpClean        0     D ->S        D ->S        ->S          ->S      ->I
==============  ====  ===========  ===========  ===========  =======  =====

A core may also answer SnpShared in two other ways, and the home follows the
``fwded`` and ``copy`` bits of its SnpResp. A core in E may forward F(S)
without D when ``copy`` is set, and a core in S may forward F(S). Both end in
S.

The SnpRespData of an E line (SnpShared with a copy) is clean, and every other
SnpRespData carries dirty data. SnpMakeInvalid discards dirty data. A core
whose WriteBack of the line is waiting for DBID or Grant answers from its
writeback buffer as a core in its M or O state (section 4.13). A core whose
EvictClean of the line is outstanding answers as a core in I. A core that has
received the DBID of its WriteBack answers as a core in I, even if its
WriteData has not been sent yet.

When no core forwards, the home sends the data itself after the answers have
arrived. On an LLC hit with an owner recorded the home has read the LLC data
in the pass. Otherwise it reads memory after the owner's answer. Data from the
LLC or memory is always clean to the core.

4.8 Read flows
--------------

Every read ends with a CompAck from the requester, sent after it has received
its CompData or Comp and within 1,024 cycles of the last beat of that CompData
or of that Comp. The home sends no snoop for the line to any core until that
CompAck has arrived, so a snoop never overtakes the data that it follows. The
home also uses the CompAck to learn that a forward reached the requester when
the forwarding owner goes silent (section 8.3).
The home sends a CompData or Comp that grants E only after every snooped core
has answered, so no other core holds the line when the requester gains it.
Direct forwarding is used for ReadShared whenever an owner is recorded, and
for ReadUnique only when the owner is the only other holder.

The ReadShared flow is given in the following table. The snoop carries
``copy`` = 1 when the requester's partition allocates on memory fill (policy
AllocFill or AllocBoth) and 0 otherwise, so the O state is reached whenever
the LLC does not want the line. The copy bit follows ALLOC alone, whatever the
way mask.

=====  ====================  ==========================  =======  =====================
Case   Filter before         Snoop and data              R state  Filter after
=====  ====================  ==========================  =======  =====================
RS1    *O* empty             None. Data from LLC or      E        {R}, unique R
                             memory.
RS2    *O* not empty, owner  None. Data from LLC or      S        *P* + R, none
       none                  memory.
RS3    owner *c* (unique or  SnpShared copy=1 to *c*.    S        *P* + R, none
       owned), copy=1        *c* forwards, or the home
                             supplies the data.
RS4    owner *c* (unique or  SnpShared copy=0 to *c*.    S        *P* + R, owned *c*
       owned), copy=0        *c* forwards, or the home
                             supplies the data.
RS5    unknown               SnpInvalidate to every      E        {R}, unique R
                             core but R, then as RU3.
=====  ====================  ==========================  =======  =====================

RS5 invalidates rather than sending SnpShared, because the cores that keep S
after a SnpShared are not known at the pass. An entry written as present in
every core would record a core that an earlier pass invalidated, and a
CleanUnique that such a core sent before the parity error, and then resent
after a Retry, would be answered as an upgrade without data (HN-R18).

The ReadUnique flow is given in the following table. CleanUnique served as
ReadUnique follows the same table.

=====  ====================  ==========================  =======  =====================
Case   Filter before         Snoop and data              R state  Filter after
=====  ====================  ==========================  =======  =====================
RU1    *O* empty             None. Data from LLC or      E        {R}, unique R
                             memory.
RU2    owner *c* (unique or  SnpUnique to *c*. *c*       M or E   {R}, unique R
       owned), *O* = {*c*}   forwards M (from M or O)
                             or E (from E). If *c*
                             answers without data, the
                             home supplies it in E.
RU3    any other case with   SnpInvalidate to *O*.       E        {R}, unique R
       *O* not empty         Dirty data comes to the
                             home. After every answer
                             the home sends the
                             collected data, or data
                             from LLC or memory.
RU4    unknown               SnpInvalidate to every      E        {R}, unique R
                             core but R, then as RU3.
=====  ====================  ==========================  =======  =====================

In RS5, RU3 and RU4 the dirty data that the home collects is also placed like
WriteBack data of the requester's partition (section 4.11), because the
requester receives it clean.

The CleanUnique flow is given in the following table. The requester must
accept Comp or CompData for an upgrade.

=====  =============================  ==========================  =======  ================
Case   Filter before                  Snoop and data              R state  Filter after
=====  =============================  ==========================  =======  ================
CU1    R in *P*, *O* empty            None. Comp.                 E        {R}, unique R
CU2    R in *P*, *O* not empty        SnpInvalidate to *O*. When  E        {R}, unique R
                                      no owner but R is recorded,
                                      SnpInvalidate or
                                      SnpMakeInvalid.
                                      Comp after every answer.
                                      Dirty data is placed as in
                                      RU3.
CU3    R not in *P*, or unknown       Served as ReadUnique.       E or M   {R}, unique R
                                      CompData.
=====  =============================  ==========================  =======  ================

4.9 Write, eviction and atomic flows
------------------------------------

A WriteBack is always answered with DBID, which the home sends when the
transaction starts. DBID completes the request, and the core's line is I from
then on. The core then sends the two beats of WriteData with the DBID's
``dbid``. It sets ``cancel`` on both beats when a snoop answered before the
DBID gave the dirty data away (section 4.13), and the home then drops the
data. The WriteBack flow is given in the following table.

=====  ==================  ============================================  ==========================
Case   WriteData           LLC and memory                                Filter after
=====  ==================  ============================================  ==========================
WB1    ``cancel`` = 0      Placed as private eviction data (4.11)        *P* - R, owner none if it
                                                                         was R, else unchanged
WB2    ``cancel`` = 1      Unchanged                                     *P* - R, owner none if it
                                                                         was R, else unchanged
=====  ==================  ============================================  ==========================

An EvictClean is answered in its pass. The home sends DBID when the
requester's partition allocates on private eviction (AllocEvict or AllocBoth),
the line misses the LLC, a victim way is available, R is in *P*, and no owner
other than R is recorded. The core then sends the clean line as WriteData,
which is installed clean when it arrives if a way is available then, and
dropped otherwise, because the LLC or memory already holds its value.
Otherwise the home sends Comp with state I. In both cases the filter after is
*P* - R, with owner none if the owner was R. A delayed EvictClean from a core
that an invalidating snoop has removed from *P* is therefore answered with
Comp, and cancelled WriteData after a DBID leaves the LLC unchanged.

A WriteBack or EvictClean whose filter entry is unknown sends no snoop. Its
pass hands the entry to a victim tracker, which invalidates it by broadcast as
in section 4.14 after the transaction, and the line is left with no entry. A
later pass that places data and finds its own entry unknown does the same.
When no victim tracker is free such a pass aborts and is replayed, except when
a victim tracker of the line is already live, because that tracker follows the
transaction and its own pass then snoops every core. An unknown entry
therefore never outlasts the transactions of its line that had passed when it
was found.

An Atomic carries the byte address of its operand, which must be aligned to 4
bytes for a 32-bit operand and 8 bytes for a 64-bit one. A misaligned Atomic is
answered with Comp, ``err`` = RespErr, and logged as a protocol error, and
nothing else happens. An Atomic whose ``atom_op`` is not listed in section 2.4
is answered in the same way and logged with code 1. Otherwise the home gains
unique ownership first. Its pass sends SnpInvalidate to every core in *P*, the
requester included (every core when the entry is unknown), and leaves the line
with no filter entry. The old line is taken from the owner's SnpRespData, the
LLC or memory. The home then sends DBID, and the requester sends a one-beat
WriteData (``beat`` 0, ``last`` 1). The operation is applied to the operand
position in the line, the result is written to the LLC when it hits and to
memory otherwise, and the old value is returned. Atomics need no CompAck. The
operand placement is given in the following table, where W is the operand width
in bits.

===================  ==============================================================
Message              Contents
===================  ==============================================================
Atomic WriteData     ``data[W-1:0]`` operand (the new value for swap and
                     compare-swap), ``data[2W-1:W]`` the compare value for
                     compare-swap, byte enables set on the bytes used
Atomic CompData      One beat, ``beat`` 0, ``last`` 1, state I, old value in
                     ``data[W-1:0]``, other bits 0, byte enables set on the low
                     W/8 bytes
===================  ==============================================================

The operations are little-endian and act on the W bits at the operand
address. Add wraps modulo 2\ :sup:`W`. Compare-swap writes the new value only
when the old value equals the compare value. Min and max keep the smaller or
larger of the old value and the operand, compared signed or unsigned. Swap
writes the operand. Every operation returns the old value. A compare-swap
that fails still writes the line, unchanged, because it may hold dirty data
collected from a core. When the old line is poisoned, the result line is
stored poisoned and the CompData beat is poisoned.

An Atomic that misses the LLC sends its CompData once its result line has
entered the slice's memory write buffer, which can be before the memory
accepts the AW. No reader can see the old line in that time. Every later
request to the line is served after the Atomic completes (section 10), and it
then misses the LLC and reads memory, and a memory read of a line with a write
in the write buffer is held until that write's B (section 6). A testbench that
compares memory itself with the result must wait for that B.

4.10 I/O flows
--------------

The I/O bridges send ReadOnce, WriteUniqueFull and WriteUniquePtl, each for
one line, with ``part`` set from IO_PART. The bridges do not cache, are never
recorded in the filter, and never receive snoops. They need no CompAck. The
three flows are given in the following table.

=======================  ==================================================  ==================
Request                  Snoop and data                                      Filter after
=======================  ==================================================  ==================
ReadOnce                 With owner *c* recorded, SnpOnce to *c*, which      Unchanged
                         forwards CompData in state I to the bridge and
                         keeps its state, or the home supplies the data.
                         With no owner, data from LLC or memory.
ReadOnce, unknown entry  SnpInvalidate to every core. Dirty data comes to    No entry
                         the home and is placed as in RU3, and the home
                         supplies the data.
WriteUniqueFull          SnpMakeInvalid to every core in *P*. DBID, then     No entry
                         two-beat WriteData. The line is written to the LLC
                         when it hits and to memory otherwise. Comp.
WriteUniquePtl           SnpInvalidate to every core in *P*. The old line    No entry
                         is collected from the owner, the LLC or memory,
                         then DBID, and two-beat WriteData whose byte
                         enables select the bytes written. The merged line
                         is written to the LLC when it hits and to memory
                         otherwise. Comp.
=======================  ==================================================  ==================

When the owner forwards a ReadOnce, the home sends Comp (``err`` = RespOk,
state I) to the bridge once the owner's SnpResp has arrived. The Comp may reach
the bridge before or after the forwarded CompData, and the request has
completed when both have arrived. The bridge keeps the request's I/O tracker
counted until then, so it never sends a slice a third request while one of its
two trackers there still waits for a snoop answer. A ReadOnce served by the
home ends with its CompData alone.

Every core is snooped when the entry is unknown. A ReadOnce then invalidates
rather than cleaning, for the reason given under RS5, and leaves no entry
(HN-R18). The Comp of a WriteUnique
is sent after every snooped core has answered and the data has been written,
so a later request to the line sees the write. A merged line is poisoned when
the old line was poisoned or a written beat carries poison, where a WriteData
beat counts as written when at least one of its byte enables is set. A
WriteUnique may also end with an error Comp and no DBID, and then no WriteData
is sent. A ReadOnce that
misses the LLC allocates on memory fill by the policy of the bridge's
partition.

4.11 Data placement at the home
-------------------------------

Data that reaches the home is placed by the rules in the following table. A
line is allocated only when the partition's policy allows it and a victim way
is available. Data that is not allocated is written to memory when it is
dirty and dropped when it is clean.

================================  ============================================
Data                              Placement
================================  ============================================
Memory fill for a read            Allocated clean when the partition allocates
                                  on memory fill. This covers ReadShared,
                                  ReadUnique, CleanUnique and ReadOnce.
SnpShared copy                    Allocated, keeping its dirty state. A hit
                                  updates the way.
Private eviction data             WriteBack and EvictClean data, and dirty
                                  data collected by RS5, RU3, RU4, CU2 and
                                  ReadOnce with an unknown entry. A hit
                                  updates the way, and a miss is allocated
                                  when the partition allocates on private
                                  eviction.
Back-invalidation dirty data      A hit updates the way, a miss goes to
                                  memory.
Atomic result, WriteUnique data   A hit updates the way, a miss goes to
                                  memory.
Maintenance dirty data            Memory. The LLC copy is invalidated.
Dirty LLC victim                  Memory.
================================  ============================================

The victim way is chosen among the ways that the partition's way mask allows
and that no transaction has locked. Invalid ways are taken first, lowest way
first. Otherwise the victim is the way with the largest effective RRPV, lowest
way on a tie, where the effective RRPV is the 2-bit RRPV less one when the
private-resident hint is set (never below 0). An install sets RRPV 2, and in
the same write every other candidate way ages by 3 minus the largest
effective RRPV among the candidates. A hit sets RRPV 0. The hint is set when
the line is delivered to a core and cleared by a pass that leaves the line's
filter entry empty. When no candidate exists the line is not allocated.
Locks are not visible at the ports, so a testbench that predicts memory
traffic must allow any victim among the candidates.

The partition of a core request is its ``part`` field, and that of an I/O
request is the bridge's IO_PART field. A way mask restricts allocation only.
Lines in ways outside a partition's mask still hit for that partition.

4.12 Protocol rules
-------------------

The protocol follows the rules in the following table. Rules 7 and 8 and the
pass rule of section 4.6 are as corrected by the plan review (HN-R4, HN-R6 and
HN-R7 of the design review document).

====  ==========================================================================
Rule  Statement
====  ==========================================================================
1     The home serializes all requests to one line. A requester has at most one
      request per line outstanding and never requests a line while its
      WriteBack of that line is outstanding.
2     ReadShared, ReadUnique and CleanUnique end with CompAck from the
      requester. The home sends no snoop for that line to any core until the
      CompAck has arrived.
3     Forwarding snoops send the data directly from the owner to the requester
      as CompData, and the owner reports to the home with SnpResp. A ReadShared
      forward with a copy moves the dirty data to the home and leaves the owner
      in S. A forward without a copy leaves an M or O owner in O and an E owner
      in S. A ReadUnique forward passes M or E to the requester and invalidates
      the owner.
4     The home asks for a copy when the requester's partition allocates on
      memory fill and forwards without a copy otherwise.
5     ReadShared with no other holder grants E. Data from the LLC or memory is
      always clean to the core. Dirty data reaches a core only from another
      core's M or O line.
6     Cores may drop S and E lines silently. M and O lines leave only by
      WriteBack. A snooped core that no longer holds the line answers SnpResp
      with state I and no data, and the home then supplies the data.
7     WriteBack is answered with DBID. EvictClean is answered with DBID when
      the home wants the data and with Comp otherwise. WriteData always follows
      its DBID. A core snooped for a line whose WriteBack waits for DBID or
      Grant answers from its writeback buffer. It sets ``cancel`` on its
      WriteData only when an answer gave the dirty data away (SnpUnique,
      SnpInvalidate, SnpMakeInvalid, SnpClean, SnpShared with a copy). After
      SnpShared without a copy or SnpOnce it still owns the dirty data and
      sends it with ``cancel`` clear (HN-R6).
8     CleanUnique from a core that the filter does not record as present, or
      whose entry has a parity error, is served as ReadUnique. On a parity
      error the request snoops every core with snoops that leave no dirty
      owner but the requester (SnpInvalidate for a core read and for
      ReadOnce), so its pass writes the exact owner (HN-R4, HN-R18).
9     Snoops, responses and data are always sunk. A core answers every snoop
      without waiting for its own requests, and the home holds a buffer for
      every DAT message that it solicits or may receive.
10    A request that finds its tracker pool full is dropped and answered with
      Retry. The home later sends Grant, and the requester resends the request
      with ``granted`` set, which the home always accepts. I/O requests are
      never retried.
====  ==========================================================================

The pass rule (HN-R7) is that the filter entry written in a pass is the state
at the transaction's completion, with every core sent an invalidating snoop
removed, so a retried CleanUnique from an invalidated core is served as
ReadUnique and gets data.

Silent clean evictions leave the filter over-reporting. The core is snooped
later as a holder, answers with state I, and the home supplies the data from
the LLC or memory. A core that drops a line silently must not have a
CleanUnique for it outstanding or waiting for Grant (section 4.3).

4.13 Snoops crossing a WriteBack
--------------------------------

A core may receive a snoop for a line whose WriteBack it has sent. The
outcomes are given in the following table. Several snoops can cross one
WriteBack, and ``cancel`` is set when any of them gave the data away.

================================  ===================  =========================
Snoop received before the DBID    Core's answer        WriteData
================================  ===================  =========================
SnpShared, copy = 0               F(S), stays O        Real data, ``cancel`` 0
SnpOnce                           F(I), keeps M or O   Real data, ``cancel`` 0
SnpShared, copy = 1               F(S) D               ``cancel`` 1
SnpUnique                         F(M)                 ``cancel`` 1
SnpInvalidate, SnpClean           D                    ``cancel`` 1
SnpMakeInvalid                    Data discarded       ``cancel`` 1
Any snoop after the DBID          SnpResp I, no data   As decided before
================================  ===================  =========================

A snoop after the DBID can only come from a victim tracker, for a
back-invalidation (section 4.14) or a maintenance command (section 9). The
home holds the WriteData in the WriteBack's tracker and places it in the
WriteBack's pass, so no data is lost.

4.14 Back-invalidation
----------------------

A new entry takes the lowest invalid way of its set. A pass that needs a new
filter entry in a full set evicts the entry with the fewest present cores,
lowest way on a tie. The evicting pass reuses the way at
once, and a victim tracker then sends SnpInvalidate for the evicted line to
every core in its *P* (every core when the entry had a parity error). Each
core answers and is left in I. Dirty data is written to the LLC when the line
hits there and to memory otherwise. The back-invalidation is ordered after
every transaction for the evicted line that has made its pass and before every
one that has not (HN-R1). A WriteBack that has been sent DBID has not made its
pass until its WriteData is in, so the back-invalidation may reach the core
after the DBID (section 4.13). The trackers of maintenance commands are placed
in the line order in the same way, except that a WriteBack or EvictClean sent
DBID counts as passed for them, so that a clean command includes its data. When no victim tracker is free the evicting pass aborts and is
replayed later, which is not visible at the ports. A filter victim whose line
has one passed core transaction that has not ended does not keep its tracker.
Its presence and owner state are stored with that transaction, the tracker
frees, and the transaction keeps its line until its end, when the victim takes
the next free victim tracker ahead of every evicting pass and every
maintenance command. This cannot starve: a filter victim tracker never waits
for a transaction whose end depends on a port, victim trackers issue ahead of
every other pass, so each victim tracker completes and frees, and the replayed
pass then finds one. A maintenance tracker, and a filter victim of a line
whose passed transaction is an I/O request, waits in its tracker. A
back-invalidation that a target leaves silent (section 8.3) writes the line
poisoned when that target was the owner of the evicted entry or the entry was
unknown. Another silent target can hold only a clean copy, because an entry
with owner none leaves the current data in the LLC or memory (HN-R19).

4.15 Retry and grant
--------------------

A core request that finds no free entry in its pool is dropped, its REQ credit
is returned, and the slice sends Retry with the request's ``txn`` and the pool
(general for ReadShared, ReadUnique, CleanUnique and Atomic, writeback for
WriteBack and EvictClean). A core for which the slice has no room to send a
CompData line or two responses is also held to its share of each pool, and
its request is retried while it holds as many busy entries of the pool as the
pool has entries not busy. A core with room is never held to a share. The
slice counts a pending grant for that core and pool. When an entry of the
pool frees while grants are pending, the slice reserves it and sends Grant with the pool to the next core with a pending
count, in round-robin order over the 16 cores. A retried core is therefore
granted within 16 Grants of that pool from that slice after its Retry. A core
with *k* retries pending in one pool receives its *k*-th Grant within 16\ *k*
Grants of that pool. Both bounds hold for a core that keeps returning RSP
credits and is not held to its share. A core for which the slice has had no
RSP credit for 32 cycles is passed over, and its Retries and Grants wait until
it returns credits. A core held to its share of a pool is passed over for the
Grants of that pool, and no entry is reserved for it, until its share allows
one more entry.

A core that receives Grant resends one of its retried requests to that slice
and pool, with ``granted`` set. The request is accepted and takes the
reservation. Every retried request must be resent, even when its purpose has
gone (a retried WriteBack whose data a snoop took is resent and followed by
cancelled WriteData). New requests without ``granted`` are accepted only into
entries that are neither busy nor reserved. A request with ``granted`` set
that finds no reservation for its pool is a protocol error (code 5, section
8.2). It is logged on arrival and then handled as a new request, so it is
accepted into an entry that is neither busy nor reserved or is retried. I/O
requests are never retried, because each bridge sends at most two requests to
each slice.

4.16 Decisions from the protocol model
--------------------------------------

The rumur models of the protocol and of the slice pipeline had to settle
points that the rules above leave open. Those decisions are listed in the
protocol model document (Protocol models, in the documentation index), and
they will be folded into this section.

=================
5 I/O slave ports
=================

Each I/O port is an AXI4 slave with 256-bit data and 6-bit IDs. Every access
is coherent, so reads snoop and writes invalidate the cores' copies.

5.1 Bursts
----------

The bridge accepts INCR bursts of 1 to 256 beats, WRAP bursts of 2, 4, 8 or 16
beats and FIXED bursts of 1 to 16 beats, with any size from 1 to 32 bytes and
any start address. Narrow beats use the byte lanes of their address, and an
unaligned first beat covers the bytes from the start address to the next
size boundary. The bridge splits each burst into line requests. A read touching
a line issues one ReadOnce for it. A write issues WriteUniqueFull for a line
in which the burst writes all 64 bytes and WriteUniquePtl, with the union of
the strobes as its byte enables, for any other line. A line with no strobe set
gets no request. A FIXED burst issues one request per beat, in beat order. The
bridge does not check the 4 KiB rule and splits a burst that crosses it like
any other. WSTRB bits outside a beat's byte lanes are ignored. A wrapping burst
that starts inside a line comes back to that line with its last beats, and the
line still gets one request that covers both visits.

A bridge has at most one request outstanding for each line and at most two
for each slice, so requests for a line that is already outstanding wait for
its completion. A read line is outstanding until both beats of its CompData
have arrived, together with the home's Comp when a core forwarded them
(section 4.10), and a write line until its Comp. A read that receives two
CompData is outstanding as given in section 5.3.

AxLOCK is ignored, so an exclusive access is performed as a normal access and
answered OKAY, never EXOKAY, and the manager sees its exclusive sequence fail.
AxCACHE, AxPROT and AxQOS are ignored. The bridge may hold WREADY low until
the AW of the burst has been accepted.

A burst that breaks the rules above is malformed and issues no request. The
malformed cases are given in the following table. A malformed read returns
AxLEN + 1 beats with SLVERR, RUSER clear and zero data. A malformed write
accepts AxLEN + 1 W beats, writes nothing and is answered SLVERR.

=================  ==========================================================
Burst              Malformed when
=================  ==========================================================
Any                AxBURST is 3 (reserved), or AxSIZE is above 5
WRAP               AxLEN is not 1, 3, 7 or 15, or AxADDR is not aligned to
                   the size
FIXED              AxLEN is above 15
=================  ==========================================================

The bridge counts W beats by AWLEN and does not use WLAST to end a burst. A
write burst whose WLAST is missing on its last beat or set on an earlier beat
is performed as AWLEN gives and answered SLVERR.

5.2 Responses and ordering
--------------------------

R beats return the bytes of the addressed lanes. Bytes outside the transfer
are undefined. RRESP is OKAY, or SLVERR for a beat whose data is poisoned, and
RUSER[0] is the beat's poison. A line whose ReadOnce ends with an error Comp
gives SLVERR with RUSER[0] set on every beat that reads it, and its data is
undefined.

The beats of a read burst are returned in beat order, with RLAST on the last
beat only. Bursts with one ID return in the order they were accepted, and a
burst's first beat follows the last beat of the previous burst with that ID.
Bursts with different IDs have no order among themselves, and their beats may
interleave at any beat.

Each line request of an accepted read takes room in the bridge's 16-line read
buffer, in AR order, and keeps it until its beats have been returned, or in a
WRAP burst until the burst's last beat. A beat whose line has room and data, and
whose ID has no earlier burst open, does not wait for bursts with other IDs
whose data has not arrived. A read that waits for a slow line therefore holds
back the later reads of its own ID, and reads with other IDs only while the
lines that wait on it fill the buffer. Bursts that can send share the R
channel at one beat per cycle.

WUSER[0] marks a beat's data as poisoned, and the bytes it writes are stored
poisoned. The lines of one write burst may be issued and may become visible
in any order among themselves, except the requests of a FIXED burst, which
are issued in beat order (section 5.1) and so become visible in that order. A
write burst is issued only after every line of the previous burst with the
same ID has its Comp, so writes with one ID become visible in order. The B
response is sent after every line of the burst has its Comp, with BRESP OKAY,
or SLVERR when a line got an error completion or the burst is malformed. B
responses with one ID are in order, and those of different IDs may be sent in
any order. A burst whose strobes are all clear issues no request and is answered
OKAY once its W beats have been accepted. WUSER[0] on a beat whose strobes
are all clear poisons nothing. Writes with different
IDs, and reads against writes, have no order, as in AXI4. A read accepted
after the B of a write returns that write's data or newer.

5.3 Two CompData for one read
-----------------------------

A ReadOnce whose owner forwards and then times out receives two CompData
(section 8.3), the forward and the home's copy, in either order. The home's
copy is then poisoned. Each beat of the line is taken from the first CompData
that brings it and the other copy is discarded, so R returns the line once.
When the home's copy arrives first, R gives SLVERR with RUSER[0] set, even if
the forward that follows is not poisoned. When the forward arrives first, the
line stays outstanding until the home's copy has arrived.

The bridge's ``txn`` holds the request's slot in bits 3:0 and the slot's
generation in bits 7:4. A home CompData whose last beat is poisoned and which
arrives before any forward leaves its ``txn`` reserved, because a forward may
still follow, and the slot is reissued at once with its next generation. A
reservation ends 512 to 1,024 cycles after it was made, which covers the 512
cycles that section 8.3 leaves for the crossbar to deliver a forward sent
before its owner was dropped. A forward with a reserved ``txn`` is discarded.
A slot holds up to 15 reservations, and a read that would need one more keeps
its slot, so its line stays outstanding, until the oldest has ended. A
forward that arrives after its reservation has ended is outside these rules.

==============
6 Memory ports
==============

Each slice has one AXI4 master for the lines that hash to it. Every
transaction is one line, a two-beat INCR burst (AxLEN 1, AxSIZE 5) at a
line-aligned address, with AxLOCK 0, AxCACHE 4'b0011, AxPROT 0 and AxQOS 0.
Writes set every WSTRB bit and WLAST on the second beat, and WUSER[0] carries
the poison of each beat. The master issues no transaction during reset or the
reset-time walk.

Reads use IDs 0 to 31 and writes IDs 0 to 15, one ID per outstanding
transaction, so at most 32 reads and 16 writes are outstanding and an ID is
reused only after its last R beat or its B has been received. The memory model
may apply backpressure on every channel, may return responses of different IDs
in any order, and may interleave R beats of different IDs. It must accept W
beats before, with or after their AW, as AXI4 allows.

A read of a line with a write in the write buffer (from the cycle the line
enters it until its B is received) is held until that B arrives, and so is a
second write of that line. A write is never
issued while a read of the same line is outstanding. Other transactions have
no order.

SLVERR or DECERR on either R beat poisons the line delivered to the requester
and any LLC copy made from it, and logs a contained memory error. RUSER[0] set
on a beat poisons that beat without logging, because that error was logged
when the poison was made. SLVERR or DECERR on B logs an uncontained memory
error, and the write is not repeated.

===========
7 Registers
===========

7.1 Access rules
----------------

The APB4 port addresses 32-bit registers in a 16-bit byte address space. An
access completes within 16 cycles of its setup phase, and PREADY may be low
for wait states before that. Accesses with ``paddr[1:0]`` not zero, and
accesses to addresses that hold no register, complete with PSLVERR, return 0
and write nothing. Byte lanes whose PSTRB bit is clear are not written.
Reserved bits read 0 and ignore writes. Writes to read-only registers and
fields are ignored without an error. PPROT is ignored. A register block
answers one transfer at a time, and a write takes effect before PREADY is
asserted, so a read that follows it returns the new value.

The access types used below are RO (read only), RW (read and write), W1C
(read, and writing 1 clears the bit) and W1S (read, and writing 1 sets the
bit).

7.2 Register map
----------------

The registers are listed in the following table. Reset values are those of
the full-size build. Index *p* is a partition, *n* a slice, and *e* the source
code of ERR_STATUS.SRC (section 7.8).

====================  ===============  ======  ==========  ==================================================
Offset                Name             Access  Reset       Description
====================  ===============  ======  ==========  ==================================================
0x0000                HN_ID            RO      0x484E0100  Block ID and version
0x0004                HN_CFG           RO      0x4CB82810  Build sizes
0x0010                IRQ_STATUS       W1C     0x00000000  Interrupt status
0x0014                IRQ_ENABLE       RW      0x00FFFF00  Interrupt enable
0x0020                SNP_DISABLE      W1S     0x00000000  Snoop-disabled cores
0x0100 + 4p           PART_CFG[p]      RW      0x0003FFFF  Partition p, p = 0 to 7
0x0120                IO_PART          RW      0x00000000  I/O bridge partition IDs
0x0140                SCRUB_CTRL       RW      0x00000000  Patrol scrubber enable
0x0144                SCRUB_INTERVAL   RW      0x00004000  Cycles between scrub passes
0x0200                MNT_START_LO     RW      0x00000000  Range start, address bits 31:6
0x0204                MNT_START_HI     RW      0x00000000  Range start, address bits 47:32
0x0208                MNT_END_LO       RW      0x00000000  Range end, address bits 31:6
0x020C                MNT_END_HI       RW      0x00000000  Range end, address bits 47:32
0x0210                MNT_SETWAY       RW      0x00000000  Set/way target
0x0214                MNT_CMD          RW      0x00000000  Maintenance command
0x0218                MNT_STATUS       RO      0x00000000  Maintenance status
0x0300 + 4e           CE_THRESH[e]     RW      0x00000000  Corrected-error threshold of source e, e = 0 to 5
0x1000 + 0x100n       ERR_STATUS[n]    W1C     0x00000000  Error record status of slice n, n = 0 to 7
0x1004 + 0x100n       ERR_ADDR_LO[n]   RO      0x00000000  Error address bits 31:0
0x1008 + 0x100n       ERR_ADDR_HI[n]   RO      0x00000000  Error address bits 47:32
0x100C + 0x100n       ERR_LOC[n]       RO      0x00000000  Error set and way
0x1010 + 0x100n       ERR_SYND[n]      RO      0x00000000  Error syndrome
0x1020 + 0x100n + 4e  ERR_COUNT[n][e]  RW      0x00000000  Error counts of slice n, source e, e = 0 to 5
====================  ===============  ======  ==========  ==================================================

7.3 Identification
------------------

HN_ID identifies the block and its version. Its fields are given in the
following table.

======  ========  ======  ======  =============================================
Bits    Field     Access  Reset   Description
======  ========  ======  ======  =============================================
31:16   BLOCK     RO      0x484E  Block identifier
15:8    MAJOR     RO      0x01    Major version of this register map
7:0     MINOR     RO      0x00    Minor version
======  ========  ======  ======  =============================================

HN_CFG gives the sizes of the build, with the full-size values in the reset
column. Its fields are given in the following table.

======  =============  ======  =====  ========================================
Bits    Field          Access  Reset  Description
======  =============  ======  =====  ========================================
31:28   LLC_WAYS_LOG2  RO      4      log2 of LLC and filter ways per set
27:24   SF_SETS_LOG2   RO      12     log2 of filter sets per slice
23:20   LLC_SETS_LOG2  RO      11     log2 of LLC sets per slice
19:16   PARTS          RO      8      Partitions
15:12   IO_PORTS       RO      2      I/O ports
11:8    SLICES         RO      8      Slices
7:0     CORES          RO      16     Core ports
======  =============  ======  =====  ========================================

7.4 Interrupt
-------------

``irq_o`` is a level, the OR of the bits set in both IRQ_STATUS and
IRQ_ENABLE, and follows a change of either within 4 cycles. A status bit is
set by its event and cleared by writing 1. An event in the same cycle as the
clearing write leaves the bit set. IRQ_STATUS and IRQ_ENABLE share the layout
given in the following table, where the reset value is that of IRQ_ENABLE
(IRQ_STATUS resets to 0).

======  ==========  ======  =====  =============================================
Bits    Field       Access  Reset  Description
======  ==========  ======  =====  =============================================
31:25   reserved    RO      0
24      MNT_DONE    W1C/RW  0      A maintenance command has completed
23:16   UNCONT[n]   W1C/RW  0xFF   Slice n logged an uncontained error
15:8    UNCORR[n]   W1C/RW  0xFF   Slice n logged an uncorrected, contained
                                   error
7:0     CE[n]       W1C/RW  0x00   A corrected-error count of slice n reached
                                   its threshold
======  ==========  ======  =====  =============================================

SNP_DISABLE holds one bit per core, set by a snoop timeout (section 8.3) or
by writing 1, and cleared only by reset. A write of 0 has no effect. Its
fields are given in the following table.

======  ==========  ======  ======  ============================================
Bits    Field       Access  Reset   Description
======  ==========  ======  ======  ============================================
31:16   reserved    RO      0
15:0    CORE[c]     W1S     0x0000  Core c is snoop-disabled
======  ==========  ======  ======  ============================================

7.5 Partitions and I/O
----------------------

Each of the eight PART_CFG registers holds one partition's LLC way mask and
allocation policy. Its fields are given in the following table.

======  ==========  ======  ======  ============================================
Bits    Field       Access  Reset   Description
======  ==========  ======  ======  ============================================
31:18   reserved    RO      0
17:16   ALLOC       RW      3       0 none, 1 on memory fill, 2 on private
                                    eviction, 3 both
15:0    WAY_MASK    RW      0xFFFF  Bit w allows allocation into way w
======  ==========  ======  ======  ============================================

A way mask of 0 stops the partition from allocating, as does policy 0. IO_PART
gives the partition ID that each I/O bridge puts on its requests. Its fields
are given in the following table.

======  ==========  ======  =====  =============================================
Bits    Field       Access  Reset  Description
======  ==========  ======  =====  =============================================
31:11   reserved    RO      0
10:8    IO1         RW      0      Partition ID of I/O bridge 1
7:3     reserved    RO      0
2:0     IO0         RW      0      Partition ID of I/O bridge 0
======  ==========  ======  =====  =============================================

7.6 Patrol scrubber
-------------------

The scrubber of every slice makes one scrub pass each SCRUB_INTERVAL cycles
while SCRUB_CTRL.ENABLE is set. A pass reads one LLC tag set, one filter set
and one data way, corrects and logs what it finds, and changes nothing else.
Scrub pass *k* of a slice reads LLC set *k* mod 2,048, filter set *k* mod
4,096, and the data of way *k*\ [15:12] of LLC set *k* mod 2,048, taking *k*
as a 16-bit count that wraps. The data read is skipped when that way is
invalid or locked. Every tag set, filter set and data way is therefore visited
within 65,536 scrub passes. A reduced build uses its own set and way counts in
the same way. The fields are given in the following table.

===================  ======  ======  ======  =================================
Register, bits       Field   Access  Reset   Description
===================  ======  ======  ======  =================================
SCRUB_CTRL 0         ENABLE  RW      0       Scrubber runs
SCRUB_INTERVAL 23:0  CYCLES  RW      0x4000  Cycles between scrub passes.
                                             Values below 16 act as 16.
===================  ======  ======  ======  =================================

7.7 Maintenance registers
-------------------------

A maintenance command is started by writing its code to MNT_CMD.OP, and every
slice then runs it on its own lines (section 9). The range and set/way
registers are sampled when the command starts, so they may be rewritten while
it runs. A write of a nonzero OP while MNT_STATUS.BUSY is set, or of a
reserved code, completes with PSLVERR and has no effect. Writing OP 0 has no
effect, and a write with PSTRB[0] clear does not write OP. A command is
complete when every slice has reported the end of its own walk, including
slices that a set/way command does not address. The fields are given in the
following table.

=================  ===========  ======  =====  ========================================
Register, bits     Field        Access  Reset  Description
=================  ===========  ======  =====  ========================================
MNT_START_LO 31:6  ADDR         RW      0      Line address bits 31:6 of the first
                                               line
MNT_START_LO 5:0   reserved     RO      0
MNT_START_HI 15:0  ADDR         RW      0      Address bits 47:32 of the first line
MNT_END_LO 31:6    ADDR         RW      0      Line address bits 31:6 of the last line
MNT_END_LO 5:0     reserved     RO      0
MNT_END_HI 15:0    ADDR         RW      0      Address bits 47:32 of the last line
MNT_SETWAY 26:24   SLICE        RW      0      Slice of a set/way command
MNT_SETWAY 19:16   WAY          RW      0      LLC way
MNT_SETWAY 10:0    SET          RW      0      LLC set
MNT_CMD 3:0        OP           RW      0      Command code, reads back the last
                                               command started
MNT_STATUS 15:8    SLICE_BUSY   RO      0      Slice n has not finished the command
MNT_STATUS 2       INIT_DONE    RO      0      Every slice has finished its
                                               reset-time walk
MNT_STATUS 1       DONE         RO      0      The last command has completed,
                                               cleared when a command starts
MNT_STATUS 0       BUSY         RO      0      A command is running
=================  ===========  ======  =====  ========================================

The command codes are given in the following table. Codes 8 to 15 are
reserved.

====  ===================  ======================================================
OP    Command              Scope
====  ===================  ======================================================
0     none                 No effect
1     CLEAN_RANGE          Lines MNT_START to MNT_END, LLC and cores
2     INV_RANGE            Lines MNT_START to MNT_END, LLC and cores
3     CLEAN_INV_RANGE      Lines MNT_START to MNT_END, LLC and cores
4     CLEAN_SETWAY         One LLC way of one slice
5     INV_SETWAY           One LLC way of one slice
6     CLEAN_INV_SETWAY     One LLC way of one slice
7     FLUSH                Every filter entry, then every LLC way, all slices
====  ===================  ======================================================

7.8 Error records
-----------------

Each slice has one error record, which holds the first error logged after it
was last cleared. The ERR_STATUS fields are given in the following table.
Writing 1 to VALID clears the whole record, OVERFLOW included. An error that
arrives in the same cycle as the clearing write, or later, is logged as the
new first error.

Each source of a slice can report one error per cycle, except the protocol
source, which can report one per link channel (REQ, RSP and DAT), so up to
eight can arrive in one cycle, besides the lost-error events given below.
Every one of them is counted, and each keeps its own details. A free record takes the most severe of them, and of equally
severe ones the one with the lowest source number (protocol errors in channel
order REQ, RSP, DAT), and OVERFLOW is set when more than one arrived.

======  ==========  ======  =====  ============================================
Bits    Field       Access  Reset  Description
======  ==========  ======  =====  ============================================
31:8    reserved    RO      0
7       ADDR_VALID  RO      0      ERR_ADDR holds the address
6:4     SRC         RO      0      Source: 0 tag, 1 filter, 2 data, 3 memory,
                                   4 snoop, 5 protocol
3:2     SEV         RO      0      Severity: 0 corrected, 1 uncorrected and
                                   contained, 2 uncontained
1       OVERFLOW    RO      0      Another error arrived while VALID was set
0       VALID       W1C     0      The record holds an error
======  ==========  ======  =====  ============================================

The remaining record registers and the counters are given in the following
table.

=================  ==========  ======  =====  =====================================
Register, bits     Field       Access  Reset  Description
=================  ==========  ======  =====  =====================================
ERR_ADDR_LO 31:0   ADDR        RO      0      Address bits 31:0
ERR_ADDR_HI 15:0   ADDR        RO      0      Address bits 47:32
ERR_LOC 19:16      WAY         RO      0      LLC or filter way
ERR_LOC 11:0       SET         RO      0      LLC set (bits 10:0), filter set,
                                              ingress buffer line, egress row or
                                              merge buffer entry
ERR_SYND 7:0       SYND        RO      0      Syndrome or code (section 8.2)
ERR_COUNT 31:16    UE          RW      0      Uncorrected errors of this source,
                                              contained or not
ERR_COUNT 15:0     CE          RW      0      Corrected errors of this source
CE_THRESH 15:0     THRESHOLD   RW      0      Corrected-error threshold, 0 never
                                              raises the interrupt
=================  ==========  ======  =====  =====================================

The counters saturate at 0xFFFF. A write sets a counter to the written value,
and an error counted in the same cycle is added to it. IRQ_STATUS.CE[n] is set
when a CE count of slice n is incremented to a value equal to the nonzero
threshold of its source, so each crossing raises it once. This includes an
increment of a value written in the same cycle, and excludes a count held at
0xFFFF. IRQ_STATUS.UNCORR[n] and UNCONT[n] are set by every error of that
severity in slice n, whether or not the record was free. An error reaches the
record, the counters and IRQ_STATUS within 32 cycles of its detection.

This includes an error that finds its error queue full (section 8.1), which
never waits for the queue. The errors of the pass or cycle that found the
queue full are counted in ERR_COUNT under their own severities, every way and
kind of a tag or filter pass included, and set the IRQ_STATUS bits of their
severities and the CE threshold crossing like any other errors. They are
logged together as one lost-error event, which sets OVERFLOW when the record
is valid and is otherwise taken as the first error, without location and with
its code in ERR_SYND. Of equally severe events of one source, an event with a
location goes ahead of a lost-error event.

========
8 Errors
========

8.1 Error table
---------------

Every error is logged in the record of the slice that detects it and counted
under its source. The errors, what they log, what they poison, and their
severities are given in the following table. The record columns give the
fields that are valid. Address means ERR_ADDR with ADDR_VALID set.

=================================  ===  ===  ========================  ========================================
Error                              Src  Sev  Record                    Action and poison
=================================  ===  ===  ========================  ========================================
Tag single-bit                     0    0    address, set, way, synd   Corrected, row written back.
Tag replacement parity             0    0    set, way                  RRPV set to 2 and hint cleared.
Tag double-bit, shadow clean       0    1    set, way, synd            Way invalidated. Memory holds the line,
                                                                       which is refetched when next used.
Tag double-bit, possibly dirty     0    2    set, way, synd            Way invalidated in the detecting pass. A
                                                                       read or atomic in that pass that misses
                                                                       the LLC is served poisoned, unless an
                                                                       owner forwards the line to the
                                                                       requester.
Filter tag single-bit              1    0    address, set, way, synd   Corrected, row written back.
Filter presence or owner parity    1    0    address, set, way         Entry rewritten in safe form (unknown).
                                                                       Broadcast invalidation (4.14), or the
                                                                       request's own broadcast (RS5, RU4).
Filter tag double-bit              1    2    set, way, synd            Entry invalidated. A read or atomic in
                                                                       the detecting pass is served poisoned.
Data single-bit                    2    0    address, set, way, synd   Corrected on delivery, line written
                                                                       back.
Data double-bit                    2    1    address, set, way, synd   Line written back poisoned, delivered
                                                                       poisoned.
Memory read error                  3    1    address, synd             Line delivered poisoned and stored
                                                                       poisoned where allocated.
Memory write error                 3    2    address, synd             Logged only.
Ingress buffer single-bit          2    0    set (buffer line), synd   Corrected on the read.
Ingress buffer double-bit          2    1    set (buffer line), synd   The line read is poisoned, and so is
                                                                       every copy made from it.
Memory read buffer single-bit      3    0    address, synd             Corrected on the read.
Memory read buffer double-bit      3    1    address, synd             The beat read is poisoned, so the line
                                                                       is delivered and stored poisoned.
Memory write buffer single-bit     3    0    address, synd             Corrected before the W beat leaves.
Memory write buffer double-bit     3    1    address, synd             The W beat carries WUSER poison.
Memory read slot table single-bit  3    0    address, synd             Corrected on the lookup.
Memory read slot table double-bit  3    1    synd                      Found by the lookup for AR, the line is
                                                                       delivered poisoned and stored poisoned
                                                                       where allocated, and later lookups of
                                                                       that read log nothing. A memory read or
                                                                       read buffer error whose lookup fails is
                                                                       logged without address.
Egress buffer single-bit           2    0    set (egress row), synd    Corrected on the read.
Egress buffer double-bit           2    1    set (egress row), synd    The beat read is poisoned.
Merge buffer single-bit            2    0    set (merge entry), synd   Corrected on the read.
Merge buffer double-bit            2    1    set (merge entry), synd   Found by the merge, the result is
                                                                       placed poisoned and an atomic's
                                                                       CompData is poisoned. Found by the
                                                                       placement read, the line is placed
                                                                       poisoned.
Data buffer error lost             2    0-1  synd                      The buffer errors of a cycle that found
                                                                       no room in the data error queue. Each
                                                                       is counted under its own severity.
Tag error record lost              0    0-2  synd                      The errors of a tag pass that found the
                                                                       tag error queue full. Each is counted
                                                                       under its own severity, and the event
                                                                       takes the most severe.
Filter error record lost           1    0-2  synd                      As for the tag, with the filter error
                                                                       queue.
Memory slot table error lost       3    0-1  synd                      A slot table error that found no room
                                                                       in the slot table's error queue. It is
                                                                       counted under its own severity.
Snoop timeout                      4    1    address, synd             Section 8.3.
Protocol error                     5    1    address where the         Error Comp where a requester waits, the
                                             message has one, synd     message dropped.
=================================  ===  ===  ========================  ========================================

Every pass applies its error actions whether or not it completes, and writes
the corrected or invalidated row back, so each error is logged once. An
uncorrectable error never leaves the block without poison except where the
table says the error is uncontained. A poisoned line written to memory carries
WUSER poison on its beats. When the data read with an error is a dirty victim
that its own pass replaces, the corrected or poisoned victim is written to
memory, and later reads of the way return the line that the pass installed.
The line buffers are not corrected in place, so every read of a failing
buffer line logs its error again. Only the bytes that the ingress buffer line
holds (its byte enables) are checked.

A filter entry that is invalidated keeps its tag, so a parity error can turn
an empty entry into a safe-form entry of a line that another way of the set
now holds. A lookup of a line therefore takes an entry that is not in safe
form ahead of one that is, and of several safe-form entries the lowest way.
A lookup thus uses one entry of its line, and its pass invalidates the
others. The entry that is kept covers the holders of the line (section 1.2),
because it was written without an error or is in safe form itself.

An error queue that is full never holds the pass or lookup that found the
error, and the pass still applies its error actions. The tag and filter
queues are full when they hold four records, or when the errors of the new
record and those still queued in them would be more than 20. The data buffer
queue is full when it holds four events, and the memory slot table queue when
it holds two. Their lost errors reach the registers at once, as section 7.8
gives.

8.2 Syndromes and codes
-----------------------

The contents of ERR_SYND depend on the source, as given in the following
table.

========  =====================================================================
Source    ERR_SYND
========  =====================================================================
Tag       The 7-bit SECDED syndrome of the way's tag word, or 0 for a
          replacement parity error. A lost-error event has 0x80.
Filter    The 7-bit SECDED syndrome of the entry's tag, or 0 for a parity
          error. A lost-error event has 0x80.
Data      The 8-bit SECDED(72,64) syndrome of the lowest failing 64-bit word.
          An event without address comes from a line buffer, and has 0x00
          for the ingress buffer, 0x40 for the egress buffer, 0xC0 for the
          merge buffer and 0x80 for a lost-error event.
Memory    Bit 7 set for a write, bits 1:0 the AXI response (2 SLVERR,
          3 DECERR). A line buffer error has bit 6 set and bits 1:0 zero
          (0x40 read buffer, 0xC0 write buffer, 0x48 read slot table). A
          lost-error event of the slot table has 0x80.
Snoop     The node ID of the lowest silent core
Protocol  1 undefined opcode or a request not allowed from its node,
          2 misaligned atomic, 3 response or data that no tracker expects,
          4 message from a snoop-disabled core, 5 ``granted`` set with no
          reservation, 6 ``txn`` of a read whose completion has not
          been sent in full (section 4.3)
========  =====================================================================

A REQ with an undefined opcode is answered with Comp, err RespErr, and
logged with code 1. A request logs at most one protocol error on each
arrival, with the lowest code that applies, so a request of a snoop-disabled
core with code 1 or 2 is logged with that code. A request with code 1 or 2
that is retried is logged when its resend is accepted.

Code 3 is logged without address in the record of the slice named by ``tgt``.
It covers a SnpResp or SnpRespData for no snoop of that slice, a CompAck whose
``dbid``, ``src`` and ``txn`` match no read that waits for its CompAck, and
WriteData whose ``dbid`` names no tracker that has sent its DBID and still
waits for the data. WriteData is logged once, on its last beat, and none of
its beats is written.

8.3 Snoop timeout and disabled cores
------------------------------------

A snoop that is not answered by every target within ``Cfg.SnpTimeout`` to
``Cfg.SnpTimeout`` x 9/8 cycles of leaving the slice (4,096 to 4,608 in the
full build) times out. A snoop answered within ``Cfg.SnpTimeout`` cycles never
times out, and one unanswered after ``Cfg.SnpTimeout`` x 9/8 cycles always
has. The slice logs the timeout, treats
each silent target as having answered SnpResp I with no data, and poisons the
line when a silent target was the recorded owner or the entry
was unknown. The data that the tracker then delivers, and the line it writes,
are poisoned. Where no data was collected, the tracker writes the line
poisoned to the LLC, or to memory where it is not allocated, before it serves
the request, so every later read of the line is poisoned as well. The
SNP_DISABLE bit of each silent core is set.

An answer that reaches the slice in the cycle in which its snoop times out is
late. It is dropped and logged as a protocol error (code 3), and the timeout
is counted once. From the next cycle the silent core is disabled, and its
later messages are logged as those of a disabled core.

Software can also disable a core by writing 1 to its SNP_DISABLE bit. A
disabled core stays disabled until the block is reset, because the home may
still hold its transactions, and the filter may still record its lines.

A snoop to a snoop-disabled core is not sent and completes at once in the same
way, poisoning the line when that core was the owner. A line that a disabled
core may have held dirty is therefore served poisoned by every later request,
also after the core itself has been reset. The filter entry that the pass of
the core's own read wrote stays as well, so a line that a passed read recorded
as owned by the core is served poisoned even when the read ended before its
CompData was sent. Every later message from a disabled core, including a late
answer, is dropped and logged as a protocol error, and its credit is returned.

From the cycle a slice treats a core as disabled, it sends that core no
CompData, DBID, Comp, Retry, Grant or snoop. A CompData whose first beat has
left the slice is finished, because the crossbar holds its route until the
last beat. A request of the core that has not made its pass ends without
one, when it reaches the head of its line, and a read that has passed ends
without the read pass that would send its CompData. A WriteBack still places
its poison, and a read or Atomic still places the data that its snoops
collected.

A disabled core may still forward CompData for a snoop that the home has
already counted as answered, to a requester that no longer waits for it. The
crossbar drops every CompData that a core sends to another port once every
slice treats the sender as disabled, and returns its FWD credits. This drop is not
logged, because the message names no home slice.

A disabled core may also stop between the two beats of a message. Once every
slice treats the core as disabled, the crossbar ends each message of the core
whose first beat has left the core's crossbar port and whose second beat has
not reached it, so that no output waits for that beat. A SnpRespData or
WriteData to a slice ends after its first beat, and the slice receives beat 0
alone, and discards it as given below. A second beat that the core sends later
reaches the slice alone and is dropped there as a message from a disabled
core. A forwarded CompData is completed by the crossbar with a second beat that
repeats the fields of the first with ``beat``, ``last`` and ``poison`` set and
``data`` zero, so the requester receives a whole CompData whose second beat is
poisoned and acknowledges it as usual. The home then sends no CompData of its
own, because it has either the SnpResp that reports the forward or, in the
wait above, the CompAck. A second beat that the core sends later is dropped
with its other CompData to ports.

A forwarding owner that goes silent before its SnpResp may have sent its
CompData to the requester first. A read whose snoop completes with a silent
target, the line poisoned and no forward reported therefore waits for its
CompAck before it sends its own CompData. A requester sends a CompAck only
after data (section 4.8), so a CompAck that arrives before the snoop completes
or in the wait shows that the forward was received, and the home then sends
no CompData. Otherwise the home sends its own CompData, poisoned as above, once
the wait has ended. The wait ends between 1,536 and 2,048 cycles after the
snoop completes. It covers the 1,024 cycles of the CompAck bound and leaves at
least 512 cycles for the crossbar to deliver a forward that the owner sent
before it was dropped and to carry the CompAck back, so a requester that
holds its DAT credits for longer can receive two CompData for one read. The
line is placed poisoned in either case. A disabled requester receives
neither. A ReadOnce has no CompAck and does not wait, so an I/O bridge can
receive both the forward and the home's CompData (section 5.3).

A disabled core may be hung and return no credit. Once every slice treats a
core as disabled, the crossbar drops every message that it holds for that core
on SNP, RSP and DAT without waiting for a credit. The credits that the core
returns from then on are ignored. The dropped messages include CompData, Comp, DBID, Retry, Grant, snoops and
the CompData that other cores forward to it. No message reaches the port of a
disabled core later than one cycle after its SNP_DISABLE bit is set. The
dropped messages leave their crossbar buffers in order, one message or DAT beat
per channel and cycle, as if the port had sent them, so every buffer entry and
snoop slot they held is freed and its credit is returned to the slice or port
that sent it. Messages to other ports are neither reordered nor held by them.
The drop is not logged.

Every slice ends what waits on a disabled core within 16 cycles of the bit
being set, as given in the following table, so that no tracker, Grant or line
is held by it.

===========================  ====================================================
Wait                         Outcome
===========================  ====================================================
Snoop, response or data in   Dropped in the crossbar and never delivered, and
the crossbar for the core    its buffer entry or snoop slot is freed
Snoop answer or data         Counted as SnpResp I with no data, as above
CompAck of a read            No longer awaited, and the read completes
WriteData of a WriteBack     No longer awaited. The line is placed poisoned.
WriteData of an EvictClean   Treated as cancelled
WriteData of an Atomic       No longer awaited. The Atomic is not performed and
                             sends no CompData, before or after its DBID. The
                             line is placed with the data that its snoops
                             collected, poisoned by a silent owner as above,
                             and is left as it is when they collected neither.
Grant reserved for it        Released to the pool, and its pending retry counts
                             are cleared
Retry or Grant not yet sent  Not sent
===========================  ====================================================

A SnpRespData that has not arrived in full when its sender is disabled, or
when its snoop times out, is discarded, and a beat of it that arrives later is
dropped as a late message. The sender counts as having sent no data. A
SnpResp of the sender that has arrived stands, ``fwded`` included, and the
line is then poisoned, because that SnpResp announced the data. The WriteData
of a WriteBack or EvictClean that is cut after its first beat ends as the
table gives. The WriteData of an Atomic is one beat, so it is never cut.

A reservation that is released while another core of the same slice and pool
waits for a Grant is granted to that core instead of being freed. It counts as
released when it is assigned to that core, and its Grant then leaves with the
other Retries and Grants of the slice. The crossbar sends them from two
registers per slice, the second of which carries only Grants, so at most two
messages leave per cycle, at most one of them a Retry, and two Grants that
leave together go to different cores. A Grant never reaches its core before
the Retry that it answers, and the bound of 16 Grants of section 4.15 holds
for the Grants as they reach the cores. A disabled core can hold a Grant for
every entry of a pool. A request that the core sent before the disable is
never answered.


========================
9 Maintenance operations
========================

Every slice runs a maintenance command on the lines it owns. The command is
complete, and MNT_STATUS.DONE and IRQ_STATUS.MNT_DONE are set, when every slice
has finished. A range command steps through the range one aligned group of
eight lines per cycle, and the line of each group that maps to the slice gets
one victim tracker and one pass that acts on its filter entry and its LLC way.
The range is inclusive of both ends, and a range whose end is below its start
completes at once. The effect of each command on a line or way is given in
the following table.

=================  ====================================================  ======================
Command            Cores                                                 LLC
=================  ====================================================  ======================
CLEAN_RANGE        SnpClean to the recorded owner, which keeps S. Dirty  A dirty line is written
                   data goes to memory and the LLC copy is then          to memory and kept
                   invalidated. Owner none after.                        clean.
INV_RANGE          SnpMakeInvalid to *P*. Dirty data is discarded.       Invalidated, dirty data
                   No entry after.                                       discarded.
CLEAN_INV_RANGE    SnpInvalidate to *P*. Dirty data goes to memory.      Dirty data written to
                   No entry after.                                       memory, invalidated.
CLEAN_SETWAY       None                                                  A dirty way is written
                                                                         to memory and kept
                                                                         clean.
INV_SETWAY         None                                                  Invalidated, dirty data
                                                                         discarded.
CLEAN_INV_SETWAY   None                                                  Dirty data written to
                                                                         memory, invalidated.
FLUSH              Every filter entry is back-invalidated first, with    Then every way, with
                   dirty data going to memory and the LLC copy           dirty data written to
                   invalidated.                                          memory, invalidated.
=================  ====================================================  ======================

An unknown filter entry is treated as held by every core, so its snoop goes
to every core. Dirty data that a command collects from a core goes to memory
and is never allocated, so memory is current for every line the command has
passed (HN-R2).
INV_RANGE and INV_SETWAY discard dirty data, and after them the line's value
is the one in memory. A set/way command acts on the line that the way holds
when its pass runs and does not touch the filter or the cores. Ways that are
locked when the walk reaches them are retried later in the same walk.

Every command completes under any request traffic and with any number of
victim trackers, one included. While no victim tracker is free, a maintenance
pass must be issued ahead of the requests that wait for a victim tracker,
because those requests can complete only after it (HN-R24).

======================
10 Where requests meet
======================

The outcome wherever two requests can meet on one address or resource is given
in the following table. "Order free" means that either order is correct and a
checker must accept both.

==============================  ========================================================
Meeting                         Outcome
==============================  ========================================================
Two requests, same line         Served one at a time in the order the slice accepts
                                them. Each starts after the previous one has completed,
                                including its CompAck. Victim trackers, for
                                back-invalidations and maintenance, are the one
                                exception (section 4.14). The order of requests from
                                different sources that arrive together is free.
Two requests, same set          Passes to one LLC set or one filter set are ordered, and
                                each sees the set as written by the pass before. Their
                                order is free. A full filter set evicts an entry
                                (section 4.14).
Two requests, same LLC way      A way with a fill, copy, correction or deferred write
                                outstanding is locked. It is not chosen as a victim, and
                                a pass that would touch it is replayed after the lock
                                clears. A correction is never written over newer data
                                (HN-R3).
Snoop and WriteBack             Section 4.13. The WriteBack's pass follows every
                                transaction of the line ahead of it, and its data is
                                placed or dropped by ``cancel``.
Snoop and pending upgrade       A CleanUnique from a core invalidated before its pass,
                                or retried and then invalidated, is served as ReadUnique
                                with CompData (rule 8, HN-R7).
Filter eviction, live tracker   The back-invalidation follows every transaction of the
                                evicted line that has made its pass and comes before
                                every one that has not (HN-R1).
Parity error, live tracker      An entry that a live tracker holds is rewritten in safe
                                form when the error is found. The live tracker completes
                                as decided, and the broadcast invalidation follows it
                                (HN-R4, HN-R5). A pass of the entry's own line that sends
                                no snoop hands it to a victim tracker (section 4.9).
Maintenance walk, traffic       A line is acted on at one point in its order of
                                transactions. Traffic before that point is cleaned or
                                invalidated by it, and a line accessed after the walk
                                has passed it may stay cached when the command
                                completes. The position of the walk against traffic is
                                free.
Atomic and flush, same line     Order free. When the atomic is ordered first, the flush
                                writes its result to memory. When the flush is first,
                                the atomic reads memory and its result may stay in the
                                LLC if the LLC walk has already passed the set. Either
                                way the line holds the atomic's result.
Configuration write, traffic    A new PART_CFG or IO_PART value applies to every request
                                accepted more than 16 cycles after the APB access
                                completes. Requests accepted earlier may use the old or
                                the new value.
SNP_DISABLE write, traffic      Messages to and from the core stop 16 cycles after the
                                access completes, as after a snoop timeout.
Scrub pass and traffic          The scrub pass is ordered with other passes to its sets
                                like any pass and has no visible effect but its
                                corrections and logs.
Error and clearing write        Neither is lost (section 7.8).
Two errors, one record          The first is kept, OVERFLOW is set, and both are
                                counted.
Retry and later requests        A retried request has no place in the line order until
                                it is accepted again.
Grant and new requests          A reserved entry is used only by a request with
                                ``granted`` set.
Memory read and write           A read or a second write of a line waits for the earlier
                                write's B (section 6).
Lines of one I/O burst          Visible in any order among themselves. Bursts with one
                                ID are visible in order (section 5.2).
I/O write and core read         Served in line order like any two requests. The core
                                sees the old or the new line.
Maintenance while busy          A second command completes with PSLVERR and has no
                                effect (section 7.7).
==============================  ========================================================
