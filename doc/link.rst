Link endpoint
=============

``lny_link`` is one mesh port of a router, both directions. Its TX half
numbers every word that carries a flit or a credit, protects each word
with a CRC and keeps it in a 32-entry replay buffer until the far end
acknowledges it. Its RX half reads the inbound words out of the
``lny_meso`` clock crossing, checks them, acknowledges them and hands
the flits to the router through a latency pad. The pad is set by
training so that every hop through the link takes exactly L cycles,
which is what the scheduled traffic class and the time base rely on.

Tiles share one frequency but not one phase. Each direction forwards
its clock with the data, and the receiver writes the crossing FIFO on
that clock and reads it on its own. The PHY reports the phase of the
forwarded clock against the local clock, and we use that code to place
the read point, to measure the link and to detect drift.

Ports
-----

All signals are synchronous to ``clk_i`` except ``rx_wires_i``, which
is synchronous to ``rx_clk_i``. Types come from ``lny_pkg``. The module
has the parameters ``PORT`` (``port_e``, the mesh port it serves) and
the type parameters ``reg_req_t`` and ``reg_rsp_t``.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - type
     - meaning
   * - ``clk_i``
     - in
     - ``logic``
     - core clock
   * - ``rst_ni``
     - in
     - ``logic``
     - active-low asynchronous reset, released synchronously to
       ``clk_i``
   * - ``present_i``
     - in
     - ``logic``
     - the port has a neighbour. Static after reset. An absent port
       stays down, drives zero on its wires and raises no events.
   * - ``tx_wires_o``
     - out
     - ``link_wires_t``
     - outbound wires, straight from the TX register
   * - ``tx_clk_o``
     - out
     - ``logic``
     - forwarded clock, equal to ``clk_i``
   * - ``rx_wires_i``
     - in
     - ``link_wires_t``
     - inbound wires, launched by the neighbour on the rising edge of
       ``rx_clk_i``
   * - ``rx_clk_i``
     - in
     - ``logic``
     - forwarded clock of the inbound direction
   * - ``phase_i``
     - in
     - ``logic [5:0]``
     - PHY phase code, synchronous to ``clk_i``. It is
       floor(64 x d / T), where d is the time from a rising edge of
       ``clk_i`` to the next rising edge of ``rx_clk_i`` and T is the
       clock period.
   * - ``tx_valid_i``, ``tx_flit_i``
     - in
     - ``logic``, ``flit_t``
     - a flit at the router output boundary
   * - ``tx_ready_o``
     - out
     - ``logic``
     - registered. A flit may be presented in any cycle in which it
       is high and in the first two cycles in which it is low.
   * - ``tx_sent_o``, ``tx_sent_vc_o``
     - out
     - ``logic``, ``vc_t``
     - registered. High in the cycle in which the word of a flit is on
       the wires for the first time, with the flit's VC. Replays and
       discarded flits do not raise it. For the flit counters.
   * - ``credit_i``
     - in
     - ``credit_t``
     - one slot freed in this port's input buffer, to be returned
       upstream
   * - ``credit_o``
     - out
     - ``credit_t``
     - one credit for this output: received from downstream, or
       returned for a flit discarded while the link is down
   * - ``rx_valid_o``, ``rx_flit_o``
     - out
     - ``logic``, ``flit_t``
     - a flit at the router input boundary, L cycles after it crossed
       the upstream output boundary
   * - ``rx_early_valid_o``, ``rx_early_flit_o``
     - out
     - ``logic``, ``flit_t``
     - the values that ``rx_valid_o`` and ``rx_flit_o`` take in the
       next cycle. When the pad is at 0 cycles in this cycle or the next,
       the early flit is the word being read from the crossing and the
       early valid is high in every cycle in which RX takes words (and
       for a poisoned tail). It then also announces idle and control
       words (VC 7) and words that fail their CRC or sequence check,
       after which ``rx_valid_o`` stays low. At every other pad length
       both are exact.
   * - ``occupancy_i``
     - in
     - ``vc_occupancy_t``
     - per-VC occupancy of this port's input buffer. A slot whose
       credit is on ``credit_i`` in a cycle is no longer counted in
       that cycle.
   * - ``reload_o``, ``reload_occupancy_o``
     - out
     - ``logic``, ``vc_occupancy_t``
     - one-cycle pulse with the downstream occupancy after a link-down
       and retrain. The allocator loads its credit counters for this
       output from it, replacing any other change in that cycle.
   * - ``link_up_o``
     - out
     - ``logic``
     - the link carries traffic. It stays high through a drift or
       requested retrain.
   * - ``masked_o``
     - out
     - ``logic``
     - STATUS.mask. The router treats the port as dead while it is high.
   * - ``sync_tx_valid_i``, ``sync_tx_msg_i``
     - in
     - ``logic``, ``sync_msg_t``
     - a sync message to send
   * - ``sync_tx_ready_o``
     - out
     - ``logic``
     - registered. A sync taken in a cycle leaves on the same edge as
       a flit presented in that cycle would.
   * - ``sync_rx_valid_o``, ``sync_rx_msg_o``
     - out
     - ``logic``, ``sync_msg_t``
     - a received sync, at the timing of ``rx_valid_o``
   * - ``pad_adjust_i``
     - in
     - ``logic [1:0]``
     - one-cycle request to lengthen (``01``) or shorten (``10``) the
       pad by one cycle
   * - ``clock_offset_o``
     - out
     - ``logic signed [15:0]``
     - this tile's clock against the neighbour's, in 1/256 cycle,
       from -128 to 127. Positive means the local rising edge comes
       later.
   * - ``round_trip_o``
     - out
     - ``logic [7:0]``
     - measured unpadded round trip R in cycles
   * - ``pad_step_o``
     - out
     - ``pad_step_t``
     - the length of the pad that delivered the word now on the router
       side, minus the length that the last training set. A sync on
       ``sync_rx_valid_o`` arrived with exactly this many cycles more
       than the trained path.
   * - ``latency_o``
     - out
     - ``logic [4:0]``
     - the latency L that the last training used. LATENCY takes effect
       only at a training, so it can differ from this value.
   * - ``trained_o``
     - out
     - ``logic``
     - one-cycle pulse when the link resumes after a keep retrain, or
       comes up after a full training (with ``reload_o``)
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus. The link decodes word addresses
       ``RegLinkBase + 64 * PORT`` to ``+ 63`` and answers one cycle
       after ``valid``.
   * - ``event_o``
     - out
     - ``log_event_t``
     - link-down, retrain, training-failure, rewind and CRC events

