Browallia-CP interface specification
====================================

Browallia-CP is the coincidence processor of a 24-module brain PET insert.
Each detector module sends singles and heartbeats over its own AXI4-Stream
link. The block orders the singles of every link in a small sorter, merges the
24 lanes into one stream sorted by time, calibrates energy and time, pairs the
singles in a prompt window and a delayed window, and writes list-mode words and
ToF sinogram increments to external DRAM over one AXI4 master. Software
configures and starts it over APB3.

.. code-block:: text

   24 x AXI4-Stream
      |
   [ingress 6x4] -> [merge tree] -> [calib] -> [coinc] -+-> [lor] -> [hist] -+
      word stage,    23 nodes       SRAM,      prompt    |                     |
      sorters                       re-sort    delayed   +-> [list] ----------+-> [axi] -> AXI4 master
                                               marks, gates
   APB3 <-> [regs]                                   gate_in[3:0] -> [coinc]

This document specifies what is seen at the ports and registers, and the
boundaries between the units. The shared widths and field positions are in
``rtl/bcp_defs.vh``, and the register addresses, fields, reset values and write
ranges are in ``rtl/bcp_regmap.vh``. Every number that a testbench needs is
given here once.

Clock, reset and time
---------------------

The block has one clock (``clk``, 64 MHz, 15.625 ns), which is also the
detectors' coarse timestamp clock. The reset ``rst_n`` is synchronous and
active low. APB runs on ``clk``.

A reset returns every register to its reset value, the run state to IDLE and
every counter and status bit to zero. It abandons outstanding AXI transactions,
because the DRAM controller is reset with the block. The contents of the
calibration SRAM and of the plane table are undefined after a reset and must be
loaded again. While ``rst_n`` is low, every ``s_axis_tready``, every AXI valid
and ready driven by the block and ``s_apb_pready`` are low, so no port
completes a transfer. The first cycle after ``rst_n`` rises is an ordinary
cycle: a link word or an APB access offered in it is taken normally.

A timestamp has 50 bits, a 40-bit coarse count of ``clk`` periods and a 10-bit
fine count, so one LSB is 15.625 ns / 1024 = 15.26 ps. Inside the block a time
is the low 32 bits of the timestamp (coarse bits 21..0 and the fine bits).
Times are compared modulo 2^32: a is earlier than b when (b - a) mod 2^32 lies
in [1, 2^31). The absolute coarse time is rebuilt only where a word carries it
(time marks and gate words).

The coarse timestamp counts this block's own clock, so the block keeps a run
clock R, a time that advances by 1,024 LSB every cycle. At the start of a run,
singles and heartbeats wait on their links until R is set. The first cycle of
the run in which an enabled link (timed out or not) offers a single or a
heartbeat (``s_axis_tvalid`` high) is the seed cycle, and that word (the lowest
such link on a tie) is the run's seed. A dead link therefore never delays the
seed. In the cycle after the seed cycle R equals the seed's time, and the seed
word is the first single or heartbeat of the run that any link takes, with no
other link taking a word in the same cycle. From then on every lane checks its
words against R. Link error words do not wait for R and never seed it.

The range check against R keeps every time that enters the block within 2^24
LSB (256 us) of R. The merge compares times modulo 2^27, which is exact while
the live times in it lie within 2^26 LSB of each other. Entering times can lie
2^25 LSB apart, and lanes that hold the merge until their link timeouts (120 us
at most, so two in succession stay under 2^24 LSB) add less than 2^24, so the
rule holds whenever the link timer is enabled. With LINK_TIMEOUT = 0 a lane
that falls silent without heartbeats stalls the merge, and words that then wait
more than 256 us become range errors.

Ports
-----

Lane i of the link buses occupies bits ``[64*i +: 64]`` of ``s_axis_tdata``,
bits ``[8*i +: 8]`` of ``s_axis_tuser`` and bit i of ``s_axis_tvalid`` and
``s_axis_tready``. Lane i is detector module i.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 64 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axis_tdata``
     - in
     - 24 x 64
     - Link word bits 63..0
   * - ``s_axis_tuser``
     - in
     - 24 x 8
     - Link word bits 71..64
   * - ``s_axis_tvalid``
     - in
     - 24
     - Link word valid
   * - ``s_axis_tready``
     - out
     - 24
     - Link word ready
   * - ``m_axi_awid``
     - out
     - 4
     - 0 for the list writer, 1 for the histogrammer
   * - ``m_axi_awaddr``
     - out
     - 32
     - Byte address, 8-byte aligned
   * - ``m_axi_awlen``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``m_axi_awsize``
     - out
     - 3
     - Always 3 (8 bytes)
   * - ``m_axi_awburst``
     - out
     - 2
     - Always 1 (INCR)
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     -
   * - ``m_axi_wdata``
     - out
     - 64
     -
   * - ``m_axi_wstrb``
     - out
     - 8
     - Always all ones
   * - ``m_axi_wlast``
     - out
     - 1
     -
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     -
   * - ``m_axi_bid``
     - in
     - 4
     -
   * - ``m_axi_bresp``
     - in
     - 2
     -
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     -
   * - ``m_axi_arid``
     - out
     - 4
     - Always 1
   * - ``m_axi_araddr``
     - out
     - 32
     - Byte address, 8-byte aligned
   * - ``m_axi_arlen``
     - out
     - 8
     - Always 0
   * - ``m_axi_arsize``
     - out
     - 3
     - Always 3
   * - ``m_axi_arburst``
     - out
     - 2
     - Always 1
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     -
   * - ``m_axi_rid``
     - in
     - 4
     - Ignored, every read uses ARID 1
   * - ``m_axi_rdata``
     - in
     - 64
     -
   * - ``m_axi_rresp``
     - in
     - 2
     -
   * - ``m_axi_rlast``
     - in
     - 1
     - Ignored, every read is one beat
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     -
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB3
   * - ``s_apb_paddr``
     - in
     - 12
     - Byte address; bits 1..0 are ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     -
   * - ``s_apb_prdata``
     - out
     - 32
     -
   * - ``s_apb_pready``
     - out
     - 1
     - Low only for the wait states of a window read, and in reset
   * - ``s_apb_pslverr``
     - out
     - 1
     - Valid with ``s_apb_pready``
   * - ``gate_in``
     - in
     - 4
     - Asynchronous gate inputs (ECG, respiratory)
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, registered

Link words
----------

Each link transfer carries one 72-bit word {TUSER, TDATA}.

.. list-table::
   :header-rows: 1

   * - Bits
     - Single
     - Heartbeat
   * - 71..70
     - kind 00
     - kind 01
   * - 69..58
     - raw energy
     - zero
   * - 57..50
     - crystal (row x 16 + column, row = axial ring 0..15)
     - zero
   * - 49..10
     - coarse time
     - coarse time
   * - 9..0
     - fine time
     - fine time

A heartbeat with time H promises that no later single on that link is earlier
than H. Kinds 10 and 11 are link errors. A module's singles may be out of order
by at most 256 ns (DISORDER = 16,777 LSB), and a module sends a heartbeat at
least every 16 coarse ticks while it has nothing else to send.

Run control
-----------

The run state is IDLE, RUNNING or DRAINING. Writing RUN = 1 in IDLE starts a
run, and writing RUN = 0 while running starts the drain. The drain ends, and the
state returns to IDLE with DONE set, once the coincidence unit has finished (see
List ring) and every sorter, merge node, buffer, FIFO, read-modify-write slot,
queued write, awaited B response and list burst has finished. DONE is cleared by
the next RUN = 1.

