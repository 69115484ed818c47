Known issues
============

Every item is a line and a reason. A failing test written here as ``- test ``NAME`` `` is reported by ``make test`` but does not fail it, and a surviving deliberate test bug written as ``- mutant ``ID`` `` does not fail ``make mutants``.

Failing tests
-------------

No test of ``make test`` is known to fail. The rows run seed 1. Every unit row has also passed seeds 2 to 6 in the simulator, and the one-card top-level rows with a figure under 1,500 MB seeds 2 and 3, while the five-card top-level rows have not been run on other seeds.


Timing
------

- bf_mem misses 1.739 ns on the synthesis estimate by 4.1 ps at the reduced size (``make synth UNIT=bf_mem``, 129,712 cells, 21,706 registers, 45 RAM macros), on the path from the builder's ``build_mem_replace`` input through 14 full adders into the batch credit ``credit_q`` of level 2's pool. At the full size (``make synth UNIT=bf_mem SIZE=full``, 218,542 cells, 27,653 registers, 2,591 RAM macros) it meets the estimate by 10.5 ps, from the leaf bank's row register through an inverter with 98 loads and the syndrome into ``mem_tree_uncorrectable``. At the reduced size every bank is one group of macros, and the netlist slack with ideal clocks and unbuffered nets is −551.3 ps at 176 failing endpoints, from the leaf bank's read strobe input onto the chip enables of its 12 macros, where a gate of the smallest size drives 6 loads (33 fF) and takes 689 ps alone. At the full size it is −5,719.1 ps at 87,139 failing endpoints, from ``out_count_q`` of level 5's returned-node FIFO onto the address pins of its 24 macros (the item on bf_fifo below), where an inverter of the smallest size drives 44 loads (147 fF) and takes 2,886 ps alone. Of the other paths at the full size only the ends and slack are known. The read strobe input of each group reaches the chip enables of its own macros at down to −5,148.7 ps (the first group of the root bank), and the scrubber enable ``csr_mem_scrub_enable``, which goes into one ready term a bank, reaches the chip enables of the root bank, bank 4 and the leaf bank at down to −4,659.6 ps and their write enables at down to −2,515.1 ps.
- The tree's read strobe arrives with the read cycle and must reach the chip enable, write enable and address of the bank's macros within that cycle, and registering it in bf_mem would add a cycle to every level. bf_tree computes the strobe, slot and address of levels 1 to 5 a cycle early, in the level above, and loads a copy for each group of at most 32 macros of the bank (``read_q``, ``slot_q`` and ``addr_q`` in bf_tree_level), which carry keep so that synthesis does not join them. bf_mem forms the enables and address of each group from that group's copy. The root bank takes one strobe, slot and address for all its groups (10 at the full size), gated from the key unit's token registers. In ``make synth UNIT=bf_mem`` the copies are input ports with the budget of 30 % of the cycle, so those runs time each group's strobe from a port, and only the whole block (``make synth UNIT=bf_top``) times it from the copies' registers.
- The ACL stage meets 1.739 ns on the synthesis estimate by 5.8 ps (``make synth UNIT=bf_acl``, 521,718 cells, 32,575 registers, 256 RAM macros), from a group's ``epoch_q`` into a tuple's ``half_c7``, but its netlist slack is −360.0 ps on 1,405 endpoints. The worst run from a group's slot enable ``slot_enable_q`` into the read row register of a bank's RAM wrapper (−360.0 ps), from a group's best candidate into the stage's reduction (−354.5 ps) and from a tuple's ``half_c7`` into the group's candidate (−276.0 ps). Each group of four tuples has its own copies of the write code, the reset sweep and the slot registers, so no register bit reaches more than the 8 macros of one bank through buffers and inverters (``fanout.txt``).
- The whole block meets 1.739 ns on the synthesis estimate at the reduced size by 60.2 ps (``make synth UNIT=bf_top``), with 1,620,703 cells, 255,982 registers and 330 RAM macros, in 4.38 GB and 589 s on two threads. Its worst estimate path runs from the read data of a RAM macro of ACL tuple 4 into ``half_c7``. Its netlist slack with ideal clocks and unbuffered nets is −2,349.8 ps at 14,030 failing endpoints, from the replay's ``state_q`` in bf_build onto the chip enables of bf_mem's leaf bank, and no register bit reaches more than 8 macros through buffers and inverters (``fanout.txt``).
- The route engine meets 1.739 ns on the synthesis estimate by 98.5 ps as a whole (``make synth UNIT=bf_build_tree``), at 685,290 cells and 148,799 registers, with its worst estimate path in the sibling shift from ``push_q`` into ``lift_push_q``. Its netlist slack with ideal clocks and unbuffered nets is −252.9 ps on 4,278 endpoints, from the shift's direction ``right_q`` into the join's merged node ``merged_node_q`` (1,660 endpoints). That path runs through 30 cells after the register, with nets of up to 84 loads. Separator removal's ``lifted_q`` follows at −210.3 ps, the three-way split's lift from ``tri_cover_q`` into ``tri_lift_q`` at −181.7 ps and the shift's ``sib_key_q`` at −164.2 ps. The path cache's ``hi_parts_q`` is at −107.1 ps from the split's ``split_level_q``, and the slot pass at −51.6 ps.
- Alone (``make synth UNIT=bf_build_tree_<part>``), every part of the route engine meets the synthesis estimate. The write queues (wq) with their registered pushes meet it by 6.7 ps with a netlist slack of +142.8 ps, one level (wq_level) by 28.3 ps (+176.8 ps), the join datapath (merge) by 2.9 ps (+94.3 ps), the slot pass (slot) by 34.4 ps (+50.6 ps) and the record of the nodes allocated in the open batch (fresh, at its default level 1) by 84.2 ps (+151.1 ps), and none of them has a failing endpoint. The others have a negative netlist slack: separator removal (sep) meets the estimate by 21.7 ps (−17.7 ps), the sibling shift (shift), split into three files, by 21.4 ps (−140.9 ps), the path cache (path) by 61.4 ps (−139.6 ps), joins and root lowering (join) by 3.7 ps (−147.1 ps), the splits (split) by 4.6 ps (−230.7 ps) and the three-way split datapath (tri) by 2.8 ps (−306.9 ps). The worst of these runs from ``total_q`` to the output ``second`` of the three-way split datapath, and that of the splits from the input ``shift_units_right`` into ``all_result_q``.
- The whole block meets 1.739 ns on the synthesis estimate at the full size by 75.5 ps (``make synth UNIT=bf_top SIZE=full``), with 1,734,225 cells, 265,524 registers and 3,239 RAM macros, in 4.93 GB and 464 s on two threads. Its worst estimate path runs in bf_mem's read-and-correct stage, from the row register of the leaf bank's RAM into ``mem_tree_uncorrectable``. No register bit reaches more than 32 macros through buffers and inverters (``fanout.txt``): 32 in bf_nh, 24 in bf_mem, 8 in the ACL stage and in bf_csr, 2 in bf_build and 1 in the route engine. The netlist slack with ideal clocks and unbuffered nets is −5,354.1 ps, from a write copy of bf_nh into the row register of its next-hop RAM, and at least 100,000 endpoints fail, the limit of the report.
- The worst netlist slack of each unit, by the unit of the endpoint and with ideal clocks and unbuffered nets, at the full size (``make synth UNIT=bf_top SIZE=full``) is as follows: bf_nh −5,354.1 ps, bf_mem −4,872.5 ps, bf_csr −3,622.9 ps, the host tables −2,407.4 ps, bf_tree −1,173.4 ps, the ACL stage −830.1 ps, bf_build −663.3 ps, the route engine −629.8 ps and bf_tpc −462.2 ps. The other units have no endpoint in the report, whose least negative slack is −89.0 ps. At the reduced size (``make synth UNIT=bf_top``), where the report lists every failing endpoint, it is as follows: bf_mem −2,349.8 ps, the route engine −473.8 ps, bf_csr −429.5 ps, bf_tpc −427.7 ps, bf_build −404.1 ps, the ACL stage −341.4 ps, bf_nh −144.5 ps and the scrub pass counter −6.1 ps. The other units have no failing endpoint there.
- The items from here to the one on gate nets give single paths of the whole block's synthesis on the RTL before the ACL stage was split into units and its slot rows were joined by an OR. They were not measured again, and the figures of the current runs are in the items above.
- In the RAM form of bf_fifo the read or write decision is made from ``out_count_q`` and ``in_flight_q`` in the cycle of the access and selects the RAM address between the two pointers, so one select reaches every address pin of the FIFO's macros. At the full size (``make synth UNIT=bf_top SIZE=full``) ``out_count_q`` reaches the address pins of the 24 macros of level 5's returned-node FIFO in bf_mem at −2,517.5 ps, and those of the 16 macros of bf_csr's change queue at −1,605.2 ps, the worst endpoint of bf_csr. The same decision into the FIFO's own pointers and counts gives −397.1 ps to −1,440.5 ps in the change queue, −368.2 ps to −1,329.5 ps in the returned-node FIFO, −303.5 ps to −401.6 ps in bf_mem's node logs and −325.1 ps to −370.9 ps in host log A of bf_build. At the reduced size (``make synth UNIT=bf_top``) it gives −479.5 ps to −499.7 ps in the change queue, whose macros are at −326.0 ps, −324.7 ps to −422.9 ps in the returned-node FIFOs and −298.8 ps in the replay log.
- The chip enables of bf_mem's banks hold the unit's worst netlist endpoints at the full size (``make synth UNIT=bf_top SIZE=full``), because the enable of each group joins the tree's read, the builder's write valid and the scrubber's ready terms in logic in front of its macros. The write valid arrives unregistered from the route engine's write queues (−4,465.5 ps from level 5's ``taken_q`` onto all 312 macros of the root bank) and from the replay's ``state_q`` in bf_build (−4,092.8 ps in bank 4). The scrubber's ready terms are decoded once per bank and reach the groups from ``scrub_q`` (−4,042.8 ps) and from ``scrub_bank_q`` (−3,797.3 ps on 888 macros of the leaf bank), and the tree's read copies ``read_q`` of each group reach them at −4,098.6 ps. Of these paths the report gives only the one from ``taken_q`` in full, in which a gate of the smallest size, ten cells after the register, drives 33 loads (175 fF) and takes 3,356 ps alone. The write enables of the same banks are at −1,426.2 ps to −2,295.2 ps.
- bf_nh holds the worst netlist path of the block at the full size (``make synth UNIT=bf_top SIZE=full``). The write copy ``nh_write_q[0]`` drives the write pins of its 32 macros and the load of the read-row register on one net, an inverter of the smallest size with 33 loads (175 fF) that takes 3,364 ps alone, and ends in the RAM's row register ``row_q`` at −5,438.5 ps. The replay's ``state_q`` in bf_build reaches the chip enables of all 148 macros of the group RAM (−3,286.5 ps) and their write data (−1,728.7 ps on 1,288 endpoints), because the builder's next-hop access is selected between the replay and the parser in front of that RAM, which has no group copies. The member select of an ECMP lookup ends on the address pins of the next-hop RAM's 64 macros, from ``product_carry_c28`` at −2,834.2 ps on 704 endpoints.
- Single register bits on the write data of 24 to 32 macros make up most failing endpoints at the full size (``make synth UNIT=bf_top SIZE=full``). They are bf_mem's write code copies ``slot_code_q`` (−892.6 ps on 72,576 endpoints), bf_nh's write data copies ``nh_wdata_q`` (−1,725.6 ps on 2,496) and the push and half registers of level 5's returned-node FIFO (−942.2 ps and −917.3 ps on 408 each), whose push register also reaches the FIFO's output buffer at −1,957.5 ps. Each is within the bound of 32 macros, and the estimate buffers them.
- The other netlist paths below −300 ps at the full size (``make synth UNIT=bf_top SIZE=full``) are not among the 20 that the report gives in full, so only their ends and slack are known. In the host tables, table A's group copies of ``init_done_q`` reach the address pins of 120 macros of its two ways at −2,359.0 ps (1,230 endpoints) and their chip enables at −458.8 ps. In bf_tree the compare result ``less_s3_q`` reaches the level's ``payload_out_q`` at −762.1 ps and the next bank's group address copies at −602.0 ps (1,248 endpoints). In the ACL stage a group's ``slot_enable_q`` reaches a way's row register at −793.5 ps and the tuple's ``read_c6`` and ``addr_c6`` at −741.6 ps and −705.6 ps, and the host's ``epoch_c2_q``, which synthesis shares with the ACL stage's equal register, reaches the hash input ``hash_in_c3`` at −333.4 ps. In the route engine the shift's direction ``right_q`` reaches the join's merged node at −536.4 ps (1,459 endpoints) and its ``parent_q`` reaches ``sib_key_q`` at −372.6 ps. In bf_tpc the link's ``rx_q`` reaches ``tx_seq_q`` at −439.0 ps and ``hi_eq_q`` reaches ``rx_seq_q`` at −394.6 ps. In bf_build host installer B's ``move_q`` reaches its row register at −361.6 ps and the replay's ``candidate_q`` reaches ``recent_valid_q`` at −342.1 ps.
- At the reduced size (``make synth UNIT=bf_top``) the report gives two groups of paths in full. bf_mem's ``init_done_q`` runs through eight cells onto the chip enables of the 12 macros of the leaf bank (−2,329.2 ps on one row of six, −1,510.9 ps on the other), where a gate of the smallest size drives 13 loads (66 fF) and takes 1,281 ps alone. The shift's direction ``right_q`` runs through 32 cells, with nets of up to 64 loads, into the join's merged node ``merged_node_q`` (−741.3 ps on 1,660 endpoints). Of the other paths below −300 ps only the ends and slack are known. In the route engine they are the three-way split's ``tri_cover_q`` and ``tri_node_q`` into ``tri_lift_q`` (−360.7 ps and −305.7 ps) and the path cache's ``walk_hi_q`` into ``diff_q`` (−340.4 ps). In bf_build they are the host installers' ``match_q``, ``state_q`` and ``move_q`` into their row registers (−550.7 ps on 279 endpoints in installer A, −507.6 ps in installer B) and the sorter's ``step_q`` onto its RAM macros (−301.6 ps). In bf_tpc they are the link's ``tx_seq_q``, ``rx_seq_q``, ``ack_seq_q`` and ``ack_due_q`` from ``hi_eq_q``, ``rx_step_q``, ``rx_q`` and the coordinator's ``send`` (−308.9 ps to −494.2 ps), and the delivered frame ``deliver_frame`` into the coordinator's ``timer_q``, ``send_mask`` and record registers and the participant's ``refused_time_q`` and ``last_batch_q`` (−314.8 ps to −493.7 ps). The ACL stage has one endpoint below −300 ps, from a group's ``slot_enable_q`` into a way's row register (−351.4 ps), and bf_csr and bf_mem have the FIFOs of the item on bf_fifo above.
- A gate net can reach more macros than a register bit. ``fanout.txt`` lists the widest gate net of each unit at the full size (``make synth UNIT=bf_top SIZE=full``): 148 macros in bf_nh, the whole group RAM, 32 in bf_mem, 30 in the host tables, 16 in bf_csr, 8 in the ACL stage and 2 in bf_build and in the route engine. At the reduced size (``make synth UNIT=bf_top``) the widest are 12 in bf_mem, 8 in the ACL stage, 6 in bf_nh, 4 in the host tables and 2 in bf_build and bf_csr.
- bf_tpc meets 1.739 ns on the synthesis estimate by 16.2 ps at the reduced and at the full size alike (``make synth UNIT=bf_tpc``, also with ``SIZE=full``, 21,286 cells, 6,235 registers), with its worst path from the link's ``rx_q`` into ``tx_seq_q``, and its netlist slack is −241.8 ps in the link's ``now_q`` increment, −165.9 ps in the coordinator's ``timer_q`` increment and −75.3 ps from a delivered frame into the participant's ``last_decision_q``. Under the layout's port budgets (``make pnr UNIT=bf_tpc``) the estimate met the clock by 1.9 ps with a netlist slack of −216.2 ps, and the routed unit meets setup by 305.6 ps at WC and hold by 11.6 ps at BC.
- bf_key misses 1.739 ns on the synthesis estimate by 100.8 ps at both sizes (``make synth UNIT=bf_key``, 25,445 cells, 4,678 registers, and the same with ``SIZE=full``). Every failing path runs from the epoch input ``tpc_key_epoch`` to the range overlap outputs ``key_build_overlap_src`` and ``key_build_overlap_dst`` (netlist slack −148.9 ps on 64 endpoints), because the overlap check for the builder selects the shadow ranges by the epoch and compares the indexed range with the other 31 of its port with no register between input and output. That path has only the 40 % of the cycle that the port budgets of ``syn/bf.sdc`` leave.
- Register arrays of over 4,096 bits remain in the full-size netlist (``make synth UNIT=bf_top SIZE=full``): the split's three working nodes ``tri_node_q`` (5,278 bits, read by a two-bit index but written together in one cycle), the path cache ``c_node_q`` (10,578 bits) and its probe returns ``ret_word_q`` and ``raw_word_q`` (7,980 bits each), the six write queues (5,320 bits each), the sorter's keys (5,120 bits, moved between neighbouring cells) and bf_mem's node words to bf_tree (8,064 bits), which are kept per level and read at fixed places. The scrubber takes one of those node words by a one-hot select of its bank. The reduced netlist (``make synth UNIT=bf_top``) holds the same arrays, with 5,279 bits in ``tri_node_q``.

Layout
------

- The whole block has not been laid out. ``make pnr`` lays out its 33 units one by one, and every unit passed on the current design, but no single call of ``make pnr`` has laid them all out. bf_build_tree_path was laid out on a commit whose RTL, constraints and settings for that unit are those of the current design (520 s and 4.5 GB for synthesis and layout, 669 s and 15.7 GB for the proof), and ``pnr/check.py`` of the current design passes its folder. bf_mem, bf_sort, bf_tpc, bf_rst_sync, bf_scrub_passes, bf_top_glue, bf_build_tree_seq, bf_build_tree_glue and bf_build_tree_fresh at level 1 were laid out before the ACL stage was split, which changes none of their files. The other 23 units were laid out on the current RTL and constraints, before the last change to the synthesis script, which only stops a run on a listed file that is not there.
- bf_build_tree_path has its 48,118 port bits on a grid of M7 pins over the core of a 320 um die (``pnr/core_pins.tcl``). With the pins on the edge the die was 700 um, its cells filled 6 to 9 % of the core, and WC setup was missed by 499.0 ps on 3,631 endpoints, most of them selects and write enables of the cached words that ran across the die. No layout of the block shows that its wires can reach those pins from M8 and M9 within the port budgets, which assume the wire beyond a port lies in the neighbour's share. The unit meets WC setup by 259.4 ps from ``slot_path_route`` into ``c_node_q``, and the key compares into ``le_q``, a ripple of 33 cells taking about 1,150 ps at WC, meet it by 325.0 ps.
- The equivalence proof of bf_build_tree_path holds about 16 GB. Beside other jobs it was once ended by the kernel at 14.3 GB, which fails the unit as undecided, so ``make pnr`` needs the machine to itself.
- The ACL stage is laid out as bf_acl_stage, one bf_acl_group and one bf_acl_tuple, and bf_acl holds only their wiring. The slot rows of a way are joined by an OR across tuples and groups, which is right only while the scrubber leaves alone a way that the builder takes. The checker asserts that the slot reads at most one bank of each way (``a_one_slot_read``) in simulation, and no proof covers it. The builder's read return now follows the tuple named when the slot took the access, which equals the old choice two cycles later only while the builder holds its access until done, as ``a_access_held`` asserts in simulation. bf_acl_group's 660 um die is set by its 43,403 ports, of which 3,328 are builder row inputs that it does not use.
- bf_build_tree_fresh is laid out at each of levels 1 to 5, but at the reduced size levels 1 to 4 give the same netlist of 694 cells, so four of those layouts repeat one design. Level 5 has 2,160 cells.
- The hold repair on the routed design (``pnr/route_hold.tcl``) is set for every unit and ran in every layout above, and none of them missed hold after routing, so it changed none of them. Only the path cache's earlier layout on its 700 um die missed hold after routing and was repaired by it.
- A span written into the path cache in the walk's start cycle is compared as written, and no test writes a span in that cycle, so that select is not exercised.
- bf_build_tree_wq passes its fourth layout, the first on the path cache's named registered ports, with the figures of its third (``make pnr UNIT=bf_build_tree_wq``, 751 s and 3.9 GB), with 227,062 cells on its 620 um die. Setup slack is +232.1 ps at WC and +635.7 ps at BC, hold slack +16.6 ps at WC and +7.5 ps at BC, and recovery and removal are met at both corners (removal +25.4 ps at BC). Every net is routed, the router reports no violation and the routed netlist is proved equal. The worst setup path now runs from ``units_wq_push`` into the unit push's landing register ``unit_word_q``. The second layout, before each push waited a cycle in landing registers, missed setup by 224.0 ps at WC from the level bits of ``units_wq_push`` into the entries' ``word_q``.
- bf_build_tree_shift passes its fourth layout (``make pnr UNIT=bf_build_tree_shift``), with 165,119 cells on its 300 um die. Setup slack is +137.3 ps at WC and +536.8 ps at BC, hold slack +15.8 ps at WC and +11.9 ps at BC, and recovery and removal from ``rst_n`` are met at both corners (removal +48.5 ps at BC). Every net is routed, the router reports no violation and the routed netlist is proved equal. Since the path cache hands the shift registered views of its level, its ports fell from 32,969 to 18,476, and its pins now stand two tracks apart. The third layout, on the same RTL with the pins one track apart, again ended on one router short between neighbouring pins at the die edge (``path_shift_node[970]`` and ``shift_path_entry[1706]`` on M6), which extraction refused.
- bf_mem passes on the design's RTL with its register copies and RAM wrapper (``make pnr UNIT=bf_mem``), with 181,376 cells and 45 RAM macros on its 460 um die. Setup slack is +117.0 ps at WC and +515.2 ps at BC, hold slack +27.5 ps at WC and +9.2 ps at BC, and recovery and removal from ``rst_n`` are met at both corners (removal +169.1 ps at BC). Every net is routed, the router reports no violation and the routed netlist is proved equal. With the 2 um macro halos of the earlier layouts the macro placer put bank macros against the die edges, and global routing stopped with 9,578 tracks of overflow, most of it between those macros and the pins at the right edge. The macros now have 6 um side and 4 um top and bottom halos, which left 1,238 tracks of overflow after global routing, all of it within tracks that detailed routing could still use. An earlier layout, before the port clock followed each corner's clock tree, missed hold by 213.2 ps at WC on the builder's write words into ``write_code_q``, which did not recur once its ports were timed against each corner's own clock tree (``pnr/cts_repair.tcl``).
- bf_build passes its layout (``make pnr UNIT=bf_build``, 680 um die, pins on M4 to M7, 4 RAM macros, 241,141 cells, 1,215 s and 4.6 GB) with setup +181.8 ps at WC and +437.8 ps at BC, hold +28.8 ps at WC and +10.4 ps at BC, and recovery and removal met at both corners. The routed netlist is proved equal to the RTL.
- bf_key, bf_nh, bf_csr, bf_csr_frame, bf_sort, bf_tpc, the route engine's merge part and the two glue units are laid out with one port-clock latency for both corners, which makes their input hold at WC, output hold at BC and port-to-port paths pessimistic by the gap between the two corners' clock trees. The other units time their ports against each corner's soonest and latest registers after the clock tree (``pnr/cts_repair.tcl``). That timing takes a port against the unit's own registers, not the neighbouring unit's, and takes the common-path credit between the reference register and the capturing register (1 ps in a test design).
- Units are laid out alone with budgets at their ports, so a path that crosses two units with logic at both ends can take up to 70 % of the cycle in each, and only a layout of the whole block can show that it meets the clock. The registered ports of bf_tpc, bf_mem, bf_build and bf_acl in ``pnr/bf_layout.sdc`` are only the inputs whose driver in the other unit was read in the RTL and found to be a register (the CSR fields, the key unit's tokens and match vectors, the builder's batch number, reason and retirement pulses, the frame unit's received frame and the epoch), and for bf_tree the node words and uncorrectable flags from bf_mem. Each registered input of a route engine part was read in the RTL of the part that drives it and in bf_build_tree.sv. The other ports, and the outputs of a route engine part that feed another part's register, keep the 30 % budget because they were not traced, so some of them are timed more tightly than they need to be. The glue units are combinational stages with the far budget at both ends, between parts whose ports already take it, and the ACL stage's row path runs from a tuple through a group's OR into the stage's OR and register across three units, so such paths are only checked in parts. bf_rst_sync's output is timed against the 10 % at which every unit takes ``rst_n``.
- The feed-through from bf_mem's word registers through bf_tree to the builder's probe returns is timed in bf_tree against the spread of bf_tree's own clock tree (``make pnr UNIT=bf_tree``), not against the tree that joins bf_mem and the builder in the block, which no layout has built. Its 10 % input budget rests on reading bf_mem's RTL, where the words leave from the read registers, while bf_mem's own layout times that output with 30 % of the cycle beyond it.
- The layout of bf_key times the range-overlap check from ``tpc_key_epoch`` as a data input with 30 % of the cycle beyond it. In the block that input is ``epoch_q ^ flip`` of the commit participant, so the path from the flip logic through the overlap compares into the builder's row register is only checked in part.
- ``pnr/check.py`` takes equivalence from the checker's exit status alone, and does not look for register endpoints that no clock reaches. The recovery and removal figures of ``pnr/unit_report.tcl`` are those of the first path the timer returns, which on the units checked was the worst one, rather than the least over all paths.
- ``syn/bf.sdc`` keeps ``rst_n`` out of timing, which is right for the whole block, where it reaches only the synchronizer's asynchronous pins. In ``make synth UNIT=<unit>`` the unit's ``rst_n`` is the synchronized reset and also feeds logic (the AXI-Lite readies of bf_csr, bf_csr_frame and the RAM wrapper bf_mem_array), so those paths are not timed in the unit runs. The layout's constraints time them. The switch ``BF_RESETS_BUFFERED`` of that file is set nowhere.
- Synthesis may use cells that the platform's don't-use list keeps from the layout's repairs (for example INVxp33), because only the layout applies that list.

Route engine
------------

- The route engine tries only one sibling (the right one where it exists) before splitting or joining.
- The write queues drain from the leaves up, so the root of a changed path reaches its bank a frame or more after its leaf, and a walk that probes right after an operation meets a stale path and repeats its probe more often. With the testbench of ``unit_build_tree`` before this order was added (seed 1), the sorted rate went from 90 to 95 cycles a route and the rate one route at a time from 94 to 95.
- The leaf-run merge saves work only where a chunk puts several endpoints into one leaf. The 1,024 random routes of ``top_update_rate`` are spread over 16 trees, so a chunk of 64 seldom does, and there the handling of every endpoint event costs about as much as the merge saves.
- Routes are sorted only within a chunk of 64, and a next-hop or group record between routes ends the chunk and waits until the sorter is empty, so batches that interleave the two gain little from sorting.
- Every walk takes one cycle more, because it compares a key register loaded at walk start and locates the deepest cached node a cycle later, and a write from the queues also takes one cycle more, with about 4,300 more register bits in the queues. The update-rate figures in the README include both and stay within the requirement's 150,000 cycles.
- Since the write queues, the split and the sibling shift took their register stages, the engine builds slightly different trees from the same routes (154 instead of 152 leaves after the rate case of ``unit_build_tree``). Every result still matches the model and the specification does not fix the tree's shape, but which change alters the placement was not traced.
- A separator above the leaves is kept when the probe of its left side is still stale after one repeat, or when the leaf to its right holds no key, and the first did not happen in the 518 separator removals of ``unit_build_tree`` (seed 1), which does not count the second. It is also kept when the longest result on its left side is longer than the one on its right, because the left side's nodes would take over the leaf's first interval with a result that need not cover it, which happens when the key is the first address of a deleted route and a longer container of that route, deleted later in the same batch, is stored left of it. Such a key goes only when a later delete of a route with that endpoint finds it in a leaf or a join brings it down into one, and no directed test builds this case.
- The parts of the route engine read the path cache's registered views, which are loaded one cycle behind the cache. The shift therefore reads them a state after it starts and a state after its probe ends, and a join check, a remove pass's cover read and each rewritten level of a separator removal wait one cycle for them.
- The view registers of the path cache (about 12,000 bits) load in every cycle, without an enable. The split and the shift each keep their own select of the parent node, about 1,100 registers that one shared view would save.
- The route engine as a whole has not been synthesized on the RTL with the registered views, and its parts only under the constraints of their own layouts. There the path cache's synthesis estimate meets 1.739 ns by 76.8 ps from ``walk_key_q`` into ``le_q``, with a netlist slack of −75.3 ps on 69 endpoints from ``walk_node_q`` into ``child_hi_q``. ``bf_build_tree_path`` has 48,118 port bits, because it hands the whole node and address arrays to the write queues as well as the views, and the six parts that read the views have 61,451 port bits.
- The slot, separator, split and join parts read the leaf view, its level, index and bounds, and each level's result under its slot index, which are selects from the path cache's registers and take 30 % of the cycle in ``pnr/bf_layout.sdc``. Under that budget slot, sep, join, split and wq pass their layouts (``make pnr UNIT=bf_build_tree_<part>``), with WC setup slack of +314.9, +174.8, +197.3, +129.0 and +232.1 ps, in 128, 155, 398, 827 and 770 s at peaks of 0.8, 1.3, 1.5, 3.1 and 4.0 GB, and every routed netlist is proved equal.
- ``bf_build_tree_path.sv`` holds 850 lines of logic and ``bf_build_tree.sv`` 650 lines of wiring, past the specification's limit of about 600, because the path cache holds the registered views of the parts and the engine's parts have wide ports. The other engine files hold at most 597.
- The child of a lowered root is still written once by the flush of its operation, which costs one write slot of its bank.
- One VRF holding all 64K IPv6 routes needs a seventh level if every node falls to half fill.
- The guaranteed delete batch of the reduced build is 4 route deletes, not one sorter chunk of 64, because a chunk can need 256 copies at level 5, and the reduced level 5 would then keep half of its 512 nodes in reserve and leave 256 leaves for trees such as those of ``top_update_rate_loaded``, which hold about 2,000 routes after its timed batch. The default size keeps the guaranteed batch of 64 deletes that the interface specification gives.

Tables and replay
-----------------

- A touched-log overflow (2,048 entries at the default size) fails the batch, so one batch cannot set more than about 2,000 next hops and groups.
- The replay copies one touched entry at a time, two slots each. Its read of a next hop or group counts no error, and a word read uncorrectable is written so that the copy reads uncorrectable, so the error is counted only when a lookup reads the word or its copy.
- ``top_restore_errors`` and ``top_restore_errors_minimal`` abort and fail batches over next hops and groups never set since the random start state and check that the error counters and interrupt 6 stay clear, and that an uncorrectable active word copied by the restore makes later lookups uncorrectable. They passed seeds 1 to 5. A corrected word copied with a fresh code is not checked at the top level.
- A new root of the touched log waits in one of four registers for a cycle without a root lookup before its seen word is written, and a fifth new root with no such cycle would fail its batch with reason 5, which the interface specification does not list for a log of one entry per root. That the route engine cannot produce it rests on reading the engine (it changes its root only between operations) and on the bound checker's ``a_set_room``, which no test has fired. It is not proved.
- The touched ACL rows are written by a read and a write of the bank's word, which relies on touches coming at most once a frame from the slot, and the bound checker asserts that spacing in simulation without a proof. At the full size, where that RAM and the seen roots are macros, only synthesis reads them, and the replay's unit testbench (``unit_replay``) runs the behavioural array.
- A lookup is flagged uncorrectable when any host row it reads holds a double-bit error, even a row that cannot hold its route.
- The host and ACL scrubbers read one row in a frame, and only in frames whose slot the installer leaves free on that way. An idle pass takes 10,240 frames (163,840 cycles) over host table A at the default size and 5,120 frames over the ACL rows, so SCRUB_PASSES rises far less often than the node scrubber alone finishes its passes.
- Each host installer takes one route at a time, two frames for a route whose buckets have room and up to about 95 frames at the search bound, and the next route's reads do not overlap the previous route's write.
- A host route that the parser holds when its batch fails is still taken by the installer during the discard, and the restore waits for it, which at the search bound adds up to about 95 frames. The route is undone by the replay.
- The installer's search is a random walk with one victim per bucket read, not a breadth-first search, and a bucket whose four entries are all on the path ends the search as a bound failure.
- The replay copies each logged host row with one read and one write, and a row written several times in a batch is logged and copied that many times. The host log holds 2,048 rows a table at the default size (256 reduced), and an overflow fails the batch with reason 5.
- The ACL stage is large: 521,718 cells at the reduced size (``make synth UNIT=bf_acl``), about half of them in the 832 granule decoders of its 32 banks, which every lookup reads.
- A sync in the ACL replay that meets a double-bit error leaves that row's shadow halves as they were, and the replay goes on. Only the error counters show it.
- ACL adds and deletes go through the installer one at a time, and the parser waits for each. Adds follow each other every three or four frames in ``top_acl_capacity`` (``make test``), and route records wait behind them.

Commit protocol
---------------

- With COORD_ACK_WAIT at 0, its reset value, a card that never acknowledges a decision still keeps the coordinator deciding.
- Coordinator recovery waits without end for a card in the mask that never reports, until software clears the card's bit in COORD_MASK. Software that takes out a card holding the COMMIT makes recovery abort a batch that card activated.
- A card that voted YES on a batch, missed its decision and then learns from the finished record that the coordinator has moved past it discards the batch out of sync (interrupt 10), also when the batch was aborted, because the record names only the last finished batch. Software must then reload the card.
- A card left out of every later mask keeps a batch that it built while it lagged until it is next in a mask or is reset, because only a frame that reaches it settles the batch.
- The rule that a held batch earlier than the finished record is finished needs software to start batches in rising serial order, to write a batch only to the cards of its mask, and to reload a reset card under a batch number that the coordinator had not started before the card left reset. Nothing in the RTL checks any of them, and the message model's down_reset run with the last rule broken ends with a card that aborts a batch another card activated.
- An ABORT lost on every link followed by a coordinator reset lets the same batch number commit later. Cards never disagree, but software must not take an ABORT as final before COORD_STATUS shows the decision finished and COORD_UNACKED is clear.
- Dropped receive frames are counted only by the simulation checker, not in a register.
- Batch numbers are compared in 16-bit serial order, and nothing bounds how far a card's last decided batch may fall behind the next batch. A card left out of every mask for 65,536 batches takes a PREPARE of a batch number equal to its last decided batch as already decided and never votes on it. That was run in a bench of bf_tpc outside the suite. That the batch then aborts by the vote timeout, and that every later PREPARE waits while the builder still shows it, rests on reading the RTL.

Proofs and models
-----------------

- The link layer of the commit unit (``bf_tpc_link``) has a formal proof of duplicate suppression on the receive side only. Its sequence numbers on the send side and its retransmission have no proof.
- The update sorter's ordering is proved only to a bound (``make formal``), 24 cycles in the default build and 20 in the minimal build, with chunks of two routes, which covers one whole chunk and the start of the next. Keys vary in four bits and VRFs in one, and that each event carries its route's record unaltered is checked in simulation only, because longer bounds and the record check did not finish within 5 minutes.
- The FIFO wrapper's RAM structure is proved only to 16 cycles (``make formal``), because PDR and k-induction on it did not end within 5 minutes. The structure in flops is proved without a bound.
- The node pool is proved at one level of 8 nodes, with the memory unit's use of it as assumptions (``make formal``), and the proof assumes that a replaced node was handed out in an older batch. A join and a root lowering also replace a node of the open batch, which leaves through the replaced log on a commit and through the new log on an abort, and that case is checked by the pool's checker in simulation only. Covering it would need helper assertions that let a node be in both sets of the batch.
- The bound of four copies a level for each route delete rests on reading the route engine (two boundary paths, one rebalanced sibling for each removed endpoint, joins that allocate nothing) and on a random search. ``unit_build_tree_reserve`` cut trees of both families and heights 1 to 3 at the reduced size with 6,081 batches of 1 to 4 route deletes on seed 1 (``make test``), and no batch passed the bound (worst 4 a delete at level 5, in four single-delete batches, and 4 in one single-delete batch each on seeds 2 and 3 in an earlier run), but levels 1 and 2 are not reached at the reduced size, level 3 holds at most two nodes of these trees, the full size was not searched, and the batches of 24 deletes that thin large trees first are not held to the bound. ``unit_mem`` checks the reserve rule at the bound in the pool alone, and ``top_pool_exhaust`` commits the guaranteed batch of 4 deletes under distinct level-4 nodes of a card whose level 4 has only its reserve of 16 free, where no batch of 64 deletes was refused, so its fallback to guaranteed batches did not run.
- Each op of the host and ACL installers keeps the shadow epoch of its accept cycle. That the epoch never flips while an op is open rests on the builder taking no record before the replay ends and on the bound checker's ``a_epoch_held`` in simulation, and it is not proved.
- An allocation sets its bit in the route engine's new-node RAM a few cycles after the pool answers, through a queue of eight, and a probe that returned the node before then would take it as old and copy it once more. That this cannot happen, because a node is reached by a probe only through a parent word written to its bank after the allocation, rests on that reasoning and on the engine checker, which compares every probe return with its own record of the batch's allocations in every simulation. Retirement clears whole words of that RAM, and the fresh unit's checker asserts that no set is pending or queued when a clear arrives.
- That a stale ABORT must be ignored rests on reasoning about a second recovery. ``lag_reset`` delivers stale ABORTs (its probe run), and with the ABORT held it finds no error (22,870,834 states, 290 s on two threads, ``make model``), because its one coordinator reset leaves no later recovery to which the card could report the older batch. The lag_reset runs take close to the five-minute limit on two threads of a loaded machine.
- The message model checks for stuck states instead of liveness and runs two participants and two batches, and only its down_reset configuration combines a coordinator reset with a participant reset, with the cuts listed in the Commit protocol document. Its recovery timeout asks again only a card with nothing in flight, which is the only card that a second request can wake, and its lag runs lose no frame, because the acknowledgement wait alone makes a live card lag.
- ``make model`` needs rumur, which neither ``.ci/run`` nor the README installs (Debian's package ``rumur``), and with ``MODEL_THREADS`` unset each model takes as many threads as the machine has.

Testbenches
-----------

- Every simulation runs at the reduced table size except the full-size route engine rows (``unit_build_tree_tall``, ``unit_build_tree_tall_height``), the capacity runs of the route engine, the host installer and the next-hop unit (``make capacity``) and the ACL capacity test (``unit_acl_capacity``). The full size is otherwise only linted and read by the synthesis checker, and host table B has no capacity case.
- At the reduced size every RAM of bf_nh and bf_mem is one group of macros, so simulation checks the register copies of several groups only in ``unit_host_full`` (host table A, 3 groups) and through the assertions of bf_tree_chk on the tree's copies.
- The probe's key, VRF, family and epoch registers of the path cache have no reset and start unknown, qualified by the probe's valid flag. ``make gls`` passes on the netlist of the current RTL (8,000 results, 0 errors). Its test loads the tables through the backdoor, so the route engine never probes and the path cache's unreset probe fields are not exercised. The same netlist in ``top_churn`` with two batches (34 adds and 6 deletes through the engine, 44,364 results, 0 errors, every control output known) was run by hand, not by a make target. No check looks at the RAM pins, so that no unknown value reaches bf_mem from those fields is still not shown.
- Only the unit rows and the nine rows of ``dv/verilator.list`` (the model self-test and eight top-level tests) run under Verilator with coverage and with the covergroups and stimulus classes built by Verilator 5.052. The other top-level rows run only in the simulator.
- The table tests (``leaf_join``, ``nested_routes``, ``equal_neighbours``, ``adjacent_batch``, ``churn``, ``host_churn``, ``acl_churn``, ``mixed_churn``, ``pool_exhaust``, ``steady_churn`` and the ``sorted_*`` tests) run on the one-card testbench, where the supervisor decides alone and no frame crosses the fabric, so they exercise the supervisor's tables only and their fabric loss settings do nothing. That the table path does not depend on the card's role was not checked, and of these rows ``top_nested_routes``, ``top_adjacent_batch``, ``top_churn`` and ``top_pool_exhaust`` also passed seed 2 and the others ran on seed 1 only.
- The parts of those tests that need several cards keep shorter five-card rows: ``top_churn_lossy`` (three cards, 3 batches, 5 % loss), ``top_nested_routes_abort`` (a malformed record on line card 1 alone, so the supervisor aborts a batch it prepared) and ``top_mixed_churn_chassis`` (the lost vote and the line card reset). ``host_churn`` and ``acl_churn`` kept no five-card row, so a line card's commit under frame loss is left to ``top_churn_lossy`` and the ``+fabric_loss`` rows.
- ``pool_exhaust`` and ``sorted_pool`` run a pool out on the supervisor, which checks its own NACK in COORD_VOTES. A line card's NACK frame with reason 1 for an exhausted pool, and the abort on every card, are checked only by ``top_nack_pool``, where the pool runs out inside one growing batch rather than at the reserve, and at no chosen level.
- ``top_mixed_churn_lossy`` (``make regress``) passed on seed 1 (7,681 MB, 518 s, one row at a time) and has not run on another seed. ``top_nested_routes_abort`` passed in the last CI run.
- ``make regress`` has not been run as a whole. It runs the five-card rows again on seeds 2 and 3 (``REGRESS_SEEDS``). Run row by row: ``top_steady_churn`` and ``top_long_churn`` at their full lengths, ``top_sorted_pool_level4``, ``top_sorted_pool_level5``, ``top_sorted_same_prefix`` and ``top_mixed_churn_lossy`` passed on seed 1, ``top_churn_lossy`` on seeds 1 to 3, and 14 of the 36 five-card rows on seed 2, of which the two below failed. ``top_lossy_commit`` has not run, nor the other five-card rows on seeds 2 and 3. ``top_steady_churn`` gave level 5 from 85 to at most 95 leaves over 477 routes in that run, against 84 to 96 over 478 in the README, which was measured on earlier RTL.
- The testbench's participant model arms a batch named by a refused COMMIT only when the test settles it, and takes that batch as prepared, so a refused COMMIT whose rewritten batch fails is checked by ``unit_tpc`` alone. ``top_refused_commit`` arms the rewritten batch well before its time, so the cycle of an arming after the time is not checked at the top level.
- The testbench's participant model settles a held batch from the finished record only when a PREPARE, a STATUS request or an ABORT held behind that batch arrives. A batch written after its record, as in ``top_lagging_recovery``, is settled in the model by the test once PART_STATUS shows the decision.
- ``top_restore_vote`` and ``top_restore_vote_pool`` can bound the cycle in which a VOTE is built only by the frame's last beat, and they read BATCH_STATUS every 4 to 10 cycles, so a vote built in the last cycles of a restore is caught by its state field and not by the order of the reads.
- BATCH_STATUS shows state 5 only for the part of a restore that is left when the batch end is taken. ``top_restore_vote`` therefore writes batch 4 whole with the malformed record last, which shows the restore for about 570 cycles on seed 1, and ``top_restore_vote_pool`` writes the refused batch again only up to two records past BATCH_RECORDS at the first refusal, which rests on the refusal falling on the same record when the same records meet the same tables. A restore too short to see, or an ABORT that arrives after it, fails these tests rather than passing them.
- The PART_STATUS reads that ``top_restore_vote`` checks for the held ABORT are those between two reads of BATCH_STATUS that both show the restore. A second restore beginning within the few cycles between two such reads could not be told from the first, and none was seen.
- ``top_restore_vote``, ``top_restore_vote_prepared`` and ``top_held_later_abort`` leave PART_STATUS bits 5:3 out of their comparisons after a decision, so that a decision closes the PREPARE and clears its vote bits is checked by ``unit_tpc`` alone.
- The card agent takes the supervisor's own COMMIT from its first COMMIT frame or from PART_STATUS, not from the internal path, so it checks the supervisor's flip only against the activation time and fails a test whose lead leaves less than 16 cycles between the two. The k + 10 cycle of a commit armed from the finished record is checked only where the card holds the batch when the frame arrives, and a held batch is taken as prepared.
- The fabric model's link cut lets a frame that is already entering the card finish, and loses every other frame in flight on the link.
- The top-level tests that preload tables by hierarchical reference place host routes without moves, and such a load fails when both buckets of a route are full.
- The host unit testbench places a route only where one of its two home rows has a free entry, and otherwise leaves it out without a message, so a seed may place fewer routes than it drew. The reference follows the rows as written, so no check is wrong.
- The build unit testbench (``unit_build``) ties the builder's ACL inputs to 0 and counts any range write as an error, so it never sends a well-formed ACL record, and its rows for kinds 5 to 9 check only that such records with a wrong word count are rejected and skipped. How the builder applies ACL range, tuple, default and rule records, and the check at batch end for overlapping ranges, are exercised only by the top-level tests.
- After a host log overflow the batch fails, and only the overflowing write and at most the route held behind it differ before the restore. The sweep over the other rows is checked only by the build unit testbench's record of the rows synced at the bank ports.
- The corner bins of the kick bound and of the leaf-boundary delete are sampled in the code of ``host_kick_bound``, ``acl_kick_bound``, ``leaf_join`` and the route engine's unit test, not by a general watch of the ports, so another test that meets those cases does not count.
- A change item of a random batch draws its new routes with the plain length profile, also from the host-route stimulus, whose own profile applies only to single routes. No test draws random batches from the host-route stimulus.
- The card model takes every next-hop and group record of a batch as set for the restore, also those that a failed batch discards after its failing record, so it would mark the shadow copy of such an entry uncorrectable where the active copy is, while the card leaves that shadow word as it was. No test damages an entry that a failed batch names only after its failing record. The replay after a commit copies an uncorrectable active entry in the same way, and no test damages an entry between the batch's write and that replay.
- ``restore_errors`` aborts a prepared batch in the coordinator build by putting a card number with no card into COORD_MASK, so that the vote times out (or the number counts as a NACK once it lags) and the supervisor sends ABORT for a batch it voted YES on. That number stays in COORD_UNACKED for the rest of the test, and the test's IRQ_STATUS checks leave out bits 4, 5 and 7 to 10 in that build.

Coverage
--------

- The last run of ``.ci/run`` reached 97.0 % of lines (1,084 of 1,117) and 97.7 % of branches (1,876 of 1,920) over the whole RTL (``make ci``, row ``ci_coverage``), and every file met 90 % but two, which ``dv/coverage/waivers.txt`` waives. bf_acl_pkg (9 of 20 lines, 1 of 6 branches) misses points in ``port_label``, the default port modes of the key function and the CRC functions, for reasons not traced. bf_mem_array (2 of 6 lines in that run, 4 of 6 in the run before, a drop that was not traced) misses the simulation check of the write data of every row group, which runs only where a RAM has more than one row group, and none has at the reduced size.
- Every cover bin is hit. ``dv/coverage/bins.py`` found every log of that run complete and all 106 bins hit in the 83 logs of rows that sample the covergroups, where ``reason.2_height``, ``engine.separator.level_1`` and the shape bins of splits and joins at levels 1 and 2 and of root changes at heights 4 and 5 are hit only by the full-size rows ``unit_build_tree_tall`` and ``unit_build_tree_tall_height``, which now run in the simulator.
- The route engine's unit test alone (``unit_build_tree`` under ``dv/coverage/run.sh`` at -O0) reaches 98.5 % of the line points (66 of 67) and 92.9 % of the branch points (78 of 84) of bf_build_tree_split and every point of bf_build_tree_fresh. The point of the split never hit there is the refused root split at height 5, which the reduced size cannot build because levels 1 and 2 hold 8 nodes, and the write state of bf_build_tree_fresh where a set waits because a probe lookup took the port in its modify cycle is reached only by a case that drives a second instance of the record on its own. The case that holds the leaf bank's writes for 3,000 cycles, so that the split and the three-way split wait on a write queue one entry from full (16 wait cycles of each on seed 1) and deliberate test bug 116 is killed, is a testbench condition, and whether bf_mem can hold the engine's writes that long was not checked.
- Under coverage, ``unit_build`` alone reaches 7 of 8 lines and 20 of 22 branches of ``bf_build_host_log``, and none of the three missed points is reachable from ``bf_build``. They are the state machine's default, although its two-bit state names all four encodings, the wait in the next-row state for a log that shows empty while it still counts entries, which only the RAM form of ``bf_fifo`` (above 4,096 bits, the default size only) shows a few cycles after a push while the replay starts only after the batch has drained and been retired, and an issued sync that finds the installer not ready, which the installer, idle through the replay, never gives.

Deliberate test bugs that survive
---------------------------------

Two survivors are neither killed nor proved equivalent (59 and 70), which the requirements allow to be waived, because both change only what the specification leaves free (the installer's victim order and the route engine's cycles a route), so no test on stated behaviour can kill them. Rows 109 to 115 were written by hand for the ACL record copy and the installers' held epoch, which no drawn row reaches, and each was killed on a copy by the test in its row before it was added.

``make mutants`` fails on a row whose line no longer holds its text, or whose operator does not give its new text, and names the row. Rows 5, 8, 9, 11, 13, 15, 22, 26, 31 to 35, 38, 41, 42, 88, 89 and 100 to 103 were moved to the lines their text had moved to, with the same fault, and run again on a table of those rows: 26, 33 and 100 to 103 survive as before and the others are killed. The proofs of mutants 48 and 100 to 103 could not read the RTL after the node bank array was split out until their file lists named the array and its package, and they pass again. The equivalence configs list their files by hand and no CI row runs them.

- mutant ``26``: proved equivalent with SymbiYosys (``mutants/equiv/26.sby``). Its ``guarantee`` task proves of bf_build, with bf_sort, bf_build_replay, bf_build_host and bf_build_acl cut to free outputs, that the discard never falls while the parser is in a record body, and its ``equivalence`` task proves the clean and the changed parser equal in a miter under that assumption, because the drop flag is read only at a record's last word together with the discard. Without the assumption the miter finds a difference at ``batch_closed``.
- mutant ``27``: proved equivalent by eqy (``mutants/equiv/27.eqy``), because the widened part-select is truncated to the root index width.
- mutant ``33``: proved equivalent with a miter in SymbiYosys (``mutants/equiv/33.sby``), because the reply held by the reset value reaches the coordinator only in the first cycle after reset, while it is idle and reads no message. The link, the participant and the time register are cut at their outputs, which both copies share, and every coordinator output is proved equal, because a miter of the whole unit gave no result.
- mutant ``45``: proved equivalent by eqy (``mutants/equiv/45.eqy``), because the extra granule decoder it adds reads past the end of the row and drives nothing.
- mutant ``48``: proved equivalent by eqy (``mutants/equiv/48.eqy``), because the host lookup's widened VRF select is truncated to the VRF index width, as in mutant 27.
- mutant ``58``: proved equivalent with the equivalence commands of Yosys (``mutants/equiv/58.ys``) at small parameters, because the walk flags that the installer loads one cycle early are only read in S_WALK_DECIDE, and the row they come from cannot change in the cycle that leaves S_WALK_READ. The proof shows that the two copies never diverge after three equal cycles and that the first three cycles out of reset are equal, and it passed again after each installer op came to hold its accept epoch. eqy cannot prove it, since each of its partitions takes the row registers as free inputs.
- mutant ``59``: the installer's victim slot advances only after a walk step, not after a placement decision, so the random walk picks other victims, while every check of ``unit_cuckoo`` still passes and the fill case still reaches 80 % with no bound failure. The specification leaves the victim order free, since software sees only whether a route was placed within the search bound (failure reason 7), so no check can fail on it.
- mutant ``70``: the route engine runs an op's own inserts before the first delete of a batch instead of leaving them out, which leaves the trees, results and engine events of ``unit_build_tree`` unchanged and only costs time (108 instead of 94 cycles a route in the rate case, measured before the write queues and the sibling shift took their register stages, within the 146 cycles a route of the requirement's update rate). This rests on reading the RTL and the test's results. The specification bounds the update rate only for a whole batch (1,024 random routes in 150,000 cycles, ``BATCH_CYCLES``), and a tighter bound could only be taken from the design's own figure, so none was added.
- mutant ``71``: proved equivalent in four parts (``mutants/equiv/71.sby`` and ``mutants/equiv/71_key.ys``), because the run-pass flag that comes out of reset set only changes the key given to the path, slot, separator and split until the first batch begin. The ``guarantee`` task proves that no op reaches the route engine before then, ``quiet`` that the clean engine stays idle with every unit idle until then, ``71_key.ys`` that those four units ignore their key while idle (with reset tied inactive, which rests on reading the RTL, where no reset value of the four units depends on the key), and ``equivalence`` that the two engines are equal in a miter with every unit cut to shared outputs. All four passed again on the RTL of the write queues', the split's and the sibling shift's register stages. That proof was made on the RTL before the path cache gained its registered views. A run of ``71_key.ys`` on the current RTL was stopped undecided after 18 minutes at 14.7 GB, so row 71 is not proved on the current RTL.
- mutant ``72``: proved equivalent in two parts with SymbiYosys. ``mutants/equiv/72.sby`` proves the clean and the changed join equal under the assumption that the five span sources from the sibling shift hold from J_SPAN through J_TRIM, and ``mutants/equiv/72_hold.sby`` proves that hold as an assertion of the clean bf_build_tree. The registers of the join proof that equiv_simple leaves start at zero, as in the proof of mutant 58, and both proofs passed again on the RTL of the split's and the sibling shift's register stages.
- mutant ``75``: proved equivalent with abc's cec (``mutants/equiv/75.ys``), because the extra pass of the sibling shift's loop over the receiver's keys writes only key place WIDE_KEYS, past the end of the array, and the source place it computes is assigned again before it is read. The check compares the rotation block of both copies with every register that feeds it as a cut point matched by name, so it holds in every state, and it passed again on the sibling shift with its kept control copies.
- mutant ``95``: proved equivalent by eqy (``mutants/equiv/95.eqy``) at every data width the design uses, because the extra step of the encoder's position function only counts from position 256 on.
- mutant ``97``: proved equivalent by eqy (``mutants/equiv/97.eqy``), because the leaf merge's changed bound on the right node's places can only differ at a place that the unsigned index never takes.
- mutant ``100``: proved equivalent by eqy (``mutants/equiv/100.eqy``), because bf_csr takes the four uncorrectable sources into interrupt 6 itself beside the top's event, so the top's term only repeats them. ``top_ecc`` injects double-bit errors into the next-hop, group, host and ACL tables one at a time and checks interrupt 6 for each, and passes with this row applied.
- mutant ``101``: proved equivalent by eqy (``mutants/equiv/101.eqy``) for the same reason as mutant 100.
- Rows 100 and 101 now sit in bf_top_glue.sv, which ``mutants/joined.txt`` does not name, so ``make mutants`` reports them as not run (its last CI run: 94 killed, 15 listed survivors, 2 not run). Their equivalence configs were run by hand on the moved lines and passed.
- mutant ``102``: proved equivalent by eqy (``mutants/equiv/102.eqy``), because the two added elements of the top's write array between the route engine and bf_build are neither driven nor read.
- mutant ``103``: proved equivalent by eqy (``mutants/equiv/103.eqy``), for the same reason as mutant 102, on the top's write array into bf_mem.

CI and test runner
------------------

- ``.ci/run`` misses the requirements' aim of half an hour. Its last run on this machine, with nothing else running, took 53.4 minutes (3,202 s), against 38.7 minutes on the run before, and why it took longer was not traced. The longest rows were ``card_library_default`` (994 s at 4.8 GB), ``unit_mem`` (866 s), ``ci_lint`` (722 s), ``unit_build_tree_reserve`` (656 s) and ``top_restore_vote_pool`` (547 s at 8.0 GB, because it fills a pool level on a line card of the five-card testbench). The 36 five-card rows take about 7.5 GB each in the simulator, so at most two of them run at once, and they set the run's length more than its cores do.
- The unit testbenches ``tb_build`` and ``tb_cuckoo`` keep loop unrolling off under Verilator, because their inlined tasks unrolled into functions that the compiler could not build within 5 GB.
- The five-card top-level rows peak at 2 GB to 3 GB in some runs and at 6 GB to 8.4 GB in others with the same seed, and the memory is taken by the simulator's code builder, a second thread that builds faster code for the running simulation, not by the testbench. In a run of the whole suite sampled every 5 s, the five-card rows gained 65.9 GB of resident memory in the 645 samples in which that thread ran against 1.2 GB in the 551 in which it was idle (``top_acl_churn`` reached 7.6 GB, against at most 2.6 GB while the thread was idle), and with the thread turned off ``top_duplicate_commit`` held 3.2 GB after 76 s, still in its first batch, which the default run reached in 10 s at 1.7 GB. The cause inside the builder and any simulator setting that bounds it are not found, so ``dv/tests.figures`` keeps the largest peak measured for each row. In single runs of ``top_silent_card_lossy`` on the loaded machine, the peak was 7.8 GB and 7.3 GB with one builder thread, 5.3 GB with two and 6.5 GB with four, too few runs to choose a setting. ``dv/run_tests.sh`` therefore starts a row only when the machine has the row's memory free at that moment as well as within its budget, and ``dv/tests.figures`` keeps the largest peak of each row, so that one five-card row counts as about 8 GB.
- Each simulation takes a second core while its code builder runs, but ``dv/run_tests.sh`` counts one core a row, so the machine is oversubscribed when rows run side by side.
- A row that fails, or stops before its report, leaves no coverage data, and ``make coverage`` then fails.