Latency
-------

A flit is presented at a clock edge when its valid signal is high in
the cycle that ends with that edge. The link latency L (register
LATENCY, 4 to 16) is defined as follows.

   A flit presented on ``tx_valid_i`` at the sender's rising edge at
   time t, and sent without a stall, is presented on ``rx_valid_o`` at
   the first rising edge of the receiver's ``clk_i`` at or after
   t + L x T.

For example, with L = 4, T = 2.604 ns and a receiver clock 0.7 ns
behind the sender's, a flit presented at t = 100 ns appears at the
receiver edge at 111.116 ns (100 + 4 x 2.604 = 110.416, and the next
receiver edge is at 110.416 + 0.7). With the two clocks in phase, the
flit appears at exactly t + 4T.

Training places the pad from quantized phase codes, so when a receiver
edge falls within 2/64 of a cycle of t + L x T, either that edge or the
next one is correct. The rule holds from the end of training until the
next retrain. Drift of the clock phase after training moves the edges
against each other but never changes the number of cycles, and each
``pad_adjust_i`` step adds or removes one cycle. Sync words follow the
same rule. A flit that waited in the link (a stall, a replay, a sync
taking its slot) arrives later and is marked late if it is scheduled.

Path budget
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - stage
     - clock
     - work
   * - TX register
     - sender, rising edge at t
     - word select, CRC, spare-wire remap
   * - crossing write
     - falling edge of ``rx_clk_i``, at t + f + T/2
     - FIFO entry written (f is the wire flight)
   * - crossing read
     - receiver, rising edge r
     - FIFO read, un-remap, CRC syndrome, sequence check and training
       vote, registered without the CRC verdict
   * - CRC verdict
     - receiver, after edge r
     - syndrome tested for zero and applied to the registered ack,
       credit, reload, training and pad results, and the training
       message's polarity and wire compare
   * - pad
     - receiver, P stages
     - delay line, 0 to 14 stages
   * - router input boundary
     - receiver, edge r + (P + 1) x T
     - router samples ``rx_valid_o``

The read edge r is the first receiver edge whose distance D from the
FIFO write lies in [72, 135] sixty-fourths of a cycle by the phase code
(see :ref:`read-point`). The unpadded one-way path is therefore
r - t = f + T/2 + D, which is between 1.61 and 2.61 cycles plus the
flight. Counted in edges, this is the three-cycle unpadded path of the
budget: TX register, crossing write and crossing read, with the router
sampling one cycle after the read edge.

