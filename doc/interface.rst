Bidar-FIB interface
===================

Bidar-FIB answers one longest-prefix-match and ACL lookup per accepted request, exactly 30 cycles after acceptance, on a single clock. Table changes are written through the register port into a shadow copy of every table and become visible to lookups all at once when the card's epoch bit flips. The flip is ordered chassis-wide by a two-phase commit over the fabric port.

Ports
-----

All ports are synchronous to ``clk``. ``rst_n`` is asserted asynchronously and released through a two-stage synchronizer, so the logic leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises.

=================== ====== ===== ================================================
Port                Dir    Width Meaning
=================== ====== ===== ================================================
clk                 in     1     clock, 575 MHz
rst_n               in     1     asynchronous reset, active low
s_req_tvalid        in     1     lookup request valid
s_req_tready        out    1     lookup request ready
s_req_tdata         in     384   lookup request (see Request)
m_res_tvalid        out    1     result valid, no TREADY
m_res_tdata         out    128   result (see Result)
m_fab_tvalid        out    1     fabric transmit valid
m_fab_tready        in     1     fabric transmit ready
m_fab_tdata         out    64    fabric transmit beat
m_fab_tlast         out    1     last beat of a frame
s_fab_tvalid        in     1     fabric receive valid
s_fab_tready        out    1     fabric receive ready
s_fab_tdata         in     64    fabric receive beat
s_fab_tlast         in     1     last beat of a frame
chassis_time        in     64    chassis time in nanoseconds
s_axil_awvalid      in     1     AXI4-Lite write address valid
s_axil_awready      out    1     AXI4-Lite write address ready
s_axil_awaddr       in     16    byte address
s_axil_awprot       in     3     ignored
s_axil_wvalid       in     1     write data valid
s_axil_wready       out    1     write data ready
s_axil_wdata        in     32    write data
s_axil_wstrb        in     4     byte strobes, see Registers
s_axil_bvalid       out    1     write response valid
s_axil_bready       in     1     write response ready
s_axil_bresp        out    2     OKAY (0) or SLVERR (2)
s_axil_arvalid      in     1     read address valid
s_axil_arready      out    1     read address ready
s_axil_araddr       in     16    byte address
s_axil_arprot       in     3     ignored
s_axil_rvalid       out    1     read data valid
s_axil_rready       in     1     read data ready
s_axil_rdata        out    32    read data
s_axil_rresp        out    2     OKAY (0) or SLVERR (2)
irq                 out    1     level interrupt, any enabled status bit set
=================== ====== ===== ================================================

Build options
-------------

The default build has IPv6 with the host tables, the ACL stage and the coordinator role. Each of the three can be left out with its own define, and any combination of the defines is a valid build:

================ ========================================= ===========================
Define           Removes                                   BUILD bits cleared
================ ========================================= ===========================
``BF_NO_IPV6``   IPv6 lookups and routes, host tables A/B  0 (IPv6), 4 (host tables)
``BF_NO_ACL``    the ACL stage                             1 (ACL)
``BF_NO_COORD``  the coordinator role                      2 (coordinator)
``BF_MINIMAL``   all three, as if the three were defined   0, 1, 2 and 4
================ ========================================= ===========================

The project ships five builds, each with its file list in ``rtl/``: the default build (``bf_default.f``), the minimal build (``bf_minimal.f``), and one build for each option alone (``bf_no_ipv6.f``, ``bf_no_acl.f`` and ``bf_no_coord.f``). Software tells the builds apart by the BUILD register, whose bits are set for the parts present. ``BF_REDUCED`` selects small tables for simulation and layout and changes sizes only.

============================ ================================ =================
Size                         default                          reduced
============================ ================================ =================
VRF index bits used          12                               3
root slots                   16,384                           32
pool level 1 to 5 nodes      128, 512, 2,048, 16,384, 98,304  8, 8, 16, 64, 512
next-hop index bits used     16                               8
ECMP group index bits used   12                               5
change queue words           4,096                            512
ACL buckets per way          160                              10
host table A buckets a way   5,120                            28
host table B buckets a way   512                              12
============================ ================================ =================

Where fewer index bits are used than the field carries, the upper bits are ignored, so software must keep VRF, next-hop and group numbers below the table size.

The build without IPv6 has no host tables, so it keeps IPv4 /32 routes in the tree.

Lookup requests
---------------

A request is accepted in a cycle where ``s_req_tvalid`` and ``s_req_tready`` are both high. The 16-cycle frame counter starts at 0 in the first cycle out of reset. Cycle 15 of every frame is the slot cycle, in which ``s_req_tready`` is low. After reset, ``s_req_tready`` stays low while the root slots are cleared, one a cycle, and rises in the cycle given under Reset and initialization. From then on ``s_req_tready`` is high in every cycle except the slot cycle, whatever the state of the update path, so at most 15 requests are accepted in every 16 cycles. The request port has no other backpressure.

Request layout (``s_req_tdata``, bit 0 first):

========== ========= =====================================================
Bits       Field     Meaning
========== ========= =====================================================
15:0       tag       returned with the result
27:16      vrf       VRF number
28         family    0 IPv4, 1 IPv6
36:29      protocol  IP protocol
52:37      src_port  L4 source port
68:53      dst_port  L4 destination port
100:69     flow_hash hash used for the ECMP member choice
228:101    src_addr  source address, IPv4 in bits 31:0 of the field
356:229    dst_addr  destination address, IPv4 in bits 31:0 of the field
383:357    reserved  ignored
========== ========= =====================================================

