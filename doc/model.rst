Protocol models
===============

We model-check the link retry protocol before the link RTL is written, so
that replay, acknowledgment and credit rules are settled in one place. The
link model is ``model/link_retry.m``. A second, smaller model,
``model/table_commit.m``, covers the two-bank commit of the routing tables.
Both are written in Murphi and checked with Rumur. The rules in
`Link rules`_ are the link specification that the link model checks, and
the link RTL follows them.

Running the models
------------------

``make model`` runs, from the repository root::

   mkdir -p build/model
   rumur --threads 4 --output build/model/link_retry.c model/link_retry.m
   gcc -O2 -mcx16 -o build/model/link_retry build/model/link_retry.c -lpthread
   timeout 300 build/model/link_retry
   rumur --threads 4 --output build/model/table_commit.c model/table_commit.m
   gcc -O2 -mcx16 -o build/model/table_commit build/model/table_commit.c -lpthread
   timeout 300 build/model/table_commit

The run passes when the verifier prints ``No error found`` and exits with
status 0. Any other ending (an error trace, a crash or no verdict within
five minutes) is a failure. The thread count is fixed when Rumur writes
the C, so the checker always runs four threads, whatever the machine
(``MODEL_THREADS`` in the Makefile). One thread takes the link model
past five minutes, and four fit a CI machine of four cores or more. On a
smaller machine the threads share its cores and the time grows.

.. list-table:: ``make model`` (four threads)
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time, quiet machine
     - time, load about 14 on eight cores
   * - ``link_retry``
     - 901,705
     - 7,021,375
     - 68 s
     - 166 s
   * - ``table_commit``
     - 1,356,786
     - 7,002,186
     - not measured
     - 20 s

The quiet run of the link model was its checker started by hand, built as
``make model`` builds it. The loaded run and the table-commit figure are
one whole ``make model``, which took 3 minutes 29 seconds with both
compilations. A single-threaded checker took 496 s for the link model.
Both models are checked at their committed sizes, so nothing is cut down
for the time limit.

The experiments in `Results`_ change only the constants at the top of the
model. Each one is built the same way from a copy of the model with the
constants edited, for example::

   sed 's/^\(  DriftReload: *\)[^;]*;/\1true;/' model/link_retry.m \
     > build/model/drift.m

Link model
----------

The model is cycle-accurate at the link boundary. One rule advances both
ends by one clock cycle, and the choices in that cycle (a flit offered on
each side, a slot freed by each consumer, a CRC error on each direction) are
the rule's parameters. Other rules are a link-down, a drift retrain, a pad
move and the point after which faults stop.

Each direction of the wire is a fixed pipe of ``WireStages`` words, so the
unpadded round trip is exactly ``2 * WireStages`` cycles and positional
acknowledgments are exact. A corrupted word is modelled by clearing it
whole, so the receiver sees a CRC error and nothing else of the word.

.. list-table:: Model state per end
   :header-rows: 1

   * - state
     - meaning
   * - ``tx.next``, ``tx.unacked``, ``tx.send``
     - next new sequence number, words held for replay, next word to send
       (behind ``next`` while replaying)
   * - ``tx.replay``
     - the replay buffer, indexed by sequence number
   * - ``tx.launch``
     - one entry per cycle of the round trip: the sequence number launched
       in that cycle, or none
   * - ``tx.retry``
     - rewinds since the last acknowledgment that freed a word
   * - ``tx.credit``, ``tx.credit_valid``
     - credit counter per VC, and whether it has been loaded since link-down
   * - ``tx.reload_due``, ``tx.returns``
     - reload word not yet launched, credits waiting to go upstream
   * - ``rx.expect``
     - next sequence number the receiver accepts
   * - ``rx.pad``, ``rx.depth``
     - latency pad delay line and the tap in use
   * - ``rx.occupancy``
     - flits in the receive buffer per VC

Flits carry a tag that counts modulo ``TagCount`` per VC. The receiver checks
each flit written to its buffer against the tag it expects next. With two
tag values this finds a single flit lost or repeated and two neighbours
swapped. Credit conservation counts every flit, so it finds any number of
flits lost or repeated. A swap of two flits that are an even distance
apart is not seen at the committed size. Sequence numbers and tags only
matter relative to what the receiver expects next, so after every step the
model rotates them until that value is zero. This folds ``SeqCount`` times
``TagCount`` copies of every state into one. Counterexample traces are
printed in the rotated numbering.

