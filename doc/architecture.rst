###########################
Crewel-HN Microarchitecture
###########################

Crewel-HN is a crossbar, two I/O bridges, eight identical slices and one
register block. Each slice owns the lines that hash to it and holds every
coherence resource for them, so slices never talk to each other. The block
runs on one 400 MHz clock (2,500 ps at the ASAP7 slow corner) with one
active-low asynchronous reset, released through a wrapped synchronizer. What
is seen at the ports is specified in the interface specification, and this
document describes how the block is built to meet it.

::

   16 core ports                           2 AXI4 slaves      APB4, irq
   REQ RSP DAT in, SNP RSP DAT out               |                 |
        |                                    crw_io x2          crw_ras
        +------------------ crw_xbar -------------+                 |
                  |                                                 |
                  |  one REQ, RSP, DAT, SNP link per slice          |
   +------------ crw_slice x8 ---------------------------------------+
   | crw_trk   48 trackers, line CAM, pools, way locks, CompAck-wait |
   | crw_pipe  home pipeline P0 to P8, interlocks, slots, decisions  |
   | crw_tag   LLC tags 2048 x 16, RRIP with hint, way masks, SECDED |
   | crw_sf    snoop filter 4096 x 16, presence, owner, parity       |
   | crw_snp   snoop fan-out, response collection, timeout           |
   | crw_dat   data array in 4 banks, SECDED, poison, line buffers   |
   | crw_atom  atomic ALU and partial-write merge                    |
   | crw_mnt   reset walk, range and set/way operations, scrubber    |
   | crw_mem   AXI4 master, 32 reads, 16 writes, write-buffer CAM    |
   +-----------------------------------------------------------------+
                  |
   8 AXI4 256-bit memory masters

=======
1 Units
=======

The units of the block are given in the following table.

============  ==============================================
Unit          Function
============  ==============================================
crw_hn        Top level, reset, core credit staging
crw_xbar      Port and slice links, routing, retry manager
crw_slice     Slice top level, link ingress and egress
crw_trk       Trackers, line CAM, pools, way locks
crw_pipe      Home pipeline and decisions
crw_tag       LLC tags, replacement, way masks, SECDED
crw_dat       Data array, ingress buffer, egress FIFO
crw_mem       AXI4 memory master, read and write buffers
crw_mnt       Reset walk, range, set/way and flush
              commands, patrol scrubber
crw_sf        Snoop filter
crw_snp       Snoop engine
crw_atom      Atomic ALU and partial-write merge, in the
              slice's merge buffer (``crw_dat_mbuf``)
crw_io        AXI4 I/O bridge
crw_ras       Registers, error records, interrupt
rtl/common    FIFO, credit, arbiter, SECDED, RAM and
              reset wrappers
============  ==============================================

===============
2 Configuration
===============

Every size comes from one configuration struct, ``crw_pkg::cfg_t``, passed as
the parameter ``Cfg`` of every module. Struct fields in ``crw_pkg`` use the
largest widths, and a reduced build uses their low bits. The three builds are
given in the following table.

================  ======  =====  ======  ==========================================
Field             Full    Small  Layout  Meaning
================  ======  =====  ======  ==========================================
NumCores          16      16     16      Core ports
NumIo             2       2      2       I/O bridges
NumSlices         8       8      8       Slices
LlcSets           2048    16     256     LLC sets per slice
LlcWays           16      4      16      LLC ways
SfSets            4096    16     256     Filter sets per slice
SfWays            16      4      16      Filter ways
TrkWb             8       2      8       Writeback trackers
TrkVic            4       1      4       Victim trackers
TrkIo             4       4      4       I/O trackers, half per bridge
TrkGen            32      4      32      General trackers
AckWait           8       2      8       CompAck-wait entries
MemRd             32      4      32      Memory reads outstanding
MemWr             16      2      16      Memory writes outstanding
NumParts          8       8      8       Partitions
SnpTimeout        4096    64     4096    Snoop timeout, cycles
XbarReqDepth      4       2      4       REQ buffer per crossbar port
XbarRspDepth      4       2      4       RSP buffer per crossbar port
XbarDatDepth      8       4      8       DAT beats per crossbar port
XbarSnpDepth      4       2      4       SNP credits of the crw_snp unit testbench
================  ======  =====  ======  ==========================================

The small build serves the formal proofs and the fast simulations. The layout
build is one slice at reduced array sizes for the place-and-route run. The
CompData egress depth is the package constant ``EgrLines`` (six lines) in
every build.

=================
3 Address mapping
=================

The slice hash and the LLC and filter set and tag fields are defined in the
interface specification (section 3.2). Inside a slice the LLC set also selects
the data bank, as given in the following table.

==================  =========================  ====================================
Index               Bits                       Use
==================  =========================  ====================================
Data bank           set[1:0] = ``addr[7:6]``   One of four data banks
Data bank row       {set[10:2], way}           8,192 rows per bank
Tag row             set = ``addr[16:6]``       One row holds all 16 ways
Filter row          ``addr[17:6]``             One row holds all 16 ways
==================  =========================  ====================================

Consecutive lines go to different slices, and every set of every slice is
used.

==========
4 Crossbar
==========

4.1 Routing and arbitration
---------------------------

The crossbar connects the 16 core ports and the two I/O bridges to the eight
slice links. It registers every channel at the port and at the slice link, so
each direction costs two cycles. REQ is routed by the slice hash and every
other message by its ``tgt``, or by the target vector for SNP. Destinations
are decoded ahead of the input register, so arbitration starts from a one-hot
destination. A message for a busy destination never holds back a message from
the same source to another destination, because every input keeps a shared
buffer and selects from it by destination (HN-R8). Messages from one source to
one destination on one channel stay in order, and a two-beat DAT message holds
its output for both beats.

The DAT input of a core port has two buffers with credit counts of their own.
The home buffer (``Cfg.XbarDatDepth`` beats) takes SnpRespData and WriteData
for the slices, and the forward buffer (``xbar_fwd_depth``, half of
``Cfg.XbarDatDepth`` and at least 2 beats) takes CompData for other ports.
Each offers one beat per cycle, the home buffer to the slice links and the
forward buffer to the port outputs, so a requester that stops consuming fills
only the forward buffer and never holds back what the core owes the home
(HN-R35). An I/O port has the home buffer only.

Each input offers one message per cycle to its output arbiter, chosen a cycle
ahead. A message whose first beat has left continues first, and the other
destinations are then served in rotation. The DAT input of each slice carries
most of the block's data, so it makes a second, lower-priority offer to
another destination. An output takes a secondary offer only when no primary
offer asks for it. Both offers of a slice may win in one cycle, at two
different outputs, and the link then frees two buffer entries. No grant
depends on a grant at another output, so each output decides from the offers
alone. Among primary offers, an output first serves inputs that have no
secondary offer, because those inputs have no other chance in that cycle.
Core-to-core DAT for direct forwarding uses the same output arbiters as slice
DAT.

Each output arbiter finds its round-robin winner with a prefix OR of
log2(inputs) levels, and each output has one data mux over its primary
sources and the eight slice secondary sources.

The RSP and DAT buffers of a slice link are flow-controlled per destination
port. Every port owns ``LinkRspOwn`` RSP entries and ``LinkDatOwn`` DAT beats
(two of each), and the ports share a further ``Cfg.XbarRspDepth`` entries and
``Cfg.XbarDatDepth`` beats. One port may hold at most its own entries and half
of the shared part. The slice counts, per port, the entries that it has sent
and not had back, and it sends a message only when the message fits these
limits. The link therefore accepts every arrival, and a port that stops
consuming holds no more than its cap, so the messages of the same slice to the
other ports keep the full link rate. For each entry that leaves for port p,
including one taken by a sinking output, the link sets bit p of
``rsp_credit`` or ``dat_credit`` toward the slice in the next cycle. The two
DAT entries that can leave in one cycle always go to two different ports, so
both credits are returned together. Each entry holds its rank among the
entries of its port, and the oldest entry of a port is the one with rank
zero. The figures of the slice link buffers are given in the following table.

====================================  =====  =====  ======  =======================
Figure                                Full   Small  Layout  Package function
====================================  =====  =====  ======  =======================
RSP entries per slice link            40     38     40      ``link_rsp_depth``
DAT beats per slice link              44     40     44      ``link_dat_depth``
RSP entries held for one port, most   4      3      4       ``link_rsp_cap``
DAT beats held for one port, most     6      4      6       ``link_dat_cap``
====================================  =====  =====  ======  =======================

With one port that takes no RSP or DAT, the messages of the same slice to the
other ports leave at 1.0 RSP and 1.0 DAT beat per cycle, and the link holds
the cap for the stalled port (unit test ``link_stall`` of ``make test``).
With twelve ports stalled, which together hold the whole shared part, the
same slice still sends 1.0 RSP and 1.0 DAT beat per cycle spread over the
other six ports (``link_stall_many`` of ``make test``). Once the shared part
is full, a single port gets at most its own entries per credit round trip.

A core port drops every core-to-core DAT beat of its core once every slice
treats that core as snoop-disabled, and returns the credits of the dropped
beats in cycles where the forward buffer returns none.

From the same cycle each of the port's two DAT buffers reports every
destination that has a started message with no further beat buffered or
arriving. The output locked to that input then lets go (HN-R34). A slice link
output drops the lock at once, so the slice gets the first beat alone. A port
output first sends a closing beat made from the first beat that its output
register still holds, with ``beat``, ``last`` and ``poison`` set and the data
zero, against a credit as usual, and then drops the lock.

The SNP, RSP and DAT outputs of that port then sink. Each allows every input
without a credit, takes its messages as usual and sends none. Its credit
counter still counts the core's credits and spends none. The inputs free their
buffer entries and snoop slots and return their credits as for a message
sent, so a hung core holds nothing that other ports need. The sink takes the
AND of the eight slices' disable bits from a register of the crossbar, so the
port sends nothing from the cycle after the last slice sets the bit.

4.2 Snoops
----------

A slice sends at most one snoop per cycle, as one flit with a 16-bit target
vector. The slice link keeps its snoops in a row of slots, one per tracker of
the slice, because a tracker has at most one snoop outstanding. The slots are
kept in age order. For each core the link considers only the oldest slot that
still has that core as a target, so the snoops of one slice reach one core in
the order sent. In every cycle the link offers the oldest slot that at least
one of its cores can take now, to each such core whose SNP output has a credit
and allows it. A snoop that arrives with no older slot for any of its targets
is offered in the cycle it arrives. A core without SNP credit is left out of
every offer, so its snoops wait in their slots and never hold back snoops to
the other cores.

A slot is freed, and its SNP credit returned to the slice, in the cycle its
last target takes it. The slots above the lowest free slot move down by one
place per cycle, and an arrival that is not taken at once is written into the
top slot, which is free whenever any slot is. Each core SNP output takes one
snoop per cycle from the eight slices in round-robin order. I/O bridges are
never snooped. The slices of the current build send no snoop.

The figures of the snoop path are given in the following table.

=================================  ===========================================
Figure                             Value
=================================  ===========================================
Slots per slice link               One per tracker (``TrkGen + TrkWb + TrkVic
                                   + TrkIo``), 48 in the full build, 11 in the
                                   small build
SNP credits to a slice at reset    One per slot
Offers per slice link per cycle    One snoop, to any number of its targets
Snoops per core output per cycle   One
Slice link to core port, unloaded  2 cycles (unit test ``latency`` of
                                   ``make test``)
Unicast snoops per slice link      1.0 per cycle with no core stalled
                                   (``snoop_throughput``) and with 40 snoops
                                   per slice held for a stalled core
                                   (``snoop_stall``), both of ``make test``
=================================  ===========================================

``Cfg.XbarSnpDepth`` is not used by the crossbar. A slice counts SNP credits up
to the number of slots.

A core that stops returning SNP credits keeps its snoops in their slots. The
trackers that can snoop (``TrkGen + TrkIo + TrkVic``, 40 in the full build)
fill at most 40 slots of a slice with snoops for that core, and the other 8
slots carry the snoops to the other cores at the full link rate. The snoop
timeout then frees those trackers and the slice sends no further snoop to the
disabled core.

Each slice link also takes the cores that its slice treats as snoop-disabled
(``disabled_i``, registered once). Those cores are removed from the target
vector of every slot and of the arriving snoop before any offer, so a slot
whose remaining targets are all disabled is freed in that cycle and its snoop
is never delivered. Several slots can be freed in one cycle, and their SNP
credits are then returned to the slice one per cycle from a count of credits
owed. Top-level test ``snoop_stalled_core_disable`` checks that the other
cores' snoops through the same slice are not held back while a core withholds
its credits, and that none of the held snoops reaches that core once it is
disabled.

4.3 Retry manager
-----------------

The crossbar holds the retry manager of each slice. A core request that the
slice rejects is recorded in the rejection store, and the manager sends Retry
for it and counts it in its pool (general or writeback). I/O requests are
never rejected. An entry stays in the store until its Retry has left. The
store holds one FIFO per core, so Retries to one core leave in the order of
their rejections. Among the cores whose RSP output allows, the oldest entry
of the next core in round-robin order is loaded for sending, and a core that
does not allow holds back no Retry for another.

Each core has a share of the store, ``Cfg.XbarReqDepth`` + 2 entries, which is
the depth of its FIFO. The manager keeps a count of entries per core, and adds
to it the core's rejection about to be recorded, its REQ at the slice and its
REQs whose credits are still out. The slice takes REQs in order, so the REQs
whose credits are out are the newest ones, and the manager keeps the sources
of the last ``Cfg.XbarReqDepth`` REQs for this. When that sum plus two exceeds
the share, the core is held at the slice link's REQ output in the next cycle,
and that link stops allowing its port alone. The two cover the REQ sent in
the cycle of the compare and the one that the registered hold lets through. A
core therefore never has more entries than its share, and its hold depends
only on its own entries and REQs. A core with no entry and no rejection on
its way is never held. A rejected REQ counts both as in flight and as a
rejection for two cycles, so a core whose REQs keep being rejected is held
once its entries and REQs in flight reach its share less two. Because every
FIFO holds its core's whole share, no rejection can find the store full, and
the REQs of other cores are never held for it. The figures of the store are
given in the following table.

=======================================  ====  =====  ==============================
Figure                                   Full  Small  Rule
=======================================  ====  =====  ==============================
Share of one core, FIFO depth            6     4      ``XbarReqDepth`` + 2
Store entries                            96    64     16 FIFOs
=======================================  ====  =====  ==============================

The REQs of a held core for that slice wait in its own port REQ buffer, and
its REQs to other slices pass them. Once that buffer holds only REQs for the
held slice, the core's REQs to other slices wait as well, and so do its
resends after a Grant, whose reservations then stay taken until the core's
entries leave. Other ports are not affected.

``grant_pend`` is asserted for a pool while the rejections of the cores that
can be granted exceed the reservations the manager holds. A core cannot be
granted while it is disabled, while its RSP output is stalled (below), or
while the slice marks it in ``share_held`` for that pool (section 5.1). The
tracker answers with ``reserve``, and the manager then sends Grant to the next
such core whose Retry has left, in round-robin order over the 16 cores. A
reservation that finds no retried core yet (its Retry is still in the store)
is kept as a spare and granted to the next retried core. Reservations beyond
the rejections of the cores that can be granted are given back with
``unreserve``, up to four per pool and cycle, and the slice counts each one as
a rejection it owes again, so it reserves for that rejection once its core can
be granted. Retry
and Grant messages share one offer register toward the core RSP outputs, which
is refilled as it leaves, so one message can go every cycle. A second register
carries Grants only, to the next core of the round after the first register's
Grant or to the first core of the round, so two Grants can leave in one cycle
when released reservations are reassigned. Each is a source of its own at the
core RSP outputs. Three rules keep the order that the cores see. No Grant goes
to the core of a Retry held in the first register. A Grant of a pool is loaded
into the first register only while the second holds no waiting Grant of that
pool. A Retry loaded beside an older waiting Grant of its pool waits until that
Grant has left. A Grant of a pool is not loaded into the second register beside
a waiting one, so a Grant can be overtaken only by the Grant loaded with it.
Per core and pool the manager counts the Grants of others that have left since
the core's last Retry or Grant, and a pair is loaded only while the first core
has seen at most 12. The count is registered and misses the two Grants that
can leave in the cycle of the load, so a core that is overtaken is still
granted within 16 Grants as they reach the cores.

A core RSP output that has not allowed for 32 consecutive cycles counts as
stalled. An offer for a stalled core is given back in that cycle. A Retry
returns to its place in the store, and a Grant returns its reservation and the
core's pending count, so nothing is lost. No offer is loaded for a stalled
core, and the Grant round passes over it. An offer for a core that does not
allow therefore holds back the messages for other cores for at most 32 cycles.
A core whose RSP output does not stall between its Retry and its Grant keeps
the 16-Grant bound. A core that stalls loses it, because the other cores are
granted while it waits.

The manager is split into the modules given in the following table.

========================  ==============================================
Module                    Contents
========================  ==============================================
``crw_xbar_retry``        Offer registers, stall detection, REQ holds
``crw_xbar_retry_store``  Rejection FIFOs, core round, discard, counts
``crw_xbar_retry_pool``   Pool and core counts, Grant round, spares
``crw_xbar_retry_pass``   Grants each waiting core has seen leave
========================  ==============================================

The manager also releases everything that waits on a snoop-disabled core. It
takes the slice's view of the disabled cores (the register block's
SNP_DISABLE bits, and the cores that the slice disabled in the last three
cycles) together with the REQ it passes to the slice, both registered once,
so it decides exactly as the slice does whether a resend was accepted or
dropped. The release steps for a disabled core are given in the following
table.

===============================  =============================================
Held for the core                Release
===============================  =============================================
Rejection still in the store     Discarded without a Retry, one per cycle, and
                                 taken off the pool count
Retry in the offer register      Withdrawn, and its entry is discarded
Retries sent and not granted     Taken off the pool count, never granted
Grant in the offer register      Withdrawn, and its reservation becomes spare
Grants sent and not resent       Their reservations become spare
Spare reservation                Granted to the next retried core, or given
                                 back to the slice with ``unreserve``
===============================  =============================================

A reservation is spare when the pool holds more reservations than retries
still waiting. With the tracker's own count of uncovered rejections this
follows a disable or a core that can no longer be granted, because a
rejection reaches the manager before the reservation that covers it. Each pool counts the retries and Grants that
disabled cores left behind, and gives back up to four spares per cycle
(``UnreserveMax``) while that count is not zero. A core can hold a Grant for
every entry of a pool, 32 in the general pool, so at one spare per cycle the
last would leave after the 16 cycles that the specification allows. A spare
beyond it is kept for the next retried core, as
before. The tracker's count is not lowered by a disable, and it counts every
reservation given back as owed again, so after a disable it may keep
reserving a few entries too many while ``grant_pend`` is set. Those come back
as spares and are owed again, so the surplus does not drain until the block is
reset. Per core and pool the manager counts the
Grants sent and not yet resent, and a resend from a core that is not disabled
lowers that count.

4.4 Reset and credit start
--------------------------