The upper 96 bits of an IPv4 address field are ignored. In the build without IPv6, a request with family 1 returns a miss.

Results
-------

Every accepted request produces exactly one result. ``m_res_tvalid`` is high on the 30th rising edge after the edge that accepted the request, for one cycle, so results leave in acceptance order and at most 15 in 16 cycles. The receiver is always ready.

Result layout (``m_res_tdata``, bit 0 first):

========== ============= ================================================
Bits       Field         Meaning
========== ============= ================================================
15:0       tag           the request's tag
16         epoch         epoch sampled when the request was accepted
17         acl_hit       an ACL rule matched
19:18      acl_action    0 permit, 1 deny, 2 redirect
33:20      acl_count     count index of the matching rule or default action
34         uncorrectable a double-bit error was met, next-hop fields are 0
35         route_hit     a route matched and its next hop is valid
37:36      source        0 none, 1 tree, 2 host table A, 3 host table B (see Host routes)
45:38      prefix_len    length of the matched route
46         ecmp          the route points to an ECMP group
52:47      member        chosen member, 0 when not ECMP
68:53      nh_index      next-hop index after the member choice
100:69     nh_data       next-hop data word
127:101    reserved      0
========== ============= ================================================

The route is the longest prefix in the request's VRF and family that contains the destination address, in the tables of the epoch sampled at acceptance. A route holds an ECMP flag and a 16-bit index. A route without the flag names its next hop directly (``member`` is 0). A route with the flag names a group (the low 12 bits of the index). The group holds a size s from 1 to 64 and 64 member next-hop indices, and the member chosen is ``m = (flow_hash * s) >> 32``, using the full 32-bit hash. ``nh_data`` is the next-hop table's word for ``nh_index`` in the same epoch. A miss returns ``route_hit`` 0, ``source`` 0 and every next-hop field 0.

When a word that the lookup uses holds an uncorrectable error, the result has ``uncorrectable`` 1, ``route_hit`` 0, ``source`` 0, and ``prefix_len``, ``ecmp``, ``member``, ``nh_index`` and ``nh_data`` all 0. The words it uses are the root slot and the node words on its path, the host rows it reads (see Host routes), the group's size and chosen member for an ECMP route, and the next-hop word. ``tag``, ``epoch`` and the ACL fields are the same as without the error, and the reserved bits are 0. A single-bit error anywhere is corrected and the answer is the same as without it. The words each lookup counts are given under Error counters.

The ACL fields give the action of the highest-priority ACL rule that matches the request in the epoch sampled at acceptance, or the default action of that epoch when no rule matches (``acl_hit`` 0). A redirect, from a rule or from the default action, replaces the route's next hop or group before the member choice: ``route_hit`` is 1 even without a route, ``ecmp`` and the index come from the redirect, and ``source`` and ``prefix_len`` stay those of the route (0 without one). The matching rules are given under ACL. In the build without the ACL stage, ``acl_hit`` is 0, ``acl_action`` is permit and ``acl_count`` is 0.

When a bucket row read by the lookup's ACL search holds a double-bit error, the result has ``uncorrectable`` 1, ``acl_hit`` 0, ``acl_action`` deny and ``acl_count`` 0, and the route fields are 0 as above, so no redirect applies.

Software must set every next hop and group that a route refers to, in the same batch or an earlier one. The next-hop and group tables are not cleared by reset. An entry that was never set holds undefined data, which a lookup can read as corrected or uncorrectable and then counts like any other word, so a result through such an entry is undefined.

The replay after a decision copies every touched next hop and group from the active copy into the shadow copy. A word read with a corrected error is copied with a fresh code. A word read with an uncorrectable error is copied with two bits of its code inverted, so the copy reads uncorrectable as the original does. For a group the two bits are in the size code, which every lookup through the group uses. A copy of an entry that was never set can therefore read uncorrectable as well.

ACL
---

The ACL holds 16 tuples. Each tuple has a descriptor, which selects the key fields its rules compare, and a table of rules. The ranges, the descriptors and the default action have one copy per epoch, and a rule is valid in an epoch with a priority and an action of its own in that epoch. After reset every range is empty, every descriptor is IPv4 with every field any and no range enabled, every table is empty, and the default action is permit with count 0 and no redirect.

Descriptor fields:

============= =============================================================
Field         Meaning
============= =============================================================
family        0 IPv4, 1 IPv6, and a request of the other family never matches
vrf exact     1 compares all 12 VRF bits, 0 ignores the VRF
src length    source prefix length, 0 to 32 (IPv4) or 0 to 128 (IPv6)
dst length    destination prefix length, as src length
protocol      1 compares the protocol, 0 ignores it
src port mode 0 any, 1 exact, 2 range label
dst port mode as src port mode
src ranges    32 enable bits, one per source range
dst ranges    32 enable bits, one per destination range
============= =============================================================

There are 32 source and 32 destination port ranges, each an inclusive pair (low, high). A range with low above high holds no port. The label of a port in a tuple is the lowest-numbered range that the tuple enables and that holds the port. When the port mode is range and no enabled range holds the port, the tuple cannot match the request.