The CRC verdict takes no edge of its own. Only the 16-bit syndrome
crosses the read edge with the CRC in its path, and the zero test and the
gates behind it run in the cycle after, beside the logic that already used
the registered results there (the TX word for the ack, ``credit_o``, the
training unit and the pad's first stage). The registered results are
therefore seen in the same cycles as when the verdict was taken before the
edge. This keeps the crossing path down to the FIFO read, the un-remap and
the CRC tree (see `Timing notes`_).

Training sets

   P = L - 1 - floor((r - t) / T)

which is L - 3 or L - 2 for any phase when f is below 0.39 cycle
(1.0 ns). Training keeps P at 1 or more and fails with reason "no room
for L" when P would be below 1 or above 14. With a flight below 0.39
cycle, L = 4 to 16 is therefore reachable at every phase. The two
clocks' counters only ever need the pad one cycle shorter than this
rule gives (see :ref:`pad-change`), and the pad can reach 0 for that.

Link word
---------

A link word is ``link_word_t``: the flit data (256 bits, 128 in the
small build) with 32 sideband bits above it.

.. list-table::
   :header-rows: 1

   * - bits of the sideband
     - field
     - meaning
   * - 31:16
     - ``crc``
     - CRC-16 of the word with this field removed
   * - 15:10
     - ``seq``
     - sequence number of a sequenced word, 0 otherwise
   * - 9:7
     - ``vc``
     - VC of the flit, 7 when there is none
   * - 6
     - ``head``
     - flit head bit
   * - 5
     - ``tail``
     - flit tail bit. For the scheduled VC it marks a late flit.
   * - 4:2
     - ``credit``
     - VC of one credit for the reverse direction, 7 for none
   * - 1
     - ``ack``
     - positional acknowledgment for the reverse direction
   * - 0
     - ``ctrl``
     - the data field holds a control message (idle, sync or reload)

There are four kinds of word on a running link.

.. list-table::
   :header-rows: 1

   * - word
     - ``ctrl``
     - content
     - sequenced
   * - flit or credit
     - 0
     - a flit (``vc`` below 7), a credit (``credit`` below 7), or both
     - yes
   * - idle
     - 1
     - ``data`` is zero, so its message kind is ``CTRL_IDLE``
     - no
   * - sync
     - 1
     - ``sync_msg_t`` in the low data bits, kind ``CTRL_SYNC``
     - no
   * - reload
     - 1
     - ``reload_msg_t`` in the low data bits, kind ``CTRL_RELOAD``
     - yes, always sequence number 0

In an idle or sync word ``seq`` is 0 and ``vc``, ``credit`` are 7. The
reload word also has ``vc`` and ``credit`` at 7, and it is the only
sequenced word that carries neither a flit nor a credit, which is how a
replay recognizes it. ``head`` and ``tail`` are 0 in every control
word.
Control messages put their ``kind`` field in data bits 3:0 and the
rest above it, zero-filled. The CRC is CRC-16/CCITT (polynomial 0x1021,
initial value 0xFFFF, no final XOR, no reflection) over the vector
{``seq``, ``vc``, ``head``, ``tail``, ``credit``, ``ack``, ``ctrl``,
``data``}, that is sideband bits 15:0 above the data, taken from the
most significant bit down. This is what ``lny_crc16`` computes with a
width of 272 (144 in the small build).

Wires and remap
~~~~~~~~~~~~~~~

The wires form groups. Data group g (0 to 3, small build 0 to 1)
carries data bits 64g to 64g + 63 on wires 66g to 66g + 65. The last
group carries the 32 sideband bits on wires 264 to 297 (small build 132
to 165). Each group has its width n (64 or 32) plus two spare wires,
which are the two highest wires of the group.

Within a group, logical bit i goes to the i-th working wire, counting
from the bottom of the group. With no bad wire, bit i is on wire i of
the group and the spares carry 0. With bad wires at positions b0 < b1,
bit i goes to position i when i < b0, to i + 1 when b0 <= i < b1 - 1,
and to i + 2 otherwise. A bad wire and an unused spare are driven with
0. For example, with one bad wire at position 10 of group 1, data bits
64 to 73 are on wires 66 to 75, data bits 74 to 127 on wires 77 to 130,
wire 76 carries 0 and wire 131 (the upper spare) carries 0.

Each receiver finds the bad wires of its own inbound direction and
tells the sender during training. Up to two bad wires per group are
repaired, and a group with more fails training.

The map changes only at a training. A wire that fails on a running link
corrupts only the words whose bit on it differs from the stuck level,
so the words that pass keep the link up and every corrupted word is
replayed. With CRC_LIMIT set, a window of CRC_WINDOW cycles that holds
CRC_LIMIT errors starts a keep retrain (see `Training`_), and software
can start one by writing 0x3 to CONTROL. Either way the retrain maps
the wire onto a spare without losing a flit or a credit. With CRC_LIMIT
at its reset value of 0, only the link-down rules end the errors (see
`Link-down`_).

Normal operation
----------------

TX
~~

In every cycle the TX register launches one word. It picks, in this
order:

#. a sync word, when a sync was taken in this cycle;
#. an idle word, during the eight cycles after a sync word;
#. a replayed word, during a replay;
#. a new flit, from the input queue or straight from ``tx_flit_i``,
   together with one queued credit if there is one;
#. a credit-only word, when credits are queued;
#. an idle word.

New flits and credits (4 and 5) only leave while the link is up. The
reload word takes their place once after a link-down (see
`Credit reload`_). A sequenced word is only launched when fewer than 32 words
are unacknowledged. It takes the next sequence number (6 bits,
wrapping) and is written into the replay buffer at that number modulo
32. The buffer holds the data, ``vc``, ``head``, ``tail`` and
``credit`` fields, and ``ack`` and ``crc`` are recomputed at every
launch. A flit presented while an earlier word is chosen is queued in
a four-entry input queue (``tx_ready_o`` falls when it holds two or
more). A scheduled-VC flit that was queued or replayed goes out with
``tail`` set, to mark it late.

Packets are tracked on the best-effort VCs only. On the scheduled VC
every flit is a packet of its own, and ``tail`` is its late mark.

Credits from ``credit_i`` ride on the next sequenced word. A credit
that cannot go in its own cycle is kept as a per-VC count, and the
counts are served round robin, one credit per word. A credit is thus
delivered exactly once, because the word that carries it is replayed
until it is accepted.

RX
~~

The crossing read cycle un-remaps the word, computes its CRC syndrome
and compares its sequence number with the expected one, and the CRC
verdict is applied just after the read edge (see `Path budget`_). The
expected number used in a read cycle is the registered one plus the word
of the previous read if that word passed. The result is one of:

.. list-table::
   :header-rows: 1

   * - word
     - action
     - ack
   * - CRC fails
     - dropped, counted as a CRC error
     - 0
   * - sequenced, ``seq`` equal to the expected number
     - accepted. The flit enters the pad, the credit goes to
       ``credit_o`` in the next cycle, a reload is taken by the reload
       step, the expected number advances.
     - 1
   * - sequenced, ``seq`` among the 32 numbers below the expected one
     - duplicate, dropped
     - 1
   * - sequenced, any other ``seq``
     - ahead, dropped
     - 0
   * - idle or sync
     - sync enters the pad
     - 0

RX checks sequenced words from the end of training on, that is while
the link settles, reloads and is up. In the other states (off, failed,
training) it takes no word and sends no ack. Credits bypass the pad. A received credit appears on ``credit_o`` one
cycle after the crossing read, which is three cycles after it left the
sender in the nominal case (four at some phases and flights).

Acknowledgment and replay
~~~~~~~~~~~~~~~~~~~~~~~~~

The ack decision for a word read at edge r is placed in the word that
the local TX launches at r + T. Training measures the round trip R
from a word's launch to the crossing read of the reverse word that
carries its ack, so the ack for a word launched at edge s is read at
edge s + R x T. R is 5 or 6 cycles for a flight below half a cycle and
must not exceed 28.

At every read edge TX looks at the slot it launched R cycles earlier.
If that slot was sequenced:

* an ack bit of 1 in a reverse word with a good CRC acknowledges it;
* an ack bit of 0, or a reverse word that fails its CRC, rewinds TX to
  that word;
* a valid training message means the neighbour has started a keep
  retrain, and the slot is dropped without a rewind. Our own keep
  retrain follows within five cycles (see `Training`_) and replays the
  word.

A rewind empties the slot record, so the acks of every word launched
before the rewind are ignored. TX then replays from the oldest
unacknowledged word up to the newest one, one per cycle. The first
replayed word leaves two cycles after the rewind, while the replay
buffer is read, and the word between is idle. Words acked
before the rewind are never resent, and new flits wait until the replay
has caught up.

A rewind is "without progress" if no word was acknowledged since the
previous rewind. When the number of rewinds without progress exceeds
RETRY_LIMIT (default 8), the link goes down.

Sync words
~~~~~~~~~~

A sync taken on ``sync_tx_valid_i`` and ``sync_tx_ready_o`` is launched
at the edge that ends that cycle, ahead of any flit, and is followed by
eight idle words. It is not sequenced, so a sync whose CRC fails is
lost. ``sync_tx_ready_o`` is low while the link is not up and during
the eight idle words. The receiver presents it on ``sync_rx_valid_o``
with latency exactly L.

Training
--------

Training runs after reset (when ``present_i`` and CONTROL.enable are
set, and once the write side of the crossing has left reset), after a
link-down, on drift, on a write of 1 to CONTROL.retrain and when the
CRC error limit is reached. Software writes 0x3 (enable kept, retrain),
because a write of 0x2 would clear the enable and take the link down.
A training started by drift, by CONTROL.retrain or by the CRC error
limit keeps the replay buffers, sequence numbers and
credit counters (a "keep" retrain), while the other two start from empty
(a "full" retrain). A keep retrain becomes a full one when the neighbour
has lost its state.

A wire that sticks on a running link is not remapped until the next
training, and until then it shows only as CRC errors and replays, which
cut the rate. The link counts CRC errors over windows of CRC_WINDOW
cycles while it is up and not training, and when a window reaches
CRC_LIMIT errors it starts a keep retrain in the next cycle, which
finds the wire and moves it to a spare without losing a word. Every
window counts, whether or not a word in it passed. Idle words carry
zero data, so a data wire stuck at 1 fails every one of them, and on a
quiet link almost no word passes. Waiting for one would let the
64-in-a-row rule take the link down first, and every packet open on it
would end with a poisoned tail.

A direction that has died starts the keep retrain as well. No valid
training message reaches its receiver, so the retrain stalls in PATTERN
and takes the link down after 1,024 cycles (see `Link-down`_), about a
thousand cycles later than the 64-in-a-row rule would. CRC_LIMIT resets
to 0, which turns the limit off, because with a limit set a link whose
wires fail while some words still pass can keep retraining instead of
going down after RETRY_LIMIT rewinds (link test ``link_down`` with
``+mode=retry``). Software that wants the keep retrain writes CRC_LIMIT
below RETRY_LIMIT (8), because a stuck wire that corrupts a word on
every replay makes no progress and the rewinds would otherwise take the
link down first. The link test uses 4.

An up link notices that the neighbour has started training when four
valid training messages arrive in a row. With the keep flag it starts a
keep retrain of its own, and without it the link goes down (see
`Link-down`_). Valid training messages are never counted as CRC
errors. During a keep retrain ``link_up_o`` stays high and
``tx_ready_o`` is low. It falls two cycles after the RETRAIN event and
rises one cycle after the link resumes, so flits wait in the router
while TX cannot send them.

Training messages
~~~~~~~~~~~~~~~~~

Training messages are ``train_msg_t``, 32 bits. They are not sent
through the remap and carry no CRC. Each group repeats the message on
its wires, so wire k of a group carries message bit k mod 32, spares
included. The receiver takes the bitwise majority over the copies on
wires 0 to 31 and 32 to 63 of each data group and wires 0 to 31 of the
sideband group (9 copies, 5 in the small build). A message is valid
when its ``check`` field equals the inverse of {``phase``, ``value``}
and its ``kind`` is one of ``CTRL_TRAIN_PATTERN`` to
``CTRL_TRAIN_DONE``. A message whose every bit is inverted is also
valid and counts as the inverted polarity.

Bit 7 of ``value`` is the ready flag. Each side advances from a step
to the next when its own work for the step is done and the last valid
message it has received is of that step with ready set, or of a later
step. Only the last message counts, because a neighbour that restarts
withdraws its ready. It sends PATTERN messages without ready, so the
other end either loses the ready it held or, in a later step, restarts
as well, and the two ends meet again in PATTERN.
A side that receives a message two or more steps behind its own, or
one step behind without the ready flag, restarts training. A side that
spends 1,024 cycles in one step restarts training from the first step.
Restarts raise no event. A keep retrain does not restart on that
time-out but goes down (see `Link-down`_). Otherwise a direction that
died during a keep retrain would hold ``link_up_o`` high, with no
traffic, for as long as it stayed dead.

Steps
~~~~~

.. list-table::
   :header-rows: 1

   * - step
     - message
     - what happens
   * - 1 PATTERN
     - ``value`` [6] is the keep flag, [5:0] a running count that
       advances every second cycle. ``phase`` is the current phase
       code. The whole wire vector is inverted in every other cycle, so
       every wire changes level between the two messages of a pair and
       a stuck wire differs from the vote in one of them.
     - The receiver compares every wire with the voted message. A wire
       that differs in any valid message is bad. It is ready after 32
       valid messages of each polarity. A group with more than two bad
       wires fails training.
   * - 2 MAP
     - ``phase`` is an index 2g + k, and ``value`` [6:0] the position
       of bad wire k in group g of the sender's inbound direction (127
       for none). The sender cycles through the indices.
     - A side is ready when it has all indices of the neighbour's map.
       On leaving the step TX switches to the neighbour's map and RX
       to its own.
   * - 3 RTT
     - ``value`` [1] probe, [0] echo
     - Each side sends a probe and counts the cycles until the echo
       arrives. The neighbour sets echo in the word it launches one
       cycle after reading a probe. A side is ready after two equal
       measurements in a row. R above 28 fails training.
   * - 4 PHASE
     - ``phase`` is the trained phase code
     - A side is ready when it has the neighbour's code. It then
       computes the flight, the clock offset and the pad. A flight
       below -1/128 cycle fails training (reason 3), and so does a pad
       outside 1 to 14 (reason 2).
   * - 5 DONE
     - ``value`` [6] is the keep flag
     - A side is ready after eight cycles in the step. Training ends
       when both sides are ready, so the two ends leave DONE within a
       one-way flight of each other.