The top level passes ``rst_n`` through a two-flop synchronizer
(``crw_rst_sync``), whose output is also gated with the raw input. The gate
holds the internal reset low from time zero, before the first clock edge has
cleared the flops, and the release stays synchronous. The SNP, RSP and DAT
credit returns of every core pass through two flops that are reset by the raw
``rst_n`` and match the synchronizer depth. A core may therefore return its
first credits in the cycle after ``rst_n`` rises, while the synchronizer still
holds the crossbar in reset, and none is lost. These flops take ``rst_n``
directly, so its release must meet recovery and removal timing at ``clk``.

No credit leaves a crossbar port before every slice has finished its
reset-time walk. The crossbar then returns the port buffer depths one credit
per cycle.

The slice links return no RSP or DAT credit after reset. A slice starts with
every entry of both link buffers free and counts them per port (section 4.1),
so the link returns only the credits of entries that leave.

4.5 Ports and link fields
-------------------------

The ports of ``crw_xbar`` are given in the following table.

===============  ===  ========================  ===================================
Signal           Dir  Type                      Description
===============  ===  ========================  ===================================
``core_in_i``    in   port_in_t [NumCores]      Core ports, core to home
``core_out_o``   out  port_out_t [NumCores]     Core ports, home to core
``io_in_i``      in   port_in_t [NumIo]         I/O bridges, bridge to home
``io_out_o``     out  port_out_t [NumIo]        I/O bridges, home to bridge
``slice_in_o``   out  slice_in_t [NumSlices]    Slice links, 481 bits each
``slice_out_i``  in   slice_out_t [NumSlices]   Slice links, 509 bits each
``disabled_i``   in   core_vec_t [NumSlices]    Cores each slice treats as
                                                snoop-disabled
===============  ===  ========================  ===================================

A slice link carries the port channels plus the retry manager signals. The
fields that a slice link adds to the port structures, or widens, are given in
the following table.

=================  =========  =====  ===========================================
Field              Direction  Width  Description
=================  =========  =====  ===========================================
``grant_pend``     to slice   2      A grant is pending in the general or
                                     writeback pool
``unreserve``      to slice   2 x 3  Reservations of each pool given back, 0
                                     to 4
``rsp_credit``     to slice   18     One RSP credit per destination port
``dat_credit``     to slice   18     One DAT credit per destination port
``snp.targets``    to xbar    16     Target vector of the snoop
``rej_valid``      to xbar    1      A request was rejected
``rej``            to xbar    15     Rejected request {src, txn, pool}
``reserve``        to xbar    2      An entry of the pool was reserved, send
                                     Grant
``share_held``     to xbar    2 x 16 Cores held at their share of each pool,
                                     passed over for Grants
``init_done``      to xbar    1      Reset-time walk done, credits may start
=================  =========  =====  ===========================================

=======
5 Slice
=======

The ports of ``crw_slice`` are given in the following table.

=================  ===  ========================  ================================
Signal             Dir  Type                      Description
=================  ===  ========================  ================================
``slice_id_i``     in   logic [2:0]               Slice number
``link_i``         in   slice_in_t                Link from the crossbar
``link_o``         out  slice_out_t               Link to the crossbar
``mem_axi_req_o``  out  axi_req_t                 AXI4 master, manager side
``mem_axi_rsp_i``  in   axi_rsp_t                 AXI4 master, subordinate side
``part_cfg_i``     in   part_cfg_t [8]            Way mask and policy per
                                                  partition
``err_valid_o``    out  logic [6]                 Error event valid, per source
``err_evt_o``      out  err_evt_t [6]             Error event, per source
=================  ===  ========================  ================================

5.1 Trackers
------------

Every transaction holds a tracker from acceptance to completion. An entry
holds the line address, the request, the protocol state, and an optional way
lock (set, way) that keeps the LLC way from being replaced while the tracker
has a data-array access or a deferred write outstanding. Only the fields that
a decision reads in every cycle are kept in the entry's flops, and the rest of
the request is held in a table read by tracker index. The 48 entries are
indexed by ``dbid`` and split into fixed pools, as given in the following
table.

============  =====  ========  ======================================================
Pool          Size   Index     Users
============  =====  ========  ======================================================
General       32     0 to 31   ReadShared, ReadUnique, CleanUnique, Atomic
Writeback     8      32 to 39  WriteBack, EvictClean
I/O           4      40 to 43  Two per I/O bridge, never retried
Victim        4      44 to 47  Filter victims and maintenance operations
CompAck-wait  8      48 to 55  Reads whose data has left, waiting for CompAck
============  =====  ========  ======================================================

A request is accepted when its pool has an entry that is neither busy nor
reserved, or when it carries ``granted`` and its pool has a reserved entry.
A core without DAT or RSP room at the slice (``dat_room_i``, ``rsp_room_i``)
is held to its share of each retry pool. Its request without ``granted`` is
accepted only while it holds fewer busy entries of the pool than the pool has entries that
are not busy, reserved ones included. One such core therefore keeps at most
half a pool, and *k* of them leave about 1/(*k* + 1) of it to the other cores.
A core with room is not limited, so the streams of consuming cores can use the
whole pool. Otherwise the request is dropped and reported to the retry
manager in the same cycle. The counts per core and pool are registers, kept in
step with the entries that are taken and that end or move to a CompAck-wait
entry, and the allocator sends the cores that the rule holds, registered, as
``share_held``.
Each retry pool counts its rejections not yet covered by a reservation. A free
entry is reserved, and ``reserve_o`` pulsed, only while ``grant_pend_i`` is
asserted and that count is not zero. The count is needed because
``grant_pend_i`` reaches the tracker several cycles after each reservation,
and without it one rejection would reserve several entries. A reservation
takes the lowest free entry and a new request the highest, so the two collide
only on the last entry, where the pending grant wins. The reservations given
back by ``unreserve_i`` are added to a count per pool. The entries of a pool
are interleaved over four release groups (entry index modulo 4), and while the
count is not zero each group frees its highest reserved entry, lowest group
first, leaving out the entry that a granted request takes in that cycle. A
full general pool is therefore released in eight cycles.

A new request compares its line with every live tracker and CompAck-wait
entry. On a match it is queued behind the last entry for that line and starts
when that entry completes, so requests to one line start in arrival order and
at most one tracker per line is active.

A victim tracker is allocated by the pass that evicts a filter entry, in that
pass's P5, and is not linked into the line queue. Its line is compared every
cycle with every tracker and CompAck-wait entry. The victim waits while any
tracker of its line has made its filter pass, and every tracker of the line
that has not made it is held back from issuing and from sending DBID until
the victim completes. A WriteBack that has sent DBID but not made its pass is
among those held back, so the victim's snoop reaches the core after the DBID
and is answered I, and the WriteBack's pass then places the data it holds. The victim is
therefore ordered directly behind the line's passed tracker and ahead of
every unpassed one, it waits only for a tracker that needs no further tracker,
and no pass for the line reads the filter before the holders are invalidated
(HN-R1). A request that arrives for the line while the victim is live is not
issued speculatively.

A filter victim whose only wait is one passed core tracker or CompAck-wait
entry that has not ended parks on that node instead, because such a node can
wait for a port that does not consume. The victim stores its presence, owner
state and owner with the node (23 flops per node, and an owner state of
unknown carries the error flag) and frees its tracker. The node then keeps
its line until the victim has a tracker again. A tracker holds its end in
TrkPost, and a CompAck-wait entry stays valid after its CompAck and treats a
second CompAck as unmatched. A tracker that moves into its CompAck-wait entry
takes the record along. When the node would end, it reserves an idle victim
tracker ahead of the P4 offer and of maintenance, in round-robin order over
the nodes, takes it one cycle later and ends one cycle after that, so every
later transaction of the line meets a live victim tracker. One victim parks
per cycle, a node holds at most one record, and a victim that would park on a
node that already holds one waits in its tracker. I/O trackers never hold a
record, and maintenance trackers and flush victims wait in their tracker.

A transaction makes up to three passes. The first, the filter pass, reads the
filter and LLC state, decides, writes the filter entry and sends the snoop. A
placement pass writes data that the tracker holds in its ingress line (a
WriteBack's data in its filter pass, EvictClean data after it arrives, and
data collected from snoops). A read pass serves a read whose data the home
supplies after the snoop answers. The tracker states are given in the
following table.

=========  =====================================================================
State      Meaning
=========  =====================================================================
Free       Entry holds nothing
Link       Accepted, CAM result pending
Wait       Queued behind another entry of its line
Vic        Victim waiting for the passed tracker of its line
Dbid       WriteBack waiting to send DBID
Data       Waiting for WriteData (WriteBack, EvictClean after DBID)
Ready      Pass offered to P0, with its phase (filter, placement, read)
Pass       Pass in P0 to P4
Snp        Waiting for the snoop engine to report every answer and data
Comp       Waiting to send Comp (upgrade, WriteUnique, forwarded ReadOnce)
Merge      Atomic or partial write waiting for the merge buffer's result
Post       Waiting for delivery, way locks and CompAck, or for the next pass
=========  =====================================================================

After the snoop answers a tracker with collected data makes a placement pass,
and a read that no owner forwarded then makes a read pass. A CleanUnique that
is an upgrade sends its Comp from the tracker, at once (CU1) or after its
placement pass (CU2). A CompAck is taken in any state after the filter pass,
because a forwarded line can reach the requester before the owner's SnpResp
reaches the home.

The filter pass of a read that expects a CompAck reserves the lowest free
CompAck-wait entry in its result cycle (P5), and writes the entry's index
(the tracker count plus the entry number, 48 to 55 in the full build) into
the read's CompData header, where the hit and
fill deliveries read it. A read whose last data beat has left the slice moves
its line into the reserved entry, which stays in the line CAM until the
CompAck arrives, and frees its tracker. At most one tracker moves per cycle,
and a tracker that does not move at once keeps its reservation. The
reservation is given back when the tracker completes without moving, for
example when the CompAck arrives before the last beat has left.

A read whose pass finds every entry live or reserved keeps its tracker until
the CompAck, and so do a read whose snoop asks an owner to forward and an
upgrade answered with Comp. The owner copies ``htid`` into the forwarded
CompData, and the tracker's Comp carries the tracker's index, so these reads
cannot move once that index has been sent. The last beat's report from the
egress names the CompData's index, and the tracker matches it against the
index each entry holds.

A CompAck is matched by its ``dbid`` against the index that each tracker
and CompAck-wait entry holds, and its ``src`` and ``txn`` must be those of
the read. Neither a tracker nor an entry takes another read while its
CompAck is owed, so the match is exact however many reads of one requester
and ``txn`` wait. A read that ends with a placement pass (a forward whose
copy came to the home) also waits for its CompAck after that pass, because
the line must stay in the CAM until the CompAck arrives.

A new request is compared with the requester and ``txn`` of every tracker
that holds a ReadShared, ReadUnique or CleanUnique whose completion has not
left in full, and a match is logged as protocol error 6. Such a read is one
that is queued, has not passed, waits for a later pass or for its Comp, or
still sends its CompData. A read whose snoop asks an owner to forward is
left out while the snoop is open and once its answer reports the forward.
CompAck-wait entries are never compared, because their data has left. A WriteBack sends
DBID when it becomes active and is offered for its pass after its WriteData
has arrived.

A tracker whose requester is snoop-disabled while the tracker is live marks
that requester as disabled until the tracker frees (HN-R23). SNP_DISABLE is
cleared only by reset, so the mark matters only for the cycles before the
register block shows a bit that the slice set itself. A request of a marked
requester that has not made its decision pass ends without one when it
becomes ready, and a read that has passed ends without its read pass. A
WriteBack that has not sent DBID or received its WriteData is still placed
poisoned, and data that the snoops of a read or Atomic collected is still
placed. An Atomic whose requester is disabled while it waits for WriteData
releases its merge buffer entry at once and places what its snoops collected
without its merge (HN-R28).

A read whose snoop completes with a silent target, a poisoned line and no
forward holds its read pass for 1,536 to 2,048 cycles, counted in ticks of 512
cycles shared by every entry, and ends without it if its CompAck arrives
before or during that time, because the silent owner may have forwarded the
line (HN-R26). The slice egress drops every response and CompData addressed
to a disabled core at the head of its queue, a CompData whose first beat has
left excepted.

The tracker offers one pass to P0 per cycle. Stored ready entries go first,
victim trackers ahead of the others, then the request that arrived in the
previous cycle once its CAM result is known to be clean, and then the request
arriving in this cycle, which is offered speculatively. The CAM result of a
speculative pass is registered, and on a match the pass is killed in P1 and
becomes an aborted pass that applies only its error actions. A stored entry is
picked one cycle before it is offered, so that its request is read from the
table at a registered index (section 6.1). It is therefore offered one cycle
after it becomes ready, with one exception. When no entry is ready, the
request in its link cycle is picked, because an offer that the pipe does not
take leaves it ready in the next cycle, and it is then offered in that cycle.
Without this, a request that was linked in an odd cycle would not yet be a
candidate in the next even cycle, and that slot would go unused whenever the
request arriving then cannot be offered speculatively (its set is busy, for
example). The linked and speculative offers carry their own copy of the
request and are not delayed, so the first pass of an unloaded read is not
affected. DBID and tracker Comp responses are picked in the same way and
leave one cycle after their entry asks for them.

The set interlock can keep a stored entry back in exactly the cycles in which
the round robin reaches it, for example when an entry of the same LLC set
issues just before it, and nothing would then bound the entry's wait. An entry
in Ready that the round robin passes while its set is busy, or that is
dropped as the candidate before it is taken, is therefore marked as starved.
Starved entries are picked ahead of the others, after the victim trackers,
and a starved candidate keeps its place while its set is busy. The busy sets
clear within four cycles of the last pass to the set, and no pass to that set
can issue meanwhile, so a starved entry is offered as soon as its set is free
and then waits only for the pipe to take it. Entries that are not starved
keep the plain round robin.

The tracker offers a pass only when the pipe can take it, and every offer is
taken in the cycle it is made. The pipe publishes three signals that do not
depend on the offer (section 5.2), and the tracker decodes the pass kinds of
each of its three sources with the package function ``pass_kind_of`` and
checks them against those signals before the select. A source that lacks one
of these pipe resources holds back the sources below it, so no pass is taken
out of its order. The select's output therefore goes to the pipe only, and the
entries are updated from a path that stays inside the tracker.

A port may stop consuming DAT or RSP for as long as it likes, so the slice
egress also publishes, per port, whether one more CompData line
(``dat_room_i``) and two more responses (``rsp_room_i``) fit in the crossbar
link for that port. Both are registered in the egress and count every
commitment up to the previous cycle. A pass fits only when the pipe resource
and the room of its requester are both there, and the tracker checks this
exactly for each of its three sources. A stored entry is a candidate only when
its requester has room for every kind of pass that its operation and phase
allow next, which is a line for a read pass, an atomic's fetch or its
placement, and a response slot for the decision pass of an EvictClean or an
atomic. The stored candidate therefore always has room. A linked request whose
requester lacks room is not offered and becomes ready in its entry, and an
arriving request whose requester lacks room is not offered speculatively, so
a port without room never holds back a pass of another requester. An entry that waits for room does not
count as waiting in the starvation marks, so it is neither marked starved nor
kept as a starved candidate.

DBID and tracker Comp responses leave through one response register. Only
entries whose requester has RSP room are candidates, and the register is
offered on ``rsp_valid_o`` only while its entry still asks for the response,
because a victim hold, a disabled requester or a full merge buffer can take
the request back. A response takes effect when the egress takes it
(``rsp_valid_o`` and ``rsp_ready_i``), and only then does its entry leave the
Dbid or Comp state and a merge take its merge buffer entry. The egress holds
``rsp_ready_i`` low while the target has no room. A response that is not
taken is replaced by the next candidate in the following cycle, and its entry
stays a candidate, so a port without room holds back no response to another
port. The interface specification orders no responses of different
transactions of one requester, and the Comp of a WriteUnique is asked for
only after its WriteData has arrived, which follows its DBID.

Each pass reads the 16-bit way-lock mask of its set from the trackers. A
locked way is not replaced, and a pass that would read or write a locked way
aborts and is replayed.

5.2 Home pipeline
-----------------

Each transaction makes one pass through the pipeline, in which all tag and
filter state of its line is read, decided and written. Data that arrives later
(memory fill, snoop copy, merged write) is written into the data array through
a deferred slot at the locked way, with no second tag pass. The stages of a
pass issued in cycle *t* are given in the following table.

======  ======  ==============================================================
Stage   Cycle   Work
======  ======  ==============================================================
P0      t       Issue, LLC and filter RAM read (even cycle), CAM compare starts
P1      t+1     RAM output, speculative pass killed on a CAM match
P2      t+2     RAM output register, SECDED decode
P3      t+3     Corrected row, tag compare, way-lock mask, victim candidates
P4      t+4     Decide, victim way registered at the end of P3
P5      t+5     Tag and filter row write (odd cycle), data array slot A
slot B  t+6     Data array slot B
P6      t+6     Data RAM output
P7      t+7     Data RAM output register
P8      t+8     Correct and deliver
======  ======  ==============================================================

The tag and filter arrays are one-port RAMs without a write mask, so every
pass reads the whole set row and writes it back. Each macro takes one
operation per cycle, and its two-cycle read latency is the macro access plus
an output register (HN-R9). Passes issue on even cycles and write on odd
cycles, which gives one pass every two cycles. A free-running phase flop,
reset to even, gives the parity. A pass is not issued while an earlier pass
to the same LLC set or the same filter set is in P1 to P4, which means
checking the two older passes, and there is no bypass. The filter set index
holds every LLC set bit in every build, so the filter compare never blocks a
pass that the LLC compare allows, and the tracker checks the LLC sets only.
The interlock is applied by the tracker against ``busy_set_o``, and P0
asserts that no pass it takes meets a busy LLC or filter set.

P0 takes every pass that the tracker puts on ``iss_valid_i``. The tracker
decides from the signals in the following table, none of which depends on the
pass offered, so the decision is not looped through the pipe's decode of the
offer.

==================  ===========================================================
Signal              Meaning
==================  ===========================================================
``iss_ready_o``     Initialization done and an even cycle
``iss_egr_ok_o``    A CompData egress line is free for a read or an atomic's
                    placement pass
``iss_rsp_ok_o``    A response slot is free for an EvictClean or another pass
                    that completes in the pipe
``busy_valid_o``,   LLC sets of the passes in P1 to P4
``busy_set_o``
==================  ===========================================================

The data array is one-port as well. Slot A (odd) belongs to the pass in P5.
Slot B (even) serves a pending correction write-back first, and then fills and
buffered writes in alternation. Slot-B work is decided in the odd cycle three
cycles before its slot. A pass that reads a data way locks it from P4 until
its read and any correction write-back are done (HN-R3).

