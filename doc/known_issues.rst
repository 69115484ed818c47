Known issues
============

Every item is a line and a reason. A failing test written here as ``- test ``NAME`` `` is reported by ``make test`` but does not fail it, and a surviving deliberate test bug written as ``- mutant ``ID`` `` does not fail ``make mutants``.

Not built
---------

- The route engine tries only one sibling (the right one where it exists) before splitting or joining.
- The test plan's cover points are counted by named cover calls in the testbench (``COVER`` lines in each log), not by covergroups, and no report lists every bin with the test that hit it. Records and batches are drawn by the stimulus functions of the model package, not by classes with rand fields and constraints.
- The link layer of the commit unit (``bf_tpc_link``) has a formal proof of duplicate suppression on the receive side only. Its sequence numbers on the send side and its retransmission have no proof.

Failing tests
-------------

- test ``top_pool_exhaust``: the test takes the level with the lowest free count while its growth batches fail as the exhausted one, which no longer holds with the sized reserves. With seed 1, level 4 of card 1 stops at its reserve of 16 free nodes while levels 1 and 2, which the trees never reach, keep all 8 of theirs, so the test picks level 2 and finds no route under a level-2 node to delete (t=1401772). Its delete batch also asks for as many deletes as the level has free nodes, more than the 4 that the interface specification guarantees in the reduced build, so it has to be written again from the reserve rule.
- test ``top_recovery_cut_unmask``: fails in ``make test`` (seed 1). After software clears card 1 from COORD_MASK during recovery, the coordinator's link still retransmits the STATUS_REQ it had sent to card 1 (sequence numbers 1 to 3 at t=188060), and the test takes any frame to a card outside the mask as an error. The Commit protocol document says that recovery no longer waits for such a card, not whether frames already sent to it stop, so the specification must decide before either side is changed.
- test ``top_lagging_abort``: fails in ``make test`` (seed 1). Batch 4, which includes the card that had lagged, aborts on every card at t=86532 where the test expects a commit. Card 4, which never lagged, reports batch 4 failed (interrupt 1), so its NACK aborts the batch. Whether its builder failed on the test's records or on a fault of the design has not been found.
- test ``top_lagging_reset``: fails in ``make test`` (seed 1) in the same way as ``top_lagging_abort``. Batch 4, committed without the lagging card, aborts on the other cards at t=78104 where the test expects a commit, with the supervisor's card showing interrupts 0, 3 and 8. The cause has not been looked for.

- ``unit_sort`` and ``unit_sort_min`` fail under Verilator in ``make coverage``, at t=125000 in their event check (an event of route 1 where route 2 is expected), although they pass in the simulator. The cause has not been looked for.
- ``unit_cuckoo`` does not build under Verilator. With loops unrolled up to 1,024 passes, Verilator stops on duplicate declarations of ``key__Vnext`` and ``key__Vmore`` in the loops of its testbench (``tb_cuckoo.sv`` lines 330, 391, 539 and 597). It was not tried without the unrolling.


Deliberate test bugs that survive
---------------------------------

Eight survivors are neither killed nor proved equivalent (26, 33, 59, 70, 71, 72, 75 and 76), where the requirements allow at most two to be waived.

