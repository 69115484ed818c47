Commit protocol
===============

Every card runs the participant. The supervisor also runs the coordinator, which reaches its own card's participant on an internal path and every other card through control frames on the fabric port. A commit activates every card's prepared batch on the same chassis time tick by flipping the card's epoch bit.

Frames
------

A frame is a ``frame_t`` (see the shared package): a header beat, the sender's incarnation, the receiver's incarnation as the sender knows it (``peer_incarnation``, 0 when unknown), an info beat and a time beat, followed on the wire by the CRC beat.

============ ============================== ===========================================================
Kind         Sent by                        Fields used
============ ============================== ===========================================================
PREPARE (1)  coordinator                    info.batch, the finished record (see below)
VOTE (2)     participant                    info: batch asked, state, vote, last_batch, last_decision; time_ns = last decided time
COMMIT (3)   coordinator                    info.batch, time_ns = activation time
ABORT (4)    coordinator                    info.batch
STATUS_REQ   coordinator                    the finished record
STATUS (6)   participant                    as VOTE, with the open batch in info.batch
ACK (7)      both                           header.ack_seq, 0 for an incarnation reply. The sequence field, the information beat and the time beat are 0 and are ignored on receipt
============ ============================== ===========================================================

The finished record is the last batch that the coordinator finished since its own reset and the outcome it finished with. It travels in info.last_batch and info.last_decision, with the batch's activation time in time_ns when the outcome is a commit and 0 otherwise. A coordinator that has finished no batch since its reset sends last decision 0. A participant's last decision is 1 (commit), 2 (abort) or 3 (discarded out of sync, see Participant).

Links
-----

Each card keeps, for every peer card, the peer's last known incarnation, the sequence number of its own newest frame to the peer, the newest sequence number delivered from the peer, and whether its frame to the peer is still unacknowledged. Sequence numbers start at 1 and are compared in 16-bit serial order. A card has at most one frame outstanding to a peer. A new message to a peer takes the next sequence number and replaces an unacknowledged one, which is safe because every message carries the whole state it reports. A frame is retransmitted with the same number once LINK_TIMEOUT cycles have passed since it was last sent (the transmit scan adds up to 18 cycles). The coordinator's message is kept per peer, so a frame is always retransmitted as it was first sent, even after the coordinator has moved on to another batch.

The incarnation is the registered chassis time of cycle 2 out of reset with bit 0 forced to 1. The frame port holds ``s_fab_tready`` low until the incarnation is known, so every frame that reaches the commit unit can be checked against it. A received frame is handled in this order:

1. A frame not addressed to this card, from this card, or with incarnation 0 is dropped.
2. A frame whose incarnation is older than the one known for its sender is dropped.
3. A newer incarnation is recorded, and numbering restarts in both directions: nothing is taken as delivered from the peer yet. An outstanding coordinator frame to the peer is sent again at once as number 1. An outstanding participant frame (VOTE or STATUS) is dropped instead, because it was built before the coordinator's reset and can be older than the participant's state. The new coordinator asks for the status again.
4. A frame whose ``peer_incarnation`` differs from this card's incarnation is dropped. If it is not an ACK, an ACK with ack_seq 0 is returned so the sender learns the current incarnation.
5. An ACK clears the outstanding frame when ack_seq equals its number.
6. Any other frame is acknowledged. It is delivered only if its number is newer than the last delivered one.

One acknowledgement is owed per peer at a time. A newer one replaces an older one that has not been sent yet. The peer then retransmits the frame whose acknowledgement was replaced and receives a fresh one.

The receive side takes four cycles to handle a frame. Every frame is six beats long, so the frame port delivers at most one frame in any six cycles even when frames arrive back to back, and every frame is handled without backpressure on the fabric port. The bound checkers assert both rates, count any frame that arrives while the receive side is busy, and assert that no frame arrives before the unit is ready. The receive side reads a peer's sequence number two cycles before it applies an ACK, so an ACK does not clear a frame if a newer message to that peer was queued in between.

Participant
-----------

The participant answers a PREPARE once its builder shows the asked batch: YES when the batch is prepared, and NACK with the builder's failure reason when it failed. It waits while a commit is armed, because the builder still shows the committed batch until the flip. It also waits while the builder is building, discarding or replaying, because the number of a batch is known only from its batch end, and while the builder still shows a batch that the card has already decided, which lasts a few cycles after a flip or an abort. A PREPARE for the next batch that arrives while a commit is armed therefore stays open across the flip and is answered once the builder shows the next batch.

A decision for the asked batch closes its PREPARE, whether the COMMIT is armed, the ABORT is taken at once or held, or the batch is settled (see Finished batches), so the card never sends a VOTE for a batch that it has decided. A PREPARE delivered in the cycle of a decision for another batch stays open.

The participant answers an open PREPARE with NACK at once, with reason 0, when the builder cannot reach the asked batch. That is the case when the builder shows another batch, earlier or later, as prepared or failed, the card has no decision for it, and the finished record gives no outcome for it (see Finished batches). An idle builder is waited for, whatever its last batch number and whether or not the change queue holds records, because software can still write the asked batch. A card whose batch never arrives is therefore decided by the coordinator's vote timeout.