After DONE each side sends 32 idle words, so that the neighbour has
also left training before any sequenced word is sent. RX already takes
sequenced words in these cycles. A keep retrain then resumes traffic
with a replay of every unacknowledged word, and a full one goes on to
the credit reload.

A side that fails training stays down, drives zero on its wires,
raises a TRAIN_FAIL event and shows the reason in STATUS. It waits for
a write of 0x3 to CONTROL (retrain) or for CONTROL.enable to be cleared
and set again.

.. _read-point:

Read point
~~~~~~~~~~

When training starts, ``lny_meso`` takes q = (``phase_i`` + 32) mod 64,
which is where the FIFO write (the falling edge of ``rx_clk_i``) falls
after a local rising edge. It samples the write pointer at the local
edge farther from the write, the rising edge when q is 16 to 47 and the
falling edge otherwise, and from that sample starts the read pointer so
that each read edge takes the entry written D = 64j - q sixty-fourths
of a cycle earlier, with j = 2 for q up to 56 and j = 3 above. The read
edge here is the edge that registers the un-remapped word and its CRC
syndrome. D is therefore 72 to 135 by the code.

The code is rounded down, so the true distance is up to one step less
than D, just above 71/64 cycle at worst. For example, a code of 24 puts
the write at q = 56, so the falling-edge sample is taken, one entry is
added and D is 72 (j = 2). With the true phase at 24.9 steps the read
comes 71.1 steps (2,893 ps) after its write. A code of 25 puts the write
at q = 57, where no entry is added and D is 135 (j = 3).

