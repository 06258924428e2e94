Protocol models
===============

Two Murphi models check the block-ack protocol before and alongside the RTL.
``model/ba_exchange.m`` follows the messages between an originator and a
recipient over a lossy medium. ``model/ror_pipeline.m`` follows the receive
reorder engine cycle by cycle, with its session RAM, its forwarding paths and
its arbiter. Both run under rumur. You run them with ``make model``, which calls
``model/run.sh <outdir>``. The script generates each verifier, compiles it with
``cc -O2 -mcx16``, runs it with two threads and a five-minute limit, and fails
on a missing tool, a violated property, a deadlock or a run that does not end
in time.

Sizes and results
-----------------

Both models use sequence numbers modulo 8 and a window of 2. This is the
smallest size at which requests collide. A window of 2 is the smallest that
has a hole with a buffered successor, so reordering and the hole timeout can
happen, and in which one slot is shared by SN and SN + 2. The recipient must
tell apart an SN in its window, an SN that moves the window, and an old SN
that the originator may still retransmit. After a hole timeout WinStartR can
be up to one window ahead of the originator, and an SN in flight can be up to
one window beyond it, so half the space must hold at least two windows. A
modulus of 8 is the first power of two that does so, and with 10 MSDUs the
sequence numbers wrap and every slot is reused on a later lap.

The figures below are from the runs on this machine, with two threads while
other jobs shared the cores.

================  ==========  ============  ==========  ==========
model             states      rules fired   time        result
================  ==========  ============  ==========  ==========
``ba_exchange``   3,609,063   8,558,634     23 s        no error
``ror_pipeline``  1,419,911   13,746,719    70 s        no error
================  ==========  ============  ==========  ==========

Block-ack exchange model
------------------------

The originator holds SSN and one entry per SN in its window (unsent, in flight,
failed, acked or dropped) with a retry count. It sends every unsent and failed
MPDU of its window as one A-MPDU, or a BlockAckReq while one is due, and waits
for the block ack. The medium delivers frames in order and may lose any data
MPDU, BlockAckReq or block ack. A lost data MPDU stands for one with a bad FCS
as well, because an offer changes no state. The recipient keeps WinStartR, the
bitmap, the release head and two slots. A committed MPDU makes its slot
pending, a drain result makes it done, and release steps and hole timeouts
move the head. A block ack that arrives while the originator waits for none is
an error.

The model checks these properties:

* every MSDU is delivered once and in order, or reported dropped by the
  originator, and an MSDU the originator counts as acknowledged was stored by
  the recipient and is delivered;
* the bitmap lies inside the window, held slots lie between the head and one
  window past it, every SN between WinStartR and a head ahead of it is
  acknowledged, and the head never trails WinStartR by half the space;
* every state other than the finished one has a transition (deadlock
  detection ``stuck``).

The sizes are a retry limit of 2 transmissions, at most 3 lost frames in the
whole run, and 10 MSDUs. The model leaves out these parts of the design:

* more than one session, and the pipeline, which the second model covers;
* the read-only offer, because it changes no state;
* drain results that drop an MPDU, which release exactly like stored ones;
* PN, key generation and the replay check;
* host buffers and staging space, so the buffer shortage of DR-4 is not
  modelled;
* backpressure on the release port.

Reorder pipeline model
----------------------

One rule is one clock. The arbiter takes, in this order, a deaggregator
request (offer, commit or BlockAckReq), a waiting block-ack read, a waiting
session setup, a waiting drain result, a release step for a session that has
one due, and otherwise a sweep. The read stage reads the session RAM, which
returns the old word when the same word is written in that cycle. The read
stage takes the state of the same session from the compute stage if an event
of that session is there, otherwise from the write stage, otherwise from the
RAM. The compute stage applies the event, and the write stage writes the RAM
and sets the session's release flag when its head can move. There are no
other stalls. At the write stage the model applies the same event to the RAM
contents in program order and requires the pipeline's state, answer, release
and block-ack SSN to match this sequential reference.

The model checks these properties:

* the forwarded state equals the sequential reference at every write;
* a release is the head SN of a stored MPDU, every stored SN is released once,
  and the head never passes a stored SN;
* a session setup is never passed over by a drain result, a release step or
  the sweep (DR-5);
* a session that can release has a release step due or an event in flight,
  so no session is left waiting, and no state is stuck.

Two sessions, window 2, SN modulo 8. To stay within five minutes the model
leaves out the following:

* only session 0 carries MPDUs and block-ack reads, and session 1 sees
  BlockAckReqs that move its window by one and repeated setups, which is
  enough to catch forwarding between sessions;
* SNs of a request are drawn relative to WinStartR in the RAM: the window,
  the move region and one old SN, because all old SNs act alike;