- mutant ``26``: the parser's drop flag set during a discard is redundant while the batch's discard signal cannot fall in the middle of a record, so no test of bf_build can see it. An equivalence proof of bf_build with the replay cut out ended with a counterexample that starts from a state the design cannot reach, and was not completed.
- mutant ``27``: proved equivalent by eqy (``mutants/equiv/27.eqy``), because the widened part-select is truncated to the root index width.
- mutant ``33``: the commit unit's hold flag for its own card's reply is reloaded at the first edge after reset, and the coordinator ignores that input while it is idle, which every reset forces, so its reset value cannot reach a port. This rests on reading the RTL. An equivalence check of bf_tpc by eqy, with the link and the participant as black boxes and the hold flag and the coordinator's message inputs unmatched, ended with partitions not equivalent at the coordinator's record registers (``rec_vote_q``, ``rec_commit_q`` and others), which have no reset and load from the message inputs during reset, so it was not completed. eqy starts the changed copy's registers from any value, so it cannot prove a change of a reset value alone.
- mutant ``45``: proved equivalent by eqy (``mutants/equiv/45.eqy``), because the extra granule decoder it adds reads past the end of the row and drives nothing.
- mutant ``48``: proved equivalent by eqy (``mutants/equiv/48.eqy``), because the host lookup's widened VRF select is truncated to the VRF index width, as in mutant 27.
- mutant ``58``: proved equivalent with the equivalence commands of Yosys (``mutants/equiv/58.ys``) at small parameters, because the walk flags that the installer loads one cycle early are only read in S_WALK_DECIDE, and the row they come from cannot change in the cycle that leaves S_WALK_READ. eqy cannot prove it, since each of its partitions takes the row registers as free inputs. The proof shows that the two copies never diverge after three equal cycles and that the first three cycles out of reset are equal.
- mutant ``59``: the installer's victim slot no longer advances after a placement decision, only after a walk step, so the random walk picks other victims. Every check of ``unit_cuckoo`` still passes, and the fill case still reaches 80 % with no bound failure. The specification leaves the victim order free, since software sees only whether a route was placed within the search bound (failure reason 7), so no check can fail on it.
- mutant ``70``: the route engine no longer leaves out an op's own inserts before the first delete of a batch, and runs them. The trees, results and engine events of ``unit_build_tree`` are unchanged, and the rate case takes 108 instead of 94 cycles a route, still within the 146 cycles a route of the requirement's update rate. As for mutant 76, no bound on cycles a route was added. This rests on reading the RTL and the test's results.
- mutant ``71``: the route engine's run-pass flag comes out of reset set, but batch_begin clears it before the first op, and it is read only while an op is in progress. This rests on reading the RTL, and no equivalence proof was run. eqy starts the changed copy's registers from any value, so it cannot prove a change of a reset value alone.
- mutant ``72``: the join loads its merged span registers in every state but J_SPAN. Their sources are registers of the sibling shift, which hold from the shift's done until the join has used them, so the loads give the same values as in the clean design. This rests on reading the RTL, and no equivalence proof was run.
- mutant ``75``: the sibling shift's loop over the receiver's keys runs once more, for key place WIDE_KEYS. On that pass every branch writes only that place of the receiver, one past the end of its array, which changes nothing, and the source place it computes is assigned again before the slot loop reads it. This rests on reading the RTL. An eqy proof of bf_build_tree_shift with the module in one partition stopped at 4.5 GB in the preparation of the model, and the equivalence commands of Yosys ran out of the 1.4 GB they were given after 20,852 of the 37,608 signal bits (all proved), so no proof was completed.
- mutant ``76``: the sibling shift's first probe of a left sibling takes the separator plus one, which leads into the node itself. The returned address differs from the expected child, so the shift marks the sibling stale and probes again with the right key. Only time changes (96 instead of 94 cycles a route in the rate case of ``unit_build_tree``). The specification bounds the update rate only by the requirement's 1,024 routes in 150,000 cycles, which this meets, and a bound on the engine's cycles a route would have no meaning at the ports, so none was added.
- mutant ``95``: proved equivalent by eqy (``mutants/equiv/95.eqy``) at every data width the design uses, because the extra step of the encoder's position function only counts from position 256 on.
- mutant ``97``: proved equivalent by eqy (``mutants/equiv/97.eqy``), because the leaf merge's changed bound on the right node's places can only differ at a place that the unsigned index never takes.
- mutant ``100``: proved equivalent by eqy (``mutants/equiv/100.eqy``), because bf_csr takes the four uncorrectable sources into interrupt 6 itself beside the top's event, so the top's term only repeats them. ``top_ecc`` injects double-bit errors into the next-hop, group, host and ACL tables one at a time and checks interrupt 6 for each, and passes with this row applied.
- mutant ``101``: proved equivalent by eqy (``mutants/equiv/101.eqy``) for the same reason as mutant 100.
- mutant ``102``: proved equivalent by eqy (``mutants/equiv/102.eqy``), because the two added elements of the top's write array between the route engine and bf_build are neither driven nor read.
- mutant ``103``: proved equivalent by eqy (``mutants/equiv/103.eqy``), for the same reason as mutant 102, on the top's write array into bf_mem.

Targets not met
---------------