The read point is one step later than the earliest one that the budget
allows, which keeps 405 ps of the distance for the clock trees (see
`Timing notes`_). Placing it later still would push r - t past three
cycles at some phases and lose L = 4 there, so the work in the read cycle
was cut instead. The FIFO has four entries, so an entry is not
overwritten before it is read.

Flight and clock offset
~~~~~~~~~~~~~~~~~~~~~~~

Let p be the local code and p' the neighbour's, and D and D' the read
distances they give. With the echo one cycle after the read, the round
trip in sixty-fourths of a cycle is 64R = 2f + 128 + D + D', so both
sides compute the flight

   2f = 64R - 128 - D - D'

as a whole number of 1/128 cycle, whole half-cycles included. This is
what removes the half-cycle ambiguity of the two phase codes, which are
only known modulo one cycle. The clock offset follows from the flight
and the local code:

   offset = (f - p) wrapped to [-32, 32) sixty-fourths of a cycle

and ``clock_offset_o`` is 4 x offset, in 1/256 cycle. The pad uses
r - t = f + 32 + D.

Each code is rounded down by some e below one step (1/64 cycle). The
computed f comes out low by half the sum of both ends' e, and p is low
by the local e, so the offset is off by half the difference of the two
e. That is the same as taking half the difference of the two codes,
and it keeps the error below 1/128 cycle, of either sign. Half the
difference between the flights of the two directions adds to it,
because the method cannot see it. The time base's error bound is built
on these two terms (see :doc:`time`).