* each session is shifted by a multiple of the window so that WinStartR stays
  below 2, which folds equivalent states together;
* the hole timer is a flag that may be set at any time while a hole exists,
  and the sweep visits session 0 only, because session 1 never holds a slot;
* drain results come in any order, one at a time, and session 0 is set up
  once;
* the slot record RAM and the release FIFO credit are not modelled, and the
  deaggregator never sends two requests in consecutive cycles;
* the register stage that the RTL places between the RAM read and the compute
  stage, with its forward of the word written in the cycle of the read. With
  that stage and its forwards the model did not finish within five minutes,
  so the forwarding through it is checked by the unit test of the engine;
* the table read, which the RTL takes below session setup and which changes
  no state.

Counterexamples and the rules they settled
------------------------------------------

Every counterexample below has a directed test in
``dv/unit/clm_rx_reorder``. The test name is given with each.

.. list-table::
   :header-rows: 1
   :widths: 4 40 40 16

   * - no.
     - counterexample
     - rule settled
     - directed test
   * - 1
     - ``ba_exchange``: release steps rank last, and window moves and BlockAckReqs take WinStartR from 1 to 6 before one runs. The head at 1 then reads as 3 ahead of WinStartR, and the bitmap invariant fails.
     - A release step passes every empty slot up to the next held slot or WinStartR in one step. A commit or BlockAckReq that would leave the head 2,048 or more behind WinStartR does not move it (the commit is refused).
     - ``test_head_lag``
   * - 2
     - ``ba_exchange``: the lag limit of rule 1 computed modulo the SN space lets WinStartR reach 6 with the head at 0, which again reads as the head ahead.
     - The lag is the present lag plus the move, added without wrapping.
     - ``test_head_lag``
   * - 3
     - ``ba_exchange``: with storing allowed whenever the slot is empty, SN 4 takes slot 0 while the head still waits at the hole at SN 2 behind WinStartR 4. The head then meets a slot that holds another SN.
     - An SN is stored only if it lies less than one window ahead of the head. Otherwise it is refused and retried. This is how "the slot still holds an unreleased older SN" is decided, from the head alone.
     - ``test_slot_lap``, ``test_slot_conflict``, ``test_stale_answer``
   * - 4
     - ``ba_exchange``: with the hole timeout not moving WinStartR, a flushed SN is stored again behind the head and the bookkeeping invariant fails after 12 states.
     - The timeout moves WinStartR up to the new head (DR-3).
     - ``test_dr3_wrap``, ``test_hole_timeout``
   * - 5
     - ``ror_pipeline``: without the write-stage forward, a sweep two cycles after a session setup reads the old word, and the forwarded state differs from the reference after 174 states.
     - The read stage takes the write stage's word, because the RAM does not return a word that is written in the same cycle.
     - ``test_forwarding``

Counterexamples 4 and 5 came from removing a rule of the design to confirm
that the model would catch its absence. The pipeline model found no error in
the design as planned.

Decisions made in the models
----------------------------

These decisions are part of the specification of the reorder engine and of
the transmit scoreboard.

* Counted modulo 4,096 from WinStartR, an SN 0 to 63 ahead is in the
  window, 64 to 2,047 ahead moves the window, and 2,048 to 4,095 ahead (that
  is, up to 2,048 behind) is old, as in the standard's scoreboard rules. The
  new WinStartR is SN minus 63.
* A committed SN that moves the window moves it even when the reorder buffer
  then refuses it, because the scoreboard and the buffer are separate. Only
  the lag rule of counterexample 1 stops the move itself. An offer moves
  nothing.
* An SN below WinStartR is old even if the head has not reached it.
* A BlockAckReq answer is store when it moved the window and old otherwise.
  It is answered at the same fixed latency as an offer or commit.
* A hole timeout passes the empty slots at the head up to the next held slot,
  and then moves WinStartR to the head when the head is ahead of it.
* The originator drops at once every MPDU below the SSN of a block ack that
  is ahead of its own SSN, because the recipient answers those SNs old from
  then on. In the RTL that SSN must also be no further than the next SN, which
  a recipient's SSN always is. Such an MPDU may have reached the host, which "delivered or
  reported dropped" allows.
* A response timeout is modelled only once the medium is empty, so a late
  block ack never meets an originator that has given up on it. The transmit
  scoreboard must drop and count a late block ack.

Both models use a window as large as the reorder buffer. In the RTL a session
can have a smaller window (``win_size``, 1 to 64). It narrows only the
scoreboard: an SN from ``win_size`` to 2,047 ahead of WinStartR moves
WinStartR so that the SN becomes the last entry of the window (SN minus
``win_size`` plus 1). The store limit stays at 64 ahead of the head,
because that is what keeps a slot from being reused. The unit test checks this
case against its reference model, and no model checks it.