- bf_mem meets 1.739 ns on the synthesis estimate, by 1.8 ps at the reduced size (``make synth UNIT=bf_mem``) and by 15.5 ps at the full size (``make synth UNIT=bf_mem SIZE=full``). Its netlist slack with ideal clocks and unbuffered nets is still negative on the widest nets, which the estimate buffers: the read strobe and the scrubber enable into the enables of every macro of a bank (−1,773.5 ps reduced, −4,958 ps full) and the syndrome of the read-and-correct stage (−75 ps reduced).
- Two attempts to shorten these nets inside bf_mem were synthesized and not kept. Both registered the SCRUB bit for the node scrubber, settled the slot's choice between builder and scrubber from registers before the read strobe, and took the reported read address from the tree's and the scrubber's addresses instead of the macro address. The second reached −485.1 ps of netlist slack and +13.7 ps on the estimate at the reduced size, with the read-and-correct stage at −37.1 ps. At the full size it missed the estimate by 33.5 ps, on the pool's path from the builder's replace request into the credit count of level 1, and its netlist slack fell to −9,418 ps, where the unchanged design gave +15.5 ps and −4,957.7 ps in the same run (``make synth UNIT=bf_mem`` and ``make synth UNIT=bf_mem SIZE=full``, on the changed and on the unchanged RTL). What is left in both is the tree's read strobe, which arrives with the read cycle and must reach the chip enable, write enable and address of every macro of its bank within that cycle. Registering it in bf_mem would add a cycle to every level. It can start from registers only if the tree computes each level's strobe and address a cycle early, in the level above, with a copy for each group of macros, and synthesis is kept from joining the copies. Neither the RTL nor the synthesis script marks registers to be kept yet.
- The ACL stage meets 1.739 ns on the synthesis estimate by 10.3 ps (``make synth UNIT=bf_acl``), but its netlist slack with ideal clocks and unbuffered nets is −435.5 ps after two attempts. The choice between builder and scrubber, the write code and the reset sweep are registered a cycle ahead of the banks, so the scrubber enable no longer reaches the write data. The worst paths left are on the lookup side: the read enable of a tuple's banks into their macros and row registers (−435.5 ps), the reduction of the tuple hits (−410 ps), the tuple hashes (−358 ps) and the compare of a read row (−330 ps). Each bit of a way's registered write code drives the write data of its 16 banks, at −72.7 ps on 59,904 macro pins. Copies of that register per group of tuples would remove these, but synthesis joins equal registers unless they are marked to be kept, which neither the RTL nor the synthesis script does yet.
- The whole block meets 1.739 ns on the synthesis estimate at the reduced size by 48.4 ps (``make synth UNIT=bf_top``), with its worst path in the route engine's leaf-run merge (from ``event_key_q`` to ``merge_le_q`` of bf_build_tree). Its netlist slack with ideal clocks and unbuffered nets is −1,517.6 ps at 76,913 failing endpoints, from the ACL stage's ``init_done_q`` through the read enable of a tuple into the row register of its RAM wrapper.
- The route engine meets 1.739 ns on the synthesis estimate by 76.0 ps as a whole (``make synth UNIT=bf_build_tree``), at 596,631 cells and 112,005 registers. Its netlist slack with ideal clocks and unbuffered nets is −339.4 ps, from the side flag ``right_q`` of the sibling shift through the join's merge into ``merged_node_q`` of bf_build_tree_join. Its units alone meet the estimate as follows, with the worst netlist slack in brackets: the sibling shift with its datapath by 8.1 ps (−146.0 ps, from ``underflow_q`` into the rotated receiver ``receiver_q``, ``make synth UNIT=bf_build_tree_shift``), the joins and root lowering by 1.6 ps (−188.2 ps, from the port ``shift_units_right`` into ``merged_node_q``, ``make synth UNIT=bf_build_tree_join``), the separator removal by 14.1 ps (−43.8 ps, from ``cpl_q`` into ``lifted_q``, ``make synth UNIT=bf_build_tree_sep``) and the write queues by 2.0 ps (−179.2 ps, from a queue's head pointer into the address compares of a probe return, ``make synth UNIT=bf_build_tree_wq``). The path, slot, split and datapath units were not synthesized again alone, and their figures in the README date from before the change of the endpoint-removal rule.
- The whole block meets 1.739 ns on the synthesis estimate at the full size by 58.6 ps (``make synth UNIT=bf_top SIZE=full``), with 1,645,490 cells, 223,348 registers and 3,237 RAM macros as black boxes. The run peaked at 5.8 GB on three threads. The earlier runs that ran out of memory were made while the route engine held a register bit for every pool node, a record that is now a bit RAM per pool level. Its latest path by the estimate runs in bf_mem, from the row register of bank 5's RAM wrapper into ``mem_tree_uncorrectable[5]``, and the next ones run in the route engine (+89.9 ps, from ``pass_q`` into the compare register ``le_q`` of the path unit). Its netlist slack with ideal clocks and unbuffered nets is −10,592.4 ps, from ``access_q`` of bf_nh into the write data of every macro of the next-hop RAM, and at least 100,000 endpoints fail, which is the limit of the report. Within those endpoints the worst netlist slack of each unit is −10,592.4 ps in bf_nh, −5,693.2 ps in bf_mem, −1,739.3 ps in bf_csr, −1,680.9 ps in the host tables, −722.5 ps in the ACL stage, −523.2 ps in the route engine, −340.4 ps in the rest of bf_build and −280.2 ps in bf_tpc. The full-size units that were synthesized alone are listed in the README, and none of them was synthesized again.
- At the full size two arrays of over 4,096 register bits outside the route engine's write queues and path cache are read by an index, although such arrays belong in a RAM (``flop_arrays.txt`` of ``make synth UNIT=bf_top SIZE=full``, read against the RTL). They are the replay's record of the roots already logged, ``root_seen_q`` of bf_build_replay (8,192 bits, one for each root, one bit read a cycle), and the ACL replay's map of touched rows, ``row_touched_q`` of bf_build_acl_rows (5,120 bits, 160 for each bank, one bank read at a time). Each is cleared as a whole in one cycle, which a single-port RAM cannot do, so a RAM version needs a clearing sweep or a batch tag in each word. The split's three working nodes ``tri_node_q`` of bf_build_tree_split (5,289 bits) are also read by a two-bit index, but they are written together in one cycle and are not a RAM candidate. The other arrays over 4,096 bits are the path cache (``c_node_q``, 10,578 bits, and its probe returns ``ret_word_q`` and ``raw_word_q``, 7,980 bits each), the six write queues (5,320 bits each), the sorter's keys (5,120 bits, moved between neighbouring cells), and bf_mem's held write codes (8,997 bits) and node words to bf_tree (8,064 bits), which are kept per level and read at fixed places. The scrubber takes one of those node words by a one-hot select of its bank.
- ``make pnr`` passes bf_key, bf_nh, bf_csr, bf_csr_frame and bf_sort at the reduced size, and fails bf_host and bf_tree.
- bf_host misses hold at BC by 5.6 ps (``make pnr UNIT=bf_host``), on the path from the table B row register ``u_table_b.row_c6`` to the port ``host_build_b_return``, which has only a buffer between the register and the port. It meets setup at WC (+141.0 ps), hold at WC (+9.7 ps) and setup at BC, with every net routed, no router violation and the routed netlist proved equal. Its first layout, before the port clock followed the clock tree, missed hold by 388.4 ps at WC and 228.9 ps at BC at the inputs of its RAM macros.
- bf_tree misses hold by 136.8 ps at both corners (``make pnr UNIT=bf_tree``), on paths that pass straight through the unit from the node words ``mem_tree_word`` to the probe returns ``tree_build_probe_return``. Both ends are ports, so the unit alone sees a wire between a 20 ps input and a 0 ps output, while in the block the path starts at a RAM macro's read data and ends at a register of the builder. It meets setup (+68.0 ps at WC, +291.6 ps at BC), with every net routed, no router violation and the routed netlist (92,716 cells) proved equal. Its first layout stopped at pin placement, because its 16,578 ports did not fit the perimeter of a die sized by its cells, and it now has a fixed 420 um die.
- bf_mem, bf_acl, bf_build, bf_tpc and the whole block have not been laid out.