The key of a request in a tuple is formed field by field. The VRF is kept or set to 0. A prefix of length L keeps the L most significant bits of the address, counted from bit 31 for IPv4 and bit 127 for IPv6, and sets every other bit of the 128-bit field to 0. The protocol is kept or set to 0. A port is set to 0 in mode any, kept in mode exact, and replaced by its label in mode range. A rule matches a request when the tuple's family equals the request's, every range-mode port has a label, and the rule's key equals the request's key. A tuple holds each key at most once.

Among the rules that match in the lookup's epoch, the one with the highest priority wins, and on equal priority the one in the lower-numbered tuple. The result carries its action and count index. An action is permit, deny or redirect, with a 14-bit count index, and a redirect names a next hop or, with its ECMP flag, a group (the low 12 bits of the index), as a route does.

Each tuple stores its rules in two ways of 160 buckets (10 in the reduced build) of four entries. A lookup reads one bucket row in each way of every tuple that can match it, that is every tuple whose family equals the request's and whose range-mode ports have labels. The bucket of way w is ``(h * B) >> 16``, where B is the bucket count and h is a 16-bit CRC of the 116-bit string {VRF, protocol, source port, destination port, source fold, destination fold} of the request's key in the tuple, taken most significant bit first. A fold is the XOR of the four 32-bit words of the address field. The CRC starts from 0 and, for each bit d, shifts the register left by one and XORs in the polynomial when d differs from the bit shifted out, with polynomial 0x8BB7 for way 0 and 0xC867 for way 1. A double-bit error in a row read flags the result as given under Results. A single-bit error is corrected.

Change records
--------------

Software writes change records, one 32-bit word at a time, to the change-queue window register. Every record starts with a head word. A batch is any number of records followed by a batch-end record.

Head word:

======= ======== ===========================================
Bits    Field    Meaning
======= ======== ===========================================
21:0    body     depends on the kind
27:22   words    number of words in the record, head included
31:28   kind     record kind
======= ======== ===========================================

============ ====== ====== ==============================================
Kind         Code   Words  Body of the head word
============ ====== ====== ==============================================
route add    1      6      vrf 11:0, length 20:13, family 21
route delete 2      6      vrf 11:0, length 20:13, family 21
next-hop set 3      2      next-hop index 15:0
group set    4      33     group 11:0, size 18:12 (1 to 64)
ACL add      5      12     tuple 3:0, action 5:4, redirect ecmp 6, priority 20:7
ACL delete   6      11     tuple 3:0
range set    7      2      range 4:0, port 5 (0 source, 1 destination)
tuple set    8      4      tuple 3:0
default set  9      2      action 5:4, redirect ecmp 6
batch end    15     2      batch number 15:0
============ ====== ====== ==============================================

Route records: words 1 to 4 hold address bits 31:0, 63:32, 95:64 and 127:96. An IPv4 prefix uses word 1 only, and words 2 to 4 must be 0. Word 5 holds a route word: index 15:0, ecmp 16, length 30:24, valid 31. For an add, the route word gives the route's own result, valid must be 1 and the length field is ignored. For a delete, the route word gives the cover, the longest prefix that contains the deleted one in the batch's final state, with its own length, or valid 0 when there is none. The cover of a host route (see Host routes) is ignored. Every address bit below the prefix length must be 0. A prefix length above 32 for IPv4 is malformed, and so is one above 128 for IPv6, or above 64 in the build without IPv6 host tables.

Next-hop set: word 1 is the next-hop data. Group set: words 1 to 32 hold the 64 members, two per word, member 2k in bits 15:0 and member 2k+1 in bits 31:16 of word k+1. Members past the size are stored but never chosen.

Batch end: word 1 is the number of records in the batch, batch end excluded.

ACL add and delete: words 1 to 10 hold the rule's key, as the request's key in the tuple.

======= =============================================================
Word    Contents
======= =============================================================
1       source port 15:0, destination port 31:16 (a label in range mode)
2       VRF 11:0, protocol 23:16
3 to 6  source address bits 31:0, 63:32, 95:64 and 127:96
7 to 10 destination address, as words 3 to 6
11      redirect index 15:0, count index 29:16 (add only)
======= =============================================================

Range set: word 1 holds the low port in bits 15:0 and the high port in bits 31:16. Tuple set: word 1 holds family 0, vrf exact 1, protocol exact 2, source port mode 5:4, destination port mode 7:6, source length 15:8 and destination length 23:16. Word 2 holds the source range enables and word 3 the destination range enables. Default set: word 1 holds the redirect index in bits 15:0 and the count index in bits 29:16.

An action of 0 is permit, 1 deny and 2 redirect. The redirect index and ECMP flag are stored for every action and used only by a redirect.

A record is malformed when its kind is unknown or reserved, its word count differs from the table, a length is out of range, an address has bits set below the prefix length, an IPv6 route arrives in the build without IPv6, or a group size is 0 or above 64. A batch whose record count differs from the batch end's count fails with its own reason (4, count mismatch).

ACL records are malformed in the build without the ACL stage, and also when:

* an action is 3
* a tuple set gives a port mode of 3, a length above 32 for IPv4 or above 128 for IPv6, or IPv6 in the build without IPv6
* a tuple set names a tuple that holds an entry in either epoch (its ACL_ENTRIES count is not 0)
* an ACL add or delete gives a key bit that the tuple's shadow descriptor sets to 0, or a range-mode port above 31
* after the batch end, two ranges of one port that a shadow descriptor enables overlap (share a port). This is checked on the batch's final ranges and descriptors, so a batch may pass through overlapping states.

