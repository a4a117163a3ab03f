Design review
=============

The architecture was reviewed before design by reviewers who had not written
it. They worked concrete cases through it and reported only faults they could
show with a failing case. A second reading of the plan added DR-16 to DR-20,
the area and timing closure added DR-21 to DR-26, and the third area round,
which moved the ingress to groups of four links, added DR-28 to DR-32. DR-27 and
DR-33 are faults found in the RTL after the closure. The word stage's pick a
cycle ahead of its check, made for timing, was reviewed in the same way and
added DR-34 to DR-37. DR-38 to DR-41 are faults found later in the RTL and the
constraints, where a flag or an exception stood for more than it covered.
DR-42 and DR-43 are paths of the ingress lane that its routed layout failed.
Each row gives the failing case, its severity, the fix taken into the
specification and the test or run that covers it. Tests named without a bench
are top-level tests of ``dv/tests/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - The re-sort used the merge bound minus 512 while a single released by
       the same heartbeat was still in the calibration pipeline, so that single
       fell below a bound already used and was dropped or misordered.
     - high
     - The merge bound travels through the calibration stages with the data,
       and 512 LSB is taken off only at the re-sort.
     - ``calib_resort_batch``
   * - DR-2
     - Two list bursts in flight both took their address from LIST_HEAD, which
       moves only on B, so the second overwrote the first.
     - high
     - Bursts are addressed from an issue pointer that advances at AW.
       LIST_HEAD advances on B, in order.
     - ``axi_backpressure``
   * - DR-3
     - A short drain burst left the pointer off a 128-byte boundary, and a
       burst of the next run crossed a 4 KB boundary and wrote past the ring.
     - high
     - A burst never crosses a 128-byte boundary, so any multiple of 8 is a
       safe LIST_TAIL.
     - ``ring_wrap``
   * - DR-4
     - Lower-crystal-first order put neighbouring LORs of one view into
       mirrored ToF bins and segments.
     - high
     - LOR binning orders the pair by the side of the view axis and takes the
       dt sign and ring pair from that order. The list word keeps lower-first.
     - ``lor_index_wrap``, ``hist_model`` (the worked examples),
       ``hist_out_of_range``
   * - DR-5
     - A triple within one window gave extra pairs under KILL_MULTIPLES and
       two LORs under MAX_ENERGY, and two hits in one crystal gave two counts
       in one bin.
     - high
     - KILL_MULTIPLES and MAX_ENERGY use non-overlapping windows, and a repeat
       hit in one crystal never opens or follows.
     - ``policy_triple``, ``same_crystal``, ``same_crystal_policies``,
       ``policy_truncation``
   * - DR-6
     - RUN = 0 closed lanes that still held entries above B, so a node released
       a later single from a closed side first, or the sorters never flushed.
     - high
     - Closed means empty. After closing, a lane's bound follows its earliest
       entry.
     - ``drain_burst``, ``link_timeout_entries``
   * - DR-7
     - A module's clock jumped 1 ms forward, every word was a range error but
       still restarted the link timer, so the lane never timed out and froze
       the merge.
     - high
     - Only a kept word restarts the timer, and the timer holds while a word
       waits.
     - ``clock_jump_forward``, ``clock_jump_back``
   * - DR-8
     - RUN shared a register with the datapath fields, so RUN = 0 during a run
       was refused or cleared the enables, and RUN = 1 while draining was
       undefined.
     - high
     - RUN has its own register, modes are idle-only and RUN = 1 while draining
       gets PSLVERR.
     - ``run_control``
   * - DR-9
     - Every single opens a prompt and a delayed window, so 48 Mcps needs 1.5
       decisions a cycle and one decision a cycle saturates at 32 Mcps.
     - high
     - The prompt side examines one window start a cycle and decides up to
       one window. The delayed side examines two, the single at its pointer
       and the one after it, so it can pass over a single before the next key
       and decide in the same cycle, and it retires the next opener with the
       decided one when that opener's window is empty. The delay buffer
       reads two openers a cycle from two banks into a six-entry prefetch
       ring. Only windows with pairs use output cycles. The unit takes at least
       0.95 singles a cycle under TAKE_ALL_GOODS.
     - Coincidence ``rate_take_all`` and ``rate_take_all_fan`` (0.95 a cycle),
       ``throughput``, and ``stress48``, whose 64 Mcps burst is printed as a
       figure.
   * - DR-10
     - At 48 Mcps with a 4 ns window and fan 6, randoms and delays alone offer
       8 to 10 M increments/s, more than 8 read-modify-writes serve.
     - high
     - The stress scenario is a plausible mix offering at least 8 M/s, and
       above capacity the histogram path backpressures losslessly.
     - ``stress48``, histogrammer ``throughput``, ``hist_same_word``
   * - DR-11
     - KILL_MULTIPLES and MAX_ENERGY miss the delayed-count target, and tau was
       undefined for integer LSB times.
     - high
     - The target is checked under TAKE_ALL_GOODS with tau = (W + 1) LSB over
       fan-allowed module pairs.
     - ``stress48`` (uncorrelated run).
   * - DR-12
     - Recounted at the library's flop area, the plan came to about 2.2 mm2.
     - high
     - 18-bit sorter time, latch register files for small arrays, the delay
       buffer and list FIFO as SRAM macros, and early synthesis.
     - ``make synth``. The area is still above the target; see the README.
   * - DR-13
     - At 4 Mcps a forced sorter release happens about 2.6 times a lane-run and
       can make a later legal single late.
     - medium
     - DISORDER is exactly 256 ns, forced releases are counted and the residual
       risk is listed.
     - ``stress48``
   * - DR-14
     - A single dropped by the re-sort after the energy test was counted as
       accepted and as dropped.
     - medium
     - Accepted is counted at the re-sort output.
     - ``calibration``, ``calib_window_edges``. The conservation check runs in
       every top-level test.
   * - DR-15
     - Words lost to a full list FIFO at the end of a drain left no loss
       marker, because no later word followed.
     - medium
     - A pending loss marker is written before the final burst.
     - ``ring_full_drain``
   * - DR-16
     - During a merge stall of more than 2 us, a waiting heartbeat raised B so
       far that a stored 18-bit time was rebuilt 262,144 LSB too late, was no
       longer offered, and the lane hung.
     - high
     - A waiting word raises B no further than the earliest stored entry plus
       131,071 LSB.
     - ``merge_stall_2us``, ``merge_stall_two_entries``
   * - DR-17
     - A ring filled exactly looked empty, so the writer either overwrote
       unread words or stopped while software saw nothing to read.
     - high
     - A burst that would make the issue pointer equal LIST_TAIL is held, so
       equal pointers always mean empty. LIST_SIZE is at least 256 bytes.
     - ``ring_exactly_full``
   * - DR-18
     - A closed lane kept its last bound in its node's minimum, so a silent
       neighbour's heartbeats could not move the merge and the other lanes
       overflowed their link buffers.
     - high
     - A closed side is left out of a node's output bound.
     - ``closed_lane_silent_neighbour``, ``silence_100us``
   * - DR-19
     - With LINK_TIMEOUT at 1,000 us, one dead module held the merge so long
       that every healthy lane's next word was a range error, and all lanes
       timed out.
     - high
     - LINK_TIMEOUT is limited to 120 us, so two timeouts in succession stay
       inside the 256 us range check.
     - ``link_timeout_limit``, ``dead_link``
   * - DR-20
     - Under the single-window policies a gap of more than 32 ms between
       openers wrapped the modulo compare against the last opener's time, and
       half of a low-rate source's pairs vanished without a count.
     - high
     - Each last-opener time has a valid bit, cleared once the stream bound
       passes that time plus W.
     - ``opener_gap_40ms``, coincidence ``gap_40ms``
   * - DR-21
     - With the recent-singles buffer stored once, an opener decided two pairs
       in one cycle. Had its slot been freed at the decision, the single written
       into it in the next cycle would have been emitted as the opener's second
       partner. A delayed opener removed at its decision had the same hazard.
     - high
     - A slot is freed only when no window pointer and no pending result names
       it, and a delayed opener's fields are copied into its result at the
       decision.
     - ``followers_backpressure``
   * - DR-22
     - An increment forwarded from a write still awaiting B and wrote its own
       result behind it. A memory that committed the second write before the
       first kept the older value and lost a count, and a third increment
       forwarding from the older entry wrote the same value again.
     - high
     - Writes with one AWID to one address are committed in issue order, in
       the specification and in the DRAM model. An increment forwards from the
       youngest entry for its word, and an entry keeps its data until a
       forward that matched it has taken it, even when its B arrives in that
       cycle.
     - ``hist_hot_word``, ``hist_write_pending``, histogram bench
       ``hot_word`` and ``forward_at_response``, ``make formal`` (tracker)
   * - DR-23
     - While the merge stalled on a silent lane, heartbeats raised a lane bound
       146,456 LSB above a stored single. Its 18-bit time was then rebuilt
       262,144 LSB late, and it left 4 us late and out of order.
     - high
     - The rewritten lane keeps the span rule. B never rises more than 131,071
       LSB above the earliest stored entry, and a word that would raise it
       further waits on the link.
     - ``merge_stall_2us``, ``merge_stall_two_entries``, ``merge_stall_10us``
   * - DR-24
     - Recounted unit by unit, the first closure limits did not hold. The latch
       plane table saves about 0.09 mm2 at most, forwarding adds write-table
       data to the histogrammer, some cuts had no mechanism, and the limits
       summed to 1.91 mm2, not 1.90.
     - high
     - Each unit has a limit with a mechanism: ingress 30,000 um2 a lane, merge
       0.24 mm2, calibration 0.11, coincidence 0.29, LOR binning 0.18,
       histogrammer 0.18, list writer 0.05, AXI 0.04, registers 0.10 and top
       glue 0.02, 1.93 mm2 in all.
     - ``make synth``, which prints each unit against its limit
   * - DR-25
     - A module whose counter ran 40 ms ahead seeded its own lane and passed
       its own range check. Modulo 2^32 it looked 25.5 ms behind, so the merge
       released it first and held the other 23 lanes for 25 ms, losing about
       1.2 M singles.
     - high
     - Every single and heartbeat is checked against the run clock, which is
       seeded from the first word of the run and advances 1,024 LSB a cycle.
       Such a module's words are range errors, counted as dropped and flagged.
     - ``far_modules``, ``run_clock_seed``
   * - DR-26
     - With 26-bit merge times, a single entering 2^24 LSB ahead of the run
       clock and another entering 2^24 LSB behind it differ by 2^25 LSB, which
       is ambiguous modulo 2^26. Lanes that hold the merge until they time out
       stretch the spread further.
     - high
     - The merge compares 27-bit times.
     - ``make formal`` (merge ordering), ``run_clock_spread``
   * - DR-27
     - A gate edge seen about four cycles before the end of the drain left
       its word in the list FIFO after DONE, and the word was written into the
       ring of the next run.
     - high
     - A gate edge counts as pending from the cycle in which it is seen, and
       the list FIFO is emptied in IDLE.
     - ``gate_drain_sweep``
   * - DR-28
     - While the merge stalled on a dead link, a lane held a due entry and
       heartbeats kept raising its bound. Once the bound lay 2.15 us above the
       entry, its 18-bit time was rebuilt 4 us late.
     - high
     - Every raise of B, by a heartbeat, a single or a forced release, stops
       at the earliest stored entry plus 131,071 LSB, and the group's word
       stage keeps that cap. A word that would raise B further waits on its
       link.
     - ``merge_stall_due_entry``, ``merge_stall_2us``, ``merge_stall_two_entries``,
       ``merge_stall_10us``, ``group_span_hold``
   * - DR-29
     - Moving only the word checks of each lane into a shared stage left about
       42,500 um2 a link, so 24 links could not fit 0.72 mm2.
     - high
     - The group's word stage reads the picked link's word in place, with no
       input register per link, runs the insertion compares against that
       link's keys, and shares one write-data register among the four sorters.
       The limit is 0.74 mm2 for 24 links. With the coincidence unit at 0.28
       mm2 and the top glue at 0.03 mm2, the limits total 1.95 mm2.
     - ``make synth``, ``make synth-unit UNIT=bcp_ingress``
   * - DR-30
     - With the seed taken from the lowest enabled link, a dead link 0 left the
       run without a run clock, and every other link waited and overflowed.
     - high
     - The seed is the first word that is not a link error on any enabled link
       after RUN = 1, the lowest link winning a tie.
     - ``seed_dead_link0``
   * - DR-31
     - A module whose clock trails the others by 10 us stays inside the range
       check. The merge holds every other lane behind it, their links fill,
       and more than half of their singles are lost at the link buffers.
     - medium
     - The specification states the case. The fix planned here, that the
       healthy lanes count sorter overflows, does not hold: the span cap keeps
       the earliest entry of every full sorter due, so no release is forced
       and nothing inside the block shows the fault. No lag limit was added,
       because a downstream stall ages every waiting word alike and would
       close healthy lanes. A visible sign of the case is open.
     - ``module_lagging_10us``, a listed known issue
   * - DR-32
     - A TREADY driven straight from a flop of the word stage would take a
       word in a reset cycle, and the word would be lost uncounted.
     - low
     - Every handshake output of the top, the group TREADY included, is gated
       with rst_n.
     - ``group_reset_words``, ``reset_all_ports``
   * - DR-33
     - The link timer held in every cycle in which the word stage picked or
       committed a word of the link. A link that offered a word that was
       never kept (a range error, a link error word or a stale heartbeat) on
       every second cycle held its timer for good, so its lane never timed
       out and held the merge while the fault lasted.
     - high
     - The timer holds only while a checked word waits on the link. A tick in
       the pick cycle of a word is applied in its commit cycle, where it is
       lost if the word is kept or waits and counts if it is discarded.
     - ``faulty_link_timeout``, ``link_timeout_timing``, ``ingress_timeout``
       (common bench)
   * - DR-34
     - The word stage now picks a link a cycle before it checks the word, but
       the timer rule still named the pick cycle as the one whose tick is
       deferred. With LINK_TIMEOUT = 2 and a tick in the pick cycle of a
       single that would be kept, the rule read as losing the tick, while
       the lane times out and the single is dropped.
     - medium
     - The rule names the pick, check and commit cycles. A tick in the pick
       cycle counts at once, and a tick in the check cycle takes effect at
       the commit. The RTL already behaved so.
     - none
   * - DR-35
     - The seed turn checks only the seed's link, and a pick that it masks
       loses its turn. Links 4 to 7 offering in the seed cycle of a seed from
       group 0 see link 4 checked five cycles after the seed cycle, and a
       word offered a cycle earlier waited seven cycles, beyond the five of
       the rate rule. The checker restarts its count at the seed turn.
     - low
     - The specification allows two cycles more around the seed turn. Keeping
       a masked pick as the next pick would remove the exception.
     - none
   * - DR-36
     - Links 4 and 5 offer continuously. Read literally, the rule "picked only
       when no other link offers" gives no pick in the cycle in which link 4
       is taken and link 5 is checked, so two words in three cycles.
     - low
     - The rule reads "only when no other link can be picked", as the RTL
       does, because the link being checked cannot be picked.
     - none
   * - DR-37
     - With MODULE_EN[4] clear, link 4 offering and link 5 offering the
       seed, the seed pick rule named link 4.
     - low
     - The rule names the lowest enabled link offering a single or a
       heartbeat, as the RTL does.
     - none
   * - DR-38
     - A ``gate_in`` change sampled at the edge of RUN = 0 (E) is seen by the
       coincidence unit in the cycle that starts at E + 4, and the unit's
       registered idle falls only at E + 5. The list flush and the drain end
       took that idle from E + 4. With the unit already finished, as after
       every lane has timed out, the list writer issued its waiting words in
       a short burst at E + 3 and the gate word in a one-beat burst of its
       own at E + 11.
     - medium
     - The list flush and the drain end take the coincidence unit's idle
       only from the cycle that starts at E + 5, the first in which it shows
       an edge seen at E + 4.
     - ``gate_flush_final_burst``, ``gate_flush_sweep``
   * - DR-39
     - The constraints false-pathed every port named ``gate_in``. In a run
       of the coincidence unit alone that included the unit's own
       ``gate_in``, which a flop of ``bcp_top`` drives, so the path into the
       unit's synchronizer had no setup or hold check, and the four-cycle
       latency that the gate rule and the drain hold count on was not
       guaranteed.
     - low
     - The coincidence unit's ``gate_in`` is a register input of that unit.
       Only the block's ``gate_in`` pins are false-pathed, in
       ``syn/constraint.sdc`` and ``syn/unit_timing.tcl``.
     - ``make synth-unit UNIT=bcp_coinc``, ``make pnr UNIT=coinc``
   * - DR-40
     - The merge nodes are not cleared in IDLE, so the root still reports
       closed up to the cycle that starts at X + 3, X being the edge at which
       a drain ends. With RUN = 1 written in the first cycle of IDLE
       (S = X + 1), the calibration unit takes that flag as the new run's in
       cycles X + 1 to X + 3 and passes it on as ``m_closed`` at X + 6 to
       X + 8. The coincidence unit then shows its stream closed from X + 10
       to X + 12 and idle from X + 11 to X + 13. With the links silent until
       after X + 12, a ``gate_in`` change sampled at S + 1 to S + 6 is held
       untimed and dropped as in a run without a seed, and the run, seeded
       later, has no word for it. With MODULE_EN = 1, link 0 offering its
       seed single at S and RUN = 0 taking effect at X + 4, the single is in
       the calibration pipeline while the merge is closed and the
       coincidence unit shows idle, so the drain ends at X + 14 with DONE
       set, the single is cleared in IDLE, and SINGLES_IN = 1 while the sum
       of ACCEPTED, REJECTED and DROPPED is 0.
     - medium
     - Every merge node clears its valid, bound valid and closed flags while
       the merge's run state copy is IDLE, so from the first cycle of a run
       the root shows no head, no bound and not closed until the lanes
       speak. The merge4 proof drives the clear as the run state would.
     - ``run_restart_after_done``, ``make formal`` (merge4)
   * - DR-41
     - For the whole block the constraints false-path ``rst_n``, which the
       specification makes synchronous, because its net is unbuffered before
       placement and each unit layout times it. No layout holds the top's
       own logic, so the paths from ``rst_n`` into the top's flops (the gate
       synchronizer, ``gate_held_reg``, ``gate_drain_reg``,
       ``seed_valid_reg``, ``run_clock_valid_reg``) and through the AND gates
       that hold every handshake output low in reset are timed in no run. A
       late reset at ``s_axis_tready`` or ``s_apb_pready`` passes
       ``make synth``.
     - low
     - ``rst_n`` is timed in every design, and the block's ``gate_in`` pins
       are the only false paths. The flat netlist meets the reset paths
       before placement, the closest being ``rst_n`` to ``s_apb_pslverr``.
     - ``make synth``
   * - DR-42
     - A lane's merge output was rebuilt from the rank-0 read of its latch
       rows. A row is open while the group's write data settles, so timing
       runs from ``bound_base_reg`` through the open latch, the rank-0 read,
       the 18-bit compare with B and the rebuild of the upper time bits to
       ``m_single`` and ``m_valid``, which the lane_head budget cannot hold
       once the clock tree is built. That row is not yet valid, so the path
       carries no data that the merge takes, but no constraint may say so.
     - high
     - The lane reads the earliest key for the next cycle into a register,
       with a new head's key taken from the write entry while its row
       settles, and the time, the due compare and ``m_single`` start from
       it. The data fields are still read from the rows, within the budget.
     - ``make pnr UNIT=ingress``, every top test
   * - DR-43
     - A lane's ``m_closed`` was decoded from its run state input, its
       MODULE_EN bit and the timeout flag in the same cycle. Hold repair
       pads the run state input for the lane's flops, and the padding lies
       on the path to ``m_closed`` as well, which then failed its budget.
     - medium
     - The closed state is registered and ANDed with empty and the run
       state, so a lane reports closed a cycle after it closes, never in
       IDLE and never while it holds an entry.
     - ``make pnr UNIT=ingress``, the ingress checker's ``closed_empty``
       and ``idle_quiet``