- ``make coverage`` has not completed a run, so the coverage target (90 % of lines and of branches in every unit and in the whole RTL) is not shown to be met. In the one run made, on the shared machine with three jobs, the card libraries of both builds and the unit builds of ``unit_build``, ``unit_mem_min``, ``unit_acl`` and ``unit_acl_capacity`` were stopped before they finished, to keep the machine within memory (the run held up to 14.5 GB while a card library and two unit builds compiled at -O2, against 5 GB reserved), ``unit_build_min`` reached the 1,800 s row limit while it compiled, and no top-level row ran. The 20 unit rows that left data gave 98.9 % of line points (710 of 718) and 96.7 % of branch points (1,222 of 1,264) over the 36 files they reach. Of those, bf_build_tree_merge (87.5 % of branches), bf_build_tree_rotate (85.7 %), bf_build_tree_split (86.9 %) and bf_build_tree_tri (80.8 %) are below the target. The ACL stage, the builder apart from the route engine, the sorter, bf_tree, bf_rst_sync and bf_top have no figure. The run took 49 minutes, and its full time and peak memory are not known.

Weaknesses
----------

- CI may still miss the requirements' aim of half an hour. ``make ci`` now runs lint, elab, formal and the deliberate test bugs as rows of ``dv/ci.list`` beside the simulator and Verilator rows, under one memory budget and longest row first, but a whole ``.ci/run`` of this scheme has not been timed, because the shared machine's memory ledger did not give it 20 GB in the time available. The rows of ``dv/ci.list`` and of ``dv/verilator.list`` have no figure in ``dv/tests.figures`` yet, so each is counted as the largest row and started first, which leaves room for only two of them at once. The last timed CI run took 4,542 s with the phases one after another.
- Units are laid out alone, with budgets at their ports. A data port leaves 30 % of the cycle to the logic beyond it, and a port that the block joins straight to a register of another unit leaves 10 %. A path that crosses two units with logic at both ends can therefore take up to 70 % of the cycle in each, and only a layout of the whole block can show that it meets the clock. The registered ports are listed by hand in ``pnr/bf_layout.sdc``, for bf_key, bf_tree, bf_host and bf_nh only, and every other port of those units has the 30 % budget.
- The layout of bf_key times the range-overlap check from ``tpc_key_epoch`` as a data input with 30 % of the cycle beyond it. In the block that input is ``epoch_q ^ flip`` of the commit participant, so the path from the flip logic through the overlap compares into the builder's row register is only checked in part.
- The ACL stage is large: 517,602 cells at the reduced size (``make synth UNIT=bf_acl``), about half of them in the 832 granule decoders of its 32 banks, which every lookup reads.
- A sync in the ACL replay that meets a double-bit error leaves that row's shadow halves as they were, and the replay goes on. Only the error counters show it.
- ACL adds and deletes go through the installer one at a time, and the parser waits for each, so a batch of ACL rules takes at least two frames a rule and holds route records behind it.