P0 issues a read only when a CompData egress line is free for it beyond the
lines already reserved. The room published on ``iss_egr_ok_o`` and given to
the fills is registered from the egress free count and the lines taken in the
cycle before, so a line that the egress frees is seen a cycle later and the
room is never overstated. The read holds that line from P0 until its last beat
has left, about ten cycles, so one pass every two cycles needs five lines, and
the egress holds six (``EgrLines``). The reservation is released in P3 unless
the pass shows an unlocked hit, the one case that delivers in P8. A fill that
waits for the egress keeps one line for itself, because a new read is then
issued only when one more line is free. Fills therefore take priority over new
reads, and hits cannot starve memory data. The placement pass of an atomic
takes an egress line at P0 in the same way, for its one-beat CompData. Hit
lines and atomic CompData are pushed into the egress in even cycles, each in
the P8 of its own pass, and fill lines in odd cycles.

A fill is taken in an odd cycle, which also starts its read-buffer read for
the LLC copy. When ``crw_mem`` offers the line with the fill, it is pushed
into the egress in the cycle it is taken. Otherwise it is pushed two cycles
later with the read-buffer data. A fill that arrives with its line while the
push slot belongs to a fill taken two cycles earlier waits for the later push.
A fill pushed at once keeps its header poison for the LLC copy, because the
header table is then looked up for the next fill.

The link of a slice buffers its RSP and DAT for every port in one buffer per
channel, and a port may stop consuming for as long as it likes. The slice
therefore commits a message to a port only when the link is known to have
room for it (``crw_slice_egress``), and data that cannot be committed stays
where it is, in the LLC, the memory read buffer or the tracker. The data
egress FIFO and the RSP queue, which lie between the commitment and the link,
then send their heads in the cycle they are presented, so a port that stops
consuming never holds back a message to another port. The link buffer of each
channel holds entries of each port's own and a shared part (section 4.1).

For every port and channel the egress counts the entries owed to the port,
which are those committed and not yet credited back by the link. More entries
fit a port when its count stays within its own entries, or within its most
entries while the shared part used by all ports (the sum of each count above
its own entries) stays within the shared part. The events that change the
counts are given in the following table.

==============================================  ==========  ====================================
Event                                           Change      Port
==============================================  ==========  ====================================
Pass at P0 with ``pass_kind_of().egr``          +2 DAT      ``req.src``
Fill taken by the pipe                          +2 DAT      Requester of the fill's tracker
End of a line reservation                       -2 DAT      Port of the reservation
Line pushed into the data egress FIFO           +1 or +2    ``tgt`` of the line header
Pass at P0 with ``pass_kind_of().rsp``          +1 RSP      ``req.src``
Pipe reservation cancelled (``rsp_cancel_o``)   -1 RSP      Port of the reservation
Tracker response taken into the RSP queue       +1 RSP      ``tgt``
Link credit (``dat_credit``, ``rsp_credit``)    -1          Port of the bit
==============================================  ==========  ====================================

A pass's line reservation ends in its P8 (``PassHold``, 8 cycles after P0),
the cycle of its push, unless the pass outcome registered out of P4
(``PassResult``, 5 cycles after P0) shows that the pass delivers nothing in
P8, in which case it ends with the outcome. It is kept to P8 for a completed
read that expects its data and no fill and for an atomic's placement, which
are the passes that can deliver in P8. A fill's reservation ends at its
push. Fills are pushed in take order, in their take cycle or two cycles later
and always in odd cycles, while passes push in even cycles, so each push in an
odd cycle ends the oldest fill reservation. A push that the merge buffer
claims ends its reservation and adds no beats, because it never reaches the
link. A fill pushed in its take cycle is counted as a line reservation like
the others. Pipe reservations end in pass order, so a
four-entry FIFO of their ports tells whose reservation a cancel or a
completion ends.

The room outputs ``dat_room_o`` and ``rsp_room_o`` hold one bit per port and
are registered from the next counts, so the room of a cycle includes every
commitment of the cycle before. A DAT bit is set while one more line fits,
because passes issue in even cycles and fills are taken in odd cycles, so at
most one line is committed in a cycle. An RSP bit is set while two more
messages fit, because a pipe reservation and a tracker response can commit in
the same cycle. A tracker response is taken only while the RSP bit of its
target is set.

The pass outcome, the push and the pipe cancel arrive late in the cycle, so
the end of a line reservation, the beats of a push and a cancelled pipe
reservation are registered and reach the counts one cycle after the event.
A line is therefore given back one cycle late, and a push's beats are counted
together with the end of its reservation, which holds at least as many. The
counts are never below the entries owed, and the room is late only in giving
entries back.