.. list-table::
   :header-rows: 1

   * - State
     - RUN = 1 written
     - RUN = 0 written
   * - IDLE
     - start a run (counters, status masks and STATUS BUS_ERROR cleared, IRQ_STATUS kept, list pointers loaded)
     - no effect
   * - RUNNING
     - no effect
     - start the drain
   * - DRAINING
     - PSLVERR, no effect
     - no effect

An APB write takes effect at the clock edge at which its access phase completes
(``s_apb_psel``, ``s_apb_penable`` and ``s_apb_pready`` high). A link transfer
belongs to a run when it completes at a later edge than the one at which RUN = 1
took effect, up to and including the edge at which RUN = 0 takes effect. Every
other transfer is discarded without being counted. While the block is IDLE or
DRAINING, every link has ``s_axis_tready`` high. While RUNNING, a link whose
MODULE_EN bit is clear also has ``s_axis_tready`` high.

Configuration is static during a run. Every register that shapes the datapath
is writable only in IDLE. A write to it while running or draining gets PSLVERR
and has no effect.

Ingress
-------

The 24 links are served in six groups of four (links 4g to 4g + 3 form group
g). Each lane has its own sorter, bound, link timer and head release, and each
group has one word stage that examines one link's word a cycle. The stage picks
a link in one cycle and checks that link's word in place in the next, with
``s_axis_tready`` still low. The outcome of the checks below is registered,
and in the next cycle ``s_axis_tready`` of that link is high when the word is
stored, dropped or discarded. The word is then taken and its outcome applied.
A word that must wait is not taken. It stays on its link and is checked again
at a later turn of the link, so it holds up only its own link.

``s_axis_tready`` is driven from flops, never depends on the offered word in
its own cycle, and is low while ``rst_n`` is low. While RUNNING, an enabled link takes at most one word
every second cycle, and a group at most one word a cycle. Each word passes
three cycles in the word stage: the pick, the check and the commit. The pick is
a round robin among the links whose word will still be offered in the next
cycle, which leaves out the link being checked, because its outcome is applied
in the next cycle. A link whose word is taken in the current cycle is picked
only when no other link can be picked, so that a word offered right after a
transfer can be checked in the next cycle. A word offered on a link is
examined within five cycles, because the round robin passes every other link
of the group at most once, and it is taken in the next cycle unless it must
wait. A word offered before the seed turn ends can take two cycles more,
because the seed turn checks only the seed's link and a pick that it masks
loses its turn. Before R is valid, the pick takes the lowest enabled link of the
group that offers a single or a heartbeat, which is the seed's link when the
seed comes from the group. The time at which a word is checked is the cycle
before its transfer, and R in the checks below is R in that cycle.

Each lane keeps a bound B, the time below which it will output nothing more. B
starts undefined at the start of a run and never falls. Every single and
heartbeat is first checked against the run clock R. A word with
(t - R + 2^24) mod 2^32 >= 2^25, where t is the word's time, lies 2^24 LSB or
more ahead of R or more than 2^24 LSB behind it and is a range error: a single
is dropped, counted as dropped and sets the drop status bit, and a heartbeat is
discarded. The first word of the run on a lane that passes the range check
seeds B: a heartbeat sets B to its time, and a single sets B to its time minus
DISORDER and is stored. For every later word that passes it:

.. list-table::
   :header-rows: 1

   * - Word
     - Condition
     - Outcome
   * - single
     - (t - B) mod 2^32 in [2^31, 2^32)
     - late: dropped, counted as dropped, drop status bit set
   * - single
     - otherwise
     - stored in the sorter, B rises to t - DISORDER if that is later
   * - heartbeat
     - t later than B
     - B rises to t
   * - heartbeat
     - otherwise
     - discarded
   * - link error
     - any, on an enabled lane
     - discarded, link error status bit set

A word is kept when it is stored or raises B, so a heartbeat at exactly B is
not kept, and a range error is never kept. A lane whose words are all range
errors has no bound, or a bound that stops rising, so it holds the merge until
its link timer closes it. A word that waits on its link is checked again
against R as it stands at its next turn, so the outcome of a word near the
range limit can depend on timing. Every single of a run is counted
once in SINGLES_IN, including dropped ones.

The sorter holds 8 entries in time order, equal times in arrival order. Its
earliest entry e is released to the merge when e is at or below B. A single
that passes the range and late checks and finds the sorter full waits on its
link. If e is still above B, B rises to e, which is released, and the
event is counted as a sorter overflow. The waiting single is then checked
against the new B like any other word, so it can be dropped as late. When e is
already at or below B, no overflow is counted and the single waits until the
merge takes e. Every released single raises B to its time.

The sorter stores an 18-bit time and rebuilds the 32-bit time from B, so every
stored time must lie within 131,071 LSB of B. A word whose time lies more than
131,071 LSB after the earliest stored entry waits on its link, with
``s_axis_tready`` low, until enough entries have left. While it waits, its time
raises B (a single's time minus DISORDER, a heartbeat's time), but never beyond
the earliest stored entry plus 131,071 LSB. B then rises further as entries
leave, so the wait cannot deadlock. The cap holds for every raise of B, so an
entry that is due while the merge stalls is never overtaken by later
heartbeats.

Each lane has a link timer that counts a free-running microsecond tick (64
cycles). It restarts at the start of a run and on every kept word, and holds
while a word checked by the word stage waits on the link. All other ticks
count, whatever the link offers. A tick in a word's pick cycle counts at once,
so a timeout there closes the lane before the word is checked. A tick in a
word's check cycle takes effect in the commit cycle, when the outcome is
applied. It is lost if the word is kept or must wait, and it counts if the
word is discarded. When the timer reaches LINK_TIMEOUT, the lane times out.
Its link timeout status bit and interrupt source are set, and it is closed for
the rest of the run. The timeout falls between LINK_TIMEOUT - 1 and
LINK_TIMEOUT microseconds after the transfer of the last kept word, plus the
time that words waited on the link and one cycle when the last tick fell in a
check cycle. Words that are not kept (range errors, link error words, stale
heartbeats) delay it by no more than that.

Later singles on a timed-out lane are counted in SINGLES_IN and as dropped, and
set its drop status bit, and its link error words still set its link error
status bit. LINK_TIMEOUT = 0 disables the timer. A lane whose MODULE_EN bit is
clear is closed from the start of the run, and its words are discarded without
being counted.

A closed lane takes no more words into its sorter. Its bound then follows its
earliest entry, so the entries leave in order, and it reports closed to the
merge once its sorter is empty, from the cycle after it closed. Lanes close at the start of the drain (the edge
at which RUN = 0 takes effect), at a timeout, or at the start of a run when
disabled. The timer of a closed lane stops, so no lane times out in the drain. A
word whose outcome was registered in the last cycle of RUNNING is taken in the
first cycle of DRAINING and discarded uncounted, like every word offered in the
drain. A lane offers its earliest entry to the merge while that entry is at or
below B, and shows B as its bound otherwise.

The block must lose none of 2 million singles, at a link or inside it, while
the 24 modules send 48 Mcps in all as Poisson traffic with bursts to 4 Mcps a
module and 256 ns disorder, and the memory returns read data 40 cycles after
the request and holds every AXI ready low at random 30 % of the time. A single
is lost at a link when it finds the link's buffer of 16 words full.

