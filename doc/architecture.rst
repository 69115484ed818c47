Bidar-FIB microarchitecture
===========================

Bidar-FIB is a single synchronous block on one 575 MHz clock (1.739 ns). Lookups run through a 30-cycle pipeline that never stalls. Table changes are prepared by a background builder in a shadow copy of every versioned table, using the one access per RAM bank that every 16-cycle frame leaves free, and a chassis-wide two-phase commit flips one epoch bit to make a whole batch visible at once. The ports and registers are specified in the interface document of this folder.

Units
-----

================ ==========================================================================
Unit             Contents
================ ==========================================================================
bf_key           request port, frame counter and slot token, key build, epoch sampling, 32 + 32 port-range comparators with a copy per epoch
bf_tree          six tree levels of four cycles each, 20 comparators of 33 bits a level (15 without IPv6), longest result along the path, probe returns to the builder
bf_mem           root slots and the level 1 to 5 node banks, SECDED, the slot schedule, free lists with reserves, new-node and replaced-node logs, in-flight counts per epoch, the reset sweep
bf_acl           16 tuple tables of two-way cuckoo bucket rows with SECDED, tuple descriptors and default action per epoch, port labels, hashing, highest-priority reduction
bf_host          host tables A and B, two ways each, hashing, SECDED rows, the builder's slot access, the host result at cycle 25
bf_nh            merge of tree, host and ACL results, group word read, multiply-shift member choice, next-hop read, result port
bf_build         record parser, batch control, next-hop and group writes, touched log, discard after failure, replay, probe and write arbitration, the cuckoo installers of the host tables
bf_sort          update sorter: 128-cell systolic compare-swap array with group bits, two record banks of 64 routes, sorted-order lists
bf_build_acl     ACL records, batch-end range check, cuckoo installer for the tuple tables, entry counts, touched-row replay
bf_build_tree    route engine: endpoint insertion and removal, splits, joins and rebalances, span results under the placement rule, copy-on-write up to the shadow root
bf_tpc           commit participant, coordinator (build option), link layer with sequence numbers, acknowledgements, retransmission and incarnations, activation timer
bf_csr           AXI4-Lite registers, change queue, interrupts
bf_csr_frame     control-frame transmit and receive with CRC-32
================ ==========================================================================

Shared pieces have their own files: the package bf_pkg (every type, width and table size), the single-port RAM wrapper bf_ram_sp, the SECDED encoder and decoder, a synchronous FIFO and the reset synchronizer. Each unit has a checker module bound to it that holds its concurrent assertions.


Build options
-------------

``BF_NO_IPV6`` removes IPv6 with both host tables, ``BF_NO_ACL`` the ACL stage and ``BF_NO_COORD`` the coordinator. ``BF_MINIMAL`` removes all three. The defines only set the package's enables (IPV6_EN, HOST_EN, ACL_EN and COORD_EN), and every unit reads the enable of the part it depends on, so the three options combine freely. Without the ACL stage bf_top ties the ACL result to permit with count 0, and the parser refuses ACL records. Without IPv6 a level has 15 comparators and the key field holds 15 keys of 33 bits, and IPv4 /32 routes are held in the tree. ``BF_REDUCED`` shrinks every table for simulation and layout and changes nothing else.

Lookup pipeline
---------------

Frame cycle 15 is the slot cycle. The request port is not ready in it, so an empty position, the slot token, travels down the pipeline. Each RAM sees the token at its read stage in a fixed cycle of the frame, and that cycle is its only update access: a probe read or a builder write. Lookups never wait for updates.

=========== ============= ====================================================================
Cycle       Unit          Work
=========== ============= ====================================================================
0           bf_key        transfer on the request port, epoch sampled
1           bf_key        token register with key, VRF, family, epoch, tag and hash
1 to 24     bf_tree       levels 0 to 5, four cycles each (below)
1 to 24     bf_host       host keys, hashes, row reads and compares in cycles 1 to 8, then a delay line
2 to 25     bf_acl        ACL search, result held for the merge (see ACL stage)
25          bf_nh         merge with host and ACL results, member-word address
26          bf_nh         group word read
27          bf_nh         correct the size and all 64 members, multiply in carry-save form
28          bf_nh         final add, 64:1 member select, next-hop address
29          bf_nh         next-hop read and correct, result register
30          bf_nh         result valid on the port
=========== ============= ====================================================================

Level L occupies cycles 1 + 4L to 4 + 4L:

===== ==================================================================================
Stage Work
===== ==================================================================================
s0    address from the previous level's pointer, or the root slot {epoch, VRF, family}
s1    RAM read, SECDED decode of every granule, register
s2    key compares (IPv4: 15 compares of 33 bits; IPv6: upper 33-bit and lower 32-bit halves of 10 keys)
s3    halves combined, keys at or below the search key counted, child pointer and span result selected, longest result kept
===== ==================================================================================