- An allocation sets its bit in the route engine's new-node RAM a few cycles after the pool answers, through a queue of eight. A probe that returned the node before then would take it as old and copy it once more. That cannot happen, because a node is reached by a probe only through a parent word written to its bank after the allocation, but it rests on that reasoning and on the engine checker, which compares every probe return's answer with its own record of the batch's allocations in every simulation. Retirement clears whole words of that RAM, which the fresh unit's checker guards by asserting that no set is pending or queued when a clear arrives.
- Every simulation runs at the reduced table size. The full size is linted and read by the synthesis checker, and only the route engine's unit test, its capacity run (``make capacity``) and the ACL capacity test (``unit_acl_capacity``) have been run at full size.
- ``make test`` runs eight top-level tests under Verilator (``dv/verilator.list``), and only ``make coverage`` runs the other top-level rows there. Since loops are unrolled in the Verilator builds, ``top_ecc`` takes 46 s under Verilator (472 s before on the same machine), ``top_late_commit`` 89 s (588 s before) and ``top_commit_chassis`` 203 s (1,080 s before), against 34 to 47 s, 84 to 194 s and 229 to 296 s in the simulator. The card library at -O2 with unrolled loops took 14.7 minutes to build with two compile jobs on the shared machine, 9.5 minutes before.
- A touched-log overflow (2,048 entries at the default size) fails the batch, so one batch cannot set more than about 2,000 next hops and groups.
- The replay copies one touched entry at a time, two slots each, and copies an uncorrectable word as read without reporting it.
- A new root of the touched log waits for a cycle without a root lookup before its seen word is written, in one of four registers. A fifth new root with no such cycle would fail its batch with reason 5, which the interface specification does not list for a log of one entry per root. That the route engine cannot produce it rests on reading the engine (it changes its root only between operations) and on the bound checker's ``a_set_room``, which no test has fired. It is not proved.
- The touched ACL rows are written by a read and a write of the bank's word, which relies on touches coming at most once a frame from the slot. The bound checker asserts the spacing in simulation, and it is not proved. At the full size, where that RAM and the seen roots are macros, only synthesis reads them, and the replay's unit testbench (``unit_replay``) runs the behavioural array.
- One VRF holding all 64K IPv6 routes needs a seventh level if every node falls to half fill.
- A separator above the leaves is kept when the probe of its left side is still stale after one repeat, or when the leaf to its right holds no key. Neither happened in the 499 separator removals of ``unit_build_tree``. It is also kept when the longest result on its left side is longer than the one on its right, although neither has the key as a boundary, because the left side's nodes would take over the leaf's first interval with a result that need not cover it. This happens when the key is the first address of a deleted route and a longer container of that route, which a later operation of the same batch deletes, is stored left of it. Such a key goes only when a later delete of a route with that endpoint finds it in a leaf, or when a join brings it down into one. No directed test builds this case.
- The child of a lowered root is still written once by the flush of its operation, which costs one write slot of its bank.
- With COORD_ACK_WAIT at 0, its reset value, a card that never acknowledges a decision still keeps the coordinator deciding.
- Coordinator recovery waits without end for a card in the mask that never reports, until software clears the card's bit in COORD_MASK. Software that takes out a card holding the COMMIT makes recovery abort a batch that card activated.
- A card that voted YES on a batch, missed its decision and then learns from the finished record that the coordinator has moved past it discards the batch out of sync (interrupt 10), also when the batch was aborted, because the record names only the last finished batch. Software must then reload the card.
- A card left out of every later mask keeps a batch that it built while it lagged until it is next in a mask or is reset, because only a frame that reaches it settles the batch.
- The rule that a held batch earlier than the finished record is finished needs software to start batches in rising serial order and to write a batch only to the cards of its mask. Nothing in the RTL checks either.
- The commit unit with its serial compare of the held batch against the finished record and its catch-up send meets 1.739 ns on the synthesis estimate by only 2.7 ps, at 20,580 cells at both sizes (``make synth UNIT=bf_tpc``), on the path from the port ``csr_tpc_card`` into the coordinator's ``time_commit_q``. Its netlist slack with ideal clocks and unbuffered nets is −260.6 ps, in the link's time count ``now_q``.
- An ABORT lost on every link followed by a coordinator reset lets the same batch number commit later. Cards never disagree, but software must not take an ABORT as final before COORD_STATUS shows the decision finished and COORD_UNACKED is clear.
- The message model checks for stuck states instead of liveness and runs two participants and two batches. Only its down_reset configuration combines a coordinator reset with a participant reset, and only with the cuts listed in the Commit protocol document. Its recovery timeout asks again only a card with nothing in flight, which is the only card that a second request can wake, and its lag runs lose no frame, because the acknowledgement wait alone makes a live card lag.
- The card agent takes the supervisor's own COMMIT from its first COMMIT frame or from PART_STATUS, not from the internal path, so it checks the supervisor's flip only against the activation time and fails a test whose lead leaves less than 16 cycles between the two. The k + 10 cycle of a commit armed from the finished record is checked only where the card holds the batch when the frame arrives, and a held batch is taken as prepared.
- The fabric model's link cut lets a frame that is already entering the card finish, and loses every other frame in flight on the link.
- The guaranteed delete batch of the reduced build is 4 route deletes, not one sorter chunk of 64, because a chunk can need 256 copies at level 5 and the reduced level 5 would then keep half of its 512 nodes in reserve and leave 256 leaves for trees such as those of ``top_update_rate_loaded``, which hold about 2,000 routes after its timed batch. The default size keeps the full guarantee.
- Since the reserves were sized, ``top_pool_exhaust``, ``top_sorted_pool_level4``, ``top_update_rate_loaded`` and ``top_nack_pool`` have been run (seed 1), and only the first fails. ``top_sorted_pool_level5``, ``top_mixed_churn`` and the other top-level tests that fill a pool level have not been run with the new sizes.
- The bound of four copies a level for each route delete rests on reading the route engine (two boundary paths, one rebalanced sibling for each removed endpoint, joins that allocate nothing). No test searches for a delete that copies more. ``unit_mem`` checks the reserve rule at the bound in the pool alone, and no top-level test has yet run the guaranteed delete batch against a level with only its reserve free.