Every VOTE and STATUS frame carries the builder's state as BATCH_STATUS bits 2:0 show it in the cycle the frame is built, so a card that is replaying reports state 5 and one that is discarding a failed batch reports 4. While a PREPARE is open the frame carries the asked batch and the vote given (0 until the card has voted). Otherwise it carries the batch that the builder shows as prepared or failed, or 0 while it shows none, and vote 0. The reason field is the failure reason of a NACK for a failed batch, and 0 in every other frame. A card that the coordinator waits for during recovery is taken at its first STATUS or VOTE whatever state it reports. The participant keeps the asked batch and its vote apart from the last decided batch, decision and activation time, and reports all of them in every VOTE and STATUS frame.

A COMMIT for the prepared batch arms the activation, and the epoch flips in the activation cycle given under Activation cycle. ``tpc_key_epoch`` shows the new epoch in that cycle, and the builder gets its decision pulse in the cycle after it.

The builder acts on a decision pulse only while it shows a batch as prepared or failed. A failed batch is shown only once its batch end has been consumed. The participant takes a decision for batch B by the following table, in which a card holds a batch while its builder shows it as prepared or failed and the card has no decision for it. A batch whose COMMIT is armed is decided, so it is not held. The first row that matches applies.

=================================================================== ==============================================================
Decision for batch B and the card's state                           Effect
=================================================================== ==============================================================
the same kind as the last decision, and B is the last decided batch acknowledged, nothing changes
COMMIT, B shown prepared and not aborted, no commit armed           the activation is armed
ABORT, the builder shows B prepared or failed                       the decision pulse is given at once
COMMIT or ABORT, B earlier than the last decided batch, B not held  acknowledged, nothing changes, no interrupt
ABORT, the card holds no batch, B is not the last committed batch   held (PART_STATUS bit 6), the pulse follows when the builder shows B
ABORT, the card holds a batch earlier than B                        held, as in the row above
any other                                                           protocol-error interrupt, nothing changes
=================================================================== ==============================================================

The fourth row takes a decision for a batch that the card has passed as a duplicate. B is earlier, in 16-bit serial order, than the batch in PART_STATUS bits 31:16, and the card does not hold B, because the builder shows B neither prepared nor failed or still shows it after the card decided it. The row applies whatever the last decision is, also 3 (discarded out of sync), but never to a card without a last decision (PART_STATUS bits 1:0 at 0, as after a reset), whose last decided batch reads 0 and is no batch. Such a decision is only a copy of one the coordinator sent before. The card decided a later batch, which the coordinator started only after it finished B, and under the rules for software in Finished batches the card is never written B again. Recovery can still send it. A card can report batch B as committed, settle a later batch from the finished record it already holds, and then receive the COMMIT of B that recovery sends for a card which lagged on it (the model's lag_reset run). A stale ABORT is ignored as well, because holding it would record B as the last decision in place of the later batch, and the card would then report the older batch to the next recovery. A copy can also arrive while the builder still shows B after the card decided it behind a later held ABORT (an ABORT held while the commit of B was armed, or B settled behind a held ABORT), and it gives no second decision pulse or flip and leaves the held ABORT in place. A COMMIT for a batch that the builder shows prepared while another commit is armed is refused as before. A COMMIT for a batch that the builder shows failed is refused with the protocol-error interrupt and remembered like any other refused COMMIT that is neither for the last decided batch nor for an earlier one (see below). The row of the settling table under Finished batches for a refused COMMIT that names a failed batch then discards that batch out of sync at once: last decision 3, PART_STATUS bit 7 and interrupt 10.

A held ABORT is recorded as the last decision at once and is replaced by the next decision. The card holds no batch while its builder is idle, building, discarding or replaying, which covers a card that was reset and lost the batch, and while a commit is armed, so an ABORT that reaches a card without a batch never raises the protocol-error interrupt. An ABORT of the next batch that arrives before the flip, after that batch's vote has timed out, is therefore held and taken once the builder shows the batch. An ABORT of B that reaches a card still holding an earlier batch, which happens to a card that lagged (see Coordinator), is held and also replaces the card's copy of the finished record with B and outcome abort, because the coordinator finished the earlier batch before it started B. The earlier batch is then settled from that record (see Finished batches). Settling an earlier batch, from the finished record or from a refused COMMIT, does not replace a held ABORT. The settled batch gets its decision pulse or its activation, while PART_STATUS keeps the ABORT's batch as the last decision with bit 6 set, and PART_TIME reads 0, until the builder shows that batch. A discard out of sync is the exception and records the discarded batch as the settling table gives. A COMMIT for a batch the card does not show as prepared, an ABORT of the last committed batch, and an ABORT for an earlier batch while the card holds another all raise the interrupt, unless the fourth row takes them.

A COMMIT refused because the card does not hold its batch, or because the builder shows its batch failed, and which is neither for the card's last decided batch nor for an earlier one, is still remembered with its batch number and activation time, and a reset clears it. When the builder later shows that batch, the card settles it by the refused COMMIT as the next section describes. This matters only where software breaks the reload rule under Finished batches and writes a reset card a batch that it had voted YES on before the reset. The card lost that vote with the reset, and without the refused COMMIT it could abort the batch on the finished record of a later batch while the other cards activated it.

Finished batches
~~~~~~~~~~~~~~~~

Every PREPARE and STATUS_REQ that the participant delivers, from the fabric or the internal path, and whose last decision is not 0, replaces the participant's copy of the finished record. A reset clears the copy. In every cycle in which the card holds a batch H and either a refused COMMIT names H or the copy names a batch F, the participant settles H by this table, in which "earlier" is the 16-bit serial order of batch numbers. The first row that matches applies.

================================================ =====================================================================
Held batch H against the finished record F       Effect
================================================ =====================================================================
a refused COMMIT names H, H prepared             the activation is armed with that COMMIT's time
a refused COMMIT names H, H failed               the shadow is discarded out of sync, as in the fourth row below
H is F, F committed, H prepared                  the activation is armed with F's activation time, as for a COMMIT
H is F, F aborted                                the decision pulse is given, as for an ABORT
H earlier than F, the card has not voted YES     the decision pulse is given, as for an ABORT, because a COMMIT of H
on H                                             would have needed this card's YES
H earlier than F and the card voted YES on H,    the shadow is discarded: the decision pulse is given with commit 0,
or H is F, F committed and H failed              the last decision becomes 3 with batch H, PART_STATUS bit 7 is set
                                                 and the out-of-sync interrupt (10) is raised
H later than F                                   nothing, H is still open at the coordinator
================================================ =====================================================================

The card remembers the last batch it voted YES on, so the third and fourth rows can be told apart. An out-of-sync card has lost the outcome of a batch that may have committed elsewhere. Its tables may differ from the other cards' from then on, and software must reload it (reset the card and write its tables again). PART_STATUS bit 7 stays set until the card is reset.

A card in the mask of a batch that holds an earlier batch never waits on it without end: the batch's own decision reaches it (see Coordinator), or the next PREPARE or STATUS_REQ that reaches it settles the batch by the table above. Software must write a batch only to the change queues of the cards in its mask, and must give each start a batch number later, in serial order, than the last batch the coordinator finished. Both rules are what make "earlier than F" mean that the coordinator has finished H. After a card is reset, software must reload its tables under a batch number that the coordinator had not started when the card left reset, and must never write it again a batch that was started before. The card keeps no record of the votes it gave before its reset, so it takes "no YES vote on H" to mean that H cannot have committed, which is true only for batches started since the reset. The refused COMMIT covers a reset card that takes the COMMIT while it rebuilds such a batch, but not one that was held in reset while the COMMIT was sent (the model's down_reset run with this rule broken, under Model).