Rules within a batch:

* The tables after a batch are those that applying its records in the order written would give. A later change to the same prefix overrides an earlier one in the same batch. Adding a prefix that exists replaces its result. Deleting a prefix that does not exist changes nothing.
* Route records are applied in chunks. A chunk ends after its 64th route, at the batch end and at any record that is not a route. Within a chunk, routes are applied in order of VRF, family and first address, and routes with the same VRF, family and first address are applied in the order written, so a later change to a prefix is applied after an earlier one.
* A record that is not a route is applied after every route written before it and before every route written after it.
* Next-hop and group records in a batch change only the shadow copy, so lookups see them with the batch's routes at activation.
* A delete's cover is trusted. A wrong cover gives wrong answers inside the deleted prefix until that range is changed again.
* Range, tuple, default and rule records change only the shadow copy. An ACL add of a key that the tuple holds replaces its priority and action in the shadow epoch, and a delete of a key that is not valid in the shadow epoch changes nothing.
* An ACL add of a new key fails the batch with reason 7 when no free entry is found within 32 bucket reads, and any ACL add or delete fails it with reason 6 when a row it reads holds a double-bit error.

Host routes
-----------

In a build with host tables, IPv4 /32 and IPv6 /128 routes are held in host table A, and IPv6 /65 to /127 routes in host table B. Every other route, and every route in the build without host tables, is held in the tree. Both tables are exact-match tables of two ways, each bucket holding four entries, and every lookup reads one bucket of each way of table A and, for IPv6, of table B.

A lookup takes its answer from the first of these that has a route in the request's VRF and family:

#. host table A, a route equal to the full destination address (``source`` 2, ``prefix_len`` 32 or 128),
#. host table B, the longest route whose first ``length`` bits equal the destination's (``source`` 3, ``prefix_len`` 65 to 127),
#. the tree, the longest prefix up to /31 for IPv4 or /64 for IPv6 (``source`` 1).

A host route therefore wins over every tree route of the same address, because it is longer, and a tree route and a host route that contain one address are both kept. Adding 10.1.2.3/32 beside 10.1.2.0/24 leaves the /24 in force for every other address of its range. Deleting the /32 brings the /24 back for 10.1.2.3, and deleting the /24 does not touch the /32.

Rules for host routes, in addition to the rules of a batch:

* Host routes are not part of the chunks of tree routes. They are applied in the order written, so the rules below see the host routes written before them.
* An add of a host route that exists changes its result only in the shadow copy, in place.
* An add of a new host route takes a free entry of its table, one that holds no route in either the active or the shadow copy. When none of its key's two buckets has one, the builder moves routes between their two buckets to make room, searching for a path with at most 32 bucket reads. A route being moved answers every lookup in both epochs at every cycle, with the same result.
* A delete marks the route absent in the shadow copy. Its entry stays in use until the replay after the batch's decision, so a delete and an add of another route in one batch need two entries. A route added and deleted in one batch frees its entry at once.
* Host table B holds at most eight routes per VRF and /64 (VRF and address bits 127:64). The count is of routes in the active copy or in the shadow copy as it stands when the add is applied, so a route of the active copy deleted earlier in the same batch still counts, and a route both added and deleted in the batch does not. An add of a ninth route fails the batch with reason 8.
* An add that finds no free path within 32 bucket reads moves nothing and fails the batch with reason 7. Below the rated load (32,768 routes in table A, 80 % of its 40,960 entries) this is rare, and it becomes likely only as a table approaches full. A table has 2 × 4 entries per bucket of the size table, so 224 in table A and 96 in table B at the reduced size, and a test that must not meet reason 7 keeps a table below about half full.
* A host row read by the builder with a double-bit error fails the batch with reason 6.

The entries in use in each table are counted in HOST_COUNT_A and HOST_COUNT_B. An entry counts from the add that takes it until it is invalid in both epochs. A delete of a route added in the same batch ends the count at once, and otherwise the replay after the decision ends it.

Batches
-------

Records of a batch are taken by the builder from the change queue and applied to the shadow copy. When the batch end is consumed with a matching count, the batch is prepared and the card votes YES when asked. A batch fails when a pool level refuses an allocation (see Pool levels and the reserve), a tree would pass height 5, a record is malformed, the count does not match, a log overflows, a probe, a host row read or an ACL record meets an uncorrectable error, an ACL add or a host route finds no free entry within its bound, or host table B already holds eight routes in the new route's VRF and /64. The failure reason is kept in the batch status register and the batch-failed interrupt is raised. The builder then discards every queued record up to and including that batch's batch end, and the shadow copy is restored from the active copy.

Records that are rejected or discarded are skipped by the word count of their own head word (a count of 0 is taken as 1), and a batch-end head always ends the batch. While a failed batch is being discarded its state is discarding, until its batch end is consumed. The shadow copy is then restored (state replaying), and the state stays failed until the decision for that batch. BATCH_CYCLES counts from the cycle the batch's first record is taken to the first cycle it is prepared.

The touched log holds 2,048 entries (512 in the reduced build). Every root slot, next hop and group that a batch changes takes an entry. A root slot takes one entry per batch however often it changes, and a next hop or group takes a further entry only when four other entries have been logged since its last one. A batch that needs more entries fails with reason 5. Each host table has a log of its own that takes one entry for every row write of the batch, 2,048 entries (256 in the reduced build), and a batch that writes more rows of one host table also fails with reason 5.