Sizes
~~~~~

.. list-table:: Model constants
   :header-rows: 1

   * - constant
     - model
     - design
     - why the model value is enough
   * - ``WireStages``
     - 1
     - 3 (one way, unpadded)
     - two cycles of round trip leave two words in flight when an ack slot
       arrives, so a rewind always collides with a later word
   * - ``Window``
     - 2
     - 32
     - the window covers the round trip, as in the design
   * - ``SeqCount``
     - 4
     - 64
     - the window is half the sequence space, as in the design
   * - ``BufferFlits``
     - 2
     - 2 reserved plus shared
     - two credits can be in flight at once in both directions
   * - ``VcCount``
     - 1
     - 7 (large), 5 (small)
     - see `Left out`_
   * - ``RetryLimit``
     - 1
     - programmed
     - the link goes down on the second rewind without progress, so both
       the reset and the limit are reached
   * - ``TagCount``
     - 2
     - none
     - together with credit conservation, which counts every flit
   * - ``PadMax``
     - 1
     - 14
     - a flit accepted by RX but not yet in the buffer exists at reload time

Properties
~~~~~~~~~~

The model checks these at every reachable state or step:

* Every flit written to the receive buffer is the next one sent on its VC
  (no loss, no repeat, in order). Across a link-down the flits that were
  not yet in the pad are lost, which the Errors section of the
  architecture allows, and the check continues exactly from the first flit
  sent after training.
* Credit conservation per VC and direction, whenever the sender's counter
  is loaded: credit counter + flits sent but not accepted + flits in the pad
  + occupancy + credits queued at the receiver + credits sent but not
  accepted = ``BufferFlits``.
* The receiver's expected sequence number and the sender's replay point
  stay inside the sender's replay window.
* No rewind happens once a full round trip has passed since the last
  fault. A later rewind means that RX refused a good word.
* No receive buffer overflows and no credit counter passes
  ``BufferFlits``.
* Bounded progress. After a nondeterministic point the wire stops
  corrupting words and the routers offer and drain flits whenever they can.
  From then on each direction must write a flit into its buffer at least
  every ``StallLimit`` (12) cycles. This covers every reachable state,
  including those in the middle of a replay, a reload or a retrain, so a
  credit leak or a stuck replay fails it.
* Unexpected words are errors: a reload while the counters are loaded, a
  credit before the reload, a flit before the receiving end has launched
  its own reload, and an acknowledgment for a word outside the window or not
  yet resent.

Link rules
----------

These are the decisions the model makes where the architecture leaves a
choice. The link RTL follows them.

Words
~~~~~

A sequenced word carries a flit, a credit, both, or the reload message. It
takes the next sequence number and enters the replay buffer. Idle words and
the other control words (training, sync) are not sequenced.

The reload message is the one sequenced control word. We chose this
because the reload has to arrive exactly once, and before every credit
word that follows it, and the replay buffer already gives both. An
unsequenced reload would need a handshake of its own that keeps the
counters exact while the buffer drains during it. We did not find a simple
one and did not model one.

Every word, including idle, control and replayed words, carries the
current ack bit. A word that fails its CRC is discarded whole, including
its ack bit and its credit.

Acknowledgments
~~~~~~~~~~~~~~~

The round trip is counted from the cycle a word is launched by TX to the
cycle the reverse word that carries its ack passes the RX check. Training
measures it and it stays fixed until the next training. TX keeps a launch
record with one entry per cycle of the round trip, holding the sequence
number launched in that cycle or marking it empty (idle, control or
nothing). In the model the ack is placed on the word launched in the same
cycle as the RX check. The RTL can add pipeline registers on either side,
as long as the measured round trip includes them.

RX sets the ack bit for the word it checked as follows, with
``diff = (seq - expected) mod 64``:

.. list-table::
   :header-rows: 1

   * - word
     - RX action
     - ack
   * - CRC error
     - discard
     - 0
   * - idle or unsequenced control
     - take the control message if any
     - 0
   * - ``diff = 0``
     - accept, expected + 1
     - 1
   * - ``diff >= 32`` (most significant bit set)
     - discard as a repeat
     - 1
   * - ``diff`` from 1 to 31
     - discard as ahead of the expected word
     - 0

When the ack slot of a sequenced word comes back, TX does one of two
things. If the record entry is empty or was marked stale, it ignores the
slot, even when the reverse word failed its CRC.

* Ack set and CRC good. The word and every older word are freed from the
  replay buffer (the ack is cumulative, because RX accepts in order). The
  retry counter is cleared.
* Ack clear or CRC bad. TX rewinds to that word, marks every entry in the
  launch record stale, and adds one to the retry counter. The words
  launched before the rewind are still in flight, and their ack slots are
  ignored because the replay resends them.

Window and replay
~~~~~~~~~~~~~~~~~

TX launches a new sequenced word only while fewer than 32 words are held
for replay. The rule above needs the window to be at most half the
sequence space, because a received sequence number lies between 32 behind
and 31 ahead of the expected one. Thirty-two of 64 is therefore allowed,
and a window of 33 is not. A larger window does not lose or repeat flits
in the model, because the stale ack slots are ignored, but RX refuses a
replayed word as ahead and the link goes down with no fault on the wire
(CE-4). The model checks the rule at the design's ratio (2 of 4) and at a
smaller one (2 of 8), and finds CE-4 at 3 of 4.

While replaying, TX resends the held words back to back with their flit,
credit and sequence number unchanged. New flits and credits wait, and
``tx_ready_o`` is low.

Credits
~~~~~~~

A credit freed by the router (``credit_i``) is queued per VC in the link
and leaves in the next new sequenced word, on a flit word or on a word of
its own. One word carries at most one credit. An end adds a received
credit to its counter only when it accepts the word in order, never on a
repeat. Credits and
acks are taken at the RX check, ahead of the pad, so the pad carries flits
only.

Retry counter and link-down
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The retry counter counts rewinds since the last acknowledgment that freed
a word. The link goes down on the rewind that finds the counter already at
the programmed limit. A drift retrain leaves the counter as it is.

At link-down both ends clear their replay buffers and launch records,
reset both the next sequence number and the expected sequence number to
0, clear the retry counter, mark their credit counters invalid and
discard queued credits. Words on the wire are lost. Flits already
accepted into the pad still go into the buffer.

Reload after link-down
~~~~~~~~~~~~~~~~~~~~~~

After training, the first sequenced word each TX launches (sequence
number 0) is the reload message with the per-VC occupancy of its own
receive buffer. TX launches it only when the pad holds no flit, so every
accepted flit is counted. The occupancy is read in the launch cycle and
includes every slot freed up to and including that cycle. Every credit
freed up to that cycle is dropped from the queue, and credits freed later
leave in later sequenced words.

With ``RtlReload`` (the committed setting) the model follows the RTL's
timing: the reload leaves no earlier than ``ReloadDelay`` (4) cycles
after the link-down, and credits queued at an end wait until that end has
accepted its peer's reload, that is until it is up. The other runs in the
table were made before this setting existed and were not repeated with
it. The committed run with it took 496 seconds on one thread, because the
build machine was shared under a two-job limit. ``make model`` lets the
verifier use every thread, which took the earlier committed run under
two minutes, and was not timed with this setting.

Until its peer's reload has been accepted, an end sends no flit. On
accepting the reload it loads each counter with the buffer size minus the
reported occupancy, and ``link_up_o`` rises in the same cycle as
``reload_o``. A credit accepted before the reload cannot happen
(the reload is sequence number 0), and the RTL flags it as an error, like
a second reload while the counters are loaded.

Drift retrain
~~~~~~~~~~~~~

A drift retrain keeps the credit counters, both sequence numbers, the
replay buffer, the queued credits and the retry counter. Words on the
wire during training are lost. Because the round trip is measured again,
TX marks its whole launch record stale and rewinds to its oldest held
word when training ends. Replay then delivers every flit and credit
exactly once, so no reload is sent. Training changes the pad only while no
flit is in it.