A module whose clock trails the others by more than the links' buffering (a
few microseconds) holds the merge behind its bound. The other lanes fill their
sorters, and their later words wait on their links, where singles are lost
outside the block once the link buffers are full. Because the span cap keeps
B within 131,071 LSB of the earliest entry, the earliest entry of a full
sorter is already due, so no forced release takes place and SORTER_OVERFLOWS
does not count these waits. No counter or status bit of the block shows this
case. The block has no lag limit against R, because a downstream stall ages
every waiting word in the same way and would close healthy lanes.

Merge
-----

Every stream in the merge tree, a lane or a node output, carries a head (valid
and record), a bound and a closed flag. A stream's effective bound is its head's
time when it has a head, and its bound otherwise. A stream that has seen no
word has no bound. Closed means that the stream is empty and will deliver
nothing more.

A node releases its left head h when the right side has a head at or after h,
or no head and a bound at or after h, or is closed. It releases its right head
h when the left side has a head after h, or no head and a bound after h, or is
closed. The left subtree holds the lower lane numbers, so the merged stream is
ordered by time, then module number, then arrival order on the link. A node's
output bound is the earlier of the single held in its output register and the
effective bounds of its sides that are not closed. A side that is not closed
and has no bound leaves the node without a bound. A node is closed when both
sides are closed and its output register is empty. The merge waits until every
open lane has a bound. In IDLE every node is emptied and shows no bound and not
closed, so a run that starts in the first cycle of IDLE sees nothing of the
previous drain.

The merged stream never decreases in time. It delivers up to one single a
cycle.

Calibration
-----------

The calibration SRAM holds one entry for each global crystal g = module x 256 +
crystal (6,144 entries). An entry holds a 16-bit unsigned gain (0x4000 = 1.0)
and a 10-bit signed time offset in LSB. The calibrated energy is
min((raw x gain) >> 14, 4095). A single is accepted when E_LO <= energy <= E_HI
and is otherwise counted as energy-rejected. The offset is added to the time.

The offset can put the stream out of order by up to 1,023 LSB, so an 8-entry
re-sort follows with bound (merge bound - 512 LSB). Energy-rejected singles do
not enter the re-sort. The merge bound travels through the lookup and multiply
stages in step with the data. If the re-sort is full and a single waits to enter
it, its earliest entry is forced out even when it is not yet at or below the
bound. A later single that would go before an entry already released is dropped.
A re-sort drop counts in DROPPED only, with no DROP_STATUS bit and no DROP
source. A single is counted as accepted when it leaves the re-sort. Singles of
equal calibrated time leave the re-sort in merge order.

Coincidence
-----------

All coincidence rules use calibrated times t. W is COINC_WIN in LSB and D is
DELAY_OFS x 1,024 LSB. Window edges are inclusive. The rules below are stated on
the calibrated stream, in which each single has a position (stream order).

Repeat hits. A single is a repeat hit when one of the 8 singles before it in
stream order has the same global crystal and lies no more than W before it.
Under every policy a repeat hit neither opens a window nor is a follower, so two
hits in one crystal never pair and never make a window a multiple.

Openers. Under TAKE_ALL_GOODS every single that is not a repeat hit opens a
prompt window and a delayed window (the multiple-window method). Under
KILL_MULTIPLES and MAX_ENERGY windows do not overlap (the single-window method).
A single that is not a repeat hit opens a prompt window when no single has
opened one yet in the run, or when it lies more than W after the last single
that opened one. In the same way it opens a delayed window when it lies more
than W after the last single that opened a delayed window, or none has. A
single that would open a delayed window but finds the delay buffer full (128
openers awaiting their decision) opens none and is counted as a delay-buffer
overflow; it does not count as an opener for the single-window rule.

Windows. The prompt window of opener o covers the times [t_o, t_o + W] and
examines the 8 singles that follow o in stream order. The delayed window of
opener y covers [t_y + D, t_y + D + W] and examines the first 8 singles in
stream order whose time is at or after t_y + D. An examined single inside the
window's time range is a follower unless it is a repeat hit. When a ninth
single (the next one in stream order after the eight examined, a repeat hit
included) also lies inside the time range, the window is truncated: it is
counted as truncated, it is a multiple, and that single and any later ones are
ignored by it. A window with two or more followers is a multiple.

Pairs. A pair of singles is good when their modules differ and their ring
distance ``min(|ma - mb|, 24 - |ma - mb|)`` is at least MIN_MOD_SEP.

.. list-table::
   :header-rows: 1

   * - Policy
     - One follower
     - Multiple
   * - TAKE_ALL_GOODS
     - the pair if good
     - every good pair, in follower order
   * - KILL_MULTIPLES
     - the pair if good
     - nothing
   * - MAX_ENERGY
     - the pair if good
     - the good pair whose follower has the highest calibrated energy, the earliest follower on a tie

A prompt window can be decided once the stream bound is later than t_o + W, and
a delayed window once it is later than t_y + D + W. The outcome does not depend
on when a window is decided.

Rate. The unit holds at most 16 singles that still belong to an undecided
window or to a pair waiting for the output, and takes a new single only while
one of these places is free. Windows are decided as the stream bound allows.
The prompt side considers one single a cycle as the start of its next window.
It passes over a single that opens no prompt window and otherwise decides that
single's window once it can. The delayed side considers two singles a cycle, so
it can pass over one single and decide a window in the same cycle. Under
TAKE_ALL_GOODS, with a single offered in every cycle, times rising by a uniform
random step of 0 to 2,048 LSB, W = 262, D = 64 coarse ticks and the output
never backpressured, the unit takes at least 0.95 singles a cycle at
MIN_MOD_SEP 1 and at MIN_MOD_SEP 6. When a side falls behind, the input is held
and no single is lost.

Tokens. The coincidence output is a stream of list words (see below) ordered by
key. The key of a prompt pair is t_o, of a delayed pair t_y + D, and of a time
mark its time. Equal keys go mark, then delayed, then prompt. Pairs of one
window go in follower order, and windows of equal key in the stream order of
their openers. Every pair carries its crystals in list order (the lower global
crystal first, called A), dt = t_B - t_A with the opener's time taken as t_y + D
for a delayed pair, and both calibrated energies.

Time marks. The coarse time of the run's seed (see Clock, reset and time) is
T0. Marks fall at the coarse times T0 + k x 64,000 (k = 0, 1, ...), every 1 ms,
and carry the 40-bit coarse time, which wraps modulo 2^40 like the detectors'
own. The key of a mark is its time with a zero fine part. A mark is emitted
once the stream bound is later than its key plus W, or earlier while the unit
holds its input with all 16 places in use, and in either case only after every
window with an earlier key. After the merged stream has closed, no mark beyond
the last finite stream bound is emitted. Every mark whose key plus W is earlier
than the time of the last single of the run is therefore emitted. A mark whose
key plus W is at or after that time may or may not be emitted, depending on the
order in which lanes close. Such marks keep key order among the other words,
and once one is left out no later one follows.

Gate words. Each ``gate_in`` input passes a two-flop synchronizer. A change of
an input is sampled at the first rising edge of ``clk`` at which the input has
its new level, setup time met, so an input that changes between edges c and
c + 1 is sampled at edge c + 1. With S the edge at which RUN = 1 takes effect
and E the edge at which RUN = 0 takes effect (see Run control), a change
sampled at edge n gives a gate word exactly when S < n <= E. This is the rule
for link transfers, so a change that happens while the run state is RUNNING is
recorded and no other.

.. list-table::
   :header-rows: 1

   * - Change sampled at edge n
     - Gate word
   * - n <= S (IDLE, up to and including the edge of RUN = 1)
     - no
   * - S + 1 <= n <= E
     - yes
   * - n >= E + 1 (DRAINING, and IDLE after the drain)
     - no