A root of height h has its children at level 6 − h, and the levels above them let the token pass. Leaves are always at level 5, and a tree of height 0 is one leaf held in the root slot.

Keys
----

An IPv4 key is 33 bits, the address with a zero extra bit above it. An IPv6 key is 65 bits, address bits 127:64 with the extra bit above them. The extra bit lets the endpoint one past the last address (2^32 or 2^64) be stored. IPv6 prefixes up to /64 are held in the tree.

Node words
----------

Every node, root slots included, has the same word. IPv4 and IPv6 nodes differ only in how the key field is cut.

============ ================= ==================================================
Field        Bits (default)    Contents
============ ================= ==================================================
header       8                 leaf flag, height (0 to 5), key count
keys         650               15 keys of 33 bits, or 10 keys of 65 bits
child        16 × 17           child pointers (internal nodes)
result       16 × 25           span result per child, or result per leaf interval
pad          14                zero
============ ================= ==================================================

The 1,344 data bits are stored as 21 granules of 72,64 SECDED, 1,512 bits a word. The build without IPv6 has a 495-bit key field and 19 granules. A route result holds a valid bit, the ECMP flag, a 16-bit next-hop or group index and a 7-bit prefix length.

Range tree
----------

Each prefix becomes two endpoints, its first address and one past its last. Every VRF and family has its own B+ tree of endpoints. A node with n keys has n + 1 children or intervals, and the child taken is the number of keys at or below the search key.