Each count and its room are kept by ``crw_port_count``. The shared part used
is held as a running count, which changes every cycle by the change of each
port's count above its own entries and by the growth of the at most two ports
that gain entries. That growth is registered apart and added in the next
cycle. The adds (the pass commitment, the fill take, the push and the
tracker's offer) arrive late in the cycle, so every next count, growth and
room that an add can give a port is computed from the registered counts, the
decrements and the loads, as is the shared comparison for every growth that
the adds can make. The adds then only select among these results. The link
credits are late too. They are taken into the own-part and most-entries tests
of their port, but the shared comparison of a cycle uses the counts before
that cycle's credits, so a credit that shrinks the shared part gives that
room back one cycle late. The shrink is summed from flops in the next cycle,
like the growth.

The data egress FIFO sends every beat in the cycle it is presented
(``egr_ready_o`` is tied high), because its lines were committed with room.
The RSP queue also sends its head in the cycle it is presented, for the same
reason. The egress counts the entries that the link holds for each port, for
the snoop-disabled cores and for the assertions. These two counters build no room
output (``RoomOut`` cleared), because only their counts are read. Assertions check that every
DAT beat and every response finds room in the link for its port, that every
commitment finds its room, and that every push finds the live reservation of
its port.

A snoop-disabled core is sent nothing more. From the cycle after the disable,
its counts are loaded from the entries that its link holds, with the one beat
that a started CompData can still send it, and its room bits are set from the
disable on. Its messages are dropped at the
head of the queues.

A pass that lacks a resource found only in P4 aborts, and the tracker replays
it later. The resources checked in P4 are a memory read slot for a miss, a
memory write-buffer entry for a dirty victim or a WriteBack that goes to
memory, a victim tracker for a filter eviction, and a slot in the four-entry
snoop queue for a pass that snoops. A read that has kept its egress line in
P3 and then aborts for a victim tracker or a snoop slot gives the line back
in P4. A read slot is
counted from the P4 decision until the fill is released, and a miss aborts
when all ``Cfg.MemRd`` slots are counted or the four-entry read queue toward
``crw_mem`` is full. A hit on a locked way also aborts. An EvictClean that
would install but finds no write-buffer entry for a dirty victim is answered
with Comp instead of DBID, because its data is optional. Its filter pass
installs nothing. The clean line is placed by a placement pass after the
WriteData arrives, and it is dropped when that pass finds no way or no
write-buffer entry for a dirty victim, or when the WriteData is cancelled. An aborted pass
writes its rows back unchanged except for its error actions, which every pass
applies whether or not it aborts (HN-R5). Single-bit errors are corrected, a
tag way with an uncorrectable error is written invalid, and a filter entry
with a parity error is rewritten in its safe form. The pipeline never stalls
on a resource, so a pass that a victim or a WriteBack needs is never blocked
by the pass that waits for it.

The filter entry written in a pass is the state that the line will have when
the tracker completes (HN-R7). The decisions themselves, and the states they
write, are those of the interface specification (sections 4.6 to 4.14).

5.3 LLC tags
------------

A tag row holds 16 ways of 46 bits each. The entry format is given in the
following table.

=================  =====  ==============================================
Field              Bits   Protection
=================  =====  ==============================================
tag[47:17]         31     SECDED over tag, valid and dirty
valid              1      SECDED
dirty              1      SECDED
check bits         7      Hsiao SECDED(40,33)
rrpv               2      One parity bit over rrpv and hint
hint               1      Same parity bit
parity             1
dirty shadow       1      Own parity bit
shadow parity      1
=================  =====  ==============================================

Victim selection, insertion, aging and the hint follow the interface
specification (section 4.11). The 16-way minimum of the effective RRPV is
computed in P3 and the choice is registered into P4. A tag double-bit error
is contained when the dirty shadow reads clean with good parity and
uncontained otherwise.

The errors that a pass finds are pushed in P3 as one record into a queue of
four records, which sends one event per cycle, lowest way first and, within a
way, the tag word ahead of the replacement and shadow bits. The record holds
the corrected tag of every way, so the event of a single-bit tag error carries
the line address. A double-bit error and a replacement or shadow error log
their set and way only. The filter uses the same record and queue
(``crw_err_queue``), with every double-bit error uncontained and the address
logged for a presence or owner error too.

A record is kept only while the queue holds fewer than four records and its
errors with the events still queued number at most 20. The lane sends one
event per cycle, so the last of those 20 is counted at most 25 cycles after
its pass found it in the filter unit tests (``dv/unit/sf``), within the 32
cycles of the interface specification (section 7.8). A record that finds the
queue full is dropped. Its errors are counted in P3, split into corrected and
uncorrected errors with a contained and an uncontained flag (``err_lost_t``),
and the count leaves the slice in the next cycle on a path of its own that
bypasses the queue (HN-R31). The count takes the popcount of the P3 error
bits, which already lies in the push decision, and one register.

The tag unit and the filter share their row pipeline (``crw_set_pipe``). It
holds the array and its port, the stage valids, the lookup fields from P1 to
P3, the hit compare, the P3 and P4 row registers, the P5 write-back and the
error records. Each unit adds its entry decoder and encoder, its lookup fields
(a type parameter), its victim choice and its update of the row.

The queue holds its head record in a register and the records behind it in a
ring of eight rows in ``crw_ram_1r1w``. A record goes straight to the head
register when no older record waits in the ring or is being read, and the
head is free or leaves in the same cycle. The next record is read in the
cycle in which the head sends its last event but one, so it arrives from the
array output register as the head leaves, and the events follow without a
gap. A head with one event starts the read as that event is sent, so one
cycle passes without an event before the next record. Reset empties the
queue and drops a record being read.

The replacement bias toward lines held in a private cache follows
*Inclusive, Exclusive, and Non-Inclusive Last-Level Caches*, section
"Back-invalidation is the price".

5.4 Snoop filter
----------------

The filter array is one ``crw_ram_sp`` of ``Cfg.SfSets`` rows, each holding
``Cfg.SfWays`` entries of 60 bits at full size. The entry format is given in
the following table.

=================  =====  ==============================================
Field              Bits   Protection
=================  =====  ==============================================
presence           16     One parity bit over presence and owner
owner state        2      none, unique, owned, unknown
owner core         4
parity             1
tag[47:18]         30     Hsiao SECDED(37,30)
check bits         7
=================  =====  ==============================================

An entry is valid while its presence vector is not zero. The row is read in
P0 beside the LLC tags, decoded and compared in P2, and registered into P3,
where the coherence decision (``crw_pipe_coh``) is made from the hit entry.
P3 also counts the sharers of every way, and P4 takes the minimum over the 16
counts, lowest way on a tie, as the victim of a full set. The P5 write
applies the decision on top of the repaired row: the hit entry is rewritten
or cleared, or a new entry goes to the lowest invalid way or to the victim.
An evicted entry's line, presence and owner go to a victim tracker in the
same cycle, and the owner decides which silent target of the
back-invalidation poisons the line.

Every pass repairs the row. A single-bit tag error is corrected, an entry
with a double-bit tag error is written invalid, and an entry with a presence
or owner parity error is written in its safe form (present in every core,
owner unknown, good parity), even when its presence read as empty. A pass
that finds a safe-form entry of another line, and takes no victim tracker
for itself, clears that entry and hands its line to a free victim tracker,
which invalidates it in every core. The entry may have been written in safe
form by this pass or by an earlier one. A pass of the entry's own line that
does not snoop (a placement, a WriteBack or an EvictClean) hands that entry
over in the same way (``handoff_own_i``), so the victim tracker follows the
transaction in the line order. Such a pass aborts when no victim tracker is
free, unless a victim tracker of its line is live (``line_vic_o`` of the
tracker, registered into P4), because that tracker waits for this transaction
and its own pass snoops every core. It cannot wait on a victim tracker, so the
victim pool cannot deadlock. When no victim tracker is free for an entry of
another line, that entry stays in its safe form, which a later pass into the
set hands over or the next pass for that line serves with broadcast snoops. An
entry whose line does not map to the
slice was empty before the error and is never handed over. Each error leaves
as one event on the filter source, lowest way first.

A cleared entry keeps its tag, so a parity error in it can give a safe-form
entry of a line that another way now holds. The hit compare in
``crw_set_pipe`` therefore lets each safe-form entry yield (``rd_yield_i``).
It hits only where no other way hits, the lowest of several safe-form hits is
kept, and the entries that yielded are cleared in the P3 row, so the pass
writes them back invalid and they are not offered for a hand-off. Clearing the
tag at invalidation would not help, because every tag value is a line of the
set. The tag unit ties ``rd_yield_i`` to zero.

5.5 Snoop engine
----------------

``crw_snp`` takes the snoop of a completed pass in P5 into a four-entry queue
and sends it as one multicast flit with the target vector when the slice link
has an SNP credit. Targets that are snoop-disabled are removed before the
flit leaves, and a set left with no target completes without a flit. The
engine keeps the state given in the following table for each of the 48
trackers.

=================  ==============================================================
State              Use
=================  ==============================================================
pending            Cores sent the snoop whose SnpResp is missing
announced          Cores whose SnpResp set ``copy``
received           Cores whose SnpRespData has arrived
forwarded          Some SnpResp set ``fwded``
poison             A silent target was the owner or may have held dirty data
owner, unknown     Owner recorded at the pass, or the safe-form entry
age                Timeout ticks since the flit left
=================  ==============================================================

A SnpResp is taken only from a pending target of a live set, and a SnpRespData
only from a pending or announced target whose data has not arrived, which is
then written into the tracker's ingress line. Neither is taken for the set
that times out in that cycle. Anything else is dropped and logged as a
protocol error (code 3). A set is complete when no answer is pending and every
announced data message has arrived. The engine then reports the tracker with
the forwarded, data and poison flags, one tracker per cycle.

A free-running counter ticks every ``Cfg.SnpTimeout`` / 8 cycles. A set still
missing answers on the ninth tick after its flit left has timed out, which
happens between 4,096 and 4,608 cycles after it left at full size. The lowest
timed-out set is handled each cycle: its silent targets count as having
answered SnpResp I with no data, its line is poisoned when a silent target was
the owner (for a back-invalidation, the owner of the evicted entry), had
announced data or the entry was unknown, a snoop error is logged with the
lowest silent core as syndrome, and the silent cores are pulsed on
``disable_set_o``. Every other set stops waiting for a core as soon as it is
disabled. Dropping a target clears its pending and announced bits and leaves
its received bit, so a SnpRespData of which only beat 0 has arrived counts as
no data and its later beat is refused. A tracker whose set completes poisoned
with no data collected places its ingress line poisoned, as a placement of its
own request, and a read then reads the line back, so the LLC or memory keeps
the poison for later readers. A home write is left out, because the line it
writes is poisoned anyway.

The register block shows a new SNP_DISABLE bit three cycles after the pulse,
so the slice holds the pulse for those cycles and treats the cores as
disabled from the pulse on. The held set leaves on ``sts_o.snp_disable_set``,
and the crossbar's retry manager and snoop slots of that slice use the same
view.

A disabled core's messages are dropped at the slice ingress and logged
(code 4). Its trackers stop waiting for CompAck, a WriteBack of it that is
waiting for DBID or WriteData is placed poisoned, an EvictClean of it is
treated as cancelled, and its CompAck-wait entries are released. Each read is
matched by its own index, so ending the reads of a disabled requester leaves
nothing to correct in its later reads. The clearing of the older-read counts
that HN-R22 added went away with the counts.

Protocol errors of the REQ, RSP and DAT channels can each arrive in every
cycle, up to three per cycle in one slice. ``crw_snp_prot`` registers each
channel's event on a lane of its own, which is protocol lane 5 for REQ and
lanes 6 and 7 for RSP and DAT, so no event waits and each keeps its details.
A request logs at most one event, with the lowest code that applies (the
disabled-core or atomic code of the ingress, then code 5 from the allocator,
then code 6 from the tracker entries). The snp unit tests ``prot_bursts`` and
``prot_limit`` check that every event leaves on its lane in order, with its
own details, within 29 cycles, the 32 of section 7.8 of the interface
specification less the three stages of the register block, and
``prot_limit`` does so with an event on every channel in every cycle.

5.6 Data path
-------------

The data array is four banks selected by set[1:0]. A row is one way of one
set, 512 data bits stored as eight SECDED(72,64) words plus three poison
copies read by majority, 579 bits in all. A correctable error is corrected on
delivery and the corrected line is written back through slot B. An
uncorrectable error poisons the delivered data and writes the line back
poisoned, so it is logged once. The read result leaves the array three cycles
after the access (RAM, output register, correction). The banks are built
without the output register of their wrapper, so the macro's own output
register gives the first cycle, and one output register after the bank mux
serves all four banks. Every slot A read
carries the line address with it (``dat_acc_t.line``), which is the pass
address for a hit and the tag unit's victim address for a victim, set/way,
flush or scrub read, so the error event holds the address as well as the set
and way.

The buffers of a slice are given in the following table.

====================  ==========  ====================  ===========================================
Buffer                Size        Storage               Use
====================  ==========  ====================  ===========================================
Ingress line buffer   48 lines    1R1W, bit mask        One line per tracker: DAT from the crossbar,
                                                        including old data that a snoop collects
                                                        for a merge, with its byte enables and
                                                        beat poison
Merge buffer          4 entries   Register files,       WriteData, old line and result of an
                                  SECDED                atomic or partial write, from its DBID
                                                        until its tracker frees (section 5.7)
Memory read buffer    32 lines    1R1W, bit mask        One line per outstanding memory read
Memory slot table     32 slots    Register file,        Line address of each read slot
                                  SECDED
Memory write buffer   16 lines    1R1W, bit mask, CAM   Lines being written to memory, with an
                                                        address CAM for the read-after-write and
                                                        write-after-write holds. It also holds
                                                        the beats waiting for W.
Egress FIFO           6 lines     1R1W and two line     CompData lines leaving at one beat per
                                  registers             cycle, bypassed when empty (HN-R12)
Correction queue      4 lines     1R1W and one row      Corrected or poisoned rows waiting for
                                  register              slot B
====================  ==========  ====================  ===========================================

The memory read and write buffers and the egress FIFO store each beat as four
SECDED(72,64) words, 576 bits per line, and a beat is written whole. The read
buffer is built as one RAM per beat, so that an R beat selects its RAM rather
than driving a 576-bit write mask. The ingress buffer is written under byte enables, so each byte is its own
SECDED(13,8) word and only the enabled bytes are written. The 32 enables and
the poison bit of each beat form one more SECDED(40,33) word, which every beat
write replaces, so a line takes 912 bits. Every read of a buffer corrects
single-bit errors and poisons the beat (or, for the ingress buffer, the line)
on a double-bit error, including one in the enables. Every read that finds an
error raises an error event. The merge buffer's protection is given in
section 5.7.

The ingress array is never reset. Two flops per line, reset to zero, record
which beats have been written since reset, and a beat 0 write clears the bit
of beat 1. A read of a beat whose bit is clear returns no enables and no
poison and counts no error, whatever the row holds. The bits are sampled in
the read cycle, like the row, so a read returns the line as it was before a
write in the same cycle and sees a write of the previous cycle.

The egress FIFO keeps the flit header, beat count and poison of every line
in a six-entry flop FIFO, which always presents its head. The data goes to
one of two line registers (slots) when no older line waits in the array and
a slot is free, counting a slot whose line leaves in this cycle. Otherwise it
goes to the array. A line is read from the array as soon as a slot is free,
and its slot is reserved at the read, so the slots always hold the two oldest
lines in order. Because the array is read only while both slots are taken,
a line read in cycle t is needed at cycle t + 2 at the earliest, when its row
arrives from the array output register and is sent from there while it is
written into its slot. The egress therefore sends one beat in every cycle
that it holds a line, one-beat lines included, because the link always has
room for its head (section 5.2). A push
into an empty egress presents its first beat in the same cycle, and a
one-beat line that leaves in its arrival cycle is not stored. A line written
into the array in cycle t can be read from cycle t + 1.

A correction write-back is queued with its set, way and tracker in a
four-entry flop FIFO and its row encoded in the same form as the data array
(eight SECDED(72,64) words and three poison copies). A row goes straight to a
head register when no older row waits in the array and the head is free or is
taken in the same cycle. Otherwise it goes to the array, and the next row is
read in the cycle in which slot B takes the head, so it reaches the array output register
two cycles later, which is the next slot B cycle, and is written from there.
The queue then presents its head in every slot B cycle in which it requests,
as the pipe requires. A bit flipped in the queue's array reaches the data
array with the row and is corrected by the next read of that row.

The data array's own events and the buffer events share the data lane of the
register block. The array owns the lane in the cycles it reports. The events
of the ingress buffer, the egress FIFO and the merge buffer (in that order when
several report in one cycle) wait in a four-entry queue for the free cycles.
The array reads only in slot A, so its events leave every other cycle of the
lane free, and the head of the queue waits one cycle at most in the slice. In
the unit alone the array may read in consecutive cycles, but each read that
finds an error needs a correction write, which is a cycle without a read, and
the correction queue holds four, so the head still never waits 16 cycles (an
assertion in ``crw_dat_err`` checks it). A buffer event that finds the queue
full, and every event of a cycle after the first, are counted by severity and
leave in the next cycle on the data source's lost-error path, as a dropped tag
record does. The read and write buffer events of ``crw_mem`` go out ahead of
the memory response errors through queues of two and four entries, and
write-buffer reads stop while an event waits.

``crw_mem`` issues each line as a two-beat INCR burst with one AXI ID per
outstanding transaction. The ID of a read is its read-buffer slot and the ID
of a write is its write-buffer entry. An error response on either beat of a
read poisons the whole line and raises one contained error event.

A fill is offered in the cycle after its last R beat is taken, while that
beat is still being written into the read buffer. A read-buffer read of the
slot in that cycle takes the beat and its poison from the write side, because
the RAM returns the old half. When the two beats of the line arrived in
consecutive cycles, the fill is also offered with its line, formed from the R
register and a copy of the first beat. That line is valid only while the R
register still holds the last beat, which is the first cycle of the offer
unless R stalls. A fill that cannot be offered at once is offered from the
read buffer after its last beat is written.

A fill is offered only while its tracker has room (``fill_room_i``, the DAT
room of the tracker's requester, from crw_trk). A filled slot whose tracker
has no room is left out of the fill arbiter, and the direct and early offers
check the room of their slot in the same way. The offer register holds the
fill until it is taken (``fill_valid_o`` and ``fill_ready_i``), and
``fill_valid_o`` is that register gated by the room of its tracker in the
same cycle, because the egress reserves the fill's line only at the take. An
offer whose room is lost before the take is withdrawn. Its slot goes back to
filled and is offered again through the arbiter from the read buffer, never
with its line, and the read-buffer rules above apply to it unchanged. A slot
enters the offer state at an offer and leaves it only at the take or the
withdrawal, so it is in that state exactly while the register holds it, and
nothing outside crw_mem changes before the take. A fill for a port that has
stopped consuming data therefore waits in the read buffer and holds back no
fill of another tracker. The tracker of every slot is read from the slot's
flops for this, and the room is one selection of ``fill_room_i`` per slot.

The line address of each read slot is held under SECDED(49,42) in a 32 x 49
register file (``crw_ram_1r1w`` held on macros), which gives the address two cycles after it
is asked for. The file has one read per cycle, given in this order: a
read-buffer read looks up its slot, so that a buffer error carries the line
address, then a response error waiting for its address, then a slot waiting
for AR. A waiting slot's address goes into a three-entry AR queue, and a
lookup is made only while the queue has room for it and for the lookups
already in flight, so AR can issue one line per cycle from the queue. A read
that arrives with no hold and nothing waiting still loads AR in the cycle it
is accepted. A response error waits with its slot and response in a
two-entry queue, and the line's fill is not offered until its address has
been read, because a slot that is freed and taken again would give the new
line. Such a line is offered through the fill arbiter, a few cycles after its
last beat, and never early or with its line. A single-bit error in the table
is corrected and logged as a corrected error with the line address. A
double-bit error found by the lookup for AR sets a poison flag of the slot,
because the AR may go to another line, so the fill is delivered poisoned on
both beats and the error is logged once as contained, with no address. A
double-bit error found by another lookup leaves the data alone and drops the
address from the event it serves. Both use syndrome 0x48. Table events wait in
a two-entry queue, and because the lookups cannot be stopped, an error that
finds it full is counted past the queue in the next cycle, on the memory
source's ``err_lost_t``, as the tag, filter and data errors are. The
tracker index of each slot stays in flops, because a fill can be offered in
the cycle after its last beat for any of the 32 slots.
The table, its lookups, the response error queue and the read side's error
queues are held in ``crw_mem_tab``, and ``crw_mem_rd`` keeps the slot states,
AR issue, the read buffer and the fill offer.

The write buffer also holds the beats waiting for W. A beat is read two
cycles before it can leave, decoded, and sent from the read itself when the
two W head registers are empty, or else placed behind them. A read is made
only while the beats in the head registers and in the RAM read, less a beat
that leaves in that cycle, are fewer than two. W therefore carries one beat
per cycle while WREADY is held, and a beat that arrives while WREADY is low
always finds a head register free. A reset clears the head count and the
reads in flight, so the beats of a read made before the reset are dropped
with the rest of the write buffer.

5.7 Atomics and merges
----------------------

An Atomic, a WriteUniqueFull and a WriteUniquePtl make their filter pass like
any request. The pass sends the invalidating snoop of the interface
specification (sections 4.9 and 4.10) and clears the filter entry. A
misaligned Atomic, or one with an undefined operation, takes the error path of
an undefined request instead: the pass sends Comp with RespErr and the slice
ingress logs the protocol error (code 2 or 1) as the request arrives. After
every snoop answer the tracker sends DBID.

A WriteUniqueFull writes its two WriteData beats into its ingress line, and a
placement pass then writes the line into the LLC way on a hit and to memory on
a miss. The tracker sends Comp after that pass.

An Atomic or a WriteUniquePtl takes one entry of the slice's merge buffer
(``crw_dat_mbuf``) with its DBID, and the DBID waits while all four entries are
taken. The WriteData is written into the entry and never into the ingress
line, which may hold old data that a snoop collected. A read pass then fetches
the old line. When a snoop collected it, the pass reads the ingress line, and
otherwise it reads the LLC on a hit or memory on a miss like any read, without
allocating. The CompData line of that read is claimed by the merge buffer
before it reaches the egress. ``crw_atom`` takes the old line and the WriteData
from the entry and writes the result back into it, together with the old
value formatted as the CompData beat. The tracker then makes the placement
pass, which reads the result from the entry in place of the ingress line and
writes it to the LLC way or to the memory write buffer in P5. An atomic's
placement pass also takes an egress line at P0 like a read, and its P8 pushes
the CompData beat from the entry, so the CompData leaves only after the result
has been placed and its wait is bounded by the pass order. A placement pass
that aborts in P4 gives the egress line back and is replayed. The tracker
waits for the CompData to leave before it frees. A WriteUniquePtl sends its
Comp after the placement pass, and the entry is released when the tracker
frees.

When the filter pass of an atomic or a WriteUniquePtl finds a possibly dirty
tag double-bit error, the poison of that pass is owed to the old line. A read
of the LLC or memory carries it in the delivery header, and an old line that
a snoop collected takes it in P5 as the merge buffer reads the ingress line.
Either pass clears the owed bit, and so does the tracker freeing, because a
read whose data an owner forwards makes no later pass.

Atomics and partial writes to different lines overlap in the pipeline, with at
most four between DBID and placement in each slice. The line CAM orders those
to one line.

The merge is made in the merge buffer, not in the tracker's ingress line. An
atomic's result depends on both the old line and the operand, so the two must
be held apart until the unit has read them, and the ingress line can hold only
one of them in each byte. A merge in place would also need a second write port
on the ingress buffer for an old line that comes from an LLC hit or a memory
fill. The merge buffer instead keeps its lines in two register files, which
fit the cell and timing budgets (section 8.4). Four entries are kept, because
an atomic makes three passes and so cannot reach the pass rate with any number
of entries. The storage is given in the following table.

==================  ============  ===================  ==========================================
Storage             Wrapper       Rows x bits          Contents
==================  ============  ===================  ==========================================
WriteData files     crw_ram_1r1w  2 of 4 x 320         One file per WriteData beat, each row
                                                       four SECDED(80,72) words of 64 data
                                                       bits and their eight byte enables
Line file           crw_ram_1r1w  4 x 576              Old line, then the result, as eight
                                                       SECDED(72,64) words
Hold queue          flops         2 x 512              Ingress old lines that meet an egress
                                                       claim or a line already held
Entry fields        flops         per entry            Tracker, request fields, valid and state
                                                       flags, beats received, poison, 64-bit
                                                       CompData value
==================  ============  ===================  ==========================================

An old line arrives in cycle a, as an egress claim or as the ingress line read
two cycles earlier. The line file's write port serves the egress claim first,
then the oldest held line, then an ingress line, then a result. An ingress
line that meets an egress claim, or finds a line already held, goes to the
hold queue, and the oldest held line is written in the next cycle that has no
egress claim. Each such meeting uses up two entries whose old line has not
arrived, and the buffer shows no free entry to the tracker while a line is
held, so no more than two lines (half the entries) are ever held and the
queue of two cannot overflow (``a_hold_room``). A merge that waits for its
DBID waits for those cycles too. The entry is ready from the cycle after its
line is written. The files
return a row two cycles after the read, and a read in the same cycle as a
write of that row returns the old row, so a line is never read before the
cycle after its write.

A ready entry is issued in cycle i when the placement reads leave the line
file's read port free. Both rows of the entry are read, and the unit takes
them in cycle i + 2. Its result is written in cycle i + 4 unless an old line
takes the write port, and then waits in the unit's second stage. At most two
operations are in flight, so a waiting result never blocks an operation
leaving the files. The entry reports done in the cycle its result is written,
and its placement pass reads the line file in P3 with the data two cycles
later, as from the ingress buffer. With an old line that arrives in cycle a
and meets no other write, the entry is done in cycle a + 5, two cycles later
than when the entry was held in flops. Those two cycles are the register
files' read. The CompData value is 64 bits and is taken in the cycle the
placement pass pushes it, so it is kept in flops.

The tracker makes the read pass only after the last WriteData beat has been
written, so the old line always arrives after its operand, and the operand's
rows have been written several cycles before the entry can issue. When the
requester is snoop-disabled and no WriteData comes, the entry's beat flags
stay clear, the unit sees no byte enables, and the tracker has poisoned the
line. A read pass that aborts in P4 has already read the ingress line in P3,
and that line is taken as the old line, which a replayed pass reads again
unchanged and the buffer then ignores. A placement pass that aborts reads the
result and leaves it in place for the replay. A reset clears every entry, the
hold queue, the operations in flight and the reads in flight. The files are
not reset, and a row is read only after the entry's flags show it written.

Both files are encoded on the write and corrected on every read, as the other
line buffers are. A beat that never arrived is not checked. A double-bit error
in either row of an operation poisons its result, and for an atomic also the
CompData value, which is taken from the same result. A double-bit error in the
line row read by the placement pass poisons the placed line. Every read that
finds an error sends one event into the data unit's buffer error queue, with
the entry in ERR_LOC.SET, and an event that finds the queue full is counted
past it. The decoders sit between the files' output registers and the unit's
first stage, so the merge takes no extra cycle.

The unit is a two-stage pipeline with a valid and ready handshake at each
end, and it accepts one request per cycle. The 64-bit add and compares are
split at bit 32, because one 64-bit add or compare takes about half of the
2,500 ps cycle at the slow corner and the operand select and line update
would not fit around it. The stages are given in the following table.

=======  ===================================================================
Stage    Work
=======  ===================================================================
1        Old value and operands selected by the byte offset, low 32-bit sum
         and compares, misalignment and opcode checks. A merge forms the
         merged line and its poison here.
2        High 32-bit sum and compares with the low results, the result of
         the operation, and the result placed into the line. The old value
         is formatted as the CompData beat.
=======  ===================================================================

A misaligned atomic or an undefined opcode passes the old line through with
``out_write_o`` clear. A failed compare-swap writes the old line back
unchanged. The ports are given in the following table.

======================  ===  ===========  ===========================================
Signal                  Dir  Type         Description
======================  ===  ===========  ===========================================
``in_valid_i``          in   logic        Request valid
``in_ready_o``          out  logic        Request taken
``in_merge_i``          in   logic        WriteUniquePtl merge, else atomic
``in_trk_i``            in   dbid_t       Tracker, returned with the result
``in_line_i``           in   line_t       Old line
``in_poison_i``         in   logic        Old line poisoned
``in_op_i``             in   atom_op_e    Atomic operation
``in_dw_i``             in   logic        64-bit operand
``in_offset_i``         in   logic [5:0]  Operand byte offset in the line
``in_wdata_i``          in   line_t       WriteData (beat 0 for an atomic)
``in_be_i``             in   line_be_t    Merge byte enables
``in_wpoison_i``        in   logic [1:0]  Merge WriteData poison per beat
``out_valid_o``         out  logic        Result valid
``out_ready_i``         in   logic        Result taken
``out_merge_o``         out  logic        Result of a merge
``out_trk_o``           out  dbid_t       Tracker
``out_line_o``          out  line_t       Line to write
``out_poison_o``        out  logic        Its poison
``out_write_o``         out  logic        Line must be written
``out_old_o``           out  beat_t       CompData beat data, old value in the low
                                          bits
``out_old_be_o``        out  beat_be_t    CompData byte enables
``out_old_poison_o``    out  logic        CompData poison
``out_misaligned_o``    out  logic        Misaligned atomic, nothing written
``out_bad_op_o``        out  logic        Undefined opcode, nothing written
======================  ===  ===========  ===========================================

5.8 Maintenance
---------------

After reset the slice walks every filter set, one set per cycle, and writes
it empty before the crossbar sends any credit. The LLC tag sets are written
invalid in the first 2,048 cycles of the same walk.

Maintenance commands and the patrol scrubber make their passes through the
victim pool. The command walker (``crw_mnt_cmd``) and the scrubber
(``crw_mnt_scrub``) ask for a victim tracker of a given kind, the scrubber
first, and ``crw_trk`` grants at most one per cycle. A grant takes the
highest idle victim tracker, is given only in a cycle with no pass in P4
(such a pass may claim the registered free tracker), and never takes the
last idle tracker, so that filter evictions and the entries handed over by
the filter walk always find one. The pass kinds are given in the following
table.

==================  ===============  =============================================
Kind                Address          Pass
==================  ===============  =============================================
Clean, Inv,         Range line       The filter pass sends SnpClean to the
CleanInv                             owner, or SnpMakeInvalid or SnpInvalidate
                                     to *P* (every core for an unknown entry),
                                     and writes the entry with the owner
                                     removed or clears it. A dirty LLC line is read to
                                     memory for a clean, and the way is cleaned
                                     or invalidated. Collected data is placed
                                     by a placement pass that writes memory and
                                     invalidates an LLC hit.
WayClean, WayInv,   LLC set, way     The tag unit offers only the named way as
WayCleanInv                          a victim candidate. A dirty line is read to
                                     memory for a clean, and the way is cleaned
                                     or invalidated.
SfWalk              Filter set       The lowest entry of the slice is cleared
                                     and handed to a victim tracker as a flush
                                     victim. The tracker passes again while the
                                     set holds more.
FlushVic            Line             SnpInvalidate to *P*, placement as for a
                                     range line.
LlcWalk             LLC set          One unlocked dirty way is read to memory
                                     and invalidated together with every
                                     unlocked clean way. The tracker passes
                                     again while dirty or locked ways remain.
Scrub               Filter set       Filter set *k* mod ``Cfg.SfSets``, LLC set
                                     *k* mod ``Cfg.LlcSets`` and the data of way
                                     *k* / ``Cfg.SfSets``, read when that way is
                                     valid and unlocked.
==================  ===============  =============================================

Range lines and flush victims are placed in the line order like filter
victims (section 5.1), except that a WriteBack or EvictClean that has sent
DBID counts as passed, so the command waits for its data. The other kinds
act on a set or way and take no place in a line order. They hold back no
request, so while a victim tracker is free they take turns with the requests
at issue instead of going ahead of them as the other victim trackers do. A set/way pass that finds its
way locked aborts and is replayed.

The maintenance decisions are made by ``crw_mnt_dec`` beside the request
decisions, in P3 for the snoop and filter entry and in P4 for the tag,
data and memory. A data read of a maintenance or scrub pass uses slot A as
a hit read of its victim-pool tracker and locks the way until the read and
any correction write-back are done. The pipeline recognizes such a read by
its tracker number and sends the line to memory through the victim write
queue, or drops it for a scrub. The scrub read therefore corrects the way in
place through the data unit's correction write-back, and the errors are
logged by the units that find them like those of any other pass.

A range command steps one aligned group of eight lines per cycle. Each group
holds exactly one line of every slice, because the lowest field of the slice
hash is the line's offset in the group, so the slice's line is found from the
hash of the group address without a search. A flush first walks every filter
set, waits until every walk and flush victim tracker has completed, and then
walks every LLC set. A command ends with one ``mnt_done`` pulse once its walk
has made every request and no tracker of the command is live. A set/way
command that names another slice ends at once.

The scrubber counts SCRUB_INTERVAL cycles between passes while it is
enabled. A pass that falls due while the previous one still waits for a
tracker is not added, and the count *k* advances only when a pass is
granted.

A filter walk pass hands its entry to the free victim tracker that
``crw_trk`` registers for the P4 decision. When none is free, the walk
tracker takes the entry itself and becomes its flush victim, and once that
victim has completed it returns to the walk of the same set. The walk
therefore never waits for a second tracker, which a build with a
one-tracker victim pool (``CrwCfgSmall``) does not have.

Walk, set/way and scrub trackers take turns with the requests at issue only
while a victim tracker is free. When none is free, every victim tracker goes
ahead of the requests, as a line victim does. Without this, a one-tracker pool
can hold the walk tracker back for good. The requests that need a filter
victim abort in P4 and are ready again within five cycles, and a request of
another set wins the round robin each time the set interlock keeps the walk
tracker out. The walk then never passes, and neither the victim tracker nor
the general trackers are freed (HN-R24). A maintenance pass that goes first in
this way takes at most one issue slot in five, because it offers its next
pass only after the result of the last.

The command times measured on the full build are given in the following
table, from MNT_CMD to DONE as seen by the polling test. They were taken by
``make test`` (the tests named) on the design before the walk tracker could
take its own entry, and they have not been measured again since that
change.

===============================================  ===========  =========================
Command                                          Cycles       Test
===============================================  ===========  =========================
Set/way command, any slice                       68           ras_mnt_cmd_rules
CLEAN_RANGE of 4,096 lines, cores 0 to 11 busy   1,804        mnt_range_traffic
FLUSH of an empty cache                          20,396       ras_mnt_cmd_rules
FLUSH, cores 0 to 11 busy                        38,764       mnt_flush_traffic
FLUSH, all 16 cores busy                         71,188       mnt_reset_during
===============================================  ===========  =========================

5.9 Registers
-------------

``crw_ras`` is one block beside the crossbar. It holds the registers of the
interface specification (section 7), one error record and six counters per
slice, and the interrupt. Its parts are given in the following table.

==============  ==============================================================
Module          Function
==============  ==============================================================
crw_ras         Address decode, configuration and maintenance registers,
                IRQ_STATUS, SNP_DISABLE, read mux and outputs to the slices
crw_ras_apb     APB4 handshake, request capture and registered response
crw_ras_err     Error record, counters and threshold compare of one slice
crw_ras_pkg     Offsets, field positions and register types
==============  ==============================================================

An APB access passes through four registered stages: capture in the first
access cycle, decode, execute and response. The execute stage writes the
register and reads the addressed value in the same cycle, and the response
stage ORs the read data of the global registers and the eight records. PREADY
is asserted in the fifth cycle counted from the setup phase, which leaves the
limit of 16 cycles for later pipelining. Only one access is in flight, because
APB4 has no overlap.

Each slice presents eight event lanes, one per source and two more for the
protocol source. ``crw_ras_err`` registers them at the slice edge, picks the
record candidate (most severe, lowest lane) and sums the lanes of each source
in the next stage, and updates the record and counters in the third. The
lost-error count of each source is registered with the lanes, added to the
source's counters and set against the lanes as one more record candidate,
behind the lane of its own source and ahead of the next source, with syndrome
0x80 and no location. Every source has its own counter. The protocol counter
can grow by three in a cycle and a tag counter by up to 49. The CE compare
adds the cycle's increment to the counter value after the register write of
that cycle and checks that the threshold lies within it, so a written value
and a same-cycle error are judged together.
The status pulses reach IRQ_STATUS one cycle later and ``irq_o`` one cycle
after that, about six cycles from the slice output to the pin.

The outputs to the slices (``ras_ctl_t``, ``part_cfg``, ``io_part``) are flop
outputs, and ``slice_sts_t`` is registered on entry. The range and set/way
fields of ``ras_ctl_t`` are loaded when a command starts and hold while it
runs. ``mnt_start`` is a one-cycle pulse. Each slice answers a command with
one ``mnt_done`` pulse, and MNT_STATUS.BUSY clears one cycle after the last
one. ``scrub_interval`` is sent with the minimum of 16 already applied.

=================
6 Unit interfaces
=================

Every module imports ``crw_pkg``, takes ``Cfg`` as its first parameter and
request and response structs as type parameters with ``crw_pkg`` defaults,
and has the clock ``clk`` and the active-low asynchronous reset ``rst_n``.
Port names end in ``_i`` or ``_o``. Derived widths are local parameters
computed from ``Cfg``.

6.1 crw_trk
-----------

The tracker has the type parameters ``req_t``, ``rsp_t``, ``pass_req_t`` and
``pass_res_t``. Its ports are given in the following table.

======================  ===  =====================  =========================================
Signal                  Dir  Type                   Description
======================  ===  =====================  =========================================
``slice_id_i``          in   logic [2:0]            Slice number
``disabled_i``          in   core_vec_t             Snoop-disabled cores
``req_valid_i``         in   logic                  REQ ingress, sunk in the cycle it is valid
``req_i``               in   req_t                  Request flit
``rej_valid_o``         out  logic                  Request rejected this cycle
``rej_o``               out  retry_rej_t            {src, txn, pool} of the rejected request
``grant_pend_i``        in   logic [1:0]            Grants pending per retry pool
``reserve_o``           out  logic [1:0]            Entry reserved, one pulse per reservation
``unreserve_i``         in   unreserve_t [1:0]      Reservations given back per pool, 0 to 4
``ack_valid_i``         in   logic                  CompAck received
``ack_src_i``           in   node_id_t              CompAck source
``ack_txn_i``           in   txn_id_t               CompAck transaction ID
``ack_dbid_i``          in   dbid_t                 CompAck index, tracker or CompAck-wait
``wdata_valid_i``       in   logic                  Both WriteData beats are in the buffer
``wdata_trk_i``         in   dbid_t                 Tracker of the WriteData
``wdata_cancel_i``      in   logic                  WriteData was cancelled
``iss_valid_o``         out  logic                  Pass offered to P0, independent of ack
``iss_o``               out  pass_req_t             Offered pass
``iss_ack_i``           in   logic                  Pass taken into P0
``dat_room_i``          in   port_vec_t             One more CompData line fits, per port
``rsp_room_i``          in   port_vec_t             Two more responses fit, per port
``fill_trk_i``          in   dbid_t                 Tracker of the fill offered by crw_mem
``fill_src_o``          out  node_id_t              Requester of that tracker
``fill_room_o``         out  logic [48]             DAT room of each tracker's requester,
                                                    set for victim trackers
``busy_valid_i``        in   logic [1:0]            Older passes in P0 to P4
``busy_set_i``          in   llc_set_t [2]          Their LLC sets
``kill_valid_o``        out  logic                  Speculative pass hit the CAM, kill in P1
``kill_trk_o``          out  dbid_t                 Tracker of the killed pass
``lk_set_i``            in   llc_set_t              Set whose lock mask is wanted
``lk_mask_o``           out  llc_way_vec_t          Locked ways of that set, combinational
``res_valid_i``         in   logic                  Pass outcome, registered out of P4
``res_i``               in   pass_res_t             Outcome
``res_fwd_i``           in   logic                  The pass sent a forwarding snoop
``hold_set_o``          out  logic                  CompAck-wait entry reserved in this cycle
``hold_trk_o``          out  dbid_t                 Tracker of the reservation
``hold_dbid_o``         out  dbid_t                 Index of the reserved entry
``vic_addr_i``          in   addr_t                 Line of the filter entry evicted in P5
``vic_targets_i``       in   core_vec_t             Its presence
``vic_free_o``          out  logic                  A victim tracker is free, for P4
``vic_trk_o``           out  dbid_t                 The lowest free victim tracker
``snp_done_valid_i``    in   logic                  Every snoop answer and data arrived
``snp_done_trk_i``      in   dbid_t                 Its tracker
``snp_done_fwded_i``    in   logic                  An owner forwarded to the requester
``snp_done_data_i``     in   logic                  Snoop data is in the ingress line
``snp_done_poison_i``   in   logic                  A silent target poisons the line
``dlv_valid_i``         in   logic                  Last CompData beat left the slice
``dlv_trk_i``           in   dbid_t                 Its CompData index
``unlock_valid_i``      in   logic [1:0]            Way-lock releases
``unlock_trk_i``        in   dbid_t [2]             Trackers released
``mbuf_free_i``         in   logic                  A merge buffer entry is free
``mbuf_alloc_o``        out  logic                  Entry taken with the DBID of a merge
``mbuf_alloc_trk_o``    out  dbid_t                 Tracker of the merge
``mbuf_alloc_req_o``    out  req_t                  Its request
``mbuf_poison_o``       out  logic                  A silent snoop target poisoned the line
``mbuf_done_valid_i``   in   logic                  Merge result is in the entry
``mbuf_done_trk_i``     in   dbid_t                 Its tracker
``mbuf_done_dlv_i``     in   logic                  An atomic's CompData entered the egress
``free_o``              out  dbid_vec_t             Trackers that free in this cycle
``rsp_valid_o``         out  logic                  RSP egress (DBID, tracker Comp), may
                                                    drop before it is taken
``rsp_o``               out  rsp_t                  Response flit
``rsp_ready_i``         in   logic                  RSP egress ready, low while the
                                                    target has no room
``live_count_o``        out  logic [7:0]            Live trackers, for monitors
======================  ===  =====================  =========================================

The pass request ``pass_req_t`` holds {trk, req, spec, replay, wdata_valid,
wdata_cancel, phase, victim, as_read, grant, poison, targets}. The outcome
``pass_res_t`` holds {trk, status, exp_dlv, exp_fill, exp_wdata, exp_ack,
lock, lock_set, lock_way, exp_snp, place_wdata, comp, as_read, grant,
vic_alloc, vic_trk}, where status is PassDone, PassAbort or PassKilled. A done
tracker waits for every expected event, moves into a CompAck-wait entry when
only the CompAck remains, and completes when nothing remains. The result is
taken into the tracker's post state, so a tracker completes in the cycle after
its result at the earliest, and the result never reaches the line CAM or
another tracker's state in its own cycle.

crw_trk itself holds only the event decoders and the assertions that span its
units. It is built from the four units and the modules below them given in
the following table.

=================  ========  ===================================================
Module             Copies    Contents
=================  ========  ===================================================
crw_trk_queue      1         Allocation, line queue, CompAck-wait entries,
                             transaction ID reuse
  crw_trk_alloc    1         Pool selection, reservations and rejections
  crw_trk_cam      1         Line compare of a new request and its queue link
  crw_trk_ackw     1         CompAck-wait entries
crw_trk_state      1         The entries
  crw_trk_entry    48        State, flags, line, requester, operation, way lock,
                             successor link of one tracker
crw_trk_vic        1         Victim-pool ordering, maintenance intake, victim
                             fields
crw_trk_issue      1         Request table, set interlock compare, issue
                             select, DBID and Comp responses, way-lock
                             mask, occupancy
  crw_ram_flop     1         Request table, 48 rows of 15 bits
  crw_trk_cand     2         Candidate registers of the issue and RSP picks
=================  ========  ===================================================

An entry keeps the line address (for the CAM, the set interlock and the
victim compare), the requester and transaction ID (for the CompAck check, the
transaction ID reuse check and the RSP target), the operation with its merge and home-write flags, and its
state. The request table holds the line offset, ``granted``, the partition and
the atomic operation and width. A row is written in the cycle its request is
accepted and is never written again while the tracker is live. A victim
tracker has no row, and its line offset is kept in crw_trk_vic.

The table has two read ports, one addressed by the issue candidate register
and one by the response register. The read timing is given in the following
table, where cycle t is the cycle in which the picker chooses the entry and
loads the candidate register.

=============  ============================  ==========================================
Reader         Cycle t                       Cycle t+1
=============  ============================  ==========================================
Issue          round-robin pick over ready   table read at the register, entry checked
               entries, victims first and    against its ready bit, pass offered to P0
               starved entries next, or the
               linked request when none is
               ready
RSP egress     round-robin pick over DBID    entry checked against its request bit,
               and Comp requests whose       response loaded, table read at the
               requester has RSP room,       response register and merge-buffer entry
               Comp first                    taken when the DBID is taken
=============  ============================  ==========================================

The candidate is checked again in cycle t+1 with that cycle's ready or request
bit, which includes the set interlock, a pending CAM kill, the victim holds,
the merge-buffer space and the room of the requester. A candidate that has
lost its eligibility in between is not offered, and the picker chooses again
from the other entries in the same cycle, unless it is a starved entry that
only its set interlock holds back, which stays (section 5.1). An issue
candidate that is offered and not taken is held, so that an entry waiting for
an even cycle or for egress space keeps its turn, unless a victim tracker is
waiting behind a candidate that is not one. A loaded response that is not
taken is replaced instead (section 5.1). Reset clears both candidate
registers and the response register, so nothing is read from a stale index
after reset.
An aborted pass returns its entry to Ready, and the replay reads the same
table row again, because the row is written only at acceptance. The table
rows are not reset, because a row is read only through a candidate whose
entry has been accepted since reset.

6.2 crw_tag
-----------

The tag unit's ports are given in the following table.

========================  ===  =====================  =========================================
Signal                    Dir  Type                   Description
========================  ===  =====================  =========================================
``init_valid_i``          in   logic                  Reset walk writes one set invalid
``init_set_i``            in   llc_set_t              Set of the walk
``lkp_valid_i``           in   logic                  P0 lookup, row written back in P5
``lkp_addr_i``            in   addr_t                 Lookup address
``lkp_part_i``            in   part_id_t              Partition of the request
``part_cfg_i``            in   part_cfg_t [8]         Way masks and policies
``lk_mask_i``             in   llc_way_vec_t          Locked ways of the set, sampled in P3
``p3_hit_o``              out  logic                  Hit
``p3_hit_way_o``          out  llc_way_t              Hit way
``p3_hit_dirty_o``        out  logic                  Hit way is dirty
``p3_hit_locked_o``       out  logic                  Hit way is locked
``p3_ue_o``               out  logic                  Uncorrectable error in the row
``p3_ue_dirty_o``         out  logic                  That way may have been dirty
``p4_vic_valid_o``        out  logic                  A victim candidate exists
``p4_vic_way_o``          out  llc_way_t              Victim way
``p4_vic_line_valid_o``   out  logic                  Victim way holds a line
``p4_vic_dirty_o``        out  logic                  Victim line is dirty
``p4_vic_addr_o``         out  addr_t                 Victim line address
``upd_valid_i``           in   logic                  P4 decision for the P5 write
``upd_i``                 in   tag_upd_t              {op, way, dirty, hint}
``err_valid_o``           out  logic                  Error event
``err_o``                 out  err_evt_t              Error event record
========================  ===  =====================  =========================================

The update operations are TagTouch (RRPV 0, hint kept or set), TagInstall
(tag, valid, dirty, RRPV 2, hint, and aging of the other candidates),
TagSetDirty, TagClean, TagInvalidate and TagClearHint. Error actions are
applied on every lookup whether or not an update is given.

6.3 crw_dat
-----------

The data unit's ports are given in the following table.

======================  ===  =============  =================================================
Signal                  Dir  Type           Description
======================  ===  =============  =================================================
``acc_valid_i``         in   logic          Array access, at most one per cycle
``acc_i``               in   dat_acc_t      {write, set, way, trk, use, poison, data}
``rd_valid_o``          out  logic          Read result, three cycles after the access
``rd_o``                out  dat_rd_t       Corrected data with ce, ue and poison
``corr_req_o``          out  logic          A correction write-back is pending
``corr_gnt_i``          in   logic          Slot B given to the correction
``corr_done_o``         out  logic          Correction written
``corr_done_trk_o``     out  dbid_t         Tracker of the read that needed it
``ibuf_wr_valid_i``     in   logic          Ingress buffer beat write
``ibuf_wr_idx_i``       in   dbid_t         Buffer line (tracker)
``ibuf_wr_beat_i``      in   logic          Beat
``ibuf_wr_data_i``      in   beat_t         Beat data
``ibuf_wr_be_i``        in   beat_be_t      Byte enables
``ibuf_wr_poison_i``    in   logic          Beat poison
``ibuf_rd_valid_i``     in   logic          Ingress buffer line read
``ibuf_rd_idx_i``       in   dbid_t         Buffer line
``ibuf_rd_valid_o``     out  logic          Line read result, two cycles later
``ibuf_rd_data_o``      out  line_t         Line data
``ibuf_rd_be_o``        out  line_be_t      Line byte enables
``ibuf_rd_poison_o``    out  logic          Line poison
``egr_push_i``          in   logic          CompData line into the egress FIFO
``egr_line_i``          in   egr_line_t     Header, beat count, poison and data
``egr_free_o``          out  logic [3:0]    Free egress lines
``egr_valid_o``         out  logic          Egress beat valid
``egr_beat_o``          out  dat_flit_t     Egress beat
``egr_ready_i``         in   logic          Beat taken, tied high in the slice
``egr_last_o``          out  logic          Last beat of a line left in the cycle before
``egr_last_trk_o``      out  dbid_t         Its tracker
``err_valid_o``         out  logic          Error event
``err_o``               out  err_evt_t      Error event record
======================  ===  =============  =================================================

The unit is built from two parts that are placed and routed apart. The
array part (``crw_dat_arr``) holds the four banks, the row encoders and
decoder, the correction queue and the array error event. The buffer part
(``crw_dat_buf``) holds the ingress buffer, the egress FIFO and the error
lane, which takes the array's registered event. ``crw_dat`` only connects the
two, and its ports are those of the parts.

A write of beat 0 of a new WriteData clears the byte enables of the other
beat of that buffer line. A push into an empty egress FIFO presents its first
beat in the same cycle. The last beat of a line is reported on ``egr_last_o``
in the cycle after it leaves, so that a push bypassed to the link does not
reach the tracker's completion in the same cycle.

The timing of the buffers at the ports is given in the following table, with
t the cycle of the first event named in each case.

==================================  =============================================
Case                                Result
==================================  =============================================
Ingress read in t of a line         Returns the line as it was before the write
written in t
Ingress read in t + 1 of a line     Returns the written beat, its enables and
written in t                        its poison
Egress push in t into an empty      First beat in t, second beat in t + 1 at
FIFO, link ready                    the earliest
Egress line pushed in t behind two  First beat in t + 2 at the earliest, and
lines                               never later than the cycle in which the
                                    line ahead of it has left and the link is
                                    ready
Correction queued in t (read        ``corr_req_o`` from t + 1, head ready from
result in t + 1)                    t + 1
Slot B grant in t with a second     Second head ready in t + 2, the next slot
correction queued                   B cycle
Reset asserted in t                 Queues, slots, counts and the written bits
                                    of the ingress buffer are empty from t. A
                                    row read before t that arrives later is
                                    dropped, and no array row is cleared
==================================  =============================================

No queue of the data unit is aborted. A pass that aborts gives back the
egress line it reserved at P0 by P4, and lines are pushed only in P8 or by a
fill, so the egress never holds a line of an aborted pass. A correction
is written whether or not the pass that read the row aborts, because the
pipe keeps the way locked until ``corr_done_o``. The data unit asserts that
no write reaches a set and way with a queued correction, nor one in the two
cycles before the correction is queued (``a_no_write_under_correction``,
``a_no_write_before_correction``). A fill or deferred write of that way waits
for the lock, so it always follows the correction.

6.4 crw_mem
-----------

The memory master has the type parameters ``axi_req_t`` and ``axi_rsp_t``.
Its ports are given in the following table.

======================  ===  =============  =================================================
Signal                  Dir  Type           Description
======================  ===  =============  =================================================
``rd_valid_i``          in   logic          Line read request
``rd_ready_o``          out  logic          Read accepted
``rd_addr_i``           in   addr_t         Line address
``rd_trk_i``            in   dbid_t         Requesting tracker
``rd_slot_o``           out  logic [4:0]    Read-buffer slot taken
``fill_valid_o``        out  logic          Both beats of a read have been taken and
                                             its tracker has room
``fill_ready_i``        in   logic          Fill taken
``fill_slot_o``         out  logic [4:0]    Slot
``fill_trk_o``          out  dbid_t         Tracker
``fill_poison_o``       out  logic          Line poisoned (RUSER or error response)
``fill_direct_o``       out  logic          The line is offered with the fill
``fill_line_o``         out  line_t         Line of a fill offered with its line
``fill_room_i``         in   logic [48]     DAT room of each tracker's requester
``rbuf_rd_valid_i``     in   logic          Read-buffer line read
``rbuf_rd_slot_i``      in   logic [4:0]    Slot
``rbuf_rd_valid_o``     out  logic          Line read result, two cycles later
``rbuf_rd_data_o``      out  line_t         Line data
``rbuf_rd_poison_o``    out  logic [1:0]    Poison per beat
``rbuf_free_i``         in   logic          Release a slot
``rbuf_free_slot_i``    in   logic [4:0]    Slot released
``wr_avail_o``          out  logic [4:0]    Free write-buffer entries
``wr_rsv_i``            in   logic          Reserve a write entry
``wr_valid_i``          in   logic          Line write, uses a reservation
``wr_addr_i``           in   addr_t         Line address
``wr_data_i``           in   line_t         Line data
``wr_poison_i``         in   logic          Line poison
``axi_req_o``           out  axi_req_t      AXI4 manager outputs
``axi_rsp_i``           in   axi_rsp_t      AXI4 subordinate outputs
``err_valid_o``         out  logic          Error event
``err_o``               out  err_evt_t      Error event record
======================  ===  =============  =================================================

6.5 crw_mnt
-----------

The maintenance unit holds the reset-time walk, which takes
``max(Cfg.LlcSets, Cfg.SfSets)`` cycles, the command walker and the
scrubber. It has the type parameter ``mnt_req_t``. Its ports are given in the
following table.

======================  ===  ============  =============================================
Signal                  Dir  Type          Description
======================  ===  ============  =============================================
``slice_id_i``          in   logic [2:0]   Slice number
``ras_ctl_i``           in   ras_ctl_t     Command, range, set/way and scrubber fields
``init_valid_o``        out  logic         Walk writes one filter set this cycle
``init_tag_valid_o``    out  logic         The same set is an LLC set and is written
``init_set_o``          out  sf_set_t      Set being written
``init_done_o``         out  logic         Walk complete, held until reset
``req_valid_o``         out  logic         A victim-pool tracker is wanted
``req_o``               out  mnt_req_t     {kind, addr, way} of its pass
``req_ready_i``         in   logic         The tracker is allocated this cycle
``live_i``              in   logic         A tracker of the command is live
``busy_o``              out  logic         A command is running in this slice
``done_o``              out  logic         The command has ended, one pulse
======================  ===  ============  =============================================

The tracker gains the matching ports ``mnt_valid_i``, ``mnt_req_i``,
``mnt_ready_o`` and ``mnt_live_o``. The tag unit takes a forced way
(``lkp_way_valid_i``, ``lkp_way_i``) and the flush walk flag
(``lkp_flush_i``) with a lookup and reports ``p4_more_o``, and the filter
takes ``lkp_walk_i`` and reports ``p4_more_o`` in the same way.

6.6 Common library
------------------

The shared modules in ``rtl/common`` are given in the following table. The
RAM wrappers have no reset on the array or on the output register.

==================  ====================================  ==========================================
Module              Parameters                            Function
==================  ====================================  ==========================================
crw_fifo            data_t, Depth                         FIFO on crw_ram_flop, head on
                                                          ``pop_data_o``
crw_credit          Width                                 Sender credit counter, resets to 0
crw_credit_init     Depth, MaxConsume                     Receiver credit return, Depth credits
                                                          after enable, then one per consumed
                                                          entry, at most one per cycle
crw_rr_arb          N                                     Round-robin arbiter, pointer moves past
                                                          the grant on ``advance_i``, log2(N)
                                                          levels
crw_secded_enc      DataWidth                             Hsiao SECDED encoder
crw_secded_dec      DataWidth                             Decoder with syndrome, ce and ue
crw_ecc_pkg         none                                  Check width and column functions
crw_rst_sync        none                                  Reset synchronizer, two flops,
                                                          asynchronous assertion, output
                                                          gated with the raw input
crw_ram_sp          Depth, Width, OutputReg               One-port RAM, two-cycle read, or one
                                                          cycle without the output register
crw_ram_1r1w        Depth, Width, ForceMacros             1R1W RAM with bit mask, two-cycle read,
                                                          on macros at any size with ForceMacros
crw_ram_flop        data_t, Depth, ReadPorts              Flop RAM, one write port and ReadPorts
                                                          combinational reads
==================  ====================================  ==========================================

=======================
7 RAMs and macro tiling
=======================

Every array sits behind one of three wrappers. ``crw_ram_sp`` is one-port and
maps onto ASAP7 fakeram7 macros (no write mask), and ``crw_ram_1r1w`` maps
onto fakeregfile macros (one read and one write port, bit mask). An array of
4,096 bits or fewer is built from flops in either wrapper. ``ForceMacros``
keeps a ``crw_ram_1r1w`` array on macros at any size. It is set for the
shallow line stores of the merge buffer, the egress FIFO and the correction
queue and for the memory read slot table, whose flop build would be mostly
read mux. ``OutputReg`` cleared leaves out the output register of a
``crw_ram_sp``, so the read is one cycle, taken from the register inside the
macro through the row mux. The data banks are built this way and share one
output register after the bank mux. ``crw_ram_flop``
holds a shallow array that must be read in the cycle it is addressed. It keeps
its entries in a packed array of flops with one write enable per entry, so the
reader builds no memory and the flow's memory limit does not apply to it.
Every ``crw_fifo`` stores its entries in it, which places the egress headers,
the correction locations, the data unit's buffer error queue and the memory
read engine's AR queue behind the wrapper. The memory read engine keeps the
tracker of each of its 32 slots in one of them, with three read ports (R beat
at the port, R register and fill arbiter). Otherwise the
wrapper tiles the array with the one macro of its kind that gives the smallest
total footprint, counted with a 2 um placement halo, and pads the width to
whole macros. The macro choice is made in the synthesis build only (the
``SYNTHESIS`` define). Simulation uses the RAM model of ``dv/models`` with
the same two-cycle read, into which the testbenches inject bit flips. The
one-port wrapper drives its read and write ports from the one port, so a
write cycle returns random bits as a cycle without a read does.

The model takes its faults through one package (``crw_ram_fault_pkg``).
Every model registers its instance path, array kind, slice, depth and width
at time zero. Random single-bit flips are made in the row being read, at the
rate that the plusargs give for the array kind. A test posts directed flips,
row snapshots and row diffs as requests to one registered model, or to every
model whose kind, slice and path match, and the model serves them at the next
falling clock edge, away from its port accesses. A request that names no
model stays queued, so the test that posted it sees the miss.

The tiling that this rule gives at the full and layout sizes is given in the
following table. It was computed from the wrappers' macro tables for this
document and not taken from a synthesis run. At layout size the tag field is
three bits wider (256 sets), so a tag entry is 49 bits and a row 784 bits.

=====================  ============  =============  ===================  =====  ==================  =====
Array                  Wrapper       Full size      Full macro           Tiles  Layout macro        Tiles
=====================  ============  =============  ===================  =====  ==================  =====
LLC tags               crw_ram_sp    2048 x 736     fakeram7_256x256     24     fakeram7_256x256    4
Data, each of 4 banks  crw_ram_sp    8192 x 579     fakeram7_2048x39     60     fakeram7_256x256    12
Ingress line buffer    crw_ram_1r1w  48 x 912       fakeregfile_64x64    15     fakeregfile_64x64   15
Egress FIFO            crw_ram_1r1w  4 x 576        fakeregfile_32x46    13     fakeregfile_32x46   13
Correction queue       crw_ram_1r1w  4 x 579        fakeregfile_32x46    13     fakeregfile_32x46   13
Tag error queue        crw_ram_1r1w  8 x 699        fakeregfile_32x46    16     fakeregfile_32x46   17
Filter error queue     crw_ram_1r1w  8 x 652        fakeregfile_32x46    15     fakeregfile_32x46   16
Memory read buffer     crw_ram_1r1w  2 of 32 x 288  fakeregfile_32x46    14     fakeregfile_32x46   14
Memory write buffer    crw_ram_1r1w  16 x 576       fakeregfile_32x46    13     fakeregfile_32x46   13
Memory slot table      crw_ram_1r1w  32 x 49        fakeregfile_64x64    1      fakeregfile_64x64   1
Merge WriteData, two   crw_ram_1r1w  4 x 320        fakeregfile_32x46    14     fakeregfile_32x46   14
Merge lines            crw_ram_1r1w  4 x 576        fakeregfile_32x46    13     fakeregfile_32x46   13
Snoop filter           crw_ram_sp    4096 x 960     fakeram7_2048x39     50     fakeram7_256x256    4
=====================  ============  =============  ===================  =====  ==================  =====

A full slice therefore holds 314 SRAM macros and 127 register-file macros, and
the layout slice holds 56 SRAM macros and 129 register-file macros. At layout
size a tag error record is 747 bits and a filter record 712. The error record
arrays have eight rows although they never hold more than four, because they
are not built with ``ForceMacros`` and an array of 4,096 bits or fewer would
be built from flops. The fakeram7 macros give about
220 ps access and a 157 ps minimum period in their timing models, so one
operation per cycle leaves most of the 2,500 ps cycle to the output register
and the logic behind it.

=========
8 Budgets
=========

8.1 Latency
-----------

The planned path of an unloaded read hit is given in the following table. It
reaches the first beat at the core port in 15 cycles, or 16 when the request
waits for an even cycle, against the target of 18. New requests enter P0 in
the cycle they reach the slice with the CAM compare overlapped, and hit data
bypasses an empty egress FIFO (HN-R12).

=============================  ======
Step                           Cycles
=============================  ======
Crossbar, port to slice        2
P0 to P8                       9
Egress                         1
Crossbar, slice to port        2
Port output register           1
Total                          15
=============================  ======

A dirty forward reaches the requester 15 cycles plus the owner's delay after
its request, against the target of 30. These are planned figures. The hit
latency is measured by the top-level test ``perf_hit_latency`` and the forward
latency by ``snoop_dirty_forward_latency`` of ``make test``. This document
does not record their results.

8.2 Throughput
--------------

A slice makes one pass every two cycles and moves one beat per cycle in each
direction, which is 12.8 GB/s per slice and 102 GB/s for the block. With 16
cores each holding 8 hits, 128 requests are spread over eight slices, and 3.6
lines per cycle needs every slice at 90% of its pass rate. The latency this
allows is 128 / 3.6 = 35 cycles per request, which leaves about 20 cycles for
queueing behind the 15-cycle hit.

Memory latency is 120 ns, or 48 cycles, so a slice streaming misses at one
request every two cycles needs 24 reads in flight, within its 32. A streaming
miss holds its tracker about 58 cycles (allocation and P0 to P4, the read
request, 48 cycles of memory, delivery), so it needs 29 of the 32 general
trackers. The CompAck-wait entries keep the CompAck round trip off the
tracker (HN-R11).

When the requesters hold 32 reads outstanding to one slice and send the next
one as each completes, the rate is 32 divided by the round trip at the core
port. One request every two cycles therefore needs a round trip of at most 64
cycles, the requester's own turnaround included, and the general trackers are
not the limit. The planned path of a streaming miss is given in the following
table, from REQ valid at the core port to the last CompData beat there.

==================================  ======
Step                                Cycles
==================================  ======
Crossbar, port to slice             2
Wait for an even cycle              0 or 1
P0 to the P4 decision               4
AR register                         1
Memory, AR to the first R beat      48
Second R beat                       1
Fill taken and pushed, first beat   1
Second beat leaves the slice        1
Crossbar, slice to port             2
Port output register                1
Total                               61 or 62
==================================  ======

The fill is taken in the cycle after its last R beat only when that cycle is
odd, which holds for a pass issued in an even cycle and memory at its nominal
latency. The streaming rate is measured by the top-level test
``perf_miss_stream``.

8.3 Storage
-----------

The storage of one slice is given in the following table.

======================  ======================  ===========
Array                   Size                    Bits
======================  ======================  ===========
LLC tags                46 x 16 x 2,048         1.51 Mbit
Snoop filter            60 x 16 x 4,096         3.93 Mbit
Data                    579 x 16 x 2,048        18.97 Mbit
Line buffers            96 lines of 576 bits    55 kbit
======================  ======================  ===========

At 400 MHz a 32-bit add takes under half a cycle (about 1,100 ps at the slow
corner), so the 64-bit atomic ALU gets two stages and the filter's 16-way
popcount and minimum gets P3 and P4.

8.4 Layout partition
--------------------

One slice at layout sizes synthesizes to 345,259 cells and 184 macros
(``make synth SYNTH_TOP=layout``) and meets 2,500 ps at WC by 16.7 ps, as
written and after floorplan-stage gate sizing, with no failing endpoint. Its
worst path starts at ``ras_ctl_i`` and runs through the slice's disable
decode, crw_trk_ackw and the line CAM into an entry's state, in 24 levels.
Before the pipe's egress room, the egress's last-beat report and the
tracker's completion were registered, the integrated tree gave 345,479 cells
and missed by 339.6 ps as written and by 25.0 ps after sizing, on the path
from the egress free count through the pipe, its deferred-write queue and the
merge buffer into an entry's completion and the line CAM. The run was made
before the lock releases of the deferred-write queue were registered. The
figures below come from earlier runs.

One slice at layout sizes synthesizes to 346,956 cells and 95 macros with the
flow's stock memory limit (``make synth SYNTH_TOP=layout``). The run was made
on the tree of the egress FIFO change, before the arbiter and credit-return
changes of the crossbar work, which also reach the slice. After floorplan-stage
gate sizing the slice meets 2,500 ps at WC with 269 ps to spare. The flow takes
a whole block only up to 40,000 cells, and about 30,000 cells route in an hour
on the project machine while 60,000 need 18 GB. The slice's cells by unit are
given in the following table.

=====================  =======  ==========================================
Unit                   Cells    Macros
=====================  =======  ==========================================
crw_dat                91,424   48 fakeram7_256x256, 13 fakeregfile_64x64
  egress FIFO          26,142
  ingress buffer       23,107   13 fakeregfile_64x64
  correction queue     11,017
  four banks           20,184   48 fakeram7_256x256
crw_trk                74,986
crw_sf                 41,808   4 fakeram7_256x256
crw_snp                40,287
crw_pipe               25,278
crw_tag                24,482   4 fakeram7_256x256
crw_mem read engine    24,320   13 fakeregfile_32x46
crw_mem write engine   22,177   13 fakeregfile_32x46
slice top              2,194
=====================  =======  ==========================================

``make pnr`` therefore takes the layout slice unit by unit from the one config
and SDC. crw_pipe, crw_tag, the two memory engines, the egress FIFO and the
ingress buffer are each under 30,000 cells and route in about an hour each.
crw_sf splits into its error queue (16,227 cells) and the rest (25,581). crw_snp
(40,287 cells) is past the limit as a single module, so it must be split in
the RTL before it can be routed.

The data unit is taken as two units, the array part (``PNR_UNIT=dat_arr``,
the banks, row codecs and correction queue) and the buffer part
(``PNR_UNIT=dat_buf``, the ingress buffer, egress FIFO and error lane), which
section 8.7 gives at 22,171 and 27,646 cells.

The tracker is laid out as four units, and ``make pnr`` takes these parts,
never the whole tracker. crw_trk_queue holds the allocation, the line CAM and
queue, the CompAck-wait entries and the transaction ID reuse check.
crw_trk_state holds the 48 entries and crw_trk_vic the victim pool.
crw_trk_issue holds the request table, the set interlock compare, the two
candidate registers, the issue select, the DBID and Comp responses, the
way-lock mask and the occupancy count. crw_trk itself keeps only the event decoders and the OR of the freed
trackers.

Each unit was synthesized alone from its wrapper with
``make synth PNR_UNIT=<unit>``. Its cells and its worst setup slack at WC
after floorplan-stage sizing are given in the following table. None of the
units but trk_queue has been placed and routed (section 8.5). The runs of
trk_queue and trk_vic were made before the tracker decided its issue against
the pipe's published resources (section 5.1), and have not been repeated since.
The runs of trk_state and trk_issue were made on the integrated tree, with the
disable mark of each entry, the starved entries of the issue pick, the
completion in the cycle after the pass result and the disabled-source flag of
the issue (section 5.1).

==========  =======  ============  ================================================
Unit        Cells    WC slack      Worst path
==========  =======  ============  ================================================
trk_queue    17,880  +775.8 ps     ``busy_i`` through the pool selection of
                                   crw_trk_alloc to ``alloc_o``, 16 levels
trk_state    36,091  +821.3 ps     ``disabled_i`` through an entry to its
                                   CompAck skip count, 26 levels (before
                                   the count was replaced by the index
                                   match)
trk_vic      23,138  +1,042.1 ps   ``node_line_i`` through the line compare to
                                   ``vic_wait_o``, 10 levels
trk_issue    26,611  +514.0 ps     ``busy_set_i`` through the set interlock
                                   compare and the issue candidate to a
                                   starved-entry flag, 31 levels
==========  =======  ============  ================================================

Of these cells, crw_trk_queue gives 4,106 to crw_trk_cam, 2,454 to
crw_trk_ackw and 1,278 to crw_trk_alloc, and crw_trk_issue gives 5,209 to the
request table, 1,409 to the issue candidate and 929 to each of the two
round-robin pickers. crw_trk_state's own logic takes 1,310 cells and each
crw_trk_entry about 730.

These runs give every port an input or output delay of 500 ps, so a path
that enters and leaves a unit in one cycle has 1,500 ps, and a path through
two units is timed only in parts. ``make synth PNR_UNIT=trk`` synthesizes the
whole tracker as a check of the paths between its units and is never laid
out. It gives 99,855 cells, of which 605 are crw_trk's own, and +166.9 ps of
worst setup slack at WC after sizing with no failing endpoint. The worst path
starts at ``res_i`` and runs through an entry's completion and the CAM into
another entry's state, in 16 levels. In the netlist as written the worst path
starts at a match register of crw_trk_cam, runs through the issue select of
crw_trk_issue, which decodes the pass kinds of its sources, and ends at the
state of entry 0, in 19 levels at -86.8 ps. After sizing it is not among the
20 worst paths. Each unit keeps its own module in synthesis, so
no logic is shared across a unit boundary. The 605 cells of crw_trk
are placed at the slice level.

Before the split the whole tracker was 95,754 cells at +419 ps, of which
38,715 cells were outside the entries and the victim pool and had no wrapper.
The wrappers of the entries and the victim pool then left ``ack_wait_o`` and
``line_vic_o`` open, so the logic behind those outputs was not counted. The
slice synthesis of ``make synth SYNTH_TOP=layout``, which gave 91,574 cells
for crw_trk on an older tree, stopped sizing at -943 ps on a path into the
tracker state. The slice has not been synthesized again with this tracker.

``make synth PNR_UNIT=trk_pipe`` synthesizes the tracker and the pipe
together from ``crw_trk_pipe_layout`` as a check of the paths between them,
with the same 500 ps port delays, and is never laid out. A tracker now takes
its pass result into its post state and completes in the next cycle, so the
result register of the pipe reaches only the state of its own entry, and
the lock releases of the deferred-write queue are registered as well. The
check gives 129,739 cells and +204.4 ps, as written and after floorplan-stage
sizing, with no failing endpoint. Its worst path runs from the
``link_spec_o`` register of crw_trk_cam through the issue select to the
pipe's ``rsp_rsv_o`` in 20 levels. The path from the result register is
+256.4 ps as written and ends at the state of its own entry in 8 levels, most
of it in one unbuffered net of 313 loads (a path query on the same netlist).
With the pipe split and the lock releases not yet registered, the check gave
-70.0 ps as written at 2 endpoints and +164.8 ps after sizing, on the path
from ``dat_corr_done_trk_i`` through the lock release into an entry's
completion, the line CAM and another entry's state in 29 levels. Before the pipe was
split the check gave 129,637 cells and +162.2 ps, as written and after
sizing, from a match register of crw_trk_cam through the issue select into
the issue candidate, and the path from the result register was +721.9 ps.
The paths of the run before these changes, which gave 127,876 cells and 162
failing endpoints of 19,287 as written and none after sizing, are given in
the following table.
The second and third rows were taken from the same netlist with a path
query run outside the make target, the sized figure after the target's own
sizing step.

============================================  ==========  ============  ======
Path                                          As written  After sizing  Levels
============================================  ==========  ============  ======
``res_o`` register of crw_pipe through an     -214.5 ps   +10.4 ps      17
entry's completion and the line CAM into
another entry's state (worst path)
``link_spec_o`` of crw_trk_cam through the    -203.5 ps   +490.6 ps     17
issue select into the state of entry 45
Pipe's published resources into an entry's    +427.9 ps   not taken     26
state (from ``egr_free_i``)
============================================  ==========  ============  ======

No path runs from the issue select through the pipe back into the entries.
In the netlist as written the select's path is dominated by two unbuffered
nets, the inverted ``link_spec_o`` with 282 loads (1,183 ps) and the stored
issue strobe with 92 loads (486 ps). With the pipe decoding the selected
offer for its acknowledge, the same check had given -252.4 ps as written on
that loop from ``link_spec_o`` through ``iss_ack`` into entry 45, in 24
levels of which 7 were in the pipe, and +20.8 ps worst slack after sizing.

The slice table at the start of this section predates the data unit's line
arrays (section 5.6) and its split into two layout units. Section 8.7 gives
those units alone.

The memory master and the merge buffer were later synthesized on their own at
layout size from their wrappers (``make synth PNR_UNIT=mem`` and
``make synth PNR_UNIT=dat_mbuf``), once on the tree before their line stores
moved into register files and once after. Their cells by unit are given in
the following table, with each unit's own RAM wrappers, encoders and
decoders counted in it.

=========================  =======  =======  ==============================
Unit                       Before   After    Macros after
=========================  =======  =======  ==============================
crw_mem read engine        27,483   18,172   16 fakeregfile_32x46
crw_mem write engine       22,441   19,088   13 fakeregfile_32x46
crw_mem with its top       50,115   37,451   29 fakeregfile_32x46
crw_dat_mbuf without ALU   36,784   10,467   26 fakeregfile_32x46
crw_atom                    9,192    9,083
crw_dat_mbuf with ALU      45,976   19,550   26 fakeregfile_32x46
=========================  =======  =======  ==============================

After floorplan-stage gate sizing the memory master meets 2,500 ps at WC
with 942.7 ps to spare (241.3 ps before), on the path from the W beat
select through the write-buffer decoder to the W data port. The merge buffer
meets it with 1,079.0 ps to spare (1,115.9 ps before), on the path from the
CompData tracker input through the entry match to the CompData line.

Both were synthesized again after their register files moved from
``crw_ram_rf`` to ``crw_ram_1r1w`` with ``ForceMacros``, with the same make
targets. The merge buffer gave the same 19,550 cells, 26 fakeregfile_32x46
and 1,079.0 ps. The memory master gave 38,226 cells and 942.7 ps on the same
path, with 27 fakeregfile_32x46 and one fakeregfile_64x64, because the slot
table now takes the one macro of the smallest footprint. That tree also holds
the memory master changes made after the figures above, so the cell counts
are not compared.

The same targets were run once more after the merge buffer's files took
SECDED and the slot table's error queue took its lost-error count. The merge
buffer gave 29,855 cells, 9,187 of them in ``crw_atom`` and 9,349 in the line
encoders and the sixteen word decoders, with 27 fakeregfile_32x46. After
floorplan-stage sizing it meets 2,500 ps at WC with 1,076.8 ps to spare, on
the same path as before. The decoded rows reach the first stage of
``crw_atom`` with 1,098.1 ps to spare, so the decode needs no register stage.
The memory master gave 38,548 cells and 942.7 ps on the same path as before.

The same targets were run again after the merge buffer's hold register became
a queue of two lines and the slot table and read error events of the memory
read engine moved into ``crw_mem_tab``. The merge buffer gave 31,058 cells
with the same 27 fakeregfile_32x46 and meets 2,500 ps at WC with 1,069.0 ps
to spare, on the path from a WriteData file read through its word decoder to
``err_valid_o``. The memory master gave 38,484 cells, 4,246 of them in
``crw_mem_tab``, with the same macros, and 942.7 ps on the same path as
before.

8.5 Place and route of one unit
-------------------------------

``make pnr PNR_UNIT=<unit>`` synthesizes one unit of the layout slice and runs
the stock ASAP7 flow through detailed route and the final report, with the
config and SDC of every other top. The unit is built from its wrapper
``syn/crw_<unit>_layout.sv``, which instantiates it at ``CrwCfgLayout`` with
its own ports as the top ports. The SDC gives every port but the clock a
maximum delay of 20% of the period (500 ps) on input and on output, a
minimum input delay of 32 ps and a minimum output delay of -13 ps, drives
every input from a BUFx2 and loads every output with 3 fF. The minimum delays
are the clock-to-Q of the fastest flop and the hold of the receiving flop at
BC, from the platform's Liberty files (``syn/constraints.sdc`` names the cells
and arcs). Until clock-tree synthesis every delay is taken from the ideal
clock edge. After it, the flow's hook ``syn/cts_io.tcl`` takes each input
delay from the arrival of the clock at the earliest sink of the unit's own
tree and each output delay from the latest sink (``syn/io_timing.tcl``),
widens every delay by a 20 ps skew margin, and only then runs the flow's
timing repair. A neighbouring unit's flops are clocked by a tree built in the
same way, which the slice tree balances with this one, so its launch and
capture come at about the same time as this unit's own. From the ideal edge
instead, the whole insertion delay of a large unit counted against input
hold, and the merge buffer's clock-tree synthesis stopped at its limit of
hold buffers. The reference sink is propagated at every corner, so one SDC
serves WC and BC, and the margin stands for the difference between the trees
of two units. A path from an input straight to an output touches no sink of
the unit's tree and runs between the flops of two neighbours, so the hook
takes it out of the unit's hold check, and its hold is timed on the
assembled slice. The 500 ps budget is
taken because a path between two units leaves a register in one and reaches a
register in the other, so the two budgets together leave 60% of the cycle for
the logic that each side adds, and the whole path is timed again in the slice
synthesis (section 8.4). Macros are placed with a 6 um halo, and rows stop
3 um short of each macro, so every channel between two macros keeps at least
6 um of rows that the power grid can strap. With a 2 um halo the tag unit's
register files of its error ring left channels too narrow to strap (PDN-0179).
The wrappers are given in the following table.

=========  =====================  ========================================
Unit       Wrapper                Contents
=========  =====================  ========================================
tag        crw_tag_layout         crw_tag, its tag RAM (4 fakeram7_256x256),
                                  victim choice and error queue
pipe       crw_pipe_layout        crw_pipe with its P4 decision, coherence
                                  logic, header store, write queue, memory
                                  read queue and delivery
dat_arr    crw_dat_arr_layout     crw_dat_arr, the four data banks (48
                                  fakeram7_256x256), row codecs and
                                  correction queue
dat_buf    crw_dat_buf_layout     crw_dat_buf, the ingress buffer, egress
                                  FIFO and data error lane
sf         crw_sf_layout          crw_sf, its filter RAM (4
                                  fakeram7_256x256) and error queue
mem        crw_mem_layout         crw_mem, its read and write engines,
                                  buffers, slot table and CAM
dat_mbuf   crw_dat_mbuf_layout    crw_dat_mbuf with crw_atom and its two
                                  register files
trk_queue  crw_trk_queue_layout   the tracker's allocation, line queue and
                                  CompAck-wait entries
trk_state  crw_trk_state_layout   the 48 tracker entries
trk_vic    crw_trk_vic_layout     the victim pool and maintenance intake
trk_issue  crw_trk_issue_layout   the tracker's request table, issue and
                                  responses
snp        crw_snp_layout         crw_snp, its send queue, answer collection
                                  per tracker and timeout
mnt        crw_mnt_layout         crw_mnt with the slice's link ingress and
                                  egress and its protocol error lanes
                                  (crw_slice_ingress, crw_slice_egress,
                                  crw_snp_prot)
trk        crw_trk_layout         the whole tracker, a synthesis check of the
                                  paths between its units, never laid out
io_rd      crw_io_rd_layout       the I/O bridge's read half, its burst
                                  table, line walker and reorder buffer
                                  (6 fakeregfile_32x46)
io_wr      crw_io_wr_layout       the I/O bridge's write half, its burst
                                  table, line slots (6 fakeregfile_32x46)
                                  and WriteData sender
io_issue   crw_io_issue_layout    the I/O bridge's issue slots, read and
                                  write line queues, slice arbiters, REQ
                                  register, credit counters and
                                  reservations
io         crw_io_layout          the whole I/O bridge, a synthesis check
                                  of the paths between its units, never
                                  laid out
trk_pipe   crw_trk_pipe_layout    the tracker with the pipe, a synthesis
                                  check of the paths between them, never
                                  laid out
=========  =====================  ========================================

The layout units from tag to mnt hold every module that ``crw_slice``,
``crw_trk`` and ``crw_dat`` instantiate. What stays outside them is the
logic of ``crw_slice`` and ``crw_trk`` themselves, which is placed in the
block's top: the slice's two-stage hold of the timeout's disable set, its
selection of the protocol error codes and its output packing, and the
tracker's decoders between its four units. ``crw_dat`` holds no logic of its
own. The units io_rd, io_wr and io_issue hold ``crw_io_rd``, ``crw_io_wr``
and ``crw_io_issue``, the three modules of one bridge, and ``crw_io`` only
connects them. Every layout unit has a gate-level
testbench (Crewel-HN Verification, section 5.1). The synthesis checks trk,
trk_pipe and io have none. The pipe's ports add up to 5,738 bits, against 386 for
the tag unit, and the flow has not been run on it, so whether the pins fit the edge
of a die at the config's utilization is not known.

Until clock-tree synthesis the reset nets are unbuffered, so the SDC sets a
false path from ``rst_n`` and, on the full top, from the last stage of the
reset synchronizer. The path between the two stages is always timed. The
flow's hook before clock-tree synthesis (``syn/cts_reset.tcl``) removes both
exceptions, so clock-tree synthesis, global route and the stages after them
repair and time recovery and removal, and the routed SDC holds neither.

After the flow, ``syn/pnr_check.tcl`` loads the final database with the
extracted parasitics, removes the reset exceptions again if any is left, and
fails unless every check of the following table is met. It also fails when a
result, the SPEF or the router's DRC report is missing, and when a check has
no timed path at a corner. ``make pnr`` then runs the
reset-from-X simulation of the synthesized netlist (Crewel-HN Verification,
section 5).

==============================  ==========================================
Check                           Rule
==============================  ==========================================
Routed nets                     every signal net with two or more pins
                                has wires
Router DRC                      no violation in the final DRC report
Port delays                     ``check_setup`` reports no input or output
                                without a delay and no unconstrained
                                endpoint, and every input and output delay
                                of the routed SDC names a clock-tree sink
Setup, WC and BC                worst slack 0 ps or more
Hold, WC and BC                 worst slack 0 ps or more
Recovery, WC and BC             worst slack 0 ps or more
Removal, WC and BC              worst slack 0 ps or more
Reset exceptions                a recovery and a removal check from
                                ``rst_n`` (and from the synchronizer's last
                                stage on the full top) at each corner
==============================  ==========================================

The fakeram7 macros have one timing model, which the config gives to both
corners. Their hold and setup figures at BC are therefore those of the WC
model.

The tracker queue unit (trk_queue) is the first unit that the flow has
taken through detailed route and the checks above, with ``make pnr
PNR_UNIT=trk_queue NUM_CORES=6`` on the tree at the start of the tracker
changes of section 5.1 (its disable mark, starved entries and helper
functions were merged after the run). That run used the earlier SDC, with
equal minimum and maximum port delays, no driver or load, and the reset
exceptions kept to the end, so recovery and removal were not timed. Its 6,107 port bits did not fit the
edge of a die at 40% utilization with pins on M4 and M5 (PPL-0024), so the
config floorplans trk_queue at 25% and trk_state and trk_issue at 30%, and
places pins on M6 and M7 as well. The results are given in the following
table, from ``syn/pnr_check.tcl`` on the routed database with extracted
parasitics.

=======================================  ======================================
Figure                                   Value
=======================================  ======================================
Cells after synthesis                    17,139
Standard cells after route               21,106, no macro
Signal nets                              24,394, none unrouted
Router DRC violations                    0, after 8 iterations (12,825 after
                                         the first)
Setup WNS, WC and BC                     +459.6 ps and +1,030.6 ps
Hold WNS, WC and BC                      +92.6 ps and +41.3 ps
Detailed route                           2 h 52 min, 10.2 GB peak
Whole run                                about 3 h 55 min beside the other
                                         runs of the machine
=======================================  ======================================

``make pnr`` stopped after these checks at its reset-from-X step, because
that tree had no gate-level testbench for the unit yet. The step was then run
with the testbench of the current tree on the same run's netlists, and both
the synthesized netlist and the routed one (``GATE_NETLIST=6_final.v``)
passed in 83 cycles (Crewel-HN Verification, section 5.1).

The maintenance unit (mnt) was laid out with ``make pnr PNR_UNIT=mnt
NUM_CORES=2`` on a frozen copy of this tree beside three other layout runs,
with the port delays taken from its clock tree after clock-tree synthesis.
The hook took the inputs from the earliest sink, at about 124 ps at WC, and
the outputs from the latest, and the repair that followed found no setup or
hold endpoint failing. Global route found none either. An earlier run of the
hook that also timed the unit's input-to-output paths for hold failed on 680
of them, the link lanes that cross the unit without a register, and stopped at
the hold buffer limit (RSZ-0060). The results are given in the following
table, from ``syn/pnr_check.tcl`` on the routed database with extracted
parasitics.

=======================================  ======================================
Figure                                   Value
=======================================  ======================================
Cells after synthesis                    4,698
Standard cells after route               5,100, no macro
Signal nets                              6,268, none unrouted
Router DRC violations                    0, after 4 iterations (876 after the
                                         first)
Setup WNS, WC and BC                     +802.0 ps and +1,166.3 ps
Hold WNS, WC and BC                      +32.7 ps and +17.8 ps
Recovery WNS, WC and BC                  +1,439.2 ps and +1,705.1 ps
Removal WNS, WC and BC                   +10.5 ps and +7.2 ps
Detailed route                           46 min, 2.2 GB peak
Whole run                                64 min of flow steps
=======================================  ======================================

The synthesized and the routed netlist of the run
(``GATE_NETLIST=6_final.v``) each passed ``make gate-x`` in 402 cycles with
no unknown output.

The merge buffer unit (dat_mbuf) stopped in macro placement at 40%
utilization (MPL-0065). Its 27 register files with their 6 um halos take
about 14,000 um2, twice the area that its standard cells need at the
placement density, so the config floorplans it at 20%. At 20%, with the port
delays still taken from the ideal clock edge, clock-tree synthesis stopped at
its hold buffer limit (RSZ-0060) after 8,486 buffers with -397.7 ps left on
the write data of the register files. With the delays taken from the unit's
clock tree, the repair after clock-tree synthesis found 1,574 hold endpoints
failing, the worst at -107.9 ps on the same pins, and met hold with 3,930
buffers. Global route met setup and added 11 hold buffers. Detailed route was
not started in that run, because it would have shared the machine's memory
with the tag unit's and with the checks of the tree.

The tracker queue unit (trk_queue) was run again on this tree with the same
port delay model. Neither clock-tree synthesis nor global route found a setup
or hold endpoint failing. Detailed route was stopped after 17 minutes at
6.6 GB, beside the tag unit's detailed route, because the two would not have
fitted the machine's memory together.

8.6 Tag unit layout
-------------------

``make pnr PNR_UNIT=tag`` has been run four times, and detailed route has
been stopped each time before its end, so the sign-off checks of section 8.5
have not run and the unit is not closed. The fourth run, on this tree with
``NUM_CORES=3`` and the port delays taken from the unit's clock tree, gave
28,356 cells after synthesis. The inputs were referenced to the clock pin of
a tag RAM macro, the earliest sink. The repair after clock-tree synthesis
found 468 hold endpoints failing, the worst a removal check at -62.0 ps, and
met hold with 655 buffers, and global route met setup and added 7 hold
buffers. Detailed route was stopped after about 50 minutes, at 40% of its first
iteration with 1,661 violations open and 12.4 GB held, so that the checks of
the tree could run. The third run was made on the tree
before the tracker and data unit splits, which leave the tag unit unchanged,
with ``NUM_CORES=4`` on the shared project machine. Its power grid stage first
failed with PDN-0179, because the tag unit's 17 register files of its error
ring left channels of about 2 um between macro halos of 2 um. It passed once
the halo was widened to 6 um (section 8.5). Detailed route was stopped after
45 minutes at 70% of its first iteration with 3,701 violations open, because
it held 14.0 GB while the other checks of the tree were waiting for memory.
The figures reached are given in the following table, taken from the flow's
own stage reports, which time the design with parasitics estimated from
placement or global route rather than extracted.

=======================================  ======================================
Figure                                   Value
=======================================  ======================================
Cells after synthesis                    29,943
Macros                                   4 fakeram7_256x256 and 17
                                         fakeregfile_32x46
Setup WNS after global route             +708 ps at WC
Setup and hold violations after global   none
route
Global route                             12 min
Memory in detailed route when stopped    14.0 GB
=======================================  ======================================

The first run, on an older tree with 37,444 cells and 4 macros, reached
+757 ps of setup slack after global route and was stopped at 40% of its first
detailed-route pass. Its worst hold path ran from a P4 register into
``wd_in`` of the tag RAM. The macros' clock pins sit on a leaf net with a
550 ps slew at BC, so their clock arrives about 170 ps after that of the
flops, and the 50 ps hold time of the macro model adds to it. The hold repair
in global route met hold with the estimated parasitics.

On the tree of the data unit split, ``make synth PNR_UNIT=tag`` gives 29,913
cells, 8,668 of them in the error queue, with 4 fakeram7_256x256 and 17
fakeregfile_32x46. The unit meets 2,500 ps at WC before placement with
921.8 ps to spare, on a path inside the error queue from its read pipeline to
its row count.

After the tag unit and the filter took their row pipeline from
``crw_set_pipe``, ``make synth PNR_UNIT=tag`` gives 28,065 cells, 8,457 of
them in the row pipeline's own logic, 9,807 in crw_tag and 7,878 in the error
queue, with the same macros. The unit meets 2,500 ps at WC before placement
with 978.5 ps to spare, on a path from ``lk_mask_i`` through the victim
choice to ``p4_vic_dirty_o``.

8.7 Data unit synthesis
-----------------------

The data unit is laid out as two units, the array part ``crw_dat_arr`` and the
buffer part ``crw_dat_buf`` (section 6.3). Each was synthesized alone at layout
sizes and timed before placement with ``make synth PNR_UNIT=dat_arr`` and
``make synth PNR_UNIT=dat_buf`` (``NUM_CORES=2``). The results are given in the
following table. Both meet 2,500 ps at WC with no failing endpoint, as written
and after floorplan-stage sizing, with the same worst slack.

========  =======  ======================================  ==========  ==================================
Unit      Cells    Macros                                  WC slack    Worst path
========  =======  ======================================  ==========  ==================================
dat_arr   22,171   48 fakeram7_256x256, 13                 +274.6 ps   ``corr_gnt_i`` to the address
                   fakeregfile_32x46                                   pins of the bank macros
dat_buf   27,646   15 fakeregfile_64x64, 13                +839.9 ps   ``ibuf_wr_beat_i`` to the write
                   fakeregfile_32x46                                   mask pins of the ingress RAM
========  =======  ======================================  ==========  ==================================

Both worst paths start at an input port, whose delay is 20% of the period.
With the egress's last-beat report registered, the buffer part gives 27,633
cells and the same worst path and slack.
The cells by sub-unit are given in the following table, against the data unit
synthesized whole before the split (``PNR_UNIT=dat``, 66,877 cells).

=======================  =======  =======
Sub-unit                 Whole    Split
=======================  =======  =======
Four banks               20,184    5,792
Array encoder             1,618    1,613
Array decoder             3,568    3,688
Correction encoder        1,618    1,613
Correction queue          5,629    5,101
Array part, own logic     --       4,364
Egress FIFO              18,406   18,074
Ingress buffer            7,179    7,085
Error lane                2,455    2,487
Unit top                  6,220    --
Total                    66,877   49,817
=======================  =======  =======

The banks were cut from 5,046 to 1,448 cells each. Each bank wrapper used to
register its 579-bit row after a binary row mux, although the macro's own
output is already registered. The banks now leave out that register and share
one after the bank mux, and both muxes take one-hot selects, so they map to
and-or cells.

The filter unit was synthesized alone in the same way, after its error queue
moved into a register-file ring, on a tree that differed from the final one
only in the queue's condition for writing a record straight into the head
register. It takes 34,628 cells, 26,100 of them in crw_sf itself and 7,500 in
the error queue (16 fakeregfile_32x46), against 41,808 and 16,227 in the older
slice run of section 8.4. It meets 2,500 ps at WC with 1,323 ps to spare, on a
path from the P5 update register to the victim outputs.

With ``make synth PNR_UNIT=sf`` on the tree of the data unit split, after the
wrapper took the two hand-off ports that crw_sf had gained, the filter unit
takes 32,882 cells, 24,389 of them in crw_sf itself and 7,465 in the error
queue, with 4 fakeram7_256x256 and 16 fakeregfile_32x46. It meets 2,500 ps at
WC with 941.8 ps to spare, on a path inside the error queue from its read
pipeline to its row count.

After the filter and the tag unit took their row pipeline from
``crw_set_pipe``, the filter unit takes 33,305 cells, 10,149 of them in the
row pipeline's own logic, 14,401 in crw_sf and 6,998 in the error queue, with
the same macros and the same 4,930 flops. The cell count is 423 above the
run before, while the area fell from 17,065 to 17,000 square microns. The
error queue, whose source did not change, took 6,736 cells before and between
6,998 and 7,359 in three runs on trees that differed only in crw_sf, so a
difference of this size is within the spread of the mapping. It meets
2,500 ps at WC with 1,012.8 ps to spare, on a path inside the error queue.

With the lost-error path of HN-R31 and the event budget of its error queue,
the filter unit takes 34,053 cells (``make synth PNR_UNIT=sf``), 7,758 of them
in the error queue and 14,869 in crw_sf, whose source did not change, with the
same macros and 17,065 square microns. It meets 2,500 ps at WC with 894.9 ps
to spare, on the path from the P3 error bits through the event budget to the
queue's write pointer. A first version that took the budget from the severity
split of the lost count left 397.4 ps on the same path, so the budget is
counted from the error bits alone.

With the yield of safe-form hits (HN-R37), the filter unit takes 34,422
cells, 15,070 of them in crw_sf and 7,790 in the error queue, with the same
macros, 4,885 flops and 17,104 square microns. It meets 2,500 ps at WC with
811.0 ps to spare, on the path from the array output through the tag compare
and the yield to ``p3_unknown_o``, 36 levels. The netlist passes ``make gate-x``, and has not
been run through ``make gate-test``.

8.8 Registers without reset
---------------------------

Only data registers go without reset, so that a wide payload costs a plain
flop. Each is written together with a valid bit, state or pointer that is
reset, or in a pipeline stage whose valid bit is reset, and is read only under
it, so its value after reset is never used. The RAM wrappers reset neither the
array nor the output register (section 6.6). The registers of each layout unit
that ``make unreset-flops`` lists are given in the following table. The
victim pool has none, and dat_arr and io were not listed.

=========  ====================================  ===========================================
Unit       Registers                             Read only with
=========  ====================================  ===========================================
trk_queue  CompAck-wait entry line, requester    the entry's live bit, and the link's valid
           and txn, link request of the line     bit
           queue
trk_state  request fields of each entry (line,   the entry's state, which is free after
           op, requester, txn, merge and         reset
           home-write flags)
trk_issue  request table entries, response       the tracker's busy bit, ``rsp_valid_o``
           fields
pipe       memory read queue and victim queue    the queue pointers and counts, the fill's
           entries, fill line and poison,        valid, the header's pass (its tracker is
           header table, snoop push fields       busy) and ``snp_push_o``