The levels at S are the starting levels of the run and give no word. The
inputs are held at their level from E + 1 to the end of the drain, so a change
in the drain gives no word in that run and is taken as part of the starting
level of the next one. A toggling input therefore never delays DONE, and a
recorded edge always reaches the list of its own run before DONE is set.

A gate word carries the input number, the new level and the 40-bit coarse stream
time of the cycle in which the coincidence unit sees the edge, four cycles after
it is sampled. The coarse stream time is the coarse part of the stream bound,
unwrapped to 40 bits by following the bound from T0 in signed 32-bit steps. It
trails the detectors' clock by the link, sorter and merge latency, normally less
than 64 coarse ticks, and never leads it. A gate word is written ahead of the
next pair or mark that leaves the unit, so it stands among the words decided
around its time, and the testbench checks its position no closer than that. Per
input, gate words keep edge order. Held words of different inputs leave in
round-robin order, so an input that toggles in every cycle cannot keep the
others waiting. An edge seen before the stream has a bound is held, one per
input, and stamped with the first bound. An edge still held when the stream
closes without a bound is stamped T0. A run in which no link delivers a single
or a heartbeat has no seed and writes no gate word. A pulse shorter than two
cycles may be missed, and an edge that comes while the previous edge of that
input is still held is merged into it (the held word takes the new level).

Counters. PROMPTS and DELAYS count pairs emitted by the coincidence unit,
whether or not the list writer keeps them. PROMPT_MULTIPLES and
DELAYED_MULTIPLES count windows that are multiples, truncated ones included.
PROMPT_TRUNCATED and DELAYED_TRUNCATED count truncated windows.
DELAY_OVERFLOWS counts singles that found the delay buffer full. The delay
buffer holds about 49 openers at 48 Mcps with D = 1 us, so a testbench expects
no overflow in normal traffic.

Delayed count. Under TAKE_ALL_GOODS and with singles that carry no time
correlation, the expected DELAYS is 2 tau sum(N_i N_j) / T. Here N_i is the
number of accepted singles of module i, T is the time that the run's singles
span, tau is (W + 1) LSB, and the sum runs over the module pairs i < j whose
ring distance is at least MIN_MOD_SEP. In a run of 2 million such singles DELAYS
must lie within 5 % of it.

List words
----------

Every list word is 64 bits.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits 63..61
     - Fields
   * - prompt event
     - 00x (bit 63 = 0, bit 62 = 0)
     - 61..49 crystal A, 48..36 crystal B, 35..24 dt (12-bit signed, LSB), 23..12 energy A, 11..0 energy B
   * - delayed event
     - 01x (bit 63 = 0, bit 62 = 1)
     - as prompt event
   * - time mark
     - 100
     - 39..0 coarse time
   * - gate
     - 101
     - 42 new level, 41..40 input number, 39..0 coarse time
   * - loss marker
     - 110
     - 31..0 number of words lost

Crystal A and B are global crystal numbers (module x 256 + crystal). Unused
bits are zero. The list carries no multiple flag.

List ring
---------

List words pass through a 64-entry FIFO into a ring in DRAM at LIST_BASE of
LIST_SIZE bytes. The writer keeps an issue pointer, the ring offset at which the
next burst starts. At the start of a run the issue pointer and LIST_HEAD are set
to LIST_TAIL. The FIFO is emptied in IDLE, so no word of one run reaches the
ring of the next.

LIST_HEAD changes only in a run. In IDLE it keeps the value at which the last
run ended (0 after reset), so software can read the last words of a run after
DONE. Writes of LIST_TAIL, LIST_SIZE and LIST_BASE in IDLE leave it unchanged,
even when the new ring no longer contains it, and the next run sets it to
LIST_TAIL. The fill level (LIST_HEAD - LIST_TAIL) mod LIST_SIZE is only
meaningful during a run and after the DONE of a run that used the same ring,
and LIST_LEVEL is only raised while RUNNING or DRAINING (see Interrupts), so no
write in IDLE raises it.

A burst never crosses a 128-byte boundary. Its length is the smaller of the
words waiting and the beats left to the next 128-byte boundary (at most 16). A
burst goes out when it can reach that boundary, or, while draining, once the
coincidence unit has finished. The coincidence unit has finished once it is idle
and every gate change sampled up to the edge E of RUN = 0 (see Gate words) has
left it as a word. The gate word of a change sampled at E has therefore reached
the list writer before the final burst is formed, and the run's last burst is
the only one that can be shorter than both 16 beats and the beats left to its
boundary. A burst is held whole while it would make the issue pointer reach or
pass LIST_TAIL, so equal pointers always mean an empty ring and the ring holds
at most LIST_SIZE - 8 bytes of unread words. The issue pointer advances when the
burst's AW is accepted, so several bursts can be in flight. LIST_HEAD advances
past a burst when its B response returns, in issue order, whether or not the
response is an error.

Software reads the words from LIST_TAIL up to LIST_HEAD and then writes
LIST_TAIL. LIST_TAIL may be written at any time, with a multiple of 8 below
LIST_SIZE; it must only move forward through words that LIST_HEAD has passed.
If the ring is full, the writer waits for software, so DONE can wait on
software.

The writer never stalls the coincidence unit. A word that finds the FIFO full
is dropped and counted in LIST_LOST, and a loss marker becomes pending. A
pending marker is written into the FIFO in the first cycle in which the FIFO has
room and no word arrives, and carries the number of words dropped since the
previous marker. A marker counts as a waiting word once it is in the FIFO.
Until then every arriving word is dropped and counted. The
words that reach the ring are therefore the coincidence tokens in order, with
gaps, and each gap is followed by a marker whose count equals its size. At the
end of a drain a pending marker is written before the final burst. With
LIST_EN = 0 no list word is written or counted.

Sinogram and histogram
----------------------

For each crystal the transaxial index is module x 16 + column (0 to 383) and
the ring is the crystal row. For a pair with transaxial indices a and b:

1. s = a + b, c = s - 384 when s >= 384 and c = s otherwise, and the view is
   c >> 1 (0 to 191).
2. u_a = (2a - c) mod 768. When 0 < u_a < 384 the first crystal in sinogram
   order is a and u = u_a; otherwise the first is b and u = 768 - u_a.
3. The radial position is r = u - 192 + floor(RADIAL_BINS / 2), and the pair is
   kept when 0 <= r < RADIAL_BINS.
4. The ToF coordinate is dt_s = t(second) - t(first) in sinogram order, which is
   the word's dt when the first crystal is crystal A and its negation otherwise.
5. The ring pair is ring(first) x 16 + ring(second) and indexes PLANE_LUT.

.. list-table:: Worked examples (RADIAL_BINS = 256)
   :header-rows: 1

   * - a
     - b
     - s
     - c
     - view
     - first
     - u
     - r
   * - 0
     - 190
     - 190
     - 190
     - 95
     - 190
     - 190
     - 126
   * - 191
     - 383
     - 574
     - 190
     - 95
     - 191
     - 192
     - 128
   * - 0
     - 192
     - 192
     - 192
     - 96
     - 192
     - 192
     - 128
   * - 100
     - 300
     - 400
     - 16
     - 8
     - 100
     - 184
     - 120
   * - 383
     - 1
     - 384
     - 0
     - 0
     - 1
     - 2
     - -62 (not kept)
   * - 10
     - 20
     - 30
     - 30
     - 15
     - 20
     - 10
     - -54 (not kept)

