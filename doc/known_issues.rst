Known issues
============

Every item is a line and a reason. A failing test written here as ``- test ``NAME`` `` is reported by ``make test`` but does not fail it, and a surviving deliberate test bug written as ``- mutant ``ID`` `` does not fail ``make mutants``.

Not built
---------

- The route engine tries only one sibling (the right one where it exists) before splitting or joining.
- Line and branch coverage and formal proofs have not been run.

Failing tests
-------------

- test ``top_sorted_nested_delete_minimal``: when a route and a prefix that contains it are deleted in one batch, the endpoints of the inner route stay in the tree as keys. With seed 1, after 0.0.0.0/0 and 10.0.0.0/8 of VRF 1 are added in one batch and both deleted in the next, the root slot of VRF 1 still holds 10.0.0.0 and 11.0.0.0 in both epochs at t=51696, and the same is seen for 10.1.0.0/16 deleted with 10.0.0.0/8, for 10.0.0.0/8 deleted with 0.0.0.0/1 and for 0.0.0.0/24 deleted with 0.0.0.0/0. A /8 deleted alone and three neighbouring /8s leave no key. Every lookup answers correctly and no pool node is lost, but no later batch removes such a key. The cases fit an inner delete that runs while its cover is still in the tree and clears its slots to the record's cover (none in the batch's final state), so the two sides of each endpoint differ when its removal is tried.
- test ``top_sorted_nested_delete``: the same fault in the default build, with the same keys left in VRFs 1, 3, 4, 5 and 7 at t=51272 (seed 1), also after the route engine's write queues were made to write the deeper levels first.
- test ``top_sorted_extremes_minimal``: the same fault. After every route of VRFs 0 and 7 is deleted in one batch (seed 1), the root of VRF 0 still holds 0.0.0.1, 10.0.0.0, 11.0.0.0, 127.255.255.254, 255.255.255.0 and 255.255.255.255 at t=137076, none of them a separator before the batch.
- test ``top_sorted_extremes``: the same fault in the default build. After every route of VRFs 0 and 7 is deleted in one batch (seed 1), at t=157460 the IPv4 root of VRF 7 still holds 0.0.0.1, 10.0.0.0, 11.0.0.0, 255.255.255.0 and 255.255.255.254, and the IPv6 roots of VRFs 0 and 7 hold keys such as 0:0:ffff:fffe::, 0:0:1:: and ffff:ffff:ffff:ffff::, none of them a separator before the batch.

Deliberate test bugs that survive
---------------------------------

- mutant ``26``: the parser's drop flag set during a discard is redundant while the batch's discard signal cannot fall in the middle of a record, so no test of bf_build can see it. An equivalence proof of bf_build with the replay cut out ended with a counterexample that starts from a state the design cannot reach, and was not completed.
- mutant ``27``: proved equivalent by eqy (``mutants/equiv/27.eqy``), because the widened part-select is truncated to the root index width.
- mutant ``45``: proved equivalent by eqy (``mutants/equiv/45.eqy``), because the extra granule decoder it adds reads past the end of the row and drives nothing.
- mutant ``33``: the commit unit's hold flag for its own card's reply is reloaded at the first edge after reset, and the coordinator ignores that input while it is idle, which every reset forces, so its reset value cannot reach a port. This rests on reading the RTL, and no equivalence proof was run.
- mutant ``48``: proved equivalent by eqy (``mutants/equiv/48.eqy``), because the host lookup's widened VRF select is truncated to the VRF index width, as in mutant 27.
- mutant ``95``: proved equivalent by eqy (``mutants/equiv/95.eqy``) at every data width the design uses, because the extra step of the encoder's position function only counts from position 256 on.
- mutant ``97``: proved equivalent by eqy (``mutants/equiv/97.eqy``), because the leaf merge's changed bound on the right node's places can only differ at a place that the unsigned index never takes.
- mutant ``49``: the host tables' reset sweep runs two rows past the last bucket and raises init_done two cycles late. The extra rows lie outside the table, and the delay stays within the root-slot sweep and within the bound of ``unit_host`` (HOST_A_BUCKETS + 2 cycles). At the full size table B has 512 buckets, where the changed end count wraps to 1 and the sweep would stop after two rows, but no host test runs at the full size.
- mutant ``58``: the installer loads its free and on-path flags of a walk step in every state but S_WALK_CHECK. Row_q cannot change in the last cycle of S_WALK_READ, because settled needs every read returned, so the flags seen in S_WALK_DECIDE are those of the clean design. ``unit_cuckoo`` gave exactly the clean figures. This rests on reading the RTL.
- mutant ``59``: the installer's victim slot no longer advances after a placement decision, only after a walk step, so the random walk picks other victims. Every check of ``unit_cuckoo`` still passes, and the fill case still reaches 80 % with no bound failure. The order of victims is not specified, so no check can fail on it.
- mutant ``70``: the route engine no longer leaves out an op's own inserts before the first delete of a batch, and runs them. The trees, results and engine events of ``unit_build_tree`` are unchanged, and the rate case takes 108 instead of 94 cycles a route, which no unit check bounds. This rests on reading the RTL and the test's results.
- mutant ``71``: the route engine's run-pass flag comes out of reset set, but batch_begin clears it before the first op, and it is read only while an op is in progress. This rests on reading the RTL, and no equivalence proof was run.
- mutant ``72``: the join loads its merged span registers in every state but J_SPAN. Their sources are registers of the sibling shift, which hold from the shift's done until the join has used them, so the loads give the same values as in the clean design. This rests on reading the RTL, and no equivalence proof was run.
- mutant ``76``: the sibling shift's first probe of a left sibling takes the separator plus one, which leads into the node itself. The returned address differs from the expected child, so the shift marks the sibling stale and probes again with the right key. Only time changes (96 instead of 94 cycles a route in the rate case of ``unit_build_tree``).