Activation cycle
~~~~~~~~~~~~~~~~

Let k be the cycle in which the last beat of a COMMIT frame is transferred on the fabric receive port (``s_fab_tvalid``, ``s_fab_tready`` and ``s_fab_tlast`` high), and c_T the first cycle whose registered chassis time is at or past the frame's activation time T. A card that arms the activation from this frame flips its epoch in cycle::

   A = max(k + 9, c_T)

The late-activation interrupt is raised in cycle A + 2, exactly when A is later than c_T, that is when the registered chassis time of cycle A − 1 is already at or past T. IRQ_STATUS bit 4 and ``irq`` show it from cycle A + 2, and a clearing write that takes effect in cycle A + 2 or earlier leaves the bit set. A COMMIT whose time has passed before it arrives therefore activates in cycle k + 9, and one that arrives early activates in cycle c_T. In the commit unit alone, where ``frame_tpc_rx_valid`` rises in cycle k + 2, that is A = max(r + 7, c_T) for a frame offered in cycle r.

A commit armed from the finished record of a PREPARE or STATUS_REQ whose last beat is transferred in cycle k flips in cycle max(k + 10, h + 3, c_T), where h is the first cycle from k + 7 on in which the card holds the batch. The late-activation interrupt follows the same rule, in cycle A + 2 of that flip A.

On the coordinator's own card the COMMIT takes the internal path and reaches the participant in the first cycle in which COORD_STATUS shows state 4, or one cycle later when a fabric frame for the participant is delivered in that cycle. With d that cycle, the card flips in cycle max(d + 3, c_T), and the late-activation interrupt follows the same rule.

Coordinator
-----------

COORD_START latches COORD_BATCH, COORD_MASK, COORD_TIMEOUT and the lead, and sends PREPARE to every card in the mask. Once every card has voted, or the vote timeout has passed, it sends COMMIT with time = registered chassis time + lead if every vote is YES, and ABORT otherwise. A decision is retransmitted until every card acknowledges it. When the acknowledgements are complete, or COORD_ACK_WAIT ends the wait, the batch is finished: its number and outcome, and its activation time if it committed, become the finished record that later PREPARE and STATUS_REQ frames carry.

The supervisor's own participant votes over the internal path and is counted in COORD_VOTES like any other card when its card is in the mask. COORD_VOTES holds one bit per card in each half and is cleared by the next start.

Recovery
~~~~~~~~

The first start after the coordinator's own reset runs recovery first. It sends STATUS_REQ to every card in the mask and takes the first STATUS or VOTE from each card as its report, because a VOTE carries the same fields and can replace an unacknowledged STATUS on the link. The coordinator then takes the latest batch that any card reports as committed, aborted, or voted on. If a card reports that batch as committed it sends COMMIT with the reported time, otherwise ABORT. It then prepares the requested batch unless recovery just finished it.