The first two rows are neighbours in one view; both take the crystal on the
same side of the view axis first, so their ToF and segment are not mirrored.

ToF bins. The span of TOF_BINS x TOF_BIN_W is centred on zero: its lower edge is
e0 = -floor(TOF_BINS x TOF_BIN_W / 2), and edge k is e0 + k x TOF_BIN_W. A pair
with e0 <= dt_s < e0 + TOF_BINS x TOF_BIN_W falls in bin
b = number of edges k in 1..TOF_BINS-1 with edge k <= dt_s. For example, with
TOF_BINS = 8 and TOF_BIN_W = 100, dt_s = -400 falls in bin 0, -1 in bin 3, 0 in
bin 4, 399 in bin 7, and 400 is outside the span.

A pair of two crystals in one transaxial column (a = b) has u = 384 or 768
and is never inside the radial range. The word address wraps modulo 2^32.

Planes. A PLANE_LUT entry has a valid bit and an 8-bit plane. A pair whose
entry is not valid or whose plane is not below NUM_PLANES is excluded.

Histogram words. Bins are 16 bits, packed four to a 64-bit word, bin b of a
word in bits 16 x (b mod 4) + 15 .. 16 x (b mod 4). The word address is
HIST_BASE + 8 x ((((set x NUM_PLANES + plane) x 192 + view) x RADIAL_BINS +
r) x ceil(TOF_BINS / 4) + floor(b / 4)). Prompts add one to set 0. With
DELAY_MODE = SUBTRACT delays subtract one from set 0, whose bins are then signed
(-32,768 to 32,767); with DELAY_MODE = SEPARATE delays add one to set 1, whose
bins are unsigned like those of set 0 in that mode. Bins saturate at their
limits, and every increment that does not change a bin because of saturation is
counted in SATURATED. A pair outside the radial range, the ToF span or the
plane table is not histogrammed and is counted once in OUT_OF_RANGE, however
many of the tests it fails. Only event tokens are histogrammed, and only with
HIST_EN = 1, whatever LIST_EN is. With HIST_EN = 0, OUT_OF_RANGE and SATURATED
stay at zero. The final bins equal the
sequential application of the increments in token order with saturation at
every step.

The histogrammer reads a word (ARLEN 0, one ID, so data returns in order),
applies the increments gathered for it and writes it back (AWLEN 0). A word
whose earlier write still awaits its B response is not read again. The
increments for it take the data of the youngest such write, and their own write
follows that one on the same AWID. The memory must therefore commit writes with
one AWID to one address in issue order, as AXI requires of every interconnect
and slave. Software must keep the histogram and the list ring apart; where they
overlap the outcome is undefined. A read error response drops the increments
gathered for that word, counts them in SATURATED and skips its write, so with
read errors the final bins of the words concerned depend on timing. A write
error is counted in BUS_ERRORS. The increments of that write are lost without a
count in SATURATED unless a later write of the same word took its data, so with
write errors too the final bins of the word depend on timing. Delays never
subtract in SEPARATE mode. The histogram must be cleared by software before a
run.

Histogram rate. The histogrammer keeps up to 8 words in read-modify-write and
queues up to 32 increments ahead of them. With 40-cycle reads and 30 % random
backpressure on every AXI ready, it takes Poisson traffic of 8 M increments/s
without holding the coincidence unit. Above its capacity, about 11 M
increments/s when every increment goes to a word of its own, it holds the LOR
unit, and an event token then waits at the coincidence output with every token
behind it. Nothing is lost inside the block, and the wait reaches the links as
``s_axis_tready`` low.

AXI usage
---------

The list writer uses AWID 0 and bursts of 1 to 16 beats; the histogrammer uses
AWID 1 and ARID 1 with single beats. AW requests of the two writers are granted
round-robin per burst. When both request in one cycle, the writer that did not
have the last grant wins, and the list writer wins the first such tie after
reset. Grants enter a two-entry AW register slice, so while AWREADY is low a
second AW can be granted behind the held one, and the order at the port can
reflect requests from before the stall. W data follows AW order. B responses are
routed by BID. Two writes with one AWID to one address must be committed in
issue order. Every beat has WSTRB all ones. An error response (SLVERR or DECERR)
on B or R is counted in BUS_ERRORS, sets the BUS_ERROR status bit and raises the
BUS_ERROR interrupt source. No burst crosses a 4 KB boundary. The block keeps at
most 4 list bursts, 8 histogram writes and 8 histogram reads in flight.

Registers
---------