The builder takes no record of the next batch until the current batch has been committed or aborted and the shadow copy has been brought back to equal the active copy. The queue holds what software writes meanwhile.

The change-queue window never stalls. A write to the window while the queue is full is answered with SLVERR and takes nothing, so software retries the same word. Software can read the free word count first to avoid this.

Before a batch starts, the shadow copy equals the active copy. The builder writes only shadow copies and nodes created in the current batch, and a node reachable from an active root is never written. A lookup therefore never meets a builder write, and the order between lookups and builder writes is free.

Pool levels and the reserve
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tree nodes come from five pool levels (see Build options for their sizes). Each level keeps a reserve of free nodes:

============ ===== ===== ===== ===== ===== =====================================
Size         L1    L2    L3    L4    L5    Guaranteed delete batch (D)
============ ===== ===== ===== ===== ===== =====================================
default      64    256   256   256   256   up to 64 route deletes
reduced      4     4     8     16    16    up to 4 route deletes
============ ===== ===== ===== ===== ===== =====================================

The reserve of a level is the smaller of 4 × D and half the level. POOL_FREEn counts every free node of the level, the reserve included, and between batches it never falls below the reserve.

At batch begin the margin of a level is its free count minus its reserve. A batch replaces a node when it copies a node of the active tree or takes one out of the tree, and allocates one for every copy and every new node. An allocation at a level is granted when the level has a free node and the batch's allocations there, this one included, do not exceed its replaced nodes there plus the margin. The replaced node of a copy is counted before the copy is allocated. A batch whose node count at a level does not grow at any point can therefore take every free node of that level, the reserve included, while a batch that grows a level can take only its margin there. The first refused allocation fails the batch with reason 1.

Every batch that holds at most D route deletes and no route adds prepares without reason 1 whatever the margins, because one route delete copies at most four nodes at a level (the nodes of its two boundary paths and a sibling for each endpoint that it removes), and a batch copies a node at most once, so never more nodes than the level has in use. Host route deletes, next-hop, group and ACL records take no pool node and do not count towards D. A larger batch of deletes prepares when its copies fit the free nodes. A batch that is refused leaves every POOL_FREEn as it was before the batch, once it has been aborted.

Epochs and activation
---------------------

Each card holds one epoch bit, 0 after reset. A lookup samples it in its acceptance cycle and carries it to its result. Activation of a committed batch flips the bit. The registered chassis time of a cycle is the value of ``chassis_time`` sampled at the rising edge that starts it. The activation cycle is the first cycle whose registered chassis time is at or past the activation time. A lookup accepted in the activation cycle or later uses the new epoch, and a lookup accepted one cycle earlier uses the old epoch for its whole path, next hop included. When COMMIT arrives after its activation time has passed, the card flips at once and raises the late-activation interrupt.

After the flip, nodes replaced by the batch are freed only after every lookup and probe of the old epoch has left the pipeline, and the touched entries are copied into the new shadow copy. For the host tables, every bucket row written by the batch has the new active half of each entry copied into its shadow half. The commit protocol, its frames and its recovery rules are given under Commit protocol.

Registers
---------

All registers are 32 bits. Each channel takes one transaction at a time. A write takes effect in the cycle its response is raised, and a read is answered two cycles after its address is taken. Writes with ``s_axil_wstrb`` other than ``4'hf`` are answered with SLVERR and change nothing. Unmapped addresses answer SLVERR, and a read of one returns 0. A write to a read-only register answers OKAY and changes nothing. Reserved bits read 0.