Recovery decides only once every card in the mask has reported, because a card that has not reported may hold the COMMIT. A card that was reset and returns with a new incarnation reports no open batch and no decision, and that report counts like any other, since the card lost the batch with its tables. Each time COORD_TIMEOUT cycles pass in recovery without every report, the coordinator

* sets COORD_STATUS bit 9 and shows the cards of the mask that have not reported in COORD_SILENT,
* raises interrupt 9,
* sends STATUS_REQ again to every card in COORD_SILENT, so that a card which was reset after it acknowledged the first request is asked again under its new incarnation,
* and starts the timeout again.

COORD_SILENT follows the reports as they arrive. Software can take a card out of recovery by clearing its bit in COORD_MASK while COORD_STATUS bit 9 is set. Recovery then no longer waits for it, and the card is left out of the requested batch too. Software must do so only for a card that it knows holds no COMMIT (for example one that it has reset, or whose PART_STATUS it has read), because a card taken out can hold a COMMIT that recovery then aborts. Bit 9 and COORD_SILENT clear when recovery decides.

A card taken out of the mask gets no further frame from the coordinator. The STATUS_REQ still outstanding to it is dropped from the link in the second cycle after COORD_MASK changes and is not retransmitted. A copy that the link has already taken for the fabric port by then is still sent. Frames from the card are still received and acknowledged, and a STATUS it sends is ignored. The card's sequence numbers go on, so a later start that includes it again reaches it with a newer number, and an acknowledgement of the dropped request changes nothing.

Lagging cards
~~~~~~~~~~~~~

COORD_START also latches COORD_ACK_WAIT. When it is not 0, the coordinator waits that many cycles from sending a decision for the acknowledgements. If a card has not acknowledged by then, the coordinator finishes the batch anyway and records the outcome, adds the card to COORD_UNACKED, sets COORD_STATUS bit 8 and raises interrupt 8. It then goes idle, or prepares the requested batch if the decision came from recovery, so the next batch can start. A card in COORD_UNACKED is said to lag. The rules for a lagging card are these:

* Its link keeps the decision and retransmits it until the card acknowledges it, and nothing else is sent to the card meanwhile. Decisions therefore reach every card in batch order.
* A card that returns from a reset answers with its new incarnation, the link sends the decision again as number 1 (see Links), and the card's acknowledgement ends the lag. The card holds no batch after its reset, so a COMMIT raises its protocol-error interrupt and an ABORT is held, and neither changes its tables.
* A start whose mask includes a lagging card counts that card as a NACK vote in COORD_VOTES, so the batch aborts.
* The card leaves COORD_UNACKED once its acknowledgement has been handled. The coordinator then sends it, in the next cycle in which it sends nothing else, the decision that it is deciding if the card is in that batch's mask, and otherwise a STATUS_REQ with the finished record. Either settles a batch that the card built while it lagged.
* A coordinator reset clears COORD_UNACKED. A card that owed a decision then reports to recovery like any other card, and the decision that recovery sends and the finished record of the next PREPARE settle what it holds.

A STATUS that answers such a STATUS_REQ outside recovery is acknowledged and changes nothing at the coordinator.

Registers
---------

============= ======= =====================================================
Register      Bits    Meaning
============= ======= =====================================================
COORD_STATUS  2:0     0 idle, 1 recovery, 2 preparing, 3 computing the time, 4 deciding
COORD_STATUS  5:4     outcome of the last decision finished (decision_e), set as the deciding state is left
COORD_STATUS  6       recovery done since reset
COORD_STATUS  7       the last vote ended by the timeout
COORD_STATUS  8       the last decision finished without every acknowledgement
COORD_STATUS  9       recovery waits for a card that has not reported by COORD_TIMEOUT
COORD_STATUS  31:16   batch number
COORD_VOTES   15:0    cards that voted YES, one bit per card
COORD_VOTES   31:16   cards that voted NACK or lag
COORD_UNACKED 15:0    lagging cards, one bit per card
COORD_SILENT  15:0    cards of the mask that recovery still waits for, while COORD_STATUS bit 9 is set, and 0 otherwise
PART_STATUS   1:0     last decision: 0 none, 1 commit, 2 abort, 3 discarded out of sync
PART_STATUS   2       a commit is armed and not yet activated
PART_STATUS   3       a PREPARE is open, until a decision for its batch is taken or held
PART_STATUS   5:4     vote given (vote_e)
PART_STATUS   6       an ABORT waits for the builder to show its batch
PART_STATUS   7       the card has discarded a batch out of sync since its reset
PART_STATUS   31:16   last decided batch
============= ======= =====================================================

Limits
------

* With COORD_ACK_WAIT at 0, a card that never acknowledges a decision keeps the coordinator in the deciding state, so no later batch starts until the card comes back or the coordinator is reset. Recovery does not wait for such a card, only for its report.
* Recovery waits without end for a card in the mask that neither reports nor is taken out of the mask by software. This is the price of never aborting a batch that the silent card may have activated.
* COORD_UNACKED does not tell which batch each lagging card owes. Software can read the batch number from COORD_STATUS when interrupt 8 is raised.
* A held ABORT whose batch number the builder never shows stays held until the next decision replaces it.
* A card that voted YES on a batch, missed its decision and then learns from the finished record that the coordinator has moved past it discards the batch out of sync, even when the batch was in fact aborted, because the finished record names only the last batch. This happens only after a coordinator reset, or when later batches finished without the card.
* A card that holds an earlier batch is settled only by a frame that reaches it. A card left out of every later mask keeps its batch until it is next in a mask or is reset.
* A decision that reached no card, or only cards that are reset before recovery hears from them, can be replaced after a coordinator reset, because those cards lost it with their tables. An ABORT lost on every link, followed by a recovery that finds nothing, lets the same batch number commit later. The same holds for an ABORT that the coordinator finished by COORD_ACK_WAIT while no card had taken it. Cards never disagree, but software must not treat an ABORT as final until COORD_STATUS shows the decision finished and no card in the mask is in COORD_UNACKED.
* PART_STATUS does not show the asked batch number. Its bits 15:8 read 0.