Registers are 32 bits wide. In registers made of bit fields (RUN, CONFIG,
IRQ_STATUS, IRQ_EN, MODULE_EN) reserved bits read as zero and are ignored on
write. A register that holds one value is range-checked on the whole word. A
LIST_BASE or LIST_SIZE write that would put the ring end beyond 2^32 gets
PSLVERR. An access to an unmapped address, a write to a read-only register, a
write of an out-of-range value and a write of an idle-only register while the
block is running or draining get PSLVERR and have no effect. Apart from the
table windows (see Windows below), a read returns the register as it stands in
the setup cycle of the access.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields and range
   * - 0x000
     - ID
     - RO
     - 0x42435001
     - identification
   * - 0x004
     - RUN
     - RW
     - 0
     - bit 0 RUN, reads 1 only while RUNNING
   * - 0x008
     - CONFIG
     - RW idle
     - 0x1
     - bit 0 LIST_EN, bit 1 HIST_EN, bit 2 DELAY_MODE (0 SUBTRACT, 1 SEPARATE)
   * - 0x00C
     - STATUS
     - RO
     - 0
     - bits 1..0 STATE (0 IDLE, 1 RUNNING, 2 DRAINING), bit 2 DONE, bit 3 BUS_ERROR
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 DONE, bit 1 LIST_LEVEL, bit 2 LIST_LOSS, bit 3 LINK, bit 4 DROP, bit 5 BUS_ERROR
   * - 0x014
     - IRQ_EN
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x018
     - MODULE_EN
     - RW idle
     - 0xFFFFFF
     - bit i enables module i
   * - 0x01C
     - LINK_TIMEOUT
     - RW idle
     - 100
     - microseconds, 0 to 120, 0 disables
   * - 0x020
     - COINC_WIN
     - RW idle
     - 262
     - W in LSB, 1 to 1,048
   * - 0x024
     - DELAY_OFS
     - RW idle
     - 64
     - coarse ticks, 2 to 128
   * - 0x028
     - POLICY
     - RW idle
     - 0
     - 0 TAKE_ALL_GOODS, 1 KILL_MULTIPLES, 2 MAX_ENERGY
   * - 0x02C
     - MIN_MOD_SEP
     - RW idle
     - 6
     - 0 to 12
   * - 0x030
     - E_LO
     - RW idle
     - 0
     - 0 to 4,095
   * - 0x034
     - E_HI
     - RW idle
     - 4095
     - 0 to 4,095
   * - 0x038
     - CAL_ADDR
     - RW idle
     - 0
     - 0 to 6,143, advances by one after every CAL_DATA access and wraps to 0
   * - 0x03C
     - CAL_DATA
     - RW idle
     - undefined
     - bits 15..0 gain, bits 25..16 offset (signed); a read has wait states
   * - 0x040
     - HIST_BASE
     - RW idle
     - 0
     - byte address, multiple of 8
   * - 0x044
     - RADIAL_BINS
     - RW idle
     - 256
     - 1 to 384
   * - 0x048
     - TOF_BINS
     - RW idle
     - 8
     - 1 to 16
   * - 0x04C
     - TOF_BIN_W
     - RW idle
     - 100
     - LSB, 1 to 4,095
   * - 0x050
     - NUM_PLANES
     - RW idle
     - 1
     - 1 to 256
   * - 0x054
     - LUT_ADDR
     - RW idle
     - 0
     - 0 to 255, advances by one after every LUT_DATA access and wraps to 0
   * - 0x058
     - LUT_DATA
     - RW idle
     - undefined
     - bits 7..0 plane, bit 8 valid; a read has wait states
   * - 0x060
     - LIST_BASE
     - RW idle
     - 0
     - byte address, multiple of 128
   * - 0x064
     - LIST_SIZE
     - RW idle
     - 4096
     - bytes, multiple of 128, at least 256, above LIST_TAIL
   * - 0x068
     - LIST_TAIL
     - RW
     - 0
     - ring offset, multiple of 8, below LIST_SIZE
   * - 0x06C
     - LIST_HEAD
     - RO
     - 0
     - ring offset of the next word to be completed, kept in IDLE
   * - 0x070
     - LIST_IRQ_LEVEL
     - RW
     - 0
     - bytes of unread words at which LIST_LEVEL is raised, any value, 0 disables
   * - 0x080
     - TIMEOUT_STATUS
     - RO
     - 0
     - bit i set when lane i timed out in this run
   * - 0x084
     - LINK_ERROR_STATUS
     - RO
     - 0
     - bit i set when lane i received a link error word in this run
   * - 0x088
     - DROP_STATUS
     - RO
     - 0
     - bit i set when lane i dropped a word in this run
   * - 0x100
     - SINGLES_IN
     - RO
     - 0
     - counter
   * - 0x104
     - ACCEPTED
     - RO
     - 0
     - counter
   * - 0x108
     - REJECTED
     - RO
     - 0
     - counter
   * - 0x10C
     - DROPPED
     - RO
     - 0
     - counter
   * - 0x110
     - SORTER_OVERFLOWS
     - RO
     - 0
     - counter
   * - 0x114
     - PROMPTS
     - RO
     - 0
     - counter
   * - 0x118
     - DELAYS
     - RO
     - 0
     - counter
   * - 0x11C
     - PROMPT_MULTIPLES
     - RO
     - 0
     - counter
   * - 0x120
     - DELAYED_MULTIPLES
     - RO
     - 0
     - counter
   * - 0x124
     - PROMPT_TRUNCATED
     - RO
     - 0
     - counter
   * - 0x128
     - DELAYED_TRUNCATED
     - RO
     - 0
     - counter
   * - 0x12C
     - DELAY_OVERFLOWS
     - RO
     - 0
     - counter
   * - 0x130
     - OUT_OF_RANGE
     - RO
     - 0
     - counter
   * - 0x134
     - SATURATED
     - RO
     - 0
     - counter
   * - 0x138
     - LIST_LOST
     - RO
     - 0
     - counter
   * - 0x13C
     - BUS_ERRORS
     - RO
     - 0
     - counter

The counters are 32 bits, wrap, clear at the start of a run and can be read at
any time. Each counts one per event. An event reaches its counter a few cycles
after it happens, and every event of a run has been counted when DONE is set.
After a drain, SINGLES_IN = ACCEPTED + REJECTED + DROPPED.

Interrupts. IRQ_STATUS bits are sticky and are cleared by writing one. DONE is
set when a drain ends. LIST_LEVEL is set in every cycle from the second cycle of
a run to the last cycle of its drain in which (LIST_HEAD - LIST_TAIL) mod
LIST_SIZE is at or above a non-zero LIST_IRQ_LEVEL, and never in IDLE. The first
cycle of a run is left out because LIST_HEAD takes LIST_TAIL at its end.
LIST_LOSS is set when a list word is dropped. LINK is set when a lane times out
or receives a link error word. DROP is set when a lane drops a word. BUS_ERROR
is set on an AXI error response. ``irq`` is the OR of IRQ_STATUS AND IRQ_EN,
registered, so it follows the bits by one cycle. The status masks and the
STATUS BUS_ERROR bit clear at the start of a run.

Windows. CAL_DATA and LUT_DATA reach the calibration SRAM and the plane table
at CAL_ADDR and LUT_ADDR. A read holds ``s_apb_pready`` low for 3 cycles, and a
write completes without wait states while the table write finishes behind it.
The unused upper bits of CAL_DATA and LUT_DATA are ignored on write and read as
zero, and the offset read from CAL_DATA is not sign-extended. CAL_ADDR and
LUT_ADDR can be read at any time. A window access outside IDLE gets PSLVERR and
leaves the address unchanged.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - An IRQ_STATUS source sets a bit in the cycle software clears it
     - the bit stays set
   * - A LIST_TAIL write in the cycle the writer checks room for a burst
     - the check uses the old value, and the new value applies from the next cycle
   * - Two lanes offer singles of equal time to one node
     - the lower lane goes first
   * - A list burst and a histogram write request AW in one cycle
     - the writer that did not have the last grant goes first, the list writer after reset
   * - A histogram write and a list burst to one address
     - undefined; software keeps the regions apart
   * - An increment for a word whose write awaits its B response
     - no read is issued; the increment takes the data of the youngest such write, and its write follows that one
   * - A B response for a write in the cycle an increment takes that write's data
     - the increment takes the data, and the B response is handled as usual
   * - An APB read and a counter event in its setup or access cycle
     - the read returns the value before the event
   * - RUN = 0 takes effect in the cycle after a word's outcome was registered
     - the word is taken in the first cycle of DRAINING and discarded uncounted
   * - RUN = 0 takes effect while a word waits on the link with ``s_axis_tready`` low
     - the word is taken in the next cycle and discarded uncounted
   * - Two links of a group offer words in one cycle
     - the group takes them in round-robin order, one a cycle

Unit boundaries
---------------

The units connect in ``bcp_top``. A single record is 57 bits: time (56..25),
module (24..20), crystal (19..12) and energy (11..0), so bits 24..12 are the
global crystal. Inside the merge a single record is 52 bits, with the low 27
time bits in bits 51..25 and the other fields as above, and bounds are 27 bits.
Every stream between ingress, merge and coincidence carries ``valid``,
``single``, ``ready``, ``bound``, ``bound_valid`` and ``closed``. The run state
is shared as a 2-bit code (0 IDLE, 1 RUNNING, 2 DRAINING). Every lane and the
merge, calibration, coincidence, LOR, histogram and list units each take their
own registered copy from the register block, and every copy changes at the same
clock edge as the state itself. Event
outputs are one-cycle pulses that the register block counts. Handshake outputs
are gated with ``rst_n`` once, in ``bcp_top``.

``bcp_top`` holds the run's seed and the run clock. In the seed cycle it takes
the time of the lowest enabled link that offers a single or a heartbeat, read
from ``s_axis_tdata`` and ``s_axis_tuser`` while the word waits, and from the
next cycle it drives ``run_clock[31:0]`` with ``run_clock_valid`` high to every
group and to the merge, and ``seed_valid`` (a one-cycle pulse) and
``seed_coarse[39:0]`` to the coincidence unit. ``seed_coarse`` is valid only
in the cycle of the ``seed_valid`` pulse. In that cycle the groups also get
``seed_turn`` with a one-hot ``seed_link`` of the seed's link, and only the
seed's link is examined. ``run_clock_valid`` falls in the second cycle of IDLE
and stays low until the cycle after the next seed cycle.
``bcp_top`` also synchronizes ``gate_in`` and registers the synchronized
levels once more, at every edge except those from E + 3 to X + 2, where X is
the edge at which the drain ends. This register is clocked by ``clk`` and
drives the coincidence unit's ``gate_in``. The coincidence unit passes the
levels through a two-flop synchronizer of its own and records a change seen in
the cycle that starts at edge m when S + 5 <= m and its run state is not IDLE.
Together these give the rule of Gate words at the block's pins.