sf, tag    error queue head, RAM read            the queue count, the RAM read's valid and
           registers, stage fields of P1 to      the stage's valid bit
           P5, the tag unit's victim address
snp        line of each snoop tracker, send      the tracker's active bit, the queue count
           queue entries
mem        write CAM lines, R and B beat         the CAM live bits, the beat valids, the
           registers, read buffer forwarding,    forwarding valids, the fill's valid, the
           fill line, queue entries, slot        queue counts and the lookup stage
           table lookups
dat_mbuf   crw_atom stage and output fields,     the stage valids of crw_atom and the held
           held lines                            line's valid bit
dat_buf    egress slot data and read stages,     the slot valid bits and the read stage
           ingress read stages, error queue      valids, the queue count
           entries
mnt        egress RSP queue entries and ports    the queue counts
           of the pipe reservations
io_rd      burst table entries, beat addresses   the burst's live bit, the entry's valid bit,
           of the response contexts, entry and   the walker's active bit, the stage valids
           walker lines, R stage fields, FIFO    and the FIFO counts
           entries
io_wr      burst table entries, assembly         the burst's live bit, the assembly's active
           address and slots, merge stage        bit, the merge stage valid, the slot's free
           fields, slot lines, bursts, byte      bit, ``b_valid_o``, the send stage valids
           enables, poison and full flags, B     and the FIFO counts
           register, WriteData stage fields,
           FIFO entries