Model
-----

``model/run.sh`` builds both Murphi models with Rumur, compiles them with ``-O2 -mcx16`` and runs each with a limit of five minutes. A run that does not finish fails. The message model has one coordinator, two participants, two batches and two frames in flight. Retransmission is modelled only when neither the frame nor its acknowledgement is in flight, and sequence numbers are bounded at 7. The chassis time is modelled as the coordinator's incarnation, so activation times differ only between coordinator incarnations.

The message model checks that:

* no card activates a batch that the coordinator or another card aborted, except that after a coordinator reset a batch activated only by cards that have been reset since can be aborted (see Limits),
* every card that activates a batch activates it at the same time,
* no message is delivered twice from one sender incarnation,
* a decision is acknowledged only by a card that delivered it, also a decision that a lagging card acknowledges late,
* a card discards a batch out of sync only after a coordinator reset,
* a decision that a card takes as stale (the fourth row of the decision table) arrives only after a coordinator reset and names a batch that the card's builder has passed,
* no state but the finished one (every batch decided at the coordinator, nothing in flight or outstanding, and every card that was not reset past every batch, so that none holds a batch whose decision is finished) is without a next step,
* a frame that a role or state does not expect is an error.

It does not check liveness, because Rumur's liveness pass did not finish in five minutes on part_reset. A cycle of states that never reaches the finished state would not be found.

Every fault at once did not finish in five minutes, so each configuration enables only some faults. A coordinator data frame is a PREPARE, COMMIT, ABORT or STATUS_REQ.

=========== ================================================ ======================================================
Run         Faults                                           Leaves out
=========== ================================================ ======================================================
loss_reset  one coordinator reset, one lost coordinator      lost VOTE, STATUS and ACK frames, duplicates,
            data frame                                       participant resets, failed builds
dup_reset   one coordinator reset, one duplicated            duplicated VOTE, STATUS and ACK frames, losses,
            coordinator data frame                           participant resets, failed builds
part_reset  one participant reset, one failed build          losses, duplicates, coordinator resets
loss_dup    one lost and one duplicated frame of any kind,   coordinator and participant resets
            one failed build
down_fail   one participant held in reset for a while, one   losses, duplicates, coordinator resets, a wait
            failed build, the acknowledgement wait           that ends for a live card
down_reset  one coordinator reset, one participant held in   losses, duplicates, failed builds, a wait that ends
            reset for a while, the acknowledgement wait,     for a live card, a card going down outside the
            the recovery timeout                             deciding state or returning before it lags, a
                                                             coordinator reset while no card lags
lag_live    the acknowledgement wait, which may end once,    losses, duplicates, resets, failed builds, a second
            also for a live card                             lag
lag_reset   one coordinator reset while a card lags, the     losses, duplicates, participant resets, failed
            acknowledgement wait as in lag_live              builds, a second lag, a coordinator reset while no
                                                             card lags, the recovery timeout
=========== ================================================ ======================================================

loss_reset also lets the recovery timeout fire. In the lag runs a live card lags because the acknowledgement wait ends while its acknowledgement is still on the way, so no frame needs to be lost.

A participant in the model votes once its builder has prepared or failed the asked batch, and activates a COMMIT when it is delivered, so the armed window is not modelled. It settles a held batch from the finished record in a step of its own, which may come at any time after the record arrives. A participant's YES vote, refused COMMIT and copy of the finished record are cleared once its builder has passed their batch, because nothing reads them after that, so states that differ only in them are one state. The runs without the acknowledgement wait model COORD_ACK_WAIT at 0. The recovery timeout asks a card that has not reported again, and the model fires it only for a card with nothing in flight and nothing outstanding, because only such a card needs a second request: a participant reset during recovery loses the STATUS reply after the request has been acknowledged, and without the second request recovery would wait for ever. The earlier rule, under which recovery ends at the timeout and decides without the missing reports, is kept as a switch of the model (OLD_RECOVERY) and fires for any card that has not reported, live or not.

A participant that is reset, or that returns from being held in reset, builds next the first batch that the coordinator has not started, as the reload rule under Finished batches requires. The switch REWRITE_AFTER_RESET lets it build the batch it held before instead.

The check that a decision is acknowledged only by a card that delivered it runs in part_reset, down_fail and down_reset. The delivery history of a sender's older incarnations is not kept, because the link drops every frame of an older incarnation before delivery.