A change sampled at the pins at edge n is in the register of ``bcp_top`` from
edge n + 2 and leaves the unit's synchronizer at edge n + 4. A change that the
unit records counts as pending from that edge, so its registered ``idle`` is low from edge n + 5 until the change has left the unit as
a gate word, or has been dropped in a run without a seed. In the drain
``bcp_top`` counts the coincidence unit as finished (``coinc_finished``) only
from the cycle that starts at edge E + 5, and from then on while ``idle`` is
high. The list flush and the drain end both use ``coinc_finished``, so neither
can act on an ``idle`` that does not yet show a change sampled at E.

``bcp_ingress`` (parameter ``GROUP_ID``) is one group of four links: ``clk``,
``rst_n``, ``s_axis_tdata[255:0]``, ``s_axis_tuser[31:0]``,
``s_axis_tvalid[3:0]``, ``s_axis_tready[3:0]``, ``run_state[7:0]`` (one copy
for each link), ``module_en[3:0]``, ``link_timeout[6:0]``, ``us_tick``,
``run_clock[31:0]``, ``run_clock_valid``, ``seed_turn``, ``seed_link[3:0]``,
and per link ``m_valid``, ``m_single[51:0]``, ``m_ready``, ``m_bound[26:0]``,
``m_bound_valid`` and ``m_closed`` (four of each, link 4 x ``GROUP_ID`` + i at
index i), the group's event pulses ``single_in``, ``drop``, ``overflow`` and
``link_error`` with ``event_link[1:0]``, the link they belong to, and the
per-link pulses ``timeout[3:0]``. In IDLE a lane reports no head, no bound and
not closed. Each link's part is ``bcp_ingress_link``.

``bcp_merge_node`` (parameters ``TIME_W``, ``SINGLE_W`` and
``SIDES_ARE_NODES``): ``clk``, ``rst_n``, ``s_left_valid``,
``s_left_single[51:0]``, ``s_left_ready``, ``s_left_bound[26:0]``,
``s_left_bound_valid``, ``s_left_closed``, the same for ``s_right_*``, and
``m_valid``, ``m_single``, ``m_ready``, ``m_bound``, ``m_bound_valid``,
``m_closed``. The output single, bound, bound valid and closed flag are
registered. A node that holds a single shows that single's time as its bound,
so a node whose sides are nodes (``SIDES_ARE_NODES`` = 1, every node above the
leaves) takes each side's bound as its effective bound.

``bcp_merge``: ``clk``, ``rst_n``, ``run_state[1:0]``, ``run_clock[31:0]``,
``run_clock_valid``, ``s_valid[23:0]``, ``s_single[24*52-1:0]``,
``s_ready[23:0]``, ``s_bound[24*27-1:0]``, ``s_bound_valid[23:0]``,
``s_closed[23:0]`` (lane i at slice i), and ``m_valid``, ``m_single[56:0]``,
``m_ready``, ``m_bound[31:0]``, ``m_bound_valid`` and ``m_closed``, with the
32-bit times rebuilt after the root.

``bcp_latch_rf`` (parameters ``DEPTH``, ``WIDTH`` and ``USE_LATCHES``, which
selects the latch rows of the synthesis build): ``clk``, ``wr_en``,
``wr_addr``, ``wr_data[WIDTH-1:0]``, ``rd_en``, ``rd_addr``,
``rd_data[WIDTH-1:0]`` and ``rows[DEPTH*WIDTH-1:0]`` (row i at slice i). It is
the register file for arrays written once and read many times. A write
requested in cycle N is stored in cycle N+1. A row must not be read, through
``rd_data`` or ``rows``, in cycle N+1; from cycle N+2 it holds the new data
until its next write. The contents are undefined after reset.

``bcp_ram_1p`` (parameters ``DEPTH``, ``WIDTH`` and ``USE_MACRO``): ``clk``,
``en``, ``we``, ``addr``, ``wdata[WIDTH-1:0]`` and ``rdata[WIDTH-1:0]``. A
write (``en`` and ``we`` high) in cycle N is stored at the end of cycle N. A
read (``en`` high, ``we`` low) in cycle N puts its data on ``rdata`` from cycle
N+2, and ``rdata`` holds it until the data of the next read arrives. The
contents are undefined after reset. ``USE_MACRO`` selects the SRAM macros of
the synthesis build. A 6,144 x 32 array is then the 2048x64 and 1024x64 macros
with two entries a word, an array of at most 256 x 64 is one 256x64 macro, and
any other size stops elaboration.

``bcp_ram_2p`` (parameters ``DEPTH``, ``WIDTH`` and ``USE_MACRO``): ``clk``,
``wr_en``, ``wr_addr``, ``wr_data[WIDTH-1:0]``, ``rd_en``, ``rd_addr`` and
``rd_data[WIDTH-1:0]``. Writes and reads have the timing of ``bcp_ram_1p``. A
read of the address that is written in the same cycle returns undefined data,
so callers must avoid it. With ``USE_MACRO`` set, a depth of 64 maps to 2P
64x32 macros and a depth of 128 to 2P 256x32 macros, one macro for every 32
bits of width up to 64, and any other size stops elaboration.

``bcp_fifo`` (parameters ``DEPTH``, a power of two, and ``WIDTH``): ``clk``,
``rst_n``, ``clear``, ``s_valid``, ``s_ready``, ``s_data[WIDTH-1:0]``,
``m_valid``, ``m_ready``, ``m_data[WIDTH-1:0]`` and ``count``. ``s_ready`` is
low while the FIFO holds ``DEPTH`` words, even in a cycle in which a word
leaves. ``m_data`` is the oldest word while ``m_valid`` is high. ``clear``
empties the FIFO at the next edge, and a word offered in that cycle is lost.

``bcp_skid`` (parameter ``WIDTH``): ``clk``, ``rst_n``, ``s_valid``,
``s_ready``, ``s_data[WIDTH-1:0]``, ``m_valid``, ``m_ready`` and
``m_data[WIDTH-1:0]``. It is a register slice with one spare entry.
``s_ready``, ``m_valid`` and ``m_data`` come from flops. A word taken in
cycle N is offered from cycle N+1 at the earliest, and one word a cycle passes
while ``m_ready`` stays high.

``bcp_sync2`` (parameter ``WIDTH``): ``clk``, ``rst_n``, ``async_in`` and
``sync_out``, two flops in series that reset to zero. A change of
``async_in`` reaches ``sync_out`` at the second or third clock edge after it.

``bcp_clock_gate``: ``clk``, ``enable``, ``test_enable`` and ``gated_clk``.
``gated_clk`` follows ``clk`` in every cycle whose rising edge sees ``enable``
or ``test_enable`` high and stays low in every other cycle. The enable is held
in a latch that is transparent while ``clk`` is low. The synthesis build
(``BCP_USE_MACROS`` defined) instantiates ``sg13g2_lgcp_1``, and simulation
uses a model with the same behaviour.