Pad moves while running
~~~~~~~~~~~~~~~~~~~~~~~

A pad move of one tap skips or repeats the word at the longer of the two
taps: moving to the shorter tap skips it, and moving to the longer tap
outputs it a second time. RX acknowledged that word before the pad, so TX
never replays it. RX therefore moves the pad only in a cycle where the word
at the longer tap is an idle word. The model checks the weaker condition
that it carries no flit, and we ask for idle so that a sync word is never
skipped or repeated either. The sender follows each sync word with at
least one idle word, and the pad moves by at most one tap per sync, so RX
can always make the move on the idle word that follows the sync.

Results
-------

Every run below was made on a machine shared with other jobs (load
average about 30 on eight cores), so the times are only a guide. The link
model's committed run takes two to three and a half minutes there. The pass runs use
the committed model with the constants changed as listed. The fail runs
are the counterexamples below, and they show that the model can find the
faults the rules above prevent.

.. list-table:: Link model runs
   :header-rows: 1

   * - run
     - constants changed
     - expected
     - result
     - states
     - time
   * - committed, with the RTL's reload timing
     - none
     - pass
     - pass
     - 901,705
     - 496 s (1 thread)
   * - committed before the reload timing was added
     - ``RtlReload`` false
     - pass
     - pass
     - 916,200
     - 116 s alone, 198 s beside another run (8 threads)
   * - pad moves, guarded
     - ``BufferFlits`` 1, ``PadMax`` 2, ``PadChange`` true
     - pass
     - pass
     - 473,650
     - 211 s (2 threads)
   * - round trip longer than the window
     - ``WireStages`` 2, ``BufferFlits`` 1
     - pass
     - fail, no flit for 12 fault-free cycles (see below)
     - 2,013,862
     - 515 s (2 threads)
   * - the same with a looser progress bound
     - ``WireStages`` 2, ``BufferFlits`` 1, ``StallLimit`` 40
     - pass
     - pass
     - 3,680,810
     - 501 s (4 threads)
   * - window below half the space
     - ``SeqCount`` 8
     - pass
     - pass
     - 916,200
     - 437 s (2 threads)
   * - reload after drift retrain
     - ``DriftReload`` true
     - fail
     - fail, credit conservation (CE-1)
     - 125
     - under 1 s
   * - pad moves, no guard
     - ``BufferFlits`` 1, ``PadMax`` 2, ``PadChange`` true, ``PadGuard``
       false
     - fail
     - fail, credit conservation (CE-2, CE-3)
     - 1,916
     - under 1 s
   * - window above half the space
     - ``Window`` 3, ``WireStages`` 2, ``BufferFlits`` 1
     - fail
     - fail, rewind without a fault (CE-4)
     - 593,458
     - 181 s (2 threads)

The progress bound of 12 cycles was set for the committed round trip of
two cycles and was not derived for longer ones. At a round trip of four
cycles with a one-flit buffer, the direction from B to A went 12 fault-free
cycles without a flit after two drift retrains and a CRC error. In the
trace, words, acks and credits keep moving, and B launches its next flit
in the last cycle, three cycles before it would reach the buffer. We read
this as the bound being too tight for that size rather than
as a protocol fault. The run with a bound of 40 passes, so progress still
comes and no state is stuck. The worst-case recovery time at each round trip was not
measured, so the specification cannot yet quote one from the model.

The run with a sequence space of 8 reaches exactly the committed run's
states. After the rotation described above, sequence numbers only ever
differ from the expected one by less than the window, so a larger space
adds nothing when the window is at most half of it.

CE-3 comes from the pad-move run with the pad starting at two taps and
allowed only to shorten, a two-line edit of the start state and the
rule guard.

Counterexamples
---------------

Each counterexample is a directed test for the link testbench. The
traces start from a trained link with empty buffers. Cycle numbers count
from the first cycle after training.

CE-1, credit reload after a drift retrain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Stimulus. Both ends exchange reloads in cycles 1 and 2. In cycle 3, A
  sends one flit on a VC with a buffer of two. Before B accepts it, a
  drift retrain runs.
* Expected. A's counter stays at one. The replay after training delivers
  the flit, B holds one flit, and A can send one more.