Ten variants of the message model must fail. ``loss_reset`` without the split status (the last decision reported only while no batch is open) must reach the chassis split of the review's case R2. The shortest trace found: COMMIT 1 reaches card 1 but not card 2, the coordinator resets, card 1 activates 1, prepares 2 and reports only 2, card 2 reports its YES vote on 1, and recovery sends ABORT 1 while card 1 has activated it. ``loss_reset`` with the earlier recovery timeout must reach the review's case C1. Its trace: COMMIT 1 is on its way to card 1 when the coordinator resets, recovery times out before any card has reported, the coordinator starts batch 1 again and aborts it by the vote timeout, and card 1 then activates the COMMIT. On the model as committed the run stops first at another assertion, an ABORT for a batch that a card can still build, and that trace was not read. ``part_reset`` without the peer incarnation check must reach the review's case R6, a decision acknowledged by a card that never delivered it. ``part_reset`` with the reload rule broken passes, and fails once the refused COMMIT is forgotten as well. Its trace: card 2 votes YES on batch 1 and is reset, rebuilds batch 1 and refuses the COMMIT of 1 that reaches it while it builds. The coordinator finishes 1, card 2 misses PREPARE 2, and the ABORT of 2 by the vote timeout reaches card 2 while it holds 1 without a YES vote of its new incarnation, so it aborts 1, which card 1 has activated. ``down_reset`` with the reload rule broken reaches the same split with no COMMIT to refuse. Card 2 votes YES on 1 and is held in reset while COMMIT 1 is sent, 1 finishes by the acknowledgement wait and 2 aborts, card 2 returns and rebuilds 1, the coordinator is reset, and the ABORT of 2 that recovery sends makes card 2 abort 1. ``down_fail`` with a lagging card sent new frames like any other must fail, because a new frame replaces the card's decision on the link. The run stops at the first violation it meets, a late decision acknowledged but never delivered or an ABORT for a batch the card does not hold. ``lag_live`` and ``lag_reset`` without the finished record (no record in PREPARE and STATUS_REQ, and nothing sent to a card that leaves the lag) must end in a state with a card that holds a batch whose decision is finished, the review's case C2. The trace of lag_live: batch 1 aborts by the vote timeout, the acknowledgement wait ends with both cards lagging, batch 2 counts both as NACK votes and aborts at once, and both cards then take ABORT 1, build batch 2 and hold it for ever. ``lag_reset`` with the earlier participant rule, under which a COMMIT for a batch earlier than the card's last decided batch is refused like any COMMIT for a batch the card does not hold, must fail on the model's assertion that such a COMMIT reaches only a card that was reset. Its trace: batch 1 commits on card 1 while card 2 misses the COMMIT and lags, batch 2 aborts, and card 1 learns batch 2's abort from the finished record. The coordinator is then reset. Recovery finds card 2 holding batch 1 with a YES vote and card 1 reporting batch 1 committed, so it sends COMMIT 1 to both cards. Card 1 has meanwhile settled batch 2 from the record, so the COMMIT is older than its last decided batch. No card activates a wrong epoch in it, and the fourth row of the decision table takes the COMMIT as a duplicate. The probe of ``lag_reset`` that makes a stale ABORT an error shows that the run delivers one: batch 1 aborts by the vote timeout, both cards lag, batch 2 aborts at once, card 1 takes ABORT 1, builds batch 2 and settles it from a STATUS_REQ that records 2 aborted, the coordinator is reset, and recovery's ABORT 1 reaches card 1. With that ABORT held instead of ignored, ``lag_reset`` finds no error, because its one coordinator reset leaves no later recovery to which the card could report the older batch.

Every check of ``make model`` in the table below was run once on the model as committed, on this machine shared with other jobs, with four threads each (25 minutes in all, 1.8 GB at the peak). The times depend on the load. A variant that must fail stops at its first violation, and ``make model`` prints no state count for it, so those rows give none.

============================================== ========================================== ============ ========
Run                                            Result                                     States       Time (s)
============================================== ========================================== ============ ========
loss_reset                                     no error                                   10,102,950   87
loss_reset without the split status            ABORT of a batch a card committed          –            –
loss_reset, earlier recovery timeout           stale ABORT for a batch the card can       –            –
                                               still build
dup_reset                                      no error                                   13,298,390   128
part_reset                                     no error                                   2,209,870    14
part_reset without the peer incarnation check  decision acknowledged, never delivered     –            –
part_reset, reload rule broken                 no error                                   2,042,370    13
part_reset, rule broken, no refused COMMIT     card aborts a batch another card           –            –
                                               activated
loss_dup                                       no error                                   6,070,664    40
down_fail                                      no error                                   5,215,943    33
down_fail, lagging card sent new frames        late decision acknowledged, never          –            –
                                               delivered
down_reset                                     no error                                   3,557,474    27
down_reset, reload rule broken                 card aborts a batch another card           –            –
                                               activated
lag_live                                       no error                                   9,281,138    79
lag_live without the finished record           a card holds a finished batch (stuck)      –            –
lag_reset                                      no error                                   22,685,936   154
lag_reset without the stale-COMMIT rule        COMMIT for a batch the card does not hold  –            –
lag_reset without the finished record          a card holds a finished batch (stuck)      –            –
lag_reset, stale ABORT held                    no error                                   22,870,834   290
lag_reset, stale ABORT an error (probe)        stale ABORT delivered                      –            –
commit_pipeline                                no error                                   5,127        1
commit_pipeline, retirement from cycle 0       no error                                   4,311        0
commit_pipeline without the drain              lookup reads a freed node                  –            –
============================================== ========================================== ============ ========