io_issue   slot lines, contexts, bursts and      the slot's valid bit, the REQ valid
           write flags, REQ register fields
=========  ====================================  ===========================================

==============
9 I/O bridges
==============

Each of the two ``crw_io`` instances turns one AXI4 slave port into line
requests on one crossbar port, node 16 or 17. The read half and the write half
are separate modules (``crw_io_rd``, ``crw_io_wr``) that share a third,
``crw_io_issue``, which holds the issue slots, the line queues, the REQ output,
the credit counters and the decode of RSP and DAT from the home. ``crw_io``
only connects the three. Burst decoding and the beat address rules are
functions in ``crw_io_pkg``.

9.1 Issue slots and line queues
-------------------------------

The bridge holds two issue slots for each slice, one for each I/O tracker that
the slice keeps for it. A line request takes a free slot of its slice and
carries the slot number in bits 3:0 of its ``txn`` and the slot's generation
in bits 7:4, so every RSP and DAT from the home finds its slot directly. A read frees its slot at the last CompData beat and a
write at its Comp.

Line requests wait in queues by slice, eight for reads and eight for writes
(``crw_io_queue``, one instance for each direction). The entries of the read
queues are reorder buffer entries and those of the write queues are write
slots, 16 of each. Every entry records its queue and, in a 16 x 16 age matrix,
the entries of its queue that were pushed before it. An entry may go when it
does not wait for its line and its owner does not hold it back, and each queue
offers the oldest such entry. A later line of a slice therefore passes a line
that waits, and the only order kept within a queue is that of entries that
become ready together.