Both codes round down, so the computed 2f is up to two 1/128 steps
below the true one and, being whole, at most one step below it. A link
with no wire flight can therefore measure 2f = -1. Training accepts
that and uses it as it is, and refuses only a flight below -1/128
cycle. The 2x2 mesh run with ``+flight=0`` covers it.

Link-down
---------

The link goes down when rewinds without progress exceed RETRY_LIMIT,
when 64 words in a row fail their CRC, when four valid training
messages in a row arrive without the keep flag (the neighbour has lost
its state), when a retrain fails, when a keep retrain spends 1,024
cycles in one step, or when CONTROL.enable is cleared.
``link_up_o`` falls, the mask bit in STATUS is set and a LINK_DOWN
event is raised. The mask bit stays set until software clears it, even
after the link comes back, and the router treats the port as dead while
it is set (``masked_o``). A full retrain then starts. A link-down without
a tile reset behind it (a retry limit, a CRC run or a failed retrain)
therefore also leaves the port dead until software acts.

Software clears the mask bit by writing 0x5 to CONTROL (enable kept,
mask cleared), because a write of 0x4 would also clear the enable. It
waits the drain interval (DRAIN) first, so that packets from before the
link-down have left the mesh. The interval is counted as follows.

.. list-table::
   :header-rows: 1

   * - cause of the LINK_DOWN
     - the drain interval starts at
   * - any cause but a tile reset (retry limit, CRC run, failed
       retrain, CONTROL.enable cleared)
     - the LINK_DOWN event
   * - a core reset of the tile at the other end
     - the end of that tile's bring-up

After a tile reset the later start also covers the tile's own bring-up,
which must have written its tables and epoch before any packet reaches
it. A link-down in the cycle of the clear wins. The mesh tests follow
these rules (``link_retry``, and ``tile_reset``, ``sched_reset`` and
``retrain_reset`` for the tile reset).

While the link is not up after a link-down:

* TX clears its replay buffer, queued credits and slot record, and the
  sequence numbers of both directions restart at 0;
* ``tx_ready_o`` stays high, and every flit is taken and discarded at
  one per cycle, with its credit returned on ``credit_o``;
* a packet that was open at the link-down, and a packet whose head was
  discarded, is discarded to its tail even after the link comes back;
* RX closes every packet left open on a best-effort VC with a poisoned
  tail.

A discarded flit's credit waits in the input queue for a cycle in
which ``credit_o`` carries no received credit.

Poisoned tail
~~~~~~~~~~~~~

RX tracks which best-effort VCs have a packet open, from the flits it
presents on ``rx_valid_o``. A poisoned tail is a flit with ``head`` and
``tail`` both set on such a VC, with zero data. After a link-down, RX
waits until its pad has been empty for two cycles, and then presents a
poisoned tail on each open VC once its ``occupancy_i`` is zero, at most
one per cycle. The wait guarantees the tail a buffer slot, because no
flit can have been granted that slot. The input buffer stores it and
the switch forwards it like any flit, so it travels to the network
interface. A poisoned tail that arrives over a link closes the packet
like a tail.

Credit reload
~~~~~~~~~~~~~

After a full retrain both replay buffers are empty, so credits that
were in flight are gone. Each side tells the neighbour the occupancy of
its input buffer in a reload word, and the neighbour loads its credit
counters from it. The reload is the first sequenced word after the
link-down (sequence number 0). It goes through the replay buffer and is
acknowledged and replayed like any other sequenced word, so it arrives
exactly once and ahead of every credit that follows it. This is the
scheme that ``model/link_retry.m`` checks.

In the reload step ``tx_ready_o`` is low and TX sends idle words until
it launches the reload. It does so in the first cycle in which

* the poisoned tails have been presented, which also means that the
  pad is empty, so every flit accepted before the link-down is counted;
* the input queue is empty, so no discarded flit's credit is still to
  come on ``credit_o``;
