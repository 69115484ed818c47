Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan. Each finding below was shown with a concrete failing case, and the plan was changed to carry its fix. A second reading of the plan against the requirements added the findings R1 to R6, and a reading of the landed design added C3. The last column names the test or run that covers each finding, or says why none does yet.

Severity is high where the case corrupts forwarding, loses a batch or hangs the card, and medium where it breaks a port rule without losing data.

Ordinary operation
------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - Two routes in one VRF land in different leaves. The second route's probe reads the shadow root before the first route's new root is written, so the second root write is built from a stale copy, the first route is lost and its leaf is freed while reachable.
     - high
     - The builder keeps the current root-to-leaf path and its writes that have not landed, and uses them over probe returns for the same address.
     - ``unit_build_tree`` (adjacent routes in one VRF back to back, every key checked and a reachability walk against the free list after each operation), ``top_adjacent_batch`` (consecutive records of one VRF in leaves half a tree apart and under different parents, walked while prepared and after the commit), ``top_churn`` and ``top_update_rate``
   * - O2
     - A /8 stored in span slots over four leaves leaves a copy in an inner leaf when a /16 inside it is deleted. A later delete of the /8 visits only its boundary paths, so the inner copy survives.
     - high
     - The exact placement rule, lift on split, push-down on join only when the result does not cover the merged span, donor push on rebalance, delete writes the cover or clears.
     - ``unit_build_tree`` (nested adds and deletes with splits, joins and rebalances between them), ``top_nested_routes`` (the same through the ports, each split, join and rebalance seen in the walk, and every stored result checked against the live prefixes), ``top_churn``
   * - O3
     - A cuckoo move that writes a new key over a slot the active epoch still reads makes active lookups miss, and an abort revives the new key.
     - high
     - Each host and ACL entry keeps a valid bit and a result per epoch. A move copies and clears both halves, and a new key takes only a slot invalid in both epochs.
     - ``unit_cuckoo`` (kick chains up to full load with commits and aborts, every row write checked to overwrite no entry that lacks a copy and to keep every key's answer in both epochs) and ``unit_build`` (host routes through the parser, shadow and active halves checked after each batch and after each replay) for the host tables, ``unit_acl`` for the ACL tables (adds that move entries, and batches of adds, replacements and deletes under lookups checked in the active epoch every cycle, one batch aborted and its shadow halves checked after the replay), and ``top_host_move_race`` (a host route forced to move while every lookup of the batch is of that route)
   * - O4
     - Two adjacent /24 routes with the same next hop have their shared endpoint removed, so a later delete of one leaves its addresses on the other's next hop.
     - high
     - An endpoint is removed only when both sides are the same prefix (same result and length l, endpoint not a multiple of 2^(W − l)).
     - ``unit_build_tree`` (adjacent /24 routes with one next hop, then a delete of one), ``top_equal_neighbours`` (60 such pairs, some on a leaf boundary), ``top_leaf_join`` (deletes that join ranges across leaf and parent boundaries, the requirements' corner case)
   * - O5
     - With overlapping port ranges, the lowest-numbered label hides a rule written on the other range.
     - high
     - Labels are computed per tuple over the ranges its descriptor enables, and enabled ranges of one tuple must not overlap (the batch fails).
     - ``unit_acl`` (overlapping source ranges enabled in two tuples with rules on both, and the batch-end check failing for overlapping ranges in one tuple and passing otherwise), ``top_acl_directed`` (the same through the ports, with lookups at both ends of each range)

Limits, errors and mode changes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A delayed duplicate COMMIT from before a supervisor reset carries the sequence number of a new ABORT and no batch number, so one card activates an aborted batch.
     - high
     - Every vote, decision and status frame carries the batch number, every frame carries the sender's incarnation, and a decision for another batch changes nothing.
     - ``make model`` (message model with a coordinator reset and duplicates), ``unit_tpc`` (stale duplicate COMMIT after a coordinator reset, decision for another batch), ``top_supervisor_reset``, ``top_stale_commit`` (COMMIT frames from before a supervisor reset delivered again while the next batch is open and after its ABORT)
   * - L2
     - A supervisor reset after COMMIT reached only some cards leaves the others waiting for ever.
     - high
     - Participants keep their batch status, and a coordinator leaving reset asks every card and finishes open batches.
     - ``make model``, ``unit_tpc`` (coordinator reset in mid-batch), ``top_supervisor_reset``, ``top_partial_commit`` (COMMIT reaches two of four line cards before the supervisor reset, and recovery must activate the batch on all four in one cycle)
   * - L3
     - After a failed batch the rest of its records stay in the change queue and are taken as the next batch.
     - high
     - Records are discarded through the failed batch's batch end, and the batch end carries a record count that is checked.
     - ``unit_build`` (every failure reason followed by a retry already queued), ``top_failed_batch`` (malformed record, lost vote, each followed by a batch that commits), ``top_nack_pool`` (one card runs out of pool nodes, and the same records then commit with the same record count on every card)
   * - L4
     - With a pool level at zero free nodes, a batch of deletes also needs copy-on-write nodes and fails, and nothing frees nodes without a commit.
     - high
     - A reserve per level that only a batch whose node count there does not grow may use, sized by finding C3.
     - ``unit_mem`` (reserve rule), ``unit_build_tree`` (a level filled to exhaustion, then deletes that prepare through the reserve), ``top_pool_exhaust`` (level 4 of one line card held at its reserve through the ports, a growth batch refused with the NACK and abort on three cards, the guaranteed deletes committed, a larger batch refused with the pool reason, then the table emptied in chunks of 64 deletes)
   * - L5
     - A double-bit error in a shared node fails every batch that probes through it.
     - high
     - Single-bit errors are corrected and written back so they do not accumulate, and the documented recovery from a double-bit node error is a card reset and reload.
     - ``unit_mem`` (scrubber clears injected single-bit errors, write-back never overwrites a builder write, a probe read of a double-bit word returns the flag and is counted once, nodes of an aborted half-built split are never scrubbed), ``unit_build_tree`` (a probe meeting a double-bit error fails its batch), ``top_ecc``
   * - L6
     - Host entries sharing one result between epochs cannot change in place in a full bucket.
     - medium
     - A result per epoch, as for O3.
     - ``unit_cuckoo`` (changes of present keys in a full table and in a full bucket pair of eight grouped keys, written in place), ``top_host_long_limit`` (the same pair of eight through the ports)
   * - L7
     - The fabric receive port is ready during reset.
     - medium
     - Ready only out of reset.
     - ``unit_frame`` (frames offered during and right after reset), ``unit_tpc`` (a request offered in the first cycle out of reset is taken when the unit is ready and answered once), ``top_reset_mid_traffic``, ``top_first_cycle_after_reset`` (a frame offered in reset and one offered in cycle 1 are first taken in cycle 3 and answered once, on the supervisor and on a line card)

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - 256K IPv4 and 64K IPv6 routes need about 77,000 leaves at the fill a B+ tree keeps under random inserts, more than a 64K-node pool.
     - high
     - A larger leaf level and inserts that redistribute before splitting. Level 5 was later enlarged again (R4).
     - ``make capacity`` at the full size, outside CI: 262,144 IPv4 and 65,536 IPv6 random routes in 4,096 VRFs take 54,517 leaves (82 % and 80 % full), and 262,144 IPv4 routes in one VRF take 39,067
   * - B2
     - One VRF cannot hold 64K IPv6 routes in six levels with 7-key nodes.
     - high
     - 10-key IPv6 nodes on 20 comparators of 33 bits.
     - ``make capacity`` (one6): 65,536 random IPv6 routes in one VRF fit in a tree of height 5 with leaves 81 % full, and 72 % after the rounds of R4. Random routes do not bring every node down to half fill.
   * - B3
     - ACL tuples of 1,024 slots for 1,024 rated rules saturate a two-way cuckoo table.
     - high
     - 2 × 160 × 4 slots a tuple, multiply-shift bucket index.
     - ``unit_acl_capacity`` (full size: 16,384 random exact 5-tuple rules through the installer, 1,024 in each tuple, all placed), and ``unit_acl`` and ``top_acl_capacity`` at the reduced size (1,024 rules, every tuple at 80 %, the latter through the record port with random descriptors)
   * - B4
     - The final add, the 64:1 select and a member decode do not fit one cycle.
     - high
     - All members are corrected in the cycle before, so the select cycle holds only the add and the select.
     - ``make synth UNIT=bf_nh`` at the reduced size: the cycle meets 1.739 ns on the synthesis estimate, with about 0.9 ns to spare in a build for speed. No layout has been run.
   * - B5
     - Host table A cannot take 32K IPv4 /32 routes at full load.
     - high
     - Table A of 2 × 5,120 × 4 and table B of 2 × 512 × 4, with a cap of eight long routes per VRF and /64.
     - ``unit_cuckoo`` (32,768 random host keys placed in the installer at table A's default size with its hash, and the ninth grouped key refused with reason 8). ``top_host_kick_bound`` fills table A at the reduced size until an add fails with reason 7.

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Routes 10.0.0.0/8, 10.0.0.0/9 and 10.128.0.0/9 with longer routes fill every interval of a leaf, so no slot holds the /8. The leaf splits at 10.64.0.0 and nothing is lifted. Deleting the first /9 with the /8 as cover clears its intervals in the right half, where the rule bars the /8, and 10.64.0.1 loses the /8.
     - high
     - Where the rule bars a delete's cover from a slot, the slot is cleared and the cover is also written into the nearest ancestor slot that allows it, unless a longer result is there.
     - ``unit_build_tree`` (this case, directed)
   * - R2
     - COMMIT 7 reaches one card and is lost to another, and the coordinator resets. The first card activates batch 7 and prepares batch 8, and reports only batch 8, so recovery sends ABORT 7 to the second card and the replicas differ.
     - high
     - Each participant keeps its last decided batch apart from its open batch and reports both, and recovery matches them by batch number.
     - ``make model``: a variant without the split status reaches the split, and the model with it finds no error. ``unit_tpc`` (this case, directed)
   * - R3
     - Software writes a second batch before committing the first. The builder takes nothing from it, the queue fills, and the stalled register write blocks the coordinator's start register on the same port, so the card deadlocks.
     - high
     - The change-queue window never stalls. A write to a full queue is answered with SLVERR and takes nothing.
     - ``unit_csr`` (a full queue refuses with SLVERR and takes the retry)
   * - R4
     - Deletes keep leaves only half full. Loading the rated routes, deleting a third of them so that leaves fall to half, and adding as many in other VRFs needs 80,782 leaves against 65,536.
     - high
     - Level 5 has 98,304 nodes and child pointers are 17 bits, sized for half-full leaves plus a batch's copies.
     - ``make capacity``: after two rounds that each delete a third of the routes in one half of the VRFs (or of the address space) and add as many in the other, the rated routes in 4,096 VRFs take 61,200 leaves (71 % and 72 % full). One VRF holding all 64K IPv6 routes at half fill still needs a seventh level.
   * - R5
     - An incarnation cut to the 36 bits left in the header beat wraps every 68.7 s, so a card reset after a wrap looks older than before and its frames are dropped.
     - high
     - The full 64-bit incarnation has its own beat, covered by the CRC.
     - the frame layout in the interface document, ``unit_frame`` and ``unit_tpc`` (incarnations compared in 64 bits). No test crosses a wrap, since 64 bits of nanoseconds do not wrap.
   * - R6
     - A line card reset loses its sequence state. Its acknowledgement makes the coordinator restart numbering toward it, but the card takes the restarted frame 1 for an old duplicate and drops a COMMIT it has acknowledged.
     - high
     - Every frame carries the receiver's last known incarnation. On a mismatch the receiver drops the frame and returns its own, and both ends restart numbering in both directions.
     - ``make model``: a variant without the check reaches a decision acknowledged but never delivered, and the model with it finds no error. ``unit_tpc`` (participant reset, then a commit with 30 % loss)

Reading of the landed design
----------------------------

A reading of the landed RTL and its documents against the requirements found three more cases. They changed the commit and pool rules.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - COMMIT of batch B reaches card 1 only and the coordinator is reset. Card 1 is alive but its link is cut while recovery runs, and every other card reports its YES vote on B. Recovery ends by COORD_TIMEOUT, takes card 1 as reporting nothing and sends ABORT B, while card 1 has activated B.
     - high
     - Recovery decides only once every card in the mask has reported. A card that returns with a new incarnation reports nothing, which counts. Each COORD_TIMEOUT without every report sets COORD_STATUS bit 9, shows the silent cards in COORD_SILENT, raises interrupt 9 and asks them again. Software may take a card out of the mask.
     - ``make model``: ``loss_reset`` with the recovery timeout allowed for any card, and its variant with the earlier rule, which must reach the ABORT of a batch a card committed. ``unit_tpc`` (this case with card 1 cut off, and a card in reset taken out of the mask), with a planted fault of the earlier rule that the case and the checker's a_recovery_waits_for_reports catch
   * - C2
     - A card that missed the ABORT of a batch while it lagged, and already holds that batch, keeps its builder waiting, and every later batch that includes it aborts on its NACK. A coordinator reset forgets which cards lag, so a card that owes an older decision never gets it.
     - high
     - PREPARE and STATUS_REQ carry the coordinator's last finished batch and outcome. A card settles a held batch from it: it activates or aborts that batch, aborts an earlier batch it never voted YES on, and discards an earlier batch it voted YES on with the out-of-sync interrupt (10). A card leaving the lag is sent the decision in progress or a STATUS_REQ with the record, and an ABORT that reaches a card holding an earlier batch counts as a record.
     - ``make model``: ``lag_live`` and ``lag_reset``, each with a variant without the record, which must end with a card holding a finished batch. ``unit_tpc`` (both cases, directed, and the record in PREPARE and STATUS_REQ in both builds), with planted faults without the settling and without the catch-up frame
   * - C3
     - The reserve had no size in the specification. A batch of deletes that needed nine copies at level 4 found eight free nodes and failed with reason 1.
     - medium
     - Each level reserves the smaller of four copies for each route of the guaranteed delete batch (64 route deletes, 4 in the reduced build) and half the level. The interface document states the reserve sizes and the batch that is guaranteed to prepare.
     - ``top_pool_reserve`` (a level held at its reserve, the largest guaranteed delete batch prepares and activates, a larger one fails with the pool reason and leaves every free count, then the table is emptied a chunk at a time), and ``unit_mem`` (every level filled to its reserve, then a batch of one copy for each reserve node prepares, and one copy or node more is refused and the abort returns every free count)