An entry waits while a slot holds a request for its line. The wait is set at
the push from the two slots of the line's slice, or later by a compare of
each issued line with every queued entry, and it is cleared when that slot is
freed. An issue in the cycle of a push is compared with the pushed line as
well, so there is never a second request for a line. Only one request goes
out per cycle, so the wait of every entry is current when the next one is
picked.

A round-robin arbiter (``crw_rr_arb``) picks one slice among the queues that
offer an entry and have a free slot, one for reads and one for writes, and
the read and write picks take turns when both can go. The chosen entry gives
the line, the context and, for a write, the burst and the request opcode.

The offers are formed from registers only (membership, age, waits and the
write holds of section 9.3). The selection path is the age matrix, an 8:1
multiplexer of the offered entry, a 16:1 multiplexer of its line and the line
compares for the waits, and it ends in the REQ register, the slot table and
the wait flags.

REQ and WriteData are sent against credit counters for the crossbar port
buffers, and RSP and DAT from the home are always sunk, with their credits
returned as they arrive.

9.2 Reads
---------

Accepted AR bursts take a free entry of an eight-entry table, and a FIFO of
entry numbers keeps their AR order for the line walker. The walker steps
through the lines of the oldest burst not yet walked, one line per cycle,
gives each line a free entry of a 16-line reorder buffer tagged with its
burst, and pushes the entry into the read queue of its slice. CompData beats are written into the buffer (a 32 x 257
``crw_ram_1r1w``, data and poison) at the row of their line and beat.