``bcp_coinc``: ``clk``, ``rst_n``, ``run_state[1:0]``, ``coinc_win[10:0]``,
``delay_ofs[7:0]``, ``policy[1:0]``, ``min_mod_sep[3:0]``, the ``s_*`` stream,
``seed_valid``, ``seed_coarse[39:0]``, ``gate_in[3:0]``, ``m_valid``,
``m_token[63:0]`` (a list word), ``m_ready``, the pulses ``prompt_pair``,
``delayed_pair``, ``prompt_multiple``, ``delayed_multiple``,
``prompt_truncated``, ``delayed_truncated``, ``delay_overflow``, and ``idle``
(nothing held, the input closed, nothing offered). ``seed_valid`` pulses once a
run, in the cycle after the seed cycle, with the seed's coarse time on
``seed_coarse``.

``bcp_list``: ``clk``, ``rst_n``, ``run_state[1:0]``, ``list_en``,
``list_base[31:0]``, ``list_size[31:0]``, ``list_tail[31:0]``, ``s_valid``,
``s_word[63:0]`` (never stalled), ``flush`` (draining and the coincidence unit
finished), ``list_head[31:0]``, ``lost``, ``idle``, and an AXI write master
``m_axi_awvalid``, ``m_axi_awready``, ``m_axi_awaddr[31:0]``,
``m_axi_awlen[7:0]``, ``m_axi_wvalid``, ``m_axi_wready``,
``m_axi_wdata[63:0]``, ``m_axi_wlast``, ``m_axi_bvalid``, ``m_axi_bready``,
``m_axi_bresp[1:0]``.

``bcp_axi``: ``clk``, ``rst_n``, the list write slave ``s_list_awvalid``,
``s_list_awready``, ``s_list_awaddr[31:0]``, ``s_list_awlen[7:0]``,
``s_list_wvalid``, ``s_list_wready``, ``s_list_wdata[63:0]``,
``s_list_wlast``, ``s_list_bvalid``, ``s_list_bready``, ``s_list_bresp[1:0]``;
the histogram write slave ``s_hist_awvalid``, ``s_hist_awready``,
``s_hist_awaddr[31:0]``, ``s_hist_wvalid``, ``s_hist_wready``,
``s_hist_wdata[63:0]``, ``s_hist_bvalid``, ``s_hist_bready``,
``s_hist_bresp[1:0]``; the histogram read slave ``s_hist_arvalid``,
``s_hist_arready``, ``s_hist_araddr[31:0]``, ``s_hist_rvalid``,
``s_hist_rready``, ``s_hist_rdata[63:0]``, ``s_hist_rresp[1:0]``; the
``m_axi_*`` master of ``bcp_top``; the pulses ``bus_error_write`` and
``bus_error_read``; and ``idle`` (no AW request held and every granted write
has passed all its W beats).

``bcp_regs``: ``clk``, ``rst_n``, the ``s_apb_*`` slave, ``run_state[1:0]``,
``lane_run_state[47:0]`` (lane i at bits 2i+1..2i), ``unit_run_state[11:0]``
(merge, calibration, coincidence, LOR binning, histogrammer and list writer, in
that order from bit 0, two bits each), all registered copies of the run state,
``us_tick``, every configuration field by its register name in lower case
(``list_en``, ``hist_en``, ``delay_mode``, ``module_en[23:0]``,
``link_timeout[6:0]``, ``coinc_win[10:0]``, ``delay_ofs[7:0]``,
``policy[1:0]``, ``min_mod_sep[3:0]``, ``e_lo[11:0]``, ``e_hi[11:0]``,
``hist_base[31:0]``, ``radial_bins[8:0]``, ``tof_bins[4:0]``,
``tof_bin_w[11:0]``, ``num_planes[8:0]``, ``list_base[31:0]``,
``list_size[31:0]``, ``list_tail[31:0]``, ``list_irq_level[31:0]``), the
inputs ``list_head[31:0]``, the per-group pulse vectors ``single_in[5:0]``,
``drop[5:0]``, ``overflow[5:0]``, ``link_error[5:0]`` with
``event_link[11:0]``, the per-lane pulses ``timeout[23:0]``,
the pulses ``accepted``, ``rejected``, ``resort_drop``, ``prompt_pair``,
``delayed_pair``, ``prompt_multiple``, ``delayed_multiple``,
``prompt_truncated``, ``delayed_truncated``, ``delay_overflow``,
``out_of_range``, ``saturated[7:0]`` (a count), ``list_lost``,
``bus_error_write``, ``bus_error_read``, the idle inputs ``merge_closed``,
``coinc_idle`` (driven by ``coinc_finished``), ``list_idle``, ``hist_idle``,
``axi_idle``, the table ports ``cal_*`` and ``lut_*`` of ``bcp_calib`` and
``bcp_lor``, and ``irq``.

``bcp_calib``: ``clk``, ``rst_n``, ``run_state[1:0]``, ``e_lo[11:0]``,
``e_hi[11:0]``, the ``s_*`` stream from the merge, the ``m_*`` stream to the
coincidence unit, the table port ``cal_request``, ``cal_write``,
``cal_addr[12:0]``, ``cal_wdata[25:0]``, ``cal_done``, ``cal_rdata[25:0]``,
and the pulses ``accepted``, ``rejected`` and ``resort_drop``. The output
single, valid, bound and bound valid are registered, so a single released by
the re-sort is offered in the next cycle. The register block holds
``cal_request`` high until ``cal_done`` pulses, for a read or a write, and only
in IDLE. Bits 15..0 of the table data are the gain and bits 25..16 the offset.

``bcp_lor``: ``clk``, ``rst_n``, ``run_state[1:0]``, ``hist_base[31:0]``,
``radial_bins[8:0]``, ``tof_bins[4:0]``, ``tof_bin_w[11:0]``,
``num_planes[8:0]``, ``delay_mode``, ``s_valid``, ``s_token[63:0]`` (event
words only), ``s_ready``, the increment stream ``m_valid``,
``m_address[31:0]`` (byte address of the 64-bit word), ``m_lane[1:0]``,
``m_negative``, ``m_ready``, the pulse ``out_of_range``, the table port
``lut_request``, ``lut_write``, ``lut_addr[7:0]``, ``lut_wdata[8:0]``,
``lut_done``, ``lut_rdata[8:0]`` (bit 8 valid, bits 7..0 plane), and
``idle``. The ToF edges are built in the first cycles of a run, and
``s_ready`` stays low until they are.

``bcp_hist`` (parameters ``SLOTS``, ``WRITES`` and ``FIFO_DEPTH``, 8, 8 and
32 by default): ``clk``, ``rst_n``, ``run_state[1:0]``, ``delay_mode``, the
increment stream ``s_valid``, ``s_address[31:0]``, ``s_lane[1:0]``,
``s_negative``, ``s_ready``, the AXI side ``m_axi_arvalid``,
``m_axi_arready``, ``m_axi_araddr[31:0]``, ``m_axi_rvalid``,
``m_axi_rready``, ``m_axi_rdata[63:0]``, ``m_axi_rresp[1:0]``,
``m_axi_awvalid``, ``m_axi_awready``, ``m_axi_awaddr[31:0]``,
``m_axi_wvalid``, ``m_axi_wready``, ``m_axi_wdata[63:0]``, ``m_axi_bvalid``,
``m_axi_bready``, ``m_axi_bresp[1:0]`` (connected to the histogram slaves of
``bcp_axi``), ``saturated[7:0]`` (increments lost this cycle, to saturation or
a read error), and ``idle``. Bins are signed when ``delay_mode`` is SUBTRACT
and unsigned otherwise.