A result r is stored in a slot (a child's span result or a leaf interval) only if r covers the whole span of the slot and does not cover the whole span of the node that holds the slot. A lookup keeps the longest result met along its path. Under this rule every stored copy of a prefix lies in a node whose span contains one of its two endpoints, so an add or delete only visits the two boundary paths of its prefix.

* Add: endpoints are inserted, then every slot on the two boundary paths that the prefix covers and where the rule allows it takes the result where the stored length is shorter or equal.
* Delete: the record carries the cover, the longest prefix that contains the deleted one in the batch's final state. Every slot on the boundary paths holding the deleted prefix takes the cover where the rule allows it and is cleared otherwise. Where the rule bars the cover from a slot, the cover is also written into the nearest ancestor slot that allows it, unless a longer result is there. This handles a cover that was shadowed by longer routes when a split moved its span.
* An endpoint e is removed when no result stored on either side has e as a boundary, that is each side's effective result is absent or has a length l with e not a multiple of 2^(W − l). In a consistent tree this is the same as requiring the same prefix on both sides, because both sides of a key at which no route starts or ends lie in the same longest prefix. It holds across a leaf boundary. The sides can still differ while a batch runs, because a delete writes the cover of the batch's final state while a longer container that a later delete of the batch removes is still stored beside it, or before the add that gives the cover its final result. The merged interval then keeps the shorter of the two results, which covers both intervals, and the later operation brings it to its final value. A route added later in the batch with e as an endpoint inserts e again. After a batch, every endpoint of a live route is a key, and no endpoint of a deleted route that no live route shares is left, except a separator above the leaves that the rules below keep.
* A split lifts to the parent any result that now covers a whole half. A join pushes a span result down only when it does not cover the merged span. A rebalance pushes the donor's span result into the entries it gives away and the receiver's into its own old entries.
* Inserts shift keys into a sibling with room before splitting, and split two full siblings into three. Deletes join or rebalance a node that falls below half full.

Memories
--------

============== ============== ============ ===============================================
Table          Entries        Word bits    Notes
============== ============== ============ ===============================================
root slots     16,384         1,512        {epoch, VRF, family}, cleared at reset
level 1        128            1,512        pool
level 2        512            1,512        pool
level 3        2,048          1,512        pool
level 4        16,384         1,512        pool
level 5        98,304         1,512        pool, every leaf below a root slot
group words    2 × 4,096      1,421        size and 64 members, each its own codeword
next hops      2 × 65,536     39           32-bit data
ACL rows       32 × 160       1,872        one bank per tuple and way, cleared at reset
host A         2 × 5,120      864          a bank per way, four entries a row
host B         2 × 512        864          a bank per way, four entries a row
new-node bits  4 + 16 + 64    32           levels 1 to 3 of the route engine, one bit a node
new-node bits  512 + 3,072    32           levels 4 and 5 of the route engine, one bit a node
seen roots     256            32           touched log, one bit a root index
touched rows   32             160          ACL replay, one word a bank and one bit a bucket row
============== ============== ============ ===============================================

Every RAM is a single-port bf_ram_sp. Arrays up to 4,096 bits are flops; larger ones are tiled from the PDK's one-port fakeram macros, which have no write mask, so whole words are written. Synthesis keeps the macros as black boxes, and simulation uses the project's own models of them.

The pool is partitioned by level because every level reads its own bank in every cycle. Level 5 is sized for the fill that deletes guarantee, which is half a node: 524,288 IPv4 endpoints in leaves of 8 keys and 131,072 IPv6 endpoints in leaves of 5 keys take 91,751 leaves, and 98,304 leave room for a batch's copies. The upper levels are sized on the same basis. Child pointers are 17 bits wide.

SECDED
------

Every stored word is protected by an extended Hamming code: 72,64 for node granules, 39,32 for next hops, 22,16 for group members and 13,8 for the group size. Bit 0 of a codeword is the overall parity. Bits 1 and up are Hamming positions, with check bit j at position 2^j and the data bits filling the other positions in increasing order. The all-zero word is a valid codeword, so the reset sweep writes zeros.

A single-bit error is corrected in the cycle after the read. The decoder flips the data bit that the syndrome names without waiting for the overall parity, which only decides between corrected and uncorrectable, because an uncorrectable word is flagged and its data is not trusted. Every bank reports its errors in the cycle after the correction, so the six banks and the next-hop stage are counted in parallel and no report waits. The interface document gives the counting rules under Error counters. A lookup or probe that has met an uncorrectable word carries a flag to the banks below, and its later reads, whose addresses came from the bad word, are not counted.

While no batch is open and the SCRUB register enables it, a scrubber uses the slot cycles that carry neither a probe nor a builder write to read every root slot and every pool node below its level's high-water mark, and writes a corrected word back in a later slot of that bank, so single-bit errors do not accumulate. A builder write to the same word cancels the pending write-back. Host rows and ACL bucket rows have scrubbers of their own, which take a slot only when the installer makes no access on that way, and which also run during a batch because an installer write to the row cancels their write-back. Nodes above the high-water mark have never been written and are not read. A double-bit error on a lookup's path marks the result uncorrectable, so no next hop is forwarded. A probe that meets one fails its batch, and the documented recovery is a card reset and reload.

Update path
-----------

Software writes change records through the change-queue window. bf_build takes them in order, checks them, passes route records through the update sorter to the route engine, and writes next-hop and group records into the shadow copies. The route engine reads the shadow tree with probes, which are lookups with a builder key and the shadow epoch carried in the slot token. A probe returns the node word and address of every level it reads.

Because a probe's words return frames after it was sent, the engine keeps the current root-to-leaf path and its writes that have not landed, uses them in place of probe returns for the same address, and probes only below the deepest cached node that covers the next key. A node reachable from an active root is never written. A modified node is copied into a new node, the replaced one is logged, and ancestors are rewritten up to the shadow root slot. A node created in the current batch is updated in place.

Each pool level allocates below a high-water mark until nodes come back, then from a FIFO of returned nodes. A node taken in a batch may be left unwritten when the batch fails half way (a split that is refused its third node, for instance). On abort the pool therefore puts the high-water mark back to its value at batch begin, and only the new nodes that came from the returned FIFO go back into it, so the scrubber never reads a node that the aborted batch took fresh.

The builder's write request to a bank is registered in bf_mem, and a request is written in the first slot of its bank after it has been held for one cycle. The write data, the select between builder and scrubber data and the encoder then start from registers. Each pool level keeps a reserve, sized in bf_pkg (level_reserve) as the smaller of four copies for each route of the guaranteed delete batch and half the level. The pool keeps a credit per batch, loaded at batch begin with the free nodes above the reserve, raised by every replaced node and lowered by every allocation, and grants an allocation only while the credit is positive. The route engine logs the replaced node of a copy one cycle before it asks for the copy (path copies and sibling copies alike), and a join allocates nothing, so a delete never needs credit and can use the reserve. A delete copies the nodes of its two boundary paths and, for each endpoint that it removes, at most one sibling, because a rebalance ends the chain of joins above it.

Route engine
------------

The route engine takes the sorted endpoint events of the update sorter, low and high endpoints alike, and merges each leaf's run of new endpoints into the leaf before it places any result. A route operation then runs its passes. An add runs a slot pass along the path of each endpoint. A delete runs its two slot passes first and then tries to remove each endpoint. A pass walks the path of its key, acts on the path, copies the nodes it changed that belong to the active tree, and hands over to the next pass. At the end of the operation every changed node on the path is queued for its bank.

A run starts with the first endpoint of an add that does not lie in the open leaf. It walks that endpoint's path, copies the path, and inserts the endpoint with the fill rules (shift into a sibling, split in two, two full siblings into three). The leaf it ends in, with its bounds, is then held open. Every following add endpoint of the same VRF and family that lies at or above the leaf's lower bound and below its upper separator is merged into the held leaf in three cycles (key compares, the count of keys at or below it, the insert), and the leaf is written back to the path cache in the next cycle. An endpoint that is already stored, in the leaf or as its lower bound, changes nothing. An endpoint that finds the leaf full goes through the insert with its fill rules, and the run goes on in the leaf that holds it afterwards. A run that stays within its leaf therefore costs one probe and one copy of the path, however many endpoints it merges.

Delete events merge nothing. A route operation is queued at its high endpoint, once that endpoint has been merged, and the queue of eight operations runs when the run ends: at an endpoint outside the leaf, when the queue is full, or when no event is offered. Inserting an endpoint only splits an interval into two with the same result, so merging the endpoints of later routes ahead of their operations changes no lookup result. Until the first delete of the batch runs, every endpoint of an add is still stored when its operation runs, and the add leaves out its own inserts. From then on an add inserts its endpoints again, because a delete between the merge and the add may have taken one out.

A failure answers the operation that met it, and every later operation of the batch is answered with the same reason without touching the tree. Only the first failure of a batch is reported.

Changed nodes reach the banks through one write queue a level, and the queues drain from the leaves up. A level starts its next write only when every deeper level's queue is empty, so a word in the banks never points to a pool node whose own word is still queued. A probe that overtakes a queued write then reads an older word, which the walk finds stale and repeats, and never a node that has not been written, whose random contents the bank would report as uncorrectable.

A node allocated in the open batch is written in place, and every other node is copied first. The engine learns which is which from three places. A node on the path cache carries a flag, set when the engine allocates the node or when the node's probe return says it is new. Nodes in the write queues are new by construction, since only such nodes are written. A probe return is looked up in a bit RAM of its pool level (bf_build_tree_fresh), which holds a bit for every node of the level in words of 32 bits behind the RAM wrapper. The lookup is made in the cycle the return arrives, and its answer is registered beside the returned address two cycles later, when the walk and the sibling probes read it. An allocation sets its node's bit by a read and a write of the word, and a probe lookup takes the port first. The pool gives up its log of the batch's allocations at retirement, after a commit and after an abort alike, and each entry clears its whole word. That is exact because every bit still set then belongs to the batch being retired. No counter or tag is kept, so nothing wraps. The RAM is not reset. A node is reached by a probe only after some batch has allocated it, and its bit has been set and cleared since, so a bit read by a probe is never an initial value.

The path cache and the write queues are built from registers, because each is searched as a whole in one cycle. The path cache holds one working node a level, 1,925 bits each (the node in its wide form of 1,763 bits, with its address, bounds, span length and slot), 11,550 bits in all. Each write queue holds four node words with their addresses and a copy of the head word, 6,788 bits a level and 40,728 bits for the six levels in the default build (6,148 and 36,888 in the minimal build, whose node word has 1,216 bits).

==================== ==================================================================================
Unit                 Contents
==================== ==================================================================================
bf_build_tree        event capture, leaf-run merge, operation queue, sequencer, pool requests
bf_build_tree_fresh  record of the nodes allocated in the open batch, one bit RAM a pool level
bf_build_tree_path   path cache of one node a level, walk, probes and their returns, copy-on-write
bf_build_tree_slot   slot pass under the placement rule, cover fix, endpoint removal in the leaf
bf_build_tree_sep    endpoint removal above the leaves
bf_build_tree_split  key insertion, two-way split, three-way split (datapath bf_build_tree_tri)
bf_build_tree_shift  sibling probe and shift through the parent separator
bf_build_tree_join   join of an underfull node with its sibling (datapath bf_build_tree_merge), root lowering
bf_build_tree_wq     one write queue of four nodes for each bank level
==================== ==================================================================================

The sequencer starts a unit with a pulse and waits for its done pulse. Units read the path cache through registered views of the level in work (its node, parent and sibling probe return), loaded one cycle behind the cache, and only the write queues take the node words of every level. The height, the root's count and first result, each level's slot index and the probe returns' valids and addresses are read from the cache's own registers. The right edge of each probe return (the child at the count of the level above and the result at the count of the level) has a register that is loaded together with the return words, so it adds no cycle. The leaf with its level, index and bounds, and each level's result under its slot index, are selects from the cache registers with no register of their own. Units change the path cache through two write ports, one for a node with its bounds and one for its parent, and at most one unit drives each port in a cycle.

Every unit meets the clock with its ports budgeted as the chip's units are, so a unit drives its outputs from registers or from a few gates behind them. The longer steps are spread over cycles:

* The walk takes three cycles a level (load, key compares, child index) and starts on a level as soon as that level's probe return is in, so the upper levels are walked while the lower ones are still being read.
* A probe return is compared with the addresses in its level's write queue in the cycle it arrives, and the queued word is taken in the next cycle. No node is queued while a probe is being answered, so the word cannot change in between. Each entry marks at its push whether it is the newest for its address, so the compare does not need the head pointer, and the level takes the word by its own copy of the match. A write is offered a cycle after the head word is copied into a register, and a split pushes only when the level's near-full flag was clear in the cycle before.
* The slot pass is a four-stage pipeline (fetch, bound compares, placement rule, cache write) that takes one level a cycle.
* The common prefix length of a span takes two cycles: the bits in which its first and last address differ, then the count of equal leading bits.
* A split, shift or join copies the node, its bounds and its parent into its own registers before it works on them. The three-way split merges the two nodes in key order in one cycle and cuts the three parts in the next.
* Endpoint removal above the leaves finds the separator's level in one cycle, merges the results of each side in a cycle of its own, and then rewrites one level of the path in four cycles (new node with the bits in which its span differs, span length, lift, cache write).

An endpoint that a delete cannot remove from its leaf may be a separator in an internal node. The walk of such a key ends in the leftmost leaf to its right, with the key as that leaf's low bound, and the deepest level above whose slot is not the first holds it. The result on the right side is the longest on the walked path. For the left side the engine probes the address one below the key and takes the longest of the shared ancestors, the separator's left slot and the last slot of every node below it on the probed path. When neither side has the key as a boundary and the left side's result is no longer than the right side's, the first key of the leaf (its successor) takes the separator's place, the leaf drops its first interval, and every node between them then begins at the successor. A result that covers the whole of such a node's shortened span is lifted into its parent's first slot, as in a rebalance. The nodes on the left side are not rewritten. Their spans grow by the dropped interval, and every result they hold that contains the address below the separator also contains the right side's longest result, and so that interval. The leaf is then joined or rebalanced like any leaf that has lost a key.

The left-side probe reads the tree through the banks and the write queues, while nodes that the operation changed may still be only in the path cache. When the addresses it returns do not follow the separator's child pointer, the cache is queued, the queues are drained and the probe is repeated once. A separator whose probe is still stale is kept, and so is one whose successor leaf holds no key.

When a join leaves the root with one child, the child's word moves into the root slot with a height one less, and the child is logged as replaced like a joined sibling. A tree whose endpoints fit in one node therefore returns to a single node in its root slot (height 0) and holds no pool node.

Host tables
-----------

Host table A holds IPv4 /32 and IPv6 /128 routes, and host table B IPv6 /65 to /127 routes. Each is a two-way cuckoo table of buckets of four entries, with one single-port bank per way, so a lookup reads one row of each way in the same cycle. Table A has 5,120 buckets a way (40,960 entries, 32K routes at 80 % load) and table B 512 (4,096 entries).

An entry holds its key and, for each epoch, a valid bit, the ECMP flag and the 16-bit index. The key of table A is {VRF, family, address}, with the upper 96 address bits 0 for IPv4. The key of table B is {VRF, address, length}, with the address bits below the length 0. Rows are read and written whole as 72,64 SECDED granules, 708 data bits in 12 granules for table A at the default size.

Each way hashes the key with its own fixed random matrix over GF(2) (H3 hashing) into 24 bits, and the bucket is (hash × buckets) >> 24, which spreads a count that is not a power of two evenly. Table B hashes only {VRF, address bits 127:64}, so every route of one VRF and /64 has the same two buckets. That is why table B holds at most eight routes per VRF and /64, and the installer refuses a ninth before it searches.

=========== ===================================================================
Cycle       Work
=========== ===================================================================
1           key built from the token and the request register
2           H3 hashes of both tables, both ways
3           multiply-shift to bucket numbers
4           row reads, or the builder's access when the slot token is here
5           SECDED decode of every granule
6           every entry compared: table A on the whole key, table B on VRF,
            address bits 127:64 and the address bits its length covers
7           first hit of table A, longest hit of table B
8           table A before table B, uncorrectable rows flag the result
9 to 25     delay line to the next-hop stage
=========== ===================================================================

The installer (bf_build_cuckoo, one for each table) takes host routes from the record parser and works one route at a time through the banks' slot accesses. It reads both buckets of the key in one frame. A present key has its shadow half written in place. A new key goes into a free entry, one invalid in both epochs, so the active copy of another route is never overwritten. When both buckets are full the installer walks: it takes a victim entry not yet on the path, hashes the victim's key to find its bucket in the other way, reads that bucket in the next frame, and stops at a bucket with a free entry. The search reads at most 32 buckets, the first two included, and on reaching that bound it has written nothing. The moves then run from the free end back to the new key. Each move reads the destination and source rows (they are in different ways, so one frame) and writes the destination row with a copy of the source entry, both halves included. The source entry is overwritten only by the next move, so a moving route is found in both epochs in every cycle and its two copies give the same answer. Every written row is logged. After the decision, the replay copies the active half of every entry of each logged row into its shadow half, and a log that overflowed turns the replay into a copy of every row.

The installer holds no RAM and no hash. Its table owner gives it one access port per way, taken only in the slot, and a hash port, so the ACL stage's tuple tables can use it unchanged. The host tables choose the bank inputs of the slot and register them a cycle before the slot reaches the banks, so an access is taken only when it was already offered in that cycle, and the host scrubbers make their choice of row in that cycle too.

Update sorter
-------------

bf_sort orders route changes before the route engine takes them. It is the weavesorter of "Prototyping of Efficient Hardware Algorithms for Data Compression in Future Communication Systems" (Mukherjee et al., RSP 2001, sections 3.2 and 3.3): a bidirectional shift register whose neighbouring cells compare and swap, with control bits that keep groups apart and several passes that each sort by one field within the groups left by the pass before.

Routes are collected in chunks of up to 64, each route giving two endpoint events, its low and its high endpoint. A chunk closes when it holds 64 routes or when bf_build flushes it. Its route operations are written in arrival order into one of two record banks (single-port RAMs of 64 operations), so one bank can collect while the other is sorted and read out.

The array has 128 cells. In every cycle of a pass all cells shift by one towards one end, one token enters at the other end, and the fixed pairs of cells 2i and 2i + 1 compare their keys and put the smaller on the left. A split bit between two cells marks a group boundary. It moves with the shift, stays in place when a pair swaps, and a pair with a split between its cells never swaps. An empty cell always has splits on both sides.

The array runs in windows. In each window one pass of a chunk enters from one side while the window before drains from the other, and the direction turns at every window. A window drains its groups in the reverse of the order they entered, each group in ascending order when it leaves at the left end and in descending order at the right end. Each pass therefore turns the whole sequence over, and successive passes of a chunk alternate between ascending and descending order. A chunk whose first pass enters from the right, or that has an even number of passes, has its compare keys inverted, so that the last pass always leaves in ascending order.

The compare key of a token is a 33-bit field followed by its 7-bit event index (route number and a high-endpoint bit), so equal fields leave in arrival order with the low endpoint of a route ahead of its high endpoint.

===== ======================================= ======================================
Pass  IPv4 field                              IPv6 field
===== ======================================= ======================================
1     {VRF, family}                           {VRF, family}
2     key bits 32:0 (extra bit and address)   key bits 64:32 (extra bit, address 127:96)
3     zero                                    key bits 31:0 (address 95:64)
===== ======================================= ======================================

The build without IPv6 runs passes 1 and 2 only. The extra key bit is the top bit of the endpoint's first field, as the paper's extra address bit is the top bit of its address. The end key 2^32 (or 2^64) therefore sorts above every address without wrapping, and an IPv6 end key with the bit set has a zero second field, so it is resolved after pass 2 in the way the paper's artificial character is resolved once it is met.

A token that leaves the array at the end of pass p is looked up by its index in its record bank and enters pass p + 1 at the other end one cycle later. Its split bit is set where the pass-p field changes or a pass-p group boundary lay. Because of the bank read, a window of a later pass starts with one empty cell and lasts one cycle more than its chunk has events. The first pass of a chunk reads its tokens from the bank one cycle ahead and needs no empty cell, but it lasts at least as long as the window it drains, with empty cells first. When no chunk is waiting, a window of empty cells drains the last pass.

The last pass writes the chunk's order of event indices into a list per bank. A reader walks that list at the pace of the consumer, reads each record from the bank and presents it with its high-endpoint bit and route number. A bank is free again once its last event has been taken. A full chunk occupies the array for 3 × 128 + 2 = 386 cycles, about 6 cycles a route (257 without IPv6), and full chunks follow each other with no idle cycle between them.

bf_build hands every endpoint event to the route engine and counts a route operation at its high endpoint. It flushes the open chunk at the batch end and at any record that is not a route, and holds that record until the sorter is empty, which gives the order rules of the interface document. When a batch fails, the sorter is emptied and the routes waiting in it are not applied.

ACL stage
---------

Every lookup searches all 16 tuples at once. A tuple's table is two banks, one per way, of bucket rows that are read and written whole.

=========== ===============================================================================
Cycle       Work
=========== ===============================================================================
1           request fields registered from bf_key's request register
2           per tuple: labels from the range match vectors (lowest enabled match), masked key, addresses folded to 32 bits
3           per tuple: two 16-bit CRC hashes, each bit the parity of the 116-bit hash input under a fixed mask
4           per tuple and way: bucket = (hash × buckets) >> 16
5           bank port: the reset sweep, else the builder in the slot, else the lookup (banks of tuples that cannot match stay idle)
6           row read, SECDED decode of all 26 granules, masked key formed again and compared with the four entries of each bucket, first hit of the tuple
7           16 tuple results down to 4 by priority, the lower tuple keeping a tie, row error events
8           4 down to 1, default action of the epoch on a miss, deny with count 0 on a double-bit error
9 to 25     result delayed to meet the route in cycle 25
=========== ===============================================================================

An entry holds the masked key (308 bits) and one half per epoch of 48 bits: valid, 14-bit priority, action, 14-bit count index and the redirect target. Four entries make 1,616 data bits, stored as 26 granules of 72,64 SECDED, 1,872 bits a row. The descriptors and the default action are registers with a copy per epoch, and the 32 + 32 port ranges stay in bf_key, which also gives the builder the overlaps of one shadow range with the others of its port for the batch-end check.

bf_acl joins bf_acl_stage, four bf_acl_group and 16 bf_acl_tuple. The stage holds the descriptors, the request pipeline, labels, hashes, write code, reset sweep, scrubber, builder return, error counts and the reduction. A tuple holds its two banks with their decoders and compare, and a group the slot registers, first hits and error counts of its four tuples. The slot reads at most one bank of each way, because the scrubber leaves alone a way that the builder takes, so each tuple passes on only the row that the slot read, the rows of a way are joined by an OR across tuples and groups, and the stage chooses a way only for the scrubber.

The builder's bank port takes at most one access per way in each slot cycle, aimed at one tuple, and returns the corrected row two cycles later. The write code, the scrubber's choice of row and every bank's enable, write and address for the slot are registered a cycle before the banks, so an access is taken only when it was already offered in the cycle before the slot reaches them. bf_build_acl takes a copy of every ACL record from the parser before it decodes it, because the parser's head and body registers also drive the sorter and the host installers. A rule then reads its tuple's shadow descriptor in one cycle and is checked against it in the next, before it reaches the installer, whose accept enables several hundred key registers. It runs the project's cuckoo installer (bf_build_cuckoo) for ACL adds and deletes, one rule at a time, with its own copy of the hash two cycles behind the installer's key. Each installer, for the ACL rows and the two host tables, keeps the shadow epoch of an op from its accept, because the epoch reaches every bit of the rows it writes, and the epoch never flips while an op is open (the bound checker asserts it). It marks the rows the installer wrote in the batch in a RAM word per bank, with a bit per bucket row, and keeps a valid flop per bank. A word whose flop is clear reads as zero, so the RAM needs no reset sweep and a bank is cleared by clearing its flop. A touch reads its bank's word and writes it back with the row's bit set in the next cycle. Touches come from slot accesses, at most one a frame, so a touch always ends before the next one. At replay the banks are scanned in order. An unmarked bank takes one cycle, and a marked bank has its word read into a register in two cycles before its buckets are walked in order. Each marked row is synced once, copying the active halves to the shadow halves in two frames a row. The word read adds two cycles for every marked bank, at most 64 cycles a replay. The entry count of a tuple follows every row write: the entries in use in the written row less those in the same row as the installer last read it.

Epochs and recovery
-------------------

The epoch bit selects one copy of every versioned table: root slots, group words, next hops, ACL entry halves, descriptors, default action and range comparators, and the halves of every host entry. Pool nodes are shared, and copy-on-write keeps those reachable from the active roots unchanged.

On activation the bit flips in one cycle and nothing else changes then. bf_mem counts the lookups and probes in flight per epoch. Once the old epoch's count is zero, the replaced nodes are freed and bf_build replays the touched log: every touched root slot is read from the new active copy in one slot and written to the new shadow copy in a later one, and every touched next hop and group is copied the same way. The copy read of a next hop or group is not counted as an error. A word it reads uncorrectable is written with the check bits at positions 1 and 2 inverted (of the size code for a group), so the copy decodes uncorrectable with its data bits intact. The host installers copy the active halves into the shadow halves of the host rows the batch wrote. On abort or failure the batch's new nodes are freed instead (those taken fresh by lowering the high-water mark again), and the same replay restores the shadow, so every free count returns to its value before the batch. In the replay's first cycle the ACL descriptors, default action and port ranges of the active epoch are copied whole into the shadow copy, and the ACL rows the batch wrote are synced while the route replay runs. No record of the next batch is taken until the replay ends.

The touched log keeps a root slot to one entry per batch with a seen bit per root index, held in a RAM of 32-bit words with a valid flop per word. A root reads its word in the cycle before it reaches the log, and a word whose flop is clear reads as zero, so the replay's start clears every bit in one cycle and the RAM needs no reset sweep. The updated word of a new root waits in one of four registers until a cycle without a root lookup writes it. Each lookup merges the waiting words and the root of the cycle before into the word it reads. A new root that finds all four registers taken is no longer deduplicated, so it counts as a lost log entry: the batch fails with reason 5 and the replay copies every root slot. The route engine changes its root only between operations, which are frames apart, so this is not expected, and the bound checker flags it. The replay's cycles are the same as with a flop per root index.

Two-phase commit
----------------

The commit protocol, its frames and its recovery rules are given in the interface document. The chassis time input is registered once, and every card compares the same registered value with the activation time, so all cards flip on the same tick.

Budgets
-------

Lookups: 15 in 16 cycles at 575 MHz is 539 M keys/s, and every lookup takes exactly 30 cycles.

Update rate: 1,024 random routes in 150,000 cycles leaves 146 cycles, about nine frames, a route. A route needs about two probes and two or three frames of writes, since one frame carries a write to every bank.

Capacity: at the half fill that deletes guarantee, 256K IPv4 and 64K IPv6 routes need 91,751 leaves, within level 5. One VRF holding all 64K IPv6 routes does not fit in six levels at that fill (a full root over four levels of half-full 10-key nodes reaches 71,280 endpoints against 131,072), so that case depends on the insert rules keeping the fill higher.

Logic depth: the longest planned cycles are a 33-bit compare, the 16-way count with a 16:1 pointer select, and the final add with the 64:1 member select. A 32-bit add takes 1.1 ns at the slow corner and a 16 × 16 multiply 1.5 ns, so the 32 × 7 member multiply is split over two cycles and the members are corrected before the select.

Memory at default size is about 202 Mbit of node banks, 17 Mbit of group and next-hop tables, 9.6 Mbit of ACL rows and 9.7 Mbit of host tables.

Layout
------

The block is laid out unit by unit at the reduced size (``make pnr``), because the whole block holds about 1.7 million cells. Each unit is synthesized, placed and routed under the stock OpenROAD-flow-scripts for ASAP7 at the WC and BC corners, and its routed netlist is proved equal to its RTL. The settings common to every unit are in ``pnr/config.mk``, each unit's floorplan is in ``pnr/units/``, and the constraints are in ``pnr/bf_layout.sdc``.

The units are bf_key, bf_nh, bf_tree, bf_csr, bf_csr_frame, bf_host, bf_sort, bf_tpc, bf_mem and bf_build, each laid out whole. The route engine (685,290 cells after synthesis, ``make synth UNIT=bf_build_tree``) is laid out by its parts, bf_build_tree_seq, _glue, _merge, _wq_level, _wq, _slot, _sep, _join, _tri, _shift, _path and _split, and bf_build_tree_fresh once at each of its levels 1 to 5. The ACL stage is laid out as bf_acl_stage, one bf_acl_group and one bf_acl_tuple, because its four groups are the same module with no parameter, and so are its 16 tuples. The logic of bf_top outside its units is laid out as bf_rst_sync, bf_scrub_passes and bf_top_glue. bf_top, bf_build_tree and bf_acl hold nothing but the wiring of their units, so every cell of the block lies in a unit that ``make pnr`` lays out.

Most units have their pins on the die edge, on M4 to M7 where the edge is long. The path cache has 48,118 port bits, which would need a 700 um die with cells on 6 to 9 % of its core, so its ports stand on a grid of M7 pins over the core of a 320 um die instead (``pnr/core_pins.tcl``). The flow routes signals on M2 to M7, and the technology has M8 and M9 above them, from which the wires of the block would reach those pins.

A data port leaves 30 % of the cycle to the logic beyond it. A port that the block joins straight to a register of another unit leaves 10 %, and these ports are listed by hand in ``pnr/bf_layout.sdc``. In the route engine a part input that bf_build_tree joins straight to a register of another part, or to its op register, leaves 10 %, and so does the write queues' probe match, which the path cache registers without logic. The path cache's selects from its cache registers (the leaf with its level, index and bounds, and each level's result under its slot index) are far inputs of the parts that read them, with 30 %.

Recovery and removal are timed from the clock tree on, once the reset nets are buffered (``pnr/reset_timing.tcl``). In every unit with a clock except bf_key, bf_nh, bf_csr, bf_csr_frame, bf_sort and bf_tpc, a hook after the clock tree (``pnr/cts_repair.tcl``) times each port from the clock pins of the soonest and latest registers of each corner instead of one port latency for both corners. It also repairs hold without the flow's cap of hold buffers at a fifth of the instances. The join datapath (bf_build_tree_merge) and the two glue units (bf_build_tree_glue and bf_top_glue) have no clock. In every unit a hook after detailed routing (``pnr/route_hold.tcl``) times the routed design on extracted parasitics and, where hold slack is negative at either corner, repairs hold again to the unit's margin and routes the changed nets, for up to three rounds, because the routed wires can move hold by more than the margin of the repairs before routing. A unit that meets hold after routing keeps its routed design as it is.

A unit passes when its layout script runs to the end, every net is routed, the router reports no DRC violation, setup, hold, recovery and removal slack are not negative at either corner at 1.739 ns, and the routed netlist is proved equal. The constraints written with the routed design must give both clocks 1.739 ns and every port other than the clock a minimum and a maximum delay, and must hold no other command, so a timing exception fails the unit. A pattern of the port lists in ``pnr/bf_layout.sdc`` that matches no port stops the layout. The unit's folder is cleared before each run, and a report that is missing or holds a line that is not understood fails the unit. ``pnr/check.py`` prints one line per unit, and ``make pnr`` ends with ``N passed, N failed`` and fails when any unit fails or none was laid out.