- Dropped receive frames are counted only by the simulation checker, not in a register.
- The route engine's write queues drain from the leaves up, so the root of a changed path reaches its bank a frame or more after its leaf, and a walk that probes right after an operation meets a stale path and repeats its probe more often. With the testbench of ``unit_build_tree`` before this order was added (seed 1), the sorted rate went from 90 to 95 cycles a route and the rate one route at a time from 94 to 95.
- The leaf-run merge saves work only where a chunk puts several endpoints into one leaf. The 1,024 random routes of ``top_update_rate`` are spread over 16 trees, so a chunk of 64 seldom does, and there the engine's handling of every endpoint event costs about as much as the merge saves.
- Routes are sorted only within a chunk of 64, and a next-hop or group record between routes ends the chunk and waits until the sorter is empty, so batches that interleave the two gain little from sorting.
- The update sorter's ordering is proved only to a bound (``make formal``), 24 cycles in the default build and 20 in the minimal build, with chunks of two routes. That covers one whole chunk and the start of the next. Keys vary in four bits and VRFs in one, and that each event carries its route's record unaltered is checked in simulation only. Longer bounds and the record check did not finish within 5 minutes.
- The FIFO wrapper's RAM structure is proved only to 16 cycles (``make formal``). Runs of PDR and of k-induction on it did not end within 5 minutes. The structure in flops is proved without a bound.
- The node pool is proved at one level of 8 nodes, with the memory unit's use of it as assumptions (``make formal``). The proof assumes that a replaced node was handed out in an older batch, while a join and a root lowering also replace a node of the open batch, which leaves through the replaced log on a commit and through the new log on an abort. That case is checked by the pool's checker in simulation only, and the proof's helper assertions would have to let a node be in both sets of the batch to cover it.
- A lookup is flagged uncorrectable when any host row it reads holds a double-bit error, even a row that cannot hold its route.
- The host and ACL scrubbers read one row in a frame, and only in frames whose slot the installer leaves free on that way. An idle pass over host table A takes 10,240 frames (163,840 cycles) at the default size and one over the ACL rows 5,120 frames, so SCRUB_PASSES rises far less often than the node scrubber alone finishes its passes.
- Each host installer takes one route at a time: two frames for a route whose buckets have room, and up to about 95 frames at the search bound. The next route's reads do not overlap the previous route's write.
- A host route that the parser holds when its batch fails is still taken by the installer during the discard, and the restore waits for it, which at the search bound adds up to about 95 frames. The route is undone by the replay.
- The installer's search is a random walk with one victim per bucket read, not a breadth-first search, and a bucket whose four entries are all on the path ends the search as a bound failure.
- The replay copies each logged host row with one read and one write, and a row written several times in a batch is logged and copied that many times. The host log holds 2,048 rows a table at the default size (256 reduced), and an overflow fails the batch with reason 5.
- The top-level tests that preload tables by hierarchical reference place host routes without moves, and such a load fails when both buckets of a route are full.
- A five-card top-level row held several times the memory of a one-card row (``top_mixed_churn`` 7,642 MB, ``top_duplicate_commit`` 7,370 MB in a run sampled every 3 s, where it rose from 2 GB to 7.4 GB within 40 s and fell to 5.9 GB before the end). The cause was found on one card by sampling the simulator's resident memory in ``top_long_churn`` and leaving out bound checkers by halves: with all checkers it passed 950 MB at 160,000 ns, without any it held about 700 MB at 640,000 ns, and the slot pass checker alone (``bf_build_tree_slot_chk``) gave 989 MB at 200,000 ns. Its one assertion, whose antecedent holds in nearly every cycle, kept memory for its attempts under ``disable iff``. The same check with reset in the antecedent stayed at 690 MB up to 480,000 ns. The five-card rows have not been run again since this change, so their peaks in ``dv/tests.figures`` are those from before it, and the runner still reserves that much for them. Other checkers were tested only on one card in ``top_long_churn``. That row at its CI length still grew with the change, and was stopped at 1,123 MB after 116 s before it finished (its figure from before is 1,265 MB), so the growth has at least one other source that was not found.
- ``dv/tests.figures`` does not hold a figure for every row, because the rows were measured on the shared machine one at a time as its memory ledger allowed. The runner counts a row without a figure as the largest row of the file, so such rows run with fewer others beside them than they need.
- ``make regress`` has not been run as a whole. The README's figures for ``top_steady_churn`` and ``top_long_churn`` were measured at what is now the full length, which ``make test`` no longer runs, and have not been measured again since the CI lengths were added.