======= ================ ==== ===================================================
Address Name             Type Meaning
======= ================ ==== ===================================================
0x0000  ID               RO   0x42464942
0x0004  BUILD            RO   0 IPv6, 1 ACL, 2 coordinator, 3 reduced, 4 host tables
0x0008  CARD             RW   3:0 card number, reset 0
0x000C  STATUS           RO   0 initialization done, 1 active epoch
0x0020  CQ_WINDOW        WO   change-queue window, reads 0
0x0024  CQ_FREE          RO   free words in the change queue
0x0030  BATCH_STATUS     RO   2:0 state, 7:4 failure reason, 31:16 batch number
0x0034  BATCH_RECORDS    RO   records consumed in the current batch
0x0038  BATCH_CYCLES     RO   cycles from the batch's first record taken to prepared
0x0040  POOL_FREE1       RO   free nodes at pool level 1, reserve included
0x0044  POOL_FREE2       RO   level 2
0x0048  POOL_FREE3       RO   level 3
0x004C  POOL_FREE4       RO   level 4
0x0050  POOL_FREE5       RO   level 5
0x0060  CORR_COUNT       RO   corrected words, saturating
0x0064  CORR_WHERE       RO   last corrected word, 31:28 table, 27:0 address
0x0068  UNCORR_COUNT     RO   uncorrectable words, saturating
0x006C  UNCORR_WHERE     RO   last uncorrectable word, as CORR_WHERE
0x0070  CRC_COUNT        RO   received frames dropped for a bad CRC
0x0074  RETX_COUNT       RO   frames retransmitted
0x0078  SCRUB            RW   0 scrubber enable, reset 1
0x007C  SCRUB_PASSES     RO   passes the scrubber has finished, wraps
0x0080  IRQ_STATUS       W1C  interrupt status
0x0084  IRQ_ENABLE       RW   interrupt enable, reset 0
0x0090  HOST_COUNT_A     RO   15:0 entries in use in host table A
0x0094  HOST_COUNT_B     RO   15:0 entries in use in host table B
0x00A0  ACL_ENTRIES0     RO   entries of tuples 0 and 1, see below
0x00A4  ACL_ENTRIES1     RO   tuples 2 and 3
0x00A8  ACL_ENTRIES2     RO   tuples 4 and 5
0x00AC  ACL_ENTRIES3     RO   tuples 6 and 7
0x00B0  ACL_ENTRIES4     RO   tuples 8 and 9
0x00B4  ACL_ENTRIES5     RO   tuples 10 and 11
0x00B8  ACL_ENTRIES6     RO   tuples 12 and 13
0x00BC  ACL_ENTRIES7     RO   tuples 14 and 15
0x0100  COORD_BATCH      RW   15:0 batch number to commit
0x0104  COORD_MASK       RW   15:0 participant mask
0x0108  COORD_TIMEOUT    RW   vote timeout in cycles
0x010C  COORD_LEAD_LO    RW   activation lead in nanoseconds, bits 31:0
0x0110  COORD_LEAD_HI    RW   bits 63:32
0x0114  COORD_START      WO   write 1 to start the commit
0x0118  COORD_STATUS     RO   coordinator state and last outcome
0x011C  COORD_VOTES      RO   15:0 YES votes, 31:16 NACK votes
0x0120  LINK_TIMEOUT     RW   retransmission timeout in cycles
0x0124  COORD_ACK_WAIT   RW   cycles to wait for the acknowledgements of a decision, 0 for ever
0x0128  COORD_UNACKED    RO   15:0 cards that have not acknowledged the last decision sent to them
0x012C  COORD_SILENT     RO   15:0 cards that the coordinator's recovery still waits for, see Commit protocol
0x0140  PART_STATUS      RO   participant state, see Commit protocol
0x0144  PART_TIME_LO     RO   activation time of the last decided batch, 31:0
0x0148  PART_TIME_HI     RO   bits 63:32
======= ================ ==== ===================================================

Table codes in CORR_WHERE and UNCORR_WHERE: 0 to 5 node bank of that level (0 is the root slots), 6 group table, 7 next-hop table, 8 host table A, 9 host table B, 10 ACL bucket row (address: tuple 12:9, way 8, bucket 7:0).

ACL_ENTRIES0 to ACL_ENTRIES7 (0x00A0 to 0x00BC) hold the entry count of tuple 2k in bits 15:0 and of tuple 2k+1 in bits 31:16 of ACL_ENTRIESk. An entry counts while its rule is valid in either epoch, so once the replay after a commit or an abort has ended, the count is the number of the tuple's rules in the active epoch. These registers answer SLVERR in the build without the ACL stage.

Batch states: 0 idle, 1 building, 2 prepared, 3 failed, 4 discarding, 5 replaying. Failure reasons: 1 pool level exhausted, 2 height, 3 malformed record, 4 count mismatch, 5 log overflow, 6 uncorrectable error, 7 no free host entry within the search bound, 8 host table B full for the route's VRF and /64. The batch number in BATCH_STATUS bits 31:16 is taken from the batch end, so while a batch is building or being discarded it still shows the number of the previous batch whose batch end was consumed (0 after reset).

The coordinator registers (0x0100 to 0x011C and 0x0124 to 0x012C) answer SLVERR in the build without the coordinator, and HOST_COUNT_A and HOST_COUNT_B in the build without host tables. LINK_TIMEOUT exists in every build. COORD_TIMEOUT, the activation lead and LINK_TIMEOUT reset to 0, so software must set them before the first commit. COORD_ACK_WAIT also resets to 0, which leaves the coordinator waiting for every acknowledgement.

Error counters
~~~~~~~~~~~~~~

CORR_COUNT and UNCORR_COUNT count the words read with an error, and CORR_WHERE and UNCORR_WHERE name the last word counted. A word is a root slot, a pool node, a host row, a group entry, a next-hop entry or an ACL bucket row. A read counts as uncorrectable when a SECDED code that it uses holds an uncorrectable error, and as corrected when none does and at least one code was corrected, so a read adds at most one to one of the two counters. A read does not write the corrected word back, so a stored error is counted again at every read until the scrubber or a builder write replaces the word. Both counters saturate at 2^32 − 1.

============================ ==========================================================================
Reader                       Words read and counted
============================ ==========================================================================
lookup                       the root slot {epoch, VRF, family}, then one node at each level from 6 − h
                             to 5, where h is the height held in the root slot, then for an ECMP route
                             hit the group entry (only its size and the chosen member are used), then
                             for a route hit the next-hop entry, and beside these one row of each way
                             of host table A and, for IPv6, of host table B
probe of the route engine    the root slot and the nodes on its path, as for a lookup
builder table read           nothing, because group and next-hop entries are counted only by lookups,
                             so the replay's copy reads add nothing and raise no interrupt
host installer               one host row of one way for each access it makes in the slot
scrubber                     every root slot and every pool node below its level's high-water mark
host and ACL scrubbers       every host row and every ACL bucket row, one row in a slot cycle
ACL search of a lookup       one bucket row in each way of every tuple that can match the request (see
                             ACL), each row counted as one read
