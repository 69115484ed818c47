Commit protocol
===============

Every card runs the participant. The supervisor also runs the coordinator, which reaches its own card's participant on an internal path and every other card through control frames on the fabric port. A commit activates every card's prepared batch on the same chassis time tick by flipping the card's epoch bit.

Frames
------

A frame is a ``frame_t`` (see the shared package): a header beat, the sender's incarnation, the receiver's incarnation as the sender knows it (``peer_incarnation``, 0 when unknown), an info beat and a time beat, followed on the wire by the CRC beat.

============ ============================== ===========================================================
Kind         Sent by                        Fields used
============ ============================== ===========================================================
PREPARE (1)  coordinator                    info.batch
VOTE (2)     participant                    info: batch asked, state, vote, last_batch, last_decision; time_ns = last decided time
COMMIT (3)   coordinator                    info.batch, time_ns = activation time
ABORT (4)    coordinator                    info.batch
STATUS_REQ   coordinator                    none
STATUS (6)   participant                    as VOTE
ACK (7)      both                           header.ack_seq, 0 for an incarnation reply
============ ============================== ===========================================================

Links
-----

Each card keeps, for every peer card, the peer's last known incarnation, the sequence number of its own newest frame to the peer, the newest sequence number delivered from the peer, and whether its frame to the peer is still unacknowledged. Sequence numbers start at 1 and are compared in 16-bit serial order. A card has at most one frame outstanding to a peer. A new message to a peer takes the next sequence number and replaces an unacknowledged one, which is safe because every message carries the whole state it reports. A frame is retransmitted with the same number once LINK_TIMEOUT cycles have passed since it was last sent (the transmit scan adds up to 18 cycles).

The incarnation is the registered chassis time in the first cycle after reset with bit 0 forced to 1. A received frame is handled in this order:

1. A frame not addressed to this card, from this card, or with incarnation 0 is dropped.
2. A frame whose incarnation is older than the one known for its sender is dropped.
3. A newer incarnation is recorded, and numbering restarts in both directions: nothing is taken as delivered from the peer yet, and an outstanding frame to the peer is sent again at once as number 1.
4. A frame whose ``peer_incarnation`` differs from this card's incarnation is dropped. If it is not an ACK, an ACK with ack_seq 0 is returned so the sender learns the current incarnation.
5. An ACK clears the outstanding frame when ack_seq equals its number.
6. Any other frame is acknowledged. It is delivered only if its number is newer than the last delivered one.

Participant
-----------

The participant votes once its builder shows the asked batch: YES when the batch is prepared and its number equals the PREPARE's, NACK when it failed or its number differs. It waits while the builder is building or idle. It keeps the asked batch and its vote apart from the last decided batch, decision and activation time, and reports all of them in every VOTE and STATUS frame.

A COMMIT for the prepared batch arms the activation. The epoch flips in the first cycle whose registered chassis time is at or past the activation time, and ``tpc_key_epoch`` shows the new epoch in that cycle. The activation compare is prepared over two cycles, so a COMMIT must arrive at least two cycles before the activation cycle. Otherwise the card flips in the first armed cycle and raises the late-activation interrupt. The builder gets its decision pulse in the cycle after the flip.

A COMMIT or ABORT that repeats the last decision is acknowledged and changes nothing. An ABORT that arrives while the builder has not yet reported a batch number is recorded and applied when the builder reports that number. Every other decision for a batch the card does not hold raises the protocol-error interrupt and changes nothing, as does an ABORT of a committed batch.

Coordinator
-----------

COORD_START latches COORD_BATCH, COORD_MASK, COORD_TIMEOUT and the lead, and sends PREPARE to every card in the mask. Once every card has voted, or the vote timeout has passed, it sends COMMIT with time = registered chassis time + lead if every vote is YES, and ABORT otherwise. A decision is retransmitted until every card acknowledges it.

The first start after the coordinator's own reset runs recovery first. It sends STATUS_REQ to every card in the mask and waits for every STATUS, without a timeout. It then takes the latest batch that any card reports as committed, aborted, or voted on. If a card reports that batch as committed it sends COMMIT with the reported time, otherwise ABORT. It then prepares the requested batch unless recovery just finished it.

Registers
---------

============= ======= =====================================================
Register      Bits    Meaning
============= ======= =====================================================
COORD_STATUS  2:0     0 idle, 1 recovery, 2 preparing, 3 computing the time, 4 deciding
COORD_STATUS  5:4     last outcome (decision_e)
COORD_STATUS  6       recovery done since reset
COORD_STATUS  7       the last vote ended by the timeout
COORD_STATUS  31:16   batch number
COORD_VOTES   15:0    YES votes, 31:16 NACK votes
PART_STATUS   1:0     last decision (decision_e)
PART_STATUS   2       a commit is armed and not yet activated
PART_STATUS   3       a PREPARE is open
PART_STATUS   5:4     vote given (vote_e)
PART_STATUS   6       an ABORT waits for the builder's batch number
PART_STATUS   31:16   last decided batch
============= ======= =====================================================

Model results
-------------

``model/run.sh`` builds both Murphi models with Rumur and checks them. The message model as committed has two participants, two batches, two frames in flight, one loss, one duplicate, one failed build, one coordinator reset and one participant reset. It did not finish within five minutes on this machine in any configuration with three participants, nor with two participants and every fault enabled, so run.sh reports it as not finished. Retransmission is modelled only when neither the frame nor its acknowledgement is in flight.

Findings:

* The review's case 2 was not reached by the model before the time limit, with or without the split status, so it is settled by reasoning and the directed test below, not by the model.
* The review's case 6 is real. Without the peer incarnation check the model reaches a decision acknowledged by a card that never delivered it.
* A decision that reached no card can be replaced after a coordinator reset: an ABORT lost on every link, then recovery that finds nothing, lets the same batch number commit later. Cards never disagree, but software must not treat an ABORT as final until COORD_STATUS shows the decision finished.
* The pipeline model shows that retirement is safe from the first cycle after the activation cycle, and that a retirement that does not wait for the old epoch's count frees a node an old-epoch lookup still reads.

Directed tests
--------------

* Coordinator resets after COMMIT 7 reached card 1 only, card 1 prepares batch 8: recovery must send COMMIT 7 with its time and card 2 must activate it late.
* Card 3 resets after acknowledging frames from the coordinator: a PREPARE with its old incarnation must be dropped and answered, and the following COMMIT must be delivered.
* An ABORT lost to every card, then a coordinator reset: the next start must not leave any card with the batch aborted.
* A retirement issued in the activation cycle, with a lookup accepted one cycle before it: the node must not be freed while that lookup reads it.