* the side has spent four cycles in the step, so ``tx_ready_o`` has
  been low for three and no flit is left in the router pipeline.

The reload carries ``occupancy_i`` of the launch cycle. Credits on
``credit_i`` up to and including that cycle are dropped, because the
occupancy already counts their slots, and later ones are queued.

A side becomes up in the first cycle in which its own reload has been
launched and it has accepted the neighbour's. In that cycle
``reload_o`` pulses with the received occupancy and ``link_up_o``
rises. ``tx_ready_o`` rises in the next cycle, and from then on TX
sends flits and the queued credits. For example, if A launches its
reload at cycle 100 and its crossing read accepts B's reload at cycle
104, A's ``reload_o`` pulses at 105 and ``tx_ready_o`` is high from
106.

A side sends no flit and no credit before it is up. The neighbour's
first credit therefore leaves after the neighbour has accepted our
reload, which we launched before we could go up, and it follows the
neighbour's reload in sequence. We accept it one read after that reload
at the earliest, so it reaches ``credit_o`` in the cycle after
``reload_o``, never before. A word that the neighbour sends while its
reload is still being replayed to us is ahead of the expected sequence
number, gets no ack and is replayed behind the reload.

The model follows this timing: it holds queued credits until the side is
up and launches the reload no earlier than four cycles into the step
(``RtlReload`` in :doc:`model`), and it passes. The RTL also waits for
the input queue to empty, which the model has no counterpart for and
which only delays the reload.

A side in the reload step restarts a full training, without an event,
when it sees the neighbour training, when its rewinds without progress
exceed RETRY_LIMIT, or after 1,024 cycles in the step. Every full
training clears the replay state and restarts the sequence numbers at
0.

A keep retrain never reloads, because replay delivers each credit once
and the counters never lost one.

Drift
-----

``lny_meso`` follows the phase code from the trained value, unwrapping
steps of less than half a cycle between cycles. When the accumulated
change exceeds 32 (half a cycle) either way, it starts a keep retrain.
``link_up_o`` stays high and ``tx_ready_o`` low during a keep retrain,
and the flits in the pad are delivered.

The other end starts its own keep retrain when it sees the training
messages (see `Training`_), whatever its own code has done. When both
directions drift together, only the end whose code first moves 33 steps
is flagged, and the other end may then have moved 32. For example, a
link trained at code 37 on one end and 33 on the other, with a flight
that grows, can flag the first end at code 6 (33 steps) while the
second end follows at code 1 (32 steps).

Drift moves the read distance by the true change of phase. With the
code at p and the trained read distance D, the true distance of a read
lies between D - (p - p0) - 1 and D - (p - p0), where p0 is the trained
code, because the rounding of the current code is all that is left.
The monitor flags the drift in the cycle in which p - p0 reaches 33,
and the new read point takes effect one cycle later, so the old one
serves one more read. For drift slower than one code step per cycle the
true read distance before the new read point is therefore above 37 and
at most 169 sixty-fourths of a cycle. The read path and the four-entry
FIFO cover that range. The link testbench measures this distance at
every read of both ends while the link is up, and fails a run that leaves
the range.

The flag is acted on while the link is up or training. A link that is
settling after DONE (32 cycles) or waiting for the credit reload (up to
1,024 cycles) acts on it only when it comes up, so the range above
holds only if the phase moves by much less than a step over those
cycles. The slow wander of tiles on one reference does.

.. _pad-change:

Pad change
----------

The time base may find that a link is one cycle off against the tile
counters and asks with ``pad_adjust_i`` to lengthen (``01``) or shorten
(``10``) the pad. Because the counters sit inside a one-cycle window of
the root's phase, the receiver's counter-based window starts between
(L - 1) x T and L x T after the launch, so only a shortening is ever
needed with the rule above. Both directions are supported.

The pad output is taken from tap P of the delay line. Shortening skips
one word and lengthening repeats one, so the link changes P only in a
cycle in which the word skipped or repeated is idle (no flit, no sync).
The sender follows every sync word with eight idle words, so a request
made within six cycles of ``sync_rx_valid_o`` takes effect in that
gap. A later request waits for the next idle word. Only one request is
held. A request that would take P below 0 or above 14 is dropped.

The word skipped or repeated may be one that RX has already
acknowledged, which is why only idle words may be touched. P reverts
to the trained value at every retrain.

The early outputs follow the change. A shortening from P = 1 to 0
presents the word read in the cycle of the change next, so in that cycle
``rx_early_flit_o`` is that word, and ``rx_early_valid_o`` follows the
P = 0 rule (see `Ports`_).

Reset
-----

``rst_ni`` resets all control state. The write side of the crossing
takes it through ``lny_rst_sync`` on the inverted ``rx_clk_i``. During
reset ``tx_ready_o``, ``sync_tx_ready_o``, ``rx_valid_o``,
``rx_early_valid_o``, ``sync_rx_valid_o``, ``reload_o`` and
``link_up_o`` are low, ``credit_o`` carries no credit, the register bus
answers nothing and the wires are zero, so no port accepts or offers a
transfer. After reset the link trains.