The walker links the entry of each line to the entry of the next line of
its burst, and the last line of a WRAP burst that starts inside a line back to
its first. Every live burst keeps a response context of its own, which holds
the low seven address bits of its next beat, its beat count and the entry of
its current line. A context that has passed every placed line waits, and the
walker hands it the entry of the next line as the line is placed.

A burst may send its next beat when both beats of its current line have
arrived and no older burst of its ARID is live. Among such bursts the oldest,
found from the age bits of the burst table, reads its row and pushes the R
beat into a four-entry output FIFO. One beat leaves per cycle, and the next
beat may come from any burst. Bursts of different IDs therefore interleave in
the order their data comes, bursts of one ID return in AR order, and a slow
line holds back only the later bursts of its own ID. Buffer reads are issued
only while the FIFO and the two read cycles in flight leave room, so R
backpressure stalls the pick and never drops a beat.

The pick is formed from registers only (the burst table, the contexts and the
beat flags of the buffer). The selection path is a 16:1 multiplexer of each
context's beat flags, the age compare, an 8:1 multiplexer of the chosen
context and its beat address step, and it ends in the contexts, the buffer
read address and the entry flags. A beat step never spans a line, so the
context leaves its line exactly when bit 6 of the beat address changes, or at
every beat of a FIXED burst, whose beats each have an entry.

A line leaves the buffer when its burst's response leaves it. A wrapping
burst keeps all its lines (at most eight) until its last beat, because it can
come back to its first line. Lines take entries in AR order, so the oldest
live burst either has an entry for every line or is the burst being walked,
which then holds every taken entry. Either way it can return all its lines,
and the oldest-first pick never passes over it, so the buffer cannot
deadlock.

9.3 Writes
----------

Accepted AW bursts take a free entry of an eight-entry table that also holds,
for each burst, the count of its lines not yet completed, its error flag and
the live entries of its AWID that were accepted before it. A FIFO of entry
numbers keeps the AW order, and W beats are accepted for its oldest burst.
Each beat is masked to its byte lanes and merged into a line slot of a 32 x
256 ``crw_ram_1r1w`` by its strobes, while the byte enables and beat poison of
the 16 slots are held in flops. A slot is closed when the burst leaves its
line, and a closed slot joins the write queue of its slice, or is freed at
once when no strobe was set. The first line of a wrapping burst that starts
inside a line stays open until the burst returns to it. The full byte mask
chooses WriteUniqueFull over WriteUniquePtl.

A write slot is held while an older burst with the same AWID has lines
without Comp, so a burst starts only after the previous one with its ID has
completed. The hold of each burst is registered from the burst table, one
cycle late. This is safe because an older burst only moves towards
completion, and a new burst has no line in a queue before the fourth cycle
after its AW is accepted. The lines of one burst are not ordered among
themselves, so each goes as soon as its slice has room. A FIXED burst makes
one request per beat to one line. Its beats share a queue, a wait and a hold,
so they always become ready together and leave oldest first, in beat order.

A DBID is queued, and its two WriteData beats are read from the slot and sent
against the DAT credit (``crw_io_wdata``). The slot is then free. A burst may
send its B once it is assembled, every line has its Comp and no older burst of
its AWID is still live. A round-robin arbiter picks among such bursts, so B
responses of different IDs leave in the order their bursts complete.

The bridge RAMs tile into fakeregfile_32x46 macros, six for each RAM and 24
for the two bridges. This count was worked out from the wrapper's tiling rule
and not taken from a synthesis run.

9.4 Limits
----------

The choices that limit throughput below what the specification allows are
given in the following table.

==================================  =============================================
Choice                              Effect
==================================  =============================================
Lines walked in AR order            A read that waits for a slow line keeps its
                                    entries, and once its lines and those of
                                    the later reads of its ID fill the buffer,
                                    the reads behind them wait for entries.
Two slots per slice                 A slice whose two trackers are busy holds
                                    back every line of that slice.
Eight bursts per direction          At most eight reads and eight writes are
                                    accepted and not yet answered.
==================================  =============================================

A ReadOnce slot is freed at the last CompData beat from the slice. When a
core forwards the data, the slot is freed once both the last beat and the
home's Comp have arrived (interface specification, section 4.10), so the I/O
tracker of the forwarded read is free before the slot is used again.

A read that receives both a forward and the home's CompData writes each beat
from the first copy, using two beat flags of its slot. A poisoned home copy
that comes first reserves the read's ``txn`` and moves the slot to its next
generation (interface specification, section 5.3). Each slot counts the
reservations made since the last 512-cycle tick and in the tick before, and
those of the older count end at the next tick, so a reservation lasts 512 to
1,024 cycles. A DAT message whose generation lies within the reserved ones
below the current one is discarded.

9.5 Synthesis
-------------

``make synth PNR_UNIT=io NUM_CORES=1`` synthesizes one bridge from its
wrapper ``crw_io_layout`` and times the netlist at WC before placement. The
cells by module are given in the following table.

===================  =======  ======================
Module               Cells    Macros
===================  =======  ======================
crw_io and wrapper         2
crw_io_issue          10,738
Read line queue        3,878
Write line queue       3,822
crw_io_rd             15,998  6 fakeregfile_32x46
crw_io_wr             19,689  6 fakeregfile_32x46
Total                 54,127  12 fakeregfile_32x46
===================  =======  ======================

The netlist meets 2,500 ps at WC with 169.8 ps to spare, as written and after
the gate sizing pass. The worst path starts at the registered write hold in
``crw_io_wr``, passes through the oldest-ready pick, the slice arbiter and
the issued line, and ends in the line compare that sets the wait slot of a
write queue entry, 47 levels in all.

The bridge is past the 40,000 cells of one layout run, so ``make pnr`` takes
it as three units, one for each of its modules (section 8.5). Each was
synthesized alone from its wrapper with ``make synth PNR_UNIT=<unit>
NUM_CORES=1`` and timed at WC before placement. The results are given in the
following table. Every unit meets 2,500 ps with no failing endpoint, as
written and after floorplan-stage sizing, with the same worst slack.

========  =======  ===================  ===========  ======================================
Unit      Cells    Macros               WC slack     Worst path
========  =======  ===================  ===========  ======================================
io_rd     16,026   6 fakeregfile_32x46  +1,199.8 ps  a reorder buffer entry's valid bit
                                                     through the response pick to a burst
                                                     context's valid bit, 23 levels
io_wr     19,721   6 fakeregfile_32x46  +1,306.4 ps  the read pointer of the AW order FIFO
                                                     to ``w_ready_o``, 15 levels
io_issue  18,357   none                 +1.9 ps      ``wr_slot_hold_i`` through the
                                                     oldest-ready pick, the slice arbiter
                                                     and the issued line to the wait slot
                                                     of a write queue entry, 44 levels
========  =======  ===================  ===========  ======================================

The io_rd and io_wr runs were made before ``crw_io_issue`` was added and
were not repeated, because the RTL of neither unit has changed since. In
io_issue the two line queues take 4,073 and 4,025 cells and the rest of
``crw_io_issue`` 10,259. The three units hold 54,104 cells.

The worst path of io_issue is the worst path of the whole bridge, which
starts at the registered write hold in io_wr. In the unit it starts at an
input and is charged the 500 ps input budget, although ``wr_slot_hold_i`` is
formed in io_wr by an 8:1 select of registers. In the whole bridge the same
path has 169.8 ps to spare. Placement and wire delay are not in these
figures, and with 1.9 ps to spare this path will need the flow's timing
repair in io_issue.

Before placement, with ideal clocks, hold at BC misses by 10.8 ps in io_rd
and by 1.9 ps in io_wr, and io_issue meets it with 33.4 ps. The whole bridge
misses by 10.8 ps on the same paths as io_rd. In io_rd the failing paths run from ``fill_data_i``
and ``fill_poison_i`` straight into the write data of the reorder buffer's
register files, so the flow's hold repair must add delay on 257 input ports.