Before the acknowledgement wait was limited to one lag, lag_reset did not finish in five minutes (19.5 million states with 2.5 million still queued). With the recovery timeout, lag_reset and down_fail with a wait that may end for a live card did not finish in five minutes either (27.9 and 36.7 million states explored), so both were cut down as the table of faults shows.

The pipeline model steps the epoch flip, drain, retirement and replay cycle by cycle against lookups in flight. It shows that retirement is safe from the first cycle after the activation cycle, and that a retirement that does not wait for the old epoch's count frees a node an old-epoch lookup still reads.

The message model found two faults that the directed tests had not. A participant's VOTE could replace its unacknowledged STATUS during recovery, and the coordinator, which took only STATUS there, waited for ever. Taking a VOTE as the report removed the deadlock, and then the model found that a participant resent a VOTE built before the coordinator's reset to the new coordinator, which took it as a report older than the card's commit and aborted a committed batch. Participant frames are therefore dropped on a new coordinator incarnation, as described under Links. The runs of part_reset and down_reset on the model with the finished record found the two splits above, which the refused COMMIT and the reload rule under Finished batches remove.

Directed tests
--------------

``dv/unit/tpc/tb_tpc.sv`` runs four cards over a fabric model that loses, delays and duplicates frames, with a builder model per card and a coordinator modelled in the testbench, which the build without the coordinator uses alone. Every decision pulse is checked against the builder model's state, and every activation against the first cycle whose registered time is at or past the COMMIT's time.

============================================ ==============================================================================
Case                                         Expected
============================================ ==============================================================================
all YES                                      every card flips in the same cycle, at the first registered time at or past the activation time
one NACK                                     ABORT on every card
card still discarding                        vote timeout, ABORT held on that card until it shows the batch as failed
lead shorter than the fabric delay           late-activation interrupt, the same activation time everywhere
duplicate COMMIT after activation            acknowledged, no flip, no decision, no interrupt
participant reset, then 30 % loss            commit on every card
coordinator reset during batch 12            the next start finishes 12 the same way on every card, then commits 13
stale frames of batch 14 after a             dropped before and after the new coordinator's recovery, nothing changes
coordinator reset (review L1)
COMMIT 16 reaches cards 0 and 1 only,        recovery sends COMMIT 16 with its time, cards 2 and 3 activate it late,
coordinator reset after card 1 prepared 17   then 17 commits
card 3 dead during recovery                  recovery waits with COORD_STATUS bit 9, COORD_SILENT 8 and interrupt 9, and sends ABORT 18 once card 3 returns and reports
COMMIT or ABORT for another batch            acknowledged, protocol-error interrupt, nothing changes
frames offered during and just after reset   ignored in reset, a STATUS request offered in the first cycle out of reset is taken in cycle 3 and answered once without a retransmission
card 3 held in reset across COMMIT 50        COMMIT 50 finishes by COORD_ACK_WAIT with card 3 in COORD_UNACKED and interrupt 8, cards 0 to 2 activate it
batch 51 without card 3                      51 commits on cards 0 to 2 while card 3 gets only copies of COMMIT 50
batch 52 with card 3 lagging                 card 3 counts as a NACK and gets no frame of 52, 52 aborts on cards 0 to 2
card 3 returns                               it acknowledges COMMIT 50 with the protocol-error interrupt and no flip, leaves COORD_UNACKED, and 53 commits on every card
card 3 dead through batch 54                 the vote times out, the ABORT finishes by COORD_ACK_WAIT, card 3 holds the ABORT once it returns, and 55 commits on every card
failed batch 56                              NACK with the builder's reason and state 3
PREPARE 57 while building                    no vote until the builder shows 57 prepared, then YES
PREPARE 58 while COMMIT 57 is armed          no vote across the flip while the builder still shows 57 and then builds 58, YES once 58 is prepared
PREPARE 59 while holding undecided 60        NACK at once with reason 0, and ABORT 59 raises the protocol-error interrupt
PREPARE 61 to an idle card                   no vote, ABORT 61 is held with no protocol-error interrupt and taken once the builder shows 61 failed
PREPARE 62 to an idle card                   no vote while idle and while building, NACK with the reason once 62 fails
ABORT 21 while COMMIT 20 is armed            held, no protocol-error interrupt, 20 activates and the ABORT is taken once the builder shows 21
STATUS while replaying or building           state 5 or 1 as BATCH_STATUS shows it, batch 0, vote 0
first commit through the coordinator         COORD_VOTES shows the YES of all four cards, the coordinator's own card included
COMMIT 22 reaches card 1 only, coordinator   recovery waits with COORD_SILENT 2 and sends no ABORT 22 while card 1 is cut, then sends COMMIT 22
reset, card 1 cut off during recovery        once card 1 reports, cards 2 and 3 activate it late, and 23 commits
card 3 in reset during the recovery for 24   COORD_SILENT 8 until COORD_MASK drops card 3, then 24 commits on cards 0 to 2, and card 3 gets no COMMIT 24 and no frame from 16 cycles after the drop
card 3 cut off across COMMIT 26, then 27     card 3 lags, 27 aborts on its NACK, card 3 activates 26 late once its link returns, learns that 27
with card 3 lagging                          aborted and aborts it without the out-of-sync or protocol interrupt, and 28 commits on every card
card 3 lags on COMMIT 42, 43 without it,     recovery finishes 43, the PREPARE of 44 tells card 3 that the coordinator is past 42, card 3 discards 42
coordinator reset, then 44                   with interrupt 10 and PART_STATUS bit 7, and 44 commits on every card
PREPARE 35 that records 34 committed, to a   card 1 activates 34 in the first cycle at or past the recorded time, then votes YES on 35
card that voted YES on 34
PREPARE 37 that records 36 committed in the  card 2 activates 36 eight cycles after the frame with the late-activation interrupt
past
PREPARE 40 that records 39 aborted, to a     card 3 aborts 38, without the out-of-sync interrupt
card holding 38 without a vote
STATUS_REQ that records 47 committed, to a   card 3 discards 46 out of sync (last decision 3, PART_STATUS bit 7, interrupt 10)
card that voted YES on 46
ABORT 2 to a card holding 1 without a vote   1 aborts at once, 2 is held and taken once the builder shows it, no protocol-error interrupt
COMMIT 60 to a card still building 60, then  the COMMIT is refused with the protocol-error interrupt, 60 activates late as soon as the
ABORT 61                                     builder shows it prepared, and ABORT 61 is taken after it
COMMIT 60 again after 60 committed and 61    acknowledged, no flip, no decision pulse, no protocol-error interrupt, PART_STATUS
aborted, then ABORT 59                       unchanged
COMMIT 57 after 61, then 57 shown prepared   57 is held undecided and its ABORT is taken, then 62 commits and 63 aborts as usual
ABORT 1 on the internal path after card 0    recovery sends ABORT 2 again, 1 aborts by the vote timeout with card 0 idle, card 0
aborted 2                                    holds no ABORT and raises no interrupt, then 3 commits
COMMIT with a lead of 0 to 30 ns, in steps   every flip in cycle max(r + 7, c_T) for the frame offered in cycle r, and the late-activation
of 2 ns                                      interrupt exactly when that cycle is later than c_T
ABORT 4 to a card holding 3 without a vote   3 aborts, and PART_STATUS reads 0x00040042 and a STATUS reports 4 aborted until the builder
                                             shows 4, which then aborts (0x00040002)