A reset of one tile alone takes its links down. The neighbour sees
CRC failures or training messages without the keep flag, goes down,
raises LINK_DOWN and sets its mask bit, and retrains when the reset
tile starts training. The neighbour's mask bit stays set until software
clears it, because a reset tile has empty tables and no time, and
because packets from before the reset must not reach it (see
`Link-down`_ for when, and the reset rules in :doc:`ni`). The reset
tile's own mask bits are clear after its reset, so it could send at once, but the answers to its requests are
dropped at the neighbours until their masks are cleared, and the requests
end by timeout with SLVERR. A write or atomic ended that way may still
have been performed. Software therefore holds the tile's core traffic
until the neighbours' masks are cleared.

Throughput
----------

The link sends one flit per cycle at every L, since the replay window
(32) covers the round trip (R at most 28) plus the two-cycle replay
restart. A single VC is limited by its credits over the best-effort
credit loop of about L + 7 cycles. Its rate is min(1, C / (L + 7)) with
C the credits it can hold.

.. list-table::
   :header-rows: 1

   * - build
     - VC credits C
     - L = 4 (loop 11)
     - L = 16 (loop 23)
   * - large, VC uses the shared pool
     - 2 + 50
     - 100 %
     - 100 %
   * - small, VC uses the shared pool
     - 2 + 22
     - 100 %
     - 100 % (24 of 23 needed)
   * - small, other VCs hold the shared pool
     - 2
     - 18 %
     - 8.7 %

At some phases the credit path takes one cycle more, and the small
build at L = 16 then has exactly the 24 flits the loop needs.

Events
------

``event_o`` carries at most one event per cycle, with ``port`` set to
``PORT`` and ``vc`` and ``head`` zero. When several fall in one cycle
the first in this order is reported: LINK_DOWN, TRAIN_FAIL, RETRAIN,
REWIND, CRC_ERROR. The link's own counters count every one. RETRAIN is
raised when a keep retrain starts and in the cycle after a link-down
that the link itself detected, but not on restarts, after reset or
when CONTROL.enable is set. An absent port raises none. CRC_ERROR
counts words that fail their CRC while RX checks words (settle, reload
and up), except valid training messages, so a link in training and the
first training messages of a neighbour's retrain raise none.

Timing notes
------------

The crossing read is a path from the FIFO entries, written on
``rx_clk_i``, to flops on ``clk_i``. Its timing comes from the read
point, not from a clock relation, so it takes a maximum-delay bound with
clock latency ignored. Where the forwarded clock's tree reaches the FIFO
later than the core clock's tree reaches the read flops, the difference
comes off the distance, and the bound must leave room for it. The crossing
must keep at least 400 ps at the worst drift before a retrain, or the
clock skew of a routed small router plus two code steps if that is larger.
The routed small router has 177.5 ps of core-clock skew, which with two
steps (81.4 ps) gives 258.9 ps, so 400 ps applies. ``make pnr`` times the
read with both trees propagated against the least distance and fails a
layout that keeps less (:doc:`timing`).

.. list-table::
   :header-rows: 1

   * - quantity
     - value
   * - read distance by the code, after training
     - 72/64 to 135/64 cycle
   * - true read distance up to a drift retrain
     - above 37/64 cycle (1,505 ps), at most 169/64
   * - crossing bound, clock latency ignored
     - 1,100 ps
   * - room left for the clock trees
     - 405 ps

The write reset and the running flag cross with the same bound. Only the
FIFO read, the un-remap, the CRC tree, the sequence check and the training
vote sit in the read cycle (see `Path budget`_). Behind the crossing the
slowest registers are the pad's ``adjust_q``, which waits for an idle
word to lengthen the pad, and the CRC syndrome (``u_rx.syndrome_q``).
The figures of every crossing path are in :doc:`timing`.

With P = 0 the early flit comes combinationally from the crossing read,
so its path into the slot unit takes the crossing's bound. The unit's
synthesis gives the early ports the usual 30 % output budget, which leaves
them 318.8 ps of the 1,100 ps. The early valid at P = 0 used to be the
checked valid of the read word, and its FIFO read, un-remap and sequence
check took about 400 ps, which missed that budget by 77.3 ps. It is now
taken from RX state alone (the link takes words, or a poisoned tail is
sent), so the port is off the crossing. The slot unit only claims for a
flit on the scheduled VC, so the extra announcements of idle and control
words cost nothing, and a flit word that fails its CRC or sequence check
costs best effort at most one cycle on one output, as a failed CRC did
before. The early flit still comes from the read. It reaches its port
after the FIFO read, the un-remap and the pad's tap select, which leaves
it the least slack of the unit's layout (see :doc:`timing`). The path is
timed whole in the small router, where it ends in the slot unit's claim
registers. In the large router's unit layouts the link's part and the
switch's part are timed apart and their margins added.

The write-pointer samples are used only when the code puts the write at
least 16 steps (651 ps) from the sampling edge. The falling-edge sample
is taken up to 1.5 cycles before the code that selects it, so drift may
take 1.5 steps off, and the samples are bounded at 550 ps. That leaves
about 40 ps for a difference between the two clock trees on these
paths, far less than on the read. Both bounds are set in
``syn/constraints.sdc``.