Targets not met
---------------

- bf_mem meets 1.739 ns on the synthesis estimate, by 1.8 ps at the reduced size (``make synth UNIT=bf_mem``) and by 15.5 ps at the full size (``make synth UNIT=bf_mem SIZE=full``). Its netlist slack with ideal clocks and unbuffered nets is still negative on the widest nets, which the estimate buffers: the read strobe and the scrubber enable into the enables of every macro of a bank (−1,773.5 ps reduced, −4,958 ps full) and the syndrome of the read-and-correct stage (−75 ps reduced).
- Two attempts to shorten these nets inside bf_mem were synthesized and not kept. Both registered the SCRUB bit for the node scrubber, settled the slot's choice between builder and scrubber from registers before the read strobe, and took the reported read address from the tree's and the scrubber's addresses instead of the macro address. The second reached −485.1 ps of netlist slack and +13.7 ps on the estimate at the reduced size, with the read-and-correct stage at −37.1 ps. At the full size it missed the estimate by 33.5 ps, on the pool's path from the builder's replace request into the credit count of level 1, and its netlist slack fell to −9,418 ps, where the unchanged design gave +15.5 ps and −4,957.7 ps in the same run (``make synth UNIT=bf_mem`` and ``make synth UNIT=bf_mem SIZE=full``, on the changed and on the unchanged RTL). What is left in both is the tree's read strobe, which arrives with the read cycle and must reach the chip enable, write enable and address of every macro of its bank within that cycle. Registering it in bf_mem would add a cycle to every level. It can start from registers only if the tree computes each level's strobe and address a cycle early, in the level above, with a copy for each group of macros, and synthesis is kept from joining the copies. Neither the RTL nor the synthesis script marks registers to be kept yet.
- The ACL stage meets 1.739 ns on the synthesis estimate by 10.3 ps (``make synth UNIT=bf_acl``), but its netlist slack with ideal clocks and unbuffered nets is −435.5 ps after two attempts. The choice between builder and scrubber, the write code and the reset sweep are registered a cycle ahead of the banks, so the scrubber enable no longer reaches the write data. The worst paths left are on the lookup side: the read enable of a tuple's banks into their macros and row registers (−435.5 ps), the reduction of the tuple hits (−410 ps), the tuple hashes (−358 ps) and the compare of a read row (−330 ps). Each bit of a way's registered write code drives the write data of its 16 banks, at −72.7 ps on 59,904 macro pins. Copies of that register per group of tuples would remove these, but synthesis joins equal registers unless they are marked to be kept, which neither the RTL nor the synthesis script does yet.
- The whole block meets 1.739 ns on the synthesis estimate at the reduced size by 48.4 ps (``make synth UNIT=bf_top``), with its worst path in the route engine's leaf-run merge (from ``event_key_q`` to ``merge_le_q`` of bf_build_tree). Its netlist slack with ideal clocks and unbuffered nets is −1,517.6 ps at 76,913 failing endpoints, from the ACL stage's ``init_done_q`` through the read enable of a tuple into the row register of its RAM wrapper.
- The route engine meets 1.739 ns only on the synthesis estimate with buffering, by 59.5 ps as a whole (``make synth UNIT=bf_build_tree``). With ideal clocks and unbuffered nets its netlist slack is −337.8 ps as a whole, from the run flag through the pass key into the separator unit's key register, and −276.8 ps in the write queues (``make synth UNIT=bf_build_tree_wq``), from a queue's head pointer through the address compares of a probe return. The path, slot, split, shift, join and separator units have not changed since the figures of the README were taken, and their netlist slacks then reached −401 ps.
- The shift datapath bf_build_tree_rotate misses 1.739 ns when synthesized alone, by 180.4 ps on the estimate (``make synth UNIT=bf_build_tree_rotate``), from the shift amount through the index arithmetic of the moved entries to the receiving node. It missed by 158.5 ps before its source places were bounded to the node, and the checks of those bounds lie on this path. It holds no registers, so alone it has the port budgets of a unit (30 % of the cycle at each side), while in bf_build_tree_shift it lies between that unit's registers. No change was tried for the clock. bf_build_tree_shift, which holds it between registers, meets the clock by 1.4 ps (``make synth UNIT=bf_build_tree_shift``).
- The whole block has not been synthesized at the full size. Three runs of ``make synth`` were stopped by the machine running out of memory (the synthesis tool held 3.5 GB when the system, shared with other jobs, ran out). The route engine holds a register bit for every pool node (117,376 bits at the full size against 608 at the reduced size) and is the largest part of that run. It was not tried again, because the reduced run alone held 4.3 GB at its peak, so a full-size run within 10 GB could not be shown. The full-size units that were synthesized alone are listed in the README.
- ``make pnr`` passes bf_key, bf_nh, bf_csr, bf_csr_frame and bf_sort at the reduced size, and fails bf_host and bf_tree.
- bf_host misses hold at BC by 5.6 ps (``make pnr UNIT=bf_host``), on the path from the table B row register ``u_table_b.row_c6`` to the port ``host_build_b_return``, which has only a buffer between the register and the port. It meets setup at WC (+141.0 ps), hold at WC (+9.7 ps) and setup at BC, with every net routed, no router violation and the routed netlist proved equal. Its first layout, before the port clock followed the clock tree, missed hold by 388.4 ps at WC and 228.9 ps at BC at the inputs of its RAM macros.
- bf_tree misses hold by 136.8 ps at both corners (``make pnr UNIT=bf_tree``), on paths that pass straight through the unit from the node words ``mem_tree_word`` to the probe returns ``tree_build_probe_return``. Both ends are ports, so the unit alone sees a wire between a 20 ps input and a 0 ps output, while in the block the path starts at a RAM macro's read data and ends at a register of the builder. It meets setup (+68.0 ps at WC, +291.6 ps at BC), with every net routed, no router violation and the routed netlist (92,716 cells) proved equal. Its first layout stopped at pin placement, because its 16,578 ports did not fit the perimeter of a die sized by its cells, and it now has a fixed 420 um die.
- bf_mem, bf_acl, bf_build, bf_tpc and the whole block have not been laid out.