builder ACL row read         a bucket row, read by the installer for an ACL add or delete or by the
                             replay
============================ ==========================================================================

Every row of a lookup's ACL search is counted on its own, so the search adds one to UNCORR_COUNT for each row it reads with a double-bit error and one to CORR_COUNT for each row read with corrected errors only. Its WHERE names the first such row, in order of tuple and then way. The ACL search and the route path of one lookup are counted apart. A lookup or probe stops counting at its first uncorrectable word. The words it reads below that node are not counted, because their addresses came from the damaged word, and a lookup whose group entry is uncorrectable reads no next-hop entry. The route path of a lookup therefore adds at most one to UNCORR_COUNT, and its host rows one for each row read with an uncorrectable error. In the build without IPv6, an IPv6 lookup reads and counts nothing.

A word read by a lookup accepted in cycle a is counted at the rising edge at the end of cycle a + 4L + 4 for the node at level L (L = 0 for the root slot), at the end of cycle a + 7 for its host rows, at the end of cycle a + 8 for its ACL rows, and at the end of cycle a + 30 for its group and next-hop entries. A probe, a builder ACL row read and an ACL scrub read are counted in the same way, with a the slot cycle that took them. A host row read by the host installer or the host scrubber in slot cycle s is counted at the end of cycle s + 3. Several words can be counted at one edge, at most one per node level, four host rows, one group entry, one next-hop entry and the 32 rows of one ACL search, and the counter then rises by their number. The WHERE register then names the one with the highest table code, so an ACL row wins over a host row, a host row of table B over one of table A, a host row over a next-hop entry, a next-hop entry over a group entry and a deeper node level over a shallower one. Between host rows of one table, way 1 wins.

WHERE holds the table code in bits 31:28 and the address in bits 27:0. The address of a root slot is {epoch, VRF, family}, with the VRF cut to the VRF index bits used. The address of a pool node is its index in the level, the address of a host row is its bucket with bit 16 set for way 1, the address of a group entry is {epoch, group} and that of a next-hop entry is {epoch, next hop}, each cut to the index bits used.

The scrubber runs while SCRUB bit 0 is set and the node banks have no batch open. A batch is open there from the cycle after the builder takes the batch's first record until the batch's replaced nodes (on commit) or new nodes (on abort) have been freed. The scrubber uses the slot cycles of each bank that carry neither a probe nor a builder write. It reads the root slots, then the pool nodes of levels 1 to 5 below each level's high-water mark, and starts again. A word read with a corrected error is written back in a later free slot of its bank, unless a builder write to the word comes first. Scrub reads are counted like any other read, so the scrubber counts a single-bit error once and removes it, and counts a double-bit error once in every pass. SCRUB_PASSES is described below with the row scrubbers. An error stored in a scrubbed word has been read, and written back if correctable, by the time SCRUB_PASSES has risen twice after the error appeared. An open batch or a clear enable bit stops the scrubber, which then starts again with the word it was at. With the enable bit clear, every count comes from lookups, probes and builder reads alone.

Host rows and ACL bucket rows have scrubbers of their own, one for each host table and one for the ACL stage, enabled by the same SCRUB bit. They also run while a batch is open. Each takes the slot cycle of a way when its installer makes no access on that way, and reads one row in it. A host scrubber reads the buckets of way 0 in order and then those of way 1. The ACL scrubber reads the buckets of way 0 and then of way 1 of tuple 0, then those of tuple 1, and so on to tuple 15. A row read with a corrected error is written back in the next slot cycle that the installer leaves free on its way, and the scrubber reads no other row until then. An installer write to the row before that cancels the write-back. A row scrubber's pass ends when it reads its first row again, after the last row's write-back. SCRUB_PASSES rises by one when the node scrubber finishes level 5, provided that every row scrubber has made a whole pass that began after the previous rise. Without host tables and the ACL stage it therefore rises each time the node scrubber finishes level 5.

A pool node lies below the high-water mark once a batch has allocated it. An aborted batch puts the mark back where the batch found it, so the nodes that it took fresh, and may not have written, are not read.

Interrupts
----------

======= ============================================
Bit     Raised when
======= ============================================
0       a batch is prepared
1       a batch fails (reason in BATCH_STATUS)
2       a commit is done on this card
3       a batch is aborted on this card
4       a COMMIT arrived after its activation time
5       the coordinator's vote timeout expired
6       an uncorrectable error was met
7       a decision that the decision table of the Commit protocol document refuses, or an unexpected frame
8       the coordinator finished a decision that a card had not acknowledged
9       the coordinator's recovery has waited COORD_TIMEOUT cycles for a card that has not reported (COORD_SILENT), raised again at every further COORD_TIMEOUT
10      this card discarded a batch whose outcome it could not learn (out of sync), and software must reload it
======= ============================================

A status bit is set by its event and cleared by writing 1 to it. ``irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. An event in the same cycle as a clearing write leaves the bit set.

Reset and initialization
------------------------

While reset is asserted and until the synchronizer releases it, ``s_req_tready``, ``s_fab_tready``, ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low, and ``m_res_tvalid``, ``m_fab_tvalid``, ``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq`` are low. The cycle that starts with the second rising edge of ``clk`` after ``rst_n`` rises is cycle 1 out of reset. An input port never takes a transfer that the logic behind it cannot handle. Each ready rises in a fixed cycle and a transfer offered earlier waits for it:

========================================================= ================= ===========================
Ready                                                     First cycle high  Rises after this rising edge of ``clk`` following the rise of ``rst_n``
========================================================= ================= ===========================
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready`` 1                 2nd
``s_fab_tready``                                          3                 4th
``s_req_tready``, default size                            16,385            16,386th
``s_req_tready``, reduced size                            33                34th
========================================================= ================= ===========================

A write whose address and data are offered in cycle 1, or a read offered in cycle 1, is taken at the end of that cycle and answered by the rules under Registers, with its response valid from cycle 3. The fabric receive port waits for the commit unit, which takes its incarnation from the registered chassis time of cycle 2 and checks every frame against it. From then on ``s_fab_tready`` stays high until the next reset. The request port waits for the root slots to be cleared, one a cycle, and rises in frame cycle 0. Lookups accepted before reset are lost, and no result for them appears after reset. A reset clears the root slots of both epochs, the host rows and the ACL bucket rows (one row of every bank a cycle, within the root-slot sweep), so the card serves every lookup as a route miss with the reset default ACL action until its first batch is activated. It empties the change queue, clears every register to its reset value, sets the epoch to 0 and leaves the participant with no open batch.

Commit protocol
---------------

Every frame is six 64-bit beats with ``tlast`` on the sixth: a header, the sender's incarnation, the receiver's incarnation as last known by the sender, an information beat, a time beat and a CRC beat. Bits 31:0 of the CRC beat hold the CRC-32 of IEEE 802.3 (reflected polynomial 0xEDB88320, initial value and final XOR 0xFFFFFFFF) over the 40 bytes of the first five beats, each beat taken least significant byte first, and bits 63:32 are 0. The transmit port honours ``m_fab_tready`` and leaves at least one idle cycle between frames. The receive port is ready from cycle 3 out of reset, as given under Reset and initialization. A frame whose CRC is wrong, whose CRC beat has a bit set in 63:32 or whose ``tlast`` is not on the sixth beat is dropped and counted in CRC_COUNT.

Header beat:

======= ============ ===========================================
Bits    Field        Meaning
======= ============ ===========================================
3:0     kind         1 PREPARE, 2 VOTE, 3 COMMIT, 4 ABORT, 5 STATUS request, 6 STATUS, 7 ACK
7:4     source       sender's card number
11:8    destination  receiver's card number
27:12   sequence     per-peer sequence number
43:28   ack          sequence number acknowledged (ACK)
63:44   reserved     0
======= ============ ===========================================

Information beat:

======= ============== ===========================================
Bits    Field          Meaning
======= ============== ===========================================
20:0    reserved       0
22:21   last decision  0 none, 1 commit, 2 abort, 3 discarded out of sync (VOTE, STATUS), or the outcome of the coordinator's last finished batch (PREPARE, STATUS request)
38:23   last batch     last decided batch number (VOTE, STATUS), or the coordinator's last finished batch (PREPARE, STATUS request)
42:39   reason         failure reason of a NACK for a failed batch, otherwise 0
44:43   vote           1 YES, 2 NACK, 0 not yet voted (VOTE, STATUS)
47:45   state          builder state, as BATCH_STATUS bits 2:0 (VOTE, STATUS)
63:48   batch          batch number of the frame
======= ============== ===========================================

The time beat holds the activation time of a COMMIT, in a STATUS or VOTE frame the activation time of the last decided batch, and in a PREPARE or STATUS request the activation time of the coordinator's last finished batch when that batch committed (0 otherwise). The receive side hands at most one frame in any six cycles to the commit unit.

Sequence numbers, acknowledgements, retransmission, incarnations, the participant's and the coordinator's rules, their recovery after a reset, the exact activation cycle, the COORD_STATUS, COORD_VOTES, COORD_SILENT and PART_STATUS layouts and the protocol models are specified in the Commit protocol document of this folder.

A card that takes a COMMIT frame whose last beat is transferred in cycle k flips its epoch in cycle max(k + 9, c_T), where c_T is the first cycle whose registered chassis time is at or past the activation time, and raises the late-activation interrupt exactly when that cycle is later than c_T.

COORD_TIMEOUT bounds the vote. In the coordinator's recovery after its own reset it does not end recovery: recovery decides only once every card in the mask has reported, and each COORD_TIMEOUT without every report raises interrupt 9, shows the cards still silent in COORD_SILENT and asks them again. Software may clear a silent card's bit in COORD_MASK to take it out of recovery. The coordinator then stops retransmitting its request to that card and sends it nothing more, while frames from the card are still acknowledged.

A decision is retransmitted until every card in the mask acknowledges it. When COORD_ACK_WAIT is not 0 and that many cycles pass after the decision is sent without every acknowledgement, the coordinator finishes the batch anyway, sets the missing cards in COORD_UNACKED and raises interrupt 8, and the next batch can start. A card in COORD_UNACKED keeps getting its decision and nothing else until it acknowledges, also after a reset of that card, and a batch whose mask includes it counts it as a NACK vote. Once it acknowledges, it gets the decision in progress or a STATUS request carrying the last finished batch, and PREPARE frames carry it too, so a card never waits without end on a batch that the coordinator has finished. Where the outcome can no longer be known, the card discards its shadow and raises interrupt 10.