* Observed with a reload after the drift retrain. B reports occupancy 0,
  A loads two credits while the flit is still in its replay buffer, and
  the replay then delivers it. A believes two slots are free when one is,
  and the next two flits overflow B's buffer. Credits held in B's replay
  buffer are counted twice in the same way.
* Fix (in `Drift retrain`_). A drift retrain keeps counters, sequence
  numbers and replay buffers, and only a link-down reloads credits.
* Test. Repeat the stimulus at the design's sizes with the replay buffer
  holding flits and credits in both directions, then fill the buffer. The
  buffer-occupancy assertions must hold, and the counter plus flits in
  flight plus occupancy must equal the buffer size after the replay.

CE-2, pad lengthened over a flit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Stimulus. A flit is accepted by RX in cycle 4 and leaves a one-tap pad
  into the buffer in cycle 5. In cycle 6 the pad moves to two taps.
* Expected. RX holds the move until the word at the longer tap carries no
  flit.
* Observed without the guard. The longer tap still holds the flit that has
  just been written, so the pad writes it into the buffer a second time.
  The sender freed it on the RX ack, so nothing detects the repeat.

CE-3, pad shortened over a flit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Stimulus. A flit is accepted by RX in cycle 4 and sits at the second tap
  of a two-tap pad. The pad moves to one tap.
* Expected. The move waits for a cycle without a flit at the second tap.
* Observed without the guard. The flit at the second tap is skipped and
  never reaches the buffer, and the sender has already freed it.

CE-4, window above half the sequence space
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Stimulus. With a window of 3 and a sequence space of 4, B accepts three
  words from A while the reverse words carrying their acks fail CRC. A
  rewinds to the first of them and resends it after the faults have
  stopped.
* Expected. B sees the resent word as a repeat and acknowledges it.
* Observed. The resent word is three behind the expected one, which B
  reads as one ahead, so B sends no ack. A rewinds again with no fault on
  the wire and keeps doing so until the link goes down.
* Test at the design's sizes. Corrupt the reverse words carrying the acks
  of 32 consecutive words, so that A replays a full window. Every replayed
  word is 32 behind the expected number and must be acknowledged as a
  repeat, with no second rewind and no link-down. This is the boundary
  case of the most-significant-bit rule.

Table commit model
------------------

The table-commit model follows one path of two routers from a network
interface to a destination, with up to three ordered write requests in
flight, all with one AXI ID to one tile. Each router has two banks in one
of five states: free, being written, armed, live or draining. Software
writes a bank (the router refuses a write to an armed, live or draining
bank) and arms the routers one at a time, and the routers commit at T in
any order, which covers the error of the time base. The drain interval
starts once every router has committed, and each router then releases its
old bank on its own. A packet moves from a router onto the link to the
next one, and is counted in that router only when it crosses the link.

Each bank carries a ghost generation for the contents software wrote, and
each packet carries the generation of the tables it was stamped for. A
router that forwards a packet on a free, half-written or (with
``DropUntilLive``) armed bank drops it. The model checks that every packet
forwarded uses tables of its own generation, that ordered requests are
delivered in issue order, and that every router has exactly one live
bank.

Time is counted in ticks. The switches at the top of the model select the
rules of the time base specification:

* ``CountHeads``: a router releases its old bank, and accepts an arm,
  only while no packet of the old epoch is in it;
* ``DropUntilLive``: a released bank drops its epoch until a commit makes
  it current again, armed included;
* ``LeadCoversWait``: T does not come while a packet of an earlier
  generation is on a link into an armed router, or reached it after the
  arm and still waits there. This stands for the commit lead of 64
  cycles being longer than a link flight and the wait before a guard
  check;
* ``BoundLifetime``: a packet holds time back once it has been in the
  network for ``MaxAge`` ticks. The committed model leaves it off.

A hop takes longer than the time base's error, so a packet stamped with
the new tables never reaches a router before that router's own T. The
forward rule keeps such a packet waiting while its bank at that router is
still armed.