ABORT 6 held while building 5, then a        5 activates at the recorded time while PART_STATUS reads 0x00060046 and then 0x00060042 with
record of 5 committed                        PART_TIME 0, and 6 aborts once the builder shows it
ABORT 8 to a card that voted YES on 7        7 is discarded out of sync and becomes the last decision, and 8 aborts from the record once shown
PREPARE fff8 to an idle card, ABORT fff8     no VOTE on fff8 and no YES recorded for it, and the ABORT is taken once the builder
held, then fff8 prepared                     shows fff8 prepared
PREPARE fff9 to an idle card, ABORT fff9     no VOTE on fff9, and the ABORT is taken once the builder shows fff9 failed after its
held through the restore of fff9             restore
PREPARE of b + 1 in the cycle of the flip    the PREPARE stays open and b + 1 gets its VOTE once the builder shows it
of b, of a taken held ABORT or of a settle
COORD_START timed 4 cycles after to 40       every batch commits on every card, the coordinator's own card included
cycles before the activation time
copy of COMMIT b or ABORT b while the        no second decision pulse or flip, no protocol-error interrupt, and the held ABORT stays
builder still shows b behind a later held
ABORT
ABORT 42 held, then 40 shown                 no VOTE on 42, and 40 stays undecided until a record names it
ABORT 50 held and replaced by ABORT 51,      no VOTE on 50, and 50 aborts from the record of 51 without a discard out of sync
then 50 shown
COMMIT 5 refused, ABORT 6 held, then 5       5 activates, and neither 5 nor a later batch shown without a PREPARE gets a VOTE
shown prepared
coordinator reset while cards 1 to 3 build   cards 1 to 3 hold ABORT 3 and send no VOTE on 3 once they show 2, then 4 commits
2, then 3 aborts by the vote timeout
card 3 lagging with PREPARE 2 open, its      no VOTE on 2, and 2 aborts from the record without a discard out of sync
held ABORT 2 replaced by ABORT 3
============================================ ==============================================================================

Between some of these groups every card is reset, because a group starts its batch numbers lower than the last batch finished before it.

``dv/unit/tpc/plant.sh`` plants one fault at a time in a copy of the unit and checks that each assertion of the bound checker fails on it. It also plants the earlier rules, each of which a case above must catch, as deliberate test bugs in the copy:

================================================ =====================================================
Planted rule                                     Caught by
================================================ =====================================================
recovery decides when COORD_TIMEOUT passes       the cut-off card 1 (ABORT 22 sent while it was silent)
                                                 and the checker's a_recovery_waits_for_reports
no settling from the finished record             the lagging card 3 (27 never aborted), and in the
                                                 minimal build the record of 39
no STATUS_REQ or decision for a card leaving the the lagging card 3 (27 never aborted)
lag
the flip allowed one cycle after arming, a cycle the COMMIT lead sweep
early
================================================ =====================================================

The activation cycle was already max(r + 7, c_T) before the sweep was added, so only the planted change shows that the sweep can fail.