Weaknesses
----------

- Units are laid out alone, with budgets at their ports. A data port leaves 30 % of the cycle to the logic beyond it, and a port that the block joins straight to a register of another unit leaves 10 %. A path that crosses two units with logic at both ends can therefore take up to 70 % of the cycle in each, and only a layout of the whole block can show that it meets the clock. The registered ports are listed by hand in ``pnr/bf_layout.sdc``, for bf_key, bf_tree, bf_host and bf_nh only, and every other port of those units has the 30 % budget.
- The layout of bf_key times the range-overlap check from ``tpc_key_epoch`` as a data input with 30 % of the cycle beyond it. In the block that input is ``epoch_q ^ flip`` of the commit participant, so the path from the flip logic through the overlap compares into the builder's row register is only checked in part.
- The ACL stage is large: 517,602 cells at the reduced size (``make synth UNIT=bf_acl``), about half of them in the 832 granule decoders of its 32 banks, which every lookup reads.
- A sync in the ACL replay that meets a double-bit error leaves that row's shadow halves as they were, and the replay goes on. Only the error counters show it.
- ACL adds and deletes go through the installer one at a time, and the parser waits for each, so a batch of ACL rules takes at least two frames a rule and holds route records behind it.

- Every simulation runs at the reduced table size. The full size is linted and read by the synthesis checker, and only the route engine's unit test, its capacity run (``make capacity``) and the ACL capacity test (``unit_acl_capacity``) have been run at full size.
- Only seven top-level tests run under Verilator (``dv/verilator.list``), so coverage can be measured on those alone, because the Verilator rows must fit the time that CI leaves. Their speed against the simulator varies by test: ``top_lookup_random`` took 145 s there, ``top_ecc`` 573 s and ``top_late_commit`` 588 s, where earlier simulator runs took about 100 s, 34 to 47 s and 84 to 194 s from start to end. ``top_commit_chassis`` passed under Verilator after 1,080 s of simulation (229 s and 296 s in the simulator) and is left out of the list for that reason. The other top-level rows have not been run under Verilator.
- A touched-log overflow (2,048 entries at the default size) fails the batch, so one batch cannot set more than about 2,000 next hops and groups.
- The replay copies one touched entry at a time, two slots each, and copies an uncorrectable word as read without reporting it.
- One VRF holding all 64K IPv6 routes needs a seventh level if every node falls to half fill.
- A separator above the leaves is kept when the probe of its left side is still stale after one repeat, or when the leaf to its right holds no key. Neither happened in the 499 separator removals of ``unit_build_tree``.
- The child of a lowered root is still written once by the flush of its operation, which costs one write slot of its bank.
- With COORD_ACK_WAIT at 0, its reset value, a card that never acknowledges a decision still keeps the coordinator deciding.
- A lagging card that is not reset never gets the decision of a batch that aborted while it lagged, and after a coordinator reset it never gets an older decision it owes. If it already holds such a batch, its builder waits on it until software resets the card.
- Recovery that ends by COORD_TIMEOUT takes a card that has not reported as reporting nothing. If that card is alive but cut off and has activated the open batch while every card that reported only voted, recovery aborts a batch that card committed. The message model lets this timeout fire only for cards that were reset and can no longer answer.
- An ABORT lost on every link followed by a coordinator reset lets the same batch number commit later. Cards never disagree, but software must not take an ABORT as final before COORD_STATUS shows the decision finished and COORD_UNACKED is clear.
- The message model checks for stuck states instead of liveness and runs two participants and two batches. Only its down_reset configuration combines a coordinator reset with a participant reset, and only with the cuts listed in the Commit protocol document. A participant reset during recovery there shows that recovery needs its timeout to end at all.
- The interface specification gives no reserve size per pool level, so ``top_pool_exhaust`` requires only that a batch of deletes needing every free node of the exhausted level prepares. A batch of deletes that needs more copies at a level than the level has free nodes fails with reason 1 (seen with 9 copies at level 4 against 8 free nodes), although the architecture says that a batch of deletes can always prepare.
- The testbench accepts either epoch for up to 256 cycles around a COMMIT that arrives less than 256 cycles before its activation time or after it.
- Dropped receive frames are counted only by the simulation checker, not in a register.
- The route engine's write queues drain from the leaves up, so the root of a changed path reaches its bank a frame or more after its leaf, and a walk that probes right after an operation meets a stale path and repeats its probe more often. With the testbench of ``unit_build_tree`` before this order was added (seed 1), the sorted rate went from 90 to 95 cycles a route and the rate one route at a time from 94 to 95.
- The leaf-run merge saves work only where a chunk puts several endpoints into one leaf. The 1,024 random routes of ``top_update_rate`` are spread over 16 trees, so a chunk of 64 seldom does, and there the engine's handling of every endpoint event costs about as much as the merge saves.
- Routes are sorted only within a chunk of 64, and a next-hop or group record between routes ends the chunk and waits until the sorter is empty, so batches that interleave the two gain little from sorting.
- The update sorter's ordering has not been proved formally. Its checkers and unit test check the order, counts and checksums of every chunk in simulation only.
- A lookup is flagged uncorrectable when any host row it reads holds a double-bit error, even a row that cannot hold its route.
- The host and ACL scrubbers read one row in a frame, and only in frames whose slot the installer leaves free on that way. An idle pass over host table A takes 10,240 frames (163,840 cycles) at the default size and one over the ACL rows 5,120 frames, so SCRUB_PASSES rises far less often than the node scrubber alone finishes its passes.
- Each host installer takes one route at a time: two frames for a route whose buckets have room, and up to about 95 frames at the search bound. The next route's reads do not overlap the previous route's write.
- A host route that the parser holds when its batch fails is still taken by the installer during the discard, and the restore waits for it, which at the search bound adds up to about 95 frames. The route is undone by the replay.
- The installer's search is a random walk with one victim per bucket read, not a breadth-first search, and a bucket whose four entries are all on the path ends the search as a bound failure.
- The replay copies each logged host row with one read and one write, and a row written several times in a batch is logged and copied that many times. The host log holds 2,048 rows a table at the default size (256 reduced), and an overflow fails the batch with reason 5.
- The top-level tests that preload tables by hierarchical reference place host routes without moves, and such a load fails when both buckets of a route are full.