.. list-table:: Table commit runs
   :header-rows: 1

   * - run
     - constants changed
     - expected
     - result
     - states
   * - committed (``DrainTicks`` 3, lifetime not bounded)
     - none
     - pass
     - pass
     - 1,356,786
   * - drain interval equal to ``MaxAge``
     - ``DrainTicks`` 2
     - pass
     - pass
     - 1,282,800
   * - new-epoch ordered requests not held
     - ``HoldOrdered`` false
     - fail
     - fail, ordered request overtaken (CE-5)
     - 15,392
   * - no head count
     - ``CountHeads`` false
     - fail
     - fail, wrong generation (CE-6)
     - 17,583
   * - armed bank routes its epoch
     - ``DropUntilLive`` false
     - fail
     - fail, wrong generation (CE-6)
     - 11,503
   * - commit lead not covering a link flight
     - ``LeadCoversWait`` false
     - fail
     - fail, wrong generation (CE-6)
     - 20,876
   * - the earlier rules, lifetime bounded
     - ``CountHeads``, ``DropUntilLive`` and ``LeadCoversWait`` false,
       ``BoundLifetime`` true
     - pass
     - pass
     - 292,194

The committed run takes about 25 seconds on the build machine, and every
other run under five. The last run is the plan before this change, whose
drain interval had to outlast every packet.

CE-5, ordered requests across the commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Stimulus. W1 is injected just before T with epoch 0 and waits in the
  NI's router. That router commits, and W2 (same ID, same tile) is
  injected with epoch 1 and takes a different path.
* Expected. The NI holds W2 until W1 has completed.
* Observed without the hold. W2 reaches the destination first.
* Test. The DR-6 case in the mesh testbench (same-ID writes to one address
  straddling T with primary paths that differ): memory holds the last
  write.

CE-6, old packet meets a rewritten bank
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Stimulus. Packets of epoch 0 wait in the first router while the drain
  interval passes. The second router releases bank 0, the packets move
  onto the link towards it, the first router releases too, and software
  writes new tables into bank 0 on both routers and arms them. One router
  commits, and a packet of the old generation then crosses the link and
  is forwarded.
* Expected. The packet is dropped and logged, or routed with the tables
  it was stamped for.
* Observed without the fix. The bank is live again, so the router routes
  the packet with the new tables, which may send it to a wrong output or
  against the turn rules.
* What it means. The epoch is one bit, so the rule "a packet on a
  released bank is dropped" protects a packet only until that bank is
  live again. The time base therefore counts heads per epoch, releases
  only an empty router, refuses an arm while a head of the released
  epoch is in the router, keeps the bank released until it is current,
  and asks for a commit lead. Each of the three rules alone, when
  switched off, gives the trace above or one like it.
* Test. Time testbench, test ``commit``: release waits for the last head
  of the old epoch, the arm is refused while a head of the released epoch
  is in the router, and ``bank_released_o`` stays high through the next
  arm until T.

Left out
--------

The model leaves out the following.

* A second VC. The model has one. Each word carries at most one credit
  and one flit, each naming its VC, and the counters of different VCs never interact in the link, so
  we expect no new behaviour from a second VC except for the choice of
  which queued credit goes first. That was not checked.
* Packets. Flits are checked one by one. The poisoned tail that ends a
  packet cut by link-down belongs to the router and is not modelled.
* Training itself. Link-down and drift retrain are single steps that act
  on both ends at once. In the RTL one end notices first, and it can
  still accept words that its peer launched before going down. Those
  flits reach the buffer before the reload is launched and are counted in
  its occupancy, so we expect no difference, but the model does not show
  it.
* Sync words. The pad-move experiment moves the pad at any cycle the guard
  allows. That the sender's idle word after a sync makes the guard true
  within a few cycles is not checked.
* Round trips longer than the window, except in the experiments listed
  above.
* Pad moves in the committed run. They were checked with the guard only
  at a one-flit buffer, because at two flits we estimate the run at ten
  minutes or more.
* A tag space of 3. That run was stopped at 670,000 states when the model
  changed and was not repeated.
* In the table-commit model, the slot tables, scheduled flits and the
  demotion of an old-epoch flit on a clash (DR-7), reads and atomics, and
  more than one path. The time base is reduced to ticks, so the commit
  lead is an assumption (``LeadCoversWait``) and not a count of cycles.
